module lpw_apb_bridge #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned STRB_WIDTH = DATA_WIDTH / 8,
    parameter type req_t = logic,
    parameter type rsp_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic rst_n_async,
    input logic pclk,
    input logic presetn_async,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [ADDR_WIDTH-1:0] paddr,
    input  logic [DATA_WIDTH-1:0] pwdata,
    input  logic [STRB_WIDTH-1:0] pstrb,
    output logic [DATA_WIDTH-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic reg_valid,
    output req_t reg_req,
    input  rsp_t reg_rsp
);

  // crossing
  logic req_phase;
  logic resync_req;
  req_t req;
  logic ack_phase;
  logic resync_ack;
  rsp_t rsp;

  lpw_apb_port #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .STRB_WIDTH(STRB_WIDTH),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_apb_port (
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
      .req(req),
      .ack_phase(ack_phase),
      .resync_ack(resync_ack),
      .rsp(rsp)
  );

  lpw_apb_core #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_apb_core (
      .clk(clk),
      .rst_n(rst_n),
      .presetn_async(presetn_async),
      .req_phase(req_phase),
      .resync_req(resync_req),
      .req(req),
      .ack_phase(ack_phase),
      .resync_ack(resync_ack),
      .rsp(rsp),
      .reg_valid(reg_valid),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp)
  );

endmodule
