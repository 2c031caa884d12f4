formal/lpw_apb_props.sv
formal/lpw_apb_bind.sv
formal/lpw_pvf_assoc_props.sv
formal/lpw_pvf_egress_props.sv
formal/lpw_pvf_egress_track.sv
formal/lpw_pvf_egress_checks.sv
formal/lpw_pvf_bind.sv
