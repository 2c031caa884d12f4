formal/lpw_jet_sorter_props.sv
formal/lpw_jet_cluster_props.sv
formal/lpw_jet_egress_props.sv
formal/lpw_apb_props.sv
formal/lpw_apb_bind.sv
formal/lpw_jet_bind.sv
