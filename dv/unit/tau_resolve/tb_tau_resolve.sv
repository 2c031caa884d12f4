`timescale 1ns / 1ps

module tb_tau_resolve;
  import lpw_tau_pkg::*;
  import tb_unit_pkg::*;

`ifdef TB_LIST
  localparam int List = `TB_LIST;
`else
  localparam int List = MaxList;
`endif

  // cycles from a centre's sums to its tau, and from the last centre's sums to the counts, as
  // the microarchitecture gives them
  localparam int Latency = 3;
  localparam int CountsLatency = 4;
  // the last centre leaves the sums by cycle 163 and the claim reads the results in cycle 172
  localparam int ClaimDelay = TimeClaim - 163;
  // idle cycles between an event's last centre and the next event's first at full rate, the
  // first centres being one event slot apart
  localparam int FullRateGap = SlotCycles - CentreCycles * Centres;
  localparam longint SumMax = (longint'(1) << SumPtWidth) - 1;
  localparam int Events = 1500;
  localparam int Watchdog = 1000000;

  logic clk = 1'b0;
  logic rst_n;

  logic sums_valid;
  centre_sums_t sums;
  tau_cfg_t cfg;
  logic tau_valid;
  logic [ListIndexWidth-1:0] tau_index;
  tau_t tau;
  target_word_t [List-1:0] targets;
  logic counts_valid;
  logic [ListCountWidth-1:0] taus;
  logic [ListCountWidth-1:0] seeds_cleaned;
  logic [ListCountWidth-1:0] taus_isolated;
  logic [ListCountWidth-1:0] targets_isolated;
  tau_t [List-1:0] ranked;

  lpw_tau_resolve #(
      .LIST(List)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sums_valid(sums_valid),
      .sums(sums),
      .cfg(cfg),
      .tau_valid(tau_valid),
      .tau_index(tau_index),
      .tau(tau),
      .targets(targets),
      .counts_valid(counts_valid),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated)
  );

  // the rank that the taus feed, read with the targets at the claim
  lpw_tau_rank #(
      .LIST(List)
  ) rank (
      .clk(clk),
      .rst_n(rst_n),
      .tau_valid(tau_valid),
      .tau_index(tau_index),
      .tau(tau),
      .ranked(ranked)
  );

  always #1 clk = ~clk;

  typedef enum int {
    FoundPrefix,
    FoundRandom,
    FoundNone,
    FoundAll
  } found_e;

  typedef struct {
    tau_cfg_t cfg;
    centre_sums_t centre[Centres];
    int gap;
    string label;
  } event_t;

  typedef struct {
    tau_t tau[MaxList];
    target_word_t target[MaxList];
    tau_t ranked[MaxList];
    int taus;
    int cleaned;
    int taus_isolated;
    int targets_isolated;
  } result_t;

  typedef struct {
    int cycle;
    int index;
    tau_t tau;
    string label;
  } tau_expect_t;

  typedef struct {
    int cycle;
    bit strobe;
    result_t result;
    string label;
  } result_expect_t;

  tau_expect_t tau_expected[$];
  result_expect_t result_expected[$];
  int cycle;
  int events_sent;

  // the resolve rules, written from the specification's taus and isolation targets
  function automatic bit is_isolated(input longint isolation, input longint fraction,
                                     input longint pt);
    return isolation * 256 <= fraction * pt;
  endfunction

  function automatic longint saturate(input longint value, input longint limit);
    return value > limit ? limit : value;
  endfunction

  function automatic longint target_fraction(input tau_cfg_t c, input logic [2:0] kind);
    case (kind)
      3'd2: return longint'(c.target[TargetElectron].fraction);
      3'd3: return longint'(c.target[TargetMuon].fraction);
      3'd5: return longint'(c.target[TargetPhoton].fraction);
      default: return -1;
    endcase
  endfunction

  function automatic result_t reference(input event_t ev);
    result_t r;
    bit kept[MaxList];
    for (int k = 0; k < MaxList; k++) begin
      centre_sums_t s;
      bit cleaned;
      s = ev.centre[k];
      r.tau[k] = '0;
      cleaned = 0;
      for (int j = 0; j < k; j++) begin
        if (kept[j] && s.seed_hits[j]) cleaned = 1;
      end
      kept[k] = s.found && !cleaned;
      if (s.found && cleaned) r.cleaned++;
      if (kept[k]) begin
        longint pt_full;
        longint isolation;
        pt_full   = longint'(s.inner_pt);
        isolation = longint'(s.annulus_pt);
        r.taus++;
        r.tau[k].found = 1'b1;
        r.tau[k].pt_full = s.inner_pt;
        r.tau[k].word.pt = PtWidth'(saturate(pt_full, 65535));
        r.tau[k].word.eta = s.item.particle.eta;
        r.tau[k].word.phi = s.item.particle.phi;
        r.tau[k].word.prongs = ProngWidth'(saturate(longint'(s.inner_charged), 7));
        r.tau[k].word.isolated = is_isolated(isolation, longint'(ev.cfg.tau_fraction), pt_full);
        r.tau[k].word.pt_saturated = pt_full > 65535;
        r.tau[k].word.isolation_saturated = isolation > 65535;
        r.tau[k].word.isolation = IsolationWidth'(saturate(isolation, 65535));
        if (r.tau[k].word.isolated) r.taus_isolated++;
      end
    end
    for (int m = 0; m < MaxList; m++) begin
      centre_sums_t s;
      s = ev.centre[MaxList+m];
      r.target[m] = '0;
      if (s.found) begin
        longint isolation;
        isolation = longint'(s.annulus_pt);
        r.target[m].particle = s.item.particle;
        r.target[m].isolated = is_isolated(isolation, target_fraction(ev.cfg, s.item.particle.kind),
                                           longint'(s.item.particle.pt));
        r.target[m].isolation_saturated = isolation > 65535;
        r.target[m].isolation = IsolationWidth'(saturate(isolation, 65535));
        if (r.target[m].isolated) r.targets_isolated++;
      end
    end
    // taus by pt, highest first, equal pt in seed order
    for (int i = 0; i < MaxList; i++) r.ranked[i] = '0;
    begin
      int filled;
      filled = 0;
      for (int k = 0; k < MaxList; k++) begin
        int place;
        if (!r.tau[k].found) continue;
        place = filled;
        while (place > 0 && r.ranked[place-1].pt_full < r.tau[k].pt_full) begin
          r.ranked[place] = r.ranked[place-1];
          place--;
        end
        r.ranked[place] = r.tau[k];
        filled++;
      end
    end
    return r;
  endfunction

  function automatic longint rand_long(input longint low, input longint high);
    longint unsigned span;
    longint unsigned word;
    span = longint'(high - low) + 1;
    word[63:32] = rand32();
    word[31:0] = rand32();
    return low + longint'(word % span);
  endfunction

  // random sum with its exponent drawn first, and the edges of the saturations
  function automatic longint random_sum(input longint low);
    int e;
    longint base;
    if (chance(10)) begin
      longint edges  [$];
      longint corner;
      edges  = '{1, 2, 255, 256, 65535, 65536, 65537, 131071, SumMax - 1, SumMax};
      corner = edges[pick(edges.size())];
      return corner < low ? low : corner;
    end
    e = rand_range(0, SumPtWidth - 1);
    base = longint'(1) << e;
    return rand_long(base < low ? low : base, 2 * base - 1);
  endfunction

  // annulus at the isolation edge, or random
  function automatic longint random_annulus(input longint fraction, input longint pt);
    longint threshold;
    int choice;
    threshold = (fraction * pt) / 256;
    choice = pick(5);
    case (choice)
      0: return threshold;
      1: return saturate(threshold + 1, SumMax);
      2: return threshold > 0 ? threshold - 1 : 0;
      3: return chance(50) ? 0 : SumMax;
      default: return random_sum(0) - 1;
    endcase
  endfunction

  function automatic logic [FractionWidth-1:0] random_fraction();
    int choice;
    choice = pick(6);
    case (choice)
      0: return '0;
      1: return '1;
      default: return FractionWidth'(rand32());
    endcase
  endfunction

  // random bits, one word at a time so that every simulator draws them in the same order
  function automatic logic [287:0] random_bits();
    for (int w = 0; w < 9; w++) random_bits[32*w+:32] = rand32();
  endfunction

  function automatic tau_cfg_t random_cfg();
    tau_cfg_t c;
    c = tau_cfg_t'(random_bits());
    c.tau_fraction = random_fraction();
    for (int g = 0; g < TargetKinds; g++) c.target[g].fraction = random_fraction();
    return c;
  endfunction

  function automatic centre_sums_t junk_sums();
    return centre_sums_t'(random_bits());
  endfunction

  function automatic bit entry_found(input found_e mode, input int entry, input int filled);
    if (entry >= List) return 0;
    case (mode)
      FoundPrefix: return entry < filled;
      FoundRandom: return chance(60);
      FoundAll: return 1;
      default: return 0;
    endcase
  endfunction

  // A null centre carries random sums beside its index and found flag, so that nothing of it
  // may leak into a null word.
  function automatic centre_sums_t seed_centre(input int k, input bit found,
                                               input logic [FractionWidth-1:0] fraction,
                                               input int hit_percent);
    centre_sums_t s;
    longint pt;
    s = junk_sums();
    s.index = CentreIndexWidth'(k);
    s.found = found;
    if (!found) return s;
    pt = random_sum(1);
    s.inner_pt = SumPtWidth'(pt);
    s.annulus_pt = SumPtWidth'(random_annulus(longint'(fraction), pt));
    s.inner_charged = chance(30) ? ChargedCountWidth'(rand_range(5, 9)) :
        ChargedCountWidth'(rand32());
    s.seed_hits = '0;
    for (int j = 0; j < MaxList; j++) begin
      if (chance(hit_percent)) s.seed_hits[j] = 1'b1;
    end
    s.seed_hits[k] = 1'b1;
    return s;
  endfunction

  function automatic centre_sums_t target_centre(input int m, input bit found, input tau_cfg_t c);
    centre_sums_t s;
    logic [2:0] kinds[3];
    longint pt;
    kinds = '{3'd2, 3'd3, 3'd5};
    s = junk_sums();
    s.index = CentreIndexWidth'(MaxList + m);
    s.found = found;
    if (!found) return s;
    s.item.particle.kind = kinds[pick(3)];
    pt = chance(10) ? (chance(50) ? 1 : 65535) : rand_long(1, 65535);
    s.item.particle.pt = PtWidth'(pt);
    s.annulus_pt = SumPtWidth'(random_annulus(target_fraction(c, s.item.particle.kind), pt));
    return s;
  endfunction

  function automatic event_t random_event(input string label);
    event_t ev;
    found_e seed_mode;
    found_e target_mode;
    int seeds_filled;
    int targets_filled;
    int hit_percent;
    ev.cfg = random_cfg();
    ev.label = label;
    ev.gap = chance(40) ? FullRateGap : rand_range(FullRateGap, 3 * FullRateGap);
    seed_mode = found_e'(pick(4));
    target_mode = found_e'(pick(4));
    seeds_filled = rand_range(0, List);
    targets_filled = rand_range(0, List);
    hit_percent = rand_range(0, 60);
    for (int k = 0; k < MaxList; k++) begin
      ev.centre[k] =
          seed_centre(k, entry_found(seed_mode, k, seeds_filled), ev.cfg.tau_fraction, hit_percent);
    end
    for (int m = 0; m < MaxList; m++) begin
      ev.centre[MaxList+m] = target_centre(m, entry_found(target_mode, m, targets_filled), ev.cfg);
    end
    return ev;
  endfunction

  // drive, one centre every two cycles
  task automatic send_centre(input centre_sums_t s);
    @(negedge clk);
    sums_valid = 1'b1;
    sums = s;
    @(negedge clk);
    sums_valid = 1'b0;
    sums = junk_sums();
  endtask

  task automatic send_event(input event_t ev, input int reset_centre);
    result_t r;
    r = reference(ev);
    repeat (ev.gap) @(negedge clk);
    for (int c = 0; c < Centres; c++) begin
      if (c == reset_centre) begin
        // a core reset takes every centre in flight with it
        @(negedge clk);
        rst_n = 1'b0;
        tau_expected.delete();
        result_expected.delete();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        return;
      end
      cfg = ev.cfg;
      send_centre(ev.centre[c]);
      if (c < List) begin
        tau_expected.push_back('{cycle: cycle - 1 + Latency, index: c, tau: r.tau[c],
                               label: $sformatf("%s centre %0d", ev.label, c)});
      end
    end
    cfg = random_cfg();
    result_expected.push_back('{cycle: cycle - 1 + CountsLatency, strobe: 1'b1, result: r,
                              label: ev.label});
    result_expected.push_back('{cycle: cycle - 1 + ClaimDelay, strobe: 1'b0, result: r,
                              label: {ev.label, " at the claim"}});
    events_sent++;
  endtask

  // score
  task automatic check_result(input result_expect_t want);
    check(int'(taus) == want.result.taus, $sformatf(
          "%s: taus %0d, expected %0d", want.label, taus, want.result.taus));
    check(int'(seeds_cleaned) == want.result.cleaned, $sformatf(
          "%s: seeds cleaned %0d, expected %0d", want.label, seeds_cleaned, want.result.cleaned));
    check(
        int'(taus_isolated) == want.result.taus_isolated, $sformatf(
        "%s: taus isolated %0d, expected %0d", want.label, taus_isolated, want.result.taus_isolated
        ));
    check(int'(targets_isolated) == want.result.targets_isolated, $sformatf(
          "%s: targets isolated %0d, expected %0d",
          want.label,
          targets_isolated,
          want.result.targets_isolated
          ));
    for (int i = 0; i < List; i++) begin
      check(ranked[i] == want.result.ranked[i], $sformatf(
            "%s: rank %0d found %0b pt %0d word %h, expected found %0b pt %0d word %h",
            want.label,
            i,
            ranked[i].found,
            ranked[i].pt_full,
            ranked[i].word,
            want.result.ranked[i].found,
            want.result.ranked[i].pt_full,
            want.result.ranked[i].word
            ));
    end
    for (int m = 0; m < List; m++) begin
      check(targets[m] == want.result.target[m], $sformatf(
            "%s: target %0d word %h, expected %h", want.label, m, targets[m], want.result.target[m]
            ));
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tau_valid) begin
      if (tau_expected.size() == 0) begin
        fail($sformatf("cycle %0d: tau with none expected", cycle));
      end else begin
        tau_expect_t want;
        want = tau_expected.pop_front();
        check(cycle == want.cycle, $sformatf(
              "%s: tau at cycle %0d, expected at %0d", want.label, cycle, want.cycle));
        check(int'(tau_index) == want.index, $sformatf(
              "%s: index %0d, expected %0d", want.label, tau_index, want.index));
        check(tau == want.tau, $sformatf(
              "%s: tau found %0b pt %0d word %h, expected found %0b pt %0d word %h",
              want.label,
              tau.found,
              tau.pt_full,
              tau.word,
              want.tau.found,
              want.tau.pt_full,
              want.tau.word
              ));
      end
    end
    if (rst_n && counts_valid) begin
      if (result_expected.size() == 0 || !result_expected[0].strobe) begin
        fail($sformatf("cycle %0d: counts with none expected", cycle));
      end
    end
    if (rst_n && result_expected.size() != 0 && result_expected[0].cycle == cycle) begin
      result_expect_t want;
      want = result_expected.pop_front();
      if (want.strobe) begin
        check(counts_valid, $sformatf("%s: no counts strobe at cycle %0d", want.label, cycle));
      end
      check_result(want);
    end
  end

  initial begin
    int seed;
    int reset_event;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_xorshift64(64'h3c6e_f372_fe94_f82b ^ longint'(seed));
    cycle = 0;
    events_sent = 0;

    rst_n = 1'b0;
    sums_valid = 1'b0;
    sums = '0;
    cfg = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // events with every seed kept, and with every seed in every earlier one's cone
    begin
      event_t ev;
      ev = random_event("all kept");
      for (int k = 0; k < MaxList; k++) begin
        ev.centre[k] = seed_centre(k, k < List, ev.cfg.tau_fraction, 0);
      end
      send_event(ev, -1);
      ev = random_event("all cleaned");
      for (int k = 0; k < MaxList; k++) begin
        ev.centre[k] = seed_centre(k, k < List, ev.cfg.tau_fraction, 100);
      end
      send_event(ev, -1);
    end

    reset_event = Events / 2;
    for (int i = 0; i < Events; i++) begin
      event_t ev;
      int reset_centre;
      ev = random_event($sformatf("event %0d", i));
      reset_centre = (i == reset_event) ? rand_range(1, Centres - 1) : -1;
      send_event(ev, reset_centre);
      if (cycle > Watchdog) break;
    end
    repeat (ClaimDelay + 5) @(negedge clk);

    check(tau_expected.size() == 0, $sformatf("%0d taus never came out", tau_expected.size()));
    check(result_expected.size() == 0, $sformatf(
          "%0d event results never came out", result_expected.size()));
    // two directed events, and one of the random ones cut by the reset
    check(events_sent == Events + 1, $sformatf("%0d events sent in full", events_sent));
    $display("tb_tau_resolve: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
