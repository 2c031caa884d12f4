module lpw_ingest_formal
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic reset_request,

    input logic                 s_axis_tvalid,
    input logic [BeatWidth-1:0] s_axis_tdata,
    input logic                 s_axis_tlast,

    input cfg_t cfg_next
);

  logic started = 1'b0;
  logic rst_n;
  logic s_axis_tready;
  logic event_start;
  logic [SeqWidth-1:0] event_seq;

  // reset in the first cycle and wherever the solver asks for it
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  lpw_ingest #(
      .LANES(LANES)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .event_start(event_start),
      .event_seq(event_seq),
      .count(),
      .ctx_valid(),
      .ctx(),
      .target_load(),
      .target_phase(),
      .targets(),
      .ref_valid(),
      .ref_phase(),
      .refs(),
      .copy_valid(),
      .copy_phase(),
      .copy_group(),
      .copies()
  );

  lpw_ingest_props #(
      .LANES(LANES)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .event_start(event_start),
      .event_seq(event_seq),
      .meta_charged(u_ingest.meta_charged),
      .meta_neutral(u_ingest.meta_neutral)
  );

endmodule
