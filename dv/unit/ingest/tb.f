rtl/lpw_pkg.sv
rtl/lpw_ingest_word.sv
rtl/lpw_ingest_pt_sq.sv
rtl/lpw_event_framer.sv
rtl/lpw_ingest.sv
dv/unit/tb_unit_pkg.sv
dv/unit/ingest/tb_ingest.sv
