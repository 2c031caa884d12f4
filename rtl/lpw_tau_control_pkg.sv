package lpw_tau_control_pkg;

  import lpw_tau_pkg::*;

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned StrbWidth = DataWidth / 8;

  localparam logic [DataWidth-1:0] TauIdValue = 32'h4C54_0100;

  // register access across the bridge
  typedef struct packed {
    logic write;
    logic [AddrWidth-1:0] addr;
    logic [DataWidth-1:0] wdata;
    logic [StrbWidth-1:0] strb;
  } tau_reg_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] rdata;
    logic error;
  } tau_reg_rsp_t;

  // register addresses
  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrControl = 12'h004;
  localparam logic [AddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [AddrWidth-1:0] AddrApplyEvent = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrParticlePt = 12'h010;
  localparam logic [AddrWidth-1:0] AddrSeedTypes = 12'h014;
  localparam logic [AddrWidth-1:0] AddrSeedPt = 12'h018;
  localparam logic [AddrWidth-1:0] AddrTauInner = 12'h01C;
  localparam logic [AddrWidth-1:0] AddrTauOuter = 12'h020;
  localparam logic [AddrWidth-1:0] AddrTauFraction = 12'h024;

  // one group of four registers a target type, from 0x030 on
  localparam logic [AddrWidth-1:0] AddrTargetBase = 12'h030;
  localparam int unsigned TargetGroupBytes = 16;
  localparam logic [AddrWidth-1:0] AddrTargetPt = 12'h000;
  localparam logic [AddrWidth-1:0] AddrTargetInner = 12'h004;
  localparam logic [AddrWidth-1:0] AddrTargetOuter = 12'h008;
  localparam logic [AddrWidth-1:0] AddrTargetFraction = 12'h00C;

  // fields
  localparam int unsigned ControlApplyBit = 0;
  localparam int unsigned ControlClearBit = 1;
  localparam int unsigned ControlSnapshotBit = 2;
  localparam int unsigned StatusApplyPendingBit = 0;
  localparam int unsigned EventSeenBit = 16;
  localparam int unsigned TargetEnableBit = 16;
  localparam logic [7:0] SeedTypesWritable = LegalTypes;

  // counters, one word slot each from 0x100
  localparam logic [AddrWidth-1:0] AddrCounterBase = 12'h100;
  localparam int unsigned CounterSlots = 23;
  localparam int unsigned CounterSlotWidth = $clog2(CounterSlots);
  localparam int unsigned CountValueWidth = 32;

  localparam int unsigned SlotEventsIn = 0;
  localparam int unsigned SlotEventsOut = 1;
  localparam int unsigned SlotEventsDropped = 2;
  localparam int unsigned SlotEventsOverlong = 3;
  localparam int unsigned SlotEventsTruncated = 4;
  localparam int unsigned SlotSnapshotSeq = 5;
  localparam int unsigned SlotParticlesIn = 6;
  localparam int unsigned SlotParticlesBelowCut = 7;
  localparam int unsigned SlotParticlesTruncated = 8;
  localparam int unsigned SlotParticlesDiscarded = 9;
  localparam int unsigned SlotParticlesStored = 10;
  localparam int unsigned SlotSeedsIn = 11;
  localparam int unsigned SlotSeedsTruncated = 12;
  localparam int unsigned SlotTaus = 13;
  localparam int unsigned SlotSeedsCleaned = 14;
  localparam int unsigned SlotTausSent = 15;
  localparam int unsigned SlotTausDropped = 16;
  localparam int unsigned SlotTausIsolated = 17;
  localparam int unsigned SlotTargetsIn = 18;
  localparam int unsigned SlotTargetsTruncated = 19;
  localparam int unsigned SlotTargetsSent = 20;
  localparam int unsigned SlotTargetsDropped = 21;
  localparam int unsigned SlotTargetsIsolated = 22;

  // slot 5 holds the snapshot number, every other slot a counter
  localparam int unsigned SnapshotSeqWidth = 16;
  localparam logic [CounterSlots-1:0] CounterPresent = 23'h7F_FFDF;

endpackage
