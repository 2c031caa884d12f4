[tasks]
j2
j4
j8
j16

[options]
mode prove

[engines]
abc pdr

[script]
j2: read_slang -DSYNTHESIS -DFORMAL -G JETS=2 --top lpw_jet_egress_formal lpw_jet_pkg.sv lpw_slot_claim.sv lpw_jet_egress.sv lpw_jet_egress_props.sv lpw_jet_egress_formal.sv
j4: read_slang -DSYNTHESIS -DFORMAL -G JETS=4 --top lpw_jet_egress_formal lpw_jet_pkg.sv lpw_slot_claim.sv lpw_jet_egress.sv lpw_jet_egress_props.sv lpw_jet_egress_formal.sv
j8: read_slang -DSYNTHESIS -DFORMAL -G JETS=8 --top lpw_jet_egress_formal lpw_jet_pkg.sv lpw_slot_claim.sv lpw_jet_egress.sv lpw_jet_egress_props.sv lpw_jet_egress_formal.sv
j16: read_slang -DSYNTHESIS -DFORMAL -G JETS=16 --top lpw_jet_egress_formal lpw_jet_pkg.sv lpw_slot_claim.sv lpw_jet_egress.sv lpw_jet_egress_props.sv lpw_jet_egress_formal.sv
prep -top lpw_jet_egress_formal

[files]
rtl/lpw_jet_pkg.sv
rtl/lpw_slot_claim.sv
rtl/lpw_jet_egress.sv
formal/lpw_jet_egress_props.sv
formal/lpw_jet_egress_formal.sv
