`timescale 1ns / 1ps

module tb_jet_sorter;
  import lpw_jet_pkg::*;
  import tb_unit_pkg::*;

  localparam int LargeSize = MaxCandidates;
  localparam int SmallSize = 32;
  localparam int Sizes = 2;
  localparam int EventBeats = SlotCycles;
  localparam int RandomEvents = 120;
  localparam int ResetCycles = 2;
  localparam int PtMax = 2 ** PtWidth - 1;
  localparam int LowestPt = 1000;

  typedef enum int {
    KindRandom,
    KindTies,
    KindEqual,
    KindExact,
    KindFull,
    KindLowest,
    KindEmpty,
    KindShort
  } kind_e;

  typedef struct packed {
    logic [WordsPerBeat-1:0] present;
    particle_t [WordsPerBeat-1:0] word;
  } beat_t;

  // situations that the directed events must reach, counted per size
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
  entry_t [WordsPerBeat-1:0] insert;

  entry_t [LargeSize-1:0] list_large;
  logic [ParticleCountWidth-1:0] kept_large;
  logic [InputCountWidth-1:0] truncated_large;
  entry_t [SmallSize-1:0] list_small;
  logic [ParticleCountWidth-1:0] kept_small;
  logic [InputCountWidth-1:0] truncated_small;
  entry_t [LargeSize-1:0] list_small_wide;

  lpw_jet_sorter #(
      .CANDIDATES(LargeSize)
  ) sorter_large (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert(insert),
      .list(list_large),
      .kept(kept_large),
      .truncated(truncated_large)
  );

  lpw_jet_sorter #(
      .CANDIDATES(SmallSize)
  ) sorter_small (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert(insert),
      .list(list_small),
      .kept(kept_small),
      .truncated(truncated_small)
  );

  always #1 clk = ~clk;

  always_comb begin
    list_small_wide = '0;
    list_small_wide[SmallSize-1:0] = list_small;
  end

  // stimulus, one beat a cycle, a swap on each event's first beat
  beat_t beats[$];
  bit starts[$];
  bit resets[$];

  // reference: every particle since the swap, stably sorted by pt
  particle_t sorted[$];
  int sizes[Sizes] = '{LargeSize, SmallSize};
  cover_t reached[Sizes];
  int events;
  int particles;
  int swap_with_insert;
  int back_to_back;
  int cycles;
  logic [WordsPerBeat-1:0] last_present;

  function automatic particle_t make_particle(input int pt);
    particle_t p;
    p.pt = PtWidth'(pt);
    p.eta = EtaWidth'(rand32());
    p.phi = PhiWidth'(rand32());
    p.pt_eta = PtEtaWidth'({rand32(), rand32()});
    p.pt_phi = PtPhiWidth'({rand32(), rand32()});
    return p;
  endfunction

  function automatic void push_beat(input bit start, input logic [WordsPerBeat-1:0] present,
                                    input int pt_low, input int pt_high);
    beat_t b;
    b.present = present;
    b.word[0] = make_particle(pt_low);
    b.word[1] = make_particle(pt_high);
    beats.push_back(b);
    starts.push_back(start);
    resets.push_back(1'b0);
  endfunction

  function automatic int wide_pt();
    if (chance(5)) return 1;
    if (chance(5)) return PtMax;
    return rand_range(1, PtMax);
  endfunction

  // one event: its beats, then idle beats up to the next swap
  function automatic void add_event(input kind_e kind, input int size);
    int count;
    int presence;
    int base;
    bit narrow;
    int placed;
    int pt[WordsPerBeat];
    logic [WordsPerBeat-1:0] present;
    int extra_pt[5] = '{LowestPt - 1, LowestPt, LowestPt, LowestPt + 1, LowestPt};

    count = EventBeats;
    presence = 100;
    base = rand_range(1, PtMax - 8);
    narrow = chance(25);
    case (kind)
      KindRandom: begin
        count = rand_range(1, EventBeats);
        presence = (pick(3) == 0) ? 30 : ((pick(2) == 0) ? 70 : 100);
      end
      KindTies: presence = 90;
      KindEmpty: begin
        count = rand_range(1, 8);
        presence = 0;
      end
      KindShort: count = rand_range(1, 3);
      default: ;
    endcase

    placed = 0;
    for (int c = 0; c < count; c++) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        present[w] = chance(presence);
        case (kind)
          KindTies: pt[w] = base + int'(pick(3));
          KindEqual: pt[w] = base;
          KindRandom, KindShort: pt[w] = narrow ? base + int'(pick(8)) : wide_pt();
          KindExact: pt[w] = narrow ? base + int'(pick(4)) : wide_pt();
          KindLowest: begin
            if (placed + w < size) pt[w] = chance(50) ? LowestPt : rand_range(LowestPt + 1, 1200);
            else pt[w] = extra_pt[pick(5)];
          end
          default: pt[w] = wide_pt();
        endcase
      end

      // exactly size particles, some beats with one word in either half
      if (kind == KindExact) begin
        if (size - placed >= 2 && chance(70)) present = '1;
        else present = chance(50) ? 2'b01 : 2'b10;
      end
      if (kind == KindLowest) present = '1;

      push_beat(c == 0, present, pt[0], pt[1]);
      placed += $countones(present);
      if (kind == KindExact && placed == size) break;
    end

    repeat (chance(50) ? 0 : rand_range(1, 12)) push_beat(1'b0, '0, 1, 1);
  endfunction

  // the ingest puts the higher pt first, the lower word on a tie or when alone
  function automatic void present_beat(input beat_t b);
    bit swapped;
    swapped = b.present[1] && (!b.present[0] || b.word[1].pt > b.word[0].pt);
    insert[0].valid = swapped ? 1'b1 : b.present[0];
    insert[0].particle = swapped ? b.word[1] : b.word[0];
    insert[1].valid = swapped ? b.present[0] : b.present[1];
    insert[1].particle = swapped ? b.word[0] : b.word[1];
    for (int w = 0; w < WordsPerBeat; w++) begin
      if (!insert[w].valid) insert[w].particle = make_particle(int'(rand32()));
    end
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < Sizes; s++) begin
      if (sorted.size() > sizes[s]) reached[s].truncated_events++;
    end
    sorted.delete();
  endfunction

  // stable: a new particle goes after every one of equal pt
  function automatic void model_add(input particle_t p);
    int position;
    for (int s = 0; s < Sizes; s++) begin
      if (sorted.size() >= sizes[s]) begin
        if (p.pt == sorted[sizes[s]-1].pt) reached[s].equal_lowest++;
        else if (p.pt < sorted[sizes[s]-1].pt) reached[s].below_lowest++;
        else reached[s].falls_off++;
      end
    end
    position = sorted.size();
    for (int i = 0; i < sorted.size(); i++) begin
      if (sorted[i].pt < p.pt) begin
        position = i;
        break;
      end
    end
    sorted.insert(position, p);
    particles++;
    for (int s = 0; s < Sizes; s++) begin
      if (sorted.size() == sizes[s]) reached[s].exact++;
    end
  endfunction

  function automatic void model_step(input bit start, input beat_t b);
    if (start) begin
      model_clear();
      events++;
      if (b.present != '0) swap_with_insert++;
      if (last_present != '0) back_to_back++;
    end
    for (int w = 0; w < WordsPerBeat; w++) begin
      if (b.present[w]) model_add(b.word[w]);
    end
    last_present = b.present;
  endfunction

  task automatic score_size(input int size, input entry_t [LargeSize-1:0] list,
                            input logic [ParticleCountWidth-1:0] kept,
                            input logic [InputCountWidth-1:0] truncated);
    int expect_kept;
    int expect_truncated;
    string problem;
    expect_kept = (sorted.size() < size) ? sorted.size() : size;
    expect_truncated = sorted.size() - expect_kept;
    problem = "";
    for (int i = 0; i < size && problem == ""; i++) begin
      if (i < expect_kept) begin
        if (list[i].valid !== 1'b1 || list[i].particle !== sorted[i]) begin
          problem = $sformatf(
              "entry %0d holds valid %b pt %0d, expected pt %0d",
              i,
              list[i].valid,
              list[i].particle.pt,
              sorted[i].pt
          );
        end
      end else if (list[i].valid !== 1'b0) begin
        problem = $sformatf("entry %0d valid past %0d kept", i, expect_kept);
      end
    end
    if (problem == "" && (kept !== ParticleCountWidth'(expect_kept) ||
                          truncated !== InputCountWidth'(expect_truncated))) begin
      problem = $sformatf(
          "kept %0d truncated %0d, expected %0d and %0d",
          kept,
          truncated,
          expect_kept,
          expect_truncated
      );
    end
    check(problem == "", $sformatf("cycle %0d, %0d entries: %s", cycles, size, problem));
  endtask

  task automatic score();
    score_size(LargeSize, list_large, kept_large, truncated_large);
    score_size(SmallSize, list_small_wide, kept_small, truncated_small);
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycles++;
    score();
  endtask

  initial begin
    int seed;
    int reset_beat;
    int directed;
    kind_e kind;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_xorshift32(seed);

    // directed events, then random ones
    add_event(KindRandom, 0);
    add_event(KindTies, 0);
    add_event(KindEqual, 0);
    add_event(KindExact, SmallSize);
    add_event(KindExact, LargeSize);
    add_event(KindFull, 0);
    add_event(KindLowest, SmallSize);
    add_event(KindLowest, LargeSize);
    add_event(KindEmpty, 0);
    add_event(KindShort, 0);
    add_event(KindShort, 0);
    add_event(KindExact, LargeSize);
    directed = beats.size();
    for (int e = 0; e < RandomEvents; e++) begin
      kind = kind_e'(pick(8));
      add_event(kind, (kind == KindExact || kind == KindLowest) && chance(50
                ) ? LargeSize : SmallSize);
    end
    reset_beat = directed + int'(pick(beats.size() - directed));
    resets[reset_beat] = 1'b1;

    events = 0;
    particles = 0;
    swap_with_insert = 0;
    back_to_back = 0;
    cycles = 0;
    last_present = '0;
    swap = 1'b0;
    insert = '0;
    for (int s = 0; s < Sizes; s++) reached[s] = '{0, 0, 0, 0, 0};

    // reset asserts between edges so that a random start state is cleared at once
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;

    for (int b = 0; b < beats.size(); b++) begin
      if (resets[b]) begin
        rst_n = 1'b0;
        model_clear();
        repeat (ResetCycles) next_cycle();
        rst_n = 1'b1;
      end
      swap = starts[b];
      present_beat(beats[b]);
      model_step(starts[b], beats[b]);
      next_cycle();
    end
    swap   = 1'b1;
    insert = '0;
    model_step(1'b1, '0);
    next_cycle();

    for (int s = 0; s < Sizes; s++) begin
      check(reached[s].equal_lowest > 0 && reached[s].below_lowest > 0 && reached[s].falls_off > 0,
            $sformatf("%0d entries: full list not met by equal, lower and higher words", sizes[s]));
      check(reached[s].exact > 0 && reached[s].truncated_events > 0, $sformatf(
            "%0d entries: no event of exactly that many or of more particles", sizes[s]));
    end
    check(swap_with_insert > 0 && back_to_back > 0, "no swap with an insert or after one");

    if ($test$plusargs("verbose")) begin
      $display("tb_jet_sorter: %0d events, %0d particles, %0d cycles, reset before beat %0d",
               events, particles, cycles, reset_beat);
      for (int s = 0; s < Sizes; s++) begin
        $display(
            "tb_jet_sorter: %0d entries: %0d equal, %0d below, %0d above the lowest when full, %0d truncated events",
            sizes[s], reached[s].equal_lowest, reached[s].below_lowest, reached[s].falls_off,
            reached[s].truncated_events);
      end
      $display("tb_jet_sorter: %0d swaps with an insert, %0d right after one", swap_with_insert,
               back_to_back);
    end
    $display("tb_jet_sorter: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_jet_sorter: %0d checks failed", failed);
    $finish;
  end

endmodule
