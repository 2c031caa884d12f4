`verilator_config

// shared constants and tables: each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/lpw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lpw_tables_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lpw_jet_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lpw_tau_pkg.sv"

// the synchronizer's last stage is data within the chain and the asynchronous
// reset of the logic that it serves
lint_off -rule SYNCASYNCNET -file "*rtl/lpw_reset_sync.sv"
