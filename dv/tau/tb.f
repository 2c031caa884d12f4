+incdir+dv/tb
dv/tb/tb_replay_pkg.sv
dv/tb/tb_consumer.sv
dv/tau/tb_tau_pkg.sv
dv/tb/tb_upstream.sv
dv/tau/tb_tau_apb_host.sv
dv/tau/tb_tau_scoreboard.sv
dv/tau/tb_tau_top.sv
-f formal/tau_checks.f
