module lpw_acc_add
  import lpw_pkg::*;
  import lpw_acc_pkg::*;
(
    input  logic                      clk,
    input  acc_t                      a,
    input  acc_t                      b,
    input  acc_order_t                next_order,
    output logic                      empty,
    output logic       [ExpWidth-1:0] base_exp,
    output logic                      carry,
    output acc_t                      sum
);

  localparam int unsigned SigWidth = AccManWidth + 1;
  // the low part of the add comes before the register, the high part after it
  localparam int unsigned LowWidth = 11;
  localparam int unsigned HighWidth = SigWidth - LowWidth;

  acc_order_t order;
  // copies of the choice of the larger operand, for its significand, each half
  // of the smaller significand and the exponent, so that no flop steers them all
  (* keep *) logic [3:0] a_first;

  logic [SigWidth-1:0] large_sig;
  logic [SigWidth-1:0] small_sig;
  logic [SigWidth-1:0] aligned_sig;

  logic result_zero;
  logic [ExpWidth-1:0] large_exp;
  logic [HighWidth-1:0] large_high;
  logic [HighWidth-1:0] aligned_high;
  logic [LowWidth:0] low_sum;

  logic [HighWidth:0] high_sum;
  logic [SigWidth:0] total;

  // the order of the add, found a cycle ahead
  always_ff @(posedge clk) begin
    order   <= next_order;
    a_first <= {4{next_order.a_first}};
  end

  // alignment and the low part
  always_comb begin
    large_sig = a_first[0] ? {1'b1, a.man} : {1'b1, b.man};
    small_sig[LowWidth-1:0] = a_first[1] ? b.man[LowWidth-1:0] : a.man[LowWidth-1:0];
    small_sig[SigWidth-1:LowWidth] = a_first[2] ? {1'b1, b.man[AccManWidth-1:LowWidth]} :
        {1'b1, a.man[AccManWidth-1:LowWidth]};
    aligned_sig = order.clear ? '0 : small_sig >> order.distance;
  end

  always_ff @(posedge clk) begin
    result_zero <= order.empty;
    large_exp <= a_first[3] ? a.exp : b.exp;
    large_high <= large_sig[SigWidth-1:LowWidth];
    aligned_high <= aligned_sig[SigWidth-1:LowWidth];
    low_sum <= {1'b0, large_sig[LowWidth-1:0]} + {1'b0, aligned_sig[LowWidth-1:0]};
  end

  // high part, then renormalize by at most one bit
  assign high_sum = {1'b0, large_high} + {1'b0, aligned_high} + (HighWidth + 1)'(low_sum[LowWidth]);
  assign total = {high_sum, low_sum[LowWidth-1:0]};
  assign empty = result_zero;
  assign base_exp = large_exp;
  assign carry = total[SigWidth];

  always_ff @(posedge clk) begin
    if (result_zero) begin
      sum <= '0;
    end else if (carry) begin
      sum.exp <= large_exp + 1'b1;
      sum.man <= total[SigWidth-1:1];
    end else begin
      sum.exp <= large_exp;
      sum.man <= total[AccManWidth-1:0];
    end
  end

endmodule
