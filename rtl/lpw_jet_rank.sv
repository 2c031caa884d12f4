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

  // jet 0 of every event starts the list again
  logic restart;
  logic [JETS-1:0] keep;
  jet_t [JETS-1:0] ranked_next;

  assign restart = jet_index == '0;

  always_comb begin
    for (int i = 0; i < JETS; i++) begin
      keep[i] = !restart && ranked[i].found && ranked[i].pt_full >= jet.pt_full;
    end

    for (int i = 0; i < JETS; i++) begin
      if (keep[i]) begin
        ranked_next[i] = ranked[i];
      end else if (i == 0 || keep[i-1]) begin
        ranked_next[i] = jet;
      end else if (restart) begin
        ranked_next[i] = '0;
      end else begin
        ranked_next[i] = ranked[i-1];
      end
    end
  end

  // a null jet is never inserted, but jet 0 empties the list even when it is null
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked <= '0;
    end else if (jet_valid && (jet.found || restart)) begin
      ranked <= ranked_next;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (JETS >= 2 && JETS <= MaxJets && JETS % 2 == 0)
    else $fatal(1, "lpw_jet_rank: JETS must be an even number from 2 to %0d", MaxJets);
  end

  // jets of one event arrive in order, and no more than the list holds
  logic [JetIndexWidth-1:0] index_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_next <= '0;
    end else if (jet_valid) begin
      index_next <= (jet_index == JetIndexWidth'(JETS - 1)) ? '0 : jet_index + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      jet_valid |-> jet_index == index_next || jet_index == '0);
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid |-> int'(jet_index) < JETS);
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_valid && jet.found && !restart |-> !ranked[JETS-1].found);
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid && !jet.found |-> jet == '0);

  // found entries first, by pt, and every null entry all zero
  for (genvar i = 0; i < JETS; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) !ranked[i].found |-> ranked[i] == '0);
    if (i > 0) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n)
          ranked[i].found |-> ranked[i-1].found && ranked[i-1].pt_full >= ranked[i].pt_full);
    end
  end
`endif

endmodule
