`timescale 1ns / 1ps

package tb_pkg;

  import tb_replay_pkg::*;

  // records of expect.txt
  typedef struct {
    int seq;
    logic [17:0] tuser;
    int nbeats;
    int charged;
    int neutral;
    int first_beat;
  } out_rec_t;

  typedef struct {
    bit last;
    logic [127:0] data;
  } out_beat_t;

  typedef struct {
    int seq;
    int region;
    int total;
    int fallback;
    int floored;
    int median;
  } stat_rec_t;

  typedef struct {
    int seq;
    int slot;
    int alpha;
    int median;
    int weight;
  } weight_rec_t;

  // register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrControl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrApplyEvent = 12'h00C;
  localparam logic [11:0] AddrR0Sq = 12'h010;
  localparam logic [11:0] AddrRegions = 12'h018;
  localparam logic [11:0] AddrWindow = 12'h024;
  localparam logic [11:0] AddrCdfSelect = 12'h02C;
  localparam logic [11:0] AddrStatEvent = 12'h030;
  localparam logic [11:0] AddrRegionBase = 12'h040;
  localparam logic [11:0] AddrRegionStride = 12'h020;
  localparam logic [11:0] AddrStatTotal = 12'h054;
  localparam logic [11:0] AddrStatMedian = 12'h058;
  localparam logic [11:0] AddrSnapshotSeq = 12'h118;
  localparam logic [11:0] AddrCdf0 = 12'h400;
  localparam logic [11:0] AddrCdf1 = 12'h800;
  localparam logic [31:0] IdValue = 32'h4C50_0100;
  localparam logic [31:0] R0SqReset = 32'd4727;

  localparam int Counters = 20;
  string CounterName[Counters] = '{
      "EVENTS_IN",
      "EVENTS_OUT",
      "EVENTS_DROPPED",
      "EVENTS_OVERLONG",
      "EVENTS_TRUNCATED",
      "BAD_TYPE",
      "CH_IN",
      "CH_DISCARD",
      "CH_TRUNCATED",
      "CH_BAD_PHI",
      "CH_PILEUP",
      "CH_DROPPED",
      "CH_SENT",
      "NE_IN",
      "NE_DISCARD",
      "NE_TRUNCATED",
      "NE_BAD_PHI",
      "NE_CUT",
      "NE_DROPPED",
      "NE_SENT"
  };
  localparam int CounterEventsIn = 0;
  localparam int CounterEventsOut = 1;
  localparam int CounterEventsDropped = 2;
  localparam int CounterBadType = 5;
  localparam int CounterChargedIn = 6;
  localparam int CounterChargedDiscard = 7;
  localparam int CounterChargedDropped = 11;
  localparam int CounterChargedSent = 12;
  localparam int CounterNeutralIn = 13;
  localparam int CounterNeutralDiscard = 14;
  localparam int CounterNeutralDropped = 18;
  localparam int CounterNeutralSent = 19;
  localparam logic [11:0] CounterAddr[Counters] = '{
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h114,
      12'h120,
      12'h124,
      12'h128,
      12'h12C,
      12'h130,
      12'h134,
      12'h138,
      12'h140,
      12'h144,
      12'h148,
      12'h14C,
      12'h150,
      12'h154,
      12'h158
  };

  // schedule figures of the interface specification
  localparam int SlotCycles = 86;
  localparam int WindowCycles = 86;
  localparam int ClaimCycles = 191;
  localparam int FirstOutCycles = 216;
  localparam int RetireCycles = 214;
  localparam int BeatCountCycles = 3;
  localparam int StatCycles = 190;
  localparam int ReadyBoundPclk = 16;
  localparam int ReadyBoundClk = 16;

  typedef logic [Counters-1:0][31:0] counter_vec_t;

  // A group of expect.txt that holds only if the timed apply of stim line LINE is taken by the
  // event with sequence number TAKER. It is read under a key of its own (VARIANT, below zero)
  // and copied to the event's key once APPLY_EVENT has named the taker.
  typedef struct {
    int line;
    int taker;
    int event_key;
    int variant_key;
  } variant_t;

  typedef struct {
    longint at;
    counter_vec_t delta;
  } increment_t;

  // case contents
  out_rec_t out_exp[int];
  out_beat_t out_beats[$];
  stat_rec_t stat_exp[$];
  int stat_first[int];
  int stat_count[int];
  weight_rec_t weight_exp[$];
  int weight_first[int];
  int weight_count[int];
  logic [31:0] counter_exp[string];
  counter_vec_t retire_exp[int];
  counter_vec_t accept_exp[longint];
  variant_t variants[$];
  int variant_wait[int];
  int variant_first[int];

  // counter increments since the last core reset, at their clk edges, and the N records
  // corrected for the groups that the timed applies chose
  increment_t increments[$];
  longint retire_edges[$];
  counter_vec_t totals_adjust;
  counter_vec_t baselines[$];
  counter_vec_t snapshot_last;
  bit snapshot_known;
  bit snapshot_ordered;
  int snapshots_done;
  counter_vec_t harvested;
  bit harvest_known;

  function automatic longint beat_key(int epoch, int seq, int beat);
    return longint'(key(epoch, seq)) * 65536 + beat;
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    for (int i = 0; i < Counters; i++) if (CounterAddr[i] == addr) return 1;
    return 0;
  endfunction

  // An explicit "X" line in expect.txt separates epochs. Without it a
  // sequence number that does not grow starts the next epoch that has events.
  // S and P records belong to the O record before them.
  function automatic bit read_expect(string path);
    int fd;
    string line;
    string token;
    int line_number;
    int epoch_with_events[$];
    int explicit_epoch;
    bit explicit_marks;
    int last_out_seq;
    int out_group;
    int out_epoch;
    int items;
    int beats_left;
    int epoch;
    int seen_events[int];
    out_rec_t out;
    out_beat_t beat;
    stat_rec_t stat;
    weight_rec_t weight;
    string name;
    logic [31:0] value;
    string words[$];
    counter_vec_t counts;
    int beat_number;
    int accepted[3];
    bit next_variant;
    int k;
    int next_line;
    int next_taker;
    int group_key;

    foreach (stim[i]) if (stim[i].kind == RecEvent) seen_events[stim[i].epoch] = 1;
    for (int e = 0; e < epochs; e++) if (seen_events.exists(e)) epoch_with_events.push_back(e);

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    line_number = 0;
    explicit_marks = 0;
    explicit_epoch = 0;
    last_out_seq = -1;
    out_group = 0;
    out_epoch = 0;
    beats_left = 0;
    next_variant = 0;
    group_key = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (blank_line(line)) continue;
      void'(first_token(line, token));
      items = 0;
      case (token)
        "X": begin
          explicit_marks = 1;
          explicit_epoch++;
          items = 1;
        end
        "Y": begin
          items = $sscanf(line, "%s %d %d", token, next_line, next_taker) - 2;
          next_variant = items == 1;
        end
        "O": begin
          items = $sscanf(
              line,
              "%s %d %h %d %d %d",
              token,
              out.seq,
              out.tuser,
              out.nbeats,
              out.charged,
              out.neutral
          ) - 5;
          if (items == 1) begin
            // the groups of one event under Y records share its sequence number
            if (out.seq <= last_out_seq && !(next_variant && out.seq == last_out_seq)) out_group++;
            last_out_seq = out.seq;
            epoch = explicit_marks ? explicit_epoch :
                (out_group < epoch_with_events.size() ? epoch_with_events[out_group] : -1);
            out_epoch = epoch;
            group_key = key(epoch, out.seq);
            if (next_variant) begin
              if (!variant_first.exists(group_key)) variant_first[group_key] = -1 - variants.size();
              variants.push_back('{next_line, next_taker, group_key, -1 - variants.size()});
              variant_wait[group_key] = next_line;
              group_key = -variants.size();
            end
            next_variant = 0;
            if (epoch < 0) begin
              fail($sformatf("%s:%0d: output record beyond the last epoch", path, line_number));
            end else begin
              out.first_beat = out_beats.size();
              out_exp[group_key] = out;
            end
            beats_left = out.nbeats;
          end
        end
        "T": begin
          items = $sscanf(line, "%s %d %h", token, beat.last, beat.data) - 2;
          if (items == 1) begin
            out_beats.push_back(beat);
            if (beats_left == 0)
              fail($sformatf("%s:%0d: beat outside an event", path, line_number));
            else beats_left--;
          end
        end
        "N": begin
          items = $sscanf(line, "%s %s %h", token, name, value) - 2;
          if (items == 1) counter_exp[name] = value;
        end
        "C": begin
          split_words(line, words);
          items = words.size() == Counters + 2 ? 1 : 0;
          if (items == 1) begin
            for (int c = 0; c < Counters; c++) counts[c] = 32'(words[c+2].atoi());
            retire_exp[group_key<0?group_key : key(out_epoch, words[1].atoi())] = counts;
          end
        end
        "A": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d",
              token,
              out.seq,
              beat_number,
              accepted[0],
              accepted[1],
              accepted[2]
          ) - 5;
          if (items == 1) begin
            counts = '0;
            counts[CounterBadType] = 32'(accepted[0]);
            counts[CounterChargedIn] = 32'(accepted[1]);
            counts[CounterChargedDiscard] = 32'(accepted[1]);
            counts[CounterNeutralIn] = 32'(accepted[2]);
            counts[CounterNeutralDiscard] = 32'(accepted[2]);
            accept_exp[beat_key(out_epoch, out.seq, beat_number)] = counts;
          end
        end
        "S": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d %d",
              token,
              stat.seq,
              stat.region,
              stat.total,
              stat.fallback,
              stat.floored,
              stat.median
          ) - 6;
          if (items == 1) begin
            k = group_key < 0 ? group_key : key(out_epoch, stat.seq);
            if (!stat_first.exists(k)) begin
              stat_first[k] = stat_exp.size();
              stat_count[k] = 0;
            end
            stat_count[k]++;
            stat_exp.push_back(stat);
          end
        end
        "P": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d",
              token,
              weight.seq,
              weight.slot,
              weight.alpha,
              weight.median,
              weight.weight
          ) - 5;
          if (items == 1) begin
            k = group_key < 0 ? group_key : key(out_epoch, weight.seq);
            if (!weight_first.exists(k)) begin
              weight_first[k] = weight_exp.size();
              weight_count[k] = 0;
            end
            weight_count[k]++;
            weight_exp.push_back(weight);
          end
        end
        default: items = 0;
      endcase
      if (items != 1) fail($sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
    end
    $fclose(fd);
    if (beats_left != 0)
      fail($sformatf("%s: last output record lacks %0d beats", path, beats_left));
    if (next_variant) fail($sformatf("%s: Y record without a group after it", path));
    return 1;
  endfunction

  // the group that the event's Y records give for the named taker, copied to the event's key,
  // with the N totals moved from the first group's counts to this one's
  function automatic bit choose_variant(int line, int taker, int event_key);
    foreach (variants[v]) begin
      int chosen;
      int first;
      if (variants[v].line != line || variants[v].event_key != event_key) continue;
      if (variants[v].taker != taker) continue;
      chosen = variants[v].variant_key;
      first = variant_first[event_key];
      out_exp[event_key] = out_exp[chosen];
      retire_exp[event_key] = retire_exp[chosen];
      if (stat_first.exists(chosen)) begin
        stat_first[event_key] = stat_first[chosen];
        stat_count[event_key] = stat_count[chosen];
      end
      if (weight_first.exists(chosen)) begin
        weight_first[event_key] = weight_first[chosen];
        weight_count[event_key] = weight_count[chosen];
      end
      totals_adjust =
          counter_add(totals_adjust, counter_sub(retire_exp[chosen], retire_exp[first]));
      variant_wait.delete(event_key);
      return 1;
    end
    return 0;
  endfunction

  // ingest rules for one candidate word: 0 ignored, 1 charged, 2 neutral, 3 refused
  function automatic int word_class(logic [63:0] word);
    logic [2:0] ptype;
    logic signed [10:0] phi;
    if (word[15:0] == 0) return 0;
    ptype = word[41:39];
    phi   = word[38:28];
    if (ptype == 0 || ptype > 5) return 3;
    if (phi < -720 || phi > 719) return 3;
    return (ptype <= 3) ? 1 : 2;
  endfunction

  // counter timeline

  function automatic counter_vec_t counter_add(counter_vec_t a, counter_vec_t b);
    counter_vec_t sum;
    for (int c = 0; c < Counters; c++) sum[c] = a[c] + b[c];
    return sum;
  endfunction

  function automatic counter_vec_t counter_sub(counter_vec_t a, counter_vec_t b);
    counter_vec_t difference;
    for (int c = 0; c < Counters; c++) difference[c] = a[c] - b[c];
    return difference;
  endfunction

  function automatic void counters_reset();
    increments.delete();
    baselines.delete();
    baselines.push_back('0);
    snapshot_last = '0;
    snapshot_known = 1;
    snapshot_ordered = 1;
    snapshots_done = 0;
    harvested = '0;
    harvest_known = 1;
    last_event_edge = -RetireCycles - 1;
    retire_edges.delete();
    totals_adjust = '0;
  endfunction

  function automatic void add_increment(longint at, counter_vec_t delta);
    increments.push_back('{at, delta});
  endfunction

  // sum of the increments made before each edge from first to last + 1
  function automatic void counts_before(longint first, longint last, ref counter_vec_t sums[$]);
    counter_vec_t running;
    running = '0;
    sums.delete();
    foreach (increments[i])
    if (increments[i].at < first) running = counter_add(running, increments[i].delta);
    for (longint at = first; at <= last + 1; at++) begin
      sums.push_back(running);
      foreach (increments[i])
      if (increments[i].at == at) running = counter_add(running, increments[i].delta);
    end
  endfunction

  function automatic void add_unique(ref counter_vec_t set[$], input counter_vec_t value);
    foreach (set[i]) if (set[i] == value) return;
    set.push_back(value);
  endfunction

  function automatic string counter_text(counter_vec_t value);
    string text;
    text = "";
    for (int c = 0; c < Counters; c++) text = {text, $sformatf(" %0d", value[c])};
    return text;
  endfunction

  // every class against its causes, modulo 2^32
  function automatic bit counters_balance(counter_vec_t value);
    logic [31:0] charged;
    logic [31:0] neutral;
    charged = 0;
    neutral = 0;
    for (int c = CounterChargedIn + 1; c <= CounterChargedSent; c++) charged += value[c];
    for (int c = CounterNeutralIn + 1; c <= CounterNeutralSent; c++) neutral += value[c];
    return value[CounterChargedIn] == charged && value[CounterNeutralIn] == neutral &&
        value[CounterEventsIn] == value[CounterEventsOut] + value[CounterEventsDropped];
  endfunction

  // A snapshot performed at an edge from first to last must hold the increments
  // made before that edge, less those made before the last clear. A clear in the
  // same write restarts the counters from that edge.
  function automatic void snapshot_check(counter_vec_t value, longint first, longint last,
                                         bit clear, string where);
    counter_vec_t sums[$];
    counter_vec_t matched[$];
    counter_vec_t cleared[$];
    string value_text;
    string start_text;
    counts_before(first, last, sums);
    for (int e = 0; e + 1 < sums.size(); e++) begin
      foreach (baselines[b]) begin
        if (value != counter_sub(sums[e], baselines[b])) continue;
        add_unique(matched, baselines[b]);
        if (clear) add_unique(cleared, sums[e]);
      end
    end
    value_text = counter_text(value);
    start_text = counter_text(counter_sub(sums[0], baselines[0]));
    check(matched.size() > 0, $sformatf(
          "%s: snapshot%s is no count of edges %0d to %0d, which start at%s",
          where,
          value_text,
          first,
          last,
          start_text
          ));
    check(counters_balance(value), $sformatf("%s: snapshot%s does not balance", where, value_text));
    cover_hit("counter_balance");
    if (snapshot_ordered)
      for (int c = 0; c < Counters; c++)
      check(
          value[c] - snapshot_last[c] < 32'h8000_0000, $sformatf(
          "%s: counter %s falls from %0d to %0d", where, CounterName[c], snapshot_last[c], value[c]
          ));
    if (first == last)
      foreach (retire_edges[r]) begin
        if (first == retire_edges[r] - 1) cover_hit("snapshot_before_retire_edge");
        if (first == retire_edges[r]) cover_hit("snapshot_at_retire_edge");
        if (first == retire_edges[r] + 1) cover_hit("snapshot_after_retire_edge");
      end
    if (matched.size() > 0) baselines = matched;
    if (clear && cleared.size() > 0) baselines = cleared;
    if (sums[0] != sums[sums.size()-1]) cover_hit("snapshot_increment_in_window");
    if (last_event_edge + RetireCycles >= first) cover_hit("snapshot_in_traffic");
    if (clear) begin
      harvested = counter_add(harvested, value);
      cover_hit("snapshot_clear");
    end
    cover_hit("snapshot");
    snapshot_last = value;
    snapshot_known = 1;
    snapshot_ordered = !clear;
  endfunction

  // a clear without a snapshot restarts the counters at one of the window's edges
  function automatic void clear_performed(longint first, longint last);
    counter_vec_t sums[$];
    counts_before(first, last, sums);
    baselines.delete();
    for (int e = 0; e + 1 < sums.size(); e++) add_unique(baselines, sums[e]);
    snapshot_ordered = 0;
    harvest_known = 0;
    if (last_event_edge + RetireCycles >= first) cover_hit("clear_in_traffic");
  endfunction

endpackage
