[tasks]
c4
c8

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
c4: read_slang -DSYNTHESIS -DFORMAL -G CANDIDATES=4 -G JETS=2 --top lpw_jet_cluster_formal lpw_jet_pkg.sv lpw_jet_cluster.sv lpw_jet_cluster_props.sv lpw_jet_cluster_formal.sv
c8: read_slang -DSYNTHESIS -DFORMAL -G CANDIDATES=8 -G JETS=4 --top lpw_jet_cluster_formal lpw_jet_pkg.sv lpw_jet_cluster.sv lpw_jet_cluster_props.sv lpw_jet_cluster_formal.sv
prep -top lpw_jet_cluster_formal

[files]
rtl/lpw_jet_pkg.sv
rtl/lpw_jet_cluster.sv
formal/lpw_jet_cluster_props.sv
formal/lpw_jet_cluster_formal.sv
