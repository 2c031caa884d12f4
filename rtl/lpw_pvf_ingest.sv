module lpw_pvf_ingest
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128,
    parameter int unsigned BINS   = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,

    input  pvf_cfg_t                      cfg_next,
    output logic                          event_start,
    output logic           [SeqWidth-1:0] event_seq,
    output discard_count_t                discard_count,

    output fill_t [WordsPerBeat-1:0] fill,
    output logic                     fill_bank,

    output logic     ctx_valid,
    output pvf_ctx_t ctx,
    output logic     ctx_buffer,

    input  logic                         store_read_buffer,
    input  logic   [TrackIndexWidth-4:0] store_read_group,
    output track_t [    GroupTracks-1:0] store_tracks
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned SwapDelay = TimeSwap - TimeClose;
  localparam int unsigned DiffWidth = Z0Width + 1;
  localparam int unsigned BinFieldWidth = Z0Width;
  localparam logic [TrackCountWidth-1:0] TrackLimit = TrackCountWidth'(TRACKS);

  // one word after classification
  typedef struct packed {
    logic passes;
    logic in_range;
    logic [BinIndexWidth-1:0] bin;
    logic [PtWidth-1:0] weight;
    track_t word;
  } class_word_t;

  logic accept;
  logic first_beat;
  logic discard;
  logic close_at_limit;

  // configuration of each buffer's event
  pvf_cfg_t [Buffers-1:0] meta_cfg;

  // front end output that this ingest does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AgeWidth-1:0] slot_age;
  /* verilator lint_on UNUSEDSIGNAL */

  // input register
  logic in_open;
  logic in_first;
  logic in_discard;
  logic in_buffer;
  logic [BeatWidth-1:0] in_data;

  // classify
  track_t [WordsPerBeat-1:0] in_word;
  logic [WordsPerBeat-1:0] present_next;
  class_word_t [WordsPerBeat-1:0] class_next;
  discard_count_t discard_next;
  logic class_open;
  logic class_first;
  logic class_buffer;
  logic [WordsPerBeat-1:0] class_present;
  class_word_t [WordsPerBeat-1:0] class_word;
  discard_count_t class_discard;

  // slot assignment and event counts
  logic [TrackCountWidth-1:0] stored_base;
  logic room_one;
  logic room_two;
  logic [WordsPerBeat-1:0] take;
  logic [WordsPerBeat-1:0][TrackIndexWidth-1:0] take_slot;
  logic [WordsPerBeat-1:0] truncate;
  logic [WordsPerBeat-1:0] fill_next;
  logic [WordsPerBeat-1:0] outside_next;
  logic [TrackCountWidth-1:0] event_stored;
  logic event_truncated;
  logic event_overlong;
  ingest_event_count_t count_base;
  ingest_event_count_t event_count;

  // store write and fill
  logic write_buffer;
  logic [WordsPerBeat-1:0] write;
  logic [WordsPerBeat-1:0][TrackIndexWidth-1:0] write_slot;
  track_t [WordsPerBeat-1:0] write_word;

  // context
  logic swap_load;
  logic swap_from;
  pvf_cfg_t swap_cfg;
  logic [SeqWidth-1:0] swap_seq;

  // event framing, input register and configuration snapshot
  lpw_ingest_front #(
      .cfg_t      (pvf_cfg_t),
      .SLOT_CYCLES(SlotCycles),
      .CLOSE_CYCLE(TimeClose),
      .SWAP_DELAY (SwapDelay),
      .SEQ_WIDTH  (SeqWidth),
      .AGE_WIDTH  (AgeWidth),
      .BEAT_WIDTH (BeatWidth)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .accept(accept),
      .first_beat(first_beat),
      .discard(discard),
      .close_at_limit(close_at_limit),
      .slot_age(slot_age),
      .event_seq(event_seq),
      .in_open(in_open),
      .in_first(in_first),
      .in_discard(in_discard),
      .in_buffer(in_buffer),
      .in_data(in_data),
      .buffer_cfg(meta_cfg),
      .swap_load(swap_load),
      .swap_buffer(swap_from),
      .swap_cfg(swap_cfg),
      .swap_seq(swap_seq)
  );

  assign event_start = first_beat;

  // classify: null word, cuts, weight and bin
  assign in_word = in_data;

  always_comb begin
    discard_next = '0;

    for (int w = 0; w < WordsPerBeat; w++) begin
      logic signed [DiffWidth-1:0] z0_diff;
      logic [BinFieldWidth-1:0] bin_field;

      z0_diff = DiffWidth'($signed(in_word[w].z0)) -
          DiffWidth'($signed(meta_cfg[in_buffer].offset));
      bin_field = z0_diff[BinFieldWidth-1:0] >> meta_cfg[in_buffer].width_shift;

      present_next[w] = in_open && (in_word[w].pt != '0);
      class_next[w].passes = (in_word[w].quality >= meta_cfg[in_buffer].quality_cut) &&
          (in_word[w].pt >= meta_cfg[in_buffer].pt_cut);
      class_next[w].in_range = !z0_diff[DiffWidth-1] && (int'(bin_field) < BINS);
      class_next[w].bin = bin_field[BinIndexWidth-1:0];
      class_next[w].weight = (in_word[w].pt < meta_cfg[in_buffer].pt_saturation) ? in_word[w].pt :
          meta_cfg[in_buffer].pt_saturation;
      class_next[w].word = in_word[w];

      if (in_discard && (in_word[w].pt != '0)) begin
        discard_next = discard_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_open <= 1'b0;
      class_first <= 1'b0;
      class_buffer <= 1'b0;
      class_present <= '0;
      class_discard <= '0;
    end else begin
      class_open <= in_open;
      class_first <= in_first;
      class_buffer <= in_buffer;
      class_present <= present_next;
      class_discard <= discard_next;
    end
  end

  always_ff @(posedge clk) begin
    class_word <= class_next;
  end

  // slot assignment, lower word first, up to TRACKS slots an event
  assign stored_base = class_first ? '0 : event_stored;
  assign room_one = stored_base < TrackLimit;
  assign room_two = stored_base < TrackLimit - 1'b1;

  always_comb begin
    take[0] = class_present[0] && room_one;
    take[1] = class_present[1] && (take[0] ? room_two : room_one);
    take_slot[0] = stored_base[TrackIndexWidth-1:0];
    take_slot[1] = stored_base[TrackIndexWidth-1:0] + TrackIndexWidth'(take[0]);
    for (int w = 0; w < WordsPerBeat; w++) begin
      truncate[w] = class_present[w] && !take[w];
      fill_next[w] = take[w] && class_word[w].passes && class_word[w].in_range;
      outside_next[w] = take[w] && class_word[w].passes && !class_word[w].in_range;
    end
  end

  // event counts, restarted by the event's first beat
  assign count_base = class_first ? '0 : event_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_stored <= '0;
      event_truncated <= 1'b0;
      event_count <= '0;
    end else if (class_open) begin
      event_stored <= stored_base + TrackCountWidth'(take[0]) + TrackCountWidth'(take[1]);
      event_truncated <= (event_truncated && !class_first) || (truncate != '0);
      event_count.input_tracks <= count_base.input_tracks + InputCountWidth'(class_present[0]) +
          InputCountWidth'(class_present[1]);
      event_count.truncated <= count_base.truncated + InputCountWidth'(truncate[0]) +
          InputCountWidth'(truncate[1]);
      event_count.filled <= count_base.filled + TrackCountWidth'(fill_next[0]) +
          TrackCountWidth'(fill_next[1]);
      event_count.outside <= count_base.outside + TrackCountWidth'(outside_next[0]) +
          TrackCountWidth'(outside_next[1]);
    end
  end

  // The overlong flag is set at the forced close and restarted by the next event's first beat
  // in the classify stage, which is never before the close's context is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_overlong <= 1'b0;
    end else if (close_at_limit) begin
      event_overlong <= 1'b1;
    end else if (class_first) begin
      event_overlong <= 1'b0;
    end
  end

  // The fills leave a cycle ahead of the store write, because the histogram registers its
  // bin decode before the add.
  always_comb begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      fill[w].valid  = fill_next[w];
      fill[w].bin    = class_word[w].bin;
      fill[w].weight = class_word[w].weight;
    end
  end

  assign fill_bank = class_buffer;

  // store write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer <= 1'b0;
      write <= '0;
      discard_count <= '0;
    end else begin
      write_buffer <= class_buffer;
      write <= take;
      discard_count <= class_discard;
    end
  end

  always_ff @(posedge clk) begin
    write_slot <= take_slot;
    for (int w = 0; w < WordsPerBeat; w++) begin
      write_word[w] <= class_word[w].word;
    end
  end

  lpw_pvf_store #(
      .TRACKS(TRACKS)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .write_buffer(write_buffer),
      .write(write),
      .write_slot(write_slot),
      .write_word(write_word),
      .read_buffer(store_read_buffer),
      .read_group(store_read_group),
      .read_tracks(store_tracks)
  );

  // context taken at the edge ending cycle 88, counted from the event's cycle 85, when the
  // event's counts are final and its last store write and fill are under way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      ctx <= '0;
      ctx_buffer <= 1'b0;
    end else begin
      ctx_valid <= swap_load;
      if (swap_load) begin
        ctx.cfg <= swap_cfg;
        ctx.seq <= swap_seq;
        ctx.truncated <= event_truncated;
        ctx.overlong <= event_overlong;
        ctx.stored <= event_stored;
        ctx.count <= event_count;
        ctx_buffer <= swap_from;
      end
    end
  end

`ifndef SYNTHESIS
  logic ctx_seen;
  logic write_first;
  logic [TRACKS-1:0] slot_written;
  logic [WordsPerBeat-1:0] slot_rewrite;

  initial begin
    assert (TRACKS >= 16 && TRACKS <= MaxTracks && TRACKS % GroupTracks == 0)
    else
      $fatal(
          1,
          "lpw_pvf_ingest: TRACKS must be a multiple of %0d from 16 to %0d",
          GroupTracks,
          MaxTracks
      );
    assert (BINS >= 64 && BINS <= MaxBins && 2 ** $clog2(BINS) == BINS)
    else $fatal(1, "lpw_pvf_ingest: BINS must be a power of two from 64 to %0d", MaxBins);
    assert (2 ** InputCountWidth > WordsPerBeat * SlotCycles)
    else $fatal(1, "lpw_pvf_ingest: InputCountWidth cannot hold an event's tracks");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_seen <= 1'b0;
      write_first <= 1'b0;
      slot_written <= '0;
    end else begin
      if (ctx_valid) begin
        ctx_seen <= 1'b1;
      end
      write_first <= class_first;
      for (int i = 0; i < TRACKS; i++) begin
        if (write_first) begin
          slot_written[i] <= 1'b0;
        end
        for (int w = 0; w < WordsPerBeat; w++) begin
          if (write[w] && int'(write_slot[w]) == i) begin
            slot_written[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    slot_rewrite = '0;
    for (int w = 0; w < WordsPerBeat; w++) begin
      for (int i = 0; i < TRACKS; i++) begin
        if (write[w] && int'(write_slot[w]) == i && slot_written[i] && !write_first) begin
          slot_rewrite[w] = 1'b1;
        end
      end
    end
  end

  // discarded tracks come three cycles after their beat
  assert property (@(posedge clk) disable iff (!rst_n) discard_count != '0 |-> $past(
      accept && discard, 3
  ));

  // no fill outside the bins, and fills only for stored tracks
  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_fill_check
    assert property (@(posedge clk) disable iff (!rst_n) fill[w].valid |-> int'(fill[w].bin) < BINS);
    assert property (@(posedge clk) disable iff (!rst_n) fill[w].valid |=> write[w]);
  end

  // a store slot is written once an event, in the buffer of no event that is being read
  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_write_check
    assert property (@(posedge clk) disable iff (!rst_n)
        write[w] |-> int'(write_slot[w]) < TRACKS && !slot_rewrite[w]);
    assert property (@(posedge clk) disable iff (!rst_n)
        write[w] && ctx_seen |-> write_buffer != ctx_buffer);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      write[0] && write[1] |-> write_slot[1] == write_slot[0] + 1'b1);

  // the context is taken after the event's last count and before the next event's first one
  assert property (@(posedge clk) disable iff (!rst_n) swap_load && class_open |-> class_first);

  // the context's counts agree
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> ctx.stored <= TrackLimit &&
      int'(ctx.count.input_tracks) == int'(ctx.stored) + int'(ctx.count.truncated) &&
      int'(ctx.count.filled) + int'(ctx.count.outside) <= int'(ctx.stored) &&
      ctx.truncated == (ctx.count.truncated != '0));
`endif

endmodule
