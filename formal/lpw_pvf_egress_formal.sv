module lpw_pvf_egress_formal
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 16,
    parameter int unsigned MIN_GAP = TimeRetire - TimeClaim + 1,
    parameter bit TRACK = 1'b1,
    parameter bit ORDER = 1'b1,
    parameter bit PROGRESS = 1'b1
) (
    input logic clk,
    input logic reset_request,

    input logic     claim,
    input pvf_ctx_t ctx,
    input vertex_t  vertex,

    input logic [    GroupTracks-1:0] word_pv,
    input logic [    GroupTracks-1:0] word_data,
    input logic [TrackCountWidth-1:0] flagged,

    input logic m_axis_tready,

    // only the tracker reads the choice
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [7:0] track_choice
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Groups = TRACKS / GroupTracks;
  localparam int unsigned GroupWidth = TrackIndexWidth - 3;
  // the associate's three stages from its start, which is the claim
  localparam int unsigned AssocDelay = 3;
  localparam int unsigned AgeWidth = 8;
  localparam logic [SumWidth-1:0] SumEnds = {1'b1, (SumWidth - 2)'(0), 1'b1};
  // the age stops once a claim is allowed again
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(MIN_GAP);

  pvf_ctx_t claim_ctx;
  vertex_t claim_vertex;
  logic [TrackCountWidth-1:0] claim_flagged;
  logic [AgeWidth-1:0] claim_age;
  logic [TrackCountWidth-1:0] event_stored;
  logic assoc_valid;
  logic [GroupWidth-1:0] assoc_group;
  assoc_track_t [GroupTracks-1:0] assoc_tracks;
  logic assoc_done;

  logic m_axis_tvalid;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  // the retire record is checked by the simulation only
  /* verilator lint_off UNUSEDSIGNAL */
  logic retire_valid;
  pvf_retire_t retire;
  vertex_status_t vertex_status;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // abstract associate, groups on the associate's schedule and present below the stored count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_age <= AgeMax;
      event_stored <= '0;
    end else if (claim) begin
      claim_age <= AgeWidth'(1);
      event_stored <= ctx.stored;
    end else if (claim_age < AgeMax) begin
      claim_age <= claim_age + 1'b1;
    end
  end

  assign assoc_valid = claim_age >= AgeWidth'(AssocDelay) && claim_age < AgeWidth'(AssocDelay + Groups);
  assign assoc_group = GroupWidth'(claim_age - AgeWidth'(AssocDelay));
  assign assoc_done = claim_age == AgeWidth'(AssocDelay + Groups);

  // The egress moves words without reading them, so pv and one free data bit per word
  // tell the tracked word from every other.
  always_comb begin
    assoc_tracks = '0;
    for (int k = 0; k < GroupTracks; k++) begin
      assoc_tracks[k].present = TrackCountWidth'(GroupTracks * int'(assoc_group) + k) < event_stored;
      assoc_tracks[k].word.pv = word_pv[k];
      assoc_tracks[k].word.pt[0] = word_data[k];
    end
  end

  // The egress copies the event's fields without reading them, so each keeps its lowest
  // and highest bit free and the rest zero, which keeps the proof small. The field
  // positions at full width are checked by the same properties in simulation.
  always_comb begin
    claim_ctx = '0;
    claim_ctx.seq[0] = ctx.seq[0];
    claim_ctx.seq[SeqWidth-1] = ctx.seq[SeqWidth-1];
    claim_ctx.truncated = ctx.truncated;
    claim_ctx.overlong = ctx.overlong;
    claim_ctx.stored = ctx.stored;
    claim_ctx.count.filled[0] = ctx.count.filled[0];
    claim_ctx.count.filled[TrackCountWidth-1] = ctx.count.filled[TrackCountWidth-1];

    claim_vertex = '0;
    claim_vertex.valid = vertex.valid;
    claim_vertex.z0[0] = vertex.z0[0];
    claim_vertex.z0[VertexZWidth-1] = vertex.z0[VertexZWidth-1];
    claim_vertex.peak_bin[0] = vertex.peak_bin[0];
    claim_vertex.peak_bin[BinIndexWidth-1] = vertex.peak_bin[BinIndexWidth-1];
    claim_vertex.sum = vertex.sum & SumEnds;

    claim_flagged = '0;
    claim_flagged[0] = flagged[0];
    claim_flagged[TrackCountWidth-1] = flagged[TrackCountWidth-1];
  end

  always @* begin
    if (rst_n && claim) begin
      assume (claim_age >= AgeWidth'(MIN_GAP));
      assume (ctx.stored <= TrackCountWidth'(TRACKS));
    end
  end

  lpw_pvf_egress #(
      .TRACKS(TRACKS)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim),
      .ctx(claim_ctx),
      .vertex(claim_vertex),
      .assoc_valid(assoc_valid),
      .assoc_group(assoc_group),
      .assoc_tracks(assoc_tracks),
      .assoc_done(assoc_done),
      .flagged(claim_flagged),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire),
      .vertex_status(vertex_status)
  );

  lpw_pvf_egress_props #(
      .TRACKS(TRACKS),
      .ORDER(ORDER),
      .PROGRESS(PROGRESS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim),
      .ctx(claim_ctx),
      .vertex(claim_vertex),
      .assoc_done(assoc_done),
      .flagged(claim_flagged),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .occupancy(u_egress.occupancy)
  );

  if (TRACK) begin : g_track
    // Tracked slot and event parity, chosen by the solver and never changed. A held
    // input rather than a free constant, so that a failing run writes its trace.
    logic [7:0] track_last;
    logic [TrackIndexWidth-1:0] track_slot;
    logic track_parity;

    always_ff @(posedge clk) track_last <= track_choice;

    assign track_slot   = TrackIndexWidth'(track_choice[6:0]);
    assign track_parity = track_choice[7];

    always @* begin
      assume (track_choice[6:0] < 7'(TRACKS));
      if (started) assume (track_choice == track_last);
    end

    lpw_pvf_egress_track #(
        .TRACKS(TRACKS)
    ) u_track (
        .clk(clk),
        .rst_n(rst_n),
        .track_slot(track_slot),
        .track_parity(track_parity),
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

endmodule
