module lpw_weight_lane
  import lpw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic signed [ AlphaWidth-1:0] alpha,
    input cand_t                         word,
    input logic                          slot_valid,
    input logic        [RegionWidth-1:0] region,

    input region_stats_t [   Regions-1:0]                  stats,
    input logic          [   Regions-1:0][WeightWidth-1:0] weight_cut,
    input logic          [   Regions-1:0][    PtWidth-1:0] pt_cut,
    input logic          [CdfEntries-1:0][WeightWidth-1:0] table_entries,

    output neutral_out_t result,
    output logic         cut
);

  localparam int unsigned Stages = 13;
  localparam int unsigned DistanceWidth = MedianWidth + 1;
  localparam int unsigned SquareWidth = 2 * ChiPosWidth;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned ProductWidth = 2 * ByteWidth;
  localparam int unsigned SquareBytes = SquareWidth / ByteWidth;
  localparam int unsigned RowWidth = ByteWidth + GainSigWidth;
  localparam int unsigned HalfWidth = ChiPosWidth + GainSigWidth;
  localparam int unsigned OverlapWidth = HalfWidth - ChiPosWidth;
  localparam int unsigned TopWidth = HalfWidth - OverlapWidth;
  localparam int unsigned ScaledWidth = SquareWidth + GainSigWidth;
  localparam int unsigned ShiftedWidth = ScaledWidth + ChiPosWidth;
  localparam int unsigned ShiftAmountWidth = $clog2(ShiftedWidth + 1);
  localparam int unsigned FracWidth = 8;
  localparam int unsigned WeightedWidth = PtWidth + WeightWidth;
  localparam int unsigned SumWidth = WeightWidth + FracWidth + 2;
  localparam logic [ChiPosWidth-1:0] PositionMax = '1;
  localparam logic signed [GainExpWidth-1:0] LeftShiftMax = GainExpWidth'(ChiPosWidth);
  localparam logic signed [GainExpWidth-1:0] RightShiftMax = GainExpWidth'(ShiftedWidth);

  // word, slot flag, region and zero-weight flag travel with the neutral
  cand_t [Stages:1] word_q;
  logic [Stages:1] valid_q;
  logic [Stages:1][RegionWidth-1:0] region_q;
  logic [10:1] zero_q;

  logic [ChiPosWidth-1:0] distance1;
  logic [ProductWidth-1:0] square_low2;
  logic [ProductWidth-1:0] square_cross2;
  logic [ProductWidth-1:0] square_high2;
  (* keep *) logic [1:0][SquareWidth-1:0] square3;
  (* keep *) logic [SquareBytes-1:0][GainSigWidth-1:0] gain3;
  logic [SquareBytes-1:0][1:0][ProductWidth-1:0] gain_product4;
  logic [SquareBytes-1:0][ByteWidth-1:0] gain_top4;
  logic [SquareBytes-1:0][RowWidth-1:0] gain_row5;
  logic [HalfWidth-1:0] scaled_low6;
  logic [HalfWidth-1:0] scaled_high6;
  logic [ScaledWidth-1:0] scaled7;
  logic gain_zero7;
  logic shift_left7;
  logic [ShiftAmountWidth-1:0] shift_amount7;
  logic [ChiPosWidth-1:0] position8;
  logic [WeightWidth-1:0] low9;
  logic [WeightWidth-1:0] high9;
  (* keep *) logic [3:0][FracWidth-1:0] frac9;
  logic [WeightWidth-1:0] low10;
  logic [1:0][ProductWidth-1:0] low_part10;
  logic [1:0][ProductWidth-1:0] high_part10;
  logic [WeightWidth-1:0] weight11;
  (* keep *) logic [1:0][WeightWidth-1:0] weight_copy11;
  (* keep *) logic [1:0][PtWidth-1:0] pt_copy11;
  logic [WeightWidth-1:0] weight12;
  logic [1:0][1:0][ProductWidth-1:0] weighted_part12;
  logic [PtWidth-1:0] weighted_pt13;
  logic [WeightWidth-1:0] weight13;
  logic weight_low13;

  always_ff @(posedge clk) begin
    word_q <= {word_q[Stages-1:1], word};
    valid_q <= {valid_q[Stages-1:1], slot_valid};
    region_q <= {region_q[Stages-1:1], region};
    zero_q[10:2] <= zero_q[9:1];
    pt_copy11 <= {2{word_q[10].pt}};
  end

  // distance above the median. the median test is a comparison of its own beside
  // the subtraction, and a positive distance saturates on its upper bits alone.
  always_ff @(posedge clk) begin
    logic [DistanceWidth-2:0] distance;
    logic below;
    distance = (DistanceWidth - 1)'(DistanceWidth'(alpha) - DistanceWidth'(stats[region].median));
    below = alpha == AlphaSentinel || DistanceWidth'(alpha) <= DistanceWidth'(stats[region].median);
    zero_q[1] <= below;
    if (below) begin
      distance1 <= '0;
    end else if (|distance[DistanceWidth-2:ChiPosWidth]) begin
      distance1 <= PositionMax;
    end else begin
      distance1 <= ChiPosWidth'(distance);
    end
  end

  // every product below is 8 by 8 and summed in the stages after it

  // distance squared
  always_ff @(posedge clk) begin
    square_low2 <= distance1[ByteWidth-1:0] * distance1[ByteWidth-1:0];
    square_cross2 <= distance1[ByteWidth-1:0] * distance1[ChiPosWidth-1:ByteWidth];
    square_high2 <= distance1[ChiPosWidth-1:ByteWidth] * distance1[ChiPosWidth-1:ByteWidth];
    square3 <= {2{{square_high2, square_low2} + (SquareWidth'(square_cross2) << (ByteWidth + 1))}};
  end

  // distance squared times the gain, as a row for each byte of the square, then
  // pairs of rows, then the halves. the square has a copy for each byte of the
  // gain and each byte of the square its own copy of the gain, so that no
  // product is fed by a shared net. the upper bits of the high half are formed
  // with and without the carry of the lower bits, which then picks one of them.
  always_ff @(posedge clk) begin
    logic [ HalfWidth:0] low_sum;
    logic [TopWidth-1:0] top_sum;
    gain3 <= {SquareBytes{stats[region_q[2]].gain_sig}};
    for (int i = 0; i < SquareBytes; i++) begin
      for (int j = 0; j < 2; j++) begin
        gain_product4[i][j] <= square3[j][ByteWidth*i+:ByteWidth] *
            gain3[i][ByteWidth*j+:ByteWidth];
      end
      gain_top4[i] <= gain3[i][GainSigWidth-1] ? square3[0][ByteWidth*i+:ByteWidth] : '0;
    end
    for (int i = 0; i < SquareBytes; i++) begin
      gain_row5[i] <= RowWidth'(gain_product4[i][0]) +
          (RowWidth'(gain_product4[i][1]) << ByteWidth) + (RowWidth'(gain_top4[i]) << ProductWidth);
    end
    scaled_low6  <= HalfWidth'(gain_row5[0]) + (HalfWidth'(gain_row5[1]) << ByteWidth);
    scaled_high6 <= HalfWidth'(gain_row5[2]) + (HalfWidth'(gain_row5[3]) << ByteWidth);
    low_sum = (HalfWidth + 1)'(scaled_low6) + {scaled_high6[OverlapWidth-1:0], ChiPosWidth'(0)};
    top_sum = scaled_high6[HalfWidth-1:OverlapWidth] + 1'b1;
    scaled7 <= {
      low_sum[HalfWidth] ? top_sum : scaled_high6[HalfWidth-1:OverlapWidth], low_sum[HalfWidth-1:0]
    };
  end

  // a left shift past the position width only matters through the limit
  always_ff @(posedge clk) begin
    logic signed [GainExpWidth-1:0] exponent;
    exponent = stats[region_q[6]].gain_exp;
    gain_zero7  <= stats[region_q[6]].gain_zero;
    shift_left7 <= exponent >= 0;
    if (exponent > LeftShiftMax) begin
      shift_amount7 <= ShiftAmountWidth'(ChiPosWidth);
    end else if (exponent >= 0) begin
      shift_amount7 <= ShiftAmountWidth'(exponent);
    end else if (exponent < -RightShiftMax) begin
      shift_amount7 <= ShiftAmountWidth'(ShiftedWidth);
    end else begin
      shift_amount7 <= ShiftAmountWidth'(-exponent);
    end
  end

  // even and odd entries in separate halves, so each read is one of 128
  logic [CdfEntries/2-1:0][WeightWidth-1:0] even_entries;
  logic [CdfEntries/2-1:0][WeightWidth-1:0] odd_entries;

  always_comb begin
    for (int i = 0; i < CdfEntries / 2; i++) begin
      even_entries[i] = table_entries[2*i];
      odd_entries[i]  = table_entries[2*i+1];
    end
  end

  // table position
  always_ff @(posedge clk) begin
    logic [ShiftedWidth-1:0] shifted;
    if (shift_left7) begin
      shifted = ShiftedWidth'(scaled7) << shift_amount7;
    end else begin
      shifted = ShiftedWidth'(scaled7) >> shift_amount7;
    end
    if (gain_zero7) begin
      position8 <= '0;
    end else if (|shifted[ShiftedWidth-1:ChiPosWidth]) begin
      position8 <= PositionMax;
    end else begin
      position8 <= shifted[ChiPosWidth-1:0];
    end
  end

  // the two table entries around the position, with a copy of the fraction for each product
  always_ff @(posedge clk) begin
    logic [CdfIndexWidth-1:0] index;
    logic [CdfIndexWidth-2:0] pair;
    logic [CdfIndexWidth-2:0] even_pair;
    logic [  WeightWidth-1:0] even_entry;
    logic [  WeightWidth-1:0] odd_entry;
    index = position8[ChiPosWidth-1:FracWidth];
    pair = index[CdfIndexWidth-1:1];
    even_pair = (index[0] && !(&pair)) ? pair + 1'b1 : pair;
    even_entry = even_entries[even_pair];
    odd_entry = odd_entries[pair];
    if (index == CdfIndexWidth'(CdfEntries - 1)) begin
      low9  <= odd_entry;
      high9 <= odd_entry;
      frac9 <= '0;
    end else begin
      low9  <= index[0] ? odd_entry : even_entry;
      high9 <= index[0] ? even_entry : odd_entry;
      frac9 <= {4{position8[FracWidth-1:0]}};
    end
  end

  // interpolation, T[j] + ((T[j+1] - T[j]) f >> 8) as T[j] 256 - T[j] f + T[j+1] f,
  // so that no subtraction comes ahead of the products
  always_ff @(posedge clk) begin
    logic [SumWidth-1:0] sum;
    low10 <= low9;
    for (int i = 0; i < 2; i++) begin
      low_part10[i]  <= low9[ByteWidth*i+:ByteWidth] * frac9[i];
      high_part10[i] <= high9[ByteWidth*i+:ByteWidth] * frac9[2+i];
    end
    sum = SumWidth'({low10, FracWidth'(0)}) - SumWidth'(low_part10[0]) -
        (SumWidth'(low_part10[1]) << ByteWidth) + SumWidth'(high_part10[0]) +
        (SumWidth'(high_part10[1]) << ByteWidth);
    if (zero_q[10]) begin
      weight11 <= '0;
      weight_copy11 <= '0;
    end else begin
      weight11 <= WeightWidth'(sum >> FracWidth);
      weight_copy11 <= {2{WeightWidth'(sum >> FracWidth)}};
    end
  end

  // weighted pt, with a copy of pt and of the weight for each byte of the
  // other, and its sum registered ahead of the cuts
  always_ff @(posedge clk) begin
    logic [WeightedWidth-1:0] product;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        weighted_part12[i][j] <= pt_copy11[j][ByteWidth*i+:ByteWidth] *
            weight_copy11[i][ByteWidth*j+:ByteWidth];
      end
    end
    weight12 <= weight11;

    product = {weighted_part12[1][1], weighted_part12[0][0]} +
        (WeightedWidth'(weighted_part12[1][0]) << ByteWidth) +
        (WeightedWidth'(weighted_part12[0][1]) << ByteWidth) + 32'h0000_4000;
    weighted_pt13 <= PtWidth'(product >> 15);
    weight13 <= weight12;
    weight_low13 <= weight12 < weight_cut[region_q[12]];
  end

  always_ff @(posedge clk) begin
    logic rejected;
    rejected = weight_low13 || weighted_pt13 < pt_cut[region_q[13]] || weighted_pt13 == '0;
    cut <= valid_q[13] && rejected;
    result.keep <= valid_q[13] && !rejected;
    result.word <= word_q[13];
    result.word.pt <= weighted_pt13;
    result.word.weight <= weight13;
  end

`ifndef SYNTHESIS
  // the sums of the byte products give the whole product
  logic [ScaledWidth-1:0] whole_product;

  assign whole_product = ScaledWidth'(square3[0]) * ScaledWidth'(gain3[0]);

  assert property (@(posedge clk) disable iff (!rst_n) valid_q[7] |-> scaled7 == $past(
      whole_product, 4
  ));
`endif

endmodule
