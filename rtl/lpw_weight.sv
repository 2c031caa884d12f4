module lpw_weight
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                        stats_valid,
    input ctx_t                        stats_ctx,
    input region_stats_t [Regions-1:0] stats,

    input logic                       copy_valid,
    input logic                       copy_phase,
    input logic  [CopyGroupWidth-1:0] copy_group,
    input copy_t [     CopyWidth-1:0] copies,

    input logic                                              alpha_valid,
    input logic                                              alpha_phase,
    input logic        [AlphaGroupWidth-1:0]                 alpha_group,
    input logic signed [ AlphaGroupSize-1:0][AlphaWidth-1:0] alphas,

    input logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] cdf_table,

    output logic claim_valid,
    output ctx_t claim_ctx,

    output logic                               neutral_valid,
    output logic         [AlphaGroupWidth-1:0] neutral_group,
    output neutral_out_t [ AlphaGroupSize-1:0] neutrals
);

  localparam int unsigned Groups = LANES / AlphaGroupSize;
  localparam int unsigned LaneStages = TimeWeightOut - TimeClaim;

  // neutral copy and alphas of the event
  logic [LANES-1:0] slot_valid;
  logic [LANES-1:0][RegionWidth-1:0] slot_region;
  cand_t [LANES-1:0] slot_word;
  logic [LANES-1:0][AlphaWidth-1:0] slot_alpha;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else if (copy_valid && copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        slot_valid[CopyWidth*int'(copy_group)+k] <= copies[k].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid && copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        slot_region[CopyWidth*int'(copy_group)+k] <= copies[k].region;
        slot_word[CopyWidth*int'(copy_group)+k]   <= copies[k].word;
      end
    end
    if (alpha_valid && alpha_phase) begin
      for (int k = 0; k < AlphaGroupSize; k++) begin
        slot_alpha[AlphaGroupSize*int'(alpha_group)+k] <= alphas[k];
      end
    end
  end

  // statistics and configuration of the event
  region_stats_t [Regions-1:0] event_stats;
  ctx_t event_ctx;
  logic [Regions-1:0][WeightWidth-1:0] weight_cut;
  logic [Regions-1:0][PtWidth-1:0] pt_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_stats <= '0;
      event_ctx   <= '0;
      claim_valid <= 1'b0;
    end else begin
      claim_valid <= stats_valid;
      if (stats_valid) begin
        event_stats <= stats;
        event_ctx   <= stats_ctx;
      end
    end
  end

  assign claim_ctx = event_ctx;

  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      weight_cut[r] = event_ctx.cfg.region[r].weight_cut;
      pt_cut[r] = event_ctx.cfg.region[r].pt_cut;
    end
  end

  // eight neutrals a cycle, fetched from the buffers one cycle ahead of the lanes
  logic fetch_busy;
  logic [AlphaGroupWidth-1:0] fetch_group;
  logic fetch_valid;
  logic [AlphaGroupWidth-1:0] fetch_index;
  logic reading;
  logic [AlphaGroupWidth-1:0] read_group;
  logic [LaneStages:1] stage_valid;
  logic [LaneStages:1][AlphaGroupWidth-1:0] stage_group;

  assign fetch_valid = stats_valid || fetch_busy;
  assign fetch_index = stats_valid ? '0 : fetch_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy <= 1'b0;
      fetch_group <= '0;
      reading <= 1'b0;
      read_group <= '0;
      stage_valid <= '0;
      stage_group <= '0;
    end else begin
      if (fetch_valid) begin
        fetch_group <= fetch_index + 1'b1;
        fetch_busy  <= fetch_index != AlphaGroupWidth'(Groups - 1);
      end
      reading <= fetch_valid;
      read_group <= fetch_index;
      stage_valid <= {stage_valid[LaneStages-1:1], reading};
      stage_group <= {stage_group[LaneStages-1:1], read_group};
    end
  end

  logic [AlphaGroupSize-1:0] lane_cut;
  neutral_out_t [AlphaGroupSize-1:0] lane_result;
  logic [CdfEntries-1:0][WeightWidth-1:0] table_entries;

  assign table_entries = cdf_table[event_ctx.cfg.cdf_bank];

  for (genvar k = 0; k < AlphaGroupSize; k++) begin : g_lane
    localparam int unsigned Lane = k;
    logic [$clog2(LANES)-1:0] slot;
    logic signed [AlphaWidth-1:0] lane_alpha;
    cand_t lane_word;
    logic lane_valid;
    logic [RegionWidth-1:0] lane_region;

    assign slot = ($clog2(LANES))'(AlphaGroupSize * int'(fetch_index) + Lane);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_valid <= 1'b0;
      end else begin
        lane_valid <= fetch_valid && slot_valid[slot];
      end
    end

    always_ff @(posedge clk) begin
      if (fetch_valid) begin
        lane_alpha  <= slot_alpha[slot];
        lane_word   <= slot_word[slot];
        lane_region <= slot_region[slot];
      end
    end

    lpw_weight_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .alpha(lane_alpha),
        .word(lane_word),
        .slot_valid(lane_valid),
        .region(lane_region),
        .stats(event_stats),
        .weight_cut(weight_cut),
        .pt_cut(pt_cut),
        .table_entries(table_entries),
        .result(lane_result[k]),
        .cut(lane_cut[k])
    );
  end

  assign neutral_valid = stage_valid[LaneStages];
  assign neutral_group = stage_group[LaneStages];

  always_comb begin
    for (int k = 0; k < AlphaGroupSize; k++) begin
      neutrals[k].keep = neutral_valid && lane_result[k].keep;
      neutrals[k].word = lane_result[k].word;
    end
  end

`ifndef SYNTHESIS
  // the buffers are not rewritten while they are read
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid && copy_phase |-> !reading && !stats_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      alpha_valid && alpha_phase |-> !reading && !stats_valid);
  assert property (@(posedge clk) disable iff (!rst_n) stats_valid |-> !reading && !fetch_busy);
  assert property (@(posedge clk) disable iff (!rst_n) stats_valid |-> stage_valid == '0);

  // weights lie in [0, 1]
  for (genvar k = 0; k < AlphaGroupSize; k++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        neutral_valid && neutrals[k].keep |-> neutrals[k].word.weight <= WeightOne);
    assert property (@(posedge clk) disable iff (!rst_n)
        neutral_valid |-> !(neutrals[k].keep && lane_cut[k]));
  end
`endif

endmodule
