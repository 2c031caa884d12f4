module lpw_jet_cluster_formal
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = 4,
    parameter int unsigned JETS = 2,
    parameter int unsigned PT_BITS = 2
) (
    input logic clk,
    input logic reset_request,

    input logic                                swap,
    input logic [ CANDIDATES-1:0]              slot_valid,
    input logic [ CANDIDATES-1:0][PT_BITS-1:0] slot_pt,
    input logic [ CANDIDATES-1:0][        4:0] slot_eta,
    input logic [ CANDIDATES-1:0][        5:0] slot_phi,
    input logic [ConeR2Width-1:0]              cone_r2,
    input logic [    PT_BITS-1:0]              seed_pt
);

  localparam int unsigned AgeWidth = 7;
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(SlotCycles);

  entry_t [CANDIDATES-1:0] list;
  jet_cfg_t cfg;
  entry_t [CANDIDATES-1:0] store;
  logic mask_valid;
  seed_t seed;
  logic [CANDIDATES-1:0] in_cone;
  logic [CANDIDATES-1:0] wrap_up;
  logic [CANDIDATES-1:0] wrap_down;
  logic counts_valid;
  logic seeds_left;
  logic [ParticleCountWidth-1:0] clustered;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // cycles since the last swap, stopped at the slot length
  logic [AgeWidth-1:0] swap_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_age <= AgeMax;
    end else if (swap) begin
      swap_age <= AgeWidth'(1);
    end else if (swap_age != AgeMax) begin
      swap_age <= swap_age + 1'b1;
    end
  end

  // Coordinates come from a few bands, so that every distance class of the full-width
  // arithmetic is reached: near the seed, at the edge of the largest cone (362 units),
  // across the eta range, and across the phi wrap, illegal phi included.
  function automatic logic signed [EtaWidth-1:0] eta_value(input logic [4:0] code);
    case (code[4:3])
      2'd0: return EtaWidth'(-4) + EtaWidth'(code[2:0]);
      2'd1: return EtaWidth'(356) + EtaWidth'(code[2:0]);
      2'd2: return EtaWidth'(-2048) + EtaWidth'(code[2:0]);
      default: return EtaWidth'(2040) + EtaWidth'(code[2:0]);
    endcase
  endfunction

  function automatic logic signed [PhiWidth-1:0] phi_value(input logic [5:0] code);
    case (code[5:3])
      3'd0: return PhiWidth'(-4) + PhiWidth'(code[2:0]);
      3'd1: return PhiWidth'(356) + PhiWidth'(code[2:0]);
      3'd2: return PhiWidth'(-364) + PhiWidth'(code[2:0]);
      3'd3: return PhiWidth'(-720) + PhiWidth'(code[2:0]);
      3'd4: return PhiWidth'(712) + PhiWidth'(code[2:0]);
      3'd5: return PhiWidth'(-1024) + PhiWidth'(code[2:0]);
      3'd6: return PhiWidth'(1016) + PhiWidth'(code[2:0]);
      default: return PhiWidth'(-724) + PhiWidth'(code[2:0]);
    endcase
  endfunction

  always_comb begin
    list = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      list[i].valid = slot_valid[i];
      list[i].particle.pt = PtWidth'(slot_pt[i]);
      list[i].particle.eta = eta_value(slot_eta[i]);
      list[i].particle.phi = phi_value(slot_phi[i]);
    end
    cfg = '0;
    cfg.cone_r2 = cone_r2;
    cfg.seed_pt = PtWidth'(seed_pt);
  end

  // band codes of the loaded event, so that induction keeps to the same values
  logic [CANDIDATES-1:0][4:0] event_eta;
  logic [CANDIDATES-1:0][5:0] event_phi;

  always_ff @(posedge clk) begin
    if (swap) begin
      event_eta <= slot_eta;
      event_phi <= slot_phi;
    end
  end

  // one swap a slot, with the list that the sorter gives: valid entries first, ordered by pt
  always @* begin
    if (rst_n && swap) begin
      assume (swap_age == AgeMax);
      for (int i = 1; i < CANDIDATES; i++) begin
        if (slot_valid[i]) assume (slot_valid[i-1] && slot_pt[i-1] >= slot_pt[i]);
      end
    end
  end

  lpw_jet_cluster #(
      .CANDIDATES(CANDIDATES),
      .JETS(JETS)
  ) u_cluster (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .list(list),
      .cfg(cfg),
      .store(store),
      .mask_valid(mask_valid),
      .seed(seed),
      .in_cone(in_cone),
      .wrap_up(wrap_up),
      .wrap_down(wrap_down),
      .counts_valid(counts_valid),
      .seeds_left(seeds_left),
      .clustered(clustered)
  );

  lpw_jet_cluster_props #(
      .CANDIDATES(CANDIDATES),
      .JETS(JETS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .list(list),
      .cfg(cfg),
      .store(store),
      .mask_valid(mask_valid),
      .seed(seed),
      .in_cone(in_cone),
      .wrap_up(wrap_up),
      .wrap_down(wrap_down),
      .counts_valid(counts_valid),
      .seeds_left(seeds_left),
      .clustered(clustered)
  );

  // Induction helpers. The unit's loop state and lane registers follow the property module's
  // own copy of the event, so that a proof of depth 2 can start from any state. Jet k selects
  // its seed in age 4k + 1, commits in 4k + 4 and shows its mask in 4k + 5.
  localparam int unsigned LastAge = LoopStages * MaxJets + 2;
  localparam int unsigned DistanceWidth = 9;
  localparam int unsigned DistanceMax = 2 ** DistanceWidth - 1;
  localparam int unsigned RawPhiWidth = PhiWidth + 1;
  localparam int unsigned CountGroups = 4;
  localparam int unsigned GroupSlots = CANDIDATES / CountGroups;
  localparam int unsigned DphiSqWidth = 2 * DphiWidth - 2;

  logic [AgeWidth-1:0] jet_expected;
  logic [1:0] phase;
  logic pick_held;
  logic [CANDIDATES-1:0] unused_expected;
  logic [AgeWidth-1:0] masks_expected;
  logic mask_expected;
  logic event_ok;
  logic [CANDIDATES-1:0] lane_ok;
  logic [CANDIDATES-1:0] square_ok;
  logic [CountGroups-1:0] group_ok;

  always_comb begin
    jet_expected = (swap_age - AgeWidth'(2)) >> 2;
    phase = 2'(swap_age - AgeWidth'(2));
    pick_held = swap_age >= AgeWidth'(2) && jet_expected < AgeWidth'(JETS);
    unused_expected = u_props.unused & ~(mask_valid ? in_cone : '0);
    masks_expected = swap_age < AgeWidth'(2) ? '0 : jet_expected;
    if (masks_expected > AgeWidth'(JETS)) masks_expected = AgeWidth'(JETS);
    mask_expected = pick_held && phase == 2'd3;

    // the stored event: sorted, unused slots valid, seed bits and cone as loaded
    event_ok = u_cluster.cone_r2 == u_props.cone_r2;
    for (int i = 0; i < CANDIDATES; i++) begin
      event_ok = event_ok && (!u_props.unused[i] || u_props.particles[i].valid) &&
          u_cluster.seedable[i] == u_props.seedable[i];
      event_ok = event_ok && (!u_props.particles[i].valid ||
          u_props.particles[i].particle.eta == eta_value(event_eta[i]) &&
          u_props.particles[i].particle.phi == phi_value(event_phi[i]));
      if (i > 0) begin
        event_ok = event_ok && (!u_props.particles[i].valid || u_props.particles[i-1].valid &&
            u_props.particles[i-1].particle.pt >= u_props.particles[i].particle.pt);
      end
    end

    // lane registers of the held seed
    for (int i = 0; i < CANDIDATES; i++) begin
      logic signed [DetaWidth-1:0] deta;
      logic [DetaWidth-1:0] magnitude;
      logic [DistanceWidth-1:0] distance;
      logic signed [RawPhiWidth-1:0] raw;
      logic signed [DphiWidth-1:0] dphi;
      logic up;
      logic down;

      deta = DetaWidth'(u_props.particles[i].particle.eta) - DetaWidth'(u_cluster.pick_eta);
      magnitude = deta < 0 ? -deta : deta;
      distance = magnitude > DetaWidth'(DistanceMax) ? '1 : DistanceWidth'(magnitude);
      raw = RawPhiWidth'(u_props.particles[i].particle.phi) - RawPhiWidth'(u_cluster.pick_phi);
      up = raw < -RawPhiWidth'(PhiHalfTurn);
      down = raw >= RawPhiWidth'(PhiHalfTurn);
      dphi = DphiWidth'(raw);
      if (up) dphi = DphiWidth'(raw + RawPhiWidth'(PhiTurn));
      if (down) dphi = DphiWidth'(raw - RawPhiWidth'(PhiTurn));

      lane_ok[i] = !u_props.particles[i].valid ||
          u_cluster.eta_distance[i] == distance && u_cluster.dphi[i] == dphi &&
          u_cluster.lane_up[i] == up && u_cluster.lane_down[i] == down;
      square_ok[i] = !u_props.particles[i].valid ||
          u_cluster.deta_sq[i] == u_cluster.eta_distance[i] * u_cluster.eta_distance[i] &&
          u_cluster.dphi_sq[i] ==
          DphiSqWidth'($signed(u_cluster.dphi[i]) * $signed(u_cluster.dphi[i]));
    end

    // event counts one cycle before counts_valid
    for (int g = 0; g < CountGroups; g++) begin
      int used;
      used = 0;
      for (int i = g * GroupSlots; i < (g + 1) * GroupSlots; i++) begin
        used += int'(u_props.particles[i].valid && !u_props.unused[i]);
      end
      group_ok[g] = int'(u_cluster.group_used[g]) == used;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (swap_age != '0 && swap_age <= AgeMax);
      assert (u_cluster.unused == unused_expected);
      assert (u_cluster.running == (u_props.loaded && swap_age <= AgeWidth'(LastAge)));
      assert (u_cluster.step == (u_cluster.running ? swap_age - AgeWidth'(1) : '0));
      if (u_props.loaded) begin
        assert (event_ok);
        assert (AgeWidth'(u_props.masks) == masks_expected);
        assert (mask_valid == mask_expected);
        if (pick_held) begin
          assert (u_cluster.pick_jet == JetIndexWidth'(jet_expected));
          assert (u_cluster.pick_found == u_props.found);
          assert (u_cluster.pick_eta == u_props.first_eta);
          assert (u_cluster.pick_phi == u_props.first_phi);
        end
        if (pick_held && phase != 2'd0) assert (&lane_ok);
        if (pick_held && phase[1]) assert (&square_ok);
        if (swap_age == AgeWidth'(LastAge)) begin
          assert (&group_ok && u_cluster.count_left == |(u_props.unused & u_props.seedable));
        end
      end else begin
        assert (!mask_valid && u_props.masks == '0);
      end
    end
  end

endmodule
