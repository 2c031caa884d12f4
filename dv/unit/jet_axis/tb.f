rtl/lpw_jet_pkg.sv
rtl/lpw_carry_save_pkg.sv
rtl/lpw_jet_axis.sv
dv/unit/tb_unit_pkg.sv
dv/unit/jet_axis/tb_jet_axis.sv
