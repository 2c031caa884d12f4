package lpw_pkg;

  // stream and candidate formats
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerBeat = 2;
  localparam int unsigned PtWidth = 16;
  localparam int unsigned EtaWidth = 12;
  localparam int unsigned PhiWidth = 11;
  localparam int unsigned TypeWidth = 3;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned TuserWidth = SeqWidth + 2;

  localparam logic [TypeWidth-1:0] TypeChargedHadron = 3'd1;
  localparam logic [TypeWidth-1:0] TypeElectron = 3'd2;
  localparam logic [TypeWidth-1:0] TypeMuon = 3'd3;
  localparam logic [TypeWidth-1:0] TypeNeutralHadron = 3'd4;
  localparam logic [TypeWidth-1:0] TypePhoton = 3'd5;

  localparam int PhiMin = -720;
  localparam int PhiMax = 719;
  localparam int PhiTurn = 1440;

  typedef struct packed {
    logic [15:0] weight;
    logic [4:0] reserved;
    logic pv;
    logic [TypeWidth-1:0] ptype;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } cand_t;

  typedef enum logic [1:0] {
    ClassNone = 2'd0,
    ClassCharged = 2'd1,
    ClassNeutral = 2'd2
  } class_e;

  // slots, lanes and regions
  localparam int unsigned MaxLanes = 64;
  localparam int unsigned SlotWidth = 6;
  localparam int unsigned CountWidth = 7;
  localparam int unsigned Regions = 4;
  localparam int unsigned RegionWidth = 2;
  localparam int unsigned AbsEtaWidth = 12;

  // pair geometry
  localparam int unsigned DeltaLimit = 256;
  localparam int unsigned DeltaWidth = 8;
  localparam int unsigned Dr2Width = 17;

  // term and accumulator floats, exponent bias 128, exponent 0 is zero
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned ExpBias = 128;
  localparam int unsigned TermManWidth = 16;
  localparam int unsigned AccManWidth = 24;

  typedef struct packed {
    logic [ExpWidth-1:0] exp;
    logic [TermManWidth-1:0] man;
  } term_t;

  typedef struct packed {
    logic [ExpWidth-1:0] exp;
    logic [AccManWidth-1:0] man;
  } acc_t;

  localparam int unsigned RecipDr2Bits = 7;
  localparam int unsigned RecipStatBits = 10;
  localparam int unsigned LogTableBits = 9;

  // alpha, signed Q7.9 in log2 GeV^2
  localparam int unsigned AlphaWidth = 16;
  localparam int unsigned AlphaFracBits = 9;
  localparam logic signed [AlphaWidth-1:0] AlphaSentinel = 16'sh8000;
  localparam logic signed [AlphaWidth-1:0] AlphaMax = 16'sh7fff;
  localparam logic signed [AlphaWidth-1:0] AlphaMin = 16'sh8001;
  // log2(0.0625 / (pi/720)^2) with 16 fraction bits
  localparam int unsigned LogUnitConst = 765507;

  // statistics
  localparam int unsigned Bins = 128;
  localparam int unsigned BinWidth = 7;
  localparam int unsigned HistCountWidth = 13;
  localparam int unsigned MaxWindow = 64;
  localparam int unsigned WindowWidth = 7;
  localparam int unsigned ShiftWidth = 3;
  localparam int unsigned MedianWidth = 18;
  localparam int unsigned MedianFracBits = 10;
  localparam int unsigned GainSigWidth = 17;
  localparam int unsigned GainExpWidth = 8;

  // weight and CDF table
  localparam int unsigned WeightWidth = 16;
  localparam logic [WeightWidth-1:0] WeightOne = 16'h8000;
  localparam int unsigned CdfEntries = 256;
  localparam int unsigned CdfIndexWidth = 8;
  localparam int unsigned CdfBanks = 2;
  localparam int unsigned ChiPosWidth = 16;

  // configuration
  typedef struct packed {
    logic signed [AlphaWidth-1:0] offset;
    logic [ShiftWidth-1:0] width_shift;
    logic [HistCountWidth-1:0] min_entries;
    logic signed [AlphaWidth-1:0] fallback_median;
    logic [15:0] fallback_rms;
    logic [15:0] rms_floor;
    logic [WeightWidth-1:0] weight_cut;
    logic [PtWidth-1:0] pt_cut;
  } region_cfg_t;

  typedef struct packed {
    logic [Dr2Width-1:0] r0_sq;
    logic [Dr2Width-1:0] rmin_sq;
    logic [RegionWidth-1:0] region_last;
    logic [2:0][AbsEtaWidth-1:0] eta_bound;
    logic [WindowWidth-1:0] window;
    logic [15:0] chi_scale;
    logic cdf_bank;
    region_cfg_t [Regions-1:0] region;
  } cfg_t;

  localparam region_cfg_t RegionCfgDefault = '{
      offset: -16'sd2048,
      width_shift: 3'd6,
      min_entries: 13'd16,
      fallback_median: 16'sd2048,
      fallback_rms: 16'd512,
      rms_floor: 16'd64,
      weight_cut: 16'd0,
      pt_cut: 16'd0
  };

  localparam cfg_t CfgDefault = '{
      r0_sq: 17'd4727,
      rmin_sq: 17'd5,
      region_last: 2'd0,
      eta_bound: '{12'd688, 12'd573, 12'd344},
      window: 7'd16,
      chi_scale: 16'd4096,
      cdf_bank: 1'b0,
      region: '{RegionCfgDefault, RegionCfgDefault, RegionCfgDefault, RegionCfgDefault}
  };

  // candidates of one class in an event's open beats, at most two a beat over 86 beats
  localparam int unsigned EventCountWidth = 8;

  typedef struct packed {
    logic [EventCountWidth-1:0] total;
    logic [EventCountWidth-1:0] truncated;
    logic [EventCountWidth-1:0] bad_phi;
  } input_count_t;

  // event context carried by the sequencer token
  typedef struct packed {
    cfg_t cfg;
    logic [SeqWidth-1:0] seq;
    logic truncated;
    logic overlong;
    logic [CountWidth-1:0] charged_count;
    logic [CountWidth-1:0] neutral_count;
    input_count_t charged_input;
    input_count_t neutral_input;
  } ctx_t;

  // ingest to pair array
  typedef struct packed {
    logic valid;
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
  } target_t;

  typedef struct packed {
    logic valid;
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
    term_t pt_sq;
  } ref_t;

  localparam int unsigned RefsPerCycle = 2;

  // ingest copy-out, four slots a cycle
  localparam int unsigned CopyWidth = 4;
  localparam int unsigned CopyGroupWidth = 4;

  typedef struct packed {
    logic valid;
    logic [RegionWidth-1:0] region;
    cand_t word;
  } copy_t;

  // alphas, eight slots a cycle
  localparam int unsigned AlphaGroupSize = 8;
  localparam int unsigned AlphaGroupWidth = 3;

  // statistics results, one set a region
  typedef struct packed {
    logic signed [MedianWidth-1:0] median;
    logic gain_zero;
    logic [GainSigWidth-1:0] gain_sig;
    logic signed [GainExpWidth-1:0] gain_exp;
    logic [HistCountWidth-1:0] total;
    logic fallback;
    logic floored;
  } region_stats_t;

  // weighted neutrals, eight slots a cycle
  typedef struct packed {
    logic keep;
    cand_t word;
  } neutral_out_t;

  // counter increments of discarded beats and illegal types, by the cycle
  typedef struct packed {
    logic [1:0] charged_discard;
    logic [1:0] neutral_discard;
    logic [1:0] bad_type;
  } ingest_count_t;

  // every other count of one event, added at its retire edge
  typedef struct packed {
    logic event_out;
    logic event_dropped;
    logic event_overlong;
    logic event_truncated;
    input_count_t charged_input;
    logic [CountWidth-1:0] charged_pileup;
    logic [CountWidth-1:0] charged_dropped;
    logic [CountWidth-1:0] charged_sent;
    input_count_t neutral_input;
    logic [CountWidth-1:0] neutral_cut;
    logic [CountWidth-1:0] neutral_dropped;
    logic [CountWidth-1:0] neutral_sent;
  } retire_t;

  // schedule, in cycles after the event's first accepted beat
  localparam int unsigned SlotCycles = 86;
  localparam int unsigned TimeClose = 85;
  localparam int unsigned TimeSwap = 89;
  localparam int unsigned TimeNeutralLoad = 121;
  localparam int unsigned TimeCopyCharged = 123;
  localparam int unsigned TimeCopyNeutral = 139;
  localparam int unsigned TimeAlphaCharged = 142;
  localparam int unsigned TimeAlphaNeutral = 174;
  localparam int unsigned TimeStats = 190;
  localparam int unsigned TimeClaim = 191;
  localparam int unsigned TimeWeightOut = 205;
  localparam int unsigned TimeFirstOut = 216;
  localparam int unsigned TimeCdfLastUse = 212;

  // the counters add an event's retire record at the end of this cycle, and the egress
  // presents the record in the cycle before, once its last neutral group is counted
  localparam int unsigned TimeRetire = TimeWeightOut + MaxLanes / AlphaGroupSize + 1;

endpackage
