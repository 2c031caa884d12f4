package lpw_jet_pkg;

  // stream and word formats
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerBeat = 2;
  localparam int unsigned PtWidth = 16;
  localparam int unsigned EtaWidth = 12;
  localparam int unsigned PhiWidth = 11;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned TuserWidth = SeqWidth + 3;
  localparam int unsigned TuserTruncatedBit = SeqWidth;
  localparam int unsigned TuserOverlongBit = SeqWidth + 1;
  localparam int unsigned TuserSeedsLeftBit = SeqWidth + 2;

  // phi wraps at plus or minus pi, 720 units each way
  localparam int signed PhiHalfTurn = 720;
  localparam int signed PhiTurn = 1440;

  // input candidate word, only pt, eta and phi are read
  typedef struct packed {
    logic [24:0] unused;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } candidate_t;

  // sizes of the product build, the largest that the parameters allow
  localparam int unsigned MaxCandidates = 128;
  localparam int unsigned MaxJets = 16;
  localparam int unsigned ParticleIndexWidth = $clog2(MaxCandidates);
  localparam int unsigned ParticleCountWidth = ParticleIndexWidth + 1;
  localparam int unsigned JetIndexWidth = $clog2(MaxJets);
  localparam int unsigned JetCountWidth = JetIndexWidth + 1;
  localparam int unsigned InputCountWidth = 8;
  localparam int unsigned SumGroups = 4;

  // particle products and jet sums, wide enough for every particle at full-scale pt
  localparam int unsigned PtEtaWidth = PtWidth + EtaWidth;
  localparam int unsigned PtPhiWidth = PtWidth + PhiWidth;
  localparam int unsigned SumPtWidth = PtWidth + ParticleIndexWidth;
  localparam int unsigned SumPtEtaWidth = PtEtaWidth + ParticleIndexWidth;
  localparam int unsigned SumPtPhiWidth = PtPhiWidth + ParticleIndexWidth;

  // cone geometry in (pi/720)^2 units
  localparam int unsigned DetaWidth = EtaWidth + 1;
  localparam int unsigned DphiWidth = PhiWidth;
  localparam int unsigned Dr2Width = 25;
  localparam int unsigned ConeR2Width = 17;

  // axis arithmetic
  localparam int unsigned MomentWidth = 33;
  localparam int unsigned RecipIndexWidth = 9;
  localparam int unsigned RecipWidth = 16;
  localparam int unsigned JetPtCountWidth = 8;

  // configuration, one copy staged and one active
  typedef struct packed {
    logic [ConeR2Width-1:0] cone_r2;
    logic [PtWidth-1:0] seed_pt;
    logic [PtWidth-1:0] constituent_pt;
  } jet_cfg_t;

  localparam jet_cfg_t JetCfgDefault = '{
      cone_r2: 17'd8404,
      seed_pt: 16'd20,
      constituent_pt: 16'd4
  };

  // one kept particle, as the sorter and the cluster store hold it
  typedef struct packed {
    logic [PtWidth-1:0] pt;
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
    logic signed [PtEtaWidth-1:0] pt_eta;
    logic signed [PtPhiWidth-1:0] pt_phi;
  } particle_t;

  typedef struct packed {
    logic valid;
    particle_t particle;
  } entry_t;

  // counts of one event that the ingest knows at its close
  typedef struct packed {
    logic [InputCountWidth-1:0] particles_in;
    logic [InputCountWidth-1:0] below_cut;
    logic [InputCountWidth-1:0] passed;
  } ingest_count_t;

  // event context, carried from unit to unit with the event
  typedef struct packed {
    jet_cfg_t cfg;
    logic [SeqWidth-1:0] seq;
    logic overlong;
    ingest_count_t count;
  } jet_ctx_t;

  // seed of one iteration of the cone loop
  typedef struct packed {
    logic found;
    logic [JetIndexWidth-1:0] index;
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
  } seed_t;

  // sums of one jet, one jet every four cycles
  typedef struct packed {
    logic found;
    logic [JetIndexWidth-1:0] index;
    logic signed [EtaWidth-1:0] seed_eta;
    logic signed [PhiWidth-1:0] seed_phi;
    logic [SumPtWidth-1:0] pt;
    logic signed [SumPtEtaWidth-1:0] pt_eta;
    logic signed [SumPtPhiWidth-1:0] pt_phi;
    logic [SumPtWidth-1:0] pt_up;
    logic [SumPtWidth-1:0] pt_down;
    logic [ParticleCountWidth-1:0] count;
  } jet_sums_t;

  // output jet word, all zero for a null jet
  typedef struct packed {
    logic [15:0] zero;
    logic saturated;
    logic [JetPtCountWidth-1:0] count;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } jet_word_t;

  // finished jet, with the full-width pt that ranks it
  typedef struct packed {
    logic found;
    logic [SumPtWidth-1:0] pt_full;
    jet_word_t word;
  } jet_t;

  // discarded particles of one beat, by the cycle
  typedef logic [1:0] discard_count_t;

  // every other count of one event, added at its retire edge
  typedef struct packed {
    logic event_out;
    logic event_dropped;
    logic event_overlong;
    logic event_truncated;
    logic event_seeds_left;
    logic [InputCountWidth-1:0] particles_in;
    logic [InputCountWidth-1:0] below_cut;
    logic [InputCountWidth-1:0] truncated;
    logic [ParticleCountWidth-1:0] clustered;
    logic [ParticleCountWidth-1:0] unclustered;
    logic [JetCountWidth-1:0] jets_found;
    logic [JetCountWidth-1:0] jets_sent;
    logic [JetCountWidth-1:0] jets_dropped;
  } jet_retire_t;

  // event at the claim, the context with the sorter's and the cluster's results
  typedef struct packed {
    jet_ctx_t ctx;
    logic [ParticleCountWidth-1:0] kept;
    logic [InputCountWidth-1:0] truncated;
    logic seeds_left;
    logic [ParticleCountWidth-1:0] clustered;
  } jet_event_t;

  // schedule, in cycles after the event's first accepted beat, the same for every build
  localparam int unsigned SlotCycles = 86;
  localparam int unsigned TimeClose = 85;
  localparam int unsigned IngestStages = 4;
  localparam int unsigned TimeSwap = 90;
  localparam int unsigned TimeLoopStart = 91;
  localparam int unsigned LoopStages = 4;
  localparam int unsigned TimeClaim = 180;
  localparam int unsigned TimeRetire = 181;
  localparam int unsigned TimeFirstOut = 182;

endpackage
