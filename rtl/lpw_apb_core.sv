module lpw_apb_core
  import lpw_control_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn_async,

    input  logic                 req_phase,
    input  logic                 resync_req,
    input  logic                 req_write,
    input  logic [AddrWidth-1:0] req_addr,
    input  logic [DataWidth-1:0] req_wdata,
    input  logic [StrbWidth-1:0] req_strb,
    output logic                 ack_phase,
    output logic                 resync_ack,
    output logic [DataWidth-1:0] rsp_rdata,
    output logic                 rsp_error,

    output logic                 reg_valid,
    output logic                 reg_write,
    output logic [AddrWidth-1:0] reg_addr,
    output logic [DataWidth-1:0] reg_wdata,
    output logic [StrbWidth-1:0] reg_strb,
    input  logic [DataWidth-1:0] reg_rdata,
    input  logic                 reg_error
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
      .WIDTH(1),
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
      .WIDTH(1),
      .STAGES(3),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(req_phase),
      .q(req_seen)
  );

  lpw_sync #(
      .WIDTH(1),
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
      reg_write <= req_write;
      reg_addr  <= req_addr;
      reg_wdata <= req_wdata;
      reg_strb  <= req_strb;
    end
  end

  // response, held until the next access so it crosses with the phase
  always_ff @(posedge clk) begin
    if (reg_valid) begin
      rsp_error <= reg_error;
      rsp_rdata <= (reg_error || reg_write) ? '0 : reg_rdata;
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
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> !$isunknown(reg_addr));
`endif

endmodule
