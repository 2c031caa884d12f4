module lpw_merge_lane
  import lpw_pkg::*;
#(
    localparam int unsigned Partials = 4
) (
    input  logic                         clk,
    input  acc_t        [  Partials-1:0] partials,
    output logic signed [AlphaWidth-1:0] alpha
);

  acc_t low_pair;
  acc_t high_pair;
  acc_t total;

  lpw_acc_add u_add_low (
      .clk(clk),
      .a(partials[0]),
      .b(partials[1]),
      .restart(1'b0),
      .sum(low_pair)
  );

  lpw_acc_add u_add_high (
      .clk(clk),
      .a(partials[2]),
      .b(partials[3]),
      .restart(1'b0),
      .sum(high_pair)
  );

  lpw_acc_add u_add_total (
      .clk(clk),
      .a(low_pair),
      .b(high_pair),
      .restart(1'b0),
      .sum(total)
  );

  lpw_log2 u_log2 (
      .clk  (clk),
      .sum  (total),
      .alpha(alpha)
  );

endmodule
