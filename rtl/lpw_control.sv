module lpw_control
  import lpw_pkg::*;
  import lpw_control_pkg::*;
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

    input logic                         stats_valid,
    input logic          [SeqWidth-1:0] stats_seq,
    input region_stats_t [ Regions-1:0] stats,

    input ingest_count_t ingest_count,
    input logic          retire_valid,
    input retire_t       retire,

    output cfg_t                                                 cfg_next,
    output logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] cdf_table
);

  // register access
  logic reg_valid;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  // tables and counters
  logic cdf_write;
  logic cdf_write_bank;
  logic [CdfIndexWidth-1:0] cdf_write_index;
  logic [WeightWidth-1:0] cdf_write_data;
  logic [CdfBanks-1:0] cdf_valid;
  logic [CdfBanks-1:0] cdf_in_flight;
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
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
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

  lpw_regfile #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .reg_valid(reg_valid),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .event_start(event_start),
      .event_seq(event_seq),
      .stats_valid(stats_valid),
      .stats_seq(stats_seq),
      .stats(stats),
      .cfg_next(cfg_next),
      .cdf_table(cdf_table),
      .cdf_valid(cdf_valid),
      .cdf_in_flight(cdf_in_flight),
      .cdf_write(cdf_write),
      .cdf_write_bank(cdf_write_bank),
      .cdf_write_index(cdf_write_index),
      .cdf_write_data(cdf_write_data),
      .counter_value(counter_value),
      .counter_clear(counter_clear),
      .counter_snapshot(counter_snapshot)
  );

  lpw_cdf_banks u_cdf_banks (
      .clk(clk),
      .rst_n(rst_n),
      .write(cdf_write),
      .write_bank(cdf_write_bank),
      .write_index(cdf_write_index),
      .write_data(cdf_write_data),
      .event_start(event_start),
      .event_bank(cfg_next.cdf_bank),
      .table_data(cdf_table),
      .valid(cdf_valid),
      .in_flight(cdf_in_flight)
  );

  lpw_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .clear(counter_clear),
      .snapshot(counter_snapshot),
      .ingest_count(ingest_count),
      .retire_valid(retire_valid),
      .retire(retire),
      .snapshot_value(counter_value)
  );

endmodule
