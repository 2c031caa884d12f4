module lpw_counter_bank #(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned STEP_WIDTH = 8,
    parameter logic [SLOTS-1:0] PRESENT = '1,
    parameter int unsigned SNAPSHOT_SEQ_SLOT = 6,
    parameter int unsigned SNAPSHOT_SEQ_WIDTH = 16,
    parameter bit LATE_CONTROL = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic snapshot,

    input logic [SLOTS-1:0][STEP_WIDTH-1:0] step_next,

    output logic [SLOTS-1:0][WIDTH-1:0] value,
    output logic [SLOTS-1:0][WIDTH-1:0] snapshot_value
);

  logic [SLOTS-1:0][STEP_WIDTH-1:0] step;
  logic counter_clear;
  logic counter_snapshot;
  logic [SNAPSHOT_SEQ_WIDTH-1:0] snapshot_seq;

  // registered, so that the sum that forms a step never chains into a counter's add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= step_next;
    end
  end

  // With LATE_CONTROL the clear and the snapshot are registered with the step, so
  // that every counter register holds what it would hold without the stage.
  // Without it they act one edge ahead of the step of their own cycle.
  if (LATE_CONTROL) begin : g_late_control
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_clear <= 1'b0;
        counter_snapshot <= 1'b0;
      end else begin
        counter_clear <= clear;
        counter_snapshot <= snapshot;
      end
    end
  end else begin : g_direct_control
    assign counter_clear = clear;
    assign counter_snapshot = snapshot;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (PRESENT[slot]) begin : g_counter
      lpw_counter #(
          .WIDTH(WIDTH),
          .STEP_WIDTH(STEP_WIDTH)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .clear(counter_clear),
          .snapshot(counter_snapshot),
          .step(step[slot]),
          .value(value[slot]),
          .snapshot_value(snapshot_value[slot])
      );
    end else if (slot == SNAPSHOT_SEQ_SLOT) begin : g_snapshot_seq
      logic unused_step;
      assign unused_step = ^step[slot];
      assign value[slot] = '0;
      assign snapshot_value[slot] = WIDTH'(snapshot_seq);
    end else begin : g_empty
      logic unused_step;
      assign unused_step = ^step[slot];
      assign value[slot] = '0;
      assign snapshot_value[slot] = '0;
    end
  end

  // snapshot number, so that software can tell whether a snapshot write was performed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_seq <= '0;
    end else if (counter_snapshot) begin
      snapshot_seq <= snapshot_seq + 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (SNAPSHOT_SEQ_SLOT < SLOTS && !PRESENT[SNAPSHOT_SEQ_SLOT] && SNAPSHOT_SEQ_WIDTH <= WIDTH)
    else $fatal(1, "lpw_counter_bank: SNAPSHOT_SEQ_SLOT must be a free slot of the bank");
  end

  // snapshot number and one-edge snapshot
  assert property (@(posedge clk) disable iff (!rst_n) counter_snapshot |=> snapshot_seq == $past(
      snapshot_seq + 1'b1
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !counter_snapshot |=> $stable(snapshot_seq));
  assert property (@(posedge clk) disable iff (!rst_n) !counter_snapshot |=> $stable(
      snapshot_value
  ));
  if (LATE_CONTROL) begin : g_late_check
    assert property (@(posedge clk) disable iff (!rst_n)
        snapshot |=> counter_snapshot ##1 !counter_snapshot);
  end
`endif

endmodule
