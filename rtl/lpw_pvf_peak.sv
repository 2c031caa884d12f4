module lpw_pvf_peak
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned BINS = MaxBins
) (
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic                   start_bank,
    input logic [WindowWidth-1:0] window,

    output logic                                   scan_bank,
    output logic [BinIndexWidth-4:0]               scan_group,
    input  logic [     ScanBins-1:0][SumWidth-1:0] scan_bins,

    output logic clear,
    output logic clear_bank,

    output logic  peak_valid,
    output peak_t peak
);

  localparam int unsigned Groups = BINS / ScanBins;
  localparam int unsigned GroupWidth = BinIndexWidth - 3;
  localparam int unsigned EndWidth = $clog2(ScanBins);
  localparam int unsigned SpanWidth = EndWidth + 1;
  localparam logic [GroupWidth-1:0] LastGroup = GroupWidth'(Groups - 1);
  localparam int unsigned SplitWidth = (SumWidth + 1) / 2;
  localparam int unsigned UpperWidth = SumWidth - SplitWidth;

  typedef logic [ScanBins-1:0][SumWidth-1:0] group_t;
  typedef logic [2*ScanBins-1:0][SumWidth-1:0] span_t;

  // carry-select add, both upper sums formed beside the lower one
  function automatic logic [SumWidth-1:0] split_add(input logic [SumWidth-1:0] a,
                                                    input logic [SumWidth-1:0] b);
    logic [  SplitWidth:0] lower;
    logic [UpperWidth-1:0] upper;
    logic [UpperWidth-1:0] upper_carry;
    lower = (SplitWidth + 1)'(a[SplitWidth-1:0]) + (SplitWidth + 1)'(b[SplitWidth-1:0]);
    upper = a[SumWidth-1:SplitWidth] + b[SumWidth-1:SplitWidth];
    upper_carry = a[SumWidth-1:SplitWidth] + b[SumWidth-1:SplitWidth] + 1'b1;
    split_add = {lower[SplitWidth] ? upper_carry : upper, lower[SplitWidth-1:0]};
  endfunction

  // read sequence
  logic scanning;
  logic reading;
  logic last_read;
  logic bank;
  logic [GroupWidth-1:0] group;
  logic [WindowWidth-1:0] window_held;

  assign reading = start || scanning;
  assign last_read = reading && group == LastGroup;
  assign scan_group = group;
  assign scan_bank = start ? start_bank : bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning <= 1'b0;
      group <= '0;
      bank <= 1'b0;
      window_held <= WindowWidth'(1);
    end else begin
      if (start) begin
        bank <= start_bank;
        window_held <= window;
      end
      if (last_read) begin
        scanning <= 1'b0;
        group <= '0;
      end else if (reading) begin
        scanning <= 1'b1;
        group <= group + 1'b1;
      end
    end
  end

  // the bank is free once its last group has been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear <= 1'b0;
      clear_bank <= 1'b0;
    end else begin
      clear <= last_read;
      if (last_read) begin
        clear_bank <= scan_bank;
      end
    end
  end

  // stage flags, index d for the stage d cycles after a read
  logic [11:1] valid;
  logic [ 5:1] first;
  logic [11:1] last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      first <= '0;
      last  <= '0;
    end else begin
      valid <= {valid[10:1], reading};
      first <= {first[4:1], start};
      last  <= {last[10:1], last_read};
    end
  end

  // bins of each group, kept until the step that may capture them
  group_t bins_q1;
  group_t [11:2] bins_delay;

  always_ff @(posedge clk) begin
    if (reading) begin
      bins_q1 <= scan_bins;
    end
    bins_delay <= {bins_delay[10:2], bins_q1};
  end

  // running prefix over the histogram, one adder level a stage. The carry
  // from group to group is a single add, split so that no carry runs through
  // all 23 bits, and it is cleared at the start so that no select sits in
  // front of it.
  group_t pair_sum;
  group_t quad_sum;
  group_t group_prefix;
  group_t prefix;
  group_t prefix_prev;
  logic [SumWidth-1:0] carry;

  always_ff @(posedge clk) begin
    for (int k = 0; k < ScanBins; k++) begin
      pair_sum[k] <= (k >= 1) ? bins_q1[k] + bins_q1[k-1] : bins_q1[k];
    end
    for (int k = 0; k < ScanBins; k++) begin
      quad_sum[k] <= (k >= 2) ? pair_sum[k] + pair_sum[k-2] : pair_sum[k];
    end
    for (int k = 0; k < ScanBins; k++) begin
      group_prefix[k] <= (k >= 4) ? quad_sum[k] + quad_sum[k-4] : quad_sum[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
      prefix <= '0;
      prefix_prev <= '0;
    end else if (start) begin
      carry  <= '0;
      prefix <= '0;
    end else if (valid[4]) begin
      for (int k = 0; k < ScanBins; k++) begin
        prefix[k] <= split_add(carry, group_prefix[k]);
      end
      carry <= split_add(carry, group_prefix[ScanBins-1]);
      prefix_prev <= prefix;
    end
  end

  // Each step takes the windows that end in its newest group, so the eight
  // prefix sums before that group are enough for every start. Windows that
  // would start below bin 0 read zero and never replace the running maximum.
  // The two prefix sums of each window are registered before the subtract, so
  // that the window decode and the subtract fall in separate cycles.
  group_t window_top;
  group_t window_base;
  group_t window_sum;

  always_ff @(posedge clk) begin
    span_t span;
    span = {prefix, prefix_prev};
    for (int k = 0; k < ScanBins; k++) begin
      logic [SpanWidth-1:0] below;
      below = SpanWidth'(ScanBins + k) - SpanWidth'(window_held);
      if (first[5] && SpanWidth'(k + 1) < SpanWidth'(window_held)) begin
        window_top[k]  <= '0;
        window_base[k] <= '0;
      end else begin
        window_top[k]  <= prefix[k];
        window_base[k] <= span[below];
      end
    end
    for (int k = 0; k < ScanBins; k++) begin
      window_sum[k] <= window_top[k] - window_base[k];
    end
  end

  // comparison tree, the lower end wins a tie
  logic [3:0][SumWidth-1:0] level1_sum;
  logic [3:0][EndWidth-1:0] level1_end;
  logic [1:0][SumWidth-1:0] level2_sum;
  logic [1:0][EndWidth-1:0] level2_end;
  logic [SumWidth-1:0] step_sum;
  logic [EndWidth-1:0] step_end;

  always_ff @(posedge clk) begin
    for (int j = 0; j < 4; j++) begin
      if (window_sum[2*j+1] > window_sum[2*j]) begin
        level1_sum[j] <= window_sum[2*j+1];
        level1_end[j] <= EndWidth'(2 * j + 1);
      end else begin
        level1_sum[j] <= window_sum[2*j];
        level1_end[j] <= EndWidth'(2 * j);
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (level1_sum[2*j+1] > level1_sum[2*j]) begin
        level2_sum[j] <= level1_sum[2*j+1];
        level2_end[j] <= level1_end[2*j+1];
      end else begin
        level2_sum[j] <= level1_sum[2*j];
        level2_end[j] <= level1_end[2*j];
      end
    end
    if (level2_sum[1] > level2_sum[0]) begin
      step_sum <= level2_sum[1];
      step_end <= level2_end[1];
    end else begin
      step_sum <= level2_sum[0];
      step_end <= level2_end[0];
    end
  end

  // running maximum, replaced only by a larger sum so that the lowest start
  // stays. It is cleared at the start, so that no select sits in front of the
  // compare.
  logic [GroupWidth-1:0] group_now;
  logic [BinIndexWidth-1:0] best_start;
  logic [SumWidth-1:0] best_sum;
  logic [MaxWindow-1:0][SumWidth-1:0] best_bins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_now <= '0;
    end else if (start) begin
      group_now <= '0;
    end else if (valid[10]) begin
      group_now <= group_now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      best_sum   <= '0;
      best_start <= '0;
      best_bins  <= '0;
    end else if (valid[10]) begin
      span_t span;
      span = {bins_delay[10], bins_delay[11]};
      if (step_sum > best_sum) begin
        best_sum   <= step_sum;
        best_start <= BinIndexWidth'({group_now, step_end}) + 1'b1 - BinIndexWidth'(window_held);
        for (int i = 0; i < MaxWindow; i++) begin
          logic [SpanWidth-1:0] index;
          index = SpanWidth'(ScanBins + 1 + i) + SpanWidth'(step_end) - SpanWidth'(window_held);
          best_bins[i] <= (i < int'(window_held)) ? span[index] : '0;
        end
      end
    end
  end

  // result held until the next scan ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
      peak <= '0;
    end else begin
      peak_valid <= last[11];
      if (last[11]) begin
        peak <= {best_start, best_sum, best_bins};
      end
    end
  end

`ifndef SYNTHESIS
  function automatic logic [SumWidth+EndWidth-1:0] bins_total(
      input logic [MaxWindow-1:0][SumWidth-1:0] captured);
    bins_total = '0;
    for (int i = 0; i < MaxWindow; i++) begin
      bins_total = bins_total + (SumWidth + EndWidth)'(captured[i]);
    end
  endfunction

  // every group read once per start, in order, and no start while a scan is in flight
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !scanning && group == '0 && !(|valid));
  assert property (@(posedge clk) disable iff (!rst_n) start |-> reading [* Groups] ##1 !reading);
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && !last_read |=> reading && group == $past(
      group
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) reading && !start |-> scan_bank == bank);
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> window >= WindowWidth'(1) && window <= WindowWidth'(MaxWindow));

  // stage flags mark only stages that hold a read
  assert property (@(posedge clk) disable iff (!rst_n) (first & ~valid[5:1]) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (last & ~valid) == '0);

  // the bank is cleared once, after its last read
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !reading && clear_bank == bank);

  // the held result is a window inside the histogram and is stable between results
  assert property (@(posedge clk) disable iff (!rst_n) !peak_valid |-> $stable(peak));
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_valid |-> 32'(peak.start) + 32'(window_held) <= BINS);
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |-> bins_total(
      peak.window_bins
  ) == (SumWidth + EndWidth)'(peak.sum));
`endif

endmodule
