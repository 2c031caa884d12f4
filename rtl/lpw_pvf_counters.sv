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
  logic [CounterSlots-1:0][StepWidth-1:0] step;
  logic clear_late;
  logic snapshot_late;
  logic [CounterSlots-1:0][CountValueWidth-1:0] value;
  logic [SnapshotSeqWidth-1:0] snapshot_seq;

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

  // The increments are registered so that the sum above never chains into a
  // counter's add, and the clear and the snapshot are registered with them.
  // Every counter register therefore holds what it would hold without the stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
      clear_late <= 1'b0;
      snapshot_late <= 1'b0;
    end else begin
      step <= step_next;
      clear_late <= clear;
      snapshot_late <= snapshot;
    end
  end

  for (genvar slot = 0; slot < CounterSlots; slot++) begin : g_slot
    if (CounterPresent[slot]) begin : g_counter
      lpw_counter #(
          .WIDTH(CountValueWidth),
          .STEP_WIDTH(StepWidth)
      ) u_counter (
          .clk(clk),
          .rst_n(rst_n),
          .clear(clear_late),
          .snapshot(snapshot_late),
          .step(step[slot]),
          .value(value[slot]),
          .snapshot_value(snapshot_value[slot])
      );
    end else if (slot == SlotSnapshotSeq) begin : g_snapshot_seq
      logic unused_step;
      assign unused_step = ^step[slot];
      assign value[slot] = '0;
      assign snapshot_value[slot] = CountValueWidth'(snapshot_seq);
    end else begin : g_empty
      logic unused_step;
      assign unused_step = ^step[slot];
      assign value[slot] = '0;
      assign snapshot_value[slot] = '0;
    end
  end

  // snapshot number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_seq <= '0;
    end else if (snapshot_late) begin
      snapshot_seq <= snapshot_seq + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // snapshot number and one-edge snapshot
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_late |=> snapshot_seq == $past(
      snapshot_seq + 1'b1
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot_late |=> $stable(snapshot_seq));
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |=> snapshot_late ##1 !snapshot_late);
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot_late |=> $stable(snapshot_value));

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
