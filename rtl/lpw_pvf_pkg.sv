package lpw_pvf_pkg;

  // stream and track formats
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerBeat = 2;
  localparam int unsigned PtWidth = 16;
  localparam int unsigned EtaWidth = 12;
  localparam int unsigned PhiWidth = 11;
  localparam int unsigned TypeWidth = 3;
  localparam int unsigned QualityWidth = 3;
  localparam int unsigned Z0Width = 12;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned TuserWidth = SeqWidth + 3;
  localparam int unsigned TuserTruncatedBit = SeqWidth;
  localparam int unsigned TuserOverlongBit = SeqWidth + 1;
  localparam int unsigned TuserVertexBit = SeqWidth + 2;

  typedef struct packed {
    logic [3:0] reserved_high;
    logic signed [Z0Width-1:0] z0;
    logic [1:0] reserved_low;
    logic [QualityWidth-1:0] quality;
    logic pv;
    logic [TypeWidth-1:0] ptype;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } track_t;

  // sizes of the product build, the largest that the parameters allow
  localparam int unsigned MaxTracks = 128;
  localparam int unsigned MaxBins = 256;
  localparam int unsigned TrackIndexWidth = $clog2(MaxTracks);
  localparam int unsigned TrackCountWidth = TrackIndexWidth + 1;
  localparam int unsigned BinIndexWidth = $clog2(MaxBins);
  localparam int unsigned InputCountWidth = 8;

  // histogram and window sums, wide enough for every track at full-scale pt
  localparam int unsigned SumWidth = PtWidth + TrackIndexWidth;
  localparam int unsigned MaxWindow = 8;
  localparam int unsigned WindowWidth = 4;
  localparam int unsigned ShiftWidth = 3;
  localparam int unsigned ScanBins = 8;
  localparam int unsigned GroupTracks = 8;

  // vertex arithmetic
  localparam int unsigned MomentWidth = SumWidth + 3;
  localparam int unsigned RecipIndexWidth = 8;
  localparam int unsigned RecipWidth = 11;
  localparam int unsigned MeanFracBits = 8;
  localparam int unsigned VertexFracBits = 3;
  localparam int unsigned VertexZWidth = 16;
  localparam int unsigned DzWidth = 16;

  // eta regions
  localparam int unsigned Regions = 4;
  localparam int unsigned RegionWidth = 2;
  localparam int unsigned AbsEtaWidth = 12;

  // configuration, one copy staged and one active
  typedef struct packed {
    logic signed [Z0Width-1:0] offset;
    logic [ShiftWidth-1:0] width_shift;
    logic [WindowWidth-1:0] window;
    logic [QualityWidth-1:0] quality_cut;
    logic [PtWidth-1:0] pt_cut;
    logic [PtWidth-1:0] pt_saturation;
    logic [SumWidth-1:0] min_sum;
    logic [RegionWidth-1:0] region_last;
    logic [2:0][AbsEtaWidth-1:0] eta_bound;
    logic [Regions-1:0][DzWidth-1:0] dz_cut;
  } pvf_cfg_t;

  localparam pvf_cfg_t PvfCfgDefault = '{
      offset: -12'sd2048,
      width_shift: 3'd4,
      window: 4'd3,
      quality_cut: 3'd1,
      pt_cut: 16'd8,
      pt_saturation: 16'd400,
      min_sum: 23'd40,
      region_last: 2'd0,
      eta_bound: '{12'd688, 12'd573, 12'd344},
      dz_cut: '{16'd200, 16'd160, 16'd120, 16'd80}
  };

  // per-event counts known when the ingest closes the event
  typedef struct packed {
    logic [InputCountWidth-1:0] input_tracks;
    logic [InputCountWidth-1:0] truncated;
    logic [TrackCountWidth-1:0] filled;
    logic [TrackCountWidth-1:0] outside;
  } ingest_event_count_t;

  // event context, carried from unit to unit with the event
  typedef struct packed {
    pvf_cfg_t cfg;
    logic [SeqWidth-1:0] seq;
    logic truncated;
    logic overlong;
    logic [TrackCountWidth-1:0] stored;
    ingest_event_count_t count;
  } pvf_ctx_t;

  // histogram fill, two a cycle
  typedef struct packed {
    logic valid;
    logic [BinIndexWidth-1:0] bin;
    logic [PtWidth-1:0] weight;
  } fill_t;

  // winning window from the peak scan, bins past the window read zero
  typedef struct packed {
    logic [BinIndexWidth-1:0] start;
    logic [SumWidth-1:0] sum;
    logic [MaxWindow-1:0][SumWidth-1:0] window_bins;
  } peak_t;

  typedef struct packed {
    logic valid;
    logic signed [VertexZWidth-1:0] z0;
    logic [BinIndexWidth-1:0] peak_bin;
    logic [SumWidth-1:0] sum;
  } vertex_t;

  // associated tracks, eight slots a cycle
  typedef struct packed {
    logic present;
    track_t word;
  } assoc_track_t;

  // discarded tracks of one beat, by the cycle
  typedef logic [1:0] discard_count_t;

  // every other count of one event, added at its retire edge
  typedef struct packed {
    logic event_out;
    logic event_dropped;
    logic event_overlong;
    logic event_truncated;
    logic event_no_vertex;
    ingest_event_count_t ingest;
    logic [TrackCountWidth-1:0] flagged;
    logic [TrackCountWidth-1:0] sent;
    logic [TrackCountWidth-1:0] dropped;
  } pvf_retire_t;

  // vertex record of an event, readable after its retire edge
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    vertex_t vertex;
    logic [TrackCountWidth-1:0] flagged;
  } vertex_status_t;

  // schedule, in cycles after the event's first accepted beat, the same for every build
  localparam int unsigned SlotCycles = 86;
  localparam int unsigned TimeClose = 85;
  localparam int unsigned TimeSwap = 89;
  localparam int unsigned TimeVertexStart = 132;
  localparam int unsigned TimeClaim = 141;
  localparam int unsigned TimeRetire = 166;
  localparam int unsigned TimeFirstOut = 168;

endpackage
