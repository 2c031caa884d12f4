module lpw_counters
  import lpw_pkg::*;
  import lpw_control_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input ingest_count_t ingest_count,
    input weight_count_t weight_count,
    input egress_count_t egress_count,

    output logic [CounterSlots-1:0][CountValueWidth-1:0] value
);

  localparam int unsigned StepWidth = CountWidth;

  logic [CounterSlots-1:0][StepWidth-1:0] step;

  // increments by slot
  always_comb begin
    step = '0;
    step[SlotEventsIn] = StepWidth'(ingest_count.event_in);
    step[SlotEventsOut] = StepWidth'(egress_count.event_out);
    step[SlotEventsDropped] = StepWidth'(egress_count.event_dropped);
    step[SlotEventsOverlong] = StepWidth'(ingest_count.event_overlong);
    step[SlotEventsTruncated] = StepWidth'(ingest_count.event_truncated);
    step[SlotBadType] = StepWidth'(ingest_count.bad_type);
    step[SlotChIn] = StepWidth'(ingest_count.charged_in);
    step[SlotChDiscard] = StepWidth'(ingest_count.charged_discard);
    step[SlotChTruncated] = StepWidth'(ingest_count.charged_truncated);
    step[SlotChBadPhi] = StepWidth'(ingest_count.charged_bad_phi);
    step[SlotChPileup] = egress_count.charged_pileup;
    step[SlotChDropped] = egress_count.charged_dropped;
    step[SlotChSent] = egress_count.charged_sent;
    step[SlotNeIn] = StepWidth'(ingest_count.neutral_in);
    step[SlotNeDiscard] = StepWidth'(ingest_count.neutral_discard);
    step[SlotNeTruncated] = StepWidth'(ingest_count.neutral_truncated);
    step[SlotNeBadPhi] = StepWidth'(ingest_count.neutral_bad_phi);
    step[SlotNeCut] = StepWidth'(weight_count.neutral_cut);
    step[SlotNeDropped] = egress_count.neutral_dropped;
    step[SlotNeSent] = egress_count.neutral_sent;
  end

  for (genvar slot = 0; slot < CounterSlots; slot++) begin : g_slot
    if (CounterPresent[slot]) begin : g_counter
      lpw_counter #(
          .WIDTH(CountValueWidth),
          .STEP_WIDTH(StepWidth)
      ) u_counter (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear),
          .step (step[slot]),
          .value(value[slot])
      );
    end else begin : g_empty
      logic unused_step;
      assign unused_step = ^step[slot];
      assign value[slot] = '0;
    end
  end

endmodule
