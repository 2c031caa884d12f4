package lpw_tau_pkg;

  // stream and word formats
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerBeat = 2;
  localparam int unsigned PtWidth = 16;
  localparam int unsigned EtaWidth = 12;
  localparam int unsigned PhiWidth = 11;
  localparam int unsigned TypeWidth = 3;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned TuserWidth = SeqWidth + 4;
  localparam int unsigned TuserOverlongBit = SeqWidth;
  localparam int unsigned TuserParticlesTruncatedBit = SeqWidth + 1;
  localparam int unsigned TuserSeedsTruncatedBit = SeqWidth + 2;
  localparam int unsigned TuserTargetsTruncatedBit = SeqWidth + 3;

  // phi wraps at plus or minus pi, 720 units each way
  localparam int signed PhiHalfTurn = 720;
  localparam int signed PhiTurn = 1440;

  // particle types of the candidate word
  localparam logic [TypeWidth-1:0] TypeChargedHadron = 3'd1;
  localparam logic [TypeWidth-1:0] TypeElectron = 3'd2;
  localparam logic [TypeWidth-1:0] TypeMuon = 3'd3;
  localparam logic [TypeWidth-1:0] TypeNeutralHadron = 3'd4;
  localparam logic [TypeWidth-1:0] TypePhoton = 3'd5;
  localparam logic [7:0] LegalTypes = 8'b0011_1110;
  localparam logic [7:0] ChargedTypes = 8'b0000_1110;

  // bits 42:0 of the candidate word, the part that the store and the lists keep
  typedef struct packed {
    logic pv;
    logic [TypeWidth-1:0] kind;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } particle_t;

  localparam int unsigned ParticleWidth = $bits(particle_t);

  // input candidate word
  typedef struct packed {
    logic [WordWidth-ParticleWidth-1:0] unused;
    particle_t particle;
  } candidate_t;

  // sizes of the product build, the largest that the parameters allow
  localparam int unsigned MaxParticles = 128;
  localparam int unsigned MaxList = 16;
  localparam int unsigned SlotWidth = $clog2(MaxParticles);
  localparam int unsigned ListIndexWidth = $clog2(MaxList);
  localparam int unsigned ListCountWidth = ListIndexWidth + 1;
  localparam int unsigned InputCountWidth = 8;

  // every event walks the same 32 centres, seeds first, whatever the build
  localparam int unsigned Centres = 2 * MaxList;
  localparam int unsigned CentreIndexWidth = $clog2(Centres);
  localparam int unsigned CentreCycles = 2;

  // cone geometry in (pi/720)^2 units, and isolation arithmetic
  localparam int unsigned RadiusWidth = 17;
  localparam int unsigned FractionWidth = 8;
  localparam int unsigned SumPtWidth = PtWidth + SlotWidth;
  localparam int unsigned ChargedCountWidth = SlotWidth + 1;
  localparam int unsigned ProngWidth = 3;
  localparam int unsigned IsolationWidth = 16;

  // isolation targets, one configuration each
  localparam int unsigned TargetKinds = 3;
  localparam int unsigned TargetElectron = 0;
  localparam int unsigned TargetMuon = 1;
  localparam int unsigned TargetPhoton = 2;

  typedef struct packed {
    logic enable;
    logic [PtWidth-1:0] pt;
    logic [RadiusWidth-1:0] inner;
    logic [RadiusWidth-1:0] outer;
    logic [FractionWidth-1:0] fraction;
  } target_cfg_t;

  // configuration, one copy staged and one active
  typedef struct packed {
    logic [PtWidth-1:0] particle_pt;
    logic [7:0] seed_types;
    logic [PtWidth-1:0] seed_pt;
    logic [RadiusWidth-1:0] tau_inner;
    logic [RadiusWidth-1:0] tau_outer;
    logic [FractionWidth-1:0] tau_fraction;
    target_cfg_t [TargetKinds-1:0] target;
  } tau_cfg_t;

  localparam tau_cfg_t TauCfgDefault = '{
      particle_pt: 16'd4,
      seed_types: 8'h02,
      seed_pt: 16'd20,
      tau_inner: 17'd525,
      tau_outer: 17'd8404,
      tau_fraction: 8'd64,
      target: '{
          TargetPhoton: '{
              enable: 1'b1,
              pt: 16'd40,
              inner: 17'd47,
              outer: 17'd8404,
              fraction: 8'd26
          },
          TargetMuon: '{
              enable: 1'b1,
              pt: 16'd20,
              inner: 17'd5,
              outer: 17'd8404,
              fraction: 8'd51
          },
          TargetElectron: '{
              enable: 1'b1,
              pt: 16'd40,
              inner: 17'd47,
              outer: 17'd8404,
              fraction: 8'd26
          }
      }
  };

  // one fill store write, by slot
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    particle_t particle;
  } store_write_t;

  // a seed or target as the lists hold it, ranked by its pt
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    particle_t particle;
  } list_item_t;

  typedef struct packed {
    logic valid;
    list_item_t item;
  } list_entry_t;

  // counts of one event that the ingest knows at its close
  typedef struct packed {
    logic [InputCountWidth-1:0] particles_in;
    logic [InputCountWidth-1:0] below_cut;
    logic [InputCountWidth-1:0] truncated;
    logic [InputCountWidth-1:0] stored;
    logic [InputCountWidth-1:0] seeds_in;
    logic [InputCountWidth-1:0] targets_in;
  } ingest_count_t;

  // event context, carried from unit to unit with the event
  typedef struct packed {
    tau_cfg_t cfg;
    logic [SeqWidth-1:0] seq;
    logic overlong;
    ingest_count_t count;
  } tau_ctx_t;

  // sums of one centre, one centre every two cycles; centres 0 to 15 are the seed list's
  // entries and 16 to 31 the target list's
  typedef struct packed {
    logic [CentreIndexWidth-1:0] index;
    logic found;
    list_item_t item;
    logic [SumPtWidth-1:0] inner_pt;
    logic [ChargedCountWidth-1:0] inner_charged;
    logic [SumPtWidth-1:0] annulus_pt;
    logic [MaxList-1:0] seed_hits;
  } centre_sums_t;

  // output tau word, all zero for a null tau
  typedef struct packed {
    logic [IsolationWidth-1:0] isolation;
    logic [2:0] zero;
    logic isolation_saturated;
    logic pt_saturated;
    logic isolated;
    logic [ProngWidth-1:0] prongs;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } tau_word_t;

  // output target word, all zero for a null target
  typedef struct packed {
    logic [IsolationWidth-1:0] isolation;
    logic [2:0] zero;
    logic isolation_saturated;
    logic isolated;
    particle_t particle;
  } target_word_t;

  // finished tau, with the full-width pt that ranks it
  typedef struct packed {
    logic found;
    logic [SumPtWidth-1:0] pt_full;
    tau_word_t word;
  } tau_t;

  // discarded particles of one beat, by the cycle
  typedef logic [1:0] discard_count_t;

  // every other count of one event, added at its retire edge
  typedef struct packed {
    logic event_out;
    logic event_dropped;
    logic event_overlong;
    logic event_truncated;
    logic [InputCountWidth-1:0] particles_in;
    logic [InputCountWidth-1:0] below_cut;
    logic [InputCountWidth-1:0] truncated;
    logic [InputCountWidth-1:0] stored;
    logic [InputCountWidth-1:0] seeds_in;
    logic [InputCountWidth-1:0] seeds_truncated;
    logic [ListCountWidth-1:0] taus;
    logic [ListCountWidth-1:0] seeds_cleaned;
    logic [ListCountWidth-1:0] taus_sent;
    logic [ListCountWidth-1:0] taus_dropped;
    logic [ListCountWidth-1:0] taus_isolated;
    logic [InputCountWidth-1:0] targets_in;
    logic [InputCountWidth-1:0] targets_truncated;
    logic [ListCountWidth-1:0] targets_sent;
    logic [ListCountWidth-1:0] targets_dropped;
    logic [ListCountWidth-1:0] targets_isolated;
  } tau_retire_t;

  // schedule, in cycles after the event's first accepted beat, the same for every build
  localparam int unsigned SlotCycles = 86;
  localparam int unsigned TimeClose = 85;
  localparam int unsigned IngestStages = 4;
  localparam int unsigned TimeSwap = 90;
  localparam int unsigned TimeCentreStart = 91;
  localparam int unsigned TimeClaim = 172;
  localparam int unsigned TimeRetire = 173;
  localparam int unsigned TimeFirstOut = 174;

endpackage
