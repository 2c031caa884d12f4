[options]
mode prove
depth 20

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G LANES=8 --top lpw_ingest_formal lpw_pkg.sv lpw_ingest_word.sv lpw_ingest_pt_sq.sv lpw_event_framer.sv lpw_ingest.sv lpw_ingest_props.sv lpw_ingest_formal.sv
prep -top lpw_ingest_formal

[files]
rtl/lpw_pkg.sv
rtl/lpw_ingest_word.sv
rtl/lpw_ingest_pt_sq.sv
rtl/lpw_event_framer.sv
rtl/lpw_ingest.sv
formal/lpw_ingest_props.sv
formal/lpw_ingest_formal.sv
