[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -G PARTICLES=32 --top lpw_tau_ingest_formal lpw_tau_pkg.sv lpw_event_framer.sv lpw_ingest_front.sv lpw_tau_ingest.sv lpw_tau_ingest_props.sv lpw_tau_ingest_formal.sv
prep -top lpw_tau_ingest_formal
# data flops that reset does not clear start at zero, see the README
setundef -init -zero
opt -full

[files]
rtl/lpw_tau_pkg.sv
rtl/lpw_event_framer.sv
rtl/lpw_ingest_front.sv
rtl/lpw_tau_ingest.sv
formal/lpw_tau_ingest_props.sv
formal/lpw_tau_ingest_formal.sv
