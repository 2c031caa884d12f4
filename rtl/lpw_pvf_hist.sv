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
  localparam int unsigned LowWidth = PtWidth;
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned CarryWidth = 2;
  localparam int unsigned RowBins = 16;
  localparam int unsigned Rows = BINS / RowBins;
  localparam int unsigned RowWidth = BinIndexWidth - $clog2(RowBins);
  localparam int unsigned NextWidth = LowWidth + CarryWidth;
  localparam int unsigned SplitWidth = LowWidth / 2;
  localparam int unsigned UpperWidth = NextWidth - SplitWidth;

  logic [Banks-1:0][BINS-1:0][LowWidth-1:0] sum_low;
  logic [Banks-1:0][BINS-1:0][HighWidth-1:0] sum_high;
  logic [Banks-1:0][BINS-1:0][CarryWidth-1:0] carry;
  logic [BINS-1:0][WordsPerBeat-1:0] hit;
  logic [BINS-1:0][WordsPerBeat-1:0] update_hit;
  logic [Rows-1:0][WordsPerBeat-1:0][PtWidth-1:0] update_weight;
  logic [Rows-1:0] update_bank;
  logic [BINS-1:0][WordsPerBeat-1:0][PtWidth-1:0] addend;
  logic [BINS-1:0][NextWidth-1:0] low_next;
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

  // bin decode, registered so that the add that follows starts from flops
  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        hit[i][w] = fill[w].valid && fill[w].bin == BinIndexWidth'(i);
      end
    end
  end

  // The weights and the bank are registered once a row of 16 bins, and only for a row that a
  // fill names, which keeps each copy distinct and its fan-out to one row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_hit <= '0;
      update_weight <= '0;
      update_bank <= '0;
    end else begin
      update_hit <= hit;
      for (int r = 0; r < Rows; r++) begin
        update_bank[r] <= 1'b0;
        for (int w = 0; w < WordsPerBeat; w++) begin
          update_weight[r][w] <= '0;
          if (fill[w].valid && fill[w].bin[BinIndexWidth-1-:RowWidth] == RowWidth'(r)) begin
            update_weight[r][w] <= fill[w].weight;
            update_bank[r] <= fill_bank;
          end
        end
      end
    end
  end

  // The three-input add is a carry-save row and a carry-select add split at SplitWidth. Written
  // as one sum it became a ripple chain through all of LowWidth behind the bank select, whose
  // slack moved by 60 ps with unrelated changes.
  function automatic logic [NextWidth-1:0] add_three(
      input logic [LowWidth-1:0] a, input logic [LowWidth-1:0] b, input logic [LowWidth-1:0] c);
    logic [  LowWidth-1:0] save_sum;
    logic [    LowWidth:0] save_carry;
    logic [  SplitWidth:0] lower;
    logic [UpperWidth-1:0] upper;
    logic [UpperWidth-1:0] upper_carry;
    save_sum = a ^ b ^ c;
    save_carry = {(a & b) | (a & c) | (b & c), 1'b0};
    lower = (SplitWidth + 1)'(save_sum[SplitWidth-1:0]) +
        (SplitWidth + 1)'(save_carry[SplitWidth-1:0]);
    upper = UpperWidth'(save_sum[LowWidth-1:SplitWidth]) +
        UpperWidth'(save_carry[LowWidth:SplitWidth]);
    upper_carry = UpperWidth'(save_sum[LowWidth-1:SplitWidth]) +
        UpperWidth'(save_carry[LowWidth:SplitWidth]) + 1'b1;
    add_three = {lower[SplitWidth] ? upper_carry : upper, lower[SplitWidth-1:0]};
  endfunction

  // one three-input add a bin, so that two fills of one bin add both weights
  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        addend[i][w] = update_hit[i][w] ? update_weight[i/RowBins][w] : '0;
      end
      low_next[i] = add_three(sum_low[update_bank[i/RowBins]][i], addend[i][0], addend[i][1]);
    end
  end

  // The carry out of the low bits reaches the high bits one cycle later, which keeps the bin
  // add to LowWidth bits at the clock rate. A read adds a carry still pending.
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar i = 0; i < BINS; i++) begin : g_bin
      always_ff @(posedge clk) begin
        if (bank_clear[b]) begin
          sum_low[b][i]  <= '0;
          sum_high[b][i] <= '0;
          carry[b][i]    <= '0;
        end else begin
          if (update_bank[i/RowBins] == 1'(b) && update_hit[i] != '0) begin
            sum_low[b][i] <= low_next[i][LowWidth-1:0];
            carry[b][i]   <= low_next[i][LowWidth+:CarryWidth];
          end else begin
            carry[b][i] <= '0;
          end
          if (carry[b][i] != '0) begin
            sum_high[b][i] <= sum_high[b][i] + HighWidth'(carry[b][i]);
          end
        end
      end
    end
  end

  // eight bins a cycle
  always_comb begin
    scan_bins = '0;
    for (int g = 0; g < Groups; g++) begin
      if (scan_group == (BinIndexWidth - 3)'(g)) begin
        for (int k = 0; k < ScanBins; k++) begin
          scan_bins[k] = {
            sum_high[scan_bank][g*ScanBins+k] + HighWidth'(carry[scan_bank][g*ScanBins+k]),
            sum_low[scan_bank][g*ScanBins+k]
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned TotalWidth = 32;

  logic [Banks-1:0][TotalWidth-1:0] bank_total;
  logic [Banks-1:0][TotalWidth-1:0] filled_total;
  logic check_bank;
  logic [TotalWidth-1:0] check_weight;

  initial begin
    assert (BINS >= 64 && BINS <= MaxBins && 2 ** $clog2(BINS) == BINS)
    else $fatal(1, "lpw_pvf_hist: BINS must be a power of two from 64 to %0d", MaxBins);
  end

  // weights filled into each bank since its last clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_bank   <= 1'b0;
      check_weight <= '0;
      filled_total <= '0;
    end else begin
      check_bank <= fill_bank;
      check_weight <= TotalWidth'(fill[0].valid ? fill[0].weight : '0) +
          TotalWidth'(fill[1].valid ? fill[1].weight : '0);
      for (int b = 0; b < Banks; b++) begin
        if (clear && clear_bank == 1'(b)) begin
          filled_total[b] <= '0;
        end else if (check_bank == 1'(b)) begin
          filled_total[b] <= filled_total[b] + check_weight;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_total[b] = '0;
      for (int i = 0; i < BINS; i++) begin
        bank_total[b] = bank_total[b] + TotalWidth'({sum_high[b][i], sum_low[b][i]}) +
            (TotalWidth'(carry[b][i]) << LowWidth);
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
      clear && update_hit != '0 |-> clear_bank != check_bank);
`endif

endmodule
