// verilog_syntax: parse-as-module-body
// for a block that sends EventBeats beats an event; the including top declares its ports'
// nets, TopName, BeatWidth and TuserWidth, and instances u_upstream, u_apb and u_scoreboard

`include "tb_replay_bench.svh"

function automatic int head_beats_left();
  return EventBeats - (u_scoreboard.out_active ? u_scoreboard.out_beat : 0);
endfunction

event_beats_follow :
assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid && $stable(
    m_axis_tuser
))
else fail("beat of an output event late, or its tuser differs from the first beat's");
