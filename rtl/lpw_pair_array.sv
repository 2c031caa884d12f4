module lpw_pair_array
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                       ctx_valid,
    input ctx_t                       ctx,
    input logic                       target_load,
    input logic                       target_phase,
    input target_t [       LANES-1:0] targets,
    input logic                       ref_valid,
    input logic                       ref_phase,
    input ref_t    [RefsPerCycle-1:0] refs,

    output logic                                              term_ctx_valid,
    output ctx_t                                              term_ctx,
    output logic                                              term_valid,
    output logic                                              term_phase,
    output logic                                              term_first,
    output logic                                              term_last,
    output logic  [LANES-1:0][RefsPerCycle-1:0][ExpWidth-1:0] next_exps,
    output term_t [LANES-1:0][RefsPerCycle-1:0]               terms
);

  localparam int unsigned PhaseCycles = LANES / RefsPerCycle;
  localparam int unsigned CycleWidth = $clog2(PhaseCycles);
  // register stages from the reference inputs to the terms
  localparam int unsigned Latency = 12;
  localparam int unsigned FanoutStages = 2;
  // the pt squared path joins the lanes at their multiply, through the branch
  // registers and a copy in each lane
  localparam int unsigned PtJoin = 9;
  localparam int unsigned PtDelay = PtJoin - FanoutStages;
  localparam int unsigned LeafLanes = 4;
  localparam int unsigned BranchLeaves = 4;
  localparam int unsigned Leaves = LANES / LeafLanes;
  localparam int unsigned Branches = (Leaves + BranchLeaves - 1) / BranchLeaves;

  typedef struct packed {
    logic [Dr2Width-1:0] r0_sq;
    logic [Dr2Width-1:0] rmin_sq;
  } window_t;

  logic [CycleWidth-1:0] cycle;
  logic ref_first;
  logic ref_last;
  logic [Latency-1:0] valid_pipe;
  logic [Latency-1:0] phase_pipe;
  logic [Latency-1:0] first_pipe;
  logic [Latency-1:0] last_pipe;
  logic [Latency-1:0] ctx_pipe;
  ctx_t ctx_held;

  window_t window;
  (* keep *) window_t [Branches-1:0] branch_window;
  (* keep *) window_t [Leaves-1:0] leaf_window;

  target_t [RefsPerCycle-1:0] ref_points;
  (* keep *) logic [Branches-1:0][RefsPerCycle-1:0] branch_valid;
  (* keep *) logic [Leaves-1:0][RefsPerCycle-1:0] leaf_valid;
  (* keep *) target_t [Branches-1:0][RefsPerCycle-1:0] branch_points;
  (* keep *) target_t [Leaves-1:0][RefsPerCycle-1:0] leaf_points;
  target_t [Leaves-1:0][RefsPerCycle-1:0] lane_points;

  term_t [PtDelay-1:0][RefsPerCycle-1:0] pt_delay;
  (* keep *) term_t [Branches-1:0][RefsPerCycle-1:0] branch_pt;

  target_t [LANES-1:0] targets_held;
  logic target_update;

  // phase marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else if (ref_valid) begin
      cycle <= ref_last ? '0 : cycle + 1'b1;
    end
  end

  assign ref_first = ref_valid && cycle == '0;
  assign ref_last  = ref_valid && cycle == CycleWidth'(PhaseCycles - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      phase_pipe <= '0;
      first_pipe <= '0;
      last_pipe <= '0;
      ctx_pipe <= '0;
      target_update <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[Latency-2:0], ref_valid};
      phase_pipe <= {phase_pipe[Latency-2:0], ref_phase};
      first_pipe <= {first_pipe[Latency-2:0], ref_first};
      last_pipe <= {last_pipe[Latency-2:0], ref_last};
      ctx_pipe <= {ctx_pipe[Latency-2:0], ctx_valid};
      target_update <= target_load;
    end
  end

  assign term_valid = valid_pipe[Latency-1];
  assign term_phase = phase_pipe[Latency-1];
  assign term_first = first_pipe[Latency-1];
  assign term_last = last_pipe[Latency-1];
  assign term_ctx_valid = ctx_pipe[Latency-1];
  assign term_ctx = ctx_held;

  // event context and window
  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      ctx_held <= ctx;
      window   <= '{r0_sq: ctx.cfg.r0_sq, rmin_sq: ctx.cfg.rmin_sq};
    end
  end

  // targets wait a cycle so that the last references of a phase still see their own
  always_ff @(posedge clk) begin
    if (target_load) begin
      targets_held <= targets;
    end
  end

  // reference broadcast, registered twice and replicated
  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_ref_in
    assign ref_points[stream] = '{
            valid: ref_valid && refs[stream].valid,
            eta: refs[stream].eta,
            phi: refs[stream].phi
        };
  end

  for (genvar branch = 0; branch < Branches; branch++) begin : g_branch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        branch_valid[branch] <= '0;
      end else begin
        for (int stream = 0; stream < RefsPerCycle; stream++) begin
          branch_valid[branch][stream] <= ref_points[stream].valid;
        end
      end
    end

    always_ff @(posedge clk) begin
      branch_points[branch] <= ref_points;
      branch_window[branch] <= window;
      branch_pt[branch] <= pt_delay[PtDelay-1];
    end
  end

  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        leaf_valid[leaf] <= '0;
      end else begin
        leaf_valid[leaf] <= branch_valid[leaf/BranchLeaves];
      end
    end

    always_ff @(posedge clk) begin
      leaf_points[leaf] <= branch_points[leaf/BranchLeaves];
      leaf_window[leaf] <= branch_window[leaf/BranchLeaves];
    end

    for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_stream
      assign lane_points[leaf][stream] = '{
              valid: leaf_valid[leaf][stream],
              eta: leaf_points[leaf][stream].eta,
              phi: leaf_points[leaf][stream].phi
          };
    end
  end

  // pt squared, delayed once for all lanes
  always_ff @(posedge clk) begin
    for (int stream = 0; stream < RefsPerCycle; stream++) begin
      pt_delay[0][stream] <= refs[stream].pt_sq;
    end
    for (int stage = 1; stage < PtDelay; stage++) begin
      pt_delay[stage] <= pt_delay[stage-1];
    end
  end

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lpw_pair_lane u_lane (
        .clk(clk),
        .target_update(target_update),
        .target_next(targets_held[lane]),
        .points(lane_points[lane/LeafLanes]),
        .pt_sq(branch_pt[lane/(LeafLanes*BranchLeaves)]),
        .r0_sq(leaf_window[lane/LeafLanes].r0_sq),
        .rmin_sq(leaf_window[lane/LeafLanes].rmin_sq),
        .next_exps(next_exps[lane]),
        .terms(terms[lane])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (LANES % (2 * LeafLanes) == 0 && LANES >= 16 && LANES <= MaxLanes)
    else $fatal(1, "unsupported LANES %0d", LANES);
  end

  a_ctx_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> ref_first && !ref_phase && target_load && !target_phase);
  a_load_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_load |-> ref_first && ref_phase == target_phase);
  a_first_has_load :
  assert property (@(posedge clk) disable iff (!rst_n) ref_first |-> target_load);
  logic ref_phase_before;

  always_ff @(posedge clk) begin
    ref_phase_before <= ref_phase;
  end

  a_phase_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_valid && !ref_last |=> ref_valid && ref_phase == ref_phase_before);
`endif

endmodule
