module tb_ingest
  import lpw_pkg::*;
  import tb_unit_pkg::*;
#(
    parameter int unsigned LANES = 64
);

  localparam int MaxEvents = 1024;
  localparam int Watchdog = 200000;
  localparam int ReadEnd = TimeCopyNeutral + LANES / CopyWidth - 1;

  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic last;
    int gap;
  } beat_t;

  typedef struct {
    int c0;
    cfg_t cfg;
    logic [SeqWidth-1:0] seq;
    bit truncated;
    bit overlong;
    int charged;
    int neutral;
    int charged_in;
    int charged_truncated;
    int charged_bad_phi;
    int neutral_in;
    int neutral_truncated;
    int neutral_bad_phi;
    cand_t [MaxLanes-1:0] charged_word;
    logic [MaxLanes-1:0][RegionWidth-1:0] charged_region;
    cand_t [MaxLanes-1:0] neutral_word;
    logic [MaxLanes-1:0][RegionWidth-1:0] neutral_region;
  } event_t;

  // totals of the per-cycle counts, in ingest_count_t field order
  typedef enum int {
    CountChargedDiscard,
    CountNeutralDiscard,
    CountBadType,
    CountFields
  } count_e;

  logic clk;
  logic rst_n;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BeatWidth-1:0] s_axis_tdata;
  logic s_axis_tlast;
  cfg_t cfg_next;
  logic event_start;
  logic [SeqWidth-1:0] event_seq;
  ingest_count_t count;
  logic ctx_valid;
  ctx_t ctx;
  logic target_load;
  logic target_phase;
  target_t [LANES-1:0] targets;
  logic ref_valid;
  logic ref_phase;
  ref_t [RefsPerCycle-1:0] refs;
  logic copy_valid;
  logic copy_phase;
  logic [CopyGroupWidth-1:0] copy_group;
  copy_t [CopyWidth-1:0] copies;

  lpw_ingest #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .event_start(event_start),
      .event_seq(event_seq),
      .count(count),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .target_load(target_load),
      .target_phase(target_phase),
      .targets(targets),
      .ref_valid(ref_valid),
      .ref_phase(ref_phase),
      .refs(refs),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies)
  );

  int cycle;
  beat_t stimulus[$];
  bit stimulus_done;
  event_t events[MaxEvents];
  int event_count;
  int read_event;
  longint model_count[CountFields];
  longint dut_count[CountFields];
  bit verbose;
  int tlast85_seen;
  int max_input;

  // specification model pieces
  function automatic int region_of(cand_t word, cfg_t cfg);
    int magnitude;
    int region;
    magnitude = word.eta[EtaWidth-1] ? -int'(word.eta) : int'(word.eta);
    region = 0;
    for (int i = 0; i < int'(cfg.region_last); i++) begin
      if (magnitude >= int'(cfg.eta_bound[i])) region++;
    end
    return region;
  endfunction

  function automatic term_t pt_square(logic [PtWidth-1:0] pt);
    longint square;
    int k;
    term_t term;
    square = longint'(pt) * longint'(pt);
    k = 0;
    while ((square >> (k + 1)) != 0) k++;
    term.exp = ExpWidth'(ExpBias + k);
    if (k < 16) term.man = TermManWidth'((square << (16 - k)) & 64'hffff);
    else term.man = TermManWidth'((square >> (k - 16)) & 64'hffff);
    return term;
  endfunction

  function automatic int class_of(cand_t word);
    if (word.ptype inside {3'd1, 3'd2, 3'd3}) return 1;
    if (word.ptype inside {3'd4, 3'd5}) return 2;
    return 0;
  endfunction

  // stimulus words
  function automatic cand_t random_word(int kind);
    cand_t word;
    word = {rand32(), rand32()};
    case (pick(
        8
    ))
      0: word.pt = 16'd1;
      1: word.pt = 16'hffff;
      2: word.pt = 16'd1 << pick(16);
      default: word.pt = 16'(pick(65535) + 1);
    endcase
    case (pick(
        10
    ))
      0: word.eta = -12'sd2048;
      1: word.eta = 12'sd2047;
      2: word.eta = 12'(int'(cfg_next.eta_bound[pick(3)]) + int'(pick(3)) - 1);
      3: word.eta = -12'(int'(cfg_next.eta_bound[pick(3)]) + int'(pick(3)) - 1);
      default: word.eta = 12'(rand32());
    endcase
    case (pick(
        12
    ))
      0: word.phi = -11'sd720;
      1: word.phi = 11'sd719;
      2: word.phi = -11'sd721;
      3: word.phi = 11'sd720;
      default: word.phi = 11'(int'(pick(1440)) - 720);
    endcase
    case (kind)
      1: word.ptype = 3'(1 + pick(3));
      2: word.ptype = 3'(4 + pick(2));
      3: word.ptype = pick(2) ? 3'd0 : 3'(6 + pick(2));
      default: word.pt = '0;
    endcase
    return word;
  endfunction

  function automatic cand_t mixed_word();
    int roll;
    roll = pick(100);
    if (roll < 44) return random_word(1);
    if (roll < 84) return random_word(2);
    if (roll < 90) return random_word(3);
    return random_word(0);
  endfunction

  function automatic cand_t legal_word(int kind);
    cand_t word;
    word = random_word(kind);
    word.phi = 11'(int'(pick(1440)) - 720);
    return word;
  endfunction

  task automatic push_beat(cand_t low, cand_t high, bit last, int gap);
    beat_t beat;
    beat.data = {high, low};
    beat.last = last;
    beat.gap  = gap;
    stimulus.push_back(beat);
  endtask

  task automatic random_event(int beats, int gap_chance);
    for (int b = 0; b < beats; b++) begin
      push_beat(mixed_word(), mixed_word(), b == beats - 1, (pick(100) < gap_chance) ? pick(4
                ) + 1 : 0);
    end
  endtask

  // 64 charged and 64 neutral, no gaps
  task automatic full_event(int first_gap);
    for (int b = 0; b < 64; b++) begin
      push_beat(legal_word(1), legal_word(2), b == 63, (b == 0) ? first_gap : 0);
    end
  endtask

  // tlast at cycle 85 carrying the last two charged slots
  task automatic tlast85_event();
    for (int b = 0; b < 86; b++) begin
      if (b < (LANES - 2) / 2) push_beat(legal_word(1), legal_word(1), 0, 0);
      else if (b == 85) push_beat(legal_word(1), legal_word(1), 1, 0);
      else if (b < (LANES - 2) / 2 + LANES / 2) push_beat(legal_word(2), legal_word(2), 0, 0);
      else push_beat(random_word(0), random_word(0), 0, 0);
    end
  endtask

  // one class only, past the lane count
  task automatic class_event(int kind, int beats);
    for (int b = 0; b < beats; b++) begin
      push_beat(legal_word(kind), legal_word(kind), b == beats - 1, 0);
    end
  endtask

  // one class with an illegal phi in every word
  task automatic bad_phi_event(int kind, int beats);
    cand_t low;
    cand_t high;
    for (int b = 0; b < beats; b++) begin
      low = legal_word(kind);
      high = legal_word(kind);
      low.phi = pick(2) ? 11'sd720 : -11'sd721;
      high.phi = pick(2) ? 11'sd1023 : -11'sd1024;
      push_beat(low, high, b == beats - 1, 0);
    end
  endtask

  // closed at cycle 85, then discarded up to tlast
  task automatic overlong_event(int beats, int gap_chance);
    random_event(beats, gap_chance);
  endtask

  // driver
  int gap_left;
  bit driving;
  beat_t current;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata  <= '0;
      s_axis_tlast  <= 1'b0;
      driving  = 0;
      gap_left = 0;
    end else begin
      if (driving && s_axis_tvalid && s_axis_tready) begin
        driving = 0;
      end
      if (!driving) begin
        if (gap_left == 0 && stimulus.size() != 0 && stimulus[0].gap > 0) begin
          gap_left = stimulus[0].gap;
          stimulus[0].gap = 0;
        end
        if (gap_left > 0) begin
          gap_left--;
          s_axis_tvalid <= 1'b0;
        end else if (stimulus.size() != 0) begin
          current = stimulus.pop_front();
          driving = 1;
          s_axis_tvalid <= 1'b1;
          s_axis_tdata  <= current.data;
          s_axis_tlast  <= current.last;
        end else begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= {rand32(), rand32(), rand32(), rand32()};
          s_axis_tlast  <= 1'(rand32());
        end
      end
    end
  end

  // configuration offered to each new event
  always @(posedge clk) begin
    cfg_t next;
    for (int i = 0; i < $bits(cfg_t); i += 32) begin
      next = (next << 32) | cfg_t'(rand32());
    end
    next.region_last = 2'(rand32());
    for (int i = 0; i < 3; i++) begin
      case (pick(
          4
      ))
        0: next.eta_bound[i] = 12'd2048;
        1: next.eta_bound[i] = 12'd0;
        default: next.eta_bound[i] = 12'(pick(2100));
      endcase
    end
    cfg_next <= next;
  end

  // model of the stream side
  typedef enum int {
    ModelIdle,
    ModelOpen,
    ModelDiscard
  } model_state_e;

  model_state_e model_state;
  int model_age;
  int model_seq;
  int reset_cycle;
  bit in_reset;

  task automatic model_reset();
    model_state = ModelIdle;
    model_age   = 1000;
    model_seq   = 0;
    read_event  = event_count;
    for (int i = 0; i < CountFields; i++) begin
      model_count[i] = 0;
      dut_count[i]   = 0;
    end
  endtask

  task automatic model_word(cand_t word, bit discard);
    int cls;
    int e;
    e = event_count - 1;
    if (word.pt == '0) return;
    cls = class_of(word);
    if (cls == 0) begin
      model_count[CountBadType]++;
      return;
    end
    if (discard) begin
      model_count[(cls==1)?CountChargedDiscard : CountNeutralDiscard]++;
      return;
    end
    if (cls == 1) events[e].charged_in++;
    else events[e].neutral_in++;
    if (word.phi < -11'sd720 || word.phi > 11'sd719) begin
      if (cls == 1) events[e].charged_bad_phi++;
      else events[e].neutral_bad_phi++;
      return;
    end
    if (cls == 1) begin
      if (events[e].charged == LANES) begin
        events[e].charged_truncated++;
        events[e].truncated = 1;
      end else begin
        events[e].charged_word[events[e].charged]   = word;
        events[e].charged_region[events[e].charged] = RegionWidth'(region_of(word, events[e].cfg));
        events[e].charged++;
      end
    end else begin
      if (events[e].neutral == LANES) begin
        events[e].neutral_truncated++;
        events[e].truncated = 1;
      end else begin
        events[e].neutral_word[events[e].neutral]   = word;
        events[e].neutral_region[events[e].neutral] = RegionWidth'(region_of(word, events[e].cfg));
        events[e].neutral++;
      end
    end
  endtask

  task automatic add_dut_counts();
    dut_count[CountChargedDiscard] += count.charged_discard;
    dut_count[CountNeutralDiscard] += count.neutral_discard;
    dut_count[CountBadType] += count.bad_type;
  endtask

  // expected read side of one cycle
  task automatic check_read_side();
    int relative;
    bit expect_ctx;
    bit expect_target;
    bit expect_ref;
    bit expect_copy;
    bit phase;
    int index;
    int slot;
    event_t ev;

    while (read_event < event_count && cycle - events[read_event].c0 > ReadEnd) read_event++;
    relative = -1;
    if (read_event < event_count) relative = cycle - events[read_event].c0;
    expect_ctx = relative == TimeSwap;
    expect_target = relative == TimeSwap || relative == TimeNeutralLoad;
    expect_ref = (relative >= TimeSwap && relative < TimeSwap + LANES / 2) ||
        (relative >= TimeNeutralLoad && relative < TimeNeutralLoad + LANES / 2);
    expect_copy = (relative >= TimeCopyCharged && relative < TimeCopyCharged + LANES / 4) ||
        (relative >= TimeCopyNeutral && relative < TimeCopyNeutral + LANES / 4);

    if (ctx_valid !== expect_ctx)
      fail($sformatf("ctx_valid %b, expected %b", ctx_valid, expect_ctx));
    if (target_load !== expect_target)
      fail($sformatf("target_load %b, expected %b", target_load, expect_target));
    if (ref_valid !== expect_ref)
      fail($sformatf("ref_valid %b, expected %b", ref_valid, expect_ref));
    if (copy_valid !== expect_copy)
      fail($sformatf("copy_valid %b, expected %b", copy_valid, expect_copy));
    if (relative < 0) return;
    ev = events[read_event];

    if (expect_ctx && ctx_valid) begin
      if (ctx.cfg !== ev.cfg) fail("ctx.cfg differs from the snapshot at cycle 0");
      if (ctx.seq !== ev.seq) fail($sformatf("ctx.seq %0d, expected %0d", ctx.seq, ev.seq));
      if (ctx.truncated !== ev.truncated) fail("ctx.truncated");
      if (ctx.overlong !== ev.overlong) fail("ctx.overlong");
      if (int'(ctx.charged_count) != ev.charged)
        fail($sformatf("ctx.charged_count %0d, expected %0d", ctx.charged_count, ev.charged));
      if (int'(ctx.neutral_count) != ev.neutral)
        fail($sformatf("ctx.neutral_count %0d, expected %0d", ctx.neutral_count, ev.neutral));
      if (int'(ctx.charged_input.total) != ev.charged_in ||
          int'(ctx.charged_input.truncated) != ev.charged_truncated ||
          int'(ctx.charged_input.bad_phi) != ev.charged_bad_phi) begin
        fail($sformatf(
             "ctx.charged_input %0d/%0d/%0d, expected %0d/%0d/%0d",
             ctx.charged_input.total,
             ctx.charged_input.truncated,
             ctx.charged_input.bad_phi,
             ev.charged_in,
             ev.charged_truncated,
             ev.charged_bad_phi
             ));
      end
      if (int'(ctx.neutral_input.total) != ev.neutral_in ||
          int'(ctx.neutral_input.truncated) != ev.neutral_truncated ||
          int'(ctx.neutral_input.bad_phi) != ev.neutral_bad_phi) begin
        fail($sformatf(
             "ctx.neutral_input %0d/%0d/%0d, expected %0d/%0d/%0d",
             ctx.neutral_input.total,
             ctx.neutral_input.truncated,
             ctx.neutral_input.bad_phi,
             ev.neutral_in,
             ev.neutral_truncated,
             ev.neutral_bad_phi
             ));
      end
      if (ev.charged_in > max_input) max_input = ev.charged_in;
      if (ev.neutral_in > max_input) max_input = ev.neutral_in;
    end

    if (expect_target && target_load) begin
      phase = relative == TimeNeutralLoad;
      if (target_phase !== phase) fail("target_phase");
      for (int i = 0; i < LANES; i++) begin
        bit valid;
        cand_t word;
        valid = phase ? i < ev.neutral : i < ev.charged;
        word  = phase ? ev.neutral_word[i] : ev.charged_word[i];
        if (targets[i].valid !== valid) fail($sformatf("target %0d valid %b", i, targets[i].valid));
        else if (valid && (targets[i].eta !== word.eta || targets[i].phi !== word.phi)) begin
          fail($sformatf("target %0d phase %0d eta/phi", i, phase));
        end
      end
    end

    if (expect_ref && ref_valid) begin
      phase = relative >= TimeNeutralLoad;
      index = relative - (phase ? TimeNeutralLoad : TimeSwap);
      if (ref_phase !== phase) fail("ref_phase");
      for (int r = 0; r < RefsPerCycle; r++) begin
        bit valid;
        slot  = RefsPerCycle * index + r;
        valid = slot < ev.charged && ev.charged_word[slot].pv;
        if (refs[r].valid !== valid) fail($sformatf("ref slot %0d valid %b", slot, refs[r].valid));
        else if (valid) begin
          if (refs[r].eta !== ev.charged_word[slot].eta || refs[r].phi !== ev.charged_word[slot].phi) begin
            fail($sformatf("ref slot %0d eta/phi", slot));
          end
          if (refs[r].pt_sq !== pt_square(ev.charged_word[slot].pt)) begin
            fail($sformatf(
                 "ref slot %0d pt_sq %h, expected %h",
                 slot,
                 refs[r].pt_sq,
                 pt_square(
                     ev.charged_word[slot].pt
                 )
                 ));
          end
        end
      end
    end

    if (expect_copy && copy_valid) begin
      phase = relative >= TimeCopyNeutral;
      index = relative - (phase ? TimeCopyNeutral : TimeCopyCharged);
      if (copy_phase !== phase) fail("copy_phase");
      if (int'(copy_group) != index)
        fail($sformatf("copy_group %0d, expected %0d", copy_group, index));
      for (int k = 0; k < CopyWidth; k++) begin
        bit valid;
        slot  = CopyWidth * index + k;
        valid = phase ? slot < ev.neutral : slot < ev.charged;
        if (copies[k].valid !== valid)
          fail($sformatf("copy slot %0d valid %b", slot, copies[k].valid));
        else if (valid) begin
          if (copies[k].word !== (phase ? ev.neutral_word[slot] : ev.charged_word[slot])) begin
            fail($sformatf("copy phase %0d slot %0d word", phase, slot));
          end
          if (copies[k].region !== (phase ? ev.neutral_region[slot] : ev.charged_region[slot])) begin
            fail($sformatf("copy phase %0d slot %0d region %0d", phase, slot, copies[k].region));
          end
        end
      end
    end

    if (relative == ReadEnd) passed++;
  endtask

  // monitor, sees every signal as it was in the cycle that just ended
  always @(posedge clk) begin
    bit accepted;
    bit expect_ready;
    cand_t low;
    cand_t high;

    cycle++;
    if (cycle > Watchdog) begin
      fail("watchdog");
      $fatal(1, "tb_ingest: watchdog expired");
    end

    if (!rst_n) begin
      if (s_axis_tready !== 1'b0) fail("tready high in reset");
    end else if (cycle - reset_cycle == 1) begin
      // no beat is taken in reset, so nothing may count in the first cycle after it
      check(count.charged_discard == 0 && count.neutral_discard == 0 && count.bad_type == 0,
            "count increments in the first cycle after reset");
    end else if (cycle - reset_cycle > 1) begin
      add_dut_counts();

      expect_ready = !(model_state == ModelIdle && model_age < SlotCycles);
      if (s_axis_tready !== expect_ready)
        fail($sformatf("tready %b, expected %b", s_axis_tready, expect_ready));
      accepted = s_axis_tvalid && s_axis_tready;
      if (event_start !== (accepted && model_state == ModelIdle)) fail("event_start");
      low  = s_axis_tdata[WordWidth-1:0];
      high = s_axis_tdata[BeatWidth-1:WordWidth];

      if (accepted && model_state == ModelIdle) begin
        if (event_seq !== SeqWidth'(model_seq))
          fail($sformatf("event_seq %0d, expected %0d", event_seq, model_seq));
        events[event_count] = '{default: '0};
        events[event_count].c0 = cycle;
        events[event_count].cfg = cfg_next;
        events[event_count].seq = SeqWidth'(model_seq);
        event_count++;
        model_seq++;
        model_age   = 0;
        model_state = ModelOpen;
      end

      if (accepted) begin
        model_word(low, model_state == ModelDiscard);
        model_word(high, model_state == ModelDiscard);
      end

      if (model_state == ModelOpen && accepted && s_axis_tlast && model_age == TimeClose)
        tlast85_seen++;
      if (model_state == ModelOpen && accepted && s_axis_tlast) model_state = ModelIdle;
      else if (model_state == ModelDiscard && accepted && s_axis_tlast) model_state = ModelIdle;
      else if (model_state == ModelOpen && model_age == TimeClose) begin
        model_state = ModelDiscard;
        events[event_count-1].overlong = 1;
      end

      check_read_side();
      model_age++;
    end
  end

  task automatic check_counts();
    count_e field;
    for (int i = 0; i < CountFields; i++) begin
      field = count_e'(i);
      if (model_count[i] != dut_count[i]) begin
        fail($sformatf("counter %s: %0d, expected %0d", field.name(), dut_count[i], model_count[i]
             ));
      end else begin
        passed++;
      end
    end
    if (verbose) begin
      for (int i = 0; i < CountFields; i++) begin
        field = count_e'(i);
        $display("tb_ingest: %s %0d", field.name(), model_count[i]);
      end
    end
  endtask

  // scenarios
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    seed_xorshift32(32'h9e37_79b9 ^ (seed * 32'h0101_0101 + 7));
    cycle = 0;
    event_count = 0;
    reset_cycle = 0;
    tlast85_seen = 0;
    max_input = 0;
    model_reset();

    // reset asserts with an edge so that a random start state is cleared at once
    clk   = 0;
    rst_n = 1;
    #1 rst_n = 0;
    fork
      forever #1 clk = ~clk;
    join_none
    repeat (3) @(negedge clk);
    rst_n = 1;
    reset_cycle = cycle;

    // short events, eager first beats
    for (int e = 0; e < 12; e++) random_event(pick(20) + 1, 30);

    // back-to-back full events, the buffer of event n is refilled by n+2
    for (int e = 0; e < 6; e++) full_event(0);

    // tlast at cycle 85
    tlast85_event();
    tlast85_event();
    full_event(0);

    // truncation
    for (int e = 0; e < 3; e++) random_event(90 + pick(20), 0);

    class_event(1, LANES / 2 + 8);
    class_event(2, LANES / 2 + 8);

    // the most candidates an event can hold, with tlast at cycle 85
    class_event(1, SlotCycles);
    bad_phi_event(2, SlotCycles);
    overlong_event(SlotCycles + 20, 0);

    // forced close with gaps, then discards up to tlast
    overlong_event(60, 60);
    overlong_event(120, 0);
    for (int e = 0; e < 6; e++) random_event(pick(40) + 1, 50);

    wait (stimulus.size() == 0);
    repeat (200) @(negedge clk);
    check_counts();
    if (tlast85_seen < 2) fail($sformatf("only %0d events with tlast at cycle 85", tlast85_seen));
    if (max_input != WordsPerBeat * SlotCycles)
      fail($sformatf(
           "largest class count of an event %0d, expected %0d", max_input, WordsPerBeat * SlotCycles
           ));

    // reset in mid-event, a beat waits on the first cycle after it
    random_event(30, 0);
    random_event(30, 0);
    repeat (40) @(negedge clk);
    rst_n = 0;
    stimulus.delete();
    repeat (4) @(negedge clk);
    model_reset();
    random_event(10, 0);
    rst_n = 1;
    reset_cycle = cycle;
    for (int e = 0; e < 20; e++) begin
      case (pick(
          4
      ))
        0: full_event(pick(3));
        1: random_event(pick(100) + 1, 20);
        default: random_event(pick(30) + 1, 30);
      endcase
    end

    wait (stimulus.size() == 0);
    repeat (300) @(negedge clk);

    check_counts();
    $display("tb_ingest: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
