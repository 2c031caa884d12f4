[tasks]
control8
control16
track8
track16

[options]
control8: mode prove
control16: mode prove
track8: mode bmc
track8: depth 40
track16: mode bmc
track16: depth 33

[engines]
control8: abc pdr
control16: abc pdr
track8: abc bmc3
track16: abc bmc3

[script]
control8: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G LANES=8 -G TRACK=0 --top lpw_egress_formal lpw_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_egress.sv lpw_egress_props.sv lpw_egress_track.sv lpw_egress_formal.sv lpw_formal_lib.v
control16: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G LANES=16 -G TRACK=0 --top lpw_egress_formal lpw_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_egress.sv lpw_egress_props.sv lpw_egress_track.sv lpw_egress_formal.sv lpw_formal_lib.v
track8: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G LANES=8 --top lpw_egress_formal lpw_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_egress.sv lpw_egress_props.sv lpw_egress_track.sv lpw_egress_formal.sv lpw_formal_lib.v
track16: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G LANES=16 --top lpw_egress_formal lpw_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_egress.sv lpw_egress_props.sv lpw_egress_track.sv lpw_egress_formal.sv lpw_formal_lib.v
read_verilog -formal -overwrite -DFORMAL_LIB lpw_formal_lib.v
hierarchy -top lpw_egress_formal
prep -top lpw_egress_formal
# buffer flops that reset does not clear start at zero, see the README
setundef -init -zero w:u_egress.* c:*u_egress.*
opt -full

[files]
rtl/lpw_pkg.sv
rtl/lpw_egress_bank.sv
rtl/lpw_slot_claim.sv
rtl/lpw_egress.sv
formal/lpw_egress_props.sv
formal/lpw_egress_track.sv
formal/lpw_egress_formal.sv
formal/lpw_formal_lib.v
