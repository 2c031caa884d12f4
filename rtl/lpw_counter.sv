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

  localparam int unsigned HighWidth = WIDTH - STEP_WIDTH;
  localparam logic [HighWidth-1:0] HighOnes = '1;

  logic [STEP_WIDTH:0] low_sum;
  logic [HighWidth-1:0] high_sum;
  logic high_full;
  logic saturate;

  // the sum can only pass the top while the bits above the step are all ones,
  // so that is kept in a flag and the wide carry is never waited for
  assign low_sum  = {1'b0, value[STEP_WIDTH-1:0]} + (STEP_WIDTH + 1)'(step);
  assign high_sum = value[WIDTH-1:STEP_WIDTH] + HighWidth'(low_sum[STEP_WIDTH]);
  assign saturate = high_full && low_sum[STEP_WIDTH];

  // a clear wins over the step of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
    end else if (clear) begin
      value <= '0;
    end else if (saturate) begin
      value <= '1;
    end else begin
      value <= {high_sum, low_sum[STEP_WIDTH-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_full <= 1'b0;
    end else if (clear) begin
      high_full <= 1'b0;
    end else if (low_sum[STEP_WIDTH]) begin
      high_full <= saturate || value[WIDTH-1:STEP_WIDTH] == HighOnes - 1'b1;
    end else begin
      high_full <= value[WIDTH-1:STEP_WIDTH] == HighOnes;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !clear && (value == '1) |=> value == '1);
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> value >= $past(value));
`endif

endmodule
