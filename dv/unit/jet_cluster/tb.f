rtl/lpw_jet_pkg.sv
rtl/lpw_jet_cluster.sv
rtl/lpw_jet_sums.sv
dv/unit/tb_unit_pkg.sv
dv/unit/jet_cluster/tb_jet_cluster_ref_pkg.sv
dv/unit/jet_cluster/tb_jet_cluster_env.sv
dv/unit/jet_cluster/tb_jet_cluster.sv
