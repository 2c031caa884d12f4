+incdir+dv/tb
dv/tb/tb_replay_pkg.sv
dv/tb/tb_consumer.sv
dv/jet/tb_jet_pkg.sv
dv/tb/tb_upstream.sv
dv/jet/tb_jet_apb_host.sv
dv/jet/tb_jet_scoreboard.sv
dv/jet/tb_jet_top.sv
-f formal/jet_checks.f
