module lpw_tau_egress_formal
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = 4
) (
    input logic clk,
    input logic reset_request,

    input logic                 swap,
    input logic [     1:0]      seq_ends,
    input logic                 overlong,
    input logic [     5:0][1:0] count_ends,
    input logic [     1:0][1:0] kept_ends,
    input logic [     1:0][1:0] truncated_ends,
    input logic [     3:0][1:0] result_ends,
    input logic [LIST-1:0][1:0] tau_ends,
    input logic [LIST-1:0][1:0] target_ends,

    input logic m_axis_tready
);

  tau_ctx_t ctx;
  logic [ListCountWidth-1:0] seeds_kept;
  logic [InputCountWidth-1:0] seeds_truncated;
  logic [ListCountWidth-1:0] targets_kept;
  logic [InputCountWidth-1:0] targets_truncated;
  tau_t [LIST-1:0] ranked;
  target_word_t [LIST-1:0] targets;
  logic [ListCountWidth-1:0] taus;
  logic [ListCountWidth-1:0] seeds_cleaned;
  logic [ListCountWidth-1:0] taus_isolated;
  logic [ListCountWidth-1:0] targets_isolated;
  logic m_axis_tvalid;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic retire_valid;
  tau_retire_t retire;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  function automatic logic [InputCountWidth-1:0] count_of(input logic [1:0] ends);
    count_of = '0;
    count_of[0] = ends[0];
    count_of[InputCountWidth-1] = ends[1];
  endfunction

  function automatic logic [ListCountWidth-1:0] list_count_of(input logic [1:0] ends);
    list_count_of = '0;
    list_count_of[0] = ends[0];
    list_count_of[ListCountWidth-1] = ends[1];
  endfunction

  // The egress copies words, counts and flags without reading them, so each keeps its lowest
  // and highest bit free and the rest zero, which keeps the proof small.
  always_comb begin
    ctx = '0;
    ctx.seq[0] = seq_ends[0];
    ctx.seq[SeqWidth-1] = seq_ends[1];
    ctx.overlong = overlong;
    ctx.count.particles_in = count_of(count_ends[0]);
    ctx.count.below_cut = count_of(count_ends[1]);
    ctx.count.truncated = count_of(count_ends[2]);
    ctx.count.stored = count_of(count_ends[3]);
    ctx.count.seeds_in = count_of(count_ends[4]);
    ctx.count.targets_in = count_of(count_ends[5]);
    seeds_kept = list_count_of(kept_ends[0]);
    targets_kept = list_count_of(kept_ends[1]);
    seeds_truncated = count_of(truncated_ends[0]);
    targets_truncated = count_of(truncated_ends[1]);
    taus = list_count_of(result_ends[0]);
    seeds_cleaned = list_count_of(result_ends[1]);
    taus_isolated = list_count_of(result_ends[2]);
    targets_isolated = list_count_of(result_ends[3]);

    ranked = '0;
    targets = '0;
    for (int k = 0; k < LIST; k++) begin
      ranked[k].word.pt[0] = tau_ends[k][0];
      ranked[k].word.isolation[IsolationWidth-1] = tau_ends[k][1];
      targets[k].particle.pt[0] = target_ends[k][0];
      targets[k].isolation[IsolationWidth-1] = target_ends[k][1];
    end
  end

  // a swap only once the claim of the previous one has come, as the egress requires
  always @* begin
    if (rst_n && u_egress.claim_run) assume (!swap);
  end

  lpw_tau_egress #(
      .LIST(LIST)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .ctx(ctx),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated),
      .ranked(ranked),
      .targets(targets),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  lpw_tau_egress_props #(
      .LIST(LIST)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .ctx(ctx),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated),
      .ranked(ranked),
      .targets(targets),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated),
      .claim(u_egress.claim),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire),
      .occupancy(u_egress.occupancy)
  );

endmodule
