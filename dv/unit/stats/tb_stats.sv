`timescale 1ns / 1ps

module tb_stats;
  import lpw_pkg::*;
  import tb_stats_ref_pkg::*;
  import tb_unit_pkg::*;

  localparam int Lanes = 64;
  localparam int Groups = Lanes / AlphaGroupSize;
  localparam int CopyGroups = Lanes / CopyWidth;
  localparam int MaxEvents = 1200;
  localparam int Watchdog = 200000;
  localparam int ResetAt = 160;

  logic clk = 1'b0;
  logic rst_n;

  logic ctx_valid;
  ctx_t ctx;
  logic copy_valid;
  logic copy_phase;
  logic [CopyGroupWidth-1:0] copy_group;
  copy_t [CopyWidth-1:0] copies;
  logic alpha_valid;
  logic alpha_phase;
  logic [AlphaGroupWidth-1:0] alpha_group;
  logic signed [AlphaGroupSize-1:0][AlphaWidth-1:0] alphas;
  logic stats_valid;
  ctx_t stats_ctx;
  region_stats_t [Regions-1:0] stats;

  lpw_pu_stats #(
      .LANES(Lanes)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies),
      .alpha_valid(alpha_valid),
      .alpha_phase(alpha_phase),
      .alpha_group(alpha_group),
      .alphas(alphas),
      .stats_valid(stats_valid),
      .stats_ctx(stats_ctx),
      .stats(stats)
  );

  always #1 clk = ~clk;

  // stimulus and expected results of every event
  typedef struct {
    int start;
    cfg_t cfg;
    logic [Lanes-1:0] valid;
    logic [Lanes-1:0] pv;
    logic [Lanes-1:0][RegionWidth-1:0] region;
    logic [Lanes-1:0][AlphaWidth-1:0] alpha;
    logic [Lanes-1:0][WordWidth-1:0] word;
    logic [Lanes-1:0][WordWidth-1:0] noise;
    bit killed;
    region_stats_t [Regions-1:0] expected;
  } event_t;

  event_t events[MaxEvents];
  int event_count;

  // reference window: the bins of each held event per region
  int held[Regions][$][Bins];
  cfg_t previous_cfg;
  bit previous_valid;

  function automatic void reference_event(inout event_t ev);
    bit restart_all;
    int hist[Bins];
    int entries[Regions][Bins];
    restart_all = !previous_valid || ev.cfg.window != previous_cfg.window
        || ev.cfg.region_last != previous_cfg.region_last
        || ev.cfg.eta_bound != previous_cfg.eta_bound || ev.cfg.r0_sq != previous_cfg.r0_sq
        || ev.cfg.rmin_sq != previous_cfg.rmin_sq;
    for (int r = 0; r < Regions; r++) begin
      for (int i = 0; i < Bins; i++) entries[r][i] = 0;
    end
    for (int slot = 0; slot < Lanes; slot++) begin
      if (ev.valid[slot] && !ev.pv[slot] && ev.alpha[slot] != AlphaSentinel) begin
        int r;
        r = int'(ev.region[slot]);
        entries[r][alpha_bin(int'($signed(ev.alpha[slot])), ev.cfg.region[r])]++;
      end
    end
    for (int r = 0; r < Regions; r++) begin
      int total;
      if (restart_all || ev.cfg.region[r].offset != previous_cfg.region[r].offset
          || ev.cfg.region[r].width_shift != previous_cfg.region[r].width_shift) begin
        held[r].delete();
      end
      if (held[r].size() == int'(ev.cfg.window)) begin
        void'(held[r].pop_front());
      end
      held[r].push_back(entries[r]);
      total = 0;
      for (int i = 0; i < Bins; i++) begin
        hist[i] = 0;
        for (int e = 0; e < held[r].size(); e++) hist[i] += held[r][e][i];
        total += hist[i];
      end
      ev.expected[r] = region_stats(hist, ev.cfg.region[r], int'(ev.cfg.chi_scale));
      if ($test$plusargs("debug") && total != 0) begin
        for (int i = 0; i < Bins; i++) begin
          if (hist[i] != 0)
            $display("event %0d region %0d bin %0d count %0d", event_count, r, i, hist[i]);
        end
      end
    end
    previous_cfg   = ev.cfg;
    previous_valid = 1'b1;
  endfunction

  // configuration and event generators
  typedef enum int {
    ModeRandom,
    ModeNoPileup,
    ModeOneEntry,
    ModeOneBin,
    ModeClamp,
    ModeMinimum,
    ModeLongRun
  } mode_e;

  cfg_t cfg;
  int   mode;
  int   spread;
  int   centre;
  int   pileup_percent;

  function automatic region_cfg_t random_region_cfg();
    region_cfg_t rc;
    rc = RegionCfgDefault;
    rc.offset = AlphaWidth'(rand_range(-6000, 3000));
    rc.width_shift = ShiftWidth'(rand_range(0, 7));
    rc.min_entries = HistCountWidth'(chance(70) ? rand_range(0, 40) : rand_range(0, 8191));
    rc.fallback_median = AlphaWidth'(rand_range(-32768, 32767));
    rc.fallback_rms = 16'(chance(80) ? rand_range(0, 2048) : rand_range(0, 65535));
    case (rand_range(
        0, 3
    ))
      0: rc.rms_floor = 16'(0);
      1: rc.rms_floor = 16'(rand_range(0, 64));
      2: rc.rms_floor = 16'(rand_range(0, 1024));
      default: rc.rms_floor = 16'(rand_range(0, 65535));
    endcase
    rc.weight_cut = 16'(rand32());
    rc.pt_cut = 16'(rand32());
    return rc;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c;
    c = CfgDefault;
    c.r0_sq = Dr2Width'(rand_range(1000, 40000));
    c.rmin_sq = Dr2Width'(rand_range(0, 100));
    c.region_last = RegionWidth'(rand_range(0, 3));
    c.window = WindowWidth'(chance(30) ? rand_range(1, 4) : rand_range(1, 64));
    c.chi_scale = 16'(chance(10) ? 0 : rand_range(0, 65535));
    c.cdf_bank = 1'(rand32());
    for (int r = 0; r < Regions; r++) c.region[r] = random_region_cfg();
    return c;
  endfunction

  // small changes between events, some of which restart the statistics
  function automatic void mutate_cfg();
    case (rand_range(
        0, 9
    ))
      0: cfg.window = WindowWidth'(rand_range(1, 64));
      1: cfg.region[rand_range(0, 3)].offset = AlphaWidth'(rand_range(-6000, 3000));
      2: cfg.region[rand_range(0, 3)].width_shift = ShiftWidth'(rand_range(0, 7));
      3: cfg.r0_sq = Dr2Width'(rand_range(1000, 40000));
      4: cfg.rmin_sq = Dr2Width'(rand_range(0, 100));
      5: cfg.region_last = RegionWidth'(rand_range(0, 3));
      6: cfg.eta_bound[rand_range(0, 2)] = AbsEtaWidth'(rand_range(0, 2047));
      7: cfg.region[rand_range(0, 3)].min_entries = HistCountWidth'(rand_range(0, 60));
      8: cfg.chi_scale = 16'(rand_range(0, 65535));
      default: cfg.region[rand_range(0, 3)].rms_floor = 16'(rand_range(0, 300));
    endcase
  endfunction

  function automatic int random_alpha(input int region);
    int value;
    case (mode)
      ModeOneBin: value = centre + region;
      ModeClamp: value = chance(50) ? rand_range(-32767, -20000) : rand_range(20000, 32767);
      default: begin
        value = centre + region * 300;
        for (int i = 0; i < 4; i++) value += rand_range(-spread, spread);
        if (chance(3)) value = rand_range(-32767, 32767);
      end
    endcase
    if (value > 32767) value = 32767;
    if (value < -32767) value = -32767;
    return value;
  endfunction

  function automatic void build_event(inout event_t ev);
    int one_slot;
    ev.cfg   = cfg;
    one_slot = rand_range(0, Lanes - 1);
    for (int slot = 0; slot < Lanes; slot++) begin
      cand_t word;
      ev.valid[slot]  = chance(85);
      ev.region[slot] = RegionWidth'(rand_range(0, int'(cfg.region_last)));
      case (mode)
        ModeNoPileup: ev.pv[slot] = 1'b1;
        ModeOneEntry: begin
          ev.pv[slot] = slot != one_slot;
          if (slot == one_slot) ev.valid[slot] = 1'b1;
        end
        default: ev.pv[slot] = !chance(pileup_percent);
      endcase
      ev.alpha[slot] = AlphaWidth'(random_alpha(int'(ev.region[slot])));
      if (chance(4)) ev.alpha[slot] = AlphaSentinel;
      word = cand_t'({rand32(), rand32()});
      word.pv = ev.pv[slot];
      ev.word[slot] = word;
      ev.noise[slot] = {rand32(), rand32()};
    end
    if (ev.killed) begin
      previous_valid = 1'b0;
      for (int r = 0; r < Regions; r++) held[r].delete();
    end else begin
      reference_event(ev);
    end
  endfunction

  task automatic add_events(input int count, input int new_mode, input int changes,
                            input int kill_percent = 0);
    mode = new_mode;
    for (int n = 0; n < count && event_count < MaxEvents; n++) begin
      int gap;
      if (changes > 0 && chance(changes)) mutate_cfg();
      gap = chance(70) ? SlotCycles : SlotCycles + rand_range(1, 60);
      if (chance(3)) gap = SlotCycles + rand_range(100, 400);
      events[event_count].start  = (event_count == 0) ? 20 : events[event_count-1].start + gap;
      events[event_count].killed = event_count > 0 && chance(kill_percent);
      build_event(events[event_count]);
      event_count++;
    end
  endtask

  task automatic plan_events();
    event_count = 0;
    previous_valid = 1'b0;

    // one pile-up entry and none, with min_entries 0 and 1
    cfg = CfgDefault;
    cfg.window = 7'd1;
    for (int r = 0; r < Regions; r++) cfg.region[r].min_entries = 13'd0;
    spread = 200;
    centre = -1000;
    pileup_percent = 50;
    add_events(4, ModeNoPileup, 0);
    add_events(6, ModeOneEntry, 0);
    for (int r = 0; r < Regions; r++) cfg.region[r].min_entries = 13'd1;
    add_events(4, ModeOneEntry, 0);
    add_events(3, ModeNoPileup, 0);

    // every alpha in one bin, then clamped at both ends
    cfg = CfgDefault;
    cfg.region_last = 2'd3;
    for (int r = 0; r < Regions; r++) cfg.region[r].min_entries = 13'd2;
    centre = -500;
    add_events(20, ModeOneBin, 0);
    cfg.window = 7'd3;
    add_events(10, ModeClamp, 0);

    // window of one with entries at the minimum, each event subtracted during the next arithmetic
    cfg = CfgDefault;
    cfg.window = 7'd1;
    for (int r = 0; r < Regions; r++) cfg.region[r].min_entries = 13'd24;
    pileup_percent = 40;
    spread = 300;
    centre = 0;
    add_events(30, ModeMinimum, 0);

    // windows of 1 and 64 with long runs
    cfg = random_cfg();
    cfg.window = 7'd64;
    cfg.chi_scale = 16'd4096;
    add_events(150, ModeLongRun, 0);
    cfg.window = 7'd1;
    add_events(40, ModeLongRun, 0);

    // random configurations, changed in mid-run
    while (event_count < MaxEvents - 60) begin
      cfg = random_cfg();
      spread = rand_range(1, 1500);
      centre = rand_range(-4000, 4000);
      pileup_percent = rand_range(0, 100);
      add_events(rand_range(5, 60), ModeRandom, rand_range(0, 30), 2);
    end
  endtask

  // drive every scheduled interface of the events in flight
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic drive_cycle(input int now);
    ctx_valid <= 1'b0;
    ctx <= 'x;
    copy_valid <= 1'b0;
    copy_phase <= 1'bx;
    copy_group <= 'x;
    copies <= 'x;
    alpha_valid <= 1'b0;
    alpha_phase <= 1'bx;
    alpha_group <= 'x;
    alphas <= 'x;
    for (int e = 0; e < event_count; e++) begin
      int rel;
      rel = now - events[e].start;
      if (rel < 0) break;
      if (rel > TimeStats) continue;
      if (events[e].killed && rel >= ResetAt && rel < ResetAt + 4) rst_n <= 1'b0;
      if (events[e].killed && rel == ResetAt + 4) rst_n <= 1'b1;
      if (rel >= TimeCopyCharged && rel < TimeCopyCharged + CopyGroups) begin
        int g;
        g = rel - TimeCopyCharged;
        copy_valid <= 1'b1;
        copy_phase <= 1'b0;
        copy_group <= CopyGroupWidth'(g);
        for (int k = 0; k < CopyWidth; k++) begin
          copies[k].valid  <= events[e].valid[CopyWidth*g+k];
          copies[k].region <= events[e].region[CopyWidth*g+k];
          copies[k].word   <= events[e].word[CopyWidth*g+k];
        end
      end
      if (rel >= TimeCopyNeutral && rel < TimeCopyNeutral + CopyGroups) begin
        int g;
        g = rel - TimeCopyNeutral;
        copy_valid <= 1'b1;
        copy_phase <= 1'b1;
        copy_group <= CopyGroupWidth'(g);
        for (int k = 0; k < CopyWidth; k++) begin
          copies[k] <= copy_t'({events[e].noise[CopyWidth*g+k], 3'b111});
        end
      end
      if (rel == TimeAlphaCharged) begin
        ctx_t c;
        c = '0;
        c.cfg = events[e].cfg;
        c.seq = SeqWidth'(e);
        c.charged_count = CountWidth'(e);
        ctx_valid <= 1'b1;
        ctx <= c;
      end
      if (rel >= TimeAlphaCharged && rel < TimeAlphaCharged + Groups) begin
        int g;
        g = rel - TimeAlphaCharged;
        alpha_valid <= 1'b1;
        alpha_phase <= 1'b0;
        alpha_group <= AlphaGroupWidth'(g);
        for (int k = 0; k < AlphaGroupSize; k++) alphas[k] <= events[e].alpha[AlphaGroupSize*g+k];
      end
      if (rel >= TimeAlphaNeutral && rel < TimeAlphaNeutral + Groups) begin
        int g;
        g = rel - TimeAlphaNeutral;
        alpha_valid <= 1'b1;
        alpha_phase <= 1'b1;
        alpha_group <= AlphaGroupWidth'(g);
        for (int k = 0; k < AlphaGroupSize; k++)
        alphas[k] <= events[e].noise[AlphaGroupSize*g+k][15:0];
      end
    end
  endtask

  // scoring
  int next_result;

  function automatic void check_region(input int e, input int r, input region_stats_t got,
                                       input region_stats_t want);
    if (got !== want) begin
      fail($sformatf(
           "event %0d region %0d: median %0d/%0d zero %0d/%0d sig %0h/%0h exp %0d/%0d %0d/%0d %0d%0d/%0d%0d",
           e,
           r,
           signed'(got.median),
           signed'(want.median),
           got.gain_zero,
           want.gain_zero,
           got.gain_sig,
           want.gain_sig,
           signed'(got.gain_exp),
           signed'(want.gain_exp),
           got.total,
           want.total,
           got.fallback,
           got.floored,
           want.fallback,
           want.floored
           ));
    end else begin
      passed++;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && stats_valid) begin
      while (next_result < event_count && events[next_result].killed) next_result++;
      if (next_result >= event_count) begin
        fail($sformatf("statistics without an event at cycle %0d", cycle));
      end else begin
        ctx_t want_ctx;
        want_ctx = '0;
        want_ctx.cfg = events[next_result].cfg;
        want_ctx.seq = SeqWidth'(next_result);
        want_ctx.charged_count = CountWidth'(next_result);
        if (cycle != events[next_result].start + TimeStats) begin
          fail($sformatf(
               "event %0d: statistics at cycle %0d, expected %0d",
               next_result,
               cycle,
               events[next_result].start + TimeStats
               ));
        end
        if (stats_ctx !== want_ctx) begin
          fail($sformatf("event %0d: wrong context", next_result));
        end
        for (int r = 0; r < Regions; r++) begin
          check_region(next_result, r, stats[r], events[next_result].expected[r]);
        end
      end
      next_result++;
    end
  end

  initial begin
    int seed;
    rst_n = 1'b0;
    seed  = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_xorshift64(64'h9e37_79b9_7f4a_7c15 ^ longint'(seed));
    next_result = 0;
    cycle = 0;
    plan_events();
    drive_cycle(-1);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (next_result < event_count && cycle < Watchdog) begin
      while (next_result < event_count && events[next_result].killed
             && cycle > events[next_result].start + TimeStats) begin
        next_result++;
      end
      @(negedge clk);
      drive_cycle(cycle);
    end
    if (next_result < event_count) begin
      fail($sformatf(
           "watchdog: %0d of %0d events scored by cycle %0d", next_result, event_count, cycle));
    end
    repeat (10) @(negedge clk);
    if ($test$plusargs("tally")) begin
      int tally[4];
      tally = '{0, 0, 0, 0};
      for (int e = 0; e < event_count; e++) begin
        for (int r = 0; r <= int'(events[e].cfg.region_last); r++) begin
          if (events[e].expected[r].fallback) tally[0]++;
          else if (events[e].expected[r].floored) tally[1]++;
          else tally[2]++;
          if (events[e].expected[r].gain_zero) tally[3]++;
        end
      end
      $display("fallback %0d floored %0d measured %0d gain zero %0d", tally[0], tally[1], tally[2],
               tally[3]);
    end
    $display("tb_stats: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
