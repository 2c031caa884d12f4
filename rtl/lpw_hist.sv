module lpw_hist
  import lpw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    input logic                                    update,
    input logic                                    subtract,
    input logic [AlphaGroupSize-1:0]               entry_valid,
    input logic [AlphaGroupSize-1:0][BinWidth-1:0] entry_bin,

    input  logic [CopyGroupWidth-1:0]                     scan_group,
    output logic [AlphaGroupSize-1:0][HistCountWidth-1:0] scan_bins,
    output logic [HistCountWidth-1:0]                     total
);

  localparam int unsigned AddWidth = $clog2(AlphaGroupSize + 1);

  logic [Bins-1:0][HistCountWidth-1:0] counts;
  logic [Bins-1:0][AddWidth-1:0] bin_delta;
  logic [AddWidth-1:0] total_delta;
  logic bins_rst_n;

  // a local release keeps the recovery paths of the count flops short, and the
  // first update comes long after the two cycles that it adds
  lpw_reset_sync u_bins_reset (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n(bins_rst_n)
  );

  // entries landing in each bin this cycle
  always_comb begin
    bin_delta   = '0;
    total_delta = '0;
    for (int k = 0; k < AlphaGroupSize; k++) begin
      total_delta = total_delta + AddWidth'(entry_valid[k]);
      for (int i = 0; i < Bins; i++) begin
        bin_delta[i] = bin_delta[i] + AddWidth'(entry_valid[k] && entry_bin[k] == BinWidth'(i));
      end
    end
  end

  always_ff @(posedge clk or negedge bins_rst_n) begin
    if (!bins_rst_n) begin
      counts <= '0;
      total  <= '0;
    end else if (clear) begin
      counts <= '0;
      total  <= '0;
    end else if (update) begin
      for (int i = 0; i < Bins; i++) begin
        if (subtract) begin
          counts[i] <= counts[i] - HistCountWidth'(bin_delta[i]);
        end else begin
          counts[i] <= counts[i] + HistCountWidth'(bin_delta[i]);
        end
      end
      if (subtract) begin
        total <= total - HistCountWidth'(total_delta);
      end else begin
        total <= total + HistCountWidth'(total_delta);
      end
    end
  end

  // eight counts a cycle for the scan
  always_comb begin
    for (int k = 0; k < AlphaGroupSize; k++) begin
      scan_bins[k] = counts[AlphaGroupSize*int'(scan_group)+k];
    end
  end

`ifndef SYNTHESIS
  // a window holds at most MaxWindow events of MaxLanes entries
  assert property (@(posedge clk) disable iff (!rst_n)
      update && !clear && !subtract |-> 32'(total) + 32'(total_delta) <= MaxWindow * MaxLanes);
  assert property (@(posedge clk) disable iff (!rst_n)
      update && !clear && subtract |-> total >= HistCountWidth'(total_delta));
  assert property (@(posedge clk) disable iff (!rst_n) !(clear && update));
`endif

endmodule
