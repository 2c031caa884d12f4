module lpw_jet_cluster
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates,
    parameter int unsigned JETS = MaxJets
) (
    input logic clk,
    input logic rst_n,

    input logic                      swap,
    input entry_t   [CANDIDATES-1:0] list,
    // the constituent cut was applied before the sorter
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output entry_t [CANDIDATES-1:0] store,

    output logic                   mask_valid,
    output seed_t                  seed,
    output logic  [CANDIDATES-1:0] in_cone,
    output logic  [CANDIDATES-1:0] wrap_up,
    output logic  [CANDIDATES-1:0] wrap_down,

    output logic                          counts_valid,
    output logic                          seeds_left,
    output logic [ParticleCountWidth-1:0] clustered
);

  localparam int unsigned LoopSteps = LoopStages * JETS;
  localparam int unsigned CountStep = LoopStages * MaxJets;
  localparam int unsigned LastStep = CountStep + 1;
  localparam int unsigned StepWidth = $clog2(LastStep + 1);
  localparam int unsigned DistanceWidth = 9;
  localparam int unsigned DetaSqWidth = 2 * DistanceWidth;
  localparam int unsigned DphiSqWidth = 2 * DphiWidth - 2;
  localparam int unsigned ConeDr2Width = DphiSqWidth + 1;
  localparam int unsigned RawPhiWidth = PhiWidth + 1;
  localparam logic signed [RawPhiWidth-1:0] HalfTurn = RawPhiWidth'(PhiHalfTurn);
  localparam logic signed [RawPhiWidth-1:0] FullTurn = RawPhiWidth'(PhiTurn);
  localparam int unsigned CountGroups = 4;
  localparam int unsigned CountGroupSlots = CANDIDATES / CountGroups;
  localparam int unsigned GroupCountWidth = $clog2(CountGroupSlots + 1);

  typedef enum logic [1:0] {
    StageSelect,
    StageDelta,
    StageSquare,
    StageCompare
  } stage_e;

  // loop sequence, step 0 in cycle 91
  logic running;
  logic [StepWidth-1:0] step;
  logic looping;
  stage_e stage;
  logic [JetIndexWidth-1:0] jet;
  logic commit;

  assign looping = running && step < StepWidth'(LoopSteps);
  assign stage = stage_e'(step[1:0]);
  assign jet = JetIndexWidth'(step >> 2);
  assign commit = looping && stage == StageCompare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
    end else if (swap) begin
      running <= 1'b1;
      step <= '0;
    end else if (running) begin
      if (step == StepWidth'(LastStep)) begin
        running <= 1'b0;
        step <= '0;
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  // event store
  logic [ CANDIDATES-1:0] seedable;
  logic [ConeR2Width-1:0] cone_r2;

  always_ff @(posedge clk) begin
    if (swap) begin
      store   <= list;
      cone_r2 <= cfg.cone_r2;
      for (int i = 0; i < CANDIDATES; i++) begin
        seedable[i] <= list[i].valid && list[i].particle.pt >= cfg.seed_pt;
      end
    end
  end

  logic [CANDIDATES-1:0] unused;
  logic [CANDIDATES-1:0] cone_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused <= '0;
    end else if (swap) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        unused[i] <= list[i].valid;
      end
    end else if (commit) begin
      unused <= unused & ~cone_hit;
    end
  end

  // stage 1: first unused slot and its coordinates
  logic [CANDIDATES-1:0] first_unused;
  logic [  EtaWidth-1:0] first_eta;
  logic [  PhiWidth-1:0] first_phi;

  always_comb begin
    logic [CANDIDATES-1:0] reach;
    reach = unused;
    for (int span = 1; span < CANDIDATES; span *= 2) begin
      reach = reach | (reach << span);
    end
    first_unused = unused & ~(reach << 1);

    first_eta = '0;
    first_phi = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      first_eta = first_eta | ({EtaWidth{first_unused[i]}} & store[i].particle.eta);
      first_phi = first_phi | ({PhiWidth{first_unused[i]}} & store[i].particle.phi);
    end
  end

  // Every seed register holds for the whole iteration, so the lanes below read
  // it in any of the three later cycles.
  logic pick_found;
  logic [JetIndexWidth-1:0] pick_jet;
  logic signed [EtaWidth-1:0] pick_eta;
  logic signed [PhiWidth-1:0] pick_phi;

  always_ff @(posedge clk) begin
    if (looping && stage == StageSelect) begin
      pick_found <= |(first_unused & seedable);
      pick_jet   <= jet;
      pick_eta   <= first_eta;
      pick_phi   <= first_phi;
    end
  end

  // stage 2: differences and phi wrap
  // An eta distance of 363 or more puts a lane outside the largest cone
  // (cone_r2 below 2^17), so the distance saturates at 511 and its square
  // needs nine bits.
  logic [CANDIDATES-1:0][DistanceWidth-1:0] eta_distance;
  logic [CANDIDATES-1:0][DphiWidth-1:0] dphi;
  logic [CANDIDATES-1:0] lane_up;
  logic [CANDIDATES-1:0] lane_down;

  always_ff @(posedge clk) begin
    for (int i = 0; i < CANDIDATES; i++) begin
      logic signed [DetaWidth-1:0] ahead;
      logic signed [DetaWidth-1:0] behind;
      logic [DetaWidth-1:0] distance;
      logic signed [RawPhiWidth-1:0] raw;

      ahead = DetaWidth'(store[i].particle.eta) - DetaWidth'(pick_eta);
      behind = DetaWidth'(pick_eta) - DetaWidth'(store[i].particle.eta);
      distance = ahead < 0 ? behind : ahead;
      eta_distance[i] <= distance >> DistanceWidth != '0 ? '1 : DistanceWidth'(distance);

      raw = RawPhiWidth'(store[i].particle.phi) - RawPhiWidth'(pick_phi);
      lane_down[i] <= raw >= HalfTurn;
      lane_up[i]   <= raw < -HalfTurn;
      if (raw >= HalfTurn) begin
        dphi[i] <= DphiWidth'(raw - FullTurn);
      end else if (raw < -HalfTurn) begin
        dphi[i] <= DphiWidth'(raw + FullTurn);
      end else begin
        dphi[i] <= DphiWidth'(raw);
      end
    end
  end

  // stage 3: squares
  logic [CANDIDATES-1:0][DetaSqWidth-1:0] deta_sq;
  logic [CANDIDATES-1:0][DphiSqWidth-1:0] dphi_sq;

  always_ff @(posedge clk) begin
    for (int i = 0; i < CANDIDATES; i++) begin
      deta_sq[i] <= eta_distance[i] * eta_distance[i];
      dphi_sq[i] <= DphiSqWidth'($signed(dphi[i]) * $signed(dphi[i]));
    end
  end

  // stage 4: cone test
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      logic [ConeDr2Width-1:0] dr2;
      dr2 = ConeDr2Width'(deta_sq[i]) + ConeDr2Width'(dphi_sq[i]);
      cone_hit[i] = unused[i] && pick_found && dr2 <= ConeDr2Width'(cone_r2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid <= 1'b0;
    end else begin
      mask_valid <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      in_cone <= cone_hit;
      wrap_up <= cone_hit & lane_up;
      wrap_down <= cone_hit & lane_down;
      seed.found <= pick_found;
      seed.index <= pick_jet;
      seed.eta <= pick_found ? pick_eta : '0;
      seed.phi <= pick_found ? pick_phi : '0;
    end
  end

  // event counts, at the same steps for every JETS
  logic count_left;
  logic [CountGroups-1:0][GroupCountWidth-1:0] group_used;

  always_ff @(posedge clk) begin
    if (running && step == StepWidth'(CountStep)) begin
      count_left <= |(unused & seedable);
      for (int g = 0; g < CountGroups; g++) begin
        logic [GroupCountWidth-1:0] used;
        used = '0;
        for (int i = 0; i < CountGroupSlots; i++) begin
          used = used + GroupCountWidth'(store[g*CountGroupSlots+i].valid
              && !unused[g*CountGroupSlots+i]);
        end
        group_used[g] <= used;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_valid <= 1'b0;
      seeds_left <= 1'b0;
      clustered <= '0;
    end else begin
      counts_valid <= running && step == StepWidth'(LastStep);
      if (running && step == StepWidth'(LastStep)) begin
        logic [ParticleCountWidth-1:0] total;
        total = '0;
        for (int g = 0; g < CountGroups; g++) begin
          total = total + ParticleCountWidth'(group_used[g]);
        end
        seeds_left <= count_left;
        clustered  <= total;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CANDIDATES >= 4 && CANDIDATES <= MaxCandidates && CANDIDATES % 4 == 0)
    else
      $fatal(1, "lpw_jet_cluster: CANDIDATES must be a multiple of 4 from 4 to %0d", MaxCandidates);
    assert (JETS >= 2 && JETS <= MaxJets && JETS % 2 == 0)
    else $fatal(1, "lpw_jet_cluster: JETS must be even, from 2 to %0d", MaxJets);
  end

  function automatic bit list_ordered(input entry_t [CANDIDATES-1:0] entries);
    for (int i = 1; i < CANDIDATES; i++) begin
      if (entries[i].valid && !entries[i-1].valid) return 1'b0;
      if (entries[i].valid && entries[i].particle.pt > entries[i-1].particle.pt) return 1'b0;
    end
    return 1'b1;
  endfunction

  // one event at a time, its list valid from slot 0 and ordered by pt
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !running);
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> list_ordered(list));

  // one mask every four cycles, JETS of them an event
  int masks_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      masks_seen <= 0;
    end else if (swap) begin
      masks_seen <= 0;
    end else if (mask_valid) begin
      masks_seen <= masks_seen + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |=> !mask_valid [* 3]);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |-> $past(looping));
  assert property (@(posedge clk) disable iff (!rst_n) counts_valid |-> masks_seen == JETS);

  // a member is unused and valid, a found seed takes at least itself, a null takes nothing
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (cone_hit & ~unused) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) commit && pick_found |-> cone_hit != '0);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid && !seed.found |->
      in_cone == '0 && seed.eta == '0 && seed.phi == '0);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |->
      (wrap_up & wrap_down) == '0 && ((wrap_up | wrap_down) & ~in_cone) == '0);

  // a null jet ends the seeds of the event
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !pick_found |-> (unused & seedable) == '0);

  // counts bounded by the kept particles
  function automatic logic [CANDIDATES-1:0] store_valid();
    for (int i = 0; i < CANDIDATES; i++) store_valid[i] = store[i].valid;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      counts_valid |-> 32'(clustered) <= $countones(
      store_valid()
  ));
`endif

endmodule
