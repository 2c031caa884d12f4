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
    RecCounters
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

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    epoch = 0;
    line_number = 0;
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
          both: 0,
          epoch: epoch,
          line: line_number
      };
      items = 0;
      case (token)
        "W": begin
          rec.kind = RecWrite;
          items = $sscanf(line, "%s %h %h %d", token, rec.addr, rec.data, rec.err) - 3;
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
        "X": begin
          items = $sscanf(line, "%s %s %d", token, which, rec.cycles) - 2;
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
      stim.push_back(rec);
    end
    $fclose(fd);
    epochs = epoch + 1;

    // the last record of each stream before every record
    last_upstream = -1;
    last_apb = -1;
    last_drain = -1;
    last_event = -1;
    last_counters = -1;
    foreach (stim[i]) begin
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
