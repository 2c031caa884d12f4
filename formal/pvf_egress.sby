[tasks]
order
progress
track

[options]
order: mode bmc
order: depth 56
progress: mode bmc
progress: depth 64
track: mode bmc
track: depth 60

[engines]
abc bmc3

[script]
order: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G TRACKS=16 -G TRACK=0 -G PROGRESS=0 --top lpw_pvf_egress_formal lpw_pkg.sv lpw_pvf_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_pvf_egress.sv lpw_pvf_egress_props.sv lpw_pvf_egress_track.sv lpw_pvf_egress_formal.sv
progress: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G TRACKS=16 -G TRACK=0 -G ORDER=0 --top lpw_pvf_egress_formal lpw_pkg.sv lpw_pvf_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_pvf_egress.sv lpw_pvf_egress_props.sv lpw_pvf_egress_track.sv lpw_pvf_egress_formal.sv
track: read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes -G TRACKS=16 -G ORDER=0 -G PROGRESS=0 --top lpw_pvf_egress_formal lpw_pkg.sv lpw_pvf_pkg.sv lpw_egress_bank.sv lpw_slot_claim.sv lpw_pvf_egress.sv lpw_pvf_egress_props.sv lpw_pvf_egress_track.sv lpw_pvf_egress_formal.sv
hierarchy -top lpw_pvf_egress_formal
prep -top lpw_pvf_egress_formal
# buffer flops that reset does not clear start at zero, as in the released egress proof
setundef -init -zero w:u_egress.* c:*u_egress.*
opt -full

[files]
rtl/lpw_pkg.sv
rtl/lpw_pvf_pkg.sv
rtl/lpw_egress_bank.sv
rtl/lpw_slot_claim.sv
rtl/lpw_pvf_egress.sv
formal/lpw_pvf_egress_props.sv
formal/lpw_pvf_egress_track.sv
formal/lpw_pvf_egress_formal.sv
