`timescale 1ns / 1ps

module tb_tau_ingest;
  import lpw_tau_pkg::*;
  import tb_unit_pkg::*;

  localparam int LargeSize = MaxParticles;
  localparam int SmallSize = 32;
  localparam int Sizes = 2;
  localparam int RandomEvents = 240;
  localparam int ResetCycles = 3;
  localparam int CycleLimit = 100_000;
  localparam int DiscardDelay = 3;
  localparam int PtMax = 2 ** PtWidth - 1;

  typedef enum int {
    KindRandom,
    KindFull,
    KindExact,
    KindOverlong,
    KindSingle,
    KindNull,
    KindSparse
  } kind_e;

  localparam int Kinds = 7;

  typedef enum int {
    StateIdle,
    StateOpen,
    StateDiscard
  } state_e;

  // one beat of the upstream link, after its idle cycles
  typedef struct {
    int gap;
    candidate_t [WordsPerBeat-1:0] word;
    bit last;
  } beat_t;

  // what the ingest must present in one cycle
  typedef struct packed {
    store_write_t [Sizes-1:0][WordsPerBeat-1:0] write;
    list_entry_t [Sizes-1:0][WordsPerBeat-1:0] seed;
    list_entry_t [Sizes-1:0][WordsPerBeat-1:0] target;
    discard_count_t discard;
  } expect_t;

  // one accepted event and what it must carry into its context
  class event_c;
    int start;
    int seq;
    tau_cfg_t cfg;
    bit overlong;
    int particles_in;
    int below_cut;
    int truncated[Sizes];
    int stored[Sizes];
    int seeds_in[Sizes];
    int targets_in[Sizes];

    function new(input int start_cycle, input int number, input tau_cfg_t configuration);
      start = start_cycle;
      seq = number;
      cfg = configuration;
      overlong = 1'b0;
      particles_in = 0;
      below_cut = 0;
      for (int z = 0; z < Sizes; z++) begin
        truncated[z] = 0;
        stored[z] = 0;
        seeds_in[z] = 0;
        targets_in[z] = 0;
      end
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic s_axis_tvalid;
  logic [BeatWidth-1:0] s_axis_tdata;
  logic s_axis_tlast;
  tau_cfg_t cfg_next;

  logic ready[Sizes];
  logic event_start[Sizes];
  logic [SeqWidth-1:0] event_seq[Sizes];
  discard_count_t discard_count[Sizes];
  store_write_t [WordsPerBeat-1:0] store_write[Sizes];
  list_entry_t [WordsPerBeat-1:0] seed_insert[Sizes];
  list_entry_t [WordsPerBeat-1:0] target_insert[Sizes];
  logic swap[Sizes];
  tau_ctx_t ctx[Sizes];

  lpw_tau_ingest #(
      .PARTICLES(LargeSize)
  ) ingest_large (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(ready[0]),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .event_start(event_start[0]),
      .event_seq(event_seq[0]),
      .discard_count(discard_count[0]),
      .store_write(store_write[0]),
      .seed_insert(seed_insert[0]),
      .target_insert(target_insert[0]),
      .swap(swap[0]),
      .ctx(ctx[0])
  );

  lpw_tau_ingest #(
      .PARTICLES(SmallSize)
  ) ingest_small (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(ready[1]),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .event_start(event_start[1]),
      .event_seq(event_seq[1]),
      .discard_count(discard_count[1]),
      .store_write(store_write[1]),
      .seed_insert(seed_insert[1]),
      .target_insert(target_insert[1]),
      .swap(swap[1]),
      .ctx(ctx[1])
  );

  always #1 clk = ~clk;

  // watchdog
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "tb_tau_ingest: no end after %0d cycles", CycleLimit);
  end

  int sizes[Sizes] = '{LargeSize, SmallSize};

  // upstream link
  beat_t beats[$];

  // reference
  expect_t expected[int];
  event_c swaps[int];
  event_c current;
  state_e state;
  int cycle;
  int last_start;
  int since_reset;
  int seq;

  // situations that the stimulus must reach
  int truncated_events[Sizes];
  int overlong_events;
  int discarded_particles;
  int back_to_back;
  int back_to_back_new_cfg;
  int swap_with_write;
  int events_closed;
  int seeds_both;
  int targets_both;
  int ties;

  function automatic tau_cfg_t random_cfg();
    tau_cfg_t c;
    logic [$bits(tau_cfg_t)+31:0] bits;
    for (int i = 0; i < $bits(tau_cfg_t); i += 32) bits[i+:32] = rand32();
    c = bits[$bits(tau_cfg_t)-1:0];
    c.particle_pt = chance(20) ? '0 : PtWidth'(rand_range(1, 60));
    c.seed_types = 8'(rand32()) & LegalTypes;
    c.seed_pt = PtWidth'(rand_range(0, 80));
    for (int g = 0; g < TargetKinds; g++) begin
      c.target[g].enable = chance(75);
      c.target[g].pt = PtWidth'(rand_range(0, 80));
    end
    return c;
  endfunction

  function automatic candidate_t make_word(input int null_percent);
    candidate_t w;
    w = {rand32(), rand32()};
    if (chance(null_percent)) begin
      w.particle.pt = '0;
    end else begin
      case (pick(
          6
      ))
        0, 1: w.particle.pt = PtWidth'(rand_range(1, 100));
        2: w.particle.pt = PtWidth'(rand_range(1, 12));
        3: w.particle.pt = PtWidth'(chance(50) ? PtMax : rand_range(1, PtMax));
        default: w.particle.pt = PtWidth'(rand_range(20, 90));
      endcase
    end
    w.particle.kind = chance(85) ? TypeWidth'(rand_range(1, 5)) :
        TypeWidth'(chance(33) ? 0 : rand_range(6, 7));
    return w;
  endfunction

  function automatic void push_beat(input int gap, input int null_percent, input bit last);
    beat_t b;
    b.gap = gap;
    for (int w = 0; w < WordsPerBeat; w++) b.word[w] = make_word(null_percent);
    b.last = last;
    beats.push_back(b);
  endfunction

  // one event's beats; a first beat with no gap waits for the ingest, so it lands on cycle 86
  function automatic void add_event(input kind_e kind);
    int first_gap;
    int count;
    int null_percent;
    int gap_percent;

    first_gap = chance(50) ? 0 : rand_range(1, 30);
    null_percent = chance(30) ? 0 : rand_range(1, 40);
    gap_percent = 0;
    count = rand_range(1, SlotCycles);
    case (kind)
      KindRandom: gap_percent = chance(50) ? 0 : rand_range(1, 30);
      KindFull: begin
        count = SlotCycles;
        null_percent = 0;
      end
      KindExact: count = SlotCycles;
      KindOverlong: begin
        count = SlotCycles + rand_range(1, 20);
        gap_percent = chance(50) ? 0 : 10;
      end
      KindSingle: count = 1;
      KindNull: null_percent = 100;
      KindSparse: gap_percent = 60;
      default: ;
    endcase

    for (int b = 0; b < count; b++) begin
      int gap;
      gap = (b == 0) ? first_gap : (chance(gap_percent) ? rand_range(1, 4) : 0);
      push_beat(gap, null_percent, b == count - 1);
    end
  endfunction

  function automatic expect_t expect_at(input int at);
    if (!expected.exists(at)) expected[at] = '0;
    return expected[at];
  endfunction

  function automatic logic seed_test(input tau_cfg_t c, input particle_t p);
    return c.seed_types[p.kind] && p.pt >= c.seed_pt;
  endfunction

  function automatic logic target_test(input tau_cfg_t c, input particle_t p);
    int g;
    case (p.kind)
      TypeElectron: g = TargetElectron;
      TypeMuon: g = TargetMuon;
      TypePhoton: g = TargetPhoton;
      default: return 1'b0;
    endcase
    return c.target[g].enable && p.pt >= c.target[g].pt;
  endfunction

  // the higher pt first, the lower word on a tie, a lone entry first
  function automatic void place_pair(input logic [WordsPerBeat-1:0] member,
                                     input list_item_t [WordsPerBeat-1:0] item,
                                     output list_entry_t [WordsPerBeat-1:0] pair);
    pair = '0;
    if (member[0] && member[1]) begin
      if (item[1].particle.pt > item[0].particle.pt) begin
        pair[0] = '{1'b1, item[1]};
        pair[1] = '{1'b1, item[0]};
      end else begin
        if (item[1].particle.pt == item[0].particle.pt) ties++;
        pair[0] = '{1'b1, item[0]};
        pair[1] = '{1'b1, item[1]};
      end
    end else if (member[0]) begin
      pair[0] = '{1'b1, item[0]};
    end else if (member[1]) begin
      pair[0] = '{1'b1, item[1]};
    end
  endfunction

  // an accepted beat of an open event
  function automatic void model_beat(input candidate_t [WordsPerBeat-1:0] word);
    expect_t e;
    e = expect_at(cycle + IngestStages);
    for (int z = 0; z < Sizes; z++) begin
      logic [WordsPerBeat-1:0] seeds;
      logic [WordsPerBeat-1:0] targets;
      list_item_t [WordsPerBeat-1:0] item;
      int writes;
      seeds = '0;
      targets = '0;
      item = '0;
      writes = 0;
      for (int w = 0; w < WordsPerBeat; w++) begin
        particle_t p;
        p = word[w].particle;
        if (p.pt == 0) continue;
        if (z == 0) current.particles_in++;
        if (p.pt < current.cfg.particle_pt) begin
          if (z == 0) current.below_cut++;
          continue;
        end
        if (current.stored[z] >= sizes[z]) begin
          current.truncated[z]++;
          continue;
        end
        item[w].slot = SlotWidth'(current.stored[z]);
        item[w].particle = p;
        e.write[z][writes] = '{1'b1, item[w].slot, p};
        writes++;
        current.stored[z]++;
        seeds[w]   = seed_test(current.cfg, p);
        targets[w] = target_test(current.cfg, p);
        current.seeds_in[z] += int'(seeds[w]);
        current.targets_in[z] += int'(targets[w]);
      end
      if (seeds == '1) seeds_both++;
      if (targets == '1) targets_both++;
      place_pair(seeds, item, e.seed[z]);
      place_pair(targets, item, e.target[z]);
    end
    expected[cycle+IngestStages] = e;
  endfunction

  function automatic void model_discard(input candidate_t [WordsPerBeat-1:0] word);
    expect_t e;
    int count;
    count = 0;
    for (int w = 0; w < WordsPerBeat; w++) count += int'(word[w].particle.pt != 0);
    discarded_particles += count;
    e = expect_at(cycle + DiscardDelay);
    e.discard = discard_count_t'(count);
    expected[cycle+DiscardDelay] = e;
  endfunction

  function automatic void model_close();
    for (int z = 0; z < Sizes; z++) begin
      if (current.truncated[z] > 0) truncated_events[z]++;
    end
    if (current.overlong) overlong_events++;
    events_closed++;
    state = StateIdle;
  endfunction

  function automatic void model_reset();
    expected.delete();
    swaps.delete();
    state = StateIdle;
    last_start = -SlotCycles;
    since_reset = 0;
    seq = 0;
  endfunction

  // the written slots of one size, in slot order
  function automatic void written(input store_write_t [WordsPerBeat-1:0] write,
                                  output store_write_t [WordsPerBeat-1:0] sorted);
    int n;
    sorted = '0;
    n = 0;
    for (int w = 0; w < WordsPerBeat; w++) begin
      if (write[w].valid) sorted[n++] = write[w];
    end
    if (n == WordsPerBeat && sorted[0].slot > sorted[1].slot) sorted = {sorted[0], sorted[1]};
  endfunction

  function automatic string pair_problem(input string name,
                                         input list_entry_t [WordsPerBeat-1:0] got,
                                         input list_entry_t [WordsPerBeat-1:0] want);
    for (int k = 0; k < WordsPerBeat; k++) begin
      if (got[k].valid !== want[k].valid || (want[k].valid && got[k].item !== want[k].item)) begin
        return $sformatf(
            "%s insert %0d valid %b pt %0d slot %0d, expected valid %b pt %0d slot %0d",
            name,
            k,
            got[k].valid,
            got[k].item.particle.pt,
            got[k].item.slot,
            want[k].valid,
            want[k].item.particle.pt,
            want[k].item.slot
        );
      end
    end
    return "";
  endfunction

  function automatic string ctx_problem(input int z, input event_c e, input tau_ctx_t c);
    ingest_count_t count;
    count.particles_in = InputCountWidth'(e.particles_in);
    count.below_cut = InputCountWidth'(e.below_cut);
    count.truncated = InputCountWidth'(e.truncated[z]);
    count.stored = InputCountWidth'(e.stored[z]);
    count.seeds_in = InputCountWidth'(e.seeds_in[z]);
    count.targets_in = InputCountWidth'(e.targets_in[z]);
    if (c.cfg !== e.cfg) return "configuration differs from the event's own";
    if (c.seq !== SeqWidth'(e.seq)) return $sformatf("seq %0d, expected %0d", c.seq, e.seq);
    if (c.overlong !== e.overlong)
      return $sformatf("overlong %b, expected %b", c.overlong, e.overlong);
    if (c.count !== count) begin
      return $sformatf(
          "counts in %0d below %0d truncated %0d stored %0d seeds %0d targets %0d, expected %0d %0d %0d %0d %0d %0d",
          c.count.particles_in,
          c.count.below_cut,
          c.count.truncated,
          c.count.stored,
          c.count.seeds_in,
          c.count.targets_in,
          count.particles_in,
          count.below_cut,
          count.truncated,
          count.stored,
          count.seeds_in,
          count.targets_in
      );
    end
    return "";
  endfunction

  // every output of the cycle against the reference
  task automatic score();
    expect_t e;
    e = expected.exists(cycle) ? expected[cycle] : '0;
    for (int z = 0; z < Sizes; z++) begin
      store_write_t [WordsPerBeat-1:0] got;
      string problem;
      string where;
      where = $sformatf("cycle %0d, %0d particles", cycle, sizes[z]);

      written(store_write[z], got);
      problem = "";
      for (int k = 0; k < WordsPerBeat && problem == ""; k++) begin
        if (got[k].valid !== e.write[z][k].valid ||
            (e.write[z][k].valid && got[k] !== e.write[z][k])) begin
          problem = $sformatf(
              "store write %0d valid %b slot %0d pt %0d, expected valid %b slot %0d pt %0d",
              k,
              got[k].valid,
              got[k].slot,
              got[k].particle.pt,
              e.write[z][k].valid,
              e.write[z][k].slot,
              e.write[z][k].particle.pt
          );
        end
      end
      if (problem == "") problem = pair_problem("seed", seed_insert[z], e.seed[z]);
      if (problem == "") problem = pair_problem("target", target_insert[z], e.target[z]);
      if (problem == "" && discard_count[z] !== e.discard) begin
        problem = $sformatf("discard count %0d, expected %0d", discard_count[z], e.discard);
      end
      if (problem == "" && swap[z] !== swaps.exists(cycle)) begin
        problem = $sformatf("swap %b, expected %b", swap[z], swaps.exists(cycle));
      end
      if (problem == "" && swaps.exists(cycle)) begin
        problem = ctx_problem(z, swaps[cycle], ctx[z]);
        if (problem == "" && expected.exists(cycle) && e.write[z][0].valid) swap_with_write++;
      end
      check(problem == "", $sformatf("%s: %s", where, problem));
    end
    expected.delete(cycle);
    swaps.delete(cycle);
  endtask

  // one cycle: score the outputs, drive the link, and model what the ingest takes
  task automatic step(input bit change_cfg);
    bit accept;
    bit ready_expected;
    beat_t b;

    score();

    if (change_cfg || chance(4)) cfg_next = random_cfg();

    s_axis_tvalid = 1'b0;
    s_axis_tdata  = {rand32(), rand32(), rand32(), rand32()};
    s_axis_tlast  = 1'(rand32());
    if (beats.size() > 0) begin
      if (beats[0].gap > 0) begin
        beats[0].gap--;
      end else begin
        s_axis_tvalid = 1'b1;
        s_axis_tdata  = beats[0].word;
        s_axis_tlast  = beats[0].last;
      end
    end

    #0;
    ready_expected = since_reset >= 1 && (state != StateIdle || cycle - last_start >= SlotCycles);
    check(ready[0] === ready_expected && ready[1] === ready_expected, $sformatf(
          "cycle %0d: tready %b %b, expected %b", cycle, ready[0], ready[1], ready_expected));
    accept = s_axis_tvalid && ready_expected;

    for (int z = 0; z < Sizes; z++) begin
      check(event_start[z] === (accept && state == StateIdle), $sformatf(
            "cycle %0d: event_start %b", cycle, event_start[z]));
      if (accept && state == StateIdle) begin
        check(event_seq[z] === SeqWidth'(seq), $sformatf(
              "cycle %0d: event_seq %0d, expected %0d", cycle, event_seq[z], seq));
      end
    end

    if (accept) begin
      b = beats.pop_front();
      if (state == StateIdle) begin
        if (cycle - last_start == SlotCycles && events_closed > 0) begin
          back_to_back++;
          if (cfg_next != current.cfg) back_to_back_new_cfg++;
        end
        current = new(cycle, seq, cfg_next);
        swaps[cycle+TimeSwap] = current;
        last_start = cycle;
        seq++;
        state = StateOpen;
      end
      if (state == StateOpen) model_beat(b.word);
      else model_discard(b.word);
      if (b.last) model_close();
    end
    if (state == StateOpen && cycle - current.start == TimeClose) begin
      current.overlong = 1'b1;
      state = StateDiscard;
    end

    @(negedge clk);
    cycle++;
    since_reset++;
  endtask

  initial begin
    int seed;
    int reset_event;
    bit reset_done;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_xorshift32(seed);

    for (int z = 0; z < Sizes; z++) truncated_events[z] = 0;
    overlong_events = 0;
    discarded_particles = 0;
    back_to_back = 0;
    back_to_back_new_cfg = 0;
    swap_with_write = 0;
    events_closed = 0;
    seeds_both = 0;
    targets_both = 0;
    ties = 0;
    cycle = 0;
    reset_done = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    cfg_next = TauCfgDefault;
    model_reset();

    // directed events first: every kind, then full events back to back
    for (int k = 0; k < Kinds; k++) add_event(kind_e'(k));
    repeat (3) add_event(KindFull);
    add_event(KindOverlong);
    add_event(KindFull);
    for (int e = 0; e < RandomEvents; e++) add_event(kind_e'(pick(Kinds)));
    reset_event = 20 + int'(pick(RandomEvents - 40));

    // reset asserts between edges so that a random start state is cleared at once
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    @(negedge clk);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (beats.size() > 0) begin
      if (!reset_done && events_closed >= reset_event && state == StateOpen && chance(5)) begin
        // reset in mid-event, after scoring the cycle; the rest of the event is dropped
        score();
        rst_n = 1'b0;
        s_axis_tvalid = 1'b0;
        while (beats.size() > 0 && !beats[0].last) void'(beats.pop_front());
        if (beats.size() > 0) void'(beats.pop_front());
        model_reset();
        repeat (ResetCycles) begin
          @(negedge clk);
          cycle++;
          score();
        end
        rst_n = 1'b1;
        reset_done = 1'b1;
      end
      step(state == StateIdle && chance(30));
    end
    repeat (TimeSwap + 2) step(1'b0);

    check(truncated_events[0] > 0 && truncated_events[1] > 0, "no event truncated at both sizes");
    check(overlong_events > 0 && discarded_particles > 0,
          "no overlong event with discarded particles");
    check(back_to_back > 0 && back_to_back_new_cfg > 0,
          "no first beat at cycle 86, or none with a new configuration");
    check(reset_done, "no reset in mid-event");
    check(swap_with_write > 0, "no store write of the next event in a swap cycle");
    check(seeds_both > 0 && targets_both > 0 && ties > 0,
          "no beat with two seeds, two targets or a tie");

    if ($test$plusargs("verbose")) begin
      $display("tb_tau_ingest: %0d events, %0d cycles, %0d overlong, %0d and %0d truncated",
               events_closed, cycle, overlong_events, truncated_events[0], truncated_events[1]);
      $display(
          "tb_tau_ingest: %0d back to back, %0d of them with a new configuration, %0d swaps with a write",
          back_to_back, back_to_back_new_cfg, swap_with_write);
      $display(
          "tb_tau_ingest: %0d discarded particles, %0d beats with two seeds, %0d with two targets, %0d ties",
          discarded_particles, seeds_both, targets_both, ties);
    end
    $display("tb_tau_ingest: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_tau_ingest: %0d checks failed", failed);
    $finish;
  end

endmodule
