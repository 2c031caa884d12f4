rtl/lpw_pkg.sv
rtl/lpw_egress.sv
dv/unit/egress/tb_egress.sv
