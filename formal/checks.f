formal/lpw_ingest_props.sv
formal/lpw_egress_props.sv
formal/lpw_egress_track.sv
formal/lpw_egress_checks.sv
formal/lpw_apb_props.sv
formal/lpw_apb_bind.sv
formal/lpw_bind.sv
