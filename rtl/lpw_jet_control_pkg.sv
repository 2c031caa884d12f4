package lpw_jet_control_pkg;

  import lpw_jet_pkg::*;

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned StrbWidth = DataWidth / 8;

  localparam logic [DataWidth-1:0] JetIdValue = 32'h4C4A_0100;

  // register access across the bridge
  typedef struct packed {
    logic write;
    logic [AddrWidth-1:0] addr;
    logic [DataWidth-1:0] wdata;
    logic [StrbWidth-1:0] strb;
  } jet_reg_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] rdata;
    logic error;
  } jet_reg_rsp_t;

  // register addresses
  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrControl = 12'h004;
  localparam logic [AddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [AddrWidth-1:0] AddrApplyEvent = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrConeR2 = 12'h010;
  localparam logic [AddrWidth-1:0] AddrSeedPt = 12'h014;
  localparam logic [AddrWidth-1:0] AddrConstituentPt = 12'h018;

  // fields
  localparam int unsigned ControlApplyBit = 0;
  localparam int unsigned ControlClearBit = 1;
  localparam int unsigned ControlSnapshotBit = 2;
  localparam int unsigned StatusApplyPendingBit = 0;
  localparam int unsigned EventSeenBit = 16;

  // counters, one word slot each from 0x100
  localparam logic [AddrWidth-1:0] AddrCounterBase = 12'h100;
  localparam int unsigned CounterSlots = 16;
  localparam int unsigned CounterSlotWidth = $clog2(CounterSlots);
  localparam int unsigned CountValueWidth = 32;

  localparam int unsigned SlotEventsIn = 0;
  localparam int unsigned SlotEventsOut = 1;
  localparam int unsigned SlotEventsDropped = 2;
  localparam int unsigned SlotEventsOverlong = 3;
  localparam int unsigned SlotEventsTruncated = 4;
  localparam int unsigned SlotEventsSeedsLeft = 5;
  localparam int unsigned SlotSnapshotSeq = 6;
  localparam int unsigned SlotJetsFound = 7;
  localparam int unsigned SlotParticlesIn = 8;
  localparam int unsigned SlotParticlesBelowCut = 9;
  localparam int unsigned SlotParticlesTruncated = 10;
  localparam int unsigned SlotParticlesDiscarded = 11;
  localparam int unsigned SlotParticlesClustered = 12;
  localparam int unsigned SlotParticlesUnclustered = 13;
  localparam int unsigned SlotJetsSent = 14;
  localparam int unsigned SlotJetsDropped = 15;

  // slot 6 holds the snapshot number, every other slot a counter
  localparam int unsigned SnapshotSeqWidth = 16;
  localparam logic [CounterSlots-1:0] CounterPresent = 16'hFFBF;

endpackage
