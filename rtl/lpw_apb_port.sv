module lpw_apb_port #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned STRB_WIDTH = DATA_WIDTH / 8,
    parameter type req_t = logic,
    parameter type rsp_t = logic
) (
    input logic pclk,
    input logic presetn_async,
    input logic rst_n_async,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [ADDR_WIDTH-1:0] paddr,
    input  logic [DATA_WIDTH-1:0] pwdata,
    input  logic [STRB_WIDTH-1:0] pstrb,
    output logic [DATA_WIDTH-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic req_phase,
    output logic resync_req,
    output req_t req,
    input  logic ack_phase,
    input  logic resync_ack,
    input  rsp_t rsp
);

  typedef enum logic [1:0] {
    PortSyncUp = 2'd0,
    PortSyncDown = 2'd1,
    PortIdle = 2'd2,
    PortWait = 2'd3
  } port_state_e;

  logic preset_n;
  logic core_reset_n;
  logic core_live;
  logic ack_seen;
  logic resync_ack_seen;

  port_state_e state;
  port_state_e state_next;
  logic setup;
  logic access;
  logic issue;
  logic answer_core;
  logic answer_refuse;
  logic refused;
  logic answered;
  logic answer_error;
  logic [DATA_WIDTH-1:0] answer_rdata;

  // resets and core state
  lpw_reset_sync u_preset_sync (
      .clk(pclk),
      .arst_n(presetn_async),
      .rst_n(preset_n)
  );

  // An APB reset also asserts the core reset state, so that one state clears
  // the core's answer for both resets. The core live bit is unaffected,
  // because the APB reset clears it as well.
  lpw_reset_sync u_core_reset_sync (
      .clk(pclk),
      .arst_n(presetn_async && rst_n_async),
      .rst_n(core_reset_n)
  );

  // the core reset state asserts asynchronously, so two more flops give every
  // pclk decision one clean value
  lpw_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_core_live_sync (
      .clk(pclk),
      .rst_n(preset_n),
      .d(core_reset_n),
      .q(core_live)
  );

  // three stages, so a core reset is always seen no later than the
  // acknowledge change that the reset causes
  lpw_sync #(
      .STAGES(3),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk(pclk),
      .rst_n(preset_n),
      .d(ack_phase),
      .q(ack_seen)
  );

  lpw_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_resync_ack_sync (
      .clk(pclk),
      .rst_n(preset_n),
      .d(resync_ack),
      .q(resync_ack_seen)
  );

  // transfer phases
  assign setup = psel && !penable;
  assign access = psel && penable;
  assign issue = (state == PortIdle) && core_live && setup && !pready;
  assign answer_core = (state == PortWait) && core_live && (ack_seen == req_phase);
  assign answer_refuse = ((state == PortWait) && !core_live) ||
      ((state != PortWait) && psel && !issue);

  always_comb begin
    state_next = state;
    unique case (state)
      PortSyncUp: begin
        if (core_live && resync_ack_seen) begin
          state_next = PortSyncDown;
        end
      end
      PortSyncDown: begin
        if (!core_live) begin
          state_next = PortSyncUp;
        end else if (!resync_ack_seen) begin
          state_next = PortIdle;
        end
      end
      PortIdle: begin
        if (!core_live) begin
          state_next = PortSyncUp;
        end else if (issue) begin
          state_next = PortWait;
        end
      end
      PortWait: begin
        if (!core_live) begin
          state_next = PortSyncUp;
        end else if (answer_core) begin
          state_next = PortIdle;
        end
      end
      default: state_next = PortSyncUp;
    endcase
  end

  always_ff @(posedge pclk or negedge preset_n) begin
    if (!preset_n) begin
      state <= PortSyncUp;
      resync_req <= 1'b1;
      req_phase <= 1'b0;
    end else begin
      state <= state_next;
      resync_req <= (state_next == PortSyncUp);
      if (issue) begin
        req_phase <= !req_phase;
      end
    end
  end

  // request payload, kept through an APB reset so the core never sees it change
  // while a request is crossing
  always_ff @(posedge pclk) begin
    if (issue) begin
      req.write <= pwrite;
      req.addr  <= paddr;
      req.wdata <= pwdata;
      req.strb  <= pstrb;
    end
  end

  // refusals, answered whatever the core does
  always_ff @(posedge pclk or negedge preset_n) begin
    if (!preset_n) begin
      refused <= 1'b0;
    end else if (pready) begin
      refused <= 1'b0;
    end else if (answer_refuse) begin
      refused <= 1'b1;
    end
  end

  // The core's answer is cleared at once by a core reset, because the reset
  // returns every register it could have changed. An access that the reset
  // meets before its completing edge is then refused on a later edge instead.
  always_ff @(posedge pclk or negedge core_reset_n) begin
    if (!core_reset_n) begin
      answered <= 1'b0;
      answer_error <= 1'b0;
      answer_rdata <= '0;
    end else if (pready) begin
      answered <= 1'b0;
      answer_error <= 1'b0;
      answer_rdata <= '0;
    end else if (answer_core) begin
      answered <= 1'b1;
      answer_error <= rsp.error;
      answer_rdata <= (rsp.error || req.write) ? '0 : rsp.rdata;
    end
  end

  // read data only on a read that was not refused
  assign pready  = refused || answered;
  assign pslverr = refused || answer_error;
  assign prdata  = answer_rdata;

`ifndef SYNTHESIS
  // slave rules
  assert property (@(posedge pclk) disable iff (!preset_n) pready |-> access);
  assert property (@(posedge pclk) disable iff (!preset_n) pslverr |-> pready);
  assert property (@(posedge pclk) disable iff (!preset_n) (prdata != '0) |-> pready && !pwrite);

  // master rules
  assert property (@(posedge pclk) disable iff (!preset_n) setup |=> access);
  assert property (@(posedge pclk) disable iff (!preset_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  assert property (@(posedge pclk) disable iff (!preset_n) penable |-> psel);

  // handshake
  assert property (@(posedge pclk) disable iff (!preset_n) $changed(
      req_phase
  ) |-> $past(
      state
  ) == PortIdle);
  assert property (@(posedge pclk) disable iff (!preset_n)
      (state == PortWait) |-> (req_phase != ack_seen) || answer_core || !core_live);
  assert property (@(posedge pclk) disable iff (!preset_n)
      (state == PortIdle) && core_live |-> req_phase == ack_seen);
  assert property (@(posedge pclk) disable iff (!preset_n) issue |-> !resync_req);
  assert property (@(posedge pclk) disable iff (!preset_n) !(refused && answered));
  assert property (@(posedge pclk) disable iff (!preset_n) (state == PortWait) && $past(
      state == PortWait
  ) |-> $stable(
      req
  ));
`endif

endmodule
