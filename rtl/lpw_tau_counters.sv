module lpw_tau_counters
  import lpw_tau_pkg::*;
  import lpw_tau_control_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic snapshot,

    input discard_count_t discard_count,
    input logic           retire_valid,
    input tau_retire_t    retire,

    output logic [CounterSlots-1:0][CountValueWidth-1:0] snapshot_value
);

  localparam int unsigned StepWidth = InputCountWidth;

  tau_retire_t record;
  logic [CounterSlots-1:0][StepWidth-1:0] step_next;
  logic [CounterSlots-1:0][CountValueWidth-1:0] value;

  // increments by slot, a discarded beat's particles in IN and DISCARDED together
  always_comb begin
    record = retire_valid ? retire : '0;
    step_next = '0;
    step_next[SlotEventsIn] = StepWidth'(retire_valid);
    step_next[SlotEventsOut] = StepWidth'(record.event_out);
    step_next[SlotEventsDropped] = StepWidth'(record.event_dropped);
    step_next[SlotEventsOverlong] = StepWidth'(record.event_overlong);
    step_next[SlotEventsTruncated] = StepWidth'(record.event_truncated);
    step_next[SlotParticlesIn] = StepWidth'(record.particles_in) + StepWidth'(discard_count);
    step_next[SlotParticlesBelowCut] = StepWidth'(record.below_cut);
    step_next[SlotParticlesTruncated] = StepWidth'(record.truncated);
    step_next[SlotParticlesDiscarded] = StepWidth'(discard_count);
    step_next[SlotParticlesStored] = StepWidth'(record.stored);
    step_next[SlotSeedsIn] = StepWidth'(record.seeds_in);
    step_next[SlotSeedsTruncated] = StepWidth'(record.seeds_truncated);
    step_next[SlotTaus] = StepWidth'(record.taus);
    step_next[SlotSeedsCleaned] = StepWidth'(record.seeds_cleaned);
    step_next[SlotTausSent] = StepWidth'(record.taus_sent);
    step_next[SlotTausDropped] = StepWidth'(record.taus_dropped);
    step_next[SlotTausIsolated] = StepWidth'(record.taus_isolated);
    step_next[SlotTargetsIn] = StepWidth'(record.targets_in);
    step_next[SlotTargetsTruncated] = StepWidth'(record.targets_truncated);
    step_next[SlotTargetsSent] = StepWidth'(record.targets_sent);
    step_next[SlotTargetsDropped] = StepWidth'(record.targets_dropped);
    step_next[SlotTargetsIsolated] = StepWidth'(record.targets_isolated);
  end

  // the clear and the snapshot are registered with the step, so that the
  // retire and snapshot edges of the specification are those of the inputs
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
      retire_valid |-> int'(retire.particles_in) == int'(retire.below_cut) +
      int'(retire.truncated) + int'(retire.stored));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.seeds_in) == int'(retire.seeds_truncated) +
      int'(retire.taus) + int'(retire.seeds_cleaned));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.taus) == int'(retire.taus_sent) + int'(retire.taus_dropped));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.targets_in) == int'(retire.targets_truncated) +
      int'(retire.targets_sent) + int'(retire.targets_dropped));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.taus_isolated) <= int'(retire.taus) &&
      int'(retire.targets_isolated) <= int'(retire.targets_sent) + int'(retire.targets_dropped));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.particles_in) + 2 < 2 ** StepWidth);
  assert property (@(posedge clk) disable iff (!rst_n) discard_count <= 2'd2);

  // the live counters balance at every edge, so every snapshot does
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotEventsIn] == value[SlotEventsOut] + value[SlotEventsDropped]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotParticlesIn] == value[SlotParticlesBelowCut] + value[SlotParticlesTruncated] +
      value[SlotParticlesDiscarded] + value[SlotParticlesStored]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotSeedsIn] == value[SlotSeedsTruncated] + value[SlotTaus] + value[SlotSeedsCleaned]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotTaus] == value[SlotTausSent] + value[SlotTausDropped]);
  assert property (@(posedge clk) disable iff (!rst_n)
      value[SlotTargetsIn] == value[SlotTargetsTruncated] + value[SlotTargetsSent] +
      value[SlotTargetsDropped]);
`endif

endmodule
