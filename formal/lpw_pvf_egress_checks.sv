module lpw_pvf_egress_checks
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic     claim,
    input pvf_ctx_t ctx,
    input vertex_t  vertex,

    input logic                               assoc_valid,
    input logic         [TrackIndexWidth-4:0] assoc_group,
    input assoc_track_t [    GroupTracks-1:0] assoc_tracks,
    input logic                               assoc_done,
    input logic         [TrackCountWidth-1:0] flagged,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser,

    input logic [1:0] occupancy
);

  lpw_pvf_egress_props #(
      .TRACKS(TRACKS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim),
      .ctx(ctx),
      .vertex(vertex),
      .assoc_done(assoc_done),
      .flagged(flagged),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .occupancy(occupancy)
  );

  // one tracker for every slot and claim parity, so every kept event is followed
  for (genvar slot = 0; slot < TRACKS; slot++) begin : g_slot
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      lpw_pvf_egress_track #(
          .TRACKS(TRACKS)
      ) u_track (
          .clk(clk),
          .rst_n(rst_n),
          .track_slot(TrackIndexWidth'(slot)),
          .track_parity(1'(parity)),
          .claim(claim),
          .assoc_valid(assoc_valid),
          .assoc_group(assoc_group),
          .assoc_tracks(assoc_tracks),
          .m_axis_tvalid(m_axis_tvalid),
          .m_axis_tready(m_axis_tready),
          .m_axis_tdata(m_axis_tdata),
          .m_axis_tlast(m_axis_tlast),
          .m_axis_tuser(m_axis_tuser)
      );
    end
  end

endmodule
