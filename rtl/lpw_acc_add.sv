module lpw_acc_add
  import lpw_pkg::*;
(
    input  logic clk,
    input  acc_t a,
    input  acc_t b,
    input  logic restart,
    output acc_t sum
);

  localparam int unsigned SigWidth = AccManWidth + 1;
  localparam int unsigned ShiftLimit = SigWidth;
  localparam int unsigned DiffWidth = ExpWidth + 1;

  logic a_zero;
  logic b_zero;
  logic a_larger;
  logic b_larger;
  logic [DiffWidth-1:0] a_minus_b;
  logic [ExpWidth-1:0] b_minus_a;
  // kept apart so that each operand gets its own shifter, with no choice ahead of it
  (* keep *) logic [SigWidth-1:0] a_shifted;
  (* keep *) logic [SigWidth-1:0] b_shifted;

  logic result_zero;
  logic [ExpWidth-1:0] large_exp;
  logic [AccManWidth-1:0] large_man;
  logic [SigWidth-1:0] aligned_sig;

  logic [SigWidth:0] total;

  // both alignments in parallel with the compare
  always_comb begin
    a_zero = a.exp == '0;
    b_zero = b.exp == '0;
    a_minus_b = {1'b0, a.exp} - {1'b0, b.exp};
    b_minus_a = b.exp - a.exp;
    b_larger = a_minus_b[ExpWidth];
    a_larger = b_zero || (!a_zero && !b_larger);
    if (a_minus_b[ExpWidth-1:0] >= ExpWidth'(ShiftLimit)) begin
      b_shifted = '0;
    end else begin
      b_shifted = {1'b1, b.man} >> a_minus_b[ExpWidth-1:0];
    end
    if (b_minus_a >= ExpWidth'(ShiftLimit)) begin
      a_shifted = '0;
    end else begin
      a_shifted = {1'b1, a.man} >> b_minus_a;
    end
  end

  // a restart takes b as zero, so the result is a
  always_ff @(posedge clk) begin
    if (restart) begin
      result_zero <= a_zero;
      large_exp   <= a.exp;
      large_man   <= a.man;
      aligned_sig <= '0;
    end else begin
      result_zero <= a_zero && b_zero;
      large_exp   <= a_larger ? a.exp : b.exp;
      large_man   <= a_larger ? a.man : b.man;
      if (a_zero || b_zero) begin
        aligned_sig <= '0;
      end else begin
        aligned_sig <= b_larger ? a_shifted : b_shifted;
      end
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
