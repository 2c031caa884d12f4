rtl/lpw_pkg.sv
rtl/lpw_egress_bank.sv
rtl/lpw_slot_claim.sv
rtl/lpw_egress.sv
dv/unit/tb_unit_pkg.sv
dv/unit/egress/tb_egress.sv
