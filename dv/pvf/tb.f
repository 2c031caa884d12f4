+incdir+dv/tb
dv/tb/tb_replay_pkg.sv
dv/tb/tb_consumer.sv
dv/pvf/tb_pvf_pkg.sv
dv/tb/tb_upstream.sv
dv/pvf/tb_pvf_apb_host.sv
dv/pvf/tb_pvf_scoreboard.sv
dv/pvf/tb_pvf_top.sv
-f formal/pvf_checks.f
