module lpw_ingest_props
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    input logic s_axis_tready,

    input logic                event_start,
    input logic [SeqWidth-1:0] event_seq,

    input logic [1:0][CountWidth-1:0] meta_charged,
    input logic [1:0][CountWidth-1:0] meta_neutral
);

  localparam int unsigned AgeWidth = 7;

  logic [AgeWidth-1:0] since_start;
  logic settled;
  logic [SeqWidth-1:0] expected_seq;

  // A flop behind the synchronized reset can keep a random start value until the
  // first clock edge in reset, so no check samples that edge.
`ifdef FORMAL
  initial settled = 1'b0;
  always_ff @(posedge clk) settled <= 1'b1;
`else
  initial begin
    settled = 1'b0;
    @(posedge clk);
    @(negedge clk);
    settled = 1'b1;
  end
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start  <= '1;
      expected_seq <= '0;
    end else if (event_start) begin
      since_start  <= AgeWidth'(1);
      expected_seq <= event_seq + 1'b1;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    // no port accepts a beat while in reset
    if (settled && !rst_n) assert (!s_axis_tready);

    if (rst_n) begin
      // first beats at least one slot apart
      if (event_start) assert (since_start >= AgeWidth'(SlotCycles));

      // sequence numbers in order from zero
      if (event_start) assert (event_seq == expected_seq && s_axis_tvalid && s_axis_tready);

      // slot counts within the lanes
      assert (meta_charged[0] <= CountWidth'(LANES) && meta_charged[1] <= CountWidth'(LANES));
      assert (meta_neutral[0] <= CountWidth'(LANES) && meta_neutral[1] <= CountWidth'(LANES));
    end
  end
`else
  assert property (@(posedge clk) disable iff (!settled) !rst_n |-> !s_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n)
      event_start |-> since_start >= AgeWidth'(SlotCycles));
  assert property (@(posedge clk) disable iff (!rst_n)
      event_start |-> event_seq == expected_seq && s_axis_tvalid && s_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_charged[0] <= CountWidth'(LANES) && meta_charged[1] <= CountWidth'(LANES));
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_neutral[0] <= CountWidth'(LANES) && meta_neutral[1] <= CountWidth'(LANES));
`endif

endmodule
