module lpw_pvf_apb_formal
  import lpw_pvf_control_pkg::*;
(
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

  // the released harness with the register types of the primary-vertex finder
  lpw_apb_formal #(
      .req_t(pvf_reg_req_t),
      .rsp_t(pvf_reg_rsp_t)
  ) u_harness (
      .pclk(pclk),
      .clk(clk),
      .presetn_async(presetn_async),
      .rst_n_async(rst_n_async),
      .next_psel(next_psel),
      .next_penable(next_penable),
      .next_pwrite(next_pwrite),
      .next_paddr(next_paddr),
      .next_pwdata(next_pwdata),
      .next_pstrb(next_pstrb),
      .reg_rdata(reg_rdata),
      .reg_error(reg_error)
  );

endmodule
