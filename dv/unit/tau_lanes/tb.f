rtl/lpw_tau_pkg.sv
rtl/lpw_tau_lanes.sv
rtl/lpw_tau_sums.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tau_lanes/tb_tau_lanes_ref_pkg.sv
dv/unit/tau_lanes/tb_tau_lanes_env.sv
dv/unit/tau_lanes/tb_tau_lanes.sv
