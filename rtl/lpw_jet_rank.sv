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

  // The compares are registered and the list moves a cycle after the jet arrives, because the
  // compare and the select of every entry did not fit one cycle with margin. Jets arrive four
  // cycles apart, so the list holds still between the two.
  logic placing;
  logic place_restart;
  logic [JETS-1:0] place_keep;
  jet_t place_jet;

  assign restart = jet_index == '0;

  always_comb begin
    for (int i = 0; i < JETS; i++) begin
      keep[i] = !restart && ranked[i].found && ranked[i].pt_full >= jet.pt_full;
    end
  end

  // a null jet is never inserted, but jet 0 empties the list even when it is null
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placing <= 1'b0;
    end else begin
      placing <= jet_valid && (jet.found || restart);
    end
  end

  always_ff @(posedge clk) begin
    if (jet_valid) begin
      place_restart <= restart;
      place_keep <= keep;
      place_jet <= jet;
    end
  end

  always_comb begin
    for (int i = 0; i < JETS; i++) begin
      if (place_keep[i]) begin
        ranked_next[i] = ranked[i];
      end else if (i == 0 || place_keep[i-1]) begin
        ranked_next[i] = place_jet;
      end else if (place_restart) begin
        ranked_next[i] = '0;
      end else begin
        ranked_next[i] = ranked[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked <= '0;
    end else if (placing) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid |=> !jet_valid);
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
