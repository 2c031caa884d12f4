module lpw_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_WIDTH = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  snapshot,
    input  logic [STEP_WIDTH-1:0] step,
    output logic [     WIDTH-1:0] value,
    output logic [     WIDTH-1:0] snapshot_value
);

  // A clear restarts from the step of its own edge, so that a clear and a
  // snapshot in one write neither lose nor repeat that step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
    end else if (clear) begin
      value <= WIDTH'(step);
    end else begin
      value <= value + WIDTH'(step);
    end
  end

  // the copy is taken from before this edge's step or clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_value <= '0;
    end else if (snapshot) begin
      snapshot_value <= value;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (STEP_WIDTH <= WIDTH)
    else $fatal(1, "lpw_counter: STEP_WIDTH must not exceed WIDTH");
  end

  assert property (@(posedge clk) disable iff (!rst_n) clear |=> value == WIDTH'($past(step)));
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> value == $past(
      value + WIDTH'(step)
  ));
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> snapshot_value == $past(value));
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot |=> $stable(snapshot_value));
`endif

endmodule
