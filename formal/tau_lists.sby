[tasks]
l4
l8
l16

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
l4: read_slang -DSYNTHESIS -DFORMAL -G LIST=4 --top lpw_tau_lists_formal lpw_tau_pkg.sv lpw_sort_list.sv lpw_tau_lists.sv lpw_tau_lists_props.sv lpw_tau_lists_formal.sv
l8: read_slang -DSYNTHESIS -DFORMAL -G LIST=8 --top lpw_tau_lists_formal lpw_tau_pkg.sv lpw_sort_list.sv lpw_tau_lists.sv lpw_tau_lists_props.sv lpw_tau_lists_formal.sv
l16: read_slang -DSYNTHESIS -DFORMAL -G LIST=16 --top lpw_tau_lists_formal lpw_tau_pkg.sv lpw_sort_list.sv lpw_tau_lists.sv lpw_tau_lists_props.sv lpw_tau_lists_formal.sv
prep -top lpw_tau_lists_formal

[files]
rtl/lpw_tau_pkg.sv
rtl/lpw_sort_list.sv
rtl/lpw_tau_lists.sv
formal/lpw_tau_lists_props.sv
formal/lpw_tau_lists_formal.sv
