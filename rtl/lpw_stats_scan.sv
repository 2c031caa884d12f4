module lpw_stats_scan
  import lpw_pkg::*;
#(
    parameter int unsigned SumWidth1 = HistCountWidth + BinWidth,
    parameter int unsigned SumWidth2 = HistCountWidth + 2 * BinWidth
) (
    input logic clk,
    input logic rst_n,

    input logic                                          read_valid,
    input logic                                          read_first,
    input logic [AlphaGroupSize-1:0][HistCountWidth-1:0] counts,
    input logic [HistCountWidth-1:0]                     total,

    output logic [HistCountWidth-1:0] scan_total,
    output logic [      BinWidth-1:0] median_bin,
    output logic [HistCountWidth-1:0] median_count,
    output logic [HistCountWidth-1:0] left_count,
    output logic [     SumWidth1-1:0] left_sum1,
    output logic [     SumWidth2-1:0] left_sum2
);

  localparam int unsigned Group = AlphaGroupSize;
  localparam int unsigned Sum2PrefixWidth = SumWidth1 + $clog2(Group);
  localparam int unsigned Sum2LowWidth = SumWidth2 / 2;
  localparam int unsigned Sum2HighWidth = SumWidth2 - Sum2LowWidth;

  typedef logic [Group-1:0][HistCountWidth-1:0] count_group_t;
  typedef logic [Group-1:0][SumWidth1-1:0] sum1_group_t;
  typedef logic [Group-1:0][Sum2PrefixWidth-1:0] sum2_prefix_group_t;

  // stage valid and first-group flags
  logic [11:1] valid;
  logic [ 9:1] first;

  count_group_t counts_q1, counts_q2, counts_q3, counts_q4;
  count_group_t count_partial;
  count_group_t running_count_q3, running_count_q4;
  logic [HistCountWidth-1:0] count_carry;
  logic [9:4][Group-1:0] under_half_q;
  sum1_group_t sum1_prefix_partial, sum1_prefix;
  sum1_group_t running_sum1_q6;
  logic [SumWidth1-1:0] sum1_carry;
  sum2_prefix_group_t sum2_level1, sum2_level2, sum2_prefix;
  logic [SumWidth2-1:0] sum2_carry;
  logic [Sum2PrefixWidth-1:0] left_prefix2;
  logic [SumWidth2-1:0] left_carry2;
  logic [Sum2LowWidth:0] left_low2;
  logic [Sum2HighWidth-1:0] left_carry_high2;
  logic [Sum2HighWidth-1:0] left_prefix_high2;
  logic median_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      first <= '0;
    end else begin
      valid <= {valid[10:1], read_valid};
      first <= {first[8:1], read_valid && read_first};
    end
  end

  // counts of the group
  always_ff @(posedge clk) begin
    if (read_valid) begin
      counts_q1 <= counts;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_total <= '0;
    end else if (read_valid && read_first) begin
      scan_total <= total;
    end
  end

  // the running count sums the counts up to each bin, and the two running sums
  // add it up once and twice more. below the median bin b, sum h (b - i) is the
  // first running sum at bin b - 1 and sum h (b - i) (b - i + 1) / 2 the second,
  // so the left moments need no multiplier.

  // sums of up to four counts, then the carry and two of them for each bin
  always_ff @(posedge clk) begin
    count_group_t level1;
    for (int k = 0; k < Group; k++) begin
      level1[k] = (k >= 1) ? counts_q1[k] + counts_q1[k-1] : counts_q1[k];
    end
    for (int k = 0; k < Group; k++) begin
      count_partial[k] <= (k >= 2) ? level1[k] + level1[k-2] : level1[k];
    end
    counts_q2 <= counts_q1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_carry <= '0;
      running_count_q3 <= '0;
    end else if (valid[2]) begin
      for (int k = 0; k < Group; k++) begin
        running_count_q3[k] <= count_carry + count_partial[k] +
            ((k >= 4) ? count_partial[k-4] : '0);
      end
      count_carry <= count_carry + count_partial[Group-1] + count_partial[Group-5];
    end else begin
      count_carry <= '0;
    end
  end

  always_ff @(posedge clk) begin
    sum1_group_t level1;
    counts_q3 <= counts_q2;
    counts_q4 <= counts_q3;
    running_count_q4 <= running_count_q3;
    for (int k = 0; k < Group; k++) begin
      under_half_q[4][k] <= {running_count_q3[k], 1'b0} < {1'b0, scan_total};
    end
    for (int k = 0; k < Group; k++) begin
      level1[k] = SumWidth1'(running_count_q3[k]);
      if (k >= 1) begin
        level1[k] = level1[k] + SumWidth1'(running_count_q3[k-1]);
      end
    end
    for (int k = 0; k < Group; k++) begin
      sum1_prefix_partial[k] <= (k >= 2) ? level1[k] + level1[k-2] : level1[k];
    end
    for (int k = 0; k < Group; k++) begin
      sum1_prefix[k] <= (k >= 4) ? sum1_prefix_partial[k] + sum1_prefix_partial[k-4]
          : sum1_prefix_partial[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum1_carry <= '0;
      running_sum1_q6 <= '0;
    end else if (valid[5]) begin
      for (int k = 0; k < Group; k++) begin
        running_sum1_q6[k] <= sum1_carry + sum1_prefix[k];
      end
      sum1_carry <= sum1_carry + sum1_prefix[Group-1];
    end else begin
      sum1_carry <= '0;
    end
  end

  // one adder level a stage for the second running sum
  always_ff @(posedge clk) begin
    under_half_q[9:5] <= under_half_q[8:4];
    for (int k = 0; k < Group; k++) begin
      sum2_level1[k] <= Sum2PrefixWidth'(running_sum1_q6[k]) +
          ((k >= 1) ? Sum2PrefixWidth'(running_sum1_q6[k-1]) : '0);
    end
    for (int k = 0; k < Group; k++) begin
      sum2_level2[k] <= (k >= 2) ? sum2_level1[k] + sum2_level1[k-2] : sum2_level1[k];
    end
    for (int k = 0; k < Group; k++) begin
      sum2_prefix[k] <= (k >= 4) ? sum2_level2[k] + sum2_level2[k-4] : sum2_level2[k];
    end
  end

  // the second running sum is read only at the last bin below half, so the
  // carry and the prefix of that bin are kept and added once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum2_carry   <= '0;
      left_prefix2 <= '0;
      left_carry2  <= '0;
    end else if (valid[9]) begin
      sum2_carry <= sum2_carry + SumWidth2'(sum2_prefix[Group-1]);
      if (|under_half_q[9]) begin
        for (int k = 0; k < Group; k++) begin
          if (under_half_q[9][k]) begin
            left_prefix2 <= sum2_prefix[k];
          end
        end
        left_carry2 <= sum2_carry;
      end else if (first[9]) begin
        left_prefix2 <= '0;
        left_carry2  <= '0;
      end
    end else begin
      sum2_carry <= '0;
    end
  end

  // the bins below the median are those with 2 running_count < total, a prefix of the histogram
  always_ff @(posedge clk or negedge rst_n) begin
    logic [BinWidth:0] below;
    logic [HistCountWidth-1:0] last_count;
    logic [HistCountWidth-1:0] first_above;
    if (!rst_n) begin
      median_bin   <= '0;
      median_count <= '0;
      left_count   <= '0;
      median_found <= 1'b0;
    end else if (valid[4]) begin
      below = first[4] ? '0 : {1'b0, median_bin};
      last_count = first[4] ? '0 : left_count;
      first_above = counts_q4[0];
      for (int k = 0; k < Group; k++) begin
        below = below + (BinWidth + 1)'(under_half_q[4][k]);
        if (under_half_q[4][k]) begin
          last_count = running_count_q4[k];
        end
      end
      for (int k = Group - 1; k >= 0; k--) begin
        if (!under_half_q[4][k]) begin
          first_above = counts_q4[k];
        end
      end
      median_bin <= below[BinWidth-1:0];
      left_count <= last_count;
      if ((first[4] || !median_found) && !(&under_half_q[4])) begin
        median_count <= first_above;
        median_found <= 1'b1;
      end else if (first[4]) begin
        median_count <= '0;
        median_found <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_sum1 <= '0;
    end else if (valid[6]) begin
      logic [SumWidth1-1:0] last_sum;
      last_sum = first[6] ? '0 : left_sum1;
      for (int k = 0; k < Group; k++) begin
        if (under_half_q[6][k]) begin
          last_sum = running_sum1_q6[k];
        end
      end
      left_sum1 <= last_sum;
    end
  end

  // the left sum is added in two halves over two stages
  always_ff @(posedge clk) begin
    logic [SumWidth2-1:0] prefix;
    prefix = SumWidth2'(left_prefix2);
    if (valid[10]) begin
      left_low2 <= (Sum2LowWidth + 1)'(left_carry2[Sum2LowWidth-1:0]) +
          (Sum2LowWidth + 1)'(prefix[Sum2LowWidth-1:0]);
      left_carry_high2 <= left_carry2[SumWidth2-1:Sum2LowWidth];
      left_prefix_high2 <= prefix[SumWidth2-1:Sum2LowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_sum2 <= '0;
    end else if (valid[11]) begin
      left_sum2 <= {
        left_carry_high2 + left_prefix_high2 + Sum2HighWidth'(left_low2[Sum2LowWidth]),
        left_low2[Sum2LowWidth-1:0]
      };
    end
  end

`ifndef SYNTHESIS
  // the carries restart while their stage is idle, and a scan reads its groups back to back
  assert property (@(posedge clk) disable iff (!rst_n) first[2] |-> count_carry == '0);
  assert property (@(posedge clk) disable iff (!rst_n) first[5] |-> sum1_carry == '0);
  assert property (@(posedge clk) disable iff (!rst_n) first[9] |-> sum2_carry == '0);
  assert property (@(posedge clk) disable iff (!rst_n) valid[1] && !first[1] |-> $past(
      read_valid, 2
  ));
`endif

endmodule
