rtl/lpw_tau_pkg.sv
rtl/lpw_event_framer.sv
rtl/lpw_ingest_front.sv
rtl/lpw_tau_ingest.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tau_ingest/tb_tau_ingest.sv
