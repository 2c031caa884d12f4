+incdir+dv/tb
dv/tb/tb_replay_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_upstream.sv
dv/tb/tb_consumer.sv
dv/tb/tb_apb_host.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_top.sv
