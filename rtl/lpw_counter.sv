module lpw_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_WIDTH = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic [STEP_WIDTH-1:0] step,
    output logic [     WIDTH-1:0] value
);

  logic [WIDTH:0] sum;

  assign sum = {1'b0, value} + (WIDTH + 1)'(step);

  // a clear wins over the step of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
    end else if (clear) begin
      value <= '0;
    end else if (sum[WIDTH]) begin
      value <= '1;
    end else begin
      value <= sum[WIDTH-1:0];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !clear && (value == '1) |=> value == '1);
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> value >= $past(value));
`endif

endmodule
