module lpw_pvf_counters
  import lpw_pvf_pkg::*;
  import lpw_pvf_control_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic snapshot,

    input discard_count_t discard_count,
    input logic           retire_valid,
    input pvf_retire_t    retire,

    output logic [CounterSlots-1:0][CountValueWidth-1:0] snapshot_value
);

  localparam int unsigned StepWidth = InputCountWidth;

  pvf_retire_t record;
  logic [CounterSlots-1:0][StepWidth-1:0] step_next;
  logic [CounterSlots-1:0][CountValueWidth-1:0] value;

  // increments by slot, a discarded beat's tracks in IN and DISCARDED together
  always_comb begin
    record = retire_valid ? retire : '0;
    step_next = '0;
    step_next[SlotEventsIn] = StepWidth'(retire_valid);
    step_next[SlotEventsOut] = StepWidth'(record.event_out);
    step_next[SlotEventsDropped] = StepWidth'(record.event_dropped);
    step_next[SlotEventsOverlong] = StepWidth'(record.event_overlong);
    step_next[SlotEventsTruncated] = StepWidth'(record.event_truncated);
    step_next[SlotEventsNoVertex] = StepWidth'(record.event_no_vertex);
    step_next[SlotTracksIn] = StepWidth'(record.ingest.input_tracks) + StepWidth'(discard_count);
    step_next[SlotTracksTruncated] = StepWidth'(record.ingest.truncated);
    step_next[SlotTracksDiscarded] = StepWidth'(discard_count);
    step_next[SlotTracksFilled] = StepWidth'(record.ingest.filled);
    step_next[SlotTracksOutside] = StepWidth'(record.ingest.outside);
    step_next[SlotTracksFlagged] = StepWidth'(record.flagged);
    step_next[SlotTracksSent] = StepWidth'(record.sent);
    step_next[SlotTracksDropped] = StepWidth'(record.dropped);
  end

  // the clear and the snapshot are registered with the step
  lpw_counter_bank #(
      .SLOTS(CounterSlots),
      .WIDTH(CountValueWidth),
      .STEP_WIDTH(StepWidth),
      .PRESENT(CounterPresent),
      .SNAPSHOT_SEQ_SLOT(SlotSnapshotSeq),
      .SNAPSHOT_SEQ_WIDTH(SnapshotSeqWidth),
      .LATE_CONTROL(1'b1)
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
  // every record balances by itself and fits the step
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.event_out != retire.event_dropped);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.ingest.input_tracks) ==
      int'(retire.ingest.truncated) + int'(retire.sent) + int'(retire.dropped));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.ingest.input_tracks) + 3 < 2 ** StepWidth);
  assert property (@(posedge clk) disable iff (!rst_n) discard_count <= 2'd2);

  // the live counters balance at every edge, so every snapshot does
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotEventsIn] == value[SlotEventsOut] + value[SlotEventsDropped]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotTracksIn] == value[SlotTracksTruncated] + value[SlotTracksDiscarded] +
      value[SlotTracksSent] + value[SlotTracksDropped]);
`endif

endmodule
