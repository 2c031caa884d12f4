package lpw_pvf_control_pkg;

  import lpw_pvf_pkg::*;

  localparam int unsigned AddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned StrbWidth = DataWidth / 8;

  localparam logic [DataWidth-1:0] PvfIdValue = 32'h4C56_0100;

  // register access across the bridge
  typedef struct packed {
    logic write;
    logic [AddrWidth-1:0] addr;
    logic [DataWidth-1:0] wdata;
    logic [StrbWidth-1:0] strb;
  } pvf_reg_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] rdata;
    logic error;
  } pvf_reg_rsp_t;

  // register addresses
  localparam logic [AddrWidth-1:0] AddrId = 12'h000;
  localparam logic [AddrWidth-1:0] AddrControl = 12'h004;
  localparam logic [AddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [AddrWidth-1:0] AddrApplyEvent = 12'h00C;
  localparam logic [AddrWidth-1:0] AddrHist = 12'h010;
  localparam logic [AddrWidth-1:0] AddrWindow = 12'h014;
  localparam logic [AddrWidth-1:0] AddrTrackCut = 12'h018;
  localparam logic [AddrWidth-1:0] AddrPtSaturation = 12'h01C;
  localparam logic [AddrWidth-1:0] AddrMinSum = 12'h020;
  localparam logic [AddrWidth-1:0] AddrRegions = 12'h024;
  localparam logic [AddrWidth-1:0] AddrEtaBound01 = 12'h028;
  localparam logic [AddrWidth-1:0] AddrEtaBound2 = 12'h02C;
  localparam logic [AddrWidth-1:0] AddrDzCut01 = 12'h030;
  localparam logic [AddrWidth-1:0] AddrDzCut23 = 12'h034;
  localparam logic [AddrWidth-1:0] AddrVertexEvent = 12'h040;
  localparam logic [AddrWidth-1:0] AddrVertex = 12'h044;
  localparam logic [AddrWidth-1:0] AddrVertexSum = 12'h048;

  // fields
  localparam int unsigned ControlApplyBit = 0;
  localparam int unsigned ControlClearBit = 1;
  localparam int unsigned ControlSnapshotBit = 2;
  localparam int unsigned StatusApplyPendingBit = 0;
  localparam int unsigned EventSeenBit = 16;
  localparam int unsigned HighHalf = 16;
  localparam int unsigned VertexPeakBinLsb = 16;
  localparam int unsigned VertexValidBit = 24;
  localparam int unsigned VertexSumFlaggedLsb = 24;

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
  localparam int unsigned SlotEventsNoVertex = 5;
  localparam int unsigned SlotSnapshotSeq = 6;
  localparam int unsigned SlotTracksIn = 8;
  localparam int unsigned SlotTracksTruncated = 9;
  localparam int unsigned SlotTracksDiscarded = 10;
  localparam int unsigned SlotTracksFilled = 11;
  localparam int unsigned SlotTracksOutside = 12;
  localparam int unsigned SlotTracksFlagged = 13;
  localparam int unsigned SlotTracksSent = 14;
  localparam int unsigned SlotTracksDropped = 15;

  // slot 6 holds the snapshot number and slot 7 nothing
  localparam int unsigned SnapshotSeqWidth = 16;
  localparam logic [CounterSlots-1:0] CounterPresent = 16'hFF3F;
  localparam logic [CounterSlots-1:0] CounterReadable = CounterPresent | (1 << SlotSnapshotSeq);

endpackage
