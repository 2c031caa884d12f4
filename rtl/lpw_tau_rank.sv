module lpw_tau_rank
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic                      tau_valid,
    input logic [ListIndexWidth-1:0] tau_index,
    input tau_t                      tau,

    output tau_t [LIST-1:0] ranked
);

  logic [LIST-1:0] ranked_found;
  logic [LIST-1:0][SumPtWidth-1:0] ranked_pt;
  tau_word_t [LIST-1:0] ranked_word;

  // seed 0 restarts the list whether it is a tau or not, and equal pt keeps seed order
  lpw_rank_list #(
      .item_t(tau_word_t),
      .ENTRIES(LIST),
      .KEY_WIDTH(SumPtWidth),
      .INDEX_WIDTH(ListIndexWidth)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .item_valid(tau_valid),
      .item_index(tau_index),
      .item_found(tau.found),
      .item_key(tau.pt_full),
      .item(tau.word),
      .ranked_found(ranked_found),
      .ranked_key(ranked_pt),
      .ranked_item(ranked_word)
  );

  always_comb begin
    for (int i = 0; i < LIST; i++) begin
      ranked[i].found = ranked_found[i];
      ranked[i].pt_full = ranked_pt[i];
      ranked[i].word = ranked_word[i];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LIST >= 4 && LIST <= MaxList && LIST % 2 == 0)
    else $fatal(1, "lpw_tau_rank: LIST must be an even number from 4 to %0d", MaxList);
  end

  // a null tau is all zero, and a tau's pt is never zero
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid && !tau.found |-> tau == '0);
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid && tau.found |-> tau.pt_full != '0);
`endif

endmodule
