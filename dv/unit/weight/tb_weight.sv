`timescale 1ns / 1ps

module tb_weight;
  import lpw_pkg::*;
  import tb_unit_pkg::*;

  localparam int Lanes = 64;
  localparam int Groups = Lanes / AlphaGroupSize;
  localparam int CopyGroups = Lanes / CopyWidth;
  localparam int MaxEvents = 700;
  localparam int Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n;

  logic stats_valid;
  ctx_t stats_ctx;
  region_stats_t [Regions-1:0] stats;
  logic copy_valid;
  logic copy_phase;
  logic [CopyGroupWidth-1:0] copy_group;
  copy_t [CopyWidth-1:0] copies;
  logic alpha_valid;
  logic alpha_phase;
  logic [AlphaGroupWidth-1:0] alpha_group;
  logic signed [AlphaGroupSize-1:0][AlphaWidth-1:0] alphas;
  logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] cdf_table;
  logic claim_valid;
  ctx_t claim_ctx;
  logic neutral_valid;
  logic [AlphaGroupWidth-1:0] neutral_group;
  neutral_out_t [AlphaGroupSize-1:0] neutrals;

  lpw_weight #(
      .LANES(Lanes)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .stats_valid(stats_valid),
      .stats_ctx(stats_ctx),
      .stats(stats),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies),
      .alpha_valid(alpha_valid),
      .alpha_phase(alpha_phase),
      .alpha_group(alpha_group),
      .alphas(alphas),
      .cdf_table(cdf_table),
      .claim_valid(claim_valid),
      .claim_ctx(claim_ctx),
      .neutral_valid(neutral_valid),
      .neutral_group(neutral_group),
      .neutrals(neutrals)
  );

  always #1 clk = ~clk;

  typedef logic [CdfEntries-1:0][WeightWidth-1:0] table_t;

  typedef struct {
    int start;
    ctx_t ctx;
    region_stats_t [Regions-1:0] stats;
    logic [Lanes-1:0] valid;
    logic [Lanes-1:0][RegionWidth-1:0] region;
    logic [Lanes-1:0][AlphaWidth-1:0] alpha;
    cand_t [Lanes-1:0] word;
    neutral_out_t [Lanes-1:0] expected;
    logic [Lanes-1:0][WordWidth-1:0] noise;
  } event_t;

  event_t events[MaxEvents];
  int event_count;
  int swap_event;
  table_t banks[CdfBanks];
  table_t second_tables[CdfBanks];

  // the weight rule, written from the arithmetic specification
  function automatic int weight_ref(input int alpha, input region_stats_t s, input table_t t);
    int d;
    int x;
    int j;
    int f;
    logic [127:0] big;
    if (alpha == -32768) return 0;
    d = alpha - int'(s.median);
    if (d <= 0) return 0;
    if (d > 65535) d = 65535;
    big = 128'(d) * 128'(d) * 128'(s.gain_sig);
    if (s.gain_zero) begin
      x = 0;
    end else begin
      if (s.gain_exp >= 0) big = big << int'(s.gain_exp);
      else big = big >> (-int'(s.gain_exp));
      x = (big > 65535) ? 65535 : int'(big);
    end
    j = x >> 8;
    f = x & 255;
    if (j == 255) return int'(t[255]);
    return int'(t[j]) + (((int'(t[j+1]) - int'(t[j])) * f) >>> 8);
  endfunction

  function automatic void reference_event(inout event_t ev);
    table_t t;
    t = banks[ev.ctx.cfg.cdf_bank];
    for (int slot = 0; slot < Lanes; slot++) begin
      int w;
      int weighted_pt;
      int r;
      bit cut;
      r = int'(ev.region[slot]);
      w = weight_ref(int'($signed(ev.alpha[slot])), ev.stats[r], t);
      weighted_pt = (int'(ev.word[slot].pt) * w + (1 << 14)) >> 15;
      cut = w < int'(ev.ctx.cfg.region[r].weight_cut) || weighted_pt < int'(ev.ctx.cfg.region[r].pt_cut)
          || weighted_pt == 0;
      ev.expected[slot].keep = ev.valid[slot] && !cut;
      ev.expected[slot].word = ev.word[slot];
      ev.expected[slot].word.pt = PtWidth'(weighted_pt);
      ev.expected[slot].word.weight = WeightWidth'(w);
    end
  endfunction

  // tables
  function automatic table_t random_table(input int kind);
    table_t t;
    int value;
    case (kind)
      0: for (int j = 0; j < CdfEntries; j++) t[j] = lpw_tables_pkg::cdf_default(8'(j));
      1: begin
        value = rand_range(0, 2000);
        for (int j = 0; j < CdfEntries; j++) begin
          value += rand_range(0, 300);
          if (value > 32768) value = 32768;
          t[j] = WeightWidth'(value);
        end
      end
      2: for (int j = 0; j < CdfEntries; j++) t[j] = (j < 128) ? 16'd0 : 16'h8000;
      default: for (int j = 0; j < CdfEntries; j++) t[j] = WeightWidth'((j * 32768) / 255);
    endcase
    return t;
  endfunction

  // events
  typedef enum int {
    ModeRandom,
    ModeEdges,
    ModeSaturate,
    ModeZeroGain
  } mode_e;

  int mode;

  function automatic region_stats_t random_stats();
    region_stats_t s;
    s = '0;
    s.median = MedianWidth'(rand_range(-6000, 6000));
    s.gain_sig = GainSigWidth'(rand_range(65536, 131071));
    s.gain_exp = GainExpWidth'(chance(80) ? rand_range(-42, -22) : rand_range(-70, 40));
    s.gain_zero = chance(5);
    if (s.gain_zero) begin
      s.gain_sig = '0;
      s.gain_exp = '0;
    end
    s.total = HistCountWidth'(rand32());
    s.fallback = 1'(rand32());
    s.floored = 1'(rand32());
    case (mode)
      ModeSaturate: s.gain_exp = GainExpWidth'(rand_range(-20, 40));
      ModeZeroGain: begin
        s.gain_zero = 1'b1;
        s.gain_sig  = '0;
        s.gain_exp  = '0;
      end
      default: ;
    endcase
    return s;
  endfunction

  function automatic int random_alpha(input int median);
    int value;
    case (rand_range(
        0, 9
    ))
      0: value = median;
      1: value = median + 1;
      2: value = median - rand_range(1, 3000);
      3: value = (rand_range(0, 1) == 0) ? -32768 : 32767;
      4: value = median + rand_range(60000, 70000);
      default: value = median + rand_range(1, (mode == ModeEdges) ? 200 : 12000);
    endcase
    if (chance(3)) value = -32768;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return value;
  endfunction

  task automatic add_events(input int count, input int new_mode, input int first_gap);
    mode = new_mode;
    for (int n = 0; n < count && event_count < MaxEvents; n++) begin
      event_t ev;
      int gap;
      gap = chance(70) ? SlotCycles : SlotCycles + rand_range(1, 80);
      if (n == 0 && first_gap > 0) gap = first_gap;
      ev.start = (event_count == 0) ? 20 : events[event_count-1].start + gap;
      ev.ctx = '0;
      ev.ctx.seq = SeqWidth'(event_count);
      ev.ctx.cfg = CfgDefault;
      ev.ctx.cfg.cdf_bank = 1'(rand32());
      ev.ctx.cfg.region_last = RegionWidth'(rand_range(0, 3));
      for (int r = 0; r < Regions; r++) begin
        ev.ctx.cfg.region[r].weight_cut = chance(60) ? 16'd0 : WeightWidth'(rand_range(0, 33000));
        ev.ctx.cfg.region[r].pt_cut = chance(60) ? 16'd0 : PtWidth'(rand_range(0, 400));
        ev.stats[r] = random_stats();
      end
      for (int slot = 0; slot < Lanes; slot++) begin
        int r;
        ev.valid[slot] = chance(85);
        r = rand_range(0, int'(ev.ctx.cfg.region_last));
        ev.region[slot] = RegionWidth'(r);
        ev.alpha[slot] = AlphaWidth'(random_alpha(int'(ev.stats[r].median)));
        ev.word[slot] = cand_t'({rand32(), rand32()});
        if (chance(50)) ev.word[slot].pt = PtWidth'(rand_range(0, 200));
        ev.noise[slot] = {rand32(), rand32()};
      end
      reference_event(ev);
      events[event_count] = ev;
      event_count++;
    end
  endtask

  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic drive_cycle(input int now);
    stats_valid <= 1'b0;
    stats_ctx <= 'x;
    stats <= 'x;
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
      if (rel > TimeWeightOut + Groups) continue;
      if (rel >= TimeCopyCharged && rel < TimeCopyCharged + CopyGroups) begin
        copy_valid <= 1'b1;
        copy_phase <= 1'b0;
        copy_group <= CopyGroupWidth'(rel - TimeCopyCharged);
        for (int k = 0; k < CopyWidth; k++) copies[k] <= copy_t'({events[e].noise[k], 3'b101});
      end
      if (rel >= TimeCopyNeutral && rel < TimeCopyNeutral + CopyGroups) begin
        int g;
        g = rel - TimeCopyNeutral;
        copy_valid <= 1'b1;
        copy_phase <= 1'b1;
        copy_group <= CopyGroupWidth'(g);
        for (int k = 0; k < CopyWidth; k++) begin
          copies[k].valid  <= events[e].valid[CopyWidth*g+k];
          copies[k].region <= events[e].region[CopyWidth*g+k];
          copies[k].word   <= events[e].word[CopyWidth*g+k];
        end
      end
      if (rel >= TimeAlphaCharged && rel < TimeAlphaCharged + Groups) begin
        alpha_valid <= 1'b1;
        alpha_phase <= 1'b0;
        alpha_group <= AlphaGroupWidth'(rel - TimeAlphaCharged);
        for (int k = 0; k < AlphaGroupSize; k++) alphas[k] <= events[e].noise[k][31:16];
      end
      if (rel >= TimeAlphaNeutral && rel < TimeAlphaNeutral + Groups) begin
        int g;
        g = rel - TimeAlphaNeutral;
        alpha_valid <= 1'b1;
        alpha_phase <= 1'b1;
        alpha_group <= AlphaGroupWidth'(g);
        for (int k = 0; k < AlphaGroupSize; k++) alphas[k] <= events[e].alpha[AlphaGroupSize*g+k];
      end
      if (rel == TimeStats) begin
        stats_valid <= 1'b1;
        stats_ctx <= events[e].ctx;
        stats <= events[e].stats;
      end
    end
  endtask

  // scoring
  int next_claim;
  int next_group;
  int next_event;
  logic [Lanes-1:0][WeightWidth-1:0] got_weight;
  logic [Lanes-1:0] got_keep;

  // weights never fall as alpha rises above the median, for one region and event
  task automatic check_monotone(input int e);
    for (int a = 0; a < Lanes; a++) begin
      for (int b = 0; b < Lanes; b++) begin
        int alpha_a;
        int alpha_b;
        alpha_a = int'($signed(events[e].alpha[a]));
        alpha_b = int'($signed(events[e].alpha[b]));
        if (events[e].valid[a] && events[e].valid[b] && events[e].region[a] == events[e].region[b]
            && alpha_a != -32768 && alpha_b > alpha_a
            && alpha_a > int'(events[e].stats[events[e].region[a]].median)
            && got_weight[b] < got_weight[a]) begin
          fail($sformatf(
               "event %0d: weight %0d at alpha %0d below weight %0d at alpha %0d",
               e,
               got_weight[b],
               alpha_b,
               got_weight[a],
               alpha_a
               ));
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && claim_valid) begin
      if (next_claim >= event_count || cycle != events[next_claim].start + TimeClaim
          || claim_ctx !== events[next_claim].ctx) begin
        fail($sformatf("claim %0d at cycle %0d wrong", next_claim, cycle));
      end else begin
        passed++;
      end
      next_claim++;
    end
    if (rst_n && neutral_valid) begin
      int e;
      e = next_event;
      if (e >= event_count || cycle != events[e].start + TimeWeightOut + next_group
          || neutral_group != AlphaGroupWidth'(next_group)) begin
        fail($sformatf("neutral group %0d of event %0d at cycle %0d wrong", next_group, e, cycle));
      end else begin
        for (int k = 0; k < AlphaGroupSize; k++) begin
          int slot;
          slot = AlphaGroupSize * next_group + k;
          got_weight[slot] = neutrals[k].word.weight;
          got_keep[slot] = neutrals[k].keep;
          if (events[e].valid[slot] && neutrals[k].word.weight > WeightOne) begin
            fail($sformatf(
                 "event %0d slot %0d: weight %0h above one", e, slot, neutrals[k].word.weight));
          end
          if (neutrals[k].keep !== events[e].expected[slot].keep
              || (events[e].valid[slot] && neutrals[k].word !== events[e].expected[slot].word)) begin
            fail($sformatf(
                 "event %0d slot %0d: keep %0d/%0d weight %0h/%0h pt %0d/%0d word %0h/%0h",
                 e,
                 slot,
                 neutrals[k].keep,
                 events[e].expected[slot].keep,
                 neutrals[k].word.weight,
                 events[e].expected[slot].word.weight,
                 neutrals[k].word.pt,
                 events[e].expected[slot].word.pt,
                 neutrals[k].word,
                 events[e].expected[slot].word
                 ));
          end else begin
            passed++;
          end
        end
      end
      next_group++;
      if (next_group == Groups) begin
        if (e < event_count) check_monotone(e);
        next_group = 0;
        next_event++;
      end
    end
  end

  initial begin
    int seed;
    rst_n = 1'b0;
    seed  = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_xorshift64(64'h2545_f491_4f6c_dd1d ^ longint'(seed));
    next_claim = 0;
    next_group = 0;
    next_event = 0;
    cycle = 0;
    event_count = 0;

    // two sets of tables, swapped while no event is in flight
    banks[0] = random_table(0);
    banks[1] = random_table(1);
    cdf_table[0] = banks[0];
    cdf_table[1] = banks[1];
    add_events(20, ModeEdges, 0);
    add_events(20, ModeSaturate, 0);
    add_events(10, ModeZeroGain, 0);
    add_events(100, ModeRandom, 0);
    swap_event = event_count;
    banks[0] = random_table(2);
    banks[1] = random_table(3);
    second_tables = banks;
    add_events(100, ModeRandom, TimeWeightOut + Groups + 20);
    add_events(20, ModeSaturate, 0);

    drive_cycle(-1);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (next_event < event_count && cycle < Watchdog) begin
      @(negedge clk);
      drive_cycle(cycle);
      if (cycle == events[swap_event].start) begin
        cdf_table[0] = second_tables[0];
        cdf_table[1] = second_tables[1];
      end
    end
    if (next_event < event_count) begin
      fail($sformatf(
           "watchdog: %0d of %0d events scored by cycle %0d", next_event, event_count, cycle));
    end
    repeat (10) @(negedge clk);
    $display("tb_weight: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
