module lpw_log2
  import lpw_pkg::*;
(
    input  logic                         clk,
    input  acc_t                         sum,
    output logic signed [AlphaWidth-1:0] alpha
);

  localparam int unsigned LogFracBits = 16;
  localparam int unsigned RoundShift = LogFracBits - AlphaFracBits;
  localparam int unsigned WholeWidth = ExpWidth + 1;
  localparam int unsigned ShiftedWidth = WholeWidth + AlphaFracBits;
  // the unit constant with the half step of the final rounding folded in
  localparam int unsigned Offset = LogUnitConst + (1 << (RoundShift - 1));
  localparam logic [LogFracBits:0] OffsetFraction = (LogFracBits + 1)'(Offset % (1 << LogFracBits));
  localparam logic signed [WholeWidth-1:0] OffsetWhole =
      WholeWidth'(Offset / (1 << LogFracBits)) - WholeWidth'(ExpBias);
  localparam logic signed [ShiftedWidth-1:0] Upper = ShiftedWidth'(AlphaMax);
  localparam logic signed [ShiftedWidth-1:0] Lower = -ShiftedWidth'(AlphaMax);

  logic [LogTableBits-1:0] index;
  // the bits below the alpha fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LogFracBits:0] fraction_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sum_zero;
  logic signed [WholeWidth-1:0] exponent;
  logic fraction_carry;
  logic [AlphaFracBits-1:0] fraction;
  logic signed [WholeWidth-1:0] whole;
  logic signed [ShiftedWidth-1:0] shifted;

  // The table output takes the low part of the offset at once, and only its carry
  // reaches the exponent in the next stage, to keep the table and an add apart.
  assign index = sum.man[AccManWidth-1-:LogTableBits];
  assign fraction_sum = (LogFracBits + 1)'(lpw_tables_pkg::log9(index)) + OffsetFraction;

  always_ff @(posedge clk) begin
    sum_zero <= sum.exp == '0;
    exponent <= WholeWidth'(sum.exp);
    {fraction_carry, fraction} <= fraction_sum[LogFracBits:RoundShift];
  end

  // exponent, then round to q7.9 and limit
  assign whole   = exponent + OffsetWhole + WholeWidth'(fraction_carry);
  assign shifted = {whole, fraction};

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
