`timescale 1ns / 1ps

module tb_jet_axis;
  import lpw_jet_pkg::*;
  import tb_unit_pkg::*;

  // cycles from the sums strobe to the jet strobe, as the microarchitecture gives them
  localparam int Latency = 9;
  localparam longint MaxSum = 8388480;
  localparam longint OffsetBound = 362;
  localparam longint EtaSumLimit = longint'(1) << (SumPtEtaWidth - 1);
  localparam longint PhiSumLimit = longint'(1) << (SumPtPhiWidth - 1);
  localparam int Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n;

  logic sums_valid;
  jet_sums_t sums;
  logic jet_valid;
  logic [JetIndexWidth-1:0] jet_index;
  jet_t jet;

  lpw_jet_axis dut (
      .clk(clk),
      .rst_n(rst_n),
      .sums_valid(sums_valid),
      .sums(sums),
      .jet_valid(jet_valid),
      .jet_index(jet_index),
      .jet(jet)
  );

  always #1 clk = ~clk;

  typedef enum int {
    ModeRandom,
    ModeBound,
    ModeSmall,
    ModeHalf
  } mode_e;

  typedef struct {
    jet_sums_t sums;
    int gap;
    string label;
  } item_t;

  typedef struct {
    int cycle;
    logic [JetIndexWidth-1:0] index;
    jet_t jet;
    string label;
  } expect_t;

  item_t items[$];
  expect_t expected[$];
  int half_entries[$];
  int next_index;
  int cycle;

  // the axis rule, written from the arithmetic specification
  function automatic longint recip_entry(input int f);
    return longint'($floor(2.0 ** 26 / real'(1025 + 2 * f) + 0.5));
  endfunction

  function automatic jet_t reference(input jet_sums_t in);
    longint sum;
    longint moment_eta;
    longint moment_phi;
    longint recip;
    longint delta_eta;
    longint delta_phi;
    longint position;
    int e;
    int f;
    jet_t out;
    out = '0;
    if (!in.found) return out;

    sum = longint'(in.pt);
    moment_eta = longint'(in.pt_eta) - longint'(in.seed_eta) * sum;
    moment_phi = longint'(in.pt_phi) - longint'(in.seed_phi) * sum +
        1440 * (longint'(in.pt_up) - longint'(in.pt_down));

    e = 0;
    while ((sum >> (e + 1)) != 0) e++;
    f = int'(((sum << (22 - e)) >> 13) - 512);
    recip = recip_entry(f);
    delta_eta = (moment_eta * recip + (longint'(1) << (e + 15))) >>> (e + 16);
    delta_phi = (moment_phi * recip + (longint'(1) << (e + 15))) >>> (e + 16);

    position = longint'(in.seed_phi) + delta_phi;
    if (position >= 720) position -= 1440;
    else if (position < -720) position += 1440;

    out.found = 1'b1;
    out.pt_full = in.pt;
    out.word.pt = (sum > 65535) ? 16'hffff : PtWidth'(sum);
    out.word.saturated = sum > 65535;
    out.word.count = JetPtCountWidth'(in.count);
    out.word.eta = EtaWidth'(longint'(in.seed_eta) + delta_eta);
    out.word.phi = PhiWidth'(position);
    return out;
  endfunction

  function automatic longint rand_long(input longint low, input longint high);
    longint unsigned span;
    longint unsigned word;
    span = longint'(high - low) + 1;
    word = {rand32(), rand32()};
    return low + longint'(word % span);
  endfunction

  function automatic int trailing_zeros(input longint value);
    int count;
    count = 0;
    while (value != 0 && value[0] == 1'b0) begin
      value >>= 1;
      count++;
    end
    return count;
  endfunction

  // random sum with e drawn first, so that every exponent is well covered
  function automatic longint random_sum();
    int e;
    longint low;
    e   = rand_range(0, 22);
    low = longint'(1) << e;
    return rand_long(low, (2 * low - 1 < MaxSum) ? 2 * low - 1 : MaxSum);
  endfunction

  function automatic longint random_moment(input mode_e mode, input longint sum);
    case (mode)
      ModeBound: return chance(50) ? OffsetBound * sum : -OffsetBound * sum;
      ModeSmall: return rand_long(-3 * sum, 3 * sum);
      default: return rand_long(-OffsetBound * sum, OffsetBound * sum);
    endcase
  endfunction

  // One jet from its sum and moments. E and F follow from the moments, with a moment moved
  // to the seed's side when the sum would leave its field.
  function automatic void add_jet(input longint sum, input longint moment_eta,
                                  input longint moment_phi, input int gap, input string label);
    item_t item;
    longint eta_sum;
    longint phi_sum;
    longint up;
    longint down;
    int seed_eta;
    int seed_phi;

    seed_eta = rand_range(-2048, 2047);
    seed_phi = chance(80) ? rand_range(-720, 719) : rand_range(-1024, 1023);
    up = 0;
    down = 0;
    if (chance(30)) begin
      up   = rand_long(0, sum);
      down = rand_long(0, sum - up);
    end

    eta_sum = moment_eta + longint'(seed_eta) * sum;
    if (eta_sum < -EtaSumLimit || eta_sum >= EtaSumLimit) begin
      moment_eta = -moment_eta;
      eta_sum = moment_eta + longint'(seed_eta) * sum;
    end
    phi_sum = moment_phi + longint'(seed_phi) * sum - 1440 * (up - down);
    if (phi_sum < -PhiSumLimit || phi_sum >= PhiSumLimit) begin
      up = 0;
      down = 0;
      phi_sum = moment_phi + longint'(seed_phi) * sum;
    end
    if (phi_sum < -PhiSumLimit || phi_sum >= PhiSumLimit) begin
      moment_phi = -moment_phi;
      phi_sum = moment_phi + longint'(seed_phi) * sum;
    end

    item.sums = '{
        found: 1'b1,
        index: JetIndexWidth'(next_index),
        seed_eta: EtaWidth'(seed_eta),
        seed_phi: PhiWidth'(seed_phi),
        pt: SumPtWidth'(sum),
        pt_eta: SumPtEtaWidth'(eta_sum),
        pt_phi: SumPtPhiWidth'(phi_sum),
        pt_up: SumPtWidth'(up),
        pt_down: SumPtWidth'(down),
        count: ParticleCountWidth'(rand_range(1, MaxCandidates))
    };
    item.gap = gap;
    item.label = label;
    items.push_back(item);
    next_index = (next_index + 1) % MaxJets;
  endfunction

  function automatic void add_null(input int gap);
    item_t item;
    item.sums = {rand32(), rand32(), rand32(), rand32(), rand32()};
    item.sums.found = 1'b0;
    item.sums.index = JetIndexWidth'(next_index);
    item.gap = gap;
    item.label = "null jet";
    items.push_back(item);
    next_index = (next_index + 1) % MaxJets;
  endfunction

  function automatic void add_sum(input longint sum, input mode_e mode, input int gap,
                                  input string label);
    add_jet(sum, random_moment(mode, sum), random_moment(mode, sum), gap, label);
  endfunction

  // M R lands exactly on a half when R has at least 7 trailing zeros and M is an odd
  // multiple of 2^(e+15-v), which stays inside the bound only for those entries
  function automatic void add_half(input int gap);
    int f;
    int e;
    int zeros;
    longint sum;
    longint step;
    longint odd_limit;
    longint moment[2];
    for (int attempt = 0; attempt < 100; attempt++) begin
      f = half_entries[pick(half_entries.size())];
      e = rand_range(0, 22);
      if (e >= 9) begin
        sum = longint'(512 + f) << (e - 9);
        sum += rand_long(0, (longint'(1) << (e - 9)) - 1);
      end else if (f % (1 << (9 - e)) == 0) begin
        sum = longint'(512 + f) >> (9 - e);
      end else begin
        continue;
      end
      if (sum > MaxSum) continue;
      zeros = trailing_zeros(recip_entry(f));
      step = longint'(1) << (e + 15 - zeros);
      odd_limit = (OffsetBound * sum) / step;
      if (odd_limit < 1) continue;
      for (int k = 0; k < 2; k++) begin
        moment[k] = step * (2 * rand_long(0, (odd_limit - 1) / 2) + 1);
        if (chance(50)) moment[k] = -moment[k];
      end
      add_jet(sum, moment[0], moment[1], gap, "rounding half");
      return;
    end
    fail("no sum found for a rounding half");
  endfunction

  function automatic int random_gap();
    return chance(40) ? 3 : rand_range(0, 6);
  endfunction

  function automatic void build_items();
    longint edges[$];
    edges = '{
        1,
        2,
        3,
        255,
        256,
        511,
        512,
        513,
        1023,
        65535,
        65536,
        65537,
        4194303,
        4194304,
        8388479,
        8388480
    };
    for (int e = 1; e <= 22; e++) begin
      edges.push_back(longint'(1) << e);
      edges.push_back((longint'(1) << e) - 1);
      edges.push_back((longint'(1) << e) + 1);
    end

    foreach (edges[i]) begin
      for (int mode = ModeRandom; mode <= ModeSmall; mode++) begin
        repeat (4) add_sum(edges[i], mode_e'(mode), random_gap(), $sformatf("sum %0d", edges[i]));
      end
    end
    repeat (400) add_half(random_gap());
    repeat (3000) begin
      if (chance(10)) add_null(random_gap());
      else add_sum(random_sum(), chance(15) ? ModeBound : ModeRandom, random_gap(), "random");
    end

    // back to back, as fast as the pipeline takes them
    repeat (300) add_sum(random_sum(), ModeRandom, 0, "back to back");
  endfunction

  // drive
  task automatic send(input item_t item);
    @(negedge clk);
    sums_valid = 1'b1;
    sums = item.sums;
    expected.push_back('{cycle: cycle + Latency, index: item.sums.index,
                       jet: reference(item.sums), label: item.label});
    @(negedge clk);
    sums_valid = 1'b0;
    sums = {rand32(), rand32(), rand32(), rand32(), rand32()};
    repeat (item.gap) @(negedge clk);
  endtask

  // score
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && jet_valid) begin
      if (expected.size() == 0) begin
        fail($sformatf("cycle %0d: jet with none expected", cycle));
      end else begin
        expect_t want;
        want = expected.pop_front();
        check(cycle == want.cycle, $sformatf(
              "%s: jet at cycle %0d, expected at %0d", want.label, cycle, want.cycle));
        check(jet_index == want.index, $sformatf(
              "%s: index %0d, expected %0d", want.label, jet_index, want.index));
        check(jet == want.jet, $sformatf(
              "%s: jet found %0b pt %0d word %h, expected found %0b pt %0d word %h",
              want.label,
              jet.found,
              jet.pt_full,
              jet.word,
              want.jet.found,
              want.jet.pt_full,
              want.jet.word
              ));
      end
    end
  end

  initial begin
    int seed;
    int reset_at;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_xorshift64(64'h6a09_e667_f3bc_c908 ^ longint'(seed));
    next_index = 0;
    cycle = 0;
    for (int f = 0; f < (1 << RecipIndexWidth); f++) begin
      if (trailing_zeros(recip_entry(f)) >= 7) half_entries.push_back(f);
    end
    build_items();

    rst_n = 1'b0;
    sums_valid = 1'b0;
    sums = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // a core reset in mid-stream takes every jet in flight with it
    reset_at = items.size() / 2;
    for (int i = 0; i < items.size(); i++) begin
      if (i == reset_at) begin
        repeat (rand_range(
            1, Latency - 1
        )) begin
          @(negedge clk);
          add_sum(random_sum(), ModeRandom, 0, "lost in reset");
          void'(items.pop_back());
          sums_valid = 1'b1;
          sums = {rand32(), rand32(), rand32(), rand32(), rand32()};
        end
        rst_n = 1'b0;
        sums_valid = 1'b0;
        expected.delete();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
      send(items[i]);
      if (cycle > Watchdog) break;
    end
    repeat (Latency + 5) @(negedge clk);

    check(expected.size() == 0, $sformatf("%0d jets never came out", expected.size()));
    $display("tb_jet_axis: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
