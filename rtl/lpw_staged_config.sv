module lpw_staged_config #(
    parameter type cfg_t = logic,
    parameter cfg_t DEFAULT = '0,
    parameter int unsigned SEQ_WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic stage_write,
    input cfg_t stage_value,
    input logic apply_request,

    input logic                 event_start,
    input logic [SEQ_WIDTH-1:0] event_seq,

    output cfg_t                 staged,
    output cfg_t                 active,
    output logic                 apply_pending,
    output logic [SEQ_WIDTH-1:0] apply_seq,
    output logic                 apply_seen,
    output cfg_t                 cfg_next
);

  logic apply_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged <= DEFAULT;
    end else if (stage_write) begin
      staged <= stage_value;
    end
  end

  // An apply performed in the cycle of a first beat waits for the following
  // event, because the pending flag is still clear in that cycle.
  assign apply_take = event_start && apply_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= DEFAULT;
      apply_pending <= 1'b0;
      apply_seq <= '0;
      apply_seen <= 1'b0;
    end else if (apply_take) begin
      active <= staged;
      apply_pending <= 1'b0;
      apply_seq <= event_seq;
      apply_seen <= 1'b1;
    end else if (apply_request) begin
      apply_pending <= 1'b1;
    end
  end

  // the configuration that an event starting in this cycle takes
  assign cfg_next = apply_pending ? staged : active;

`ifndef SYNTHESIS
  // the register file refuses a staged write or a second apply while one is pending
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> !apply_pending);
  assert property (@(posedge clk) disable iff (!rst_n) apply_request |-> !apply_pending);

  // staged copy
  assert property (@(posedge clk) disable iff (!rst_n) !stage_write |=> $stable(staged));

  // active copy and apply
  assert property (@(posedge clk) disable iff (!rst_n) !apply_take |=> $stable(active));
  assert property (@(posedge clk) disable iff (!rst_n) apply_take |=> active == $past(staged));
  assert property (@(posedge clk) disable iff (!rst_n) apply_take |=> !apply_pending && apply_seen);
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      apply_pending
  ) |-> $past(
      apply_request
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_next));
`endif

endmodule
