module tb_egress
  import lpw_pkg::*;
  import tb_unit_pkg::*;
#(
    parameter int unsigned LANES = 64
);

  localparam int MaxEvents = 256;
  localparam int Watchdog = 400000;
  localparam int NoCycle = -1_000_000;

  typedef struct {
    int c0;
    ctx_t ctx;
    logic [MaxLanes-1:0] charged_valid;
    cand_t [MaxLanes-1:0] charged_word;
    logic [MaxLanes-1:0] neutral_keep;
    cand_t [MaxLanes-1:0] neutral_word;
    bit kept;
    bit claimed;
    bit retired;
    int words;
    int dropped_by_dut;
  } event_t;

  logic clk;
  logic rst_n;
  logic claim_valid;
  ctx_t claim_ctx;
  logic copy_valid;
  logic copy_phase;
  logic [CopyGroupWidth-1:0] copy_group;
  copy_t [CopyWidth-1:0] copies;
  logic neutral_valid;
  logic [AlphaGroupWidth-1:0] neutral_group;
  neutral_out_t [AlphaGroupSize-1:0] neutrals;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic retire_valid;
  retire_t retire;

  lpw_egress #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .claim_valid(claim_valid),
      .claim_ctx(claim_ctx),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies),
      .neutral_valid(neutral_valid),
      .neutral_group(neutral_group),
      .neutrals(neutrals),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  int cycle;
  bit verbose;
  event_t events[MaxEvents];
  int event_count;
  int first_live;
  int retire_due;
  int retire_seen;

  // consumer
  int ready_percent;
  int stall_from;
  int stall_to;

  // output model
  int claimed;
  int out_event;
  int out_next;
  int out_beat;
  int last_accept;
  bit held;
  logic [BeatWidth-1:0] held_data;
  logic held_last;
  logic [TuserWidth-1:0] held_user;
  int overlap_cycles;
  int reset_cycle;

  // counts of the open beats that were not stored, up to two a beat over 86 beats
  function automatic input_count_t input_counts(int stored);
    input_count_t counts;
    int spare;
    spare = int'(WordsPerBeat * SlotCycles) - stored;
    counts.truncated = EventCountWidth'((stored == LANES && pick(2) == 0) ? pick(spare + 1) : 0);
    spare -= int'(counts.truncated);
    counts.bad_phi = EventCountWidth'((pick(4) == 0) ? pick(spare + 1) : pick(3));
    counts.total   = EventCountWidth'(stored + int'(counts.truncated) + int'(counts.bad_phi));
    return counts;
  endfunction

  // event contents, mode 0 random, 1 empty, 2 full, 3 sparse
  task automatic add_event(int c0, int mode);
    event_t ev;
    int charged;
    int neutral;
    ev = '{default: '0};
    ev.c0 = c0;
    for (int i = 0; i < $bits(ctx_t); i += 32) ev.ctx = (ev.ctx << 32) | ctx_t'(rand32());
    ev.ctx.seq = SeqWidth'(event_count);
    charged = (mode == 2) ? LANES : pick(LANES + 1);
    neutral = (mode == 2) ? LANES : pick(LANES + 1);
    ev.ctx.charged_count = CountWidth'(charged);
    ev.ctx.neutral_count = CountWidth'(neutral);
    ev.ctx.charged_input = input_counts(charged);
    ev.ctx.neutral_input = input_counts(neutral);
    for (int i = 0; i < LANES; i++) begin
      ev.charged_word[i]  = {rand32(), rand32()};
      ev.neutral_word[i]  = {rand32(), rand32()};
      ev.charged_valid[i] = i < charged;
      case (mode)
        1: begin
          ev.charged_word[i].pv = 1'b0;
          ev.neutral_keep[i] = 1'b0;
        end
        2: begin
          ev.charged_word[i].pv = 1'b1;
          ev.neutral_keep[i] = 1'b1;
        end
        3: begin
          ev.charged_word[i].pv = pick(8) == 0;
          ev.neutral_keep[i] = pick(8) == 0;
        end
        default: ev.neutral_keep[i] = 1'(rand32());
      endcase
      if (i >= neutral) ev.neutral_keep[i] = 1'b0;
    end
    events[event_count] = ev;
    event_count++;
  endtask

  function automatic cand_t expected_word(int e, int index);
    int n;
    n = 0;
    for (int i = 0; i < LANES; i++) begin
      if (events[e].charged_valid[i] && events[e].charged_word[i].pv) begin
        if (n == index) return events[e].charged_word[i];
        n++;
      end
    end
    for (int i = 0; i < LANES; i++) begin
      if (events[e].neutral_keep[i]) begin
        if (n == index) return events[e].neutral_word[i];
        n++;
      end
    end
    return '0;
  endfunction

  function automatic int word_total(int e);
    int n;
    n = 0;
    for (int i = 0; i < LANES; i++) begin
      n += (events[e].charged_valid[i] && events[e].charged_word[i].pv) ? 1 : 0;
      n += events[e].neutral_keep[i] ? 1 : 0;
    end
    return n;
  endfunction

  // upstream units, driven for the cycle that starts now
  task automatic drive(int c);
    claim_valid <= 1'b0;
    copy_valid <= 1'b0;
    copy_phase <= 1'b0;
    copy_group <= '0;
    copies <= {CopyWidth{copy_t'({rand32(), rand32(), rand32()})}};
    neutral_valid <= 1'b0;
    neutral_group <= '0;
    neutrals <= {AlphaGroupSize{neutral_out_t'({rand32(), rand32(), rand32()})}};
    claim_ctx <= {$bits(ctx_t) / 32 + 1{rand32()}};

    for (int e = first_live; e < event_count; e++) begin
      int relative;
      relative = c - events[e].c0;
      if (relative >= TimeCopyCharged && relative < TimeCopyCharged + LANES / 4) begin
        int g;
        copy_t [CopyWidth-1:0] group;
        g = relative - TimeCopyCharged;
        for (int k = 0; k < CopyWidth; k++) begin
          group[k].valid  = events[e].charged_valid[CopyWidth*g+k];
          group[k].region = 2'(rand32());
          group[k].word   = events[e].charged_word[CopyWidth*g+k];
          if (!group[k].valid && pick(2) == 0) group[k] = '0;
        end
        copy_valid <= 1'b1;
        copy_phase <= 1'b0;
        copy_group <= CopyGroupWidth'(g);
        copies <= group;
      end
      if (relative >= TimeCopyNeutral && relative < TimeCopyNeutral + LANES / 4) begin
        copy_valid <= 1'b1;
        copy_phase <= 1'b1;
        copy_group <= CopyGroupWidth'(relative - TimeCopyNeutral);
      end
      if (relative == TimeClaim) begin
        claim_valid <= 1'b1;
        claim_ctx   <= events[e].ctx;
      end
      if (relative >= TimeWeightOut && relative < TimeWeightOut + LANES / 8) begin
        int g;
        neutral_out_t [AlphaGroupSize-1:0] group;
        g = relative - TimeWeightOut;
        for (int k = 0; k < AlphaGroupSize; k++) begin
          group[k].keep = events[e].neutral_keep[AlphaGroupSize*g+k];
          group[k].word = events[e].neutral_word[AlphaGroupSize*g+k];
        end
        neutral_valid <= 1'b1;
        neutral_group <= AlphaGroupWidth'(g);
        neutrals <= group;
      end
    end

    if (c >= stall_from && c < stall_to) m_axis_tready <= 1'b0;
    else m_axis_tready <= pick(100) < ready_percent;
  endtask

  // every count of an event from the specification: its context's, its claim's, and
  // the words it passes or keeps
  function automatic retire_t expected_record(int e);
    retire_t record;
    int pileup;
    int passed;
    int kept;
    pileup = 0;
    passed = 0;
    kept   = 0;
    for (int i = 0; i < LANES; i++) begin
      if (events[e].charged_valid[i] && !events[e].charged_word[i].pv) pileup++;
      if (events[e].charged_valid[i] && events[e].charged_word[i].pv) passed++;
      if (events[e].neutral_keep[i]) kept++;
    end
    record = '0;
    record.event_out = events[e].kept;
    record.event_dropped = !events[e].kept;
    record.event_overlong = events[e].ctx.overlong;
    record.event_truncated = events[e].ctx.truncated;
    record.charged_input = events[e].ctx.charged_input;
    record.charged_pileup = CountWidth'(pileup);
    record.charged_dropped = CountWidth'(events[e].kept ? 0 : passed);
    record.charged_sent = CountWidth'(events[e].kept ? passed : 0);
    record.neutral_input = events[e].ctx.neutral_input;
    record.neutral_cut = CountWidth'(int'(events[e].ctx.neutral_count) - kept);
    record.neutral_dropped = CountWidth'(events[e].kept ? 0 : kept);
    record.neutral_sent = CountWidth'(events[e].kept ? kept : 0);
    return record;
  endfunction

  // the record leaves once, at its fixed cycle, for kept and dropped events alike
  task automatic check_retire();
    int due;
    retire_t want;
    due = -1;
    for (int e = first_live; e < event_count; e++) begin
      if (cycle - events[e].c0 == int'(TimeRetire) - 1 && events[e].claimed) due = e;
    end
    if (due >= 0) retire_due++;
    if (retire_valid !== (due >= 0)) begin
      fail($sformatf("retire_valid %b, expected %b", retire_valid, due >= 0));
    end else if (due >= 0) begin
      want = expected_record(due);
      events[due].retired = 1;
      events[due].dropped_by_dut = retire.event_dropped;
      if (retire !== want) begin
        fail($sformatf("event %0d retire record %h, expected %h", due, retire, want));
      end else begin
        retire_seen++;
        passed++;
      end
    end
  endtask

  task automatic model_claim(int e, bit release_now);
    int charged_pass;
    int neutral_kept;
    charged_pass = 0;
    neutral_kept = 0;
    for (int i = 0; i < LANES; i++) begin
      if (events[e].charged_valid[i] && events[e].charged_word[i].pv) charged_pass++;
      if (events[e].neutral_keep[i]) neutral_kept++;
    end
    events[e].claimed = 1;
    events[e].kept = (claimed - (release_now ? 1 : 0)) < 2;
    events[e].words = charged_pass + neutral_kept;
    if (events[e].kept) claimed++;
  endtask

  // skip dropped events, -1 while the next one has not claimed
  function automatic int current_event();
    while (out_next < event_count && events[out_next].claimed && !events[out_next].kept) out_next++;
    if (out_next < event_count && events[out_next].claimed) return out_next;
    return -1;
  endfunction

  // monitor, sees every signal as it was in the cycle that just ended
  task automatic monitor();
    bit handshake;
    bit release_now;
    bit expect_valid;
    int start;
    int beats;
    logic [BeatWidth-1:0] expect_data;

    if (!rst_n) begin
      if (m_axis_tvalid !== 1'b0) fail("tvalid high in reset");
      return;
    end
    handshake   = m_axis_tvalid && m_axis_tready;
    release_now = handshake && m_axis_tlast;

    // hold rule
    if (held) begin
      if (!m_axis_tvalid) fail("tvalid dropped before the beat was taken");
      else if (m_axis_tdata !== held_data || m_axis_tlast !== held_last || m_axis_tuser !== held_user) begin
        fail("beat changed before it was taken");
      end
    end
    held = m_axis_tvalid && !m_axis_tready;
    held_data = m_axis_tdata;
    held_last = m_axis_tlast;
    held_user = m_axis_tuser;

    // claims and retire records of this cycle
    for (int e = first_live; e < event_count; e++) begin
      if (cycle - events[e].c0 == TimeClaim) model_claim(e, release_now);
    end
    check_retire();

    // the event being sent and when its first beat is due
    out_event = current_event();
    expect_valid = 0;
    if (out_event >= 0) begin
      start = events[out_event].c0 + TimeFirstOut;
      if (last_accept + 1 > start) start = last_accept + 1;
      expect_valid = cycle >= start;
    end
    if (m_axis_tvalid !== expect_valid) begin
      fail($sformatf("tvalid %b, expected %b (event %0d)", m_axis_tvalid, expect_valid, out_event));
    end

    if (m_axis_tvalid && out_event >= 0) begin
      beats = (events[out_event].words == 0) ? 1 : (events[out_event].words + 1) / 2;
      expect_data = {
        expected_word(out_event, 2 * out_beat + 1), expected_word(out_event, 2 * out_beat)
      };
      if (2 * out_beat + 1 >= events[out_event].words) expect_data[BeatWidth-1:WordWidth] = '0;
      if (2 * out_beat >= events[out_event].words) expect_data[WordWidth-1:0] = '0;
      if (m_axis_tdata !== expect_data)
        fail($sformatf("event %0d beat %0d data", out_event, out_beat));
      if (m_axis_tlast !== (out_beat == beats - 1))
        fail($sformatf("event %0d beat %0d tlast", out_event, out_beat));
      if (m_axis_tuser !== {events[out_event].ctx.overlong, events[out_event].ctx.truncated, events[out_event].ctx.seq}) begin
        fail($sformatf("event %0d tuser", out_event));
      end

      // a write of the next event while this one is held
      if (!m_axis_tready && out_event + 1 < event_count) begin
        int relative;
        relative = cycle - events[out_event+1].c0;
        if (relative > TimeClaim && relative <= TimeWeightOut + LANES / 8) overlap_cycles++;
      end

      if (handshake) begin
        if (out_beat == beats - 1) begin
          passed++;
          out_beat = 0;
          last_accept = cycle;
          claimed--;
          out_next++;
        end else begin
          out_beat++;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      fail("watchdog");
      $fatal(1, "tb_egress: watchdog expired");
    end
    monitor();
    cycle++;
    drive(cycle);
  end

  task automatic model_reset();
    claimed = 0;
    out_event = -1;
    out_next = event_count;
    out_beat = 0;
    last_accept = NoCycle;
    held = 0;
    first_live = event_count;
  endtask

  // every event past its retire cycle left one record
  task automatic check_counts();
    if (retire_due == 0 || retire_seen != retire_due) begin
      fail($sformatf("%0d retire records matched, %0d due", retire_seen, retire_due));
    end else begin
      passed++;
    end
    if (verbose) $display("tb_egress: %0d retire records", retire_seen);
  endtask

  task automatic run_until(int c);
    while (cycle < c) @(negedge clk);
  endtask

  // a train of events, spacing 86 unless told
  task automatic train(int events_in_train, int mode, int spacing, output int first_c0);
    int c0;
    c0 = cycle + 2;
    if (event_count > 0 && events[event_count-1].c0 + int'(SlotCycles) > c0)
      c0 = events[event_count-1].c0 + SlotCycles;
    first_c0 = c0;
    for (int e = 0; e < events_in_train; e++) begin
      add_event(c0, (mode < 0) ? pick(4) : mode);
      c0 += (spacing > 0) ? spacing : SlotCycles + pick(3) * pick(20);
    end
  endtask

  // the same stall against two trains of different contents
  task automatic stall_pair();
    int base;
    int drops_a [8];
    int drops_b [8];
    int first_a;
    for (int run = 0; run < 2; run++) begin
      first_a = event_count;
      train(8, run == 0 ? 2 : 1, SlotCycles, base);
      stall_from = base + TimeFirstOut - 10;
      stall_to = base + 4 * SlotCycles + TimeClaim + 1;
      ready_percent = 100;
      run_until(base + 8 * SlotCycles + 400);
      for (int e = 0; e < 8; e++) begin
        if (run == 0) drops_a[e] = events[first_a+e].dropped_by_dut;
        else drops_b[e] = events[first_a+e].dropped_by_dut;
      end
    end
    for (int e = 0; e < 8; e++) begin
      if (drops_a[e] != drops_b[e])
        fail($sformatf("stall drops event %0d differently with other contents", e));
      else passed++;
    end
    if (drops_a[2] != 1 || drops_a[5] != 0) fail("stall pair did not drop the expected events");
  endtask

  initial begin
    int seed;
    int base;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    seed_xorshift32(32'h2545_f491 ^ (seed * 32'h0101_0101 + 11));
    cycle = 0;
    event_count = 0;
    overlap_cycles = 0;
    ready_percent = 100;
    stall_from = 0;
    stall_to = 0;
    retire_due = 0;
    retire_seen = 0;
    model_reset();

    // reset asserts with an edge so that a random start state is cleared at once
    clk   = 0;
    rst_n = 1;
    drive(0);
    #1 rst_n = 0;
    fork
      forever #1 clk = ~clk;
    join_none
    repeat (3) @(negedge clk);
    rst_n = 1;
    reset_cycle = cycle;

    // consumer ready, latency exactly 216
    train(6, -1, SlotCycles, base);
    train(2, 2, SlotCycles, base);
    train(2, 1, SlotCycles, base);
    run_until(events[event_count-1].c0 + 300);

    // random backpressure
    ready_percent = 50;
    train(12, -1, 0, base);
    run_until(events[event_count-1].c0 + 300);
    ready_percent = 85;
    train(12, 2, SlotCycles, base);
    run_until(events[event_count-1].c0 + 300);

    // long stalls with whole-event drops
    ready_percent = 70;
    train(16, -1, SlotCycles, base);
    stall_from = base + 300;
    stall_to   = base + 900;
    run_until(events[event_count-1].c0 + 600);

    stall_pair();

    // a slot released by a last beat taken in the cycle of a claim is free for it
    train(3, 1, SlotCycles, base);
    ready_percent = 100;
    stall_from = base + TimeFirstOut - 5;
    stall_to = base + 2 * SlotCycles + TimeClaim;
    run_until(base + 3 * SlotCycles + 300);
    if (events[event_count-1].dropped_by_dut)
      fail("claim did not see the slot released in its cycle");
    else passed++;
    check_counts();

    // reset while an event is leaving
    ready_percent = 30;
    train(4, 2, SlotCycles, base);
    run_until(base + SlotCycles + TimeFirstOut + 10);
    rst_n = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1;
    reset_cycle = cycle;
    run_until(base + 4 * SlotCycles + 300);
    ready_percent = 60;
    train(10, -1, 0, base);
    run_until(events[event_count-1].c0 + 600);
    check_counts();

    if (overlap_cycles == 0) fail("no buffer write met a held read");
    if (verbose) $display("tb_egress: %0d events, %0d overlap cycles", event_count, overlap_cycles);
    $display("tb_egress: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
