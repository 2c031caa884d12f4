module lpw_jet_rank
  import lpw_jet_pkg::*;
#(
    parameter int unsigned JETS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                     jet_valid,
    input logic [JetIndexWidth-1:0] jet_index,
    input jet_t                     jet,

    output jet_t [JETS-1:0] ranked
);

  logic [JETS-1:0] ranked_found;
  logic [JETS-1:0][SumPtWidth-1:0] ranked_pt;
  jet_word_t [JETS-1:0] ranked_word;

  lpw_rank_list #(
      .item_t(jet_word_t),
      .ENTRIES(JETS),
      .KEY_WIDTH(SumPtWidth),
      .INDEX_WIDTH(JetIndexWidth)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .item_valid(jet_valid),
      .item_index(jet_index),
      .item_found(jet.found),
      .item_key(jet.pt_full),
      .item(jet.word),
      .ranked_found(ranked_found),
      .ranked_key(ranked_pt),
      .ranked_item(ranked_word)
  );

  always_comb begin
    for (int i = 0; i < JETS; i++) begin
      ranked[i].found = ranked_found[i];
      ranked[i].pt_full = ranked_pt[i];
      ranked[i].word = ranked_word[i];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (JETS >= 2 && JETS <= MaxJets && JETS % 2 == 0)
    else $fatal(1, "lpw_jet_rank: JETS must be an even number from 2 to %0d", MaxJets);
  end

  // a null jet is all zero
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid && !jet.found |-> jet == '0);
`endif

endmodule
