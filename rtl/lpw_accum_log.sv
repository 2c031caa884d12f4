module lpw_accum_log
  import lpw_pkg::*;
  import lpw_acc_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                                              term_ctx_valid,
    input ctx_t                                              term_ctx,
    input logic                                              term_valid,
    input logic                                              term_phase,
    input logic                                              term_first,
    input logic                                              term_last,
    input term_t [LANES-1:0][RefsPerCycle-1:0]               terms,
    input logic  [LANES-1:0][RefsPerCycle-1:0][ExpWidth-1:0] next_exps,

    output logic                                              alpha_ctx_valid,
    output ctx_t                                              alpha_ctx,
    output logic                                              alpha_valid,
    output logic                                              alpha_phase,
    output logic        [AlphaGroupWidth-1:0]                 alpha_group,
    output logic signed [ AlphaGroupSize-1:0][AlphaWidth-1:0] alphas
);

  localparam int unsigned Partials = 4;
  localparam int unsigned Groups = LANES / AlphaGroupSize;
  // the token and the first charged terms arrive together from the pair array
  localparam int unsigned PairLatency = 12;
  localparam int unsigned TimeTerm = TimeSwap + PairLatency;
  localparam int unsigned MergeLatency = 7;
  localparam int unsigned IssueCharged = TimeAlphaCharged - MergeLatency - TimeTerm;
  localparam int unsigned IssueNeutral = TimeAlphaNeutral - MergeLatency - TimeTerm;
  localparam int unsigned TokenOut = TimeAlphaCharged - TimeTerm;
  localparam int unsigned ScheduleEnd = IssueNeutral + Groups;
  localparam int unsigned TickWidth = $clog2(ScheduleEnd + 1);

  acc_t [LANES-1:0][Partials-1:0] handoff;

  logic busy;
  logic [TickWidth-1:0] tick;
  ctx_t ctx_held;

  logic charged_next;
  logic neutral_next;
  logic [AlphaGroupWidth-1:0] group_next;
  logic issue;
  logic issue_neutral;
  logic [AlphaGroupWidth-1:0] issue_group;
  (* keep *) logic [AlphaGroupSize-1:0] slot_issue;
  (* keep *) logic [AlphaGroupSize-1:0][AlphaGroupWidth-1:0] slot_group;

  acc_t [AlphaGroupSize-1:0][Partials-1:0] selected;
  acc_t [AlphaGroupSize-1:0][Partials-1:0] chosen;
  acc_order_t [AlphaGroupSize-1:0][Partials/2-1:0] chosen_orders;
  logic [MergeLatency-1:0] valid_pipe;
  logic [MergeLatency-1:0] phase_pipe;
  logic [MergeLatency-1:0][AlphaGroupWidth-1:0] group_pipe;

  // accumulator lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lpw_acc_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .terms(terms[lane]),
        .next_exps(next_exps[lane]),
        .term_valid(term_valid),
        .term_first(term_first),
        .term_last(term_last),
        .handoff(handoff[lane])
    );
  end

  // merge schedule from the token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      tick <= '0;
    end else if (term_ctx_valid) begin
      busy <= 1'b1;
      tick <= TickWidth'(1);
    end else if (busy) begin
      busy <= tick != TickWidth'(ScheduleEnd);
      tick <= tick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (term_ctx_valid) begin
      ctx_held <= term_ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_ctx_valid <= 1'b0;
    end else begin
      alpha_ctx_valid <= busy && tick == TickWidth'(TokenOut - 1);
    end
  end

  assign alpha_ctx = ctx_held;

  // The issue controls are decoded a tick early and registered, with a copy for
  // each slot, because each of them selects among every lane's hand-off.
  always_comb begin
    charged_next = busy && tick >= TickWidth'(IssueCharged - 1) &&
        tick < TickWidth'(IssueCharged - 1 + Groups);
    neutral_next = busy && tick >= TickWidth'(IssueNeutral - 1) &&
        tick < TickWidth'(IssueNeutral - 1 + Groups);
    group_next = neutral_next ? AlphaGroupWidth'(tick - TickWidth'(IssueNeutral - 1)) :
        AlphaGroupWidth'(tick - TickWidth'(IssueCharged - 1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue <= 1'b0;
      issue_neutral <= 1'b0;
      issue_group <= '0;
      slot_issue <= '0;
      slot_group <= '0;
    end else begin
      issue <= charged_next || neutral_next;
      issue_neutral <= neutral_next;
      issue_group <= group_next;
      slot_issue <= {AlphaGroupSize{charged_next || neutral_next}};
      slot_group <= {AlphaGroupSize{group_next}};
    end
  end

  // select eight lanes
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < AlphaGroupSize; slot++) begin
      if (slot_issue[slot]) begin
        selected[slot] <= handoff[slot_group[slot]*AlphaGroupSize+slot];
      end
    end
  end

  // order of the first adds of the merger, from the same lanes
  always_comb begin
    for (int slot = 0; slot < AlphaGroupSize; slot++) begin
      chosen[slot] = handoff[slot_group[slot]*AlphaGroupSize+slot];
    end
  end

  always_comb begin
    for (int slot = 0; slot < AlphaGroupSize; slot++) begin
      for (int pair = 0; pair < Partials / 2; pair++) begin
        chosen_orders[slot][pair] = acc_order(
          chosen[slot][2*pair].exp,
          1'b0,
          chosen[slot][2*pair+1].exp,
          1'b0,
          chosen[slot][2*pair].exp == '0,
          chosen[slot][2*pair+1].exp == '0,
          1'b0
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      phase_pipe <= '0;
      group_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[MergeLatency-2:0], issue};
      phase_pipe <= {phase_pipe[MergeLatency-2:0], issue_neutral};
      group_pipe <= {group_pipe[MergeLatency-2:0], issue_group};
    end
  end

  // merger and logarithm
  for (genvar slot = 0; slot < AlphaGroupSize; slot++) begin : g_merge
    lpw_merge_lane u_merge (
        .clk(clk),
        .partials(selected[slot]),
        .next_pair_orders(chosen_orders[slot]),
        .alpha(alphas[slot])
    );
  end

  assign alpha_valid = valid_pipe[MergeLatency-1];
  assign alpha_phase = phase_pipe[MergeLatency-1];
  assign alpha_group = group_pipe[MergeLatency-1];

`ifndef SYNTHESIS
  initial begin
    assert (LANES % AlphaGroupSize == 0 && LANES >= 2 * AlphaGroupSize && LANES <= MaxLanes)
    else $fatal(1, "unsupported LANES %0d", LANES);
  end

  a_token_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) term_ctx_valid |-> !busy);
  a_token_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_ctx_valid |-> term_first && term_valid && !term_phase);
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (term_first || term_last) |-> term_valid);
  a_neutral_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_first && term_phase |-> busy && tick == TickWidth'(TimeNeutralLoad - TimeSwap));
  logic [1:0] last_before;

  always_ff @(posedge clk) begin
    last_before <= {last_before[0], term_last};
  end

  a_handoff_before_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> last_before == '0);
  logic [LANES-1:0][RefsPerCycle-1:0][ExpWidth-1:0] next_exps_before;

  always_ff @(posedge clk) begin
    next_exps_before <= next_exps;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_stream
      a_exp_sent_ahead :
      assert property (@(posedge clk) disable iff (!rst_n)
          terms[lane][stream].exp == next_exps_before[lane][stream]);
    end
  end
`endif

endmodule
