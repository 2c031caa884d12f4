rtl/lpw_pkg.sv
rtl/lpw_tables_pkg.sv
rtl/lpw_acc_pkg.sv
rtl/lpw_pair_pipe.sv
rtl/lpw_recip_term.sv
rtl/lpw_pair_lane.sv
rtl/lpw_pair_array.sv
rtl/lpw_acc_add.sv
rtl/lpw_acc_lane.sv
rtl/lpw_log2.sv
rtl/lpw_merge_lane.sv
rtl/lpw_accum_log.sv
dv/unit/tb_unit_pkg.sv
dv/unit/alpha/tb_alpha_model_pkg.sv
dv/unit/alpha/tb_alpha_env.sv
dv/unit/alpha/tb_alpha.sv
