module lpw_pair_lane
  import lpw_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     target_update,
    input  target_t                                  target_next,
    input  target_t [RefsPerCycle-1:0]               points,
    input  term_t   [RefsPerCycle-1:0]               pt_sq,
    input  logic    [    Dr2Width-1:0]               r0_sq,
    input  logic    [    Dr2Width-1:0]               rmin_sq,
    output logic    [RefsPerCycle-1:0][ExpWidth-1:0] next_exps,
    output term_t   [RefsPerCycle-1:0]               terms
);

  target_t target;
  (* keep *) term_t [RefsPerCycle-1:0] lane_pt_sq;

  always_ff @(posedge clk) begin
    if (target_update) begin
      target <= target_next;
    end
  end

  // Each lane keeps its own copy of pt squared, so that no multiply is fed by a
  // register shared with other lanes.
  always_ff @(posedge clk) begin
    lane_pt_sq <= pt_sq;
  end

  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_stream
    logic [Dr2Width-1:0] dr2;
    logic keep;

    lpw_pair_pipe u_pair (
        .clk(clk),
        .target(target),
        .reference(points[stream]),
        .r0_sq(r0_sq),
        .rmin_sq(rmin_sq),
        .dr2(dr2),
        .keep(keep)
    );

    lpw_recip_term u_term (
        .clk(clk),
        .dr2(dr2),
        .keep(keep),
        .pt_sq(lane_pt_sq[stream]),
        .next_exp(next_exps[stream]),
        .term(terms[stream])
    );
  end

endmodule
