module lpw_apb_formal
  import lpw_control_pkg::*;
#(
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
  logic req_phase;
  logic resync_req;
  logic req_write;
  logic [AddrWidth-1:0] req_addr;
  logic [DataWidth-1:0] req_wdata;
  logic [StrbWidth-1:0] req_strb;
  logic ack_phase;
  logic resync_ack;
  logic [DataWidth-1:0] rsp_rdata;
  logic rsp_error;
  logic reg_valid;
  logic reg_write;
  logic [AddrWidth-1:0] reg_addr;
  logic [DataWidth-1:0] reg_wdata;
  logic [StrbWidth-1:0] reg_strb;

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
    paddr <= next_paddr;
    pwdata <= next_pwdata;
    pstrb <= next_pstrb;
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

  lpw_apb_port u_apb_port (
      .pclk(pclk),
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
      .req_phase(req_phase),
      .resync_req(resync_req),
      .req_write(req_write),
      .req_addr(req_addr),
      .req_wdata(req_wdata),
      .req_strb(req_strb),
      .ack_phase(ack_phase),
      .resync_ack(resync_ack),
      .rsp_rdata(rsp_rdata),
      .rsp_error(rsp_error)
  );

  lpw_apb_core u_apb_core (
      .clk(clk),
      .rst_n(rst_n),
      .presetn_async(presetn_async),
      .req_phase(req_phase),
      .resync_req(resync_req),
      .req_write(req_write),
      .req_addr(req_addr),
      .req_wdata(req_wdata),
      .req_strb(req_strb),
      .ack_phase(ack_phase),
      .resync_ack(resync_ack),
      .rsp_rdata(rsp_rdata),
      .rsp_error(rsp_error),
      .reg_valid(reg_valid),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_strb(reg_strb),
      .reg_rdata(reg_rdata),
      .reg_error(reg_error)
  );

  lpw_apb_props #(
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
      .issue(u_apb_port.issue),
      // the Yosys front end cannot name the port's enum here, 2 is PortIdle
      .port_idle(u_apb_port.state == 2'd2),
      .core_live(u_apb_port.core_live),
      .req_phase(req_phase),
      .ack_seen(u_apb_port.ack_seen),
      .reg_valid(reg_valid),
      .reg_write(reg_write),
      .reg_addr(reg_addr),
      .reg_wdata(reg_wdata),
      .reg_strb(reg_strb),
      .reg_rdata(reg_rdata),
      .reg_error(reg_error)
  );

endmodule
