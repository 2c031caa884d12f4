[tasks]
l2
l4

[options]
mode prove

[engines]
abc pdr

[script]
l2: read_slang -DSYNTHESIS -DFORMAL -G LIST=2 --top lpw_tau_egress_formal lpw_tau_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_tau_egress.sv lpw_tau_egress_props.sv lpw_tau_egress_formal.sv
l4: read_slang -DSYNTHESIS -DFORMAL -G LIST=4 --top lpw_tau_egress_formal lpw_tau_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_tau_egress.sv lpw_tau_egress_props.sv lpw_tau_egress_formal.sv
prep -top lpw_tau_egress_formal
# data flops that reset does not clear start at zero, see the README
setundef -init -zero
opt -full

[files]
rtl/lpw_tau_pkg.sv
rtl/lpw_egress_bank.sv
rtl/lpw_slot_claim.sv
rtl/lpw_tau_egress.sv
formal/lpw_tau_egress_props.sv
formal/lpw_tau_egress_formal.sv
