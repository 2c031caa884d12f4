module lpw_egress_formal
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned MIN_GAP = TimeFirstOut - TimeClaim - 1,
    parameter bit TRACK = 1'b1
) (
    input logic clk,
    input logic reset_request,

    input logic claim_valid,
    input ctx_t claim_ctx,

    input logic                      copy_valid,
    input logic                      copy_phase,
    input logic [CopyGroupWidth-1:0] copy_group,
    input logic [     CopyWidth-1:0] copy_occupied,
    input logic [     CopyWidth-1:0] copy_pv,
    input logic [     CopyWidth-1:0] copy_data,

    input logic [AlphaGroupSize-1:0] neutral_keep,
    input logic [AlphaGroupSize-1:0] neutral_data,

    input logic m_axis_tready
);

  localparam int unsigned Groups = LANES / AlphaGroupSize;
  localparam int unsigned NeutralOffset = TimeWeightOut - TimeClaim;
  localparam int unsigned AgeWidth = 8;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  // tracked slot and event parity, chosen by the solver and never changed
  logic [SlotWidth:0] track_slot;
  logic track_parity;
  logic [7:0] track_choice;

  copy_t [CopyWidth-1:0] copies;
  neutral_out_t [AlphaGroupSize-1:0] neutrals;
  logic [AgeWidth-1:0] claim_age;
  logic neutral_valid;
  logic [AlphaGroupWidth-1:0] neutral_group;
  logic gathering;

  logic m_axis_tvalid;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic retire_valid;
  retire_t retire;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  lpw_formal_anyconst u_track_choice (.q(track_choice));

  assign track_slot = track_choice[SlotWidth:0];
  assign track_parity = track_choice[7];
  assign rst_n = started && !reset_request;

  // The egress moves words without reading them, except for the pv flag, so one free
  // data bit per word is enough to tell the tracked word from every other.
  always_comb begin
    copies   = '0;
    neutrals = '0;
    for (int k = 0; k < CopyWidth; k++) begin
      copies[k].valid = copy_occupied[k];
      copies[k].word.pv = copy_pv[k];
      copies[k].word.pt[0] = copy_data[k];
    end
    for (int j = 0; j < AlphaGroupSize; j++) begin
      neutrals[j].keep = neutral_keep[j];
      neutrals[j].word.pt[0] = neutral_data[j];
    end
  end

  // schedule after each claim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_age <= AgeMax;
    end else if (claim_valid) begin
      claim_age <= AgeWidth'(1);
    end else if (claim_age != AgeMax) begin
      claim_age <= claim_age + 1'b1;
    end
  end

  assign neutral_valid = (claim_age >= AgeWidth'(NeutralOffset)) &&
      (claim_age < AgeWidth'(NeutralOffset + Groups));
  assign neutral_group = AlphaGroupWidth'(claim_age - AgeWidth'(NeutralOffset));
  assign gathering = claim_valid || (claim_age < AgeWidth'(Groups));

  always @* begin
    assume (track_slot < (SlotWidth + 1)'(2 * LANES));
    if (rst_n) begin
      if (claim_valid) assume (claim_age >= AgeWidth'(MIN_GAP));
      if (copy_valid && !copy_phase) assume (!gathering);
      if (copy_valid) assume (copy_group < CopyGroupWidth'(LANES / CopyWidth));
    end
  end

  lpw_egress #(
      .LANES(LANES)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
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
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  lpw_egress_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .claim_valid(claim_valid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire),
      .occupancy(u_egress.occupancy),
      .write_valid(u_egress.write_valid)
  );

  if (TRACK) begin : g_track
    lpw_egress_track #(
        .LANES(LANES)
    ) u_track (
        .clk(clk),
        .rst_n(rst_n),
        .track_slot(track_slot),
        .track_parity(track_parity),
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

endmodule
