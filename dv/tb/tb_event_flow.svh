// for a block that sends EventBeats beats an event; the including scoreboard gives the words it
// keeps of an event (words_restart, words_stored, store_words), its records (record_check,
// discard_counts, claim_counts), its beats (expected_beat, beat_seen) and ProcessingCover, the
// cover of a core reset that meets an event between its input and its output

typedef enum int {
  InWaitFirst,
  InOpen,
  InDiscard
} in_state_e;

// what the testbench saw of one accepted event
typedef struct {
  int event_index;
  longint t0;
  int first_word;
  int words;
  bit overlong;
  bit have_record;
  bit dropped;
} event_t;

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
bit first_valid_seen;
bit expect_valid;
longint last_out_edge;
bit last_m_tvalid;
bit last_m_tready;
logic [127:0] last_m_tdata;
bit last_m_tlast;
logic [TuserWidth-1:0] last_m_tuser;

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
  applies_resolved = 0;
  restart();
end

// where the events in flight stand when a core reset meets them
function automatic void reset_phase();
  longint age;
  bit quiet;
  if (!started) return;
  quiet = 1;
  for (int seq = claim_next; seq < event_count; seq++) begin
    age   = edge_count - events[seq].t0;
    quiet = 0;
    if (age < WindowCycles || (seq == event_count - 1 && in_state != InWaitFirst))
      cover_hit("core_reset_in_input");
    else cover_hit(ProcessingCover);
  end
  if (occupied > 0 || out_active) begin
    quiet = 0;
    cover_hit("core_reset_in_output");
  end
  if (quiet) cover_hit("core_reset_idle");
endfunction

function automatic void restart();
  reset_phase();
  in_state = InWaitFirst;
  have_prev = 0;
  event_count = 0;
  events.delete();
  event_t0.delete();
  event_last.delete();
  words_restart();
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

function automatic int beat_words(logic [127:0] data);
  return int'(data[15:0] != 0) + int'(data[79:64] != 0);
endfunction

function automatic void input_beat();
  int index;
  int record;
  int seq;
  int line;
  int discarded;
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
          first_word: words_stored(),
          words: 0,
          overlong: 0,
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

  // a discarded beat counts its words a fixed number of cycles after its acceptance
  if (in_state == InDiscard) begin
    discarded = beat_words(s_tdata);
    if (discard_exp.exists(line)) begin
      check(discard_exp[line] == discarded, $sformatf(
            "stim line %0d: %0d words discarded, the case says %0d",
            line,
            discarded,
            discard_exp[line]
            ));
      add_increment(edge_count + BeatCountCycles, discard_counts(discard_exp[line]));
      discard_exp.delete(line);
      cover_hit("beat_discarded");
    end else begin
      check(discarded == 0, $sformatf(
            "stim line %0d: %0d words discarded without an A record", line, discarded));
    end
    if (s_tlast) in_state = InWaitFirst;
  end
endfunction

function automatic void claim();
  int seq;
  int index;
  bit drop;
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
  drop = occupied >= 2;
  if (drop) begin
    events[seq].dropped = 1;
    pending--;
    events_dropped++;
    cover_hit("drop");
    if (!always_ready) cover_hit("drop_under_stall");
    check(!always_ready, $sformatf("event %0d dropped with the consumer always ready", seq));
  end else begin
    occupied++;
    out_order.push_back(seq);
  end
  add_increment(events[seq].t0 + RetireCycles, claim_counts(out_exp[index], drop));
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
  check(
      variant_wait[index] != apply.line, $sformatf(
      "%s: taken by event %0d, for which the case gives no group of event %0d", where, taker, index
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
  end
endfunction

function automatic void output_start();
  int seq;
  int position;
  seq = int'(m_tuser[15:0]);
  out_ignore = 0;
  out_active = 1;
  out_beat = 0;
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

function automatic void output_beat();
  out_rec_t exp;
  logic [127:0] beat;
  logic [TuserWidth-1:0] tuser;
  if (!out_active) output_start();
  if (!out_ignore) begin
    exp = out_exp[events[out_seq].event_index];
    if (out_beat >= EventBeats) begin
      fail($sformatf("event %0d: beat %0d beyond the expected %0d", out_seq, out_beat, EventBeats));
    end else begin
      expected_beat(exp, out_beat, beat, tuser);
      check(m_tdata == beat && m_tlast == (out_beat == EventBeats - 1) && m_tuser == tuser,
            $sformatf(
            "event %0d beat %0d: tdata %032h tlast %0d tuser %05h, expected %032h %0d %05h",
            out_seq,
            out_beat,
            m_tdata,
            m_tlast,
            m_tuser,
            beat,
            out_beat == EventBeats - 1,
            tuser
            ));
      beat_seen(out_seq, out_beat, m_tdata);
    end
  end
  out_beat++;
  if (m_tlast) begin
    if (!out_ignore) begin
      check(out_beat == EventBeats, $sformatf(
            "event %0d: %0d beats, expected %0d", out_seq, out_beat, EventBeats));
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
