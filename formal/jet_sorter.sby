[tasks]
c4
c8
c32

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
c4: read_slang -DSYNTHESIS -DFORMAL -G CANDIDATES=4 --top lpw_jet_sorter_formal lpw_jet_pkg.sv lpw_sort_list.sv lpw_jet_sorter.sv lpw_jet_sorter_props.sv lpw_jet_sorter_formal.sv
c8: read_slang -DSYNTHESIS -DFORMAL -G CANDIDATES=8 --top lpw_jet_sorter_formal lpw_jet_pkg.sv lpw_sort_list.sv lpw_jet_sorter.sv lpw_jet_sorter_props.sv lpw_jet_sorter_formal.sv
c32: read_slang -DSYNTHESIS -DFORMAL -G CANDIDATES=32 --top lpw_jet_sorter_formal lpw_jet_pkg.sv lpw_sort_list.sv lpw_jet_sorter.sv lpw_jet_sorter_props.sv lpw_jet_sorter_formal.sv
prep -top lpw_jet_sorter_formal

[files]
rtl/lpw_jet_pkg.sv
rtl/lpw_sort_list.sv
rtl/lpw_jet_sorter.sv
formal/lpw_jet_sorter_props.sv
formal/lpw_jet_sorter_formal.sv
