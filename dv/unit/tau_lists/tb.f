rtl/lpw_tau_pkg.sv
rtl/lpw_sort_list.sv
rtl/lpw_tau_lists.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tau_lists/tb_tau_lists.sv
