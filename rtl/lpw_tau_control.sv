module lpw_tau_control
  import lpw_tau_pkg::*;
  import lpw_tau_control_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_n_async,
    input logic pclk,
    input logic presetn_async,

    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [AddrWidth-1:0] paddr,
    input  logic [DataWidth-1:0] pwdata,
    input  logic [StrbWidth-1:0] pstrb,
    input  logic [          2:0] pprot,
    output logic [DataWidth-1:0] prdata,
    output logic                 pready,
    output logic                 pslverr,

    input logic                event_start,
    input logic [SeqWidth-1:0] event_seq,

    input discard_count_t discard_count,

    input logic        retire_valid,
    input tau_retire_t retire,

    output tau_cfg_t cfg_next
);

  // register access
  logic reg_valid;
  tau_reg_req_t reg_req;
  tau_reg_rsp_t reg_rsp;

  // counters
  logic counter_clear;
  logic counter_snapshot;
  logic [CounterSlots-1:0][CountValueWidth-1:0] counter_value;

  // protection type has no meaning here
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  lpw_apb_bridge #(
      .ADDR_WIDTH(AddrWidth),
      .DATA_WIDTH(DataWidth),
      .STRB_WIDTH(StrbWidth),
      .req_t(tau_reg_req_t),
      .rsp_t(tau_reg_rsp_t)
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

  lpw_tau_regfile #(
      .req_t(tau_reg_req_t),
      .rsp_t(tau_reg_rsp_t)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .reg_valid(reg_valid),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .event_start(event_start),
      .event_seq(event_seq),
      .cfg_next(cfg_next),
      .counter_value(counter_value),
      .counter_clear(counter_clear),
      .counter_snapshot(counter_snapshot)
  );

  lpw_tau_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .snapshot(counter_snapshot),
      .discard_count(discard_count),
      .retire_valid(retire_valid),
      .retire(retire),
      .snapshot_value(counter_value)
  );

`ifndef SYNTHESIS
  // configuration an event takes, and the APB answer
  assert property (@(posedge clk) disable iff (!rst_n) event_start |-> !$isunknown(cfg_next));
  assert property (@(posedge pclk) disable iff (!presetn_async) pready |-> !$isunknown(
      {pslverr, prdata}
  ));
`endif

endmodule
