formal/lpw_tau_ingest_props.sv
formal/lpw_tau_lists_props.sv
formal/lpw_tau_resolve_props.sv
formal/lpw_tau_egress_props.sv
formal/lpw_apb_props.sv
formal/lpw_apb_bind.sv
formal/lpw_tau_bind.sv
