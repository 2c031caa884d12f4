`timescale 1ns / 1ps

module tb_tau_lists;
  import lpw_tau_pkg::*;
  import tb_unit_pkg::*;

  localparam int LargeSize = MaxList;
  localparam int SmallSize = 4;
  localparam int Sizes = 2;
  localparam int Streams = 2;
  localparam int RandomEvents = 300;
  localparam int LongestEvent = 110;
  localparam int ResetCycles = 2;
  localparam int CycleLimit = 200_000;
  localparam int PtMax = 2 ** PtWidth - 1;
  localparam int LowestPt = 1000;

  typedef enum int {
    KindRandom,
    KindTies,
    KindEqual,
    KindExact,
    KindLowest,
    KindEmpty,
    KindRising,
    KindFalling,
    KindExtreme
  } kind_e;

  localparam int Kinds = 9;

  // one stream's plan for the current event
  typedef struct {
    kind_e kind;
    int size;
    int presence;
    int base;
    bit narrow;
    int placed;
  } plan_t;

  // one word as the reference keeps it, with its arrival index since the swap
  typedef struct {
    list_entry_t entry;
    int arrival;
  } record_t;

  // situations that the stimulus must reach, counted per stream and size
  typedef struct {
    int equal_lowest;
    int below_lowest;
    int falls_off;
    int exact;
    int truncated_events;
  } cover_t;

  logic clk = 1'b0;
  logic rst_n;
  logic swap;
  list_entry_t [WordsPerBeat-1:0] seed_insert;
  list_entry_t [WordsPerBeat-1:0] target_insert;

  list_entry_t [LargeSize-1:0] seed_large;
  logic [ListCountWidth-1:0] seeds_kept_large;
  logic [InputCountWidth-1:0] seeds_truncated_large;
  list_entry_t [LargeSize-1:0] target_large;
  logic [ListCountWidth-1:0] targets_kept_large;
  logic [InputCountWidth-1:0] targets_truncated_large;

  list_entry_t [SmallSize-1:0] seed_small;
  logic [ListCountWidth-1:0] seeds_kept_small;
  logic [InputCountWidth-1:0] seeds_truncated_small;
  list_entry_t [SmallSize-1:0] target_small;
  logic [ListCountWidth-1:0] targets_kept_small;
  logic [InputCountWidth-1:0] targets_truncated_small;

  lpw_tau_lists #(
      .LIST(LargeSize)
  ) lists_large (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .seed_list(seed_large),
      .seeds_kept(seeds_kept_large),
      .seeds_truncated(seeds_truncated_large),
      .target_list(target_large),
      .targets_kept(targets_kept_large),
      .targets_truncated(targets_truncated_large)
  );

  lpw_tau_lists #(
      .LIST(SmallSize)
  ) lists_small (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .seed_list(seed_small),
      .seeds_kept(seeds_kept_small),
      .seeds_truncated(seeds_truncated_small),
      .target_list(target_small),
      .targets_kept(targets_kept_small),
      .targets_truncated(targets_truncated_small)
  );

  always #1 clk = ~clk;

  // watchdog
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "tb_tau_lists: no end after %0d cycles", CycleLimit);
  end

  // reference: every word since the swap, stably sorted by pt, one queue a stream
  record_t sorted[Streams][$];
  int arrivals[Streams];
  plan_t plan[Streams];
  int sizes[Sizes] = '{LargeSize, SmallSize};
  cover_t reached[Streams][Sizes];
  int events;
  int words;
  int cycles;
  int swap_with_insert;
  int swap_after_insert;
  int swap_back_to_back;
  bit last_insert;
  bit last_swap;

  function automatic list_entry_t make_entry(input int pt);
    list_entry_t e;
    e.valid = 1'b1;
    e.item.slot = SlotWidth'(rand32());
    e.item.particle.pv = 1'(rand32());
    e.item.particle.kind = TypeWidth'(rand32());
    e.item.particle.phi = PhiWidth'(rand32());
    e.item.particle.eta = EtaWidth'(rand32());
    e.item.particle.pt = PtWidth'(pt);
    return e;
  endfunction

  function automatic int wide_pt();
    if (chance(5)) return 1;
    if (chance(5)) return PtMax;
    return rand_range(1, PtMax);
  endfunction

  function automatic plan_t make_plan(input kind_e kind, input int size);
    plan_t p;
    p.kind = kind;
    p.size = size;
    p.presence = 100;
    p.base = rand_range(1, PtMax - 8);
    p.narrow = chance(25);
    p.placed = 0;
    case (kind)
      KindRandom: p.presence = (pick(3) == 0) ? 30 : ((pick(2) == 0) ? 70 : 100);
      KindTies: p.presence = 90;
      KindEmpty: p.presence = 0;
      KindRising: p.base = rand_range(1, 1000);
      KindFalling: p.base = rand_range(PtMax - 1000, PtMax);
      default: ;
    endcase
    return p;
  endfunction

  // one stream's two words of a cycle, lower word first
  function automatic void make_words(inout plan_t p, input int cycle,
                                     output list_entry_t word[WordsPerBeat]);
    int extra_pt[5] = '{LowestPt - 1, LowestPt, LowestPt, LowestPt + 1, LowestPt};
    int extreme_pt[4] = '{0, 1, PtMax - 1, PtMax};
    int pt;
    logic [WordsPerBeat-1:0] present;

    for (int w = 0; w < WordsPerBeat; w++) begin
      present[w] = chance(p.presence);
      case (p.kind)
        KindTies: pt = p.base + int'(pick(3));
        KindEqual: pt = p.base;
        KindRandom: pt = p.narrow ? p.base + int'(pick(8)) : wide_pt();
        KindExact: pt = p.narrow ? p.base + int'(pick(4)) : wide_pt();
        KindLowest: begin
          if (p.placed + w < p.size) pt = chance(50) ? LowestPt : rand_range(LowestPt + 1, 1200);
          else pt = extra_pt[pick(5)];
        end
        KindRising: pt = p.base + 2 * cycle + w;
        KindFalling: pt = p.base - 2 * cycle - w;
        KindExtreme: pt = extreme_pt[pick(4)];
        default: pt = wide_pt();
      endcase
      word[w] = make_entry(pt);
    end

    // exactly size words, some cycles with one word in either half
    if (p.kind == KindExact) begin
      if (p.placed >= p.size) present = '0;
      else if (p.size - p.placed >= 2 && chance(70)) present = '1;
      else present = chance(50) ? 2'b01 : 2'b10;
    end
    if (p.kind == KindLowest) present = '1;

    for (int w = 0; w < WordsPerBeat; w++) begin
      word[w].valid = present[w];
    end
    p.placed += $countones(present);
  endfunction

  // The ingest's pair order: the higher pt first, the lower word on a tie or when alone. Data
  // of an empty insert is random.
  function automatic void order_pair(input list_entry_t word[WordsPerBeat],
                                     output list_entry_t [WordsPerBeat-1:0] pair);
    bit swapped;
    swapped = word[1].valid && (!word[0].valid || word[1].item.particle.pt > word[0].item.particle.pt);
    pair[0] = swapped ? word[1] : word[0];
    pair[1] = swapped ? word[0] : word[1];
    for (int k = 0; k < WordsPerBeat; k++) begin
      if (!pair[k].valid) begin
        pair[k] = make_entry(int'(rand32()));
        pair[k].valid = 1'b0;
      end
    end
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < Streams; s++) begin
      for (int z = 0; z < Sizes; z++) begin
        if (sorted[s].size() > sizes[z]) reached[s][z].truncated_events++;
      end
      sorted[s].delete();
      arrivals[s] = 0;
    end
  endfunction

  // stable by arrival: a word goes after every one of equal or higher pt
  function automatic void model_add(input int s, input list_entry_t e);
    record_t r;
    int position;
    for (int z = 0; z < Sizes; z++) begin
      if (sorted[s].size() >= sizes[z]) begin
        if (e.item.particle.pt == sorted[s][sizes[z]-1].entry.item.particle.pt)
          reached[s][z].equal_lowest++;
        else if (e.item.particle.pt < sorted[s][sizes[z]-1].entry.item.particle.pt)
          reached[s][z].below_lowest++;
        else reached[s][z].falls_off++;
      end
    end
    r.entry   = e;
    r.arrival = arrivals[s]++;
    position  = sorted[s].size();
    for (int i = 0; i < sorted[s].size(); i++) begin
      if (sorted[s][i].entry.item.particle.pt < e.item.particle.pt ||
          (sorted[s][i].entry.item.particle.pt == e.item.particle.pt &&
           sorted[s][i].arrival > r.arrival)) begin
        position = i;
        break;
      end
    end
    sorted[s].insert(position, r);
    words++;
    for (int z = 0; z < Sizes; z++) begin
      if (sorted[s].size() == sizes[z]) reached[s][z].exact++;
    end
  endfunction

  task automatic score_list(
      input string name, input int s, input int size, input list_entry_t [LargeSize-1:0] list,
      input logic [ListCountWidth-1:0] kept, input logic [InputCountWidth-1:0] truncated);
    int expect_kept;
    int expect_truncated;
    string problem;
    expect_kept = (sorted[s].size() < size) ? sorted[s].size() : size;
    expect_truncated = sorted[s].size() - expect_kept;
    problem = "";
    for (int i = 0; i < size && problem == ""; i++) begin
      if (i < expect_kept) begin
        if (list[i] !== sorted[s][i].entry) begin
          problem = $sformatf(
              "entry %0d holds valid %b pt %0d slot %0d, expected pt %0d slot %0d",
              i,
              list[i].valid,
              list[i].item.particle.pt,
              list[i].item.slot,
              sorted[s][i].entry.item.particle.pt,
              sorted[s][i].entry.item.slot
          );
        end
      end else if (list[i].valid !== 1'b0) begin
        problem = $sformatf("entry %0d valid past %0d kept", i, expect_kept);
      end
    end
    if (problem == "" && (kept !== ListCountWidth'(expect_kept) ||
                          truncated !== InputCountWidth'(expect_truncated))) begin
      problem = $sformatf(
          "kept %0d truncated %0d, expected %0d and %0d",
          kept,
          truncated,
          expect_kept,
          expect_truncated
      );
    end
    check(problem == "", $sformatf("cycle %0d, %s list of %0d: %s", cycles, name, size, problem));
  endtask

  task automatic score();
    list_entry_t [LargeSize-1:0] wide;
    score_list("seed", 0, LargeSize, seed_large, seeds_kept_large, seeds_truncated_large);
    score_list("target", 1, LargeSize, target_large, targets_kept_large, targets_truncated_large);
    wide = '0;
    wide[SmallSize-1:0] = seed_small;
    score_list("seed", 0, SmallSize, wide, seeds_kept_small, seeds_truncated_small);
    wide[SmallSize-1:0] = target_small;
    score_list("target", 1, SmallSize, wide, targets_kept_small, targets_truncated_small);
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycles++;
    score();
  endtask

  // one cycle: the swap and both streams' words, into the lists and the reference
  task automatic drive_cycle(input bit start, input int cycle);
    list_entry_t word[Streams][WordsPerBeat];
    bit any;

    for (int s = 0; s < Streams; s++) make_words(plan[s], cycle, word[s]);
    order_pair(word[0], seed_insert);
    order_pair(word[1], target_insert);
    swap = start;

    any  = 1'b0;
    for (int s = 0; s < Streams; s++) begin
      for (int w = 0; w < WordsPerBeat; w++) any |= word[s][w].valid;
    end
    if (start) begin
      model_clear();
      events++;
      if (any) swap_with_insert++;
      if (last_insert) swap_after_insert++;
      if (last_swap) swap_back_to_back++;
    end
    for (int s = 0; s < Streams; s++) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        if (word[s][w].valid) model_add(s, word[s][w]);
      end
    end
    last_insert = any;
    last_swap   = start;
    next_cycle();
  endtask

  // one event: a swap, then its cycles
  task automatic run_event(input kind_e seed_kind, input kind_e target_kind, input int length);
    plan[0] = make_plan(seed_kind, chance(50) ? LargeSize : SmallSize);
    plan[1] = make_plan(target_kind, chance(50) ? LargeSize : SmallSize);
    for (int c = 0; c < length; c++) drive_cycle(c == 0, c);
  endtask

  function automatic int event_length();
    int roll;
    roll = int'(pick(10));
    if (roll == 0) return 1;
    if (roll == 1) return rand_range(2, 5);
    return rand_range(6, LongestEvent);
  endfunction

  initial begin
    int seed;
    int reset_event;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_xorshift32(seed);

    events = 0;
    words = 0;
    cycles = 0;
    swap_with_insert = 0;
    swap_after_insert = 0;
    swap_back_to_back = 0;
    last_insert = 1'b0;
    last_swap = 1'b0;
    swap = 1'b0;
    seed_insert = '0;
    target_insert = '0;
    for (int s = 0; s < Streams; s++) begin
      arrivals[s] = 0;
      for (int z = 0; z < Sizes; z++) reached[s][z] = '{0, 0, 0, 0, 0};
    end

    // reset asserts between edges so that a random start state is cleared at once
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();

    // directed events: each kind in both streams, full and exact lists, back-to-back swaps
    for (int k = 0; k < Kinds; k++) run_event(kind_e'(k), kind_e'((k + 3) % Kinds), 40);
    run_event(KindExact, KindExact, LongestEvent);
    run_event(KindLowest, KindLowest, LongestEvent);
    repeat (4) run_event(KindRandom, KindRandom, 1);
    run_event(KindEqual, KindTies, LongestEvent);
    run_event(KindEmpty, KindEmpty, 3);
    run_event(KindFalling, KindRising, LongestEvent);

    // random events, with one reset in mid-event
    reset_event = int'(pick(RandomEvents));
    for (int e = 0; e < RandomEvents; e++) begin
      int length;
      length  = event_length();
      plan[0] = make_plan(kind_e'(pick(Kinds)), chance(50) ? LargeSize : SmallSize);
      plan[1] = make_plan(kind_e'(pick(Kinds)), chance(50) ? LargeSize : SmallSize);
      for (int c = 0; c < length; c++) begin
        if (e == reset_event && c == length / 2) begin
          rst_n = 1'b0;
          model_clear();
          swap = 1'b0;
          seed_insert = '0;
          target_insert = '0;
          repeat (ResetCycles) next_cycle();
          rst_n = 1'b1;
        end
        drive_cycle(c == 0, c);
      end
    end

    // a last swap with nothing in it
    swap = 1'b1;
    seed_insert = '0;
    target_insert = '0;
    model_clear();
    next_cycle();
    swap = 1'b0;
    next_cycle();

    for (int s = 0; s < Streams; s++) begin
      for (int z = 0; z < Sizes; z++) begin
        check(
            reached[s][z].equal_lowest > 0 && reached[s][z].below_lowest > 0 &&
                  reached[s][z].falls_off > 0,
            $sformatf(
            "stream %0d, %0d entries: full list not met by equal, lower and higher pt", s, sizes[z]
            ));
        check(reached[s][z].exact > 0 && reached[s][z].truncated_events > 0, $sformatf(
              "stream %0d, %0d entries: no event of exactly that many or of more words", s, sizes[z]
              ));
      end
    end
    check(swap_with_insert > 0 && swap_after_insert > 0 && swap_back_to_back > 0,
          "no swap with an insert, after one or after another swap");

    if ($test$plusargs("verbose")) begin
      $display("tb_tau_lists: %0d events, %0d words, %0d cycles, reset in event %0d", events,
               words, cycles, reset_event);
      for (int s = 0; s < Streams; s++) begin
        for (int z = 0; z < Sizes; z++) begin
          $display(
              "tb_tau_lists: stream %0d, %0d entries: %0d equal, %0d below, %0d above the lowest when full, %0d exact, %0d truncated events",
              s, sizes[z], reached[s][z].equal_lowest, reached[s][z].below_lowest,
              reached[s][z].falls_off, reached[s][z].exact, reached[s][z].truncated_events);
        end
      end
      $display("tb_tau_lists: %0d swaps with an insert, %0d after one, %0d after a swap",
               swap_with_insert, swap_after_insert, swap_back_to_back);
    end
    $display("tb_tau_lists: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_tau_lists: %0d checks failed", failed);
    $finish;
  end

endmodule
