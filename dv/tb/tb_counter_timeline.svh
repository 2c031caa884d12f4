// the including package declares Counters, CounterName, RetireCycles and counters_balance()

typedef logic [Counters-1:0][31:0] counter_vec_t;

typedef struct {
  longint at;
  counter_vec_t delta;
} increment_t;

// counter increments since the last core reset, at their clk edges
longint retire_edges[$];
longint last_tlast_edge;
longint last_apply_edge;
increment_t increments[$];
counter_vec_t baselines[$];
counter_vec_t snapshot_last;
bit snapshot_known;
bit snapshot_ordered;
int snapshots_done;
counter_vec_t harvested;
bit harvest_known;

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
  last_tlast_edge = -RetireCycles - 1;
  last_apply_edge = -RetireCycles - 1;
  retire_edges.delete();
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

// A snapshot performed at an edge from first to last must hold the increments
// made before that edge, less those made before the last clear. A clear in the
// same write restarts the counters from that edge.
function automatic void snapshot_check(counter_vec_t value, longint first, longint last, bit clear,
                                       string where);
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
    check(value[c] - snapshot_last[c] < 32'h8000_0000, $sformatf(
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
