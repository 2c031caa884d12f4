module lpw_jet_cluster_props
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates,
    parameter int unsigned JETS = MaxJets
) (
    input logic clk,
    input logic rst_n,

    input logic                      swap,
    input entry_t   [CANDIDATES-1:0] list,
    input jet_cfg_t                  cfg,

    input entry_t [CANDIDATES-1:0] store,

    input logic                   mask_valid,
    input seed_t                  seed,
    input logic  [CANDIDATES-1:0] in_cone,
    input logic  [CANDIDATES-1:0] wrap_up,
    input logic  [CANDIDATES-1:0] wrap_down,

    input logic                          counts_valid,
    input logic                          seeds_left,
    input logic [ParticleCountWidth-1:0] clustered
);

  localparam int unsigned RawPhiWidth = PhiWidth + 1;
  localparam int unsigned MaskCountWidth = JetCountWidth + 1;

  // the event as loaded at the swap, and the slots that no mask has taken yet
  entry_t [CANDIDATES-1:0] particles;
  logic [ConeR2Width-1:0] cone_r2;
  logic [PtWidth-1:0] seed_pt;
  logic [CANDIDATES-1:0] unused;
  logic [MaskCountWidth-1:0] masks;
  logic loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused <= '0;
      masks  <= '0;
      loaded <= 1'b0;
    end else if (swap) begin
      for (int i = 0; i < CANDIDATES; i++) unused[i] <= list[i].valid;
      masks  <= '0;
      loaded <= 1'b1;
    end else if (mask_valid) begin
      unused <= unused & ~in_cone;
      masks  <= masks + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (swap) begin
      particles <= list;
      cone_r2   <= cfg.cone_r2;
      seed_pt   <= cfg.seed_pt;
    end
  end

  // reference seed, the lowest unused slot
  logic [CANDIDATES-1:0] seedable;
  logic [CANDIDATES-1:0] earlier;
  logic [CANDIDATES-1:0] first;
  logic found;
  logic signed [EtaWidth-1:0] first_eta;
  logic signed [PhiWidth-1:0] first_phi;
  logic [PtWidth-1:0] first_pt;
  logic [CANDIDATES-1:0] highest;

  always_comb begin
    first_eta = '0;
    first_phi = '0;
    first_pt  = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      seedable[i] = particles[i].valid && particles[i].particle.pt >= seed_pt;
      earlier[i]  = 1'b0;
      for (int j = 0; j < i; j++) earlier[i] = earlier[i] || unused[j];
      first[i] = unused[i] && !earlier[i];
      if (first[i]) begin
        first_eta = particles[i].particle.eta;
        first_phi = particles[i].particle.phi;
        first_pt  = particles[i].particle.pt;
      end
    end
    found = |(first & seedable);
    for (int i = 0; i < CANDIDATES; i++) begin
      highest[i] = !unused[i] || first_pt >= particles[i].particle.pt;
    end
  end

  // reference cone test of every slot against the registered seed
  logic [CANDIDATES-1:0] cone_expected;
  logic [CANDIDATES-1:0] up_expected;
  logic [CANDIDATES-1:0] down_expected;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      logic signed [DetaWidth-1:0] deta;
      logic signed [RawPhiWidth-1:0] raw;
      logic signed [DphiWidth-1:0] dphi;
      logic [Dr2Width-1:0] dr2;

      deta = DetaWidth'(particles[i].particle.eta) - DetaWidth'(seed.eta);
      raw = RawPhiWidth'(particles[i].particle.phi) - RawPhiWidth'(seed.phi);
      up_expected[i] = raw < -RawPhiWidth'(PhiHalfTurn);
      down_expected[i] = raw >= RawPhiWidth'(PhiHalfTurn);
      if (down_expected[i]) dphi = DphiWidth'(raw - RawPhiWidth'(PhiTurn));
      else if (up_expected[i]) dphi = DphiWidth'(raw + RawPhiWidth'(PhiTurn));
      else dphi = DphiWidth'(raw);
      dr2 = Dr2Width'(deta) * Dr2Width'(deta) + Dr2Width'(dphi) * Dr2Width'(dphi);
      cone_expected[i] = unused[i] && seed.found && dr2 <= Dr2Width'(cone_r2);
    end
  end

  // slots that hold a particle after the loop
  logic [ParticleCountWidth-1:0] clustered_expected;

  always_comb begin
    clustered_expected = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      clustered_expected = clustered_expected +
          ParticleCountWidth'(particles[i].valid && !unused[i]);
    end
  end

  logic [CANDIDATES-1:0] store_ok;
  logic seed_ok;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      store_ok[i] = !loaded || store[i].valid == particles[i].valid &&
          (!particles[i].valid || store[i].particle == particles[i].particle);
    end
  end

  assign seed_ok = seed.found == found && seed.index == JetIndexWidth'(masks) &&
      (!found || seed.eta == first_eta && seed.phi == first_phi);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      assert (&store_ok);

      // JETS masks an event, none before the first swap
      if (mask_valid) assert (loaded && masks < MaskCountWidth'(JETS));
      if (counts_valid) assert (loaded && masks == MaskCountWidth'(JETS));

      if (mask_valid) begin
        // the seed is the first unused slot and meets seed_pt, and no unused slot has more pt
        assert (seed_ok);
        if (seed.found) assert (&highest);

        // a slot joins one jet at most, and exactly when it lies in the cone
        assert ((in_cone & ~unused) == '0);
        assert (in_cone == cone_expected);
        assert (wrap_up == (cone_expected & up_expected));
        assert (wrap_down == (cone_expected & down_expected));
      end

      if (counts_valid) begin
        assert (clustered == clustered_expected);
        assert (seeds_left == |(unused & seedable));
      end
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) &store_ok);

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid |-> loaded && masks < MaskCountWidth'(JETS));
  assert property (@(posedge clk) disable iff (!rst_n)
      counts_valid |-> loaded && masks == MaskCountWidth'(JETS));

  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |-> seed_ok);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid && seed.found |-> &highest);

  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |-> (in_cone & ~unused) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) mask_valid |-> in_cone == cone_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid |-> wrap_up == (cone_expected & up_expected) &&
      wrap_down == (cone_expected & down_expected));

  assert property (@(posedge clk) disable iff (!rst_n)
      counts_valid |-> clustered == clustered_expected && seeds_left == |(unused & seedable));
`endif

endmodule
