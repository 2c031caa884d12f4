// the including top declares its ports' nets, TopName, BeatWidth and TuserWidth, instances
// u_upstream, u_apb and u_scoreboard, and head_beats_left(), the beats of the oldest
// buffered event still to be sent

localparam realtime ClkHigh = 0.869;
localparam realtime ClkLow = 0.870;
localparam int PowerOnCycles = 20;

logic consumer_ready;
logic claim_hold;
bit claim_edge_mode;
bit apb_asserted = 0;
bit apb_released = 0;
int unsigned seed;
int pclk_ps;
longint timeout_cycles;
string case_dir;

// clocks
initial begin
  clk = 1'b0;
  forever begin
    #(ClkLow) clk = 1'b1;
    #(ClkHigh) clk = 1'b0;
  end
end

initial begin
  int unsigned state;
  realtime high;
  realtime low;
  pclk = 1'b0;
  pclk_ps = 2300;
  seed = 1;
  void'($value$plusargs("pclk_ps=%d", pclk_ps));
  void'($value$plusargs("seed=%d", seed));
  state = seed_state(seed, 11);
  high = (pclk_ps / 2) / 1000.0;
  low = (pclk_ps - pclk_ps / 2) / 1000.0;
  clk_period_ns = ClkHigh + ClkLow;
  clk_period_ps = longint'(clk_period_ns * 1000.0);
  pclk_period_ns = pclk_ps / 1000.0;
  #((next_random(state) % pclk_ps) / 1000.0);
  forever begin
    #(low) pclk = 1'b1;
    #(high) pclk = 1'b0;
  end
end

// With +claim_edge the consumer keeps both buffer slots claimed and lets the
// older event's last beat be taken exactly at the next claim, or one cycle
// after it, in turn, so that the drop rule is met at its edge.
assign m_axis_tready = consumer_ready && !claim_hold;

initial claim_edge_mode = $test$plusargs("claim_edge");

always @(negedge clk) begin
  longint upcoming;
  longint claim_at;
  int left;
  claim_hold <= 1'b0;
  if (claim_edge_mode && rst_n &&
      u_scoreboard.claim_next < u_scoreboard.event_count &&
      u_scoreboard.out_order.size() > 0) begin
    upcoming = u_scoreboard.edge_count;
    claim_at = u_scoreboard.events[u_scoreboard.claim_next].t0 + ClaimCycles +
        (u_scoreboard.claim_next % 2);
    left = head_beats_left();
    if (u_scoreboard.occupied < 2 || upcoming <= claim_at - left) claim_hold <= 1'b1;
    if (claim_hold && u_scoreboard.occupied == 2 && upcoming == claim_at - left + 1)
      cover_hit("last_beat_at_claim_edge");
  end
end

// a last snapshot, and the records of the case that the run never met
task automatic check_counters();
  counter_vec_t value;
  counter_vec_t totals[$];
  string harvest_text;
  string totals_text;
  bit ok;
  @(negedge pclk);
  u_apb.counters_access(ControlSnapshot, -1, "end of test", 1, value, ok);
  if (!ok) return;

  // what software reads and restarts, added up, must give the totals
  counts_before(clk_edge, clk_edge, totals);
  if (harvest_known) begin
    harvest_text = counter_text(counter_add(harvested, value));
    totals_text  = counter_text(totals[0]);
    check(counter_add(harvested, value) === totals[0], $sformatf(
          "snapshots taken with a clear and the last snapshot add up to%s, expected%s",
          harvest_text,
          totals_text
          ));
    cover_hit("counter_harvest");
  end
  foreach (out_exp[i])
    check(u_scoreboard.claimed.exists(i), $sformatf(
          "the case has a record of event %0d, which never reached its claim", i));
  foreach (discard_exp[line])
    fail($sformatf("the case has an A record of stim line %0d, which was not discarded", line));
  foreach (variant_wait[index])
    fail($sformatf(
         "event %0d waits for the apply of stim line %0d, which was never read back",
         index,
         variant_wait[index]
         ));
endtask

task automatic summary();
  $display("latency %s", u_scoreboard.latency_count > 0 ? $sformatf
           ("%0d", u_scoreboard.latency_max) : "-");
  $display("rate %s", u_scoreboard.rate_count > 0 ? $sformatf
           ("%0.2f", real'(u_scoreboard.rate_sum) / u_scoreboard.rate_count) : "-");
  $display(
      "%s: %0d events in, %0d dropped, %0d forgotten at resets, %0d latency samples from %0d to %0d",
      TopName, u_scoreboard.events_seen, u_scoreboard.events_dropped, u_scoreboard.events_forgotten,
      u_scoreboard.latency_count, u_scoreboard.latency_min, u_scoreboard.latency_max);
  foreach (cover_count[name]) $display("cover: %s %0d", name, cover_count[name]);
  $display("%s: %0d passed, %0d failed", TopName, checks_passed, checks_failed);
endtask

task automatic finish();
  apply_covers();
  summary();
  if (checks_failed > 0) $fatal(1, "%s: %0d checks failed", TopName, checks_failed);
  $finish;
endtask

// a falling edge on both resets, whatever the start state
task automatic replay_start();
  rst_n   = 1'b1;
  presetn = 1'b1;
  #0.001;
  rst_n = 1'b0;
  presetn = 1'b0;
  upstream_done = 0;
  apb_done = 0;
  apb_started = 0;
  drain_request = 0;
  drain_ack = 0;
  checks_passed = 0;
  checks_failed = 0;
  timeout_cycles = 2_000_000;
  void'($value$plusargs("timeout=%d", timeout_cycles));
  if (!$value$plusargs("case=%s", case_dir)) begin
    fail("no +case=DIR given");
    finish();
  end
endtask

// power-on reset of both domains and the first access after it, the records, and the end
task automatic replay_run();
  repeat (PowerOnCycles) @(posedge clk);
  @(negedge pclk);
  presetn = 1'b1;
  @(negedge clk);
  rst_n = 1'b1;
  reset_release_time = $realtime;
  u_apb.probe(1, reset_release_time);
  u_apb.strobe_check();

  fork
    u_upstream.run();
    u_apb.run_records();
    reset_records();
  join

  drain_request = stim.size() + 1;
  wait (drain_ack == drain_request);
  check_counters();
  finish();
endtask

`include "tb_top_flow.svh"

// stream and APB rules at the ports
property held_until_ready(logic valid, logic ready, logic [BeatWidth+TuserWidth:0] payload);
  @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
      payload
  );
endproperty

output_held :
assert property (held_until_ready(
    m_axis_tvalid, m_axis_tready, {m_axis_tdata, m_axis_tlast, m_axis_tuser}
))
else fail("m_axis beat not held until tready");

input_held :
assert property (held_until_ready(
    s_axis_tvalid, s_axis_tready, {s_axis_tdata, s_axis_tlast, {TuserWidth{1'b0}}}
))
else fail("s_axis beat not held until tready");

streams_quiet_in_reset :
assert property (@(posedge clk) !rst_n && u_scoreboard.started |-> !s_axis_tready && !m_axis_tvalid)
else fail("stream active in core reset");

// The random start state can hold a synchronized reset low from time 0, and
// such a reset clears its flops only at their first clock edge, so the rule
// applies from the release of the power-on reset on.
always @(negedge presetn) apb_asserted = 1;
always @(posedge presetn) if (apb_asserted) apb_released = 1;

apb_quiet_in_reset :
assert property (@(posedge pclk) !presetn && apb_released |-> !pready && !pslverr && prdata == '0)
else
  fail($sformatf(
       "APB response %09h (pready, pslverr, prdata) while presetn is low",
       $sampled(
           {pready, pslverr, prdata}
       )
       ));

apb_response_known :
assert property (@(posedge pclk) disable iff (!presetn) psel && penable |-> !$isunknown(
    pready
) && (!pready || !$isunknown(
    pslverr
)))
else fail("APB response unknown");

apb_read_data_known :
assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
    prdata
))
else fail("APB read data unknown");

apb_host_holds :
assert property (@(posedge pclk) disable iff (!presetn)
    psel && !(penable && pready) |=> psel && penable && $stable(
    {pwrite, paddr, pwdata, pstrb}
))
else fail("APB request not held");
