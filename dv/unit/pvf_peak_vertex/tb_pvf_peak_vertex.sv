`timescale 1ns / 1ps

`ifndef TB_BINS
`define TB_BINS 256
`endif

module tb_pvf_peak_vertex;
  import lpw_pvf_pkg::*;
  import tb_unit_pkg::*;

  localparam int Bins = `TB_BINS;
  localparam int Groups = Bins / ScanBins;
  localparam int GroupWidth = BinIndexWidth - 3;
  localparam int PeakCycles = TimeVertexStart - TimeSwap;
  localparam int VertexCycles = TimeClaim - 1 - TimeVertexStart;
  localparam int ClaimCycles = TimeClaim - TimeSwap;
  localparam int ClearCycles = SlotCycles;
  localparam int FillCycles = SlotCycles;
  localparam int FirstStart = 120;
  localparam int ResetCycles = 3;
  localparam int WatchdogCycles = 500000;
  localparam int MaxEvents = 2048;
  localparam string DefaultVectors = "dv/tests/cases/pvf_peak_vertex/vectors.txt";

  logic clk = 1'b0;
  logic rst_n;

  logic peak_start;
  logic start_bank;
  logic [WindowWidth-1:0] window;
  logic scan_bank;
  logic [GroupWidth-1:0] scan_group;
  logic [ScanBins-1:0][SumWidth-1:0] scan_bins;
  logic clear;
  logic clear_bank;
  logic peak_valid;
  peak_t peak;
  logic vertex_start;
  pvf_cfg_t cfg;
  logic vertex_valid;
  vertex_t vertex;

  lpw_pvf_peak #(
      .BINS(Bins)
  ) peak_unit (
      .clk(clk),
      .rst_n(rst_n),
      .start(peak_start),
      .start_bank(start_bank),
      .window(window),
      .scan_bank(scan_bank),
      .scan_group(scan_group),
      .scan_bins(scan_bins),
      .clear(clear),
      .clear_bank(clear_bank),
      .peak_valid(peak_valid),
      .peak(peak)
  );

  lpw_pvf_vertex vertex_unit (
      .clk(clk),
      .rst_n(rst_n),
      .start(vertex_start),
      .peak(peak),
      .cfg(cfg),
      .vertex_valid(vertex_valid),
      .vertex(vertex)
  );

  always #1 clk = ~clk;

  // events from the vectors file
  typedef struct {
    string label;
    int gap;
    bit reset_after;
    pvf_cfg_t cfg;
    int first;
    int count;
    peak_t peak;
    vertex_t vertex;
    int start;
    int reset_at;
    bit bank;
    bit killed;
  } event_t;

  event_t events[MaxEvents];
  int event_count;
  int fill_bin[$];
  int fill_value[$];
  int fill_cycle[$];

  function automatic void split(input string line, output string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] inside {8'd9, 8'd10, 8'd13, 8'd32}) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, line.substr(i, i)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit numbers(input string words[$], input int count, output int values[10]);
    if (words.size() != count + 1) return 0;
    for (int i = 0; i < count; i++) begin
      if ($sscanf(words[i+1], "%d", values[i]) != 1) return 0;
    end
    return 1;
  endfunction

  function automatic void read_vectors(input string path);
    int fd;
    int line_number;
    int values[10];
    bit understood;
    string line;
    string label;
    string words[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_pvf_peak_vertex: cannot open %s", path);
    label = "";
    line_number = 0;
    event_count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (line[0] == "#") begin
        label = line.substr(2, line.len() - 2);
        continue;
      end
      split(line, words);
      if (words.size() == 0) continue;

      case (words[0])
        "bins": begin
          understood = numbers(words, 1, values);
          if (understood && values[0] != Bins) begin
            $fatal(1, "tb_pvf_peak_vertex: vectors for %0d bins", values[0]);
          end
        end
        "event": begin
          understood = numbers(words, 5, values) && event_count < MaxEvents;
          if (understood) begin
            events[event_count] = '{
                label: label,
                gap: values[0],
                reset_after: 1'b0,
                cfg: random_cfg(),
                first: fill_bin.size(),
                count: 0,
                peak: '0,
                vertex: '0,
                start: 0,
                reset_at: 0,
                bank: 1'b0,
                killed: 1'b0
            };
            events[event_count].cfg.window = WindowWidth'(values[1]);
            events[event_count].cfg.offset = Z0Width'(values[2]);
            events[event_count].cfg.width_shift = ShiftWidth'(values[3]);
            events[event_count].cfg.min_sum = SumWidth'(values[4]);
            event_count++;
          end
        end
        "bin": begin
          understood = numbers(words, 2, values) && event_count > 0;
          if (understood) begin
            fill_bin.push_back(values[0]);
            fill_value.push_back(values[1]);
            fill_cycle.push_back(0);
            events[event_count-1].count++;
          end
        end
        "peak": begin
          understood = numbers(words, 10, values) && event_count > 0;
          if (understood) begin
            events[event_count-1].peak.start = BinIndexWidth'(values[0]);
            events[event_count-1].peak.sum   = SumWidth'(values[1]);
            for (int i = 0; i < MaxWindow; i++) begin
              events[event_count-1].peak.window_bins[i] = SumWidth'(values[2+i]);
            end
          end
        end
        "vertex": begin
          understood = numbers(words, 4, values) && event_count > 0;
          if (understood) begin
            events[event_count-1].vertex = '{
                valid: values[0] != 0,
                z0: VertexZWidth'(values[1]),
                peak_bin: BinIndexWidth'(values[2]),
                sum: SumWidth'(values[3])
            };
          end
        end
        "reset": begin
          understood = words.size() == 1 && event_count > 0;
          if (understood) events[event_count-1].reset_after = 1'b1;
        end
        default: understood = 0;
      endcase
      if (!understood) begin
        $fatal(1, "tb_pvf_peak_vertex: %s line %0d not understood: %s", path, line_number, line);
      end
    end
    $fclose(fd);
    if (event_count == 0) $fatal(1, "tb_pvf_peak_vertex: no events in %s", path);
  endfunction

  // fields that neither unit reads are random
  function automatic pvf_cfg_t random_cfg();
    pvf_cfg_t c;
    c = PvfCfgDefault;
    c.quality_cut = QualityWidth'(rand32());
    c.pt_cut = PtWidth'(rand32());
    c.pt_saturation = PtWidth'(rand32());
    c.region_last = RegionWidth'(rand32());
    for (int i = 0; i < 3; i++) c.eta_bound[i] = AbsEtaWidth'(rand32());
    for (int i = 0; i < Regions; i++) c.dz_cut[i] = DzWidth'(rand32());
    return c;
  endfunction

  // start cycles, banks, resets and fill cycles of every event
  function automatic void plan_events(input int reset_release);
    int next_start;
    bit bank;
    int fill_from;
    int spread[$];
    next_start = reset_release + FirstStart;
    bank = 1'(rand32());
    for (int e = 0; e < event_count; e++) begin
      if (e > 0) next_start += events[e].gap;
      events[e].start = next_start;
      events[e].bank = bank;
      bank = !bank;
      if (events[e].reset_after) begin
        events[e].reset_at = next_start + rand_range(1, PeakCycles + VertexCycles + 8);
        next_start = events[e].reset_at + ResetCycles + FillCycles + 4 - SlotCycles;
        bank = 1'(rand32());
      end

      fill_from = events[e].start - FillCycles;
      spread.delete();
      for (int i = 0; i < events[e].count; i++) spread.push_back(fill_from + pick(FillCycles));
      spread.sort();
      for (int i = 0; i < events[e].count; i++) fill_cycle[events[e].first+i] = spread[i];
    end
  endfunction

  // histogram banks and their eight-bin read port
  logic [SumWidth-1:0] hist[2][Bins];

  always_comb begin
    for (int i = 0; i < ScanBins; i++) begin
      if (int'(scan_group) < Groups) scan_bins[i] = hist[scan_bank][int'(scan_group)*ScanBins+i];
      else scan_bins[i] = '0;
    end
  end

  int cycle;
  int next_fill;
  int fill_event[2];
  int fill_position[2];

  // scoring state
  int started;
  int peak_next;
  int vertex_next;
  int clear_event;
  int peak_held;
  int vertex_held;
  bit [Groups-1:0] groups_seen;
  int clears;
  int peak_latency;
  int vertex_latency;
  int clear_latency;

  function automatic int max(input int a, input int b);
    return a > b ? a : b;
  endfunction
  int fills;

  function automatic string tag(input int e);
    return $sformatf("event %0d (%s)", e, events[e].label);
  endfunction

  function automatic void check_peak(input int e, input string when);
    peak_t want;
    want = events[e].peak;
    if (peak !== want) begin
      string bins_text;
      bins_text = "";
      for (int i = 0; i < MaxWindow; i++) begin
        bins_text = {bins_text, $sformatf(" %0d/%0d", peak.window_bins[i], want.window_bins[i])};
      end
      fail($sformatf(
           "%s %s: start %0d/%0d sum %0d/%0d bins%s (seen/expected)",
           tag(
               e
           ),
           when,
           peak.start,
           want.start,
           peak.sum,
           want.sum,
           bins_text
           ));
    end else begin
      passed++;
    end
  endfunction

  function automatic void check_vertex(input int e, input string when);
    vertex_t want;
    want = events[e].vertex;
    if (vertex !== want) begin
      fail($sformatf(
           "%s %s: valid %0d/%0d z0 %0d/%0d peak_bin %0d/%0d sum %0d/%0d (seen/expected)",
           tag(
               e
           ),
           when,
           vertex.valid,
           want.valid,
           vertex.z0,
           want.z0,
           vertex.peak_bin,
           want.peak_bin,
           vertex.sum,
           want.sum
           ));
    end else begin
      passed++;
    end
  endfunction

  function automatic void skip_killed();
    while (peak_next < started && events[peak_next].killed) peak_next++;
    while (vertex_next < started && events[vertex_next].killed) vertex_next++;
  endfunction

  // sample every output in the cycle before its edge
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < Bins; i++) hist[b][i] <= '0;
        fill_event[b] = -1;
      end
      if (peak_valid || vertex_valid || clear)
        fail($sformatf("output pulse in reset at cycle %0d", cycle));
      for (int e = 0; e < started; e++) begin
        if (e >= peak_next || e >= vertex_next || cycle <= events[e].start + ClaimCycles) begin
          events[e].killed = 1'b1;
        end
      end
      skip_killed();
      clear_event = -1;
      peak_held   = -1;
      vertex_held = -1;
    end else begin
      // peak result
      skip_killed();
      if (peak_valid) begin
        if (peak_next >= started) begin
          fail($sformatf("peak_valid without a start at cycle %0d", cycle));
        end else if (cycle <= events[peak_next].start) begin
          fail($sformatf("%s: peak_valid in its start cycle", tag(peak_next)));
        end else begin
          check_peak(peak_next, "peak");
          peak_held = peak_next;
          peak_latency = max(peak_latency, cycle - events[peak_next].start);
          peak_next++;
        end
      end else if (peak_next < started && cycle >= events[peak_next].start + PeakCycles) begin
        fail($sformatf("%s: no peak_valid by cycle %0d", tag(peak_next), TimeVertexStart));
        peak_next++;
      end
      if (!peak_valid && peak_held >= 0 && peak !== events[peak_held].peak) begin
        check_peak(peak_held, "peak changed before the next peak_valid");
        peak_held = -1;
      end
      if (vertex_start && vertex_next < started)
        check_peak(vertex_next, "peak at the vertex start");

      // vertex result
      if (vertex_valid) begin
        if (vertex_next >= started || cycle <= events[vertex_next].start + PeakCycles) begin
          fail($sformatf("vertex_valid without a start at cycle %0d", cycle));
        end else begin
          check_vertex(vertex_next, "vertex");
          vertex_held = vertex_next;
          vertex_latency = max(vertex_latency, cycle - events[vertex_next].start - PeakCycles);
          vertex_next++;
        end
      end else if (vertex_next < started
          && cycle >= events[vertex_next].start + PeakCycles + VertexCycles) begin
        fail($sformatf("%s: no vertex_valid by cycle %0d", tag(vertex_next), TimeClaim - 1));
        vertex_next++;
      end
      if (!vertex_valid && vertex_held >= 0 && vertex !== events[vertex_held].vertex) begin
        check_vertex(vertex_held, "vertex changed before the next vertex_valid");
        vertex_held = -1;
      end
      if (vertex_held >= 0 && cycle == events[vertex_held].start + ClaimCycles) begin
        check_vertex(vertex_held, "vertex at the claim");
      end

      // reads and the clear of the scanned bank
      if (clear_event >= 0 && scan_bank == events[clear_event].bank) begin
        groups_seen[scan_group] = 1'b1;
      end
      if (clear) begin
        if (clear_event < 0) begin
          fail($sformatf("clear without a scan at cycle %0d", cycle));
        end else begin
          check(clear_bank == events[clear_event].bank, $sformatf(
                "%s: clear names bank %0d, scanned %0d",
                tag(
                    clear_event
                ),
                clear_bank,
                events[clear_event].bank
                ));
          check(&groups_seen, $sformatf("%s: clear before every group was read", tag(clear_event)));
          clear_latency = max(clear_latency, cycle - events[clear_event].start);
          clear_event   = -1;
          clears++;
        end
        for (int i = 0; i < Bins; i++) hist[clear_bank][i] <= '0;
      end else if (clear_event >= 0 && cycle >= events[clear_event].start + ClearCycles) begin
        fail($sformatf("%s: no clear before cycle %0d", tag(clear_event), TimeSwap + ClearCycles));
        clear_event = -1;
      end
      if (peak_start) begin
        clear_event = started;
        groups_seen = '0;
        started++;
      end

      // fills of the coming events
      while (next_fill < event_count && cycle >= events[next_fill].start - FillCycles) begin
        fill_event[events[next_fill].bank] = next_fill;
        fill_position[events[next_fill].bank] = events[next_fill].first;
        next_fill++;
      end
      for (int b = 0; b < 2; b++) begin
        if (fill_event[b] >= 0) begin
          int e;
          e = fill_event[b];
          while (fill_position[b] < events[e].first + events[e].count
                 && fill_cycle[fill_position[b]] <= cycle) begin
            if (clear && clear_bank == b) fail($sformatf("%s: fill met a clear", tag(e)));
            hist[b][fill_bin[fill_position[b]]] <= hist[b][fill_bin[fill_position[b]]]
                + SumWidth'(fill_value[fill_position[b]]);
            fill_position[b]++;
            fills++;
          end
        end
      end
    end
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "tb_pvf_peak_vertex: watchdog after %0d cycles", cycle);
  end

  // stimulus, driven between edges
  int drive_next;
  int vertex_drive_next;

  task automatic drive();
    peak_start   = 1'b0;
    vertex_start = 1'b0;
    if (drive_next < event_count && cycle == events[drive_next].start) begin
      peak_start = 1'b1;
      start_bank = events[drive_next].bank;
      window = events[drive_next].cfg.window;
      cfg = events[drive_next].cfg;
      drive_next++;
    end
    while (vertex_drive_next < drive_next
           && cycle > events[vertex_drive_next].start + PeakCycles) begin
      vertex_drive_next++;
    end
    if (vertex_drive_next < drive_next && !events[vertex_drive_next].killed
        && cycle == events[vertex_drive_next].start + PeakCycles) begin
      vertex_start = 1'b1;
    end
  endtask

  initial begin
    int seed;
    int last_cycle;
    string path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", path)) path = DefaultVectors;
    seed_xorshift32(32'h6a09_e667 ^ (seed * 32'h0101_0101 + 5));
    read_vectors(path);
    cycle = 0;
    started = 0;
    peak_next = 0;
    vertex_next = 0;
    clear_event = -1;
    peak_held = -1;
    vertex_held = -1;
    groups_seen = '0;
    clears = 0;
    peak_latency = 0;
    vertex_latency = 0;
    clear_latency = 0;
    fills = 0;
    next_fill = 0;
    drive_next = 0;
    vertex_drive_next = 0;
    fill_event = '{-1, -1};
    fill_position = '{0, 0};
    peak_start = 1'b0;
    vertex_start = 1'b0;
    start_bank = 1'b0;
    window = PvfCfgDefault.window;
    cfg = PvfCfgDefault;

    // reset asserts between edges so that a random start state is cleared at once
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    plan_events(cycle);

    last_cycle = events[event_count-1].start + ClaimCycles + SlotCycles;
    while (cycle < last_cycle) begin
      @(negedge clk);
      rst_n = 1'b1;
      for (int e = 0; e < event_count; e++) begin
        if (events[e].reset_after && cycle >= events[e].reset_at
            && cycle < events[e].reset_at + ResetCycles) begin
          rst_n = 1'b0;
        end
      end
      drive();
    end

    skip_killed();
    check(peak_next == started && vertex_next == started, $sformatf(
          "%0d starts, %0d peaks and %0d vertices scored", started, peak_next, vertex_next));
    check(started == event_count, $sformatf("%0d of %0d events started", started, event_count));
    check(fills == fill_bin.size(), $sformatf("%0d of %0d fills made", fills, fill_bin.size()));
    check(clear_event < 0, "last scan not cleared");
    if ($test$plusargs("verbose")) begin
      $display("tb_pvf_peak_vertex: %0d events, %0d clears, %0d cycles", event_count, clears,
               cycle);
      $display("tb_pvf_peak_vertex: latest peak_valid %0d, clear %0d after the peak start",
               peak_latency, clear_latency);
      $display("tb_pvf_peak_vertex: latest vertex_valid %0d after the vertex start",
               vertex_latency);
    end
    $display("tb_pvf_peak_vertex: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_pvf_peak_vertex: %0d checks failed", failed);
    $finish;
  end

endmodule
