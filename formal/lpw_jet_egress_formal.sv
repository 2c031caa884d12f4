module lpw_jet_egress_formal
  import lpw_jet_pkg::*;
#(
    parameter int unsigned JETS = 4,
    parameter int unsigned MIN_GAP = 1
) (
    input logic clk,
    input logic reset_request,

    input logic                  claim,
    input logic [     1:0]       seq_ends,
    input logic [     1:0]       truncated_ends,
    input logic                  overlong,
    input logic                  seeds_left,
    input logic [JETS-1:0]       found,
    input logic [JETS-1:0][10:0] word_bits,

    input logic m_axis_tready
);

  localparam int unsigned AgeWidth = 8;
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(MIN_GAP);

  jet_event_t event_info;
  jet_t [JETS-1:0] ranked;
  logic m_axis_tvalid;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic retire_valid;
  jet_retire_t retire;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // The egress copies words and flags without reading them, so each field keeps its lowest
  // and highest bit free and the rest zero, which keeps the proof small.
  always_comb begin
    event_info = '0;
    event_info.ctx.seq[0] = seq_ends[0];
    event_info.ctx.seq[SeqWidth-1] = seq_ends[1];
    event_info.truncated[0] = truncated_ends[0];
    event_info.truncated[InputCountWidth-1] = truncated_ends[1];
    event_info.ctx.overlong = overlong;
    event_info.seeds_left = seeds_left;

    ranked = '0;
    for (int k = 0; k < JETS; k++) begin
      ranked[k].found = found[k];
      ranked[k].word.pt[0] = word_bits[k][0];
      ranked[k].word.pt[PtWidth-1] = word_bits[k][1];
      ranked[k].word.eta[0] = word_bits[k][2];
      ranked[k].word.eta[EtaWidth-1] = word_bits[k][3];
      ranked[k].word.phi[0] = word_bits[k][4];
      ranked[k].word.phi[PhiWidth-1] = word_bits[k][5];
      ranked[k].word.count[0] = word_bits[k][6];
      ranked[k].word.count[JetPtCountWidth-1] = word_bits[k][7];
      ranked[k].word.saturated = word_bits[k][8];
      ranked[k].word.zero[0] = word_bits[k][9];
      ranked[k].word.zero[15] = word_bits[k][10];
    end
  end

  // claims at least MIN_GAP cycles apart
  logic [AgeWidth-1:0] claim_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_age <= AgeMax;
    end else if (claim) begin
      claim_age <= AgeWidth'(1);
    end else if (claim_age < AgeMax) begin
      claim_age <= claim_age + 1'b1;
    end
  end

  always @* begin
    if (rst_n && claim) assume (claim_age >= AgeMax);
  end

  lpw_jet_egress #(
      .JETS(JETS)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim),
      .event_info(event_info),
      .ranked(ranked),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  lpw_jet_egress_props #(
      .JETS(JETS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim),
      .event_info(event_info),
      .ranked(ranked),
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
