rtl/lpw_tau_pkg.sv
rtl/lpw_carry_save_pkg.sv
rtl/lpw_rank_list.sv
rtl/lpw_tau_resolve.sv
rtl/lpw_tau_rank.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tau_resolve/tb_tau_resolve.sv
