package lpw_acc_pkg;

  import lpw_pkg::*;

  // exponent distance of an accumulator add, limited so that 31 aligns to zero
  localparam int unsigned DistanceWidth = 5;
  localparam int unsigned DistanceLimit = (1 << DistanceWidth) - 1;

  // how an add of a and b is aligned, found a cycle before the add
  typedef struct packed {
    logic a_first;
    logic clear;
    logic empty;
    logic [DistanceWidth-1:0] distance;
  } acc_order_t;

  // The larger operand comes first, a on a tie. An exponent is compared with its
  // renormalization carry added, in nine bits, so that one taken to 256 is still
  // the larger. The smaller operand is dropped when either is zero or b
  // restarts, and the sum is empty when nothing is left.
  function automatic acc_order_t acc_order(
      input logic [ExpWidth-1:0] a_exp, input logic a_carry, input logic [ExpWidth-1:0] b_exp,
      input logic b_carry, input logic a_zero, input logic b_zero, input logic restart);
    logic [ExpWidth+1:0] a_minus_b;
    logic [ExpWidth+1:0] b_minus_a;
    acc_order_t order;
    a_minus_b = (ExpWidth + 2)'(a_exp) + (ExpWidth + 2)'(a_carry) - (ExpWidth + 2)'(b_exp)
        - (ExpWidth + 2)'(b_carry);
    b_minus_a = (ExpWidth + 2)'(b_exp) + (ExpWidth + 2)'(b_carry) - (ExpWidth + 2)'(a_exp)
        - (ExpWidth + 2)'(a_carry);
    order.a_first = restart || b_zero || (!a_zero && !a_minus_b[ExpWidth+1]);
    order.clear = restart || a_zero || b_zero;
    order.empty = restart ? a_zero : a_zero && b_zero;
    if (!a_minus_b[ExpWidth+1]) begin
      order.distance = a_minus_b >= (ExpWidth + 2)'(DistanceLimit) ? DistanceWidth'(DistanceLimit) :
          DistanceWidth'(a_minus_b);
    end else begin
      order.distance = b_minus_a >= (ExpWidth + 2)'(DistanceLimit) ? DistanceWidth'(DistanceLimit) :
          DistanceWidth'(b_minus_a);
    end
    return order;
  endfunction

endpackage
