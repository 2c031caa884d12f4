module lpw_merge_lane
  import lpw_pkg::*;
  import lpw_acc_pkg::*;
#(
    localparam int unsigned Partials = 4
) (
    input  logic                         clk,
    input  acc_t        [  Partials-1:0] partials,
    input  acc_order_t  [Partials/2-1:0] next_pair_orders,
    output logic signed [AlphaWidth-1:0] alpha
);

  acc_t low_pair;
  acc_t high_pair;
  acc_t total;
  logic [1:0] pair_empty;
  logic [1:0][ExpWidth-1:0] pair_base_exp;
  logic [1:0] pair_carry;
  // kept, so that all four are ready when the carries come and only pick one
  (* keep *) acc_order_t [1:0][1:0] order_by_carry;
  acc_order_t next_total_order;
  // the final add feeds no later add, so its order outputs are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic total_empty;
  logic [ExpWidth-1:0] total_base_exp;
  logic total_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  lpw_acc_add u_add_low (
      .clk(clk),
      .a(partials[0]),
      .b(partials[1]),
      .next_order(next_pair_orders[0]),
      .empty(pair_empty[0]),
      .base_exp(pair_base_exp[0]),
      .carry(pair_carry[0]),
      .sum(low_pair)
  );

  lpw_acc_add u_add_high (
      .clk(clk),
      .a(partials[2]),
      .b(partials[3]),
      .next_order(next_pair_orders[1]),
      .empty(pair_empty[1]),
      .base_exp(pair_base_exp[1]),
      .carry(pair_carry[1]),
      .sum(high_pair)
  );

  // order of the final add, for each renormalization of the two pair sums
  for (genvar low_carry = 0; low_carry < 2; low_carry++) begin : g_low
    for (genvar high_carry = 0; high_carry < 2; high_carry++) begin : g_high
      assign order_by_carry[low_carry][high_carry] = acc_order(
          pair_base_exp[0],
          1'(low_carry),
          pair_base_exp[1],
          1'(high_carry),
          pair_empty[0] || (low_carry == 1 && pair_base_exp[0] == '1),
          pair_empty[1] || (high_carry == 1 && pair_base_exp[1] == '1),
          1'b0
      );
    end
  end

  always_comb begin
    if (pair_carry[0]) begin
      next_total_order = pair_carry[1] ? order_by_carry[1][1] : order_by_carry[1][0];
    end else begin
      next_total_order = pair_carry[1] ? order_by_carry[0][1] : order_by_carry[0][0];
    end
  end

  lpw_acc_add u_add_total (
      .clk(clk),
      .a(low_pair),
      .b(high_pair),
      .next_order(next_total_order),
      .empty(total_empty),
      .base_exp(total_base_exp),
      .carry(total_carry),
      .sum(total)
  );

  lpw_log2 u_log2 (
      .clk  (clk),
      .sum  (total),
      .alpha(alpha)
  );

endmodule
