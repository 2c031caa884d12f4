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

  typedef logic [Group-1:0][HistCountWidth-1:0] count_vec_t;
  typedef logic [Group-1:0][SumWidth1-1:0] sum1_vec_t;
  typedef logic [Group-1:0][SumWidth2-1:0] sum2_vec_t;

  // stage valid and first-group flags
  logic [9:1] valid;
  logic [9:1] first;

  count_vec_t h1, h2, h3, h4;
  count_vec_t prefix1;
  count_vec_t c3, c4;
  logic [HistCountWidth-1:0] run_c;
  logic [Group-1:0] mask4, mask5, mask6, mask7, mask8, mask9;
  sum1_vec_t prefix2_partial, prefix2;
  sum1_vec_t cc6;
  logic [SumWidth1-1:0] run_cc;
  sum2_vec_t prefix3_partial, prefix3;
  sum2_vec_t ccc9;
  logic [SumWidth2-1:0] run_ccc;
  logic median_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      first <= '0;
    end else begin
      valid <= {valid[8:1], read_valid};
      first <= {first[8:1], read_valid && read_first};
    end
  end

  // counts of the group
  always_ff @(posedge clk) begin
    if (read_valid) begin
      h1 <= counts;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_total <= '0;
    end else if (read_valid && read_first) begin
      scan_total <= total;
    end
  end

  // c is the running count and cc, ccc its running sums. below the median bin
  // b, sum h (b - i) is cc[b - 1] and sum h (b - i) (b - i + 1) / 2 is
  // ccc[b - 1], so the left moments need no multiplier.
  always_ff @(posedge clk) begin
    count_vec_t level1, level2;
    for (int k = 0; k < Group; k++) begin
      level1[k] = (k >= 1) ? h1[k] + h1[k-1] : h1[k];
    end
    for (int k = 0; k < Group; k++) begin
      level2[k] = (k >= 2) ? level1[k] + level1[k-2] : level1[k];
    end
    for (int k = 0; k < Group; k++) begin
      prefix1[k] <= (k >= 4) ? level2[k] + level2[k-4] : level2[k];
    end
    h2 <= h1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_c <= '0;
      c3 <= '0;
    end else if (valid[2]) begin
      for (int k = 0; k < Group; k++) begin
        c3[k] <= (first[2] ? '0 : run_c) + prefix1[k];
      end
      run_c <= (first[2] ? '0 : run_c) + prefix1[Group-1];
    end
  end

  always_ff @(posedge clk) begin
    sum1_vec_t level1;
    h3 <= h2;
    h4 <= h3;
    c4 <= c3;
    for (int k = 0; k < Group; k++) begin
      mask4[k] <= {c3[k], 1'b0} < {1'b0, scan_total};
    end
    for (int k = 0; k < Group; k++) begin
      level1[k] = (k >= 1) ? SumWidth1'(c3[k]) + SumWidth1'(c3[k-1]) : SumWidth1'(c3[k]);
    end
    for (int k = 0; k < Group; k++) begin
      prefix2_partial[k] <= (k >= 2) ? level1[k] + level1[k-2] : level1[k];
    end
    for (int k = 0; k < Group; k++) begin
      prefix2[k] <= (k >= 4) ? prefix2_partial[k] + prefix2_partial[k-4] : prefix2_partial[k];
    end
    mask5 <= mask4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cc <= '0;
      cc6 <= '0;
    end else if (valid[5]) begin
      for (int k = 0; k < Group; k++) begin
        cc6[k] <= (first[5] ? '0 : run_cc) + prefix2[k];
      end
      run_cc <= (first[5] ? '0 : run_cc) + prefix2[Group-1];
    end
  end

  always_ff @(posedge clk) begin
    sum2_vec_t level1;
    mask6 <= mask5;
    mask7 <= mask6;
    mask8 <= mask7;
    mask9 <= mask8;
    for (int k = 0; k < Group; k++) begin
      level1[k] = (k >= 1) ? SumWidth2'(cc6[k]) + SumWidth2'(cc6[k-1]) : SumWidth2'(cc6[k]);
    end
    for (int k = 0; k < Group; k++) begin
      prefix3_partial[k] <= (k >= 2) ? level1[k] + level1[k-2] : level1[k];
    end
    for (int k = 0; k < Group; k++) begin
      prefix3[k] <= (k >= 4) ? prefix3_partial[k] + prefix3_partial[k-4] : prefix3_partial[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_ccc <= '0;
      ccc9 <= '0;
    end else if (valid[8]) begin
      for (int k = 0; k < Group; k++) begin
        ccc9[k] <= (first[8] ? '0 : run_ccc) + prefix3[k];
      end
      run_ccc <= (first[8] ? '0 : run_ccc) + prefix3[Group-1];
    end
  end

  // the counts below the median are those with 2 c < T, a prefix of the histogram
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
      first_above = h4[0];
      for (int k = 0; k < Group; k++) begin
        below = below + (BinWidth + 1)'(mask4[k]);
        if (mask4[k]) begin
          last_count = c4[k];
        end
      end
      for (int k = Group - 1; k >= 0; k--) begin
        if (!mask4[k]) begin
          first_above = h4[k];
        end
      end
      median_bin <= below[BinWidth-1:0];
      left_count <= last_count;
      if ((first[4] || !median_found) && !(&mask4)) begin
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
        if (mask6[k]) begin
          last_sum = cc6[k];
        end
      end
      left_sum1 <= last_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_sum2 <= '0;
    end else if (valid[9]) begin
      logic [SumWidth2-1:0] last_sum;
      last_sum = first[9] ? '0 : left_sum2;
      for (int k = 0; k < Group; k++) begin
        if (mask9[k]) begin
          last_sum = ccc9[k];
        end
      end
      left_sum2 <= last_sum;
    end
  end

endmodule
