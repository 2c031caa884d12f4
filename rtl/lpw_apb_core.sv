module lpw_apb_core #(
    parameter type req_t = logic,
    parameter type rsp_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic presetn_async,

    input  logic req_phase,
    input  logic resync_req,
    input  req_t req,
    output logic ack_phase,
    output logic resync_ack,
    output rsp_t rsp,

    output logic reg_valid,
    output req_t reg_req,
    input  rsp_t reg_rsp
);

  typedef enum logic [1:0] {
    CoreFrozen = 2'd0,
    CoreAcked  = 2'd1,
    CoreReady  = 2'd2
  } core_state_e;

  logic apb_reset_n;
  logic apb_live;
  logic req_seen;
  logic resync_seen;
  logic ack_reset_n;

  core_state_e state;
  core_state_e state_next;
  logic take;
  logic adopt;

  // APB reset state, cleaned by two flops like the core reset on the other side
  lpw_reset_sync u_apb_reset_sync (
      .clk(clk),
      .arst_n(presetn_async),
      .rst_n(apb_reset_n)
  );

  lpw_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_apb_live_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(apb_reset_n),
      .q(apb_live)
  );

  // three stages, so the phase change that an APB reset causes always arrives
  // after the core has frozen on that reset
  lpw_sync #(
      .STAGES(3),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(req_phase),
      .q(req_seen)
  );

  lpw_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_resync_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(resync_req),
      .q(resync_seen)
  );

  // take and perform
  assign take = (state == CoreReady) && apb_live && !resync_seen && !reg_valid &&
      (req_seen != ack_phase);
  assign adopt = (state != CoreReady) && !reg_valid;

  always_comb begin
    state_next = state;
    if (!apb_live) begin
      state_next = CoreFrozen;
    end else begin
      unique case (state)
        CoreFrozen: begin
          if (resync_seen && !reg_valid) begin
            state_next = CoreAcked;
          end
        end
        CoreAcked: begin
          if (!resync_seen) begin
            state_next = CoreReady;
          end
        end
        CoreReady: begin
          if (resync_seen && !reg_valid) begin
            state_next = CoreAcked;
          end
        end
        default: state_next = CoreFrozen;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CoreFrozen;
      reg_valid <= 1'b0;
      ack_phase <= 1'b0;
    end else begin
      state <= state_next;
      reg_valid <= take;
      if (reg_valid) begin
        ack_phase <= !ack_phase;
      end else if (adopt) begin
        ack_phase <= req_seen;
      end
    end
  end

  // the acknowledge of a resynchronization also clears at once on an APB reset,
  // so the APB side never reads one left from before its own reset
  assign ack_reset_n = rst_n && apb_reset_n;

  always_ff @(posedge clk or negedge ack_reset_n) begin
    if (!ack_reset_n) begin
      resync_ack <= 1'b0;
    end else begin
      resync_ack <= (state_next == CoreAcked);
    end
  end

  // payload, stable on the APB side from before the request phase changed
  always_ff @(posedge clk) begin
    if (take) begin
      reg_req <= req;
    end
  end

  // response, held until the next access so it crosses with the phase
  always_ff @(posedge clk) begin
    if (reg_valid) begin
      rsp <= reg_rsp;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> $past(take));
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take);
  assert property (@(posedge clk) disable iff (!rst_n) resync_ack |-> state != CoreReady);
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !resync_ack);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      adopt
  ) |-> ack_phase == $past(
      req_seen
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      ack_phase
  ) |-> $past(
      reg_valid
  ) || $past(
      adopt
  ));
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> !$isunknown(reg_req));
`endif

endmodule
