rtl/lpw_pkg.sv
rtl/lpw_tables_pkg.sv
rtl/lpw_control_pkg.sv
rtl/lpw_sync.sv
rtl/lpw_reset_sync.sv
rtl/lpw_apb_port.sv
rtl/lpw_apb_bridge.sv
rtl/lpw_apb_core.sv
rtl/lpw_staged_config.sv
rtl/lpw_regfile.sv
rtl/lpw_cdf_banks.sv
rtl/lpw_counter.sv
rtl/lpw_counter_bank.sv
rtl/lpw_counters.sv
rtl/lpw_control.sv
dv/unit/tb_unit_pkg.sv
+incdir+dv/unit/control
dv/unit/control/tb_control.sv
