module lpw_tau_resolve_formal
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = 4
) (
    input logic clk,
    input logic reset_request,

    input logic               sums_valid,
    input logic               found,
    input logic [MaxList-1:0] seed_hits
);

  centre_sums_t sums;
  tau_cfg_t cfg;
  logic tau_valid;
  logic [ListIndexWidth-1:0] tau_index;
  tau_t tau;
  target_word_t [LIST-1:0] targets;
  logic counts_valid;
  logic [ListCountWidth-1:0] taus;
  logic [ListCountWidth-1:0] seeds_cleaned;
  logic [ListCountWidth-1:0] taus_isolated;
  logic [ListCountWidth-1:0] targets_isolated;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // all 32 centres of every event in order, at least two cycles apart
  logic [CentreIndexWidth-1:0] index;
  logic last_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
      last_valid <= 1'b0;
    end else begin
      last_valid <= sums_valid;
      if (sums_valid) index <= index + 1'b1;
    end
  end

  always @* begin
    if (rst_n && last_valid) assume (!sums_valid);
  end

  // The seed hits and the found bit of a seed are free. Targets and entries past the list are
  // not found, and a found seed has an inner pt of one, its own.
  logic seed_entry;

  assign seed_entry = !index[CentreIndexWidth-1] && 32'(index[ListIndexWidth-1:0]) < LIST;

  always_comb begin
    sums = '0;
    sums.index = index;
    sums.found = seed_entry && found;
    sums.inner_pt = SumPtWidth'(sums.found);
    sums.seed_hits = seed_hits;
    cfg = '0;
  end

  lpw_tau_resolve #(
      .LIST(LIST)
  ) u_resolve (
      .clk(clk),
      .rst_n(rst_n),
      .sums_valid(sums_valid),
      .sums(sums),
      .cfg(cfg),
      .tau_valid(tau_valid),
      .tau_index(tau_index),
      .tau(tau),
      .targets(targets),
      .counts_valid(counts_valid),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated)
  );

  lpw_tau_resolve_props #(
      .LIST(LIST)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .sums_valid(sums_valid),
      .sums(sums),
      .tau_valid(tau_valid),
      .tau_index(tau_index),
      .tau(tau),
      .tau_cleaned(u_resolve.tau_cleaned),
      .counts_valid(counts_valid),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned)
  );

endmodule
