module lpw_egress_checks
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic claim_valid,
    input ctx_t claim_ctx,

    input logic                       copy_valid,
    input logic                       copy_phase,
    input logic  [CopyGroupWidth-1:0] copy_group,
    input copy_t [     CopyWidth-1:0] copies,

    input logic                               neutral_valid,
    input logic         [AlphaGroupWidth-1:0] neutral_group,
    input neutral_out_t [ AlphaGroupSize-1:0] neutrals,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser,

    input logic retire_valid,
    input retire_t retire,
    input logic [1:0] occupancy,
    input logic write_valid
);

  lpw_egress_props u_props (.*);

  // one tracker for every slot and claim parity, so every kept event is followed
  for (genvar slot = 0; slot < 2 * LANES; slot++) begin : g_slot
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      lpw_egress_track #(
          .LANES(LANES)
      ) u_track (
          .clk(clk),
          .rst_n(rst_n),
          .track_slot((SlotWidth + 1)'(slot)),
          .track_parity(1'(parity)),
          .claim_valid(claim_valid),
          .claim_ctx(claim_ctx),
          .copy_valid(copy_valid),
          .copy_phase(copy_phase),
          .copy_group(copy_group),
          .copies(copies),
          .neutral_valid(neutral_valid),
          .neutral_group(neutral_group),
          .neutrals(neutrals),
          .m_axis_tvalid(m_axis_tvalid),
          .m_axis_tready(m_axis_tready),
          .m_axis_tdata(m_axis_tdata),
          .m_axis_tlast(m_axis_tlast),
          .m_axis_tuser(m_axis_tuser)
      );
    end
  end

endmodule
