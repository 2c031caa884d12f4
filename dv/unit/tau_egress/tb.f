rtl/lpw_tau_pkg.sv
rtl/lpw_slot_claim.sv
rtl/lpw_egress_bank.sv
rtl/lpw_tau_egress.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tau_egress/tb_tau_egress.sv
