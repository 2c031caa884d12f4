module lpw_stats_arith
  import lpw_pkg::*;
#(
    parameter int unsigned SumWidth1  = HistCountWidth + BinWidth,
    parameter int unsigned SumWidth2  = HistCountWidth + 2 * BinWidth,
    parameter int unsigned StepWidth  = 6,
    // steps at which the configuration and the scan results are first valid
    parameter int unsigned StepConfig = 1,
    parameter int unsigned StepScan   = 30
) (
    input logic clk,
    input logic rst_n,

    input logic [StepWidth-1:0] step,

    // the cuts of the region are used by the weight unit only
    /* verilator lint_off UNUSEDSIGNAL */
    input region_cfg_t        region_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [15:0] chi_scale,

    input logic [HistCountWidth-1:0] scan_total,
    input logic [      BinWidth-1:0] median_bin,
    input logic [HistCountWidth-1:0] median_count,
    input logic [HistCountWidth-1:0] left_count,
    input logic [     SumWidth1-1:0] left_sum1,
    input logic [     SumWidth2-1:0] left_sum2,

    output region_stats_t result
);

  localparam int unsigned WideWidth = 50;
  localparam int unsigned LeadWidth = 6;
  localparam int unsigned RecipWidth = 17;
  localparam int unsigned ProductWidth = 46;
  localparam int unsigned NormTop = 28;
  localparam int unsigned FloorWidth = 68;
  localparam int unsigned FloorSplit = 34;
  localparam int unsigned QWidth = 11;
  localparam int unsigned QMax = 1024;
  localparam int unsigned SquareQWidth = 2 * QWidth;
  // the count below the median bin is under half of the largest total
  localparam int unsigned LeftWidth = HistCountWidth - 2;
  localparam int unsigned Moment1Width = SumWidth1;
  // every product is 8 by 8, with its sum in the stages after it
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned PartWidth = 2 * ByteWidth;
  localparam int unsigned FloorRowWidth = ByteWidth + LeftWidth;
  localparam int unsigned FloorHalfWidth = 2 * ByteWidth + LeftWidth;
  localparam int unsigned MomentRowWidth = Moment1Width + ByteWidth;
  localparam int unsigned NormBytes = (NormTop + ByteWidth) / ByteWidth;
  localparam int unsigned GainRowWidth = NormBytes * ByteWidth + ByteWidth;

  // schedule of the configuration path
  localparam int unsigned StepFloor = StepConfig;
  localparam int unsigned StepSquare = StepConfig + 1;
  localparam int unsigned StepSquareSum = StepConfig + 2;
  localparam int unsigned StepSquareLead = StepConfig + 3;
  localparam int unsigned StepSquareIndex = StepConfig + 4;
  localparam int unsigned StepTableFloor = StepConfig + 5;
  localparam int unsigned StepRecipFloor = StepConfig + 6;
  localparam int unsigned StepRecipFallback = StepConfig + 7;

  // schedule of the measured path
  localparam int unsigned StepIndex = StepScan;
  localparam int unsigned StepRecipCount = StepScan + 1;
  localparam int unsigned StepFraction = StepScan + 2;
  localparam int unsigned StepFractionSum = StepScan + 3;
  localparam int unsigned StepQ = StepScan + 4;
  localparam int unsigned StepSquareQ = StepScan + 5;
  localparam int unsigned StepProductQ = StepScan + 6;
  localparam int unsigned StepSumQ = StepScan + 7;
  localparam int unsigned StepPartialN = StepScan + 8;
  localparam int unsigned StepN = StepScan + 9;
  localparam int unsigned StepCompare = StepScan + 10;
  localparam int unsigned StepFloored = StepScan + 11;
  localparam int unsigned StepSelect = StepScan + 12;
  localparam int unsigned StepGainPartial = StepScan + 13;
  localparam int unsigned StepGainLow = StepScan + 14;
  localparam int unsigned StepGainSum = StepScan + 15;
  localparam int unsigned StepResult = StepScan + 16;

  function automatic logic [LeadWidth-1:0] lead_one(input logic [WideWidth-1:0] value);
    lead_one = '0;
    for (int i = 0; i < WideWidth; i++) begin
      if (value[i]) begin
        lead_one = LeadWidth'(i);
      end
    end
  endfunction

  // the bits above the index are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RecipStatBits-1:0] recip_index(input logic [WideWidth-1:0] value,
                                                           input logic [LeadWidth-1:0] lead);
    logic [WideWidth+RecipStatBits-1:0] shifted;
    shifted = {value, {RecipStatBits{1'b0}}} >> lead;
    recip_index = shifted[RecipStatBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic at(input logic [StepWidth-1:0] now, input logic [StepWidth-1:0] when);
    at = now == when;
  endfunction

  // a 16-bit square from the products of its bytes
  function automatic logic [2:0][PartWidth-1:0] square_parts(input logic [15:0] value);
    square_parts[0] = value[7:0] * value[7:0];
    square_parts[1] = value[7:0] * value[15:8];
    square_parts[2] = value[15:8] * value[15:8];
  endfunction

  function automatic logic [31:0] square_sum(input logic [2:0][PartWidth-1:0] part);
    square_sum = {part[2], part[0]} + (32'(part[1]) << (ByteWidth + 1));
  endfunction

  logic [31:0] floor_square;
  logic [31:0] fallback_square;
  logic [LeadWidth-1:0] floor_lead;
  logic [LeadWidth-1:0] fallback_lead;
  logic [WideWidth-1:0] n_value;
  logic [LeadWidth-1:0] n_lead;

  // one reciprocal table, shared in time by the four look-ups of an event
  logic [RecipStatBits-1:0] rom_index;
  logic [RecipWidth-1:0] rom_value;
  logic [RecipStatBits-1:0] floor_index;
  logic [RecipStatBits-1:0] fallback_index;
  logic [StepRecipFallback:StepSquare] config_now;
  logic [StepResult:StepIndex] measured_now;

  // The shared step counter would drive every enable of all regions, so each region
  // decodes the schedule one step early into flops of its own. Past the
  // configuration step the counter never skips a value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_now   <= '0;
      measured_now <= '0;
    end else begin
      for (int s = StepSquare; s <= StepRecipFallback; s++) begin
        config_now[s] <= step == StepWidth'(s - 1);
      end
      for (int s = StepIndex; s <= StepResult; s++) begin
        measured_now[s] <= step == StepWidth'(s - 1);
      end
    end
  end

  // the table reads its index from a register, loaded in the step before each
  // look-up, so that no choice of index comes ahead of the table. the index is
  // reset to keep the table input known between events.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rom_index <= '0;
      floor_index <= '0;
      fallback_index <= '0;
    end else begin
      if (config_now[StepSquareIndex]) begin
        floor_index <= recip_index(WideWidth'(floor_square), floor_lead);
        fallback_index <= recip_index(WideWidth'(fallback_square), fallback_lead);
      end
      if (config_now[StepTableFloor]) begin
        rom_index <= floor_index;
      end
      if (config_now[StepRecipFloor]) begin
        rom_index <= fallback_index;
      end
      if (measured_now[StepIndex]) begin
        rom_index <= recip_index(WideWidth'(median_count), lead_one(WideWidth'(median_count)));
      end
      if (measured_now[StepFloored]) begin
        rom_index <= recip_index(n_value, n_lead);
      end
    end
  end

  lpw_recip10_rom u_recip (
      .index(rom_index),
      .value(rom_value)
  );

  // floor and fallback rms, their squares and reciprocals
  logic [15:0] floor_rms;
  logic [15:0] fallback_rms;
  logic [2:0][PartWidth-1:0] floor_square_part;
  logic [2:0][PartWidth-1:0] fallback_square_part;
  logic [LeadWidth-1:0] chi_lead;
  logic [RecipWidth-1:0] floor_recip;
  logic [RecipWidth-1:0] fallback_recip;
  logic [NormTop:0] chi_norm;

  always_ff @(posedge clk) begin
    if (at(step, StepWidth'(StepFloor))) begin
      floor_rms <= (region_cfg.rms_floor == '0) ? 16'd1 : region_cfg.rms_floor;
      if (region_cfg.fallback_rms > region_cfg.rms_floor && region_cfg.fallback_rms > 16'd1) begin
        fallback_rms <= region_cfg.fallback_rms;
      end else begin
        fallback_rms <= (region_cfg.rms_floor == '0) ? 16'd1 : region_cfg.rms_floor;
      end
      chi_lead <= lead_one(WideWidth'(chi_scale));
    end
    if (config_now[StepSquare]) begin
      floor_square_part <= square_parts(floor_rms);
      fallback_square_part <= square_parts(fallback_rms);
      chi_norm <= (NormTop + 1)'(chi_scale) << (LeadWidth'(NormTop) - chi_lead);
    end
    if (config_now[StepSquareSum]) begin
      floor_square <= square_sum(floor_square_part);
      fallback_square <= square_sum(fallback_square_part);
    end
    if (config_now[StepSquareLead]) begin
      floor_lead <= lead_one(WideWidth'(floor_square));
      fallback_lead <= lead_one(WideWidth'(fallback_square));
    end
    if (config_now[StepRecipFloor]) begin
      floor_recip <= rom_value;
    end
    if (config_now[StepRecipFallback]) begin
      fallback_recip <= rom_value;
    end
  end

  // median fraction q from the count of the median bin
  logic [LeadWidth-1:0] count_lead;
  logic [RecipWidth-1:0] count_recip;
  logic [1:0][1:0][PartWidth-1:0] fraction_part;
  logic [HistCountWidth:0] fraction_top;
  logic [HistCountWidth+RecipWidth:0] fraction_product;
  logic [QWidth-1:0] q;
  (* keep *) logic [2:0][QWidth-1:0] q_moment;
  logic [LeftWidth-1:0] a0;
  logic fallback;

  // copies of A0 and of the numerator, one for each product or pair of products
  (* keep *) logic [1:0][HistCountWidth:0] numerator;
  (* keep *) logic [3:0][LeftWidth-1:0] a0_floor;
  (* keep *) logic [1:0][LeftWidth-1:0] a0_chi;

  always_ff @(posedge clk) begin
    if (measured_now[StepIndex]) begin
      numerator <= {2{{1'b0, scan_total} - {left_count, 1'b0}}};
      count_lead <= lead_one(WideWidth'(median_count));
      fallback <= scan_total == '0 || scan_total < region_cfg.min_entries;
      a0 <= left_count[LeftWidth-1:0];
      a0_floor <= {4{left_count[LeftWidth-1:0]}};
      a0_chi <= {2{left_count[LeftWidth-1:0]}};
    end
    if (measured_now[StepRecipCount]) begin
      count_recip <= rom_value;
    end
    if (measured_now[StepFraction]) begin
      for (int j = 0; j < 2; j++) begin
        logic [PartWidth-1:0] value;
        value = PartWidth'(numerator[j]);
        for (int i = 0; i < 2; i++) begin
          fraction_part[i][j] <= value[ByteWidth*i+:ByteWidth] *
              count_recip[ByteWidth*j+:ByteWidth];
        end
      end
      fraction_top <= count_recip[RecipWidth-1] ? numerator[1] : '0;
    end
    if (measured_now[StepFractionSum]) begin
      fraction_product <= ($bits(fraction_product))'({fraction_part[1][1], fraction_part[0][0]}) +
          (($bits(fraction_product))'(fraction_part[1][0]) << ByteWidth) +
          (($bits(fraction_product))'(fraction_part[0][1]) << ByteWidth) +
          (($bits(fraction_product))'(fraction_top) << PartWidth);
    end
    if (measured_now[StepQ]) begin
      logic [HistCountWidth+RecipWidth:0] shifted;
      logic [QWidth-1:0] clamped;
      shifted = fraction_product >> (count_lead + LeadWidth'(8));
      clamped = (shifted > ($bits(shifted))'(QMax)) ? QWidth'(QMax) : QWidth'(shifted);
      q <= clamped;
      q_moment <= {3{clamped}};
    end
  end

  // floor test operand floor^2 A0 2^(22 - 2s), and the gain numerator chi_scale A0
  logic [3:0][1:0][PartWidth-1:0] floor_part;
  logic [3:0][FloorRowWidth-1:0] floor_row;
  logic [1:0][FloorHalfWidth-1:0] floor_half;
  logic [LeftWidth+31:0] floor_product;
  logic [FloorWidth-1:0] floor_limit;
  logic [1:0][1:0][PartWidth-1:0] measured_part;
  logic [NormTop:0] measured_p;
  logic [NormTop:0] measured_norm;
  logic [LeadWidth-1:0] measured_lead;

  always_ff @(posedge clk) begin
    if (measured_now[StepRecipCount]) begin
      for (int i = 0; i < 4; i++) begin
        logic [PartWidth-1:0] value;
        value = PartWidth'(a0_floor[i]);
        for (int j = 0; j < 2; j++) begin
          floor_part[i][j] <= floor_square[ByteWidth*i+:ByteWidth] * value[ByteWidth*j+:ByteWidth];
        end
      end
      for (int i = 0; i < 2; i++) begin
        logic [PartWidth-1:0] value;
        value = PartWidth'(a0_chi[i]);
        for (int j = 0; j < 2; j++) begin
          measured_part[i][j] <= chi_scale[ByteWidth*i+:ByteWidth] * value[ByteWidth*j+:ByteWidth];
        end
      end
    end
    if (measured_now[StepFraction]) begin
      for (int i = 0; i < 4; i++) begin
        floor_row[i] <= FloorRowWidth'(floor_part[i][0]) +
            (FloorRowWidth'(floor_part[i][1]) << ByteWidth);
      end
      measured_p <= (NormTop + 1)'({measured_part[1][1], measured_part[0][0]}) +
          ((NormTop + 1)'(measured_part[1][0]) << ByteWidth) +
          ((NormTop + 1)'(measured_part[0][1]) << ByteWidth);
    end
    if (measured_now[StepFractionSum]) begin
      for (int half = 0; half < 2; half++) begin
        floor_half[half] <= FloorHalfWidth'(floor_row[2*half]) +
            (FloorHalfWidth'(floor_row[2*half+1]) << ByteWidth);
      end
      measured_lead <= lead_one(WideWidth'(measured_p));
    end
    if (measured_now[StepQ]) begin
      floor_product <= (LeftWidth + 32)'(floor_half[0]) +
          ((LeftWidth + 32)'(floor_half[1]) << PartWidth);
    end
    if (measured_now[StepSquareQ]) begin
      floor_limit   <= FloorWidth'(floor_product) << (6'd22 - 6'({region_cfg.width_shift, 1'b0}));
      measured_norm <= measured_p << (LeadWidth'(NormTop) - measured_lead);
    end
  end

  // median and N. with moment1 = 2 left_sum1 - A0 and moment2 = 8 (left_sum2 -
  // left_sum1) + A0, the moments about the median bin, N = moment2 2^20 +
  // q moment1 2^12 + q^2 A0 4 exactly.
  logic [Moment1Width-1:0] moment1;
  logic [SumWidth2-1:0] sum_difference;
  logic [SumWidth2:0] moment2;
  logic [SquareQWidth-1:0] q_square;
  logic [2:0][1:0][PartWidth-1:0] q_moment1_part;
  logic [1:0][MomentRowWidth-1:0] q_moment1_row;
  logic [QWidth+Moment1Width-1:0] q_moment1;
  logic [2:0][1:0][PartWidth-1:0] q_square_a0_part;
  logic [SquareQWidth+LeftWidth-1:0] q_square_a0;
  (* keep *) logic [2:0][LeftWidth-1:0] a0_square;
  logic [WideWidth-3:0] partial_n;
  logic [BinWidth+MedianFracBits+7:0] median_fraction;
  logic [BinWidth+MedianFracBits+7-MedianFracBits:0] median_rounded;
  logic signed [MedianWidth-1:0] median_measured;

  always_ff @(posedge clk) begin
    if (measured_now[StepQ]) begin
      moment1   <= Moment1Width'({left_sum1, 1'b0} - (SumWidth1 + 1)'(a0));
      a0_square <= {3{a0}};
    end
    if (measured_now[StepSquareQ]) begin
      q_square <= q * q;
      for (int i = 0; i < 3; i++) begin
        logic [PartWidth-1:0] value;
        value = PartWidth'(q_moment[i]);
        for (int j = 0; j < 2; j++) begin
          q_moment1_part[i][j] <= ByteWidth'(moment1 >> (ByteWidth * i)) *
              value[ByteWidth*j+:ByteWidth];
        end
      end
      median_fraction <= (($bits(
          median_fraction
      ))'({median_bin, 10'b0}) + ($bits(
          median_fraction
      ))'(q)) << region_cfg.width_shift;
    end
    if (measured_now[StepProductQ]) begin
      for (int i = 0; i < 3; i++) begin
        logic [PartWidth-1:0] value;
        value = PartWidth'(a0_square[i]);
        for (int j = 0; j < 2; j++) begin
          q_square_a0_part[i][j] <= ByteWidth'(q_square >> (ByteWidth * i)) *
              value[ByteWidth*j+:ByteWidth];
        end
      end
      for (int j = 0; j < 2; j++) begin
        q_moment1_row[j] <= MomentRowWidth'({q_moment1_part[2][j], q_moment1_part[0][j]}) +
            (MomentRowWidth'(q_moment1_part[1][j]) << ByteWidth);
      end
      median_rounded <= ($bits(median_rounded))'((median_fraction + 25'd512) >> MedianFracBits);
    end
    if (measured_now[StepSumQ]) begin
      q_square_a0 <= ($bits(
          q_square_a0
      ))'({q_square_a0_part[2][0], q_square_a0_part[0][0]}) + (($bits(
          q_square_a0
      ))'(q_square_a0_part[1][0]) << ByteWidth) + (($bits(
          q_square_a0
      ))'({q_square_a0_part[2][1], q_square_a0_part[0][1]}) << ByteWidth) + (($bits(
          q_square_a0
      ))'(q_square_a0_part[1][1]) << PartWidth);
      q_moment1 <= ($bits(
          q_moment1
      ))'(q_moment1_row[0]) + (($bits(
          q_moment1
      ))'(q_moment1_row[1]) << ByteWidth);
      median_measured <= MedianWidth'(region_cfg.offset) + $signed(MedianWidth'(median_rounded));
      sum_difference <= left_sum2 - SumWidth2'(left_sum1);
    end
    if (measured_now[StepPartialN]) begin
      moment2   <= (SumWidth2 + 1)'({sum_difference, 3'b0} + (SumWidth2 + 3)'(a0));
      partial_n <= (WideWidth - 2)'({q_moment1, 10'b0}) + (WideWidth - 2)'(q_square_a0);
    end
    if (measured_now[StepN]) begin
      n_value <= WideWidth'({moment2, 20'b0}) + {partial_n, 2'b0};
    end
  end

  // floor test
  logic [FloorWidth-FloorSplit-1:0] n_high;
  logic high_less;
  logic high_equal;
  logic low_less;
  logic floored;

  assign n_high = (FloorWidth - FloorSplit)'(n_value >> FloorSplit);

  always_ff @(posedge clk) begin
    if (measured_now[StepCompare]) begin
      high_less <= n_high < floor_limit[FloorWidth-1:FloorSplit];
      high_equal <= n_high == floor_limit[FloorWidth-1:FloorSplit];
      low_less <= n_value[FloorSplit-1:0] < floor_limit[FloorSplit-1:0];
      n_lead <= lead_one(n_value);
    end
    if (measured_now[StepFloored]) begin
      floored <= !fallback && (a0 == '0 || high_less || (high_equal && low_less));
    end
  end

  // gain from P 2^E / D, with P normalized to a leading one in bit NormTop
  logic [LeadWidth-1:0] d_lead;
  logic [LeadWidth-1:0] p_lead;
  (* keep *) logic [NormBytes-1:0][RecipWidth-1:0] d_recip;
  (* keep *) logic [1:0][NormTop:0] p_norm;
  logic [1:0][NormBytes*ByteWidth-1:0] p_bytes;
  logic [4:0] e_value;
  logic [NormBytes-1:0][1:0][PartWidth-1:0] gain_part;
  logic [1:0][GainRowWidth-1:0] gain_row;
  logic [NormTop:0] gain_top;
  logic [ProductWidth-1:0] gain_product;
  logic signed [MedianWidth-1:0] median_final;
  logic fallback_final;
  logic floored_final;

  assign p_bytes[0] = (NormBytes * ByteWidth)'(p_norm[0]);
  assign p_bytes[1] = (NormBytes * ByteWidth)'(p_norm[1]);

  always_ff @(posedge clk) begin
    if (measured_now[StepSelect]) begin
      fallback_final <= fallback;
      floored_final  <= floored;
      if (fallback) begin
        d_lead <= fallback_lead;
        d_recip <= {NormBytes{fallback_recip}};
        p_lead <= chi_lead;
        p_norm <= {2{chi_norm}};
        e_value <= '0;
        median_final <= MedianWidth'(region_cfg.fallback_median);
      end else if (floored) begin
        d_lead <= floor_lead;
        d_recip <= {NormBytes{floor_recip}};
        p_lead <= chi_lead;
        p_norm <= {2{chi_norm}};
        e_value <= '0;
        median_final <= median_measured;
      end else begin
        d_lead <= n_lead;
        d_recip <= {NormBytes{rom_value}};
        p_lead <= measured_lead;
        p_norm <= {2{measured_norm}};
        e_value <= 5'd22 - {1'b0, region_cfg.width_shift, 1'b0};
        median_final <= median_measured;
      end
    end
    if (measured_now[StepGainPartial]) begin
      for (int i = 0; i < NormBytes; i++) begin
        for (int j = 0; j < 2; j++) begin
          gain_part[i][j] <= p_bytes[j][ByteWidth*i+:ByteWidth] *
              d_recip[i][ByteWidth*j+:ByteWidth];
        end
      end
    end
    if (measured_now[StepGainLow]) begin
      for (int j = 0; j < 2; j++) begin
        gain_row[j] <= GainRowWidth'({gain_part[2][j], gain_part[0][j]}) +
            (GainRowWidth'({gain_part[3][j], gain_part[1][j]}) << ByteWidth);
      end
      gain_top <= d_recip[0][RecipWidth-1] ? p_norm[0] : '0;
    end
    if (measured_now[StepGainSum]) begin
      gain_product <= ProductWidth'(gain_row[0]) + (ProductWidth'(gain_row[1]) << ByteWidth) +
          (ProductWidth'(gain_top) << PartWidth);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result <= '0;
    end else if (measured_now[StepResult]) begin
      logic top;
      top = gain_product[ProductWidth-1];
      result.median <= median_final;
      result.total <= scan_total;
      result.fallback <= fallback_final;
      result.floored <= floored_final;
      if (chi_scale == '0) begin
        result.gain_zero <= 1'b1;
        result.gain_sig  <= '0;
        result.gain_exp  <= '0;
      end else begin
        result.gain_zero <= 1'b0;
        result.gain_sig <= top ? gain_product[ProductWidth-1-:GainSigWidth]
            : gain_product[ProductWidth-2-:GainSigWidth];
        result.gain_exp <= signed'({2'b0, p_lead}) + signed'(8'(top)) - 8'sd17
            - signed'({2'b0, d_lead}) + signed'({3'b0, e_value});
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar s = StepSquare; s <= StepRecipFallback; s++) begin : g_config_check
    assert property (@(posedge clk) disable iff (!rst_n) config_now[s] == (step == StepWidth'(s)));
  end
  for (genvar s = StepIndex; s <= StepResult; s++) begin : g_measured_check
    assert property (@(posedge clk) disable iff (!rst_n) measured_now[s] == (step == StepWidth'(s)));
  end
  assert property (@(posedge clk) disable iff (!rst_n) at(
      step, StepWidth'(StepIndex)
  ) |-> left_count < HistCountWidth'(1 << LeftWidth));
  assert property (@(posedge clk) disable iff (!rst_n) at(
      step, StepWidth'(StepFraction)
  ) && !fallback |-> numerator[0] >= 1 && numerator[0] <= 2 * median_count);
  assert property (@(posedge clk) disable iff (!rst_n) at(
      step, StepWidth'(StepSelect)
  ) && !fallback && !floored |-> n_value != '0);
  assert property (@(posedge clk) disable iff (!rst_n) at(
      step, StepWidth'(StepResult)
  ) && chi_scale != '0 |-> gain_product[ProductWidth-1-:2] != 2'b00);
`endif

endmodule
