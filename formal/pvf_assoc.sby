[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G TRACKS=16 --top lpw_pvf_assoc_formal lpw_pvf_pkg.sv lpw_pvf_assoc.sv lpw_pvf_assoc_props.sv lpw_pvf_assoc_formal.sv
prep -top lpw_pvf_assoc_formal

[files]
rtl/lpw_pvf_pkg.sv
rtl/lpw_pvf_assoc.sv
formal/lpw_pvf_assoc_props.sv
formal/lpw_pvf_assoc_formal.sv
