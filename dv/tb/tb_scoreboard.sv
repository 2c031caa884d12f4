`timescale 1ns / 1ps

module tb_scoreboard
  import tb_replay_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_tvalid,
    input logic         s_tready,
    input logic [127:0] s_tdata,
    input logic         s_tlast,
    input logic         m_tvalid,
    input logic         m_tready,
    input logic [127:0] m_tdata,
    input logic         m_tlast,
    input logic [ 17:0] m_tuser
);

  localparam int SettleCycles = 16;
  localparam int DrainQuiet = 300;
  localparam int DrainTimeout = 200000;

  typedef enum int {
    InWaitFirst,
    InOpen,
    InDiscard
  } in_state_e;

  typedef struct {
    int epoch;
    int charged;
    int neutral;
  } drop_t;

  longint edge_count;
  bit started;
  bit in_reset;
  longint release_edge;
  bit settled;
  bit always_ready;

  // input side
  in_state_e in_state;
  bit have_prev;
  longint prev_t0;
  int event_count;
  longint event_t0[int];
  longint event_last[int];
  int applies_resolved;
  int charged_slots;
  int neutral_slots;
  logic [63:0] neutral_words[$];
  int neutral_first[int];
  int neutral_count[int];
  int beat_index;
  int beat_in_event;
  longint offer_edge;
  bit last_s_tvalid;
  bit last_s_handshake;

  // claims and drops
  int claim_next;
  int occupied;
  int pending;
  bit dropped[int];
  bit empty_at_claim[int];
  int out_order[$];
  drop_t drops[$];

  // output side
  bit out_active;
  bit out_ignore;
  int out_seq;
  int out_beat;
  bit first_valid_seen;
  longint first_valid_edge;
  logic [63:0] out_words[$];
  bit expect_valid;
  bit last_m_tvalid;
  bit last_m_tready;
  logic [127:0] last_m_tdata;
  bit last_m_tlast;
  logic [17:0] last_m_tuser;

  // measurements
  int latency_min;
  int latency_max;
  int latency_count;
  longint rate_sum;
  int rate_count;
  int drain_wait;
  int drain_total;
  int events_seen;
  int events_dropped;
  int events_forgotten;

  initial begin
    string text;
    edge_count = 0;
    started = 0;
    in_reset = 1;
    settled = 0;
    release_edge = 0;
    always_ready = 1;
    if ($value$plusargs("ready=%s", text)) always_ready = text == "always";
    latency_min = 0;
    latency_max = 0;
    latency_count = 0;
    rate_sum = 0;
    rate_count = 0;
    drain_wait = 0;
    drain_total = 0;
    events_seen = 0;
    events_dropped = 0;
    events_forgotten = 0;
    beat_index = 0;
    epoch_now = 0;
    pending = 0;
    applies_resolved = 0;
    restart();
  end

  function automatic void restart();
    in_state = InWaitFirst;
    have_prev = 0;
    event_count = 0;
    event_t0.delete();
    event_last.delete();
    neutral_words.delete();
    neutral_first.delete();
    neutral_count.delete();
    charged_slots = 0;
    neutral_slots = 0;
    claim_next = 0;
    occupied = 0;
    dropped.delete();
    empty_at_claim.delete();
    events_forgotten += pending;
    if (pending > 0) cover_hit("core_reset_forgets_events");
    pending = 0;
    out_order.delete();
    out_active = 0;
    out_ignore = 0;
    out_beat = 0;
    first_valid_seen = 0;
    out_words.delete();
    expect_valid = 0;
    last_s_tvalid = 0;
    last_s_handshake = 0;
    last_m_tvalid = 0;
    last_m_tready = 0;
    counters_reset();
  endfunction

  // next stim beat and whether it opens an event
  function automatic int next_stim_beat(int from);
    for (int i = from; i < stim.size(); i++) if (stim[i].kind == RecBeat) return i;
    return -1;
  endfunction

  function automatic bit opens_event(int index);
    for (int i = index - 1; i >= 0; i--) begin
      if (stim[i].kind == RecEvent) return 1;
      if (stim[i].kind == RecBeat || stim[i].kind == RecResetCore) return 0;
    end
    return 0;
  endfunction

  function automatic void store_words(logic [127:0] data);
    for (int w = 0; w < 2; w++) begin
      logic [63:0] word;
      word = data[64*w+:64];
      case (word_class(
          word
      ))
        1: if (charged_slots < LANES) charged_slots++;
        2:
        if (neutral_slots < LANES) begin
          neutral_slots++;
          neutral_words.push_back(word);
          neutral_count[event_count-1]++;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void input_beat();
    int index;
    int seq;
    longint cycle;
    longint beat_counts;
    index = next_stim_beat(beat_index);
    if (index < 0) begin
      fail("beat accepted beyond the end of the stimulus");
    end else begin
      check(s_tdata == stim[index].beat && s_tlast == stim[index].last, $sformatf(
            "accepted beat %032h last %0d differs from stim line %0d",
            s_tdata,
            s_tlast,
            stim[index].line
            ));
      if (in_state == InWaitFirst)
        check(opens_event(index), $sformatf(
              "beat of stim line %0d opens an event in the block, not in the stimulus",
              stim[index].line
              ));
      beat_index = index + 1;
    end

    // discards and bad types count a fixed number of cycles after their beat
    beat_in_event = in_state == InWaitFirst ? 0 : beat_in_event + 1;
    seq = in_state == InWaitFirst ? event_count : event_count - 1;
    beat_counts = beat_key(epoch_now, seq, beat_in_event);
    if (accept_exp.exists(beat_counts))
      add_increment(edge_count + BeatCountCycles, accept_exp[beat_counts]);

    case (in_state)
      InWaitFirst: begin
        seq = event_count;
        event_count++;
        pending++;
        events_seen++;
        event_t0[seq] = edge_count;
        last_event_edge = edge_count;
        neutral_first[seq] = neutral_words.size();
        neutral_count[seq] = 0;
        charged_slots = 0;
        neutral_slots = 0;
        if (have_prev) begin
          check(edge_count - prev_t0 >= SlotCycles, $sformatf(
                "event %0d accepted %0d cycles after the previous one", seq, edge_count - prev_t0));
          if (offer_edge <= prev_t0 + SlotCycles) begin
            check(edge_count - prev_t0 == SlotCycles, $sformatf(
                  "held first beat of event %0d taken %0d cycles after the previous one",
                  seq,
                  edge_count - prev_t0
                  ));
            rate_sum += edge_count - prev_t0;
            rate_count++;
            cover_hit("back_to_back_event");
          end
        end
        have_prev = 1;
        prev_t0   = edge_count;
        store_words(s_tdata);
        in_state = s_tlast ? InWaitFirst : InOpen;
      end
      InOpen: begin
        cycle = edge_count - prev_t0;
        if (cycle < WindowCycles) begin
          store_words(s_tdata);
          if (s_tlast) in_state = InWaitFirst;
        end else begin
          cover_hit("overlong_input");
          in_state = s_tlast ? InWaitFirst : InDiscard;
        end
      end
      default: if (s_tlast) in_state = InWaitFirst;
    endcase
    if (s_tlast) event_last[event_count-1] = edge_count;
  endfunction

  function automatic void claim();
    int seq;
    int k;
    seq = claim_next;
    claim_next++;
    k = key(epoch_now, seq);
    if (variant_wait.exists(k)) begin
      fail($sformatf(
           "event %0d claimed before APPLY_EVENT told which apply of stim line %0d took",
           seq,
           variant_wait[k]
           ));
      variant_wait.delete(k);
    end
    if (!out_exp.exists(k)) begin
      fail($sformatf("no expected output for event %0d of epoch %0d", seq, epoch_now));
      pending--;
      dropped[seq] = 1;
      return;
    end
    if (stat_count.exists(k)) cover_hit($sformatf("regions_%0d", stat_count[k]));
    if (retire_exp.exists(k)) begin
      counter_vec_t counts;
      counts = retire_exp[k];
      if (occupied >= 2) begin
        counts[CounterEventsDropped] += counts[CounterEventsOut];
        counts[CounterChargedDropped] += counts[CounterChargedSent];
        counts[CounterNeutralDropped] += counts[CounterNeutralSent];
        counts[CounterEventsOut]   = 0;
        counts[CounterChargedSent] = 0;
        counts[CounterNeutralSent] = 0;
      end
      add_increment(event_t0[seq] + RetireCycles, counts);
      retire_edges.push_back(event_t0[seq] + RetireCycles);
    end else begin
      fail($sformatf("no counter record for event %0d of epoch %0d", seq, epoch_now));
    end
    if (occupied >= 2) begin
      dropped[seq] = 1;
      pending--;
      events_dropped++;
      drops.push_back('{epoch_now, out_exp[k].charged, out_exp[k].neutral});
      cover_hit("drop");
      if (!always_ready) cover_hit("drop_under_stall");
      check(!always_ready, $sformatf("event %0d dropped with the consumer always ready", seq));
    end else begin
      dropped[seq] = 0;
      empty_at_claim[seq] = occupied == 0;
      occupied++;
      out_order.push_back(seq);
    end
  endfunction

  // The event that APPLY_EVENT names after a timed apply chooses the case's group of every
  // event whose outcome depends on the apply.
  function automatic void resolve_apply(timed_apply_t apply);
    string where;
    int taker;
    int found;
    int waiting[$];
    where = $sformatf("apply of stim line %0d", apply.line);
    taker = apply_taker(apply, event_t0, event_last, event_count);
    if (taker < 0) return;
    found = 0;
    foreach (variants[v]) if (variants[v].line == apply.line) found++;
    check(found > 0, $sformatf("%s: the case gives no outcome of it", where));
    foreach (variant_wait[k]) if (variant_wait[k] == apply.line) waiting.push_back(k);
    foreach (waiting[w]) begin
      if (choose_variant(apply.line, taker & 16'hFFFF, waiting[w])) cover_hit("apply_timed");
      else
        fail($sformatf(
             "%s: taken by event %0d, for which the case gives no group of event %0d",
             where,
             taker,
             waiting[w] % 65536
             ));
    end
  endfunction

  function automatic void weight_checks(int seq);
    int k;
    out_rec_t exp;
    int rtl_weight[int];
    int slot;
    int first;
    int count;
    k = key(epoch_now, seq);
    exp = out_exp[k];
    first = neutral_first.exists(seq) ? neutral_first[seq] : 0;
    count = neutral_count.exists(seq) ? neutral_count[seq] : 0;
    slot = 0;
    for (int i = exp.charged; i < exp.charged + exp.neutral && i < out_words.size(); i++) begin
      logic [63:0] word;
      int weight;
      int weighted;
      word   = out_words[i];
      weight = int'(word[63:48]);
      check(weight <= 32'h8000, $sformatf("event %0d: weight %04h above 1.0", seq, weight));
      while (slot < count && neutral_words[first+slot][47:16] != word[47:16]) slot++;
      if (slot >= count) begin
        fail($sformatf("event %0d: output neutral %016h matches no input neutral", seq, word));
        break;
      end
      weighted = (int'(neutral_words[first+slot][15:0]) * weight + 16384) >>> 15;
      check(int'(word[15:0]) == weighted && weighted != 0, $sformatf(
            "event %0d slot %0d: weighted pt %0d for pt %0d and weight %0d",
            seq,
            slot,
            word[15:0],
            neutral_words[first+slot][15:0],
            weight
            ));
      rtl_weight[slot] = weight;
      slot++;
    end

    if (!weight_first.exists(k)) return;
    for (int a = weight_first[k]; a < weight_first[k] + weight_count[k]; a++) begin
      int weight_a;
      int regions_with_median;
      check(weight_exp[a].weight >= 0 && weight_exp[a].weight <= 32'h8000, $sformatf(
            "event %0d slot %0d: expected weight %0d out of range",
            seq,
            weight_exp[a].slot,
            weight_exp[a].weight
            ));
      if (rtl_weight.exists(weight_exp[a].slot))
        check(rtl_weight[weight_exp[a].slot] == weight_exp[a].weight, $sformatf(
              "event %0d slot %0d: weight %0d, expected %0d",
              seq,
              weight_exp[a].slot,
              rtl_weight[weight_exp[a].slot],
              weight_exp[a].weight
              ));
      if (weight_exp[a].alpha <= weight_exp[a].median) continue;

      // monotonic only where the median names one region
      regions_with_median = 0;
      if (stat_first.exists(k))
        for (int s = stat_first[k]; s < stat_first[k] + stat_count[k]; s++)
        if (stat_exp[s].median == weight_exp[a].median) regions_with_median++;
      if (regions_with_median != 1) continue;
      weight_a = rtl_weight.exists(weight_exp[a].slot) ? rtl_weight[weight_exp[a].slot] :
          weight_exp[a].weight;
      for (int b = weight_first[k]; b < weight_first[k] + weight_count[k]; b++) begin
        int weight_b;
        if (weight_exp[b].median != weight_exp[a].median) continue;
        if (weight_exp[b].alpha <= weight_exp[a].alpha) continue;
        weight_b = rtl_weight.exists(weight_exp[b].slot) ? rtl_weight[weight_exp[b].slot] :
            weight_exp[b].weight;
        check(weight_b >= weight_a, $sformatf(
              "event %0d: weight falls from %0d to %0d as alpha rises from %0d to %0d",
              seq,
              weight_a,
              weight_b,
              weight_exp[a].alpha,
              weight_exp[b].alpha
              ));
        cover_hit("weight_monotonic_pair");
      end
    end
  endfunction

  function automatic void output_start();
    int seq;
    int position;
    seq = int'(m_tuser[15:0]);
    out_ignore = 0;
    out_active = 1;
    out_beat = 0;
    out_words.delete();
    if (out_order.size() == 0) begin
      fail($sformatf("unexpected output event %0d", seq));
      out_ignore = 1;
      return;
    end
    if (seq != out_order[0]) begin
      position = -1;
      foreach (out_order[i]) if (out_order[i] == seq) position = i;
      if (position < 0) begin
        fail($sformatf(
             "output event %0d, expected %0d%s",
             seq,
             out_order[0],
             (dropped.exists(
                 seq
             ) && dropped[seq]) ? " (predicted as dropped)" : ""
             ));
        out_ignore = 1;
        return;
      end
      for (int i = 0; i < position; i++) begin
        fail($sformatf("event %0d missing from the output", out_order[0]));
        void'(out_order.pop_front());
        occupied--;
        pending--;
      end
    end
    out_seq = seq;
  endfunction

  function automatic void output_beat();
    int k;
    out_rec_t exp;
    out_beat_t beat;
    if (!out_active) output_start();
    out_words.push_back(m_tdata[63:0]);
    out_words.push_back(m_tdata[127:64]);
    if (!out_ignore) begin
      k   = key(epoch_now, out_seq);
      exp = out_exp[k];
      if (out_beat >= exp.nbeats) begin
        fail($sformatf("event %0d: beat %0d beyond the expected %0d", out_seq, out_beat, exp.nbeats
             ));
      end else begin
        beat = out_beats[exp.first_beat+out_beat];
        check(m_tdata == beat.data && m_tlast == beat.last && m_tuser == exp.tuser, $sformatf(
              "event %0d beat %0d: tdata %032h tlast %0d tuser %05h, expected %032h %0d %05h",
              out_seq,
              out_beat,
              m_tdata,
              m_tlast,
              m_tuser,
              beat.data,
              beat.last,
              exp.tuser
              ));
      end
    end
    out_beat++;
    if (m_tlast) begin
      if (!out_ignore) begin
        check(out_beat == exp.nbeats, $sformatf(
              "event %0d: %0d beats, expected %0d", out_seq, out_beat, exp.nbeats));
        weight_checks(out_seq);
        if (exp.charged + exp.neutral == 0) cover_hit("event_empty");
        if ((exp.charged + exp.neutral) % 2 == 1) cover_hit("event_odd_words");
        if (exp.tuser[16]) cover_hit("event_truncated");
        if (exp.tuser[17]) cover_hit("event_overlong");
        void'(out_order.pop_front());
        occupied--;
        pending--;
      end
      out_active = 0;
      out_ignore = 0;
      first_valid_seen = 0;
    end
  endfunction

  function automatic void latency_check();
    int seq;
    int latency;
    seq = int'(m_tuser[15:0]);
    first_valid_seen = 1;
    if (!event_t0.exists(seq) || !empty_at_claim.exists(seq)) return;
    latency = int'(edge_count - event_t0[seq]);
    check(latency >= FirstOutCycles, $sformatf(
          "event %0d: first beat %0d cycles after cycle 0", seq, latency));
    if (empty_at_claim[seq]) begin
      check(latency == FirstOutCycles, $sformatf(
            "event %0d: first beat %0d cycles after cycle 0 with the buffer empty, expected %0d",
            seq,
            latency,
            FirstOutCycles
            ));
      if (latency_count == 0 || latency < latency_min) latency_min = latency;
      if (latency_count == 0 || latency > latency_max) latency_max = latency;
      latency_count++;
    end
  endfunction

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    clk_edge = edge_count;
    clk_edge_time = $realtime;
    if (!rst_n) begin
      if (!in_reset && started) begin
        epoch_now++;
        restart();
      end
      in_reset = 1;
      settled  = 0;
      if (started) begin
        if (s_tready !== 1'b0) fail("s_axis_tready high in reset");
        if (m_tvalid !== 1'b0) fail("m_axis_tvalid high in reset");
      end
    end else begin
      if (in_reset) begin
        in_reset = 0;
        started = 1;
        release_edge = edge_count;
      end
      if (!settled) begin
        if (s_tready === 1'b1) settled = 1;
        else if (edge_count - release_edge > SettleCycles) begin
          fail($sformatf(
               "s_axis_tready low %0d cycles after the core reset", edge_count - release_edge));
          settled = 1;
        end
      end

      // upstream link
      if (s_tvalid && (!last_s_tvalid || last_s_handshake)) offer_edge = edge_count;
      if ($isunknown(s_tready)) fail("s_axis_tready unknown");
      if (in_state == InWaitFirst && have_prev && edge_count - prev_t0 < SlotCycles) begin
        if (s_tvalid && s_tready) fail("first beat accepted before cycle 86 of the previous event");
        if (s_tvalid && !s_tready) cover_hit("first_beat_held");
      end else if (settled && s_tready !== 1'b1) begin
        fail($sformatf("s_axis_tready low outside the hold-off (%s)", in_state.name()));
      end
      if (s_tvalid && s_tready === 1'b1) input_beat();
      last_s_tvalid = s_tvalid;
      last_s_handshake = s_tvalid && s_tready;


      // output stream
      if ($isunknown(m_tvalid)) fail("m_axis_tvalid unknown");
      if (last_m_tvalid && !last_m_tready) begin
        if (!(m_tvalid === 1'b1 && m_tdata === last_m_tdata && m_tlast === last_m_tlast &&
              m_tuser === last_m_tuser))
          fail("output beat changed or withdrawn before it was taken");
      end
      if (expect_valid && m_tvalid !== 1'b1)
        fail($sformatf("event %0d: gap between beats with the consumer ready", out_seq));
      expect_valid = 0;
      if (m_tvalid === 1'b1 && !out_active && !first_valid_seen) latency_check();
      if (m_tvalid === 1'b1 && !m_tready) cover_hit("output_backpressure");
      if (m_tvalid === 1'b1 && m_tready) begin
        if ($isunknown({m_tdata, m_tlast, m_tuser})) fail("output beat has unknown bits");
        output_beat();
        expect_valid = !m_tlast;
      end
      last_m_tvalid = m_tvalid === 1'b1;
      last_m_tready = m_tready;
      last_m_tdata  = m_tdata;
      last_m_tlast  = m_tlast;
      last_m_tuser  = m_tuser;

      // a slot freed by this cycle's last beat can take this cycle's claim
      if (claim_next < event_count && event_t0[claim_next] + ClaimCycles <= edge_count) claim();
      while (applies_resolved < timed_applies.size()) begin
        resolve_apply(timed_applies[applies_resolved]);
        applies_resolved++;
      end
    end

    // drain service for the stimulus
    if (drain_request > drain_ack) begin
      drain_total++;
      if (pending == 0 && claim_next == event_count && !out_active && m_tvalid !== 1'b1 && rst_n)
        drain_wait++;
      else drain_wait = 0;
      if (drain_wait >= DrainQuiet) begin
        drain_ack   = drain_request;
        drain_wait  = 0;
        drain_total = 0;
        cover_hit("drain");
      end else if (drain_total >= DrainTimeout) begin
        fail($sformatf(
             "drain: %0d events never left (next expected %0d)",
             pending,
             out_order.size() > 0 ? out_order[0] : -1
             ));
        events_forgotten += out_order.size();
        out_order.delete();
        occupied = 0;
        pending = 0;
        drain_ack = drain_request;
        drain_wait = 0;
        drain_total = 0;
      end
    end
  end

endmodule
