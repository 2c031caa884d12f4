`timescale 1ns / 1ps

module tb_tau_egress;
  import lpw_tau_pkg::*;
  import tb_unit_pkg::*;

`ifdef TB_LIST
  localparam int List = `TB_LIST;
`else
  localparam int List = MaxList;
`endif

  localparam int Beats = List;
  localparam int ClaimAfterSwap = TimeClaim - TimeSwap;
  localparam int FirstOutAfterSwap = TimeFirstOut - TimeSwap;
  // the resolve's results are final here, and the next event's start to replace them there
  localparam int ResultsAfterSwap = 170 - TimeSwap;
  localparam int ReplacedAfterSwap = ClaimAfterSwap + 1;
  localparam int Events = 600;
  localparam int Watchdog = 400000;
  localparam int NoCycle = -1_000_000;

  logic clk = 1'b0;
  logic rst_n;

  logic swap;
  tau_ctx_t ctx;
  logic [ListCountWidth-1:0] seeds_kept;
  logic [InputCountWidth-1:0] seeds_truncated;
  logic [ListCountWidth-1:0] targets_kept;
  logic [InputCountWidth-1:0] targets_truncated;
  tau_t [List-1:0] ranked;
  target_word_t [List-1:0] targets;
  logic [ListCountWidth-1:0] taus;
  logic [ListCountWidth-1:0] seeds_cleaned;
  logic [ListCountWidth-1:0] taus_isolated;
  logic [ListCountWidth-1:0] targets_isolated;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic retire_valid;
  tau_retire_t retire;

  lpw_tau_egress #(
      .LIST(List)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .ctx(ctx),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated),
      .ranked(ranked),
      .targets(targets),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  always #1 clk = ~clk;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyStalls,
    ReadyWindow
  } ready_e;

  // one event as the units before the egress give it
  typedef struct {
    int swap_cycle;
    tau_ctx_t ctx;
    int seeds_kept;
    int seeds_truncated;
    int targets_kept;
    int targets_truncated;
    tau_t ranked[MaxList];
    target_word_t targets[MaxList];
    int taus;
    int cleaned;
    int taus_isolated;
    int targets_isolated;
  } event_t;

  typedef struct {
    logic [BeatWidth-1:0] data;
    logic [TuserWidth-1:0] user;
    bit last;
    int claim_cycle;
    bit first;
    string label;
  } beat_t;

  event_t events[$];
  event_t claims[$];
  beat_t beats[$];
  int cycle;
  int outstanding;
  int last_accept;
  bit presenting;
  ready_e ready_mode;
  int stall_left;
  int window_start;
  int window_end;
  int sent;
  int dropped;
  int freed_at_claim;

  // random bits, one word at a time so that every simulator draws them in the same order
  function automatic logic [511:0] random_bits();
    for (int w = 0; w < 16; w++) random_bits[32*w+:32] = rand32();
  endfunction

  function automatic int min_of(input int a, input int b);
    return a < b ? a : b;
  endfunction

  // counts that balance as the ingest, the lists and the resolve make them
  function automatic event_t random_event(input int seq, input int swap_cycle);
    event_t ev;
    int stored;
    int seeds_in;
    int targets_in;
    int placed;
    ev.swap_cycle = swap_cycle;
    ev.ctx = tau_ctx_t'(random_bits());
    ev.ctx.seq = SeqWidth'(seq);
    ev.ctx.overlong = chance(10);
    stored = chance(20) ? MaxParticles : rand_range(0, MaxParticles);
    ev.ctx.count.stored = InputCountWidth'(stored);
    ev.ctx.count.truncated = (stored == MaxParticles && chance(50)) ?
        InputCountWidth'(rand_range(1, 40)) : '0;
    ev.ctx.count.below_cut = InputCountWidth'(rand_range(0, 60));
    ev.ctx.count.particles_in = ev.ctx.count.stored + ev.ctx.count.truncated +
        ev.ctx.count.below_cut;
    seeds_in = chance(20) ? 0 : rand_range(0, stored);
    targets_in = chance(20) ? 0 : rand_range(0, stored);
    ev.ctx.count.seeds_in = InputCountWidth'(seeds_in);
    ev.ctx.count.targets_in = InputCountWidth'(targets_in);
    ev.seeds_kept = min_of(seeds_in, List);
    ev.seeds_truncated = seeds_in - ev.seeds_kept;
    ev.targets_kept = min_of(targets_in, List);
    ev.targets_truncated = targets_in - ev.targets_kept;

    ev.taus = (ev.seeds_kept == 0) ? 0 : rand_range(1, ev.seeds_kept);
    ev.cleaned = ev.seeds_kept - ev.taus;
    ev.taus_isolated = 0;
    ev.targets_isolated = 0;
    placed = 0;
    for (int k = 0; k < MaxList; k++) begin
      ev.ranked[k]  = '0;
      ev.targets[k] = '0;
    end
    for (int k = 0; k < ev.taus; k++) begin
      ev.ranked[k] = tau_t'(random_bits());
      ev.ranked[k].found = 1'b1;
      ev.ranked[k].word.zero = '0;
      if (ev.ranked[k].word.pt == '0) ev.ranked[k].word.pt = 16'd1;
      if (ev.ranked[k].word.isolated) ev.taus_isolated++;
    end
    for (int m = 0; m < ev.targets_kept; m++) begin
      ev.targets[m] = target_word_t'(random_bits());
      ev.targets[m].zero = '0;
      if (ev.targets[m].particle.pt == '0) ev.targets[m].particle.pt = 16'd1;
      if (ev.targets[m].isolated) ev.targets_isolated++;
    end
    return ev;
  endfunction

  // drive, the swap and the context, then the results shortly before the claim
  task automatic drive_junk_results();
    for (int k = 0; k < List; k++) begin
      ranked[k]  = tau_t'(random_bits());
      targets[k] = target_word_t'(random_bits());
    end
    {taus, seeds_cleaned, taus_isolated, targets_isolated} = 20'(rand32());
  endtask

  task automatic drive_results(input event_t ev);
    for (int k = 0; k < List; k++) begin
      ranked[k]  = ev.ranked[k];
      targets[k] = ev.targets[k];
    end
    taus = ListCountWidth'(ev.taus);
    seeds_cleaned = ListCountWidth'(ev.cleaned);
    taus_isolated = ListCountWidth'(ev.taus_isolated);
    targets_isolated = ListCountWidth'(ev.targets_isolated);
  endtask

  always @(negedge clk) begin
    swap = 1'b0;
    ctx = tau_ctx_t'(random_bits());
    {seeds_kept, seeds_truncated, targets_kept, targets_truncated} = 26'(rand32());
    foreach (events[i]) begin
      if (cycle == events[i].swap_cycle) begin
        swap = 1'b1;
        ctx = events[i].ctx;
        seeds_kept = ListCountWidth'(events[i].seeds_kept);
        seeds_truncated = InputCountWidth'(events[i].seeds_truncated);
        targets_kept = ListCountWidth'(events[i].targets_kept);
        targets_truncated = InputCountWidth'(events[i].targets_truncated);
      end
      if (cycle == events[i].swap_cycle + ResultsAfterSwap) drive_results(events[i]);
      if (cycle == events[i].swap_cycle + ReplacedAfterSwap) drive_junk_results();
    end

    case (ready_mode)
      ReadyAlways: m_axis_tready = 1'b1;
      ReadyRandom: m_axis_tready = chance(70);
      ReadyWindow: m_axis_tready = cycle >= window_start && cycle <= window_end;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          m_axis_tready = 1'b0;
        end else begin
          m_axis_tready = 1'b1;
          if (chance(2)) stall_left = rand_range(20, 400);
        end
      end
    endcase
  end

  // the event's beats and record, from the specification's output event and counters
  function automatic logic [TuserWidth-1:0] expected_user(input event_t ev);
    logic [TuserWidth-1:0] user;
    user = '0;
    user[SeqWidth-1:0] = ev.ctx.seq;
    user[TuserOverlongBit] = ev.ctx.overlong;
    user[TuserParticlesTruncatedBit] = ev.ctx.count.truncated != 0;
    user[TuserSeedsTruncatedBit] = ev.seeds_truncated != 0;
    user[TuserTargetsTruncatedBit] = ev.targets_truncated != 0;
    return user;
  endfunction

  task automatic push_beats(input event_t ev, input int claim_cycle);
    for (int b = 0; b < Beats; b++) begin
      beat_t beat;
      if (b < Beats / 2) begin
        beat.data = {ev.ranked[2*b+1].word, ev.ranked[2*b].word};
      end else begin
        beat.data = {ev.targets[2*(b-Beats/2)+1], ev.targets[2*(b-Beats/2)]};
      end
      beat.user = expected_user(ev);
      beat.last = b == Beats - 1;
      beat.claim_cycle = claim_cycle;
      beat.first = b == 0;
      beat.label = $sformatf("event %0d beat %0d", ev.ctx.seq, b);
      beats.push_back(beat);
    end
  endtask

  task automatic check_retire(input event_t ev, input bit out);
    tau_retire_t want;
    want = '0;
    want.event_out = out;
    want.event_dropped = !out;
    want.event_overlong = ev.ctx.overlong;
    want.event_truncated = ev.ctx.count.truncated != 0;
    want.particles_in = ev.ctx.count.particles_in;
    want.below_cut = ev.ctx.count.below_cut;
    want.truncated = ev.ctx.count.truncated;
    want.stored = ev.ctx.count.stored;
    want.seeds_in = ev.ctx.count.seeds_in;
    want.seeds_truncated = InputCountWidth'(ev.seeds_truncated);
    want.taus = ListCountWidth'(ev.taus);
    want.seeds_cleaned = ListCountWidth'(ev.cleaned);
    want.taus_sent = out ? ListCountWidth'(ev.taus) : '0;
    want.taus_dropped = out ? '0 : ListCountWidth'(ev.taus);
    want.taus_isolated = ListCountWidth'(ev.taus_isolated);
    want.targets_in = ev.ctx.count.targets_in;
    want.targets_truncated = InputCountWidth'(ev.targets_truncated);
    want.targets_sent = out ? ListCountWidth'(ev.targets_kept) : '0;
    want.targets_dropped = out ? '0 : ListCountWidth'(ev.targets_kept);
    want.targets_isolated = ListCountWidth'(ev.targets_isolated);
    check(retire == want, $sformatf(
          "event %0d: retire record %h, expected %h", ev.ctx.seq, retire, want));
  endtask

  // a beat is presented in the cycle after the one before it is taken, and the first beat of
  // an event no earlier than two cycles after its claim
  function automatic int due_cycle(input beat_t beat);
    if (beat.first && beat.claim_cycle + 2 > last_accept + 1) return beat.claim_cycle + 2;
    return last_accept + 1;
  endfunction

  // score
  bit retire_due;
  bit retire_out;
  event_t retire_event;

  always @(posedge clk) begin
    bit release_now;
    cycle <= cycle + 1;
    if (!rst_n) begin
      presenting <= 1'b0;
    end else begin
      release_now = m_axis_tvalid && m_axis_tready && m_axis_tlast;

      // retire record one cycle after the claim
      check(retire_valid == retire_due, $sformatf(
            "cycle %0d: retire strobe %0b, expected %0b", cycle, retire_valid, retire_due));
      if (retire_due && retire_valid) check_retire(retire_event, retire_out);
      retire_due = 1'b0;

      // claim, with a slot freed by a last beat taken in this cycle counted free
      if (claims.size() != 0 && cycle == claims[0].swap_cycle + ClaimAfterSwap) begin
        event_t ev;
        ev = claims.pop_front();
        retire_due = 1'b1;
        retire_event = ev;
        retire_out = outstanding - int'(release_now) < 2;
        if (outstanding == 2 && release_now) freed_at_claim++;
        if (retire_out) begin
          push_beats(ev, cycle);
          outstanding++;
          sent++;
        end else begin
          dropped++;
        end
      end

      // output beats, each presented in the cycle after the one before is taken
      if (m_axis_tvalid) begin
        if (beats.size() == 0) begin
          fail($sformatf("cycle %0d: beat with none expected", cycle));
        end else begin
          beat_t want;
          want = beats[0];
          if (!presenting) begin
            check(cycle == due_cycle(want), $sformatf(
                  "%s: presented at cycle %0d, expected %0d", want.label, cycle, due_cycle(want)));
          end
          check(m_axis_tdata == want.data, $sformatf(
                "%s: data %h, expected %h", want.label, m_axis_tdata, want.data));
          check(m_axis_tuser == want.user, $sformatf(
                "%s: tuser %h, expected %h", want.label, m_axis_tuser, want.user));
          check(m_axis_tlast == want.last, $sformatf(
                "%s: tlast %0b, expected %0b", want.label, m_axis_tlast, want.last));
        end
      end else if (beats.size() != 0 && cycle == due_cycle(beats[0])) begin
        fail($sformatf("%s: not presented at cycle %0d", beats[0].label, cycle));
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (beats.size() != 0) void'(beats.pop_front());
        last_accept = cycle;
        if (m_axis_tlast) outstanding--;
        presenting <= 1'b0;
      end else begin
        presenting <= m_axis_tvalid;
      end
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    events.delete();
    claims.delete();
    beats.delete();
    outstanding = 0;
    last_accept = NoCycle;
    retire_due  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int next_swap;
    int last_swap;
    int reset_at;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_xorshift64(64'h510e_527f_ade6_82d1 ^ longint'(seed));
    cycle = 0;
    sent = 0;
    dropped = 0;
    freed_at_claim = 0;
    stall_left = 0;
    ready_mode = ReadyAlways;
    m_axis_tready = 1'b1;
    drive_junk_results();
    reset_all();

    next_swap = cycle + 10;
    reset_at  = Events / 2;
    for (int i = 0; i < Events; i++) begin
      event_t ev;
      if (i % 100 == 0) ready_mode = ready_e'((i / 100) % 3);
      if (i == reset_at) begin
        // a reset between a swap and its claim takes that event and every beat with it
        int reset_cycle;
        reset_cycle = last_swap + rand_range(1, ClaimAfterSwap - 1);
        while (cycle < reset_cycle) @(negedge clk);
        reset_all();
        next_swap = cycle + 10;
      end
      ev = random_event(i, next_swap);
      last_swap = next_swap;
      events.push_back(ev);
      claims.push_back(ev);
      while (events.size() > 3) void'(events.pop_front());
      next_swap += SlotCycles + (chance(60) ? 0 : rand_range(1, 120));
      while (cycle < ev.swap_cycle) @(negedge clk);
      if (cycle > Watchdog) break;
    end

    // Three events at full rate, the consumer taking exactly the first event's beats so that its
    // last beat is taken one cycle before, in, or one cycle after the third event's claim.
    for (int offset = -1; offset <= 1; offset++) begin
      ready_mode = ReadyAlways;
      while ((beats.size() != 0 || claims.size() != 0) && cycle < Watchdog) @(negedge clk);
      next_swap = cycle + 10;
      window_end = next_swap + 2 * SlotCycles + ClaimAfterSwap + offset;
      window_start = window_end - Beats + 1;
      ready_mode = ReadyWindow;
      for (int k = 0; k < 3; k++) begin
        event_t ev;
        ev = random_event(Events + 3 * (offset + 1) + k, next_swap);
        events.push_back(ev);
        claims.push_back(ev);
        while (events.size() > 3) void'(events.pop_front());
        next_swap += SlotCycles;
        while (cycle < ev.swap_cycle) @(negedge clk);
      end
      while (cycle <= window_end) @(negedge clk);
    end
    ready_mode = ReadyAlways;
    while (cycle < next_swap + FirstOutAfterSwap + 4 * Beats) @(negedge clk);

    check(claims.size() == 0, $sformatf("%0d claims never made", claims.size()));
    check(beats.size() == 0, $sformatf("%0d beats never sent", beats.size()));
    check(sent > Events / 2 && dropped > 0 && freed_at_claim > 0, $sformatf(
          "%0d events sent, %0d dropped and %0d claims of a freed slot, expected each",
          sent,
          dropped,
          freed_at_claim
          ));
    $display(
        "tb_tau_egress: %0d events sent, %0d dropped, %0d claims of a slot freed in their cycle",
        sent, dropped, freed_at_claim);
    $display("tb_tau_egress: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
