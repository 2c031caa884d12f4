module lpw_ingest
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,

    input  cfg_t                cfg_next,
    output logic                event_start,
    output logic [SeqWidth-1:0] event_seq,

    output ingest_count_t count,

    output logic                         ctx_valid,
    output ctx_t                         ctx,
    output logic                         target_load,
    output logic                         target_phase,
    output target_t [         LANES-1:0] targets,
    output logic                         ref_valid,
    output logic                         ref_phase,
    output ref_t    [  RefsPerCycle-1:0] refs,
    output logic                         copy_valid,
    output logic                         copy_phase,
    output logic    [CopyGroupWidth-1:0] copy_group,
    output copy_t   [     CopyWidth-1:0] copies
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned SwapDelay = TimeSwap - TimeClose;
  localparam int unsigned RefCycles = LANES / RefsPerCycle;
  localparam int unsigned CopyCycles = LANES / CopyWidth;
  localparam int unsigned ReadTimeWidth = 7;
  localparam int unsigned NeutralStart = TimeNeutralLoad - TimeSwap;
  localparam int unsigned CopyChargedStart = TimeCopyCharged - TimeSwap;
  localparam int unsigned CopyNeutralStart = TimeCopyNeutral - TimeSwap;
  localparam int unsigned ReadLast = CopyNeutralStart + MaxLanes / CopyWidth - 1;
  localparam int unsigned ProductWidth = 2 * PtWidth;
  localparam int unsigned ProductIndexWidth = $clog2(ProductWidth);
  localparam int unsigned HalfWidth = PtWidth / 2;

  // per-word pipeline records
  typedef struct packed {
    logic write;
    logic charged;
    logic [SlotWidth-1:0] slot;
    logic [RegionWidth-1:0] region;
    cand_t word;
  } store_req_t;

  // candidates of one beat by class and cause
  typedef struct packed {
    logic [1:0] charged_in;
    logic [1:0] charged_truncated;
    logic [1:0] charged_bad_phi;
    logic [1:0] neutral_in;
    logic [1:0] neutral_truncated;
    logic [1:0] neutral_bad_phi;
    logic [1:0] charged_discard;
    logic [1:0] neutral_discard;
    logic [1:0] bad_type;
  } beat_count_t;

  logic accept;
  logic first_beat;
  logic discard;
  logic close_at_limit;
  logic [AgeWidth-1:0] slot_age;
  logic fill_buffer;

  // per-buffer event context
  cfg_t [Buffers-1:0] meta_cfg;
  logic [Buffers-1:0][SeqWidth-1:0] meta_seq;
  logic [Buffers-1:0] meta_truncated;
  logic [Buffers-1:0] meta_overlong;
  logic [Buffers-1:0][CountWidth-1:0] meta_charged;
  logic [Buffers-1:0][CountWidth-1:0] meta_neutral;
  input_count_t [Buffers-1:0] meta_charged_input;
  input_count_t [Buffers-1:0] meta_neutral_input;

  // input register
  logic in_store;
  logic in_discard;
  logic in_buffer;
  logic [BeatWidth-1:0] in_data;

  // classify
  cand_t [WordsPerBeat-1:0] in_word;
  logic [WordsPerBeat-1:0] word_present;
  logic [WordsPerBeat-1:0] word_charged;
  logic [WordsPerBeat-1:0] word_neutral;
  logic [WordsPerBeat-1:0] word_phi_ok;
  logic [WordsPerBeat-1:0][RegionWidth-1:0] word_region;
  store_req_t [WordsPerBeat-1:0] class_req;
  logic [CountWidth-1:0] charged_fill;
  logic [CountWidth-1:0] neutral_fill;
  logic truncated_now;
  beat_count_t count_next;
  beat_count_t beat_count;

  // pt squared
  logic class_buffer;
  store_req_t [WordsPerBeat-1:0] square_req;
  logic [WordsPerBeat-1:0][PtWidth-1:0] square_high;
  logic [WordsPerBeat-1:0][PtWidth-1:0] square_cross;
  logic [WordsPerBeat-1:0][PtWidth-1:0] square_low;
  logic [WordsPerBeat-1:0][ProductIndexWidth-2:0] square_lead;
  logic [WordsPerBeat-1:0][ProductWidth-1:0] write_product;
  logic [WordsPerBeat-1:0][ProductIndexWidth-2:0] write_lead;
  logic write_buffer;
  store_req_t [WordsPerBeat-1:0] write_req;
  term_t [WordsPerBeat-1:0] write_term;

  // event store
  cand_t [Buffers-1:0][LANES-1:0] charged_word;
  logic [Buffers-1:0][LANES-1:0][RegionWidth-1:0] charged_region;
  term_t [Buffers-1:0][LANES-1:0] charged_pt_sq;
  cand_t [Buffers-1:0][LANES-1:0] neutral_word;
  logic [Buffers-1:0][LANES-1:0][RegionWidth-1:0] neutral_region;
  logic [Buffers-1:0][LANES-1:0] charged_write;
  logic [Buffers-1:0][LANES-1:0] neutral_write;
  logic [Buffers-1:0][LANES-1:0] charged_select;
  logic [Buffers-1:0][LANES-1:0] neutral_select;

  // read side
  logic [SwapDelay-2:0] swap_pipe;
  logic [SwapDelay-2:0] swap_buffer;
  logic read_active;
  logic read_buffer;
  logic [ReadTimeWidth-1:0] read_time;
  logic [LANES-1:0] charged_occupied;
  logic [LANES-1:0] neutral_occupied;
  logic ref_charged;
  logic ref_neutral;
  logic copy_charged;
  logic copy_neutral;
  logic [ReadTimeWidth-1:0] ref_index;
  logic [ReadTimeWidth-1:0] copy_index;

  // event framing
  lpw_event_framer #(
      .SLOT_CYCLES(SlotCycles),
      .CLOSE_CYCLE(TimeClose),
      .SEQ_WIDTH  (SeqWidth),
      .AGE_WIDTH  (AgeWidth)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .accept(accept),
      .first_beat(first_beat),
      .discard(discard),
      .close_at_limit(close_at_limit),
      .slot_age(slot_age),
      .event_seq(event_seq),
      .fill_buffer(fill_buffer)
  );

  assign event_start = first_beat;

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_store   <= 1'b0;
      in_discard <= 1'b0;
      in_buffer  <= 1'b0;
    end else begin
      in_store   <= accept && !discard;
      in_discard <= accept && discard;
      in_buffer  <= first_beat ? !fill_buffer : fill_buffer;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data <= s_axis_tdata;
    end
  end

  // event context
  always_ff @(posedge clk) begin
    if (first_beat) begin
      meta_cfg[!fill_buffer] <= cfg_next;
      meta_seq[!fill_buffer] <= event_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_truncated <= '0;
      meta_overlong <= '0;
      meta_charged <= '0;
      meta_neutral <= '0;
      meta_charged_input <= '0;
      meta_neutral_input <= '0;
    end else begin
      if (in_store) begin
        meta_charged[in_buffer] <= charged_fill;
        meta_neutral[in_buffer] <= neutral_fill;
        if (truncated_now) begin
          meta_truncated[in_buffer] <= 1'b1;
        end
      end
      if (close_at_limit) begin
        meta_overlong[fill_buffer] <= 1'b1;
      end

      // the event's counts, one cycle behind the beat
      meta_charged_input[class_buffer].total <= meta_charged_input[class_buffer].total +
          EventCountWidth'(beat_count.charged_in);
      meta_charged_input[class_buffer].truncated <= meta_charged_input[class_buffer].truncated +
          EventCountWidth'(beat_count.charged_truncated);
      meta_charged_input[class_buffer].bad_phi <= meta_charged_input[class_buffer].bad_phi +
          EventCountWidth'(beat_count.charged_bad_phi);
      meta_neutral_input[class_buffer].total <= meta_neutral_input[class_buffer].total +
          EventCountWidth'(beat_count.neutral_in);
      meta_neutral_input[class_buffer].truncated <= meta_neutral_input[class_buffer].truncated +
          EventCountWidth'(beat_count.neutral_truncated);
      meta_neutral_input[class_buffer].bad_phi <= meta_neutral_input[class_buffer].bad_phi +
          EventCountWidth'(beat_count.neutral_bad_phi);

      if (first_beat) begin
        meta_truncated[!fill_buffer] <= 1'b0;
        meta_overlong[!fill_buffer] <= 1'b0;
        meta_charged[!fill_buffer] <= '0;
        meta_neutral[!fill_buffer] <= '0;
        meta_charged_input[!fill_buffer] <= '0;
        meta_neutral_input[!fill_buffer] <= '0;
      end
    end
  end

  // classify
  assign in_word = in_data;

  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_word
    lpw_ingest_word u_word (
        .pt(in_word[w].pt),
        .eta(in_word[w].eta),
        .phi(in_word[w].phi),
        .ptype(in_word[w].ptype),
        .region_last(meta_cfg[in_buffer].region_last),
        .eta_bound(meta_cfg[in_buffer].eta_bound),
        .present(word_present[w]),
        .charged(word_charged[w]),
        .neutral(word_neutral[w]),
        .phi_ok(word_phi_ok[w]),
        .region(word_region[w])
    );
  end

  // slot assignment and counts, lower word first
  always_comb begin
    charged_fill = meta_charged[in_buffer];
    neutral_fill = meta_neutral[in_buffer];
    truncated_now = 1'b0;
    count_next = '0;
    class_req = '0;

    for (int w = 0; w < WordsPerBeat; w++) begin
      class_req[w].charged = word_charged[w];
      class_req[w].region = word_region[w];
      class_req[w].word = in_word[w];

      if (in_discard && word_present[w]) begin
        if (word_charged[w]) begin
          count_next.charged_discard = count_next.charged_discard + 1'b1;
        end else if (word_neutral[w]) begin
          count_next.neutral_discard = count_next.neutral_discard + 1'b1;
        end else begin
          count_next.bad_type = count_next.bad_type + 1'b1;
        end
      end

      if (in_store && word_present[w]) begin
        if (word_charged[w]) begin
          count_next.charged_in = count_next.charged_in + 1'b1;
          if (!word_phi_ok[w]) begin
            count_next.charged_bad_phi = count_next.charged_bad_phi + 1'b1;
          end else if (charged_fill == CountWidth'(LANES)) begin
            count_next.charged_truncated = count_next.charged_truncated + 1'b1;
            truncated_now = 1'b1;
          end else begin
            class_req[w].write = 1'b1;
            class_req[w].slot = SlotWidth'(charged_fill);
            charged_fill = charged_fill + 1'b1;
          end
        end else if (word_neutral[w]) begin
          count_next.neutral_in = count_next.neutral_in + 1'b1;
          if (!word_phi_ok[w]) begin
            count_next.neutral_bad_phi = count_next.neutral_bad_phi + 1'b1;
          end else if (neutral_fill == CountWidth'(LANES)) begin
            count_next.neutral_truncated = count_next.neutral_truncated + 1'b1;
            truncated_now = 1'b1;
          end else begin
            class_req[w].write = 1'b1;
            class_req[w].slot = SlotWidth'(neutral_fill);
            neutral_fill = neutral_fill + 1'b1;
          end
        end else begin
          count_next.bad_type = count_next.bad_type + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count   <= '0;
      class_buffer <= 1'b0;
      square_req   <= '0;
    end else begin
      beat_count   <= count_next;
      class_buffer <= in_buffer;
      square_req   <= class_req;
    end
  end

  // discarded beats and illegal types go to the counters directly
  assign count.charged_discard = beat_count.charged_discard;
  assign count.neutral_discard = beat_count.neutral_discard;
  assign count.bad_type = beat_count.bad_type;

  // pt squared from three 8 by 8 products, summed in the next stage and normalized at the store
  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_square
    always_ff @(posedge clk) begin
      square_high[w]  <= in_word[w].pt[PtWidth-1:HalfWidth] * in_word[w].pt[PtWidth-1:HalfWidth];
      square_cross[w] <= in_word[w].pt[PtWidth-1:HalfWidth] * in_word[w].pt[HalfWidth-1:0];
      square_low[w]   <= in_word[w].pt[HalfWidth-1:0] * in_word[w].pt[HalfWidth-1:0];
    end

    // leading one of pt, which places the square's within one bit
    always_ff @(posedge clk) begin
      logic [ProductIndexWidth-2:0] lead;
      lead = '0;
      for (int i = 0; i < PtWidth; i++) begin
        if (in_word[w].pt[i]) begin
          lead = (ProductIndexWidth - 1)'(i);
        end
      end
      square_lead[w] <= lead;
    end

    always_ff @(posedge clk) begin
      write_product[w] <= (ProductWidth'(square_high[w]) << PtWidth) +
          (ProductWidth'(square_cross[w]) << (HalfWidth + 1)) + ProductWidth'(square_low[w]);
      write_lead[w] <= square_lead[w];
    end

    lpw_ingest_pt_sq #(
        .ProductWidth(ProductWidth),
        .ProductIndexWidth(ProductIndexWidth)
    ) u_pt_sq (
        .product(write_product[w]),
        .root_lead(write_lead[w]),
        .pt_sq(write_term[w])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer <= 1'b0;
      write_req <= '0;
    end else begin
      write_buffer <= class_buffer;
      write_req <= square_req;
    end
  end

  // event store, one enable per slot so that it stays in flops
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      for (int i = 0; i < LANES; i++) begin
        charged_select[b][i] = 1'b0;
        neutral_select[b][i] = 1'b0;
        charged_write[b][i]  = 1'b0;
        neutral_write[b][i]  = 1'b0;
        for (int w = 0; w < WordsPerBeat; w++) begin
          if (write_req[w].write && (write_buffer == 1'(b)) && (write_req[w].slot == SlotWidth'(i))) begin
            if (write_req[w].charged) begin
              charged_write[b][i]  = 1'b1;
              charged_select[b][i] = 1'(w);
            end else begin
              neutral_write[b][i]  = 1'b1;
              neutral_select[b][i] = 1'(w);
            end
          end
        end
      end
    end
  end

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    for (genvar i = 0; i < LANES; i++) begin : g_slot
      always_ff @(posedge clk) begin
        if (charged_write[b][i]) begin
          charged_word[b][i]   <= write_req[charged_select[b][i]].word;
          charged_region[b][i] <= write_req[charged_select[b][i]].region;
          charged_pt_sq[b][i]  <= write_term[charged_select[b][i]];
        end
        if (neutral_write[b][i]) begin
          neutral_word[b][i]   <= write_req[neutral_select[b][i]].word;
          neutral_region[b][i] <= write_req[neutral_select[b][i]].region;
        end
      end
    end
  end

  // swap at cycle 89, counted from the event's cycle 85
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pipe   <= '0;
      swap_buffer <= '0;
      read_active <= 1'b0;
      read_buffer <= 1'b0;
      read_time   <= '0;
    end else begin
      swap_pipe   <= {swap_pipe[SwapDelay-3:0], slot_age == AgeWidth'(TimeClose)};
      swap_buffer <= {swap_buffer[SwapDelay-3:0], fill_buffer};
      if (swap_pipe[SwapDelay-2]) begin
        read_active <= 1'b1;
        read_buffer <= swap_buffer[SwapDelay-2];
        read_time   <= '0;
      end else if (read_active) begin
        read_time <= read_time + 1'b1;
        if (read_time == ReadTimeWidth'(ReadLast)) begin
          read_active <= 1'b0;
        end
      end
    end
  end

  // read-side strobes
  always_comb begin
    ref_charged = read_active && (read_time < ReadTimeWidth'(RefCycles));
    ref_neutral = read_active && (read_time >= ReadTimeWidth'(NeutralStart)) &&
        (read_time < ReadTimeWidth'(NeutralStart + RefCycles));
    copy_charged = read_active && (read_time >= ReadTimeWidth'(CopyChargedStart)) &&
        (read_time < ReadTimeWidth'(CopyChargedStart + CopyCycles));
    copy_neutral = read_active && (read_time >= ReadTimeWidth'(CopyNeutralStart)) &&
        (read_time < ReadTimeWidth'(CopyNeutralStart + CopyCycles));
    ref_index = ref_neutral ? read_time - ReadTimeWidth'(NeutralStart) : read_time;
    copy_index = copy_neutral ? read_time - ReadTimeWidth'(CopyNeutralStart) :
        read_time - ReadTimeWidth'(CopyChargedStart);
  end

  assign ctx_valid = read_active && (read_time == '0);
  assign target_load = read_active && ((read_time == '0) || (read_time == ReadTimeWidth'(NeutralStart)));
  assign target_phase = read_time != '0;
  assign ref_valid = ref_charged || ref_neutral;
  assign ref_phase = ref_neutral;
  assign copy_valid = copy_charged || copy_neutral;
  assign copy_phase = copy_neutral;
  assign copy_group = CopyGroupWidth'(copy_index);

  always_comb begin
    ctx.cfg = meta_cfg[read_buffer];
    ctx.seq = meta_seq[read_buffer];
    ctx.truncated = meta_truncated[read_buffer];
    ctx.overlong = meta_overlong[read_buffer];
    ctx.charged_count = meta_charged[read_buffer];
    ctx.neutral_count = meta_neutral[read_buffer];
    ctx.charged_input = meta_charged_input[read_buffer];
    ctx.neutral_input = meta_neutral_input[read_buffer];
  end

  // occupied slots of the buffer to be read, taken in the cycle before the swap when its
  // counts are final, so that no count compare sits in front of the copy-out mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_occupied <= '0;
      neutral_occupied <= '0;
    end else if (swap_pipe[SwapDelay-2]) begin
      for (int i = 0; i < LANES; i++) begin
        charged_occupied[i] <= CountWidth'(i) < meta_charged[swap_buffer[SwapDelay-2]];
        neutral_occupied[i] <= CountWidth'(i) < meta_neutral[swap_buffer[SwapDelay-2]];
      end
    end
  end

  // targets, refs and copies read straight from the store flops
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (target_phase) begin
        targets[i].valid = neutral_occupied[i];
        targets[i].eta   = neutral_word[read_buffer][i].eta;
        targets[i].phi   = neutral_word[read_buffer][i].phi;
      end else begin
        targets[i].valid = charged_occupied[i];
        targets[i].eta   = charged_word[read_buffer][i].eta;
        targets[i].phi   = charged_word[read_buffer][i].phi;
      end
      if (!targets[i].valid) begin
        targets[i].eta = '0;
        targets[i].phi = '0;
      end
    end

    for (int r = 0; r < RefsPerCycle; r++) begin
      refs[r] = '0;
      for (int i = 0; i < LANES; i++) begin
        if (i == RefsPerCycle * int'(ref_index) + r) begin
          refs[r].valid = charged_occupied[i] && charged_word[read_buffer][i].pv;
          refs[r].eta   = charged_word[read_buffer][i].eta;
          refs[r].phi   = charged_word[read_buffer][i].phi;
          refs[r].pt_sq = charged_pt_sq[read_buffer][i];
        end
      end
      if (!refs[r].valid) begin
        refs[r] = '0;
      end
    end

    for (int k = 0; k < CopyWidth; k++) begin
      copies[k] = '0;
      for (int i = 0; i < LANES; i++) begin
        if (i == CopyWidth * int'(copy_index) + k) begin
          if (copy_neutral) begin
            copies[k].valid  = neutral_occupied[i];
            copies[k].region = neutral_region[read_buffer][i];
            copies[k].word   = neutral_word[read_buffer][i];
          end else begin
            copies[k].valid  = charged_occupied[i];
            copies[k].region = charged_region[read_buffer][i];
            copies[k].word   = charged_word[read_buffer][i];
          end
        end
      end
      if (!copies[k].valid) begin
        copies[k] = '0;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 8 && LANES <= MaxLanes && LANES % 8 == 0)
    else $fatal(1, "lpw_ingest: LANES must be a multiple of 8 up to %0d", MaxLanes);
    assert (2 ** EventCountWidth > WordsPerBeat * SlotCycles)
    else $fatal(1, "lpw_ingest: EventCountWidth cannot hold an event's candidates");
  end

  // fill counts never pass the lane count
  for (genvar b = 0; b < Buffers; b++) begin : g_count_check
    assert property (@(posedge clk) disable iff (!rst_n)
        meta_charged[b] <= CountWidth'(LANES) && meta_neutral[b] <= CountWidth'(LANES));
  end

  // a store buffer is never written while its event still reads it
  for (genvar b = 0; b < Buffers; b++) begin : g_store_check
    for (genvar i = 0; i < LANES; i++) begin : g_slot_check
      assert property (@(posedge clk) disable iff (!rst_n)
          (charged_write[b][i] || neutral_write[b][i]) |-> !(read_active && read_buffer == 1'(b)));
    end
  end

  // the swap finds the event's last store write done
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> !(write_req[0].write || write_req[1].write) || write_buffer != read_buffer);
  assert property (@(posedge clk) disable iff (!rst_n) swap_pipe[SwapDelay-2] |-> !read_active);

  // the occupancy taken before the swap holds for the whole read
  for (genvar i = 0; i < LANES; i++) begin : g_occupied_check
    assert property (@(posedge clk) disable iff (!rst_n)
        read_active |-> charged_occupied[i] == (CountWidth'(i) < meta_charged[read_buffer]) &&
        neutral_occupied[i] == (CountWidth'(i) < meta_neutral[read_buffer]));
  end

  // every candidate of the open beats is stored, truncated or has an illegal phi
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> int'(ctx.charged_input.total) == int'(ctx.charged_count) +
      int'(ctx.charged_input.truncated) + int'(ctx.charged_input.bad_phi) &&
      int'(ctx.neutral_input.total) == int'(ctx.neutral_count) +
      int'(ctx.neutral_input.truncated) + int'(ctx.neutral_input.bad_phi));

  // an event's counts are complete at the swap, and a buffer is cleared only after its last count
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && class_buffer == read_buffer |->
      beat_count.charged_in == '0 && beat_count.neutral_in == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat && class_buffer != fill_buffer |->
      beat_count.charged_in == '0 && beat_count.neutral_in == '0);
`endif

endmodule
