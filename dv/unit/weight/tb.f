rtl/lpw_pkg.sv
rtl/lpw_tables_pkg.sv
rtl/lpw_weight_lane.sv
rtl/lpw_weight.sv
dv/unit/tb_unit_pkg.sv
dv/unit/weight/tb_weight.sv
