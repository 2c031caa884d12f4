`timescale 1ns / 1ps

module tb_pvf_scoreboard
  import tb_replay_pkg::*;
  import tb_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128,
    parameter int unsigned BINS   = 256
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
    input logic [ 18:0] m_tuser
);

  localparam int SettleCycles = 16;
  localparam int DrainQuiet = 300;
  localparam int DrainTimeout = 200000;
  localparam string FirstBeatName = "vertex beat";
  localparam string FirstBeatCover = "vertex_beat_back_to_back";
  localparam int RecipEntries = 256;
  localparam int NearCycles = 16;

  typedef enum int {
    InWaitFirst,
    InOpen,
    InDiscard
  } in_state_e;

  // what the testbench saw of one accepted event
  typedef struct {
    int event_index;
    longint t0;
    int tracks_in;
    int truncated;
    bit overlong;
    int first_word;
    int stored;
    bit have_record;
    bit dropped;
  } event_t;

  typedef struct {
    bit valid;
    int z0;
    int peak_bin;
    int sum;
    int filled;
    int outside;
  } vertex_t;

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
  event_t events[int];
  logic [63:0] stored_words[$];
  bit same_beat[$];
  int beat_index;
  int current_index;
  longint offer_edge;
  bit last_s_tvalid;
  bit last_s_handshake;

  // claims, retires and drops
  int claim_next;
  int retire_next;
  int occupied;
  int pending;
  int out_order[$];
  int drops;
  bit claimed[int];

  // first and last beat edges of every event, for the timed applies
  longint event_t0[int];
  longint event_last[int];
  int applies_resolved;

  // output side
  bit out_active;
  bit out_ignore;
  int out_seq;
  int out_seq_before;
  int out_beat;
  int out_flagged;
  bit vertex_valid;
  int vertex_z0;
  bit first_valid_seen;
  bit expect_valid;
  longint last_out_edge;
  bit last_m_tvalid;
  bit last_m_tready;
  logic [127:0] last_m_tdata;
  bit last_m_tlast;
  logic [18:0] last_m_tuser;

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
  int recip[RecipEntries];

  initial begin
    string text;
    edge_count = 0;
    started = 0;
    in_reset = 1;
    settled = 0;
    release_edge = 0;
    always_ready = 1;
    if ($value$plusargs("ready=%s", text)) always_ready = text == "always";
    if ($test$plusargs("claim_edge")) always_ready = 0;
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
    drops = 0;
    applies_resolved = 0;
    for (int f = 0; f < RecipEntries; f++)
    recip[f] = ((1 << 21) + 513 + 2 * f) / (2 * (513 + 2 * f));
    restart();
  end

  function automatic void restart();
    in_state = InWaitFirst;
    have_prev = 0;
    event_count = 0;
    events.delete();
    event_t0.delete();
    event_last.delete();
    stored_words.delete();
    same_beat.delete();
    claim_next = 0;
    retire_next = 0;
    occupied = 0;
    events_forgotten += pending;
    if (pending > 0) cover_hit("core_reset_forgets_events");
    if (out_active) cover_hit("core_reset_cuts_output");
    pending = 0;
    out_order.delete();
    out_active = 0;
    out_ignore = 0;
    out_beat = 0;
    out_seq_before = -1;
    first_valid_seen = 0;
    expect_valid = 0;
    last_out_edge = -1;
    last_s_tvalid = 0;
    last_s_handshake = 0;
    last_m_tvalid = 0;
    last_m_tready = 0;
    last_retired = -1;
    counters_reset();
  endfunction

  function automatic int next_stim_beat(int from);
    for (int i = from; i < stim.size(); i++) if (stim[i].kind == RecBeat) return i;
    return -1;
  endfunction

  // the E record of a beat that opens an event, or -1
  function automatic int opening_record(int index);
    for (int i = index - 1; i >= 0; i--) begin
      if (stim[i].kind == RecEvent) return i;
      if (stim[i].kind == RecBeat || stim[i].kind == RecResetCore) return -1;
    end
    return -1;
  endfunction

  function automatic int word_tracks(logic [127:0] data);
    return int'(data[15:0] != 0) + int'(data[79:64] != 0);
  endfunction

  function automatic void store_words(int seq, logic [127:0] data);
    for (int w = 0; w < 2; w++) begin
      if (data[64*w+:16] == 0) begin
        cover_hit("null_word");
        continue;
      end
      events[seq].tracks_in++;
      if (events[seq].stored < TRACKS) begin
        stored_words.push_back(data[64*w+:64]);
        same_beat.push_back(w == 1 && data[15:0] != 0);
        events[seq].stored++;
      end else begin
        events[seq].truncated++;
      end
    end
  endfunction

  function automatic void input_beat();
    int index;
    int record;
    int seq;
    int line;
    int discarded;
    counter_vec_t counts;
    index  = next_stim_beat(beat_index);
    record = -1;
    line   = 0;
    if (index < 0) begin
      fail("beat accepted beyond the end of the stimulus");
    end else begin
      line = stim[index].line;
      check(s_tdata == stim[index].beat && s_tlast == stim[index].last, $sformatf(
            "accepted beat %032h last %0d differs from stim line %0d", s_tdata, s_tlast, line));
      record = opening_record(index);
      if (in_state == InWaitFirst)
        check(record >= 0, $sformatf(
              "beat of stim line %0d opens an event in the block, not in the stimulus", line));
      else
        check(record < 0, $sformatf(
              "beat of stim line %0d opens an event in the stimulus, not in the block", line));
      beat_index = index + 1;
    end

    case (in_state)
      InWaitFirst: begin
        seq = event_count;
        event_count++;
        pending++;
        events_seen++;
        events[seq] = '{
            event_index: record >= 0 ? stim[record].seq : -1,
            t0: edge_count,
            tracks_in: 0,
            truncated: 0,
            overlong: 0,
            first_word: stored_words.size(),
            stored: 0,
            have_record: 0,
            dropped: 0
        };
        last_event_edge = edge_count;
        event_t0[seq] = edge_count;
        if (edge_count - last_apply_edge <= NearCycles) cover_hit("apply_before_first_beat");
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
        prev_t0 = edge_count;
        current_index = seq;
        store_words(seq, s_tdata);
        in_state = s_tlast ? InWaitFirst : InOpen;
      end
      InOpen: begin
        store_words(current_index, s_tdata);
        if (s_tlast) in_state = InWaitFirst;
      end
      default: ;
    endcase

    if (s_tlast) begin
      last_tlast_edge = edge_count;
      event_last[current_index] = edge_count;
    end

    // a discarded beat counts its tracks a fixed number of cycles after its acceptance
    if (in_state == InDiscard) begin
      discarded = word_tracks(s_tdata);
      if (discard_exp.exists(line)) begin
        check(discard_exp[line] == discarded, $sformatf(
              "stim line %0d: %0d tracks discarded, the case says %0d",
              line,
              discarded,
              discard_exp[line]
              ));
        counts = '0;
        counts[CounterTracksIn] = 32'(discard_exp[line]);
        counts[CounterTracksDiscarded] = 32'(discard_exp[line]);
        add_increment(edge_count + BeatCountCycles, counts);
        discard_exp.delete(line);
        cover_hit("beat_discarded");
      end else begin
        check(discarded == 0, $sformatf(
              "stim line %0d: %0d tracks discarded without an A record", line, discarded));
      end
      if (s_tlast) in_state = InWaitFirst;
    end
  endfunction

  // peak and vertex of one event by the arithmetic specification
  function automatic vertex_t vertex_of(int seq, cfg_t cfg);
    longint hist[BINS];
    longint window_sum;
    longint best_sum;
    longint moment;
    longint scaled;
    longint mean;
    longint position;
    int best_start;
    int bin;
    int last_bin;
    int pt;
    int e;
    int f;
    bit tie;
    vertex_t vertex;
    vertex = '{default: 0};
    foreach (hist[b]) hist[b] = 0;
    last_bin = -1;
    for (int i = 0; i < events[seq].stored; i++) begin
      logic [63:0] word;
      word = stored_words[events[seq].first_word+i];
      pt   = int'(word[15:0]);
      if (int'(word[45:43]) < cfg.quality_cut || pt < cfg.pt_cut) begin
        last_bin = -1;
        continue;
      end
      bin = (int'($signed(word[59:48])) - int'(cfg.offset)) >>> cfg.width_shift;
      if (bin < 0 || bin >= BINS) begin
        vertex.outside++;
        last_bin = -1;
        continue;
      end
      vertex.filled++;
      hist[bin] += pt < cfg.pt_saturation ? pt : cfg.pt_saturation;
      if (pt > cfg.pt_saturation) cover_hit("track_saturated");
      if (same_beat[events[seq].first_word+i] && bin == last_bin) cover_hit("fill_pair_one_bin");
      last_bin = bin;
    end

    best_sum = -1;
    best_start = 0;
    tie = 0;
    for (int s = 0; s + cfg.window <= BINS; s++) begin
      window_sum = 0;
      for (int i = 0; i < cfg.window; i++) window_sum += hist[s+i];
      if (window_sum > best_sum) begin
        best_sum = window_sum;
        best_start = s;
        tie = 0;
      end else if (window_sum == best_sum && s >= best_start + cfg.window) begin
        tie = 1;
      end
    end

    // the window and the bins of the event
    cover_hit($sformatf("window_%0d", cfg.window));
    cover_hit($sformatf("width_shift_%0d", cfg.width_shift));
    if (best_sum > 0 && tie) cover_hit("peak_tie");
    if (best_sum > 0 && best_start == 0) cover_hit("peak_at_bin_0");
    if (best_sum > 0 && best_start == BINS - cfg.window) cover_hit("peak_at_last_start");
    if (best_sum > 0 && best_sum == cfg.min_sum) cover_hit("vertex_at_min_sum");
    if (best_sum > 0 && best_sum < cfg.min_sum) cover_hit("vertex_below_min_sum");
    moment = 0;
    for (int i = 0; i < cfg.window; i++) moment += i * hist[best_start+i];

    mean = 0;
    if (best_sum > 0) begin
      e = 0;
      while ((best_sum >> (e + 1)) != 0) e++;
      f = int'(((best_sum << (22 - e)) >> 14) - 256);
      scaled = moment * recip[f] + (longint'(1) << (e + 2));
      mean = scaled >> (e + 3);
      if (mean > longint'(cfg.window - 1) << 8) begin
        mean = longint'(cfg.window - 1) << 8;
        cover_hit("vertex_mean_limited");
      end
    end
    position = (longint'(best_start) << 8) + 128 + mean;
    position = (longint'(cfg.offset) <<< 3) + (((position << cfg.width_shift) + 16) >>> 5);
    vertex.z0 = int'($signed(16'(position)));
    vertex.valid = best_sum > 0 && best_sum >= cfg.min_sum;
    vertex.peak_bin = best_start;
    vertex.sum = int'(best_sum);
    return vertex;
  endfunction

  // the case's records of an event against what the testbench saw at the input
  function automatic void record_check(int seq, out_rec_t exp);
    vertex_t vertex;
    string   where;
    where = $sformatf("event %0d (seq %0d)", events[seq].event_index, seq);
    check(exp.epoch == epoch_now && exp.seq == (seq & 16'hFFFF), $sformatf(
          "%s: the case gives seq %0d of epoch %0d, the testbench counts %0d of epoch %0d",
          where,
          exp.seq,
          exp.epoch,
          seq,
          epoch_now
          ));
    check(
        exp.stored == events[seq].stored && exp.tracks_in == events[seq].tracks_in &&
            exp.tracks_truncated == events[seq].truncated &&
            exp.truncated == (events[seq].truncated > 0) && exp.overlong == events[seq].overlong,
        $sformatf(
        "%s: the case gives stored %0d in %0d truncated %0d flags %0d %0d, the input gave %0d %0d %0d %0d %0d",
        where,
        exp.stored,
        exp.tracks_in,
        exp.tracks_truncated,
        exp.truncated,
        exp.overlong,
        events[seq].stored,
        events[seq].tracks_in,
        events[seq].truncated,
        events[seq].truncated > 0,
        events[seq].overlong
        ));
    for (int i = 0; i < exp.stored && i < events[seq].stored; i++) begin
      logic [63:0] sent;
      logic [63:0] seen;
      sent = out_words_exp[exp.first_word+i];
      seen = stored_words[events[seq].first_word+i];
      sent[42] = 1'b0;
      seen[42] = 1'b0;
      if (sent != seen) begin
        fail($sformatf(
             "%s: the case sends %016h in slot %0d, the input stored %016h",
             where,
             out_words_exp[exp.first_word+i],
             i,
             stored_words[events[seq].first_word+i]
             ));
        break;
      end
    end

    // an independent vertex, so a wrong record is caught before it is compared with the block
    vertex = vertex_of(seq, event_cfg[events[seq].event_index]);
    check(
        vertex.valid == exp.valid && vertex.z0 == exp.z0 && vertex.peak_bin == exp.peak_bin &&
            vertex.sum == exp.sum && vertex.filled == exp.filled &&
            vertex.filled == exp.count_filled && vertex.outside == exp.outside &&
            exp.no_vertex == !exp.valid && exp.flagged == exp.count_flagged,
        $sformatf(
        "%s: the case gives vertex %0d %0d %0d %0d filled %0d %0d outside %0d, the testbench computes %0d %0d %0d %0d %0d %0d",
        where,
        exp.valid,
        exp.z0,
        exp.peak_bin,
        exp.sum,
        exp.filled,
        exp.count_filled,
        exp.outside,
        vertex.valid,
        vertex.z0,
        vertex.peak_bin,
        vertex.sum,
        vertex.filled,
        vertex.outside
        ));
    if (exp.stored == 0) cover_hit("event_empty");
    if (exp.stored % 2 == 1) cover_hit("event_odd_words");
    if (exp.stored == TRACKS) cover_hit("event_full");
    if (exp.truncated) cover_hit("event_truncated");
    if (exp.overlong) cover_hit("event_overlong");
    if (!exp.valid) cover_hit("event_no_vertex");
    if (exp.outside > 0) cover_hit("track_outside");
  endfunction

  function automatic void claim();
    int seq;
    int index;
    counter_vec_t counts;
    seq = claim_next;
    claim_next++;
    index = events[seq].event_index;
    claimed[index] = 1;
    if (variant_wait.exists(index)) begin
      fail($sformatf(
           "event %0d claimed before APPLY_EVENT told which apply of stim line %0d took",
           index,
           variant_wait[index]
           ));
      variant_wait.delete(index);
    end
    if (!out_exp.exists(index)) begin
      // only a core reset before the retire edge may cut off an event without a record
      events[seq].dropped = 1;
      pending--;
      return;
    end
    events[seq].have_record = 1;
    record_check(seq, out_exp[index]);
    if (last_out_edge == edge_count && occupied == 1) cover_hit("slot_freed_at_claim");
    counts = retire_counts(out_exp[index]);
    if (occupied >= 2) begin
      counts[CounterEventsDropped] = counts[CounterEventsOut];
      counts[CounterTracksDropped] = counts[CounterTracksSent];
      counts[CounterEventsOut] = 0;
      counts[CounterTracksSent] = 0;
      events[seq].dropped = 1;
      pending--;
      events_dropped++;
      drops++;
      cover_hit("drop");
      if (!always_ready) cover_hit("drop_under_stall");
      check(!always_ready, $sformatf("event %0d dropped with the consumer always ready", seq));
    end else begin
      occupied++;
      out_order.push_back(seq);
    end
    add_increment(events[seq].t0 + RetireCycles, counts);
    retire_edges.push_back(events[seq].t0 + RetireCycles);
  endfunction

  // The event that APPLY_EVENT names after a timed apply chooses the case's group of every
  // event whose outcome depends on the apply.
  function automatic void resolve_apply(timed_apply_t apply);
    string where;
    int taker;
    int found;
    where = $sformatf("apply of stim line %0d", apply.line);
    taker = apply_taker(apply, event_t0, event_last, event_count);
    if (taker < 0) return;
    found = 0;
    foreach (variants[v]) begin
      int index;
      if (variants[v].line != apply.line) continue;
      index = variants[v].out.event_index;
      found++;
      if (variants[v].taker != (taker & 16'hFFFF) || !variant_wait.exists(index)) continue;
      out_exp[index] = variants[v].out;
      variant_wait.delete(index);
      if (variants[v].taker != variants[v].out.seq) event_cfg[index] = event_cfg_late[index];
      cover_hit("apply_timed");
    end
    check(found > 0, $sformatf("%s: the case gives no outcome of it", where));
    foreach (variant_wait[index])
    check(variant_wait[index] != apply.line, $sformatf(
          "%s: taken by event %0d, for which the case gives no group of event %0d",
          where,
          taker,
          index
          ));
  endfunction

  function automatic void retire();
    int seq;
    seq = retire_next;
    retire_next++;
    if (!events[seq].have_record) begin
      fail($sformatf(
           "event %0d (seq %0d) retired, but the case has no record of it",
           events[seq].event_index,
           seq
           ));
      return;
    end
    last_retired = events[seq].event_index;
  endfunction

  function automatic void output_start();
    int seq;
    int position;
    seq = int'(m_tuser[15:0]);
    out_ignore = 0;
    out_active = 1;
    out_beat = 0;
    out_flagged = 0;
    if (out_order.size() == 0) begin
      fail($sformatf("unexpected output event %0d", seq));
      out_ignore = 1;
      return;
    end
    if (seq != (out_order[0] & 16'hFFFF)) begin
      position = -1;
      foreach (out_order[i]) if ((out_order[i] & 16'hFFFF) == seq) position = i;
      if (position < 0) begin
        fail($sformatf("output event %0d, expected %0d", seq, out_order[0]));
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
    out_seq = out_order[0];
  endfunction

  function automatic logic [127:0] vertex_beat(out_rec_t exp);
    logic [127:0] beat;
    beat = '0;
    beat[31:16] = 16'(exp.z0);
    beat[39:32] = 8'(exp.peak_bin);
    beat[40] = exp.valid;
    beat[64+16+:23] = 23'(exp.sum);
    beat[64+40+:8] = 8'(exp.filled);
    beat[64+48+:8] = 8'(exp.flagged);
    return beat;
  endfunction

  function automatic void output_beat();
    out_rec_t exp;
    logic [127:0] beat;
    logic [18:0] tuser;
    int beats;
    cfg_t cfg;
    if (!out_active) output_start();
    if (!out_ignore) begin
      exp   = out_exp[events[out_seq].event_index];
      cfg   = event_cfg[events[out_seq].event_index];
      beats = 1 + (exp.stored + 1) / 2;
      tuser = {out_beat == 0, exp.overlong, exp.truncated, 16'(exp.seq)};
      if (out_beat == 0) begin
        beat = vertex_beat(exp);
        vertex_valid = m_tdata[40];
        vertex_z0 = int'($signed(m_tdata[31:16]));
      end else begin
        beat = '0;
        for (int w = 0; w < 2; w++) begin
          int slot;
          slot = 2 * (out_beat - 1) + w;
          if (slot < exp.stored) beat[64*w+:64] = out_words_exp[exp.first_word+slot];

          // the pv flag again from the vertex beat and the event's configuration
          if (slot < exp.stored && m_tdata[64*w+:16] != 0) begin
            out_flagged += int'(m_tdata[64*w+42]);
            check(m_tdata[64*w+42] == pv_of(cfg, m_tdata[64*w+:64], vertex_valid, vertex_z0),
                  $sformatf(
                  "event %0d slot %0d: pv %0d of %016h disagrees with the vertex %0d %0d",
                  out_seq,
                  slot,
                  m_tdata[64*w+42],
                  m_tdata[64*w+:64],
                  vertex_valid,
                  vertex_z0
                  ));
            if (m_tdata[64*w+42]) cover_hit("track_flagged");
            cover_hit($sformatf("region_%0d", region_of(cfg, m_tdata[64*w+:64])));
            if (vertex_valid && int'(m_tdata[64*w+43+:3]) >= cfg.quality_cut) begin
              if (dz_of(
                      m_tdata[64*w+:64], vertex_z0
                  ) == cfg.dz_cut[region_of(
                      cfg, m_tdata[64*w+:64]
                  )])
                cover_hit("track_at_dz_cut");
              if (dz_of(
                      m_tdata[64*w+:64], vertex_z0
                  ) == cfg.dz_cut[region_of(
                      cfg, m_tdata[64*w+:64]
                  )] + 1)
                cover_hit("track_past_dz_cut");
            end
          end
        end
      end
      if (out_beat >= beats) begin
        fail($sformatf("event %0d: beat %0d beyond the expected %0d", out_seq, out_beat, beats));
      end else begin
        check(m_tdata == beat && m_tlast == (out_beat == beats - 1) && m_tuser == tuser, $sformatf(
              "event %0d beat %0d: tdata %032h tlast %0d tuser %05h, expected %032h %0d %05h",
              out_seq,
              out_beat,
              m_tdata,
              m_tlast,
              m_tuser,
              beat,
              out_beat == beats - 1,
              tuser
              ));
      end
    end
    out_beat++;
    if (m_tlast) begin
      if (!out_ignore) begin
        check(out_beat == beats, $sformatf(
              "event %0d: %0d beats, expected %0d", out_seq, out_beat, beats));
        check(out_flagged == exp.flagged, $sformatf(
              "event %0d: %0d tracks leave with pv, the vertex beat says %0d",
              out_seq,
              out_flagged,
              exp.flagged
              ));
        if (exp.seq == 0 && out_seq_before == 16'hFFFF) cover_hit("sequence_wrap");
        out_seq_before = exp.seq;
        void'(out_order.pop_front());
        occupied--;
        pending--;
      end
      out_active = 0;
      out_ignore = 0;
      first_valid_seen = 0;
      last_out_edge = edge_count;
    end
  endfunction

  `include "tb_stream_flow.svh"

endmodule
