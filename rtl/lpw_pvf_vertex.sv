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
  localparam int unsigned SliceWidth = (SumWidth + 1) / 2;
  localparam int unsigned TermWidth = SliceWidth + 2;
  localparam int unsigned SliceMomentWidth = SliceWidth + 5;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned LowWidth = 2 * ByteWidth;
  localparam int unsigned MomentBytes = (MomentWidth + ByteWidth - 1) / ByteWidth;
  localparam int unsigned RecipHighWidth = RecipWidth - ByteWidth;
  localparam int unsigned HalfProductWidth = LowWidth + RecipWidth;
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
  localparam int unsigned Stages = 7;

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

  // N = A0 + 2 A1 + 4 A2, where Ab sums the bins whose index has bit b set.
  // The low and high halves of the bins are summed apart and joined in the
  // last step, to keep every carry chain of the sum short.
  logic [1:0][2:0][TermWidth-1:0] term;
  logic [1:0][SliceMomentWidth-1:0] moment_slice;
  logic [MomentWidth-1:0] moment;
  logic [RecipWidth-1:0] recip;

  always_ff @(posedge clk) begin
    if (start) begin
      logic [1:0][MaxWindow-1:0][SliceWidth-1:0] slice_bins;
      for (int i = 0; i < MaxWindow; i++) begin
        {slice_bins[1][i], slice_bins[0][i]} = (2 * SliceWidth)'(peak.window_bins[i]);
      end
      for (int h = 0; h < 2; h++) begin
        term[h][0] <= TermWidth'(slice_bins[h][1]) + TermWidth'(slice_bins[h][3]) +
            TermWidth'(slice_bins[h][5]) + TermWidth'(slice_bins[h][7]);
        term[h][1] <= TermWidth'(slice_bins[h][2]) + TermWidth'(slice_bins[h][3]) +
            TermWidth'(slice_bins[h][6]) + TermWidth'(slice_bins[h][7]);
        term[h][2] <= TermWidth'(slice_bins[h][4]) + TermWidth'(slice_bins[h][5]) +
            TermWidth'(slice_bins[h][6]) + TermWidth'(slice_bins[h][7]);
      end
    end
    if (step[1]) begin
      for (int h = 0; h < 2; h++) begin
        moment_slice[h] <= SliceMomentWidth'(term[h][0]) + (SliceMomentWidth'(term[h][1]) << 1) +
            (SliceMomentWidth'(term[h][2]) << 2);
      end
      recip <= RecipTable[recip_index];
    end
    if (step[2]) begin
      moment <= MomentWidth'(moment_slice[0]) + (MomentWidth'(moment_slice[1]) << SliceWidth);
    end
  end

  // N R a byte of N at a time: byte products, the two 16-bit halves of N by
  // R, then their sum
  logic [MomentBytes-1:0][LowWidth-1:0] byte_low;
  logic [MomentBytes-1:0][ByteWidth+RecipHighWidth-1:0] byte_high;
  logic [1:0][HalfProductWidth-1:0] half_product;
  logic [ProductWidth-1:0] product;
  logic [RecipWidth-1:0] recip_upper;

  // the upper half of N takes its own copy of R, loaded a step later, to halve
  // the fanout of R into the byte products
  always_ff @(posedge clk) begin
    if (step[2]) begin
      recip_upper <= recip;
    end
    if (step[3]) begin
      logic [MomentBytes*ByteWidth-1:0] moment_bytes;
      moment_bytes = (MomentBytes * ByteWidth)'(moment);
      for (int i = 0; i < MomentBytes; i++) begin
        logic [RecipWidth-1:0] factor;
        factor = (i < 2) ? recip : recip_upper;
        byte_low[i]  <= moment_bytes[i*ByteWidth+:ByteWidth] * factor[ByteWidth-1:0];
        byte_high[i] <= moment_bytes[i*ByteWidth+:ByteWidth] * factor[RecipWidth-1:ByteWidth];
      end
    end
    if (step[4]) begin
      for (int j = 0; j < 2; j++) begin
        half_product[j] <= HalfProductWidth'(byte_low[2*j]) +
            (HalfProductWidth'(byte_high[2*j]) << ByteWidth) +
            (HalfProductWidth'(byte_low[2*j+1]) << ByteWidth) +
            (HalfProductWidth'(byte_high[2*j+1]) << LowWidth);
      end
    end
    if (step[5]) begin
      product <= ProductWidth'(half_product[0]) + (ProductWidth'(half_product[1]) << LowWidth);
    end
  end

  // m_raw = (N R + 2^(e+2)) >> (e+3), taken as ((N R >> (e+2)) + 1) >> 1.
  // m_raw exceeds the limit L exactly when the halves exceed 2 L, so the
  // rounding add and the limit compare run side by side in the stage of the shift.
  logic [RoundWidth-1:0] halves_limit;
  logic [PositionWidth-1:0] position_limit;
  logic [PositionWidth-1:0] position;

  always_ff @(posedge clk) begin
    if (step[1]) begin
      logic [MeanWidth-1:0] limit;
      limit = MeanWidth'(window - 1'b1) << MeanFracBits;
      halves_limit   <= RoundWidth'(limit) << 1;
      position_limit <= {1'b0, peak_bin, 8'd128} + PositionWidth'(limit);
    end
    if (step[6]) begin
      logic [RoundWidth-1:0] halves;
      logic [PositionWidth-1:0] rounded;
      halves  = RoundWidth'(product >> round_shift);
      rounded = {1'b0, peak_bin, 8'd128} + PositionWidth'(halves >> 1) + PositionWidth'(halves[0]);
      position <= (halves > halves_limit) ? position_limit : rounded;
    end
  end

  // (offset << 3) + (((p << k) + 16) >> 5) in one sum, because offset << 8 is a
  // multiple of 32 and its low bits hold the rounding constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_valid <= 1'b0;
      vertex <= '0;
    end else begin
      vertex_valid <= step[7];
      if (step[7]) begin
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
      step[6] |-> (product >> round_shift) < (ProductWidth'(1) << RoundWidth));
  assert property (@(posedge clk) disable iff (!rst_n)
      step[7] |-> position - {1'b0, peak_bin, 8'd128} <=
      PositionWidth'(MeanWidth'(window - 1'b1) << MeanFracBits));

  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_valid && vertex.valid |-> vertex.sum != '0 && vertex.sum >= cfg.min_sum);
  assert property (@(posedge clk) disable iff (!rst_n) !vertex_valid |-> $stable(vertex));
`endif

endmodule
