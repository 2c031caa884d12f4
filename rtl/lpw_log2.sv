module lpw_log2
  import lpw_pkg::*;
(
    input  logic                         clk,
    input  acc_t                         sum,
    output logic signed [AlphaWidth-1:0] alpha
);

  localparam int unsigned LogFracBits = 16;
  localparam int unsigned ScaledWidth = ExpWidth + LogFracBits + 1;
  localparam int unsigned RoundShift = LogFracBits - AlphaFracBits;
  localparam int unsigned ShiftedWidth = ScaledWidth - RoundShift;
  // the unit constant with the half step of the final rounding folded in
  localparam logic signed [ScaledWidth-1:0] Offset =
      ScaledWidth'(LogUnitConst + (1 << (RoundShift - 1)));
  localparam logic signed [ShiftedWidth-1:0] Upper = ShiftedWidth'(AlphaMax);
  localparam logic signed [ShiftedWidth-1:0] Lower = -ShiftedWidth'(AlphaMax);

  logic [ExpWidth-1:0] unbiased;
  logic [LogFracBits-1:0] fraction;
  logic signed [ScaledWidth-1:0] scaled;
  logic sum_zero;
  logic signed [ShiftedWidth-1:0] shifted;

  // exponent and mantissa table
  always_comb begin
    unbiased = sum.exp - ExpWidth'(ExpBias);
    fraction = lpw_tables_pkg::log9(sum.man[AccManWidth-1-:LogTableBits]);
  end

  always_ff @(posedge clk) begin
    sum_zero <= sum.exp == '0;
    scaled   <= $signed({unbiased[ExpWidth-1], unbiased, fraction}) + Offset;
  end

  // round to q7.9 and limit
  assign shifted = ShiftedWidth'(scaled >>> RoundShift);

  always_ff @(posedge clk) begin
    if (sum_zero) begin
      alpha <= AlphaSentinel;
    end else if (shifted > Upper) begin
      alpha <= AlphaMax;
    end else if (shifted < Lower) begin
      alpha <= AlphaMin;
    end else begin
      alpha <= AlphaWidth'(shifted);
    end
  end

endmodule
