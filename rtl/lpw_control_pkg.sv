package lpw_control_pkg;

  import lpw_pkg::*;

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned StrbWidth = DataWidth / 8;

  localparam logic [DataWidth-1:0] IdValue = 32'h4C50_0100;

  // register access across the bridge
  typedef struct packed {
    logic write;
    logic [AddrWidth-1:0] addr;
    logic [DataWidth-1:0] wdata;
    logic [StrbWidth-1:0] strb;
  } reg_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] rdata;
    logic error;
  } reg_rsp_t;

  // register addresses
  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrControl = 12'h004;
  localparam logic [AddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [AddrWidth-1:0] AddrApplyEvent = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrR0Sq = 12'h010;
  localparam logic [AddrWidth-1:0] AddrRminSq = 12'h014;
  localparam logic [AddrWidth-1:0] AddrRegions = 12'h018;
  localparam logic [AddrWidth-1:0] AddrEtaBound01 = 12'h01C;
  localparam logic [AddrWidth-1:0] AddrEtaBound2 = 12'h020;
  localparam logic [AddrWidth-1:0] AddrWindow = 12'h024;
  localparam logic [AddrWidth-1:0] AddrChiScale = 12'h028;
  localparam logic [AddrWidth-1:0] AddrCdfSelect = 12'h02C;
  localparam logic [AddrWidth-1:0] AddrStatEvent = 12'h030;

  // region blocks at 0x040 + 0x20 r
  localparam logic [AddrWidth-1:0] AddrRegionBase = 12'h040;
  localparam int unsigned RegionStrideBits = 5;
  localparam logic [4:0] OffsetHist = 5'h00;
  localparam logic [4:0] OffsetMinEntries = 5'h04;
  localparam logic [4:0] OffsetFallback = 5'h08;
  localparam logic [4:0] OffsetRmsFloor = 5'h0C;
  localparam logic [4:0] OffsetCuts = 5'h10;
  localparam logic [4:0] OffsetStatTotal = 5'h14;
  localparam logic [4:0] OffsetStatMedian = 5'h18;

  // counters, one word slot each from 0x100
  localparam logic [AddrWidth-1:0] AddrCounterBase = 12'h100;
  localparam int unsigned CounterSlots = 23;
  localparam int unsigned CounterSlotWidth = 5;
  localparam int unsigned CountValueWidth = 32;

  localparam int unsigned SlotEventsIn = 0;
  localparam int unsigned SlotEventsOut = 1;
  localparam int unsigned SlotEventsDropped = 2;
  localparam int unsigned SlotEventsOverlong = 3;
  localparam int unsigned SlotEventsTruncated = 4;
  localparam int unsigned SlotBadType = 5;
  localparam int unsigned SlotChIn = 8;
  localparam int unsigned SlotChDiscard = 9;
  localparam int unsigned SlotChTruncated = 10;
  localparam int unsigned SlotChBadPhi = 11;
  localparam int unsigned SlotChPileup = 12;
  localparam int unsigned SlotChDropped = 13;
  localparam int unsigned SlotChSent = 14;
  localparam int unsigned SlotNeIn = 16;
  localparam int unsigned SlotNeDiscard = 17;
  localparam int unsigned SlotNeTruncated = 18;
  localparam int unsigned SlotNeBadPhi = 19;
  localparam int unsigned SlotNeCut = 20;
  localparam int unsigned SlotNeDropped = 21;
  localparam int unsigned SlotNeSent = 22;

  // slot 6 holds the snapshot number, slots 7 and 15 nothing
  localparam int unsigned SlotSnapshotSeq = 6;
  localparam int unsigned SnapshotSeqWidth = 16;
  localparam logic [CounterSlots-1:0] CounterPresent = 23'h7F_7F3F;
  localparam logic [CounterSlots-1:0] CounterReadable = CounterPresent | (1 << SlotSnapshotSeq);

  // table windows
  localparam logic [1:0] WindowCdf0 = 2'b01;
  localparam logic [1:0] WindowCdf1 = 2'b10;

  // CONTROL and STATUS fields
  localparam int unsigned ControlApplyBit = 0;
  localparam int unsigned ControlClearBit = 1;
  localparam int unsigned ControlSnapshotBit = 2;
  localparam int unsigned StatusPendingBit = 0;
  localparam int unsigned StatusActiveBankBit = 1;
  localparam int unsigned StatusValidBit = 2;
  localparam int unsigned StatusInFlightBit = 4;
  localparam int unsigned EventSeenBit = 16;

endpackage
