module lpw_tau_sums
  import lpw_tau_pkg::*;
#(
    parameter int unsigned PARTICLES = MaxParticles,
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic                                           half_valid,
    input logic                                           half_first,
    input logic       [CentreIndexWidth-1:0]              half_index,
    input logic                                           half_found,
    input list_item_t                                     half_item,
    input logic       [     PARTICLES/2-1:0][PtWidth-1:0] inner_pt,
    input logic       [     PARTICLES/2-1:0][PtWidth-1:0] annulus_pt,
    input logic       [     PARTICLES/2-1:0]              inner_charged,
    input logic       [         MaxList-1:0]              seed_hits,

    output logic         sums_valid,
    output centre_sums_t sums
);

  // Builds with fewer particles pad the tree with zero lanes, so that the
  // sums leave at the same cycle for every PARTICLES.
  localparam int unsigned Lanes = PARTICLES / 2;
  localparam int unsigned TreeLanes = MaxParticles / 2;
  localparam int unsigned Quads = TreeLanes / 4;
  localparam int unsigned Groups = Quads / 4;
  localparam int unsigned Pairs = Groups / 2;
  localparam int unsigned TreeStages = 4;
  localparam int unsigned QuadPtWidth = PtWidth + 2;
  localparam int unsigned GroupPtWidth = PtWidth + 4;
  localparam int unsigned PairPtWidth = PtWidth + 5;
  localparam int unsigned HalfPtWidth = PtWidth + 6;
  localparam int unsigned QuadCountWidth = 3;
  localparam int unsigned GroupCountWidth = 5;
  localparam int unsigned PairCountWidth = 6;
  localparam int unsigned HalfCountWidth = 7;

  typedef struct packed {
    logic [QuadPtWidth-1:0] inner;
    logic [QuadPtWidth-1:0] annulus;
    logic [QuadCountWidth-1:0] charged;
  } quad_t;

  typedef struct packed {
    logic [GroupPtWidth-1:0] inner;
    logic [GroupPtWidth-1:0] annulus;
    logic [GroupCountWidth-1:0] charged;
  } group_t;

  typedef struct packed {
    logic [PairPtWidth-1:0] inner;
    logic [PairPtWidth-1:0] annulus;
    logic [PairCountWidth-1:0] charged;
  } pair_t;

  typedef struct packed {
    logic [HalfPtWidth-1:0] inner;
    logic [HalfPtWidth-1:0] annulus;
    logic [HalfCountWidth-1:0] charged;
  } half_t;

  typedef struct packed {
    logic first;
    logic [CentreIndexWidth-1:0] index;
    logic found;
    list_item_t item;
    logic [MaxList-1:0] seed_hits;
  } tag_t;

  // centre tags beside the tree
  logic [TreeStages:1] tag_valid;
  tag_t [TreeStages:1] tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[TreeStages-1:1], half_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag <= {tag[TreeStages-1:1], {half_first, half_index, half_found, half_item, seed_hits}};
  end

  // stage 1: four lanes to one
  logic [TreeLanes-1:0][PtWidth-1:0] lane_inner;
  logic [TreeLanes-1:0][PtWidth-1:0] lane_annulus;
  logic [TreeLanes-1:0] lane_charged;

  always_comb begin
    lane_inner = '0;
    lane_annulus = '0;
    lane_charged = '0;
    lane_inner[Lanes-1:0] = inner_pt;
    lane_annulus[Lanes-1:0] = annulus_pt;
    lane_charged[Lanes-1:0] = inner_charged;
  end

  quad_t [Quads-1:0] quads;

  always_ff @(posedge clk) begin
    for (int q = 0; q < Quads; q++) begin
      quad_t sum;
      sum = '0;
      for (int l = 4 * q; l < 4 * q + 4; l++) begin
        sum.inner   = sum.inner + QuadPtWidth'(lane_inner[l]);
        sum.annulus = sum.annulus + QuadPtWidth'(lane_annulus[l]);
        sum.charged = sum.charged + QuadCountWidth'(lane_charged[l]);
      end
      quads[q] <= sum;
    end
  end

  // stage 2: four quads to one
  group_t [Groups-1:0] groups;

  always_ff @(posedge clk) begin
    for (int g = 0; g < Groups; g++) begin
      group_t sum;
      sum = '0;
      for (int q = 4 * g; q < 4 * g + 4; q++) begin
        sum.inner   = sum.inner + GroupPtWidth'(quads[q].inner);
        sum.annulus = sum.annulus + GroupPtWidth'(quads[q].annulus);
        sum.charged = sum.charged + GroupCountWidth'(quads[q].charged);
      end
      groups[g] <= sum;
    end
  end

  // stage 3: four groups to two
  pair_t [Pairs-1:0] pairs;

  always_ff @(posedge clk) begin
    for (int p = 0; p < Pairs; p++) begin
      pairs[p].inner <= PairPtWidth'(groups[2*p].inner) + PairPtWidth'(groups[2*p+1].inner);
      pairs[p].annulus <= PairPtWidth'(groups[2*p].annulus) + PairPtWidth'(groups[2*p+1].annulus);
      pairs[p].charged <= PairCountWidth'(groups[2*p].charged)
          + PairCountWidth'(groups[2*p+1].charged);
    end
  end

  // stage 4: the half's sums
  half_t half;

  always_ff @(posedge clk) begin
    half.inner   <= HalfPtWidth'(pairs[0].inner) + HalfPtWidth'(pairs[1].inner);
    half.annulus <= HalfPtWidth'(pairs[0].annulus) + HalfPtWidth'(pairs[1].annulus);
    half.charged <= HalfCountWidth'(pairs[0].charged) + HalfCountWidth'(pairs[1].charged);
  end

  // join: the first half waits for the second
  half_t first_half;
  logic [MaxList-1:0] first_hits;
  logic joining;

  assign joining = tag_valid[TreeStages] && !tag[TreeStages].first;

  always_ff @(posedge clk) begin
    if (tag_valid[TreeStages] && tag[TreeStages].first) begin
      first_half <= half;
      first_hits <= tag[TreeStages].seed_hits;
    end
  end

  always_ff @(posedge clk) begin
    if (joining) begin
      sums.index <= tag[TreeStages].index;
      sums.found <= tag[TreeStages].found;
      sums.item <= tag[TreeStages].item;
      sums.inner_pt <= SumPtWidth'(first_half.inner) + SumPtWidth'(half.inner);
      sums.inner_charged <= ChargedCountWidth'(first_half.charged)
          + ChargedCountWidth'(half.charged);
      sums.annulus_pt <= SumPtWidth'(first_half.annulus) + SumPtWidth'(half.annulus);
      sums.seed_hits <= first_hits | tag[TreeStages].seed_hits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid <= 1'b0;
    end else begin
      sums_valid <= joining;
    end
  end

`ifndef SYNTHESIS
  localparam logic [MaxList-1:0] ListBits = MaxList'((1 << LIST) - 1);

  initial begin
    assert (PARTICLES == 32 || PARTICLES == 64 || PARTICLES == 128)
    else $fatal(1, "lpw_tau_sums: PARTICLES must be 32, 64 or 128");
    assert (LIST == 4 || LIST == 8 || LIST == 16)
    else $fatal(1, "lpw_tau_sums: LIST must be 4, 8 or 16");
    assert (Pairs == 2 && HalfPtWidth < SumPtWidth && 2 ** HalfCountWidth > TreeLanes)
    else $fatal(1, "lpw_tau_sums: the tree must take 64 lanes to one in four stages");
  end

  // two halves of one centre in consecutive cycles, the first marked
  assert property (@(posedge clk) disable iff (!rst_n) half_valid && half_first |=>
      half_valid && !half_first && $stable(
      half_index
  ) && $stable(
      half_found
  ) && $stable(
      half_item
  ));
  assert property (@(posedge clk) disable iff (!rst_n) half_valid && !half_first |-> $past(
      half_valid && half_first
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && !half_found |->
      inner_pt == '0 && annulus_pt == '0 && inner_charged == '0 && seed_hits == '0);

  // a centre every two cycles, in index order, six cycles after its first half
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && half_first |-> ##(TreeStages + 2) sums_valid && sums.index == $past(
      half_index, TreeStages + 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |=> !sums_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && sums.index != CentreIndexWidth'(Centres - 1) |=> ##1
      sums_valid && sums.index == $past(
      sums.index, 2
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid && sums.index != '0 |-> $past(
      sums_valid, 2
  ));

  // a null centre sums nothing; a found one holds at least itself
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid && !sums.found |->
      sums.item == '0 && sums.inner_pt == '0 && sums.inner_charged == '0 &&
      sums.annulus_pt == '0 && sums.seed_hits == '0);
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid && sums.found |->
      sums.inner_pt >= SumPtWidth'(sums.item.particle.pt) && 32'(sums.inner_charged) <= PARTICLES
      && 32'(sums.inner_charged) >= 32'(ChargedTypes[sums.item.particle.kind]));

  // a seed centre holds its own seed, a target centre no seed
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && sums.found && sums.index < CentreIndexWidth'(MaxList) |->
      sums.seed_hits[sums.index[ListIndexWidth-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && sums.index >= CentreIndexWidth'(MaxList) |-> sums.seed_hits == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid |-> (sums.seed_hits & ~ListBits) == '0);
`endif

endmodule
