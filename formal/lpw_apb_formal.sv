module lpw_apb_formal
  import lpw_control_pkg::*;
#(
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t,
    parameter int unsigned WAIT_BOUND = 16,
    parameter int unsigned RECOVERY_CYCLES = 16
) (
    input logic pclk,
    input logic clk,
    input logic presetn_async,
    input logic rst_n_async,

    input logic                 next_psel,
    input logic                 next_penable,
    input logic                 next_pwrite,
    input logic [AddrWidth-1:0] next_paddr,
    input logic [DataWidth-1:0] next_pwdata,
    input logic [StrbWidth-1:0] next_pstrb,

    input logic [DataWidth-1:0] reg_rdata,
    input logic                 reg_error
);

  // solver steps, clock edges and the first step
  logic started;
  logic pclk_last;
  logic clk_last;
  logic clk_seen;
  logic clk_seen_next;
  logic pclk_rise;
  logic clk_rise;

  // APB master
  logic psel;
  logic penable;
  logic pwrite;
  logic [AddrWidth-1:0] paddr;
  logic [DataWidth-1:0] pwdata;
  logic [StrbWidth-1:0] pstrb;
  logic [DataWidth-1:0] prdata;
  logic pready;
  logic pslverr;

  // bridge
  logic rst_n;
  logic reg_valid;
  req_t reg_req;
  rsp_t reg_rsp;

  lpw_formal_step u_started (
      .d(1'b1),
      .q(started)
  );

  lpw_formal_step u_pclk_last (
      .d(pclk),
      .q(pclk_last)
  );

  lpw_formal_step u_clk_last (
      .d(clk),
      .q(clk_last)
  );

  lpw_formal_step u_clk_seen (
      .d(clk_seen_next),
      .q(clk_seen)
  );

  assign pclk_rise = pclk && !pclk_last;
  assign clk_rise = clk && !clk_last;
  assign clk_seen_next = !pclk_rise && (clk_seen || clk_rise);

  // both resets in the first step, and clk at least as fast as pclk
  always @* begin
    if (!started) assume (!presetn_async && !rst_n_async);
    if (pclk_rise) assume (clk_seen || clk_rise);
  end

  // APB master, reset with presetn
  always_ff @(posedge pclk or negedge presetn_async) begin
    if (!presetn_async) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end else begin
      psel <= next_psel;
      penable <= next_penable;
    end
  end

  always_ff @(posedge pclk) begin
    pwrite <= next_pwrite;
    paddr  <= next_paddr;
    pwdata <= next_pwdata;
    pstrb  <= next_pstrb;
  end

  always @* begin
    if (next_penable) assume (next_psel);
    if (!psel || (penable && pready)) assume (!next_penable);
    if (psel && (!penable || !pready)) begin
      assume (next_psel && next_penable && next_pwrite == pwrite && next_paddr == paddr &&
              next_pwdata == pwdata && next_pstrb == pstrb);
    end
  end

  lpw_reset_sync u_core_reset (
      .clk(clk),
      .arst_n(rst_n_async),
      .rst_n(rst_n)
  );

  // the register file is free read data and a free error flag
  assign reg_rsp.rdata = reg_rdata;
  assign reg_rsp.error = reg_error;

  lpw_apb_bridge #(
      .ADDR_WIDTH(AddrWidth),
      .DATA_WIDTH(DataWidth),
      .STRB_WIDTH(StrbWidth),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_bridge (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_async(rst_n_async),
      .pclk(pclk),
      .presetn_async(presetn_async),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .reg_valid(reg_valid),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

  lpw_apb_props #(
      .ADDR_WIDTH(AddrWidth),
      .DATA_WIDTH(DataWidth),
      .STRB_WIDTH(StrbWidth),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .WAIT_BOUND(WAIT_BOUND),
      .RECOVERY_CYCLES(RECOVERY_CYCLES)
  ) u_props (
      .pclk(pclk),
      .clk(clk),
      .presetn_async(presetn_async),
      .rst_n_async(rst_n_async),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .issue(u_bridge.u_apb_port.issue),
      // the Yosys front end cannot name the port's enum here, 2 is PortIdle
      .port_idle(u_bridge.u_apb_port.state == 2'd2),
      .core_live(u_bridge.u_apb_port.core_live),
      .req_phase(u_bridge.req_phase),
      .ack_seen(u_bridge.u_apb_port.ack_seen),
      .reg_valid(reg_valid),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

endmodule
