module lpw_acc_add
  import lpw_pkg::*;
(
    input  logic clk,
    input  acc_t a,
    input  acc_t b,
    output acc_t sum
);

  localparam int unsigned SigWidth = AccManWidth + 1;
  localparam int unsigned ShiftLimit = SigWidth;

  logic a_zero;
  logic b_zero;
  logic a_larger;
  logic [ExpWidth-1:0] a_minus_b;
  logic [ExpWidth-1:0] b_minus_a;
  logic [ExpWidth-1:0] distance;
  logic [AccManWidth-1:0] small_man;
  logic [SigWidth-1:0] small_sig;
  logic small_present;

  logic result_zero;
  logic [ExpWidth-1:0] large_exp;
  logic [AccManWidth-1:0] large_man;
  logic [SigWidth-1:0] aligned_sig;

  logic [SigWidth:0] total;

  // align
  always_comb begin
    a_zero = a.exp == '0;
    b_zero = b.exp == '0;
    a_minus_b = a.exp - b.exp;
    b_minus_a = b.exp - a.exp;
    a_larger = b_zero || (!a_zero && a.exp >= b.exp);
    distance = a_larger ? a_minus_b : b_minus_a;
    small_man = a_larger ? b.man : a.man;
    small_present = !a_zero && !b_zero;
    small_sig = {1'b1, small_man};
  end

  always_ff @(posedge clk) begin
    result_zero <= a_zero && b_zero;
    large_exp   <= a_larger ? a.exp : b.exp;
    large_man   <= a_larger ? a.man : b.man;
    if (!small_present || distance >= ExpWidth'(ShiftLimit)) begin
      aligned_sig <= '0;
    end else begin
      aligned_sig <= small_sig >> distance;
    end
  end

  // add and renormalize by at most one bit
  assign total = {1'b0, 1'b1, large_man} + {1'b0, aligned_sig};

  always_ff @(posedge clk) begin
    if (result_zero) begin
      sum <= '0;
    end else if (total[SigWidth]) begin
      sum.exp <= large_exp + 1'b1;
      sum.man <= total[SigWidth-1:1];
    end else begin
      sum.exp <= large_exp;
      sum.man <= total[AccManWidth-1:0];
    end
  end

endmodule
