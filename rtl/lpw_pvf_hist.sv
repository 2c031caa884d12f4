module lpw_pvf_hist
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned BINS = 256
) (
    input logic clk,
    input logic rst_n,

    input fill_t [WordsPerBeat-1:0] fill,
    input logic                     fill_bank,

    input  logic                                   scan_bank,
    input  logic [BinIndexWidth-4:0]               scan_group,
    output logic [     ScanBins-1:0][SumWidth-1:0] scan_bins,

    input logic clear,
    input logic clear_bank
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Groups = BINS / ScanBins;

  logic [Banks-1:0][BINS-1:0][SumWidth-1:0] sums;
  logic [BINS-1:0][WordsPerBeat-1:0] hit;
  logic [BINS-1:0][SumWidth-1:0] sum_next;
  logic [Banks-1:0] bank_clear;
  logic initial_clear;

  // The bins have no reset. Both banks are cleared at every edge while this flag is set, which
  // is from the assertion of rst_n to the first edge after its release, long before the first fill.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initial_clear <= 1'b1;
    end else begin
      initial_clear <= 1'b0;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_clear
    assign bank_clear[b] = initial_clear || (clear && clear_bank == 1'(b));
  end

  // bin decode and add, both fills of one bin add both weights
  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      sum_next[i] = sums[fill_bank][i];
      for (int w = 0; w < WordsPerBeat; w++) begin
        hit[i][w] = fill[w].valid && fill[w].bin == BinIndexWidth'(i);
        if (hit[i][w]) begin
          sum_next[i] = sum_next[i] + SumWidth'(fill[w].weight);
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar i = 0; i < BINS; i++) begin : g_bin
      always_ff @(posedge clk) begin
        if (bank_clear[b]) begin
          sums[b][i] <= '0;
        end else if (fill_bank == 1'(b) && hit[i] != '0) begin
          sums[b][i] <= sum_next[i];
        end
      end
    end
  end

  // eight bins a cycle
  always_comb begin
    scan_bins = '0;
    for (int g = 0; g < Groups; g++) begin
      if (scan_group == (BinIndexWidth - 3)'(g)) begin
        scan_bins = sums[scan_bank][g*ScanBins+:ScanBins];
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned TotalWidth = 32;

  logic [Banks-1:0][TotalWidth-1:0] bank_total;
  logic [Banks-1:0][TotalWidth-1:0] filled_total;

  initial begin
    assert (BINS >= 64 && BINS <= MaxBins && 2 ** $clog2(BINS) == BINS)
    else $fatal(1, "lpw_pvf_hist: BINS must be a power of two from 64 to %0d", MaxBins);
  end

  // weights filled into each bank since its last clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_total <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (clear && clear_bank == 1'(b)) begin
          filled_total[b] <= '0;
        end else if (fill_bank == 1'(b)) begin
          filled_total[b] <= filled_total[b] + TotalWidth'(fill[0].valid ? fill[0].weight : '0) +
              TotalWidth'(fill[1].valid ? fill[1].weight : '0);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_total[b] = '0;
      for (int i = 0; i < BINS; i++) begin
        bank_total[b] = bank_total[b] + TotalWidth'(sums[b][i]);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !initial_clear |-> bank_total[b] == filled_total[b]);
  end

  // no fill outside the bins, and no bank filled and cleared in one cycle
  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_fill_check
    assert property (@(posedge clk) disable iff (!rst_n) fill[w].valid |-> int'(fill[w].bin) < BINS);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      clear && (fill[0].valid || fill[1].valid) |-> clear_bank != fill_bank);
`endif

endmodule
