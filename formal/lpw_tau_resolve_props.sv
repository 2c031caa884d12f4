module lpw_tau_resolve_props
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic         sums_valid,
    input centre_sums_t sums,

    input logic                      tau_valid,
    input logic [ListIndexWidth-1:0] tau_index,
    input tau_t                      tau,
    input logic                      tau_cleaned,

    input logic                      counts_valid,
    input logic [ListCountWidth-1:0] taus,
    input logic [ListCountWidth-1:0] seeds_cleaned
);

  localparam logic [ListIndexWidth-1:0] LastSeed = ListIndexWidth'(LIST - 1);

  // seed hits and found bit of each seed of the list, as the sums gave them
  logic [LIST-1:0][LIST-1:0] seed_hits;
  logic [LIST-1:0] seed_found;
  logic seed_centre;

  assign seed_centre = !sums.index[CentreIndexWidth-1] &&
      32'(sums.index[ListIndexWidth-1:0]) < LIST;

  always_ff @(posedge clk) begin
    for (int k = 0; k < LIST; k++) begin
      if (sums_valid && seed_centre && sums.index[ListIndexWidth-1:0] == ListIndexWidth'(k)) begin
        seed_hits[k]  <= sums.seed_hits[LIST-1:0];
        seed_found[k] <= sums.found;
      end
    end
  end

  // taus and cleaned seeds given out so far in the event, restarted by tau 0
  logic [ListIndexWidth-1:0] index_expected;
  logic [LIST-1:0] kept_out;
  logic [LIST-1:0] cleaned_out;
  logic [LIST-1:0] kept_before;
  logic [LIST-1:0] cleaned_before;
  logic [LIST-1:0] tau_hits;
  logic tau_found;

  assign kept_before = (tau_index == '0) ? '0 : kept_out;
  assign cleaned_before = (tau_index == '0) ? '0 : cleaned_out;
  assign tau_hits = seed_hits[tau_index] & kept_before;
  assign tau_found = seed_found[tau_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_expected <= '0;
      kept_out <= '0;
      cleaned_out <= '0;
    end else if (tau_valid) begin
      index_expected <= (tau_index == LastSeed) ? '0 : tau_index + 1'b1;
      kept_out <= kept_before | (LIST'(tau.found) << tau_index);
      cleaned_out <= cleaned_before | (LIST'(tau_cleaned) << tau_index);
    end
  end

  logic order_ok;
  logic kept_ok;
  logic cleaned_ok;
  logic found_ok;
  logic counts_ok;

  // taus in seed order, a kept seed outside every earlier tau's inner cone, a cleaned seed in one
  assign order_ok = tau_index == index_expected;
  assign kept_ok = !tau.found || tau_hits == '0;
  assign cleaned_ok = !tau_cleaned || tau_hits != '0;
  assign found_ok = (tau.found || tau_cleaned) == tau_found && !(tau.found && tau_cleaned);
  assign counts_ok = int'(taus) == $countones(
      kept_out
  ) && int'(seeds_cleaned) == $countones(
      cleaned_out
  );

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (tau_valid) begin
        assert (order_ok);
        assert (kept_ok);
        assert (cleaned_ok);
        assert (found_ok);
      end
      if (counts_valid) assert (counts_ok);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid |-> order_ok);
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid |-> kept_ok);
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid |-> cleaned_ok);
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid |-> found_ok);
  assert property (@(posedge clk) disable iff (!rst_n) counts_valid |-> counts_ok);
`endif

endmodule
