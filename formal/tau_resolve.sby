[tasks]
l4
l8

[options]
mode prove

[engines]
abc pdr

[script]
l4: read_slang -DSYNTHESIS -DFORMAL -G LIST=4 --top lpw_tau_resolve_formal lpw_tau_pkg.sv lpw_carry_save_pkg.sv lpw_tau_resolve.sv lpw_tau_resolve_props.sv lpw_tau_resolve_formal.sv
l8: read_slang -DSYNTHESIS -DFORMAL -G LIST=8 --top lpw_tau_resolve_formal lpw_tau_pkg.sv lpw_carry_save_pkg.sv lpw_tau_resolve.sv lpw_tau_resolve_props.sv lpw_tau_resolve_formal.sv
prep -top lpw_tau_resolve_formal

[files]
rtl/lpw_tau_pkg.sv
rtl/lpw_carry_save_pkg.sv
rtl/lpw_tau_resolve.sv
formal/lpw_tau_resolve_props.sv
formal/lpw_tau_resolve_formal.sv
