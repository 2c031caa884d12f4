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

  // case contents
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
