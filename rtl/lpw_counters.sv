module lpw_counters
  import lpw_pkg::*;
  import lpw_control_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic snapshot,

    input ingest_count_t ingest_count,
    input logic          retire_valid,
    input retire_t       retire,

    output logic [CounterSlots-1:0][CountValueWidth-1:0] snapshot_value
);

  localparam int unsigned StepWidth = EventCountWidth;

  retire_t record;
  logic [CounterSlots-1:0][StepWidth-1:0] step_next;
  logic [CounterSlots-1:0][CountValueWidth-1:0] value;

  // increments by slot, a discarded beat's candidates in IN and DISCARD together
  always_comb begin
    record = retire_valid ? retire : '0;
    step_next = '0;
    step_next[SlotEventsIn] = StepWidth'(retire_valid);
    step_next[SlotEventsOut] = StepWidth'(record.event_out);
    step_next[SlotEventsDropped] = StepWidth'(record.event_dropped);
    step_next[SlotEventsOverlong] = StepWidth'(record.event_overlong);
    step_next[SlotEventsTruncated] = StepWidth'(record.event_truncated);
    step_next[SlotBadType] = StepWidth'(ingest_count.bad_type);
    step_next[SlotChIn] = record.charged_input.total + StepWidth'(ingest_count.charged_discard);
    step_next[SlotChDiscard] = StepWidth'(ingest_count.charged_discard);
    step_next[SlotChTruncated] = record.charged_input.truncated;
    step_next[SlotChBadPhi] = record.charged_input.bad_phi;
    step_next[SlotChPileup] = StepWidth'(record.charged_pileup);
    step_next[SlotChDropped] = StepWidth'(record.charged_dropped);
    step_next[SlotChSent] = StepWidth'(record.charged_sent);
    step_next[SlotNeIn] = record.neutral_input.total + StepWidth'(ingest_count.neutral_discard);
    step_next[SlotNeDiscard] = StepWidth'(ingest_count.neutral_discard);
    step_next[SlotNeTruncated] = record.neutral_input.truncated;
    step_next[SlotNeBadPhi] = record.neutral_input.bad_phi;
    step_next[SlotNeCut] = StepWidth'(record.neutral_cut);
    step_next[SlotNeDropped] = StepWidth'(record.neutral_dropped);
    step_next[SlotNeSent] = StepWidth'(record.neutral_sent);
  end

  // The clear and the snapshot act one edge ahead of the step of their own cycle,
  // and every count of a record still reaches its counter at one edge.
  lpw_counter_bank #(
      .SLOTS(CounterSlots),
      .WIDTH(CountValueWidth),
      .STEP_WIDTH(StepWidth),
      .PRESENT(CounterPresent),
      .SNAPSHOT_SEQ_SLOT(SlotSnapshotSeq),
      .SNAPSHOT_SEQ_WIDTH(SnapshotSeqWidth),
      .LATE_CONTROL(1'b0)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .snapshot(snapshot),
      .step_next(step_next),
      .value(value),
      .snapshot_value(snapshot_value)
  );

`ifndef SYNTHESIS
  // the sums of an event fit the step
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.charged_input.total) + 2 < 2 ** StepWidth &&
      int'(retire.neutral_input.total) + 2 < 2 ** StepWidth);

  // the live counters balance at every edge, so every snapshot does
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotEventsIn] == value[SlotEventsOut] + value[SlotEventsDropped]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotChIn] == value[SlotChDiscard] + value[SlotChTruncated] + value[SlotChBadPhi] +
      value[SlotChPileup] + value[SlotChDropped] + value[SlotChSent]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotNeIn] == value[SlotNeDiscard] + value[SlotNeTruncated] + value[SlotNeBadPhi] +
      value[SlotNeCut] + value[SlotNeDropped] + value[SlotNeSent]);
`endif

endmodule
