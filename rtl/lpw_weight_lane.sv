module lpw_weight_lane
  import lpw_pkg::*;
(
    input logic clk,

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

  localparam int unsigned Stages = 10;
  localparam int unsigned DistanceWidth = MedianWidth + 1;
  localparam int unsigned SquareWidth = 2 * ChiPosWidth;
  localparam int unsigned HalfWidth = ChiPosWidth / 2;
  localparam int unsigned PartialWidth = ChiPosWidth + GainSigWidth;
  localparam int unsigned ScaledWidth = SquareWidth + GainSigWidth;
  localparam int unsigned ShiftedWidth = ScaledWidth + ChiPosWidth;
  localparam int unsigned ShiftAmountWidth = $clog2(ShiftedWidth + 1);
  localparam int unsigned FracWidth = 8;
  localparam int unsigned ProductWidth = PtWidth + WeightWidth;
  localparam int unsigned DigitBits = 6;
  localparam int unsigned Digits = (WeightWidth + DigitBits - 1) / DigitBits;
  localparam logic [ChiPosWidth-1:0] PositionMax = '1;
  localparam logic signed [GainExpWidth-1:0] LeftShiftMax = GainExpWidth'(ChiPosWidth);
  localparam logic signed [GainExpWidth-1:0] RightShiftMax = GainExpWidth'(ShiftedWidth);

  // word, slot flag, region and zero-weight flag travel with the neutral
  cand_t [Stages:1] word_q;
  logic [Stages:1] valid_q;
  logic [Stages:1][RegionWidth-1:0] region_q;
  logic [8:1] zero_q;

  logic [ChiPosWidth-1:0] distance1;
  logic [ChiPosWidth+HalfWidth-1:0] square_low2;
  logic [ChiPosWidth+HalfWidth-1:0] square_high2;
  logic [SquareWidth-1:0] square3;
  logic [GainSigWidth-1:0] gain_sig3;
  logic [PartialWidth-1:0] partial_low4;
  logic [PartialWidth-1:0] partial_high4;
  logic [ScaledWidth-1:0] scaled5;
  logic gain_zero5;
  logic shift_left5;
  logic [ShiftAmountWidth-1:0] shift_amount5;
  logic [ChiPosWidth-1:0] position6;
  logic [WeightWidth-1:0] low7;
  logic [WeightWidth-1:0] high7;
  logic [FracWidth-1:0] frac7;
  logic [WeightWidth-1:0] low8;
  logic [WeightWidth+FracWidth-1:0] low_part8;
  logic [WeightWidth+FracWidth-1:0] high_part8;
  logic [WeightWidth-1:0] weight9;
  logic [WeightWidth-1:0] weight10;
  logic [Digits-1:0][PtWidth+DigitBits-1:0] product10;

  always_ff @(posedge clk) begin
    word_q <= {word_q[Stages-1:1], word};
    valid_q <= {valid_q[Stages-1:1], slot_valid};
    region_q <= {region_q[Stages-1:1], region};
    zero_q[8:2] <= zero_q[7:1];
  end

  // distance above the median
  always_ff @(posedge clk) begin
    logic signed [DistanceWidth-1:0] distance;
    distance = DistanceWidth'(alpha) - DistanceWidth'(stats[region].median);
    zero_q[1] <= alpha == AlphaSentinel || distance <= 0;
    if (alpha == AlphaSentinel || distance <= 0) begin
      distance1 <= '0;
    end else if (distance > DistanceWidth'(PositionMax)) begin
      distance1 <= PositionMax;
    end else begin
      distance1 <= ChiPosWidth'(distance);
    end
  end

  // table position, distance squared times the gain
  always_ff @(posedge clk) begin
    logic signed [GainExpWidth-1:0] exponent;
    square_low2 <= distance1 * distance1[HalfWidth-1:0];
    square_high2 <= distance1 * distance1[ChiPosWidth-1:HalfWidth];
    square3 <= SquareWidth'(square_low2) + {square_high2, HalfWidth'(0)};
    gain_sig3 <= stats[region_q[2]].gain_sig;
    partial_low4 <= square3[ChiPosWidth-1:0] * gain_sig3;
    partial_high4 <= square3[SquareWidth-1:ChiPosWidth] * gain_sig3;
    scaled5 <= ScaledWidth'(partial_low4) + {partial_high4, ChiPosWidth'(0)};

    // a left shift past the position width only matters through the limit
    exponent = stats[region_q[4]].gain_exp;
    gain_zero5  <= stats[region_q[4]].gain_zero;
    shift_left5 <= exponent >= 0;
    if (exponent > LeftShiftMax) begin
      shift_amount5 <= ShiftAmountWidth'(ChiPosWidth);
    end else if (exponent >= 0) begin
      shift_amount5 <= ShiftAmountWidth'(exponent);
    end else if (exponent < -RightShiftMax) begin
      shift_amount5 <= ShiftAmountWidth'(ShiftedWidth);
    end else begin
      shift_amount5 <= ShiftAmountWidth'(-exponent);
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
    if (shift_left5) begin
      shifted = ShiftedWidth'(scaled5) << shift_amount5;
    end else begin
      shifted = ShiftedWidth'(scaled5) >> shift_amount5;
    end
    if (gain_zero5) begin
      position6 <= '0;
    end else if (|shifted[ShiftedWidth-1:ChiPosWidth]) begin
      position6 <= PositionMax;
    end else begin
      position6 <= shifted[ChiPosWidth-1:0];
    end
  end

  // the two table entries around the position
  always_ff @(posedge clk) begin
    logic [CdfIndexWidth-1:0] index;
    logic [CdfIndexWidth-2:0] pair;
    logic [CdfIndexWidth-2:0] even_pair;
    logic [  WeightWidth-1:0] even_entry;
    logic [  WeightWidth-1:0] odd_entry;
    index = position6[ChiPosWidth-1:FracWidth];
    pair = index[CdfIndexWidth-1:1];
    even_pair = (index[0] && !(&pair)) ? pair + 1'b1 : pair;
    even_entry = even_entries[even_pair];
    odd_entry = odd_entries[pair];
    if (index == CdfIndexWidth'(CdfEntries - 1)) begin
      low7  <= odd_entry;
      high7 <= odd_entry;
      frac7 <= '0;
    end else begin
      low7  <= index[0] ? odd_entry : even_entry;
      high7 <= index[0] ? even_entry : odd_entry;
      frac7 <= position6[FracWidth-1:0];
    end
  end

  // interpolation, T[j] + ((T[j+1] - T[j]) f >> 8) as T[j] 256 - T[j] f + T[j+1] f,
  // so that both products are 16 by 8 and no subtraction comes ahead of them
  always_ff @(posedge clk) begin
    logic [WeightWidth+FracWidth+1:0] sum;
    low8 <= low7;
    low_part8 <= low7 * frac7;
    high_part8 <= high7 * frac7;
    sum = ($bits(sum))'({low8, FracWidth'(0)}) - ($bits(sum))'(low_part8) +
        ($bits(sum))'(high_part8);
    if (zero_q[8]) begin
      weight9 <= '0;
    end else begin
      weight9 <= WeightWidth'(sum >> FracWidth);
    end
  end

  // weighted pt and cuts
  always_ff @(posedge clk) begin
    logic [ProductWidth-1:0] product;
    logic [PtWidth-1:0] weighted_pt;
    logic rejected;
    for (int digit = 0; digit < Digits; digit++) begin
      product10[digit] <= word_q[9].pt * DigitBits'(weight9 >> (digit * DigitBits));
    end
    weight10 <= weight9;

    product = ProductWidth'(product10[0]) + (ProductWidth'(product10[1]) << DigitBits) +
        (ProductWidth'(product10[2]) << (2 * DigitBits)) + 32'h0000_4000;
    weighted_pt = PtWidth'(product >> 15);
    rejected = weight10 < weight_cut[region_q[10]] || weighted_pt < pt_cut[region_q[10]]
        || weighted_pt == '0;
    cut <= valid_q[10] && rejected;
    result.keep <= valid_q[10] && !rejected;
    result.word <= word_q[10];
    result.word.pt <= weighted_pt;
    result.word.weight <= weight10;
  end

endmodule
