module lpw_jet_sums
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates
) (
    input logic clk,
    input logic rst_n,

    // the sums read only the pt and the products of the store
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t [CANDIDATES-1:0] store,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   mask_valid,
    input seed_t                  seed,
    input logic  [CANDIDATES-1:0] in_cone,
    input logic  [CANDIDATES-1:0] wrap_up,
    input logic  [CANDIDATES-1:0] wrap_down,

    output logic      sums_valid,
    output jet_sums_t sums
);

  // Builds with fewer candidates pad their groups with zero lanes, so that
  // the sums leave at the same cycle for every CANDIDATES.
  localparam int unsigned GroupLanes = CANDIDATES / SumGroups;
  localparam int unsigned Lanes = MaxCandidates / SumGroups;
  localparam int unsigned Quads = Lanes / 4;
  localparam int unsigned Pairs = Quads / 4;
  localparam int unsigned GroupWidth = $clog2(SumGroups);
  localparam int unsigned QuadPtWidth = PtWidth + 2;
  localparam int unsigned QuadEtaWidth = PtEtaWidth + 2;
  localparam int unsigned QuadPhiWidth = PtPhiWidth + 2;
  localparam int unsigned QuadCountWidth = 3;
  localparam int unsigned PairPtWidth = PtWidth + 4;
  localparam int unsigned PairEtaWidth = PtEtaWidth + 4;
  localparam int unsigned PairPhiWidth = PtPhiWidth + 4;
  localparam int unsigned PairCountWidth = 5;

  typedef struct packed {
    logic [PtWidth-1:0] pt;
    logic signed [PtEtaWidth-1:0] pt_eta;
    logic signed [PtPhiWidth-1:0] pt_phi;
    logic [PtWidth-1:0] pt_up;
    logic [PtWidth-1:0] pt_down;
    logic count;
  } lane_t;

  typedef struct packed {
    logic [QuadPtWidth-1:0] pt;
    logic signed [QuadEtaWidth-1:0] pt_eta;
    logic signed [QuadPhiWidth-1:0] pt_phi;
    logic [QuadPtWidth-1:0] pt_up;
    logic [QuadPtWidth-1:0] pt_down;
    logic [QuadCountWidth-1:0] count;
  } quad_t;

  typedef struct packed {
    logic [PairPtWidth-1:0] pt;
    logic signed [PairEtaWidth-1:0] pt_eta;
    logic signed [PairPhiWidth-1:0] pt_phi;
    logic [PairPtWidth-1:0] pt_up;
    logic [PairPtWidth-1:0] pt_down;
    logic [PairCountWidth-1:0] count;
  } pair_t;

  // group sequence, and the tags beside the lanes, quads and pairs
  logic gathering;
  logic [GroupWidth-1:0] group;
  logic reading;
  logic last_group;
  logic [2:0] tag_valid;
  logic [2:0] tag_first;
  logic [2:0] tag_last;
  seed_t [2:0] tag_seed;

  assign reading = mask_valid || gathering;
  assign last_group = reading && group == GroupWidth'(SumGroups - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gathering <= 1'b0;
      group <= '0;
      tag_valid <= '0;
      tag_first <= '0;
      tag_last <= '0;
    end else begin
      if (last_group) begin
        gathering <= 1'b0;
        group <= '0;
      end else if (reading) begin
        gathering <= 1'b1;
        group <= group + 1'b1;
      end
      tag_valid <= {tag_valid[1:0], reading};
      tag_first <= {tag_first[1:0], mask_valid};
      tag_last  <= {tag_last[1:0], last_group};
    end
  end

  always_ff @(posedge clk) begin
    tag_seed <= {tag_seed[1:0], seed};
  end

  // stage 1: lanes of the group, masked by membership
  lane_t [Lanes-1:0] lanes;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (l < GroupLanes) begin
        int slot;
        slot = int'(group) * GroupLanes + l;
        lanes[l].pt <= in_cone[slot] ? store[slot].particle.pt : '0;
        lanes[l].pt_eta <= in_cone[slot] ? store[slot].particle.pt_eta : '0;
        lanes[l].pt_phi <= in_cone[slot] ? store[slot].particle.pt_phi : '0;
        lanes[l].pt_up <= wrap_up[slot] ? store[slot].particle.pt : '0;
        lanes[l].pt_down <= wrap_down[slot] ? store[slot].particle.pt : '0;
        lanes[l].count <= in_cone[slot];
      end else begin
        lanes[l] <= '0;
      end
    end
  end

  // stage 2: four lanes to one
  quad_t [Quads-1:0] quads;

  always_ff @(posedge clk) begin
    for (int q = 0; q < Quads; q++) begin
      quad_t sum;
      sum = '0;
      for (int l = 4 * q; l < 4 * q + 4; l++) begin
        sum.pt = sum.pt + QuadPtWidth'(lanes[l].pt);
        sum.pt_eta = sum.pt_eta + QuadEtaWidth'(lanes[l].pt_eta);
        sum.pt_phi = sum.pt_phi + QuadPhiWidth'(lanes[l].pt_phi);
        sum.pt_up = sum.pt_up + QuadPtWidth'(lanes[l].pt_up);
        sum.pt_down = sum.pt_down + QuadPtWidth'(lanes[l].pt_down);
        sum.count = sum.count + QuadCountWidth'(lanes[l].count);
      end
      quads[q] <= sum;
    end
  end

  // stage 3: four quads to one
  pair_t [Pairs-1:0] pairs;

  always_ff @(posedge clk) begin
    for (int p = 0; p < Pairs; p++) begin
      pair_t sum;
      sum = '0;
      for (int q = 4 * p; q < 4 * p + 4; q++) begin
        sum.pt = sum.pt + PairPtWidth'(quads[q].pt);
        sum.pt_eta = sum.pt_eta + PairEtaWidth'(quads[q].pt_eta);
        sum.pt_phi = sum.pt_phi + PairPhiWidth'(quads[q].pt_phi);
        sum.pt_up = sum.pt_up + PairPtWidth'(quads[q].pt_up);
        sum.pt_down = sum.pt_down + PairPtWidth'(quads[q].pt_down);
        sum.count = sum.count + PairCountWidth'(quads[q].count);
      end
      pairs[p] <= sum;
    end
  end

  // stage 4: accumulate, restarting on the jet's first group
  typedef struct packed {
    logic [SumPtWidth-1:0] pt;
    logic signed [SumPtEtaWidth-1:0] pt_eta;
    logic signed [SumPtPhiWidth-1:0] pt_phi;
    logic [SumPtWidth-1:0] pt_up;
    logic [SumPtWidth-1:0] pt_down;
    logic [ParticleCountWidth-1:0] count;
  } total_t;

  total_t total;
  total_t running_total;

  always_comb begin
    total = tag_first[2] ? '0 : running_total;
    for (int p = 0; p < Pairs; p++) begin
      total.pt = total.pt + SumPtWidth'(pairs[p].pt);
      total.pt_eta = total.pt_eta + SumPtEtaWidth'(pairs[p].pt_eta);
      total.pt_phi = total.pt_phi + SumPtPhiWidth'(pairs[p].pt_phi);
      total.pt_up = total.pt_up + SumPtWidth'(pairs[p].pt_up);
      total.pt_down = total.pt_down + SumPtWidth'(pairs[p].pt_down);
      total.count = total.count + ParticleCountWidth'(pairs[p].count);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid[2]) begin
      running_total <= total;
    end
    if (tag_valid[2] && tag_last[2]) begin
      sums.found <= tag_seed[2].found;
      sums.index <= tag_seed[2].index;
      sums.seed_eta <= tag_seed[2].eta;
      sums.seed_phi <= tag_seed[2].phi;
      sums.pt <= total.pt;
      sums.pt_eta <= total.pt_eta;
      sums.pt_phi <= total.pt_phi;
      sums.pt_up <= total.pt_up;
      sums.pt_down <= total.pt_down;
      sums.count <= total.count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid <= 1'b0;
    end else begin
      sums_valid <= tag_valid[2] && tag_last[2];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CANDIDATES == 32 || CANDIDATES == 64 || CANDIDATES == 128)
    else $fatal(1, "lpw_jet_sums: CANDIDATES must be 32, 64 or 128");
  end

  // a jet's four groups in consecutive cycles, first to last
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |-> !gathering);
  assert property (@(posedge clk) disable iff (!rst_n) !gathering |-> group == '0);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |=> !mask_valid [* 3]);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |=> $stable(
      seed
  ) [* 3] and $stable(
      in_cone
  ) [* 3]);
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_first[2] |-> tag_valid[2] ##1 (tag_valid[2] && !tag_first[2]) [* 2]
      ##1 (tag_valid[2] && !tag_first[2] && tag_last[2]));

  // the wrap masks are subsets of the members
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid |-> ((wrap_up | wrap_down) & ~in_cone) == '0 && (wrap_up & wrap_down) == '0);

  // a null jet sums nothing, a found one at least its seed
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid && !sums.found |->
      sums.pt == '0 && sums.pt_eta == '0 && sums.pt_phi == '0 && sums.count == '0);
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid && sums.found |->
      sums.count != '0 && sums.pt >= SumPtWidth'(sums.count));
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |->
      32'(sums.count) <= CANDIDATES && 32'(sums.pt_up) + 32'(sums.pt_down) <= 32'(sums.pt));
`endif

endmodule
