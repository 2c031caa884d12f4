`timescale 1ns / 1ps

package tb_replay_pkg;

  // records of stim.txt
  typedef enum int {
    RecWrite,
    RecRead,
    RecEvent,
    RecBeat,
    RecDrain,
    RecResetCore,
    RecResetApb,
    RecCounters,
    RecWriteAt
  } rec_kind_e;

  typedef struct {
    rec_kind_e kind;
    logic [11:0] addr;
    logic [31:0] data;
    bit err;
    int seq;
    int idle;
    bit last;
    logic [127:0] beat;
    int cycles;
    int phase;
    int steps;
    bit both;
    int epoch;
    int line;
  } stim_rec_t;

  // meaning of a K record
  localparam logic [31:0] ControlClear = 32'h2;
  localparam logic [31:0] ControlSnapshot = 32'h4;

  // case contents
  string case_header;
  stim_rec_t stim[$];
  int prev_upstream[$];
  int prev_apb[$];
  int prev_drain[$];
  int prev_event[$];
  int prev_counters[$];
  int epochs;

  // progress of the record streams
  int upstream_done;
  int apb_done;
  int apb_started;
  int reset_state[int];
  int drain_state[int];
  int drain_request;
  int drain_ack;
  int epoch_now;
  realtime reset_release_time;
  realtime clk_period_ns;
  realtime pclk_period_ns;

  // clk edge timeline
  longint clk_edge;
  realtime clk_edge_time;
  longint clk_period_ps;
  realtime apb_setup_time;
  longint last_event_edge;

  // the edge that sampled the completing pready of the last access, and the time from the setup
  // phase to that edge of the last access performed
  realtime apb_done_time;
  realtime apb_performed_length;

  // first beat of every event, by the stim index of its E record
  realtime first_beat_time[int];

  // an apply placed at a chosen cycle, and the APPLY_EVENT read after the events that can take it
  typedef struct {
    int line;
    longint first;
    longint last;
    bit read_err;
    logic [31:0] apply_event;
  } timed_apply_t;

  timed_apply_t timed_applies[$];

  // a timed apply, by the edges around the event that took it
  typedef struct {
    longint first;
    longint before_t0;
    longint before_last;
    longint taker_t0;
  } placed_apply_t;

  placed_apply_t placed_applies[$];

  // clk edges from the start of a write's setup phase to the edge at which the core performs
  // it, narrowed by the timed applies while pclk runs at the period of clk
  longint perform_delay_low = 0;
  longint perform_delay_high = 64'h7FFF_FFFF;
  bit perform_delay_failed = 0;

  // results
  int checks_passed;
  int checks_failed;
  int cover_count[string];

  function automatic int key(int epoch, int seq);
    return epoch * 65536 + seq;
  endfunction

  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail(string text);
    checks_failed++;
    if (checks_failed <= 50) $display("%t ERROR: %s", $realtime, text);
    if (checks_failed == 50) $display("%t ERROR: further errors are counted only", $realtime);
  endfunction

  function automatic void check(bit ok, string text);
    if (ok) pass();
    else fail(text);
  endfunction

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function automatic void cover_declare(string name);
    if (!cover_count.exists(name)) cover_count[name] = 0;
  endfunction

  function automatic bit perform_delay_known();
    return !perform_delay_failed && perform_delay_low == perform_delay_high;
  endfunction

  function automatic void perform_delay_bound(longint low, longint high, string where);
    if (low > perform_delay_low) perform_delay_low = low;
    if (high < perform_delay_high) perform_delay_high = high;
    if (perform_delay_low > perform_delay_high && !perform_delay_failed) begin
      perform_delay_failed = 1;
      fail($sformatf(
           "%s: performed %0d to %0d edges after its setup phase, so no one delay fits every write",
           where,
           low,
           high
           ));
    end
  endfunction

  // An apply performed at an edge is taken by the first event to open after that edge. Of the
  // events that the edges of the window give, the one that APPLY_EVENT names took it, or -1.
  // t0 and last_edge hold the first and last beat edges of the events 0 to count - 1 of the
  // epoch. With pclk at the period of clk the core performs every write the same number of
  // edges after its setup phase, and the event that took it narrows that number.
  function automatic int apply_taker(timed_apply_t apply, ref longint t0[int],
                                     ref longint last_edge[int], input int count);
    string where;
    bit possible[int];
    int taker;
    longint low;
    where = $sformatf("apply of stim line %0d", apply.line);
    check(!apply.read_err && apply.apply_event[16], $sformatf(
          "%s: APPLY_EVENT reads %08h err %0d", where, apply.apply_event, apply.read_err));
    for (longint at = apply.first; at <= apply.last; at++) begin
      int next;
      next = -1;
      for (int e = count - 1; e >= 0 && t0[e] > at; e--) next = e;
      if (next >= 0) possible[next] = 1;
    end
    taker = -1;
    foreach (possible[e]) if (16'(e) == apply.apply_event[15:0]) taker = e;
    if (taker < 0) begin
      fail($sformatf(
           "%s: APPLY_EVENT names event %0d, which no edge from %0d to %0d leads to",
           where,
           apply.apply_event[15:0],
           apply.first,
           apply.last
           ));
      return -1;
    end
    $display("%t %s, setup at edge %0d, taken by event %0d of edge %0d", $realtime, where,
             apply.first, taker, t0[taker]);

    low = taker > 0 && t0[taker-1] > apply.first ? t0[taker-1] - apply.first : 0;
    if (longint'(pclk_period_ns * 1000.0) == clk_period_ps)
      perform_delay_bound(low, t0[taker] - 1 - apply.first, where);
    placed_applies.push_back('{apply.first, taker > 0 ? t0[taker-1] : -2,
                             taker > 0 && last_edge.exists(taker - 1) ? last_edge[taker-1] : -2,
                             t0[taker]});
    return taker;
  endfunction

  // perform edges of the timed applies against the nearest first and last beats, once the
  // delay is known
  function automatic void apply_covers();
    longint at;
    if (timed_applies.size() == 0) return;
    check(perform_delay_known(), $sformatf(
          "timed applies leave the perform delay between %0d and %0d edges",
          perform_delay_low,
          perform_delay_high
          ));
    if (!perform_delay_known()) return;
    foreach (placed_applies[p]) begin
      at = placed_applies[p].first + perform_delay_low;
      if (at == placed_applies[p].taker_t0 - 1) cover_hit("apply_at_first_beat_minus_1");
      if (at == placed_applies[p].before_t0) cover_hit("apply_at_first_beat");
      if (at == placed_applies[p].before_t0 + 1) cover_hit("apply_at_first_beat_plus_1");
      if (at == placed_applies[p].before_last - 1) cover_hit("apply_at_last_beat_minus_1");
      if (at == placed_applies[p].before_last) cover_hit("apply_at_last_beat");
      if (at == placed_applies[p].before_last + 1) cover_hit("apply_at_last_beat_plus_1");
    end
  endfunction

  // xorshift32, so both simulators draw the same traffic from one seed
  function automatic int unsigned next_random(ref int unsigned state);
    int unsigned x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    state = x;
    return x;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed, int unsigned stream);
    int unsigned state;
    state = seed * 32'h9E37_79B9 + stream * 32'h85EB_CA6B + 32'h1234_5677;
    if (state == 0) state = 1;
    void'(next_random(state));
    void'(next_random(state));
    return state;
  endfunction

  function automatic int first_token(string line, output string token);
    int count;
    token = "";
    count = $sscanf(line, "%s", token);
    return count;
  endfunction

  function automatic bit blank_line(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1;
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != 8'd13) return 0;
    end
    return 1;
  endfunction

  function automatic bit read_stim(string path, bit both_allowed);
    int fd;
    string line;
    string token;
    string which;
    string reset_word;
    int line_number;
    int epoch;
    int last_upstream;
    int last_apb;
    int last_drain;
    int last_event;
    int last_counters;
    int items;
    stim_rec_t rec;
    string words[$];
    stim_rec_t body[$];
    int repeats;
    int body_events;
    bit in_body;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    epoch = 0;
    line_number = 0;
    in_body = 0;
    repeats = 0;
    body_events = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line_number <= 2 && line.len() > 7 && line.substr(0, 5) == "# case") case_header = line;
      if (blank_line(line)) continue;
      void'(first_token(line, token));
      rec = '{
          kind: RecDrain,
          addr: 0,
          data: 0,
          err: 0,
          seq: 0,
          idle: 0,
          last: 0,
          beat: 0,
          cycles: 0,
          phase: 0,
          steps: 0,
          both: 0,
          epoch: epoch,
          line: line_number
      };
      items = 0;
      case (token)
        "W": begin
          rec.kind = RecWrite;
          items = $sscanf(line, "%s %h %h %d", token, rec.addr, rec.data, rec.err) - 3;
          split_words(line, words);
          if (words.size() == 6 && words[4] == "at" && words[5].atoi() >= 0) begin
            rec.kind = RecWriteAt;
            rec.idle = words[5].atoi();
          end else if (words.size() != 4) begin
            items = 0;
          end
        end
        "R": begin
          rec.kind = RecRead;
          items = $sscanf(line, "%s %h %h %d", token, rec.addr, rec.data, rec.err) - 3;
        end
        "E": begin
          rec.kind = RecEvent;
          items = $sscanf(line, "%s %d %d", token, rec.seq, rec.idle) - 2;
        end
        "B": begin
          rec.kind = RecBeat;
          items = $sscanf(line, "%s %d %d %h", token, rec.idle, rec.last, rec.beat) - 3;
        end
        "D": begin
          rec.kind = RecDrain;
          items = 1;
        end
        "K": begin
          rec.kind = RecCounters;
          reset_word = "";
          items = $sscanf(line, "%s %s %d %s %d %d", token, which, rec.idle, reset_word, rec.phase,
                          rec.cycles);
          // a record without a reset gives EOF instead of 3 in one simulator, so that form
          // is read again on its own
          if (items != 6 && reset_word == "")
            items = $sscanf(line, "%s %s %d", token, which, rec.idle);
          if (items == 3) items = 1;
          else if (items == 6 && reset_word == "apb" && rec.cycles > 0) items = 1;
          else items = 0;
          case (which)
            "snap": rec.data = ControlSnapshot;
            "clear": rec.data = ControlSnapshot | ControlClear;
            "zero": rec.data = ControlClear;
            "hold": rec.data = 0;
            default: items = 0;
          endcase

          // only a snapshot numbers the write that a reset meets
          if (rec.cycles > 0 && !rec.data[2]) items = 0;
        end
        // records up to "L end" are replayed COUNT times, each E record counting on
        "L": begin
          split_words(line, words);
          if (words.size() == 2 && words[1] == "end" && in_body) begin
            for (int r = 0; r < repeats; r++) begin
              foreach (body[b]) begin
                rec = body[b];
                if (rec.kind == RecEvent) rec.seq += r * body_events;
                stim.push_back(rec);
              end
            end
            in_body = 0;
            continue;
          end
          if (words.size() == 2 && !in_body && words[1].atoi() > 0) begin
            repeats = words[1].atoi();
            body.delete();
            body_events = 0;
            in_body = 1;
            continue;
          end
        end
        "X": begin
          if (in_body) begin
            fail($sformatf("%s:%0d: a reset inside a repeated block", path, line_number));
            continue;
          end
          items = $sscanf(line, "%s %s %d", token, which, rec.cycles) - 2;
          split_words(line, words);

          // "at K N" places a core reset K/N of the way through the APB record before it
          if (words.size() == 6 && words[3] == "at" && which == "core") begin
            rec.phase = words[4].atoi();
            rec.steps = words[5].atoi();
            if (rec.phase < 0 || rec.steps <= 0) items = 0;
          end else if (words.size() != 3) begin
            items = 0;
          end

          // both resets together behave as a core reset
          if (which == "core" || (both_allowed && which == "both")) begin
            rec.kind = RecResetCore;
            rec.both = which == "both";
            epoch++;
          end else if (which == "apb") begin
            rec.kind = RecResetApb;
          end else begin
            items = 0;
          end
        end
        default: items = 0;
      endcase
      if (items != 1) begin
        fail($sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
        continue;
      end
      if (in_body) begin
        body.push_back(rec);
        if (rec.kind == RecEvent) body_events++;
      end else begin
        stim.push_back(rec);
      end
    end
    $fclose(fd);
    if (in_body) fail($sformatf("%s: repeated block without its 'L end'", path));
    epochs = epoch + 1;

    // the last record of each stream before every record
    last_upstream = -1;
    last_apb = -1;
    last_drain = -1;
    last_event = -1;
    last_counters = -1;
    foreach (stim[i]) begin
      if (stim[i].steps > 0 && (i == 0 || !(stim[i-1].kind inside {RecWrite, RecRead})))
        fail($sformatf("%s:%0d: a placed reset must follow a W or R record", path, stim[i].line));
      prev_upstream.push_back(last_upstream);
      prev_apb.push_back(last_apb);
      prev_drain.push_back(last_drain);
      prev_event.push_back(last_event);
      prev_counters.push_back(last_counters);
      case (stim[i].kind)
        RecEvent: begin
          last_upstream = i;
          last_event = i;
        end
        RecBeat: last_upstream = i;
        RecWrite, RecRead: last_apb = i;
        RecDrain: last_drain = i;
        RecCounters: last_counters = i;
        default: ;
      endcase
    end
    return 1;
  endfunction

  function automatic longint floor_div(longint dividend, longint divisor);
    longint quotient;
    quotient = dividend / divisor;
    if (dividend % divisor != 0 && dividend < 0) quotient--;
    return quotient;
  endfunction

  // clk edges are evenly spaced, so the edge number of any time follows from the last edge seen
  function automatic longint edge_at_or_after(realtime at);
    longint offset;
    offset = longint'((at - clk_edge_time) * 1000.0);
    return clk_edge - floor_div(-offset, clk_period_ps);
  endfunction

  function automatic longint edge_at_or_before(realtime at);
    longint offset;
    offset = longint'((at - clk_edge_time) * 1000.0);
    return clk_edge + floor_div(offset, clk_period_ps);
  endfunction

endpackage
