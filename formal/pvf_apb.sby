[options]
mode prove
depth 40
multiclock on

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --empty-blackboxes --top lpw_pvf_apb_formal lpw_pkg.sv lpw_control_pkg.sv lpw_pvf_pkg.sv lpw_pvf_control_pkg.sv lpw_sync.sv lpw_reset_sync.sv lpw_apb_port.sv lpw_apb_core.sv lpw_apb_bridge.sv lpw_formal_lib.v lpw_apb_props.sv lpw_apb_formal.sv lpw_pvf_apb_formal.sv
read_verilog -formal -overwrite -DFORMAL_LIB lpw_formal_lib.v
hierarchy -top lpw_pvf_apb_formal
prep -top lpw_pvf_apb_formal

[files]
rtl/lpw_pkg.sv
rtl/lpw_control_pkg.sv
rtl/lpw_pvf_pkg.sv
rtl/lpw_pvf_control_pkg.sv
rtl/lpw_sync.sv
rtl/lpw_reset_sync.sv
rtl/lpw_apb_port.sv
rtl/lpw_apb_core.sv
rtl/lpw_apb_bridge.sv
formal/lpw_formal_lib.v
formal/lpw_apb_props.sv
formal/lpw_apb_formal.sv
formal/lpw_pvf_apb_formal.sv
