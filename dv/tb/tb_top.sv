`timescale 1ns / 1ps

`ifndef TB_LANES
`define TB_LANES 64
`endif

// a netlist has neither the parameter nor the internal signals
`ifdef TB_NETLIST
`define TB_NO_PROBES
`endif

module tb_top
  import tb_replay_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned LANES = `TB_LANES
);

  localparam int BeatWidth = 128;
  localparam int TuserWidth = 18;
  localparam realtime ClkHigh = 0.869;
  localparam realtime ClkLow = 0.870;
  localparam int PowerOnCycles = 20;

  logic clk;
  logic rst_n;
  logic pclk;
  logic presetn;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BeatWidth-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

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

`ifdef TB_NETLIST
  lpw_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
`else
  lpw_top #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
`endif

  tb_upstream u_upstream (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast)
  );

  tb_consumer u_consumer (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata(m_axis_tdata),
      .tlast(m_axis_tlast),
      .tuser(m_axis_tuser)
  );

  tb_apb_host u_apb (
      .pclk(pclk),
      .presetn(presetn),
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_scoreboard #(
      .LANES(LANES)
  ) u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .s_tvalid(s_axis_tvalid),
      .s_tready(s_axis_tready),
      .s_tdata(s_axis_tdata),
      .s_tlast(s_axis_tlast),
      .m_tvalid(m_axis_tvalid),
      .m_tready(m_axis_tready),
      .m_tdata(m_axis_tdata),
      .m_tlast(m_axis_tlast),
      .m_tuser(m_axis_tuser)
  );

  // a last snapshot against the model's totals, corrected for the drops seen and the clears
  task automatic check_counters();
    counter_vec_t value;
    counter_vec_t totals;
    counter_vec_t counted[$];
    counter_vec_t expected;
    string counted_text;
    string totals_text;
    longint drop_events;
    longint drop_charged;
    longint drop_neutral;
    bit ok;
    drop_events  = 0;
    drop_charged = 0;
    drop_neutral = 0;
    foreach (u_scoreboard.drops[i]) begin
      if (u_scoreboard.drops[i].epoch != epoch_now) continue;
      drop_events++;
      drop_charged += u_scoreboard.drops[i].charged;
      drop_neutral += u_scoreboard.drops[i].neutral;
    end
    for (int c = 0; c < Counters; c++) begin
      if (!counter_exp.exists(CounterName[c])) begin
        fail($sformatf("no expected value for counter %s", CounterName[c]));
        totals[c] = 'x;
      end else begin
        totals[c] = counter_exp[CounterName[c]];
      end
    end
    totals = counter_add(totals, totals_adjust);
    totals[CounterEventsOut] -= 32'(drop_events);
    totals[CounterEventsDropped] += 32'(drop_events);
    totals[CounterChargedSent] -= 32'(drop_charged);
    totals[CounterChargedDropped] += 32'(drop_charged);
    totals[CounterNeutralSent] -= 32'(drop_neutral);
    totals[CounterNeutralDropped] += 32'(drop_neutral);

    @(negedge pclk);
    u_apb.counters_access(ControlSnapshot, -1, "end of test", 0, value, ok);
    if (!ok) return;
    counts_before(clk_edge, clk_edge, counted);
    counted_text = counter_text(counted[0]);
    totals_text  = counter_text(totals);
    check(counted[0] === totals, $sformatf(
          "counter and beat records of the case add up to%s, its totals are%s",
          counted_text,
          totals_text
          ));

    expected = counter_sub(totals, baselines[0]);
    foreach (baselines[b]) if (value == counter_sub(totals, baselines[b])) expected = value;
    for (int c = 0; c < Counters; c++)
      check(value[c] === expected[c], $sformatf(
            "counter %s reads %08h, expected %08h", CounterName[c], value[c], expected[c]));

    // what software reads and restarts, added up, must give the totals
    if (harvest_known) begin
      counted_text = counter_text(counter_add(harvested, value));
      check(counter_add(harvested, value) === totals, $sformatf(
            "snapshots taken with a clear and the last snapshot add up to%s, expected%s",
            counted_text,
            totals_text
            ));
      cover_hit("counter_harvest");
    end
  endtask

  task automatic summary();
    $display("latency: %s", u_scoreboard.latency_count > 0 ? $sformatf
             ("%0d %0d", u_scoreboard.latency_min, u_scoreboard.latency_max) : "- -");
    $display("rate: %s", u_scoreboard.rate_count > 0 ? $sformatf
             ("%0.2f", real'(u_scoreboard.rate_sum) / u_scoreboard.rate_count) : "-");
    $display("tb_top: %0d events in, %0d dropped, %0d forgotten at resets, %0d latency samples",
             u_scoreboard.events_seen, u_scoreboard.events_dropped, u_scoreboard.events_forgotten,
             u_scoreboard.latency_count);
    foreach (cover_count[name]) $display("cover: %s %0d", name, cover_count[name]);
    $display("tb_top: %0d passed, %0d failed", checks_passed, checks_failed);
  endtask

  task automatic finish();
    foreach (variant_wait[k])
      fail($sformatf(
           "event %0d waits for the apply of stim line %0d, which was never read back",
           k % 65536,
           variant_wait[k]
           ));
    apply_covers();
    summary();
    if (checks_failed > 0) $fatal(1, "tb_top: %0d checks failed", checks_failed);
    $finish;
  endtask

  initial begin
    string names[$];

    // a falling edge on both resets, whatever the start state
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

    names = '{
        "drop_under_stall",
        "event_empty",
        "event_overlong",
        "event_truncated",
        "event_odd_words",
        "event_full_charged",
        "event_full_neutral",
        "overlong_input",
        "back_to_back_event",
        "first_beat_held",
        "output_backpressure",
        "core_reset",
        "apb_reset",
        "core_reset_forgets_events",
        "core_reset_in_flight",
        "apb_reset_in_flight",
        "core_reset_in_setup_phase",
        "core_reset_in_access_phase",
        "core_reset_after_access",
        "pslverr_after_core_reset",
        "pslverr_after_apb_reset",
        "pslverr_address",
        "pslverr_read_only",
        "pslverr_read_control",
        "pslverr_window",
        "pslverr_apply",
        "pslverr_table",
        "pslverr_pending",
        "pslverr_strobe",
        "apply",
        "cdf_select_write",
        "table_write",
        "counter_clear",
        "stat_readback",
        "weight_monotonic_pair",
        "regions_1",
        "regions_2",
        "regions_3",
        "regions_4",
        "drain",
        "counter_balance",
        "counter_hold",
        "snapshot",
        "snapshot_in_traffic",
        "snapshot_increment_in_window",
        "snapshot_clear",
        "clear_in_traffic",
        "counter_harvest",
        "snapshot_seq",
        "snapshot_reset_completed",
        "snapshot_reset_performed",
        "snapshot_reset_lost",
        "apply_timed",
        "apply_at_first_beat_minus_1",
        "apply_at_first_beat",
        "apply_at_first_beat_plus_1",
        "apply_at_last_beat_minus_1",
        "apply_at_last_beat",
        "apply_at_last_beat_plus_1",
        "snapshot_before_retire_edge",
        "snapshot_at_retire_edge",
        "snapshot_after_retire_edge"
    };
    foreach (names[i]) cover_declare(names[i]);

    void'(read_stim({case_dir, "/stim.txt"}, 0));
    void'(read_expect({case_dir, "/expect.txt"}));
    $display("tb_top: case %s, %0d records, %0d expected events, seed %0d, pclk %0d ps", case_dir,
             stim.size(), out_exp.size(), seed, pclk_ps);

    // power-on reset of both domains, then the first access after it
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
  end

  `include "tb_top_flow.svh"

`ifndef TB_NO_PROBES
  // statistics of every event at the unit interface
  always @(posedge clk) begin
    if (rst_n && dut.stats_valid) begin
      int k;
      k = key(epoch_now, int'(dut.stats_ctx.seq));
      if (stat_first.exists(k)) begin
        for (int s = stat_first[k]; s < stat_first[k] + stat_count[k]; s++) begin
          lpw_pkg::region_stats_t seen;
          seen = dut.stats[stat_exp[s].region];
          check(
              int'(seen.total) == stat_exp[s].total && int'(seen.fallback) == stat_exp[s].fallback
                && int'(seen.floored) == stat_exp[s].floored && int'(seen.median) == stat_exp[s].median,
              $sformatf(
              "event %0d region %0d: statistics total %0d fallback %0d floor %0d median %0d, expected %0d %0d %0d %0d",
              dut.stats_ctx.seq,
              stat_exp[s].region,
              seen.total,
              seen.fallback,
              seen.floored,
              seen.median,
              stat_exp[s].total,
              stat_exp[s].fallback,
              stat_exp[s].floored,
              stat_exp[s].median
              ));
        end
      end
    end
  end
`endif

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

endmodule
