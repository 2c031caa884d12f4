module lpw_jet_sorter
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates
) (
    input logic clk,
    input logic rst_n,

    input logic                      swap,
    input entry_t [WordsPerBeat-1:0] insert,

    output entry_t [        CANDIDATES-1:0] list,
    output logic   [ParticleCountWidth-1:0] kept,
    output logic   [   InputCountWidth-1:0] truncated
);

  // a particle without its pt, which the list keeps as the key
  typedef struct packed {
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
    logic signed [PtEtaWidth-1:0] pt_eta;
    logic signed [PtPhiWidth-1:0] pt_phi;
  } payload_t;

  logic [WordsPerBeat-1:0] insert_valid;
  logic [WordsPerBeat-1:0][PtWidth-1:0] insert_pt;
  payload_t [WordsPerBeat-1:0] insert_payload;
  logic [CANDIDATES-1:0] list_valid;
  logic [CANDIDATES-1:0][PtWidth-1:0] list_pt;
  payload_t [CANDIDATES-1:0] list_payload;

  always_comb begin
    for (int k = 0; k < WordsPerBeat; k++) begin
      insert_valid[k] = insert[k].valid;
      insert_pt[k] = insert[k].particle.pt;
      insert_payload[k].eta = insert[k].particle.eta;
      insert_payload[k].phi = insert[k].particle.phi;
      insert_payload[k].pt_eta = insert[k].particle.pt_eta;
      insert_payload[k].pt_phi = insert[k].particle.pt_phi;
    end
  end

  lpw_sort_list #(
      .payload_t(payload_t),
      .ENTRIES(CANDIDATES),
      .KEY_WIDTH(PtWidth),
      .COUNT_WIDTH(ParticleCountWidth),
      .TRUNCATED_WIDTH(InputCountWidth)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert_valid(insert_valid),
      .insert_key(insert_pt),
      .insert_payload(insert_payload),
      .list_valid(list_valid),
      .list_key(list_pt),
      .list_payload(list_payload),
      .kept(kept),
      .truncated(truncated)
  );

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      list[i].valid = list_valid[i];
      list[i].particle.pt = list_pt[i];
      list[i].particle.eta = list_payload[i].eta;
      list[i].particle.phi = list_payload[i].phi;
      list[i].particle.pt_eta = list_payload[i].pt_eta;
      list[i].particle.pt_phi = list_payload[i].pt_phi;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CANDIDATES >= 4 && CANDIDATES <= MaxCandidates && (CANDIDATES & (CANDIDATES - 1)) == 0)
    else
      $fatal(1, "lpw_jet_sorter: CANDIDATES must be a power of two from 4 to %0d", MaxCandidates);
    assert (2 ** ParticleCountWidth > CANDIDATES + WordsPerBeat)
    else $fatal(1, "lpw_jet_sorter: ParticleCountWidth cannot hold the list and two inserts");
  end
`endif

endmodule
