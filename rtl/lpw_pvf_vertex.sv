module lpw_pvf_vertex
  import lpw_pvf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input peak_t peak,
    // the cuts and regions of the configuration are used by the associate only
    /* verilator lint_off UNUSEDSIGNAL */
    input pvf_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    vertex_valid,
    output vertex_t vertex
);

  localparam int unsigned RecipEntries = 1 << RecipIndexWidth;
  localparam int unsigned LeadWidth = $clog2(SumWidth);
  localparam int unsigned PairWidth = SumWidth + 1;
  localparam int unsigned TermWidth = SumWidth + 2;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned LowWidth = 16;
  localparam int unsigned HighWidth = MomentWidth - LowWidth;
  localparam int unsigned RecipHighWidth = RecipWidth - ByteWidth;
  localparam int unsigned ProductWidth = MomentWidth + RecipWidth;
  // m_raw stays below 1800 (7 bins and the table's overshoot), so it fits
  // MeanWidth and N R >> (e+2) fits one bit more
  localparam int unsigned MeanWidth = MeanFracBits + $clog2(MaxWindow);
  localparam int unsigned RoundWidth = MeanWidth + 1;
  localparam int unsigned PositionWidth = BinIndexWidth + MeanFracBits + 1;
  localparam int unsigned MaxShift = (1 << ShiftWidth) - 1;
  localparam int unsigned ScaledWidth = PositionWidth + MaxShift;
  localparam int unsigned RoundBits = 5;
  localparam int unsigned TotalWidth = ScaledWidth + 2;
  localparam int unsigned Stages = 8;

  // RECIP[f] = floor(2^20 / (513 + 2 f) + 1/2), as an integer quotient
  function automatic logic [RecipEntries-1:0][RecipWidth-1:0] recip_table();
    for (int f = 0; f < RecipEntries; f++) begin
      recip_table[f] = RecipWidth'(((1 << 21) + 513 + 2 * f) / (1026 + 4 * f));
    end
  endfunction

  localparam logic [RecipEntries-1:0][RecipWidth-1:0] RecipTable = recip_table();

  function automatic logic [LeadWidth-1:0] lead_one(input logic [SumWidth-1:0] value);
    lead_one = '0;
    for (int i = 0; i < SumWidth; i++) begin
      if (value[i]) begin
        lead_one = LeadWidth'(i);
      end
    end
  endfunction

  logic [Stages:1] step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[Stages-1:1], start};
    end
  end

  // event values, held until the next start
  logic [SumWidth-1:0] sum;
  logic [BinIndexWidth-1:0] peak_bin;
  logic sum_valid;
  logic [LeadWidth-1:0] round_shift;
  logic [RecipIndexWidth-1:0] recip_index;
  logic signed [Z0Width-1:0] offset;
  logic [ShiftWidth-1:0] width_shift;
  logic [WindowWidth-1:0] window;

  always_ff @(posedge clk) begin
    if (start) begin
      logic [LeadWidth-1:0] lead_now;
      lead_now = lead_one(peak.sum);
      sum <= peak.sum;
      peak_bin <= peak.start;
      sum_valid <= peak.sum != '0 && peak.sum >= cfg.min_sum;
      round_shift <= lead_now + LeadWidth'(2);
      recip_index <= RecipIndexWidth'((peak.sum << (LeadWidth'(SumWidth - 1) - lead_now)) >>
          (SumWidth - 1 - RecipIndexWidth));
      offset <= cfg.offset;
      width_shift <= cfg.width_shift;
      window <= cfg.window;
    end
  end

  // N = A0 + 2 A1 + 4 A2, where Ab sums the bins whose index has bit b set
  logic [5:0][PairWidth-1:0] pair;
  logic [2:0][TermWidth-1:0] term;
  logic [MomentWidth-1:0] moment;
  logic [RecipWidth-1:0] recip;

  always_ff @(posedge clk) begin
    if (start) begin
      pair[0] <= PairWidth'(peak.window_bins[1]) + PairWidth'(peak.window_bins[3]);
      pair[1] <= PairWidth'(peak.window_bins[5]) + PairWidth'(peak.window_bins[7]);
      pair[2] <= PairWidth'(peak.window_bins[2]) + PairWidth'(peak.window_bins[6]);
      pair[3] <= PairWidth'(peak.window_bins[3]) + PairWidth'(peak.window_bins[7]);
      pair[4] <= PairWidth'(peak.window_bins[4]) + PairWidth'(peak.window_bins[5]);
      pair[5] <= PairWidth'(peak.window_bins[6]) + PairWidth'(peak.window_bins[7]);
    end
    if (step[1]) begin
      for (int b = 0; b < 3; b++) begin
        term[b] <= TermWidth'(pair[2*b]) + TermWidth'(pair[2*b+1]);
      end
      recip <= RecipTable[recip_index];
    end
    if (step[2]) begin
      moment <= MomentWidth'(term[0]) + (MomentWidth'(term[1]) << 1) + (MomentWidth'(term[2]) << 2);
    end
  end

  // N R from four products of at most 16 by 8 bits, summed in the next stage
  logic [LowWidth+ByteWidth-1:0] part_low_low;
  logic [LowWidth+RecipHighWidth-1:0] part_low_high;
  logic [HighWidth+ByteWidth-1:0] part_high_low;
  logic [HighWidth+RecipHighWidth-1:0] part_high_high;
  logic [ProductWidth-1:0] product;

  always_ff @(posedge clk) begin
    if (step[3]) begin
      part_low_low   <= moment[LowWidth-1:0] * recip[ByteWidth-1:0];
      part_low_high  <= moment[LowWidth-1:0] * recip[RecipWidth-1:ByteWidth];
      part_high_low  <= moment[MomentWidth-1:LowWidth] * recip[ByteWidth-1:0];
      part_high_high <= moment[MomentWidth-1:LowWidth] * recip[RecipWidth-1:ByteWidth];
    end
    if (step[4]) begin
      product <= {part_high_high, part_low_low} +
          (ProductWidth'(part_low_high) << ByteWidth) +
          (ProductWidth'(part_high_low) << LowWidth);
    end
  end

  // m_raw = (N R + 2^(e+2)) >> (e+3), taken as ((N R >> (e+2)) + 1) >> 1
  logic [RoundWidth-1:0] halves;
  logic [MeanWidth-1:0] mean;
  logic [PositionWidth-1:0] position;

  always_ff @(posedge clk) begin
    if (step[5]) begin
      halves <= RoundWidth'(product >> round_shift);
    end
    if (step[6]) begin
      logic [RoundWidth-1:0] mean_raw;
      logic [ MeanWidth-1:0] limit;
      mean_raw = (halves + 1'b1) >> 1;
      limit = MeanWidth'(window - 1'b1) << MeanFracBits;
      mean <= (mean_raw > RoundWidth'(limit)) ? limit : MeanWidth'(mean_raw);
    end
    if (step[7]) begin
      position <= {1'b0, peak_bin, 8'd128} + PositionWidth'(mean);
    end
  end

  // (offset << 3) + (((p << k) + 16) >> 5) in one sum, because offset << 8 is a
  // multiple of 32 and its low bits hold the rounding constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_valid <= 1'b0;
      vertex <= '0;
    end else begin
      vertex_valid <= step[8];
      if (step[8]) begin
        logic signed [VertexZWidth-1:0] z0;
        z0 = VertexZWidth'((TotalWidth'($signed({offset, 8'd16})) +
                            TotalWidth'(ScaledWidth'(position) << width_shift)) >> RoundBits);
        vertex <= {sum_valid, z0, peak_bin, sum};
      end
    end
  end

`ifndef SYNTHESIS
  function automatic logic [SumWidth+2:0] bins_total(
      input logic [MaxWindow-1:0][SumWidth-1:0] captured);
    bins_total = '0;
    for (int i = 0; i < MaxWindow; i++) begin
      bins_total = bins_total + (SumWidth + 3)'(captured[i]);
    end
  endfunction

  // one event at a time, and S is the sum of the captured bins
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !(|step));
  assert property (@(posedge clk) disable iff (!rst_n) start |-> bins_total(
      peak.window_bins
  ) == (SumWidth + 3)'(peak.sum));

  // an empty window has N = 0, so m = 0 without a case of its own
  assert property (@(posedge clk) disable iff (!rst_n) step[3] && sum == '0 |-> moment == '0);

  // the bits dropped above the rounded mean are zero, and m stays inside the window
  assert property (@(posedge clk) disable iff (!rst_n)
      step[5] |-> (product >> round_shift) < (ProductWidth'(1) << RoundWidth));
  assert property (@(posedge clk) disable iff (!rst_n)
      step[7] |-> mean <= MeanWidth'(window - 1'b1) << MeanFracBits);

  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_valid && vertex.valid |-> vertex.sum != '0 && vertex.sum >= cfg.min_sum);
  assert property (@(posedge clk) disable iff (!rst_n) !vertex_valid |-> $stable(vertex));
`endif

endmodule
