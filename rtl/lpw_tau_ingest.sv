module lpw_tau_ingest
  import lpw_tau_pkg::*;
#(
    parameter int unsigned PARTICLES = MaxParticles
) (
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,

    input  tau_cfg_t                      cfg_next,
    output logic                          event_start,
    output logic           [SeqWidth-1:0] event_seq,
    output discard_count_t                discard_count,

    output store_write_t [WordsPerBeat-1:0] store_write,
    output list_entry_t  [WordsPerBeat-1:0] seed_insert,
    output list_entry_t  [WordsPerBeat-1:0] target_insert,

    output logic     swap,
    output tau_ctx_t ctx
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned SwapDelay = TimeSwap - TimeClose;
  localparam logic [InputCountWidth-1:0] Capacity = InputCountWidth'(PARTICLES);

  typedef logic [WordsPerBeat-1:0] word_bits_t;

  function automatic logic [InputCountWidth-1:0] tally(input word_bits_t bits);
    tally = '0;
    for (int w = 0; w < WordsPerBeat; w++) begin
      tally = tally + InputCountWidth'(bits[w]);
    end
  endfunction

  logic accept;
  logic first_beat;
  logic discard;
  logic close_at_limit;

  // configuration of each buffer's event
  tau_cfg_t [Buffers-1:0] meta_cfg;

  // front end outputs that this ingest does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AgeWidth-1:0] slot_age;
  logic swap_buffer;
  /* verilator lint_on UNUSEDSIGNAL */

  // input register
  logic in_open;
  logic in_first;
  logic in_discard;
  logic in_buffer;
  logic [BeatWidth-1:0] in_data;
  candidate_t [WordsPerBeat-1:0] in_word;

  // null words, particle cut, seed and target tests
  word_bits_t present_next;
  word_bits_t pass_next;
  word_bits_t seed_next;
  word_bits_t target_next;
  discard_count_t discard_next;
  logic cut_open;
  logic cut_first;
  word_bits_t cut_present;
  word_bits_t cut_pass;
  word_bits_t cut_seed;
  word_bits_t cut_target;
  particle_t [WordsPerBeat-1:0] cut_particle;
  discard_count_t cut_discard;

  // slot numbers, first PARTICLES passing particles of the event
  logic [InputCountWidth-1:0] slot_count;
  logic [InputCountWidth-1:0] slot_base;
  logic room_one;
  logic room_two;
  word_bits_t take_next;
  logic [WordsPerBeat-1:0][SlotWidth-1:0] slot_next;
  logic take_open;
  logic take_first;
  word_bits_t take_present;
  word_bits_t take_pass;
  word_bits_t take_stored;
  word_bits_t take_seed;
  word_bits_t take_target;
  list_item_t [WordsPerBeat-1:0] take_item;

  // store writes and list pairs
  logic seed_cross;
  logic target_cross;
  word_bits_t write_valid;
  list_item_t [WordsPerBeat-1:0] write_item;
  word_bits_t seed_valid;
  list_item_t [WordsPerBeat-1:0] seed_item;
  word_bits_t target_valid;
  list_item_t [WordsPerBeat-1:0] target_item;

  // event counts and flags
  ingest_count_t count_base;
  ingest_count_t event_count;
  logic event_overlong;

  // context
  logic swap_load;
  tau_cfg_t swap_cfg;
  logic [SeqWidth-1:0] swap_seq;

  lpw_ingest_front #(
      .cfg_t      (tau_cfg_t),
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
      .swap_buffer(swap_buffer),
      .swap_cfg(swap_cfg),
      .swap_seq(swap_seq)
  );

  assign event_start = first_beat;
  assign in_word = in_data;

  // null words, the particle cut and the seed and target tests
  always_comb begin
    discard_next = '0;

    for (int w = 0; w < WordsPerBeat; w++) begin
      logic [  PtWidth-1:0] pt;
      logic [TypeWidth-1:0] kind;

      pt = in_word[w].particle.pt;
      kind = in_word[w].particle.kind;
      present_next[w] = in_open && (pt != '0);
      pass_next[w] = present_next[w] && (pt >= meta_cfg[in_buffer].particle_pt);
      seed_next[w] = meta_cfg[in_buffer].seed_types[kind] && LegalTypes[kind] &&
          (pt >= meta_cfg[in_buffer].seed_pt);
      case (kind)
        TypeElectron: begin
          target_next[w] = meta_cfg[in_buffer].target[TargetElectron].enable &&
              (pt >= meta_cfg[in_buffer].target[TargetElectron].pt);
        end
        TypeMuon: begin
          target_next[w] = meta_cfg[in_buffer].target[TargetMuon].enable &&
              (pt >= meta_cfg[in_buffer].target[TargetMuon].pt);
        end
        TypePhoton: begin
          target_next[w] = meta_cfg[in_buffer].target[TargetPhoton].enable &&
              (pt >= meta_cfg[in_buffer].target[TargetPhoton].pt);
        end
        default: target_next[w] = 1'b0;
      endcase

      if (in_discard && (pt != '0)) begin
        discard_next = discard_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_open <= 1'b0;
      cut_first <= 1'b0;
      cut_present <= '0;
      cut_pass <= '0;
      cut_seed <= '0;
      cut_target <= '0;
      cut_discard <= '0;
    end else begin
      cut_open <= in_open;
      cut_first <= in_first;
      cut_present <= present_next;
      cut_pass <= pass_next;
      cut_seed <= seed_next;
      cut_target <= target_next;
      cut_discard <= discard_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      cut_particle[w] <= in_word[w].particle;
    end
  end

  // slot numbers in arrival order, lower word first
  assign slot_base = cut_first ? '0 : slot_count;
  assign room_one  = slot_base < Capacity;
  assign room_two  = slot_base < Capacity - 1'b1;

  always_comb begin
    take_next[0] = cut_pass[0] && room_one;
    take_next[1] = cut_pass[1] && (take_next[0] ? room_two : room_one);
    slot_next[0] = slot_base[SlotWidth-1:0];
    slot_next[1] = slot_base[SlotWidth-1:0] + SlotWidth'(take_next[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else if (cut_open) begin
      slot_count <= slot_base + tally(take_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_open <= 1'b0;
      take_first <= 1'b0;
      take_present <= '0;
      take_pass <= '0;
      take_stored <= '0;
      take_seed <= '0;
      take_target <= '0;
      discard_count <= '0;
    end else begin
      take_open <= cut_open;
      take_first <= cut_first;
      take_present <= cut_present;
      take_pass <= cut_pass;
      take_stored <= take_next;
      take_seed <= take_next & cut_seed;
      take_target <= take_next & cut_target;
      discard_count <= cut_discard;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      take_item[w].slot <= slot_next[w];
      take_item[w].particle <= cut_particle[w];
    end
  end

  // The pairs are ordered here so that each list's loop holds one compare. The higher pt goes
  // to insert[0], and the lower word on a tie or when it is the only one kept.
  assign seed_cross = take_seed[1] &&
      (!take_seed[0] || take_item[1].particle.pt > take_item[0].particle.pt);
  assign target_cross = take_target[1] &&
      (!take_target[0] || take_item[1].particle.pt > take_item[0].particle.pt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid  <= '0;
      seed_valid   <= '0;
      target_valid <= '0;
    end else begin
      write_valid <= take_stored;
      seed_valid[0] <= seed_cross || take_seed[0];
      seed_valid[1] <= seed_cross ? take_seed[0] : take_seed[1];
      target_valid[0] <= target_cross || take_target[0];
      target_valid[1] <= target_cross ? take_target[0] : take_target[1];
    end
  end

  always_ff @(posedge clk) begin
    write_item <= take_item;
    seed_item[0] <= seed_cross ? take_item[1] : take_item[0];
    seed_item[1] <= seed_cross ? take_item[0] : take_item[1];
    target_item[0] <= target_cross ? take_item[1] : take_item[0];
    target_item[1] <= target_cross ? take_item[0] : take_item[1];
  end

  always_comb begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      store_write[w].valid = write_valid[w];
      store_write[w].slot = write_item[w].slot;
      store_write[w].particle = write_item[w].particle;
      seed_insert[w].valid = seed_valid[w];
      seed_insert[w].item = seed_item[w];
      target_insert[w].valid = target_valid[w];
      target_insert[w].item = target_item[w];
    end
  end

  // event counts, restarted by the first beat in the same stage as the pair order
  assign count_base = take_first ? '0 : event_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count <= '0;
    end else if (take_open) begin
      event_count.particles_in <= count_base.particles_in + tally(take_present);
      event_count.below_cut <= count_base.below_cut + tally(take_present & ~take_pass);
      event_count.truncated <= count_base.truncated + tally(take_pass & ~take_stored);
      event_count.stored <= count_base.stored + tally(take_stored);
      event_count.seeds_in <= count_base.seeds_in + tally(take_seed);
      event_count.targets_in <= count_base.targets_in + tally(take_target);
    end
  end

  // The overlong flag is set at the forced close and restarted when the next event's first beat
  // reaches the count stage, at the same edge that takes the closed event's context.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_overlong <= 1'b0;
    end else if (close_at_limit) begin
      event_overlong <= 1'b1;
    end else if (take_open && take_first) begin
      event_overlong <= 1'b0;
    end
  end

  // The context is taken at the edge ending cycle 89. The closed event's last count lands at
  // the edge ending 88 and the next event's first count at the edge ending 89 at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap <= 1'b0;
      ctx  <= '0;
    end else begin
      swap <= swap_load;
      if (swap_load) begin
        ctx.cfg <= swap_cfg;
        ctx.seq <= swap_seq;
        ctx.overlong <= event_overlong;
        ctx.count <= event_count;
      end
    end
  end

`ifndef SYNTHESIS
  logic [WordsPerBeat-1:0] seed_orphan;
  logic [WordsPerBeat-1:0] target_orphan;

  initial begin
    assert (PARTICLES == 32 || PARTICLES == 64 || PARTICLES == MaxParticles)
    else $fatal(1, "lpw_tau_ingest: PARTICLES must be 32, 64 or %0d", MaxParticles);
    assert (2 ** InputCountWidth > WordsPerBeat * SlotCycles)
    else $fatal(1, "lpw_tau_ingest: InputCountWidth cannot hold an event's particles");
    assert (TimeSwap - TimeClose >= 3 && TimeSwap == TimeClose + IngestStages + 1)
    else $fatal(1, "lpw_tau_ingest: the swap must follow the last insert of the closed event");
  end

  // every list entry is a particle written to the store in the same cycle
  always_comb begin
    for (int k = 0; k < WordsPerBeat; k++) begin
      seed_orphan[k]   = seed_insert[k].valid;
      target_orphan[k] = target_insert[k].valid;
      for (int w = 0; w < WordsPerBeat; w++) begin
        if (store_write[w].valid && store_write[w].slot == seed_insert[k].item.slot &&
            store_write[w].particle == seed_insert[k].item.particle) begin
          seed_orphan[k] = 1'b0;
        end
        if (store_write[w].valid && store_write[w].slot == target_insert[k].item.slot &&
            store_write[w].particle == target_insert[k].item.particle) begin
          target_orphan[k] = 1'b0;
        end
      end
    end
  end

  // discarded particles come three cycles after their beat
  assert property (@(posedge clk) disable iff (!rst_n) discard_count != '0 |-> $past(
      accept && discard, 3
  ));

  // writes only for an open event, numbered from slot 0 in arrival order
  assert property (@(posedge clk) disable iff (!rst_n) write_valid != '0 |-> $past(
      accept && !discard, IngestStages
  ));
  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_slot_check
    assert property (@(posedge clk) disable iff (!rst_n)
        take_stored[w] |-> int'(take_item[w].slot) == int'(count_base.stored) +
        ((w == 1) ? int'(take_stored[0]) : 0) && int'(take_item[w].slot) < PARTICLES);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      take_open |-> int'(count_base.stored) == (take_first ? 0 : int'(slot_count) -
      $countones(
      take_stored
  )));

  // both pairs ordered by pt with a lone entry first, and only stored particles in them
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_insert[1].valid |-> seed_insert[0].valid &&
      seed_insert[0].item.particle.pt >= seed_insert[1].item.particle.pt);
  assert property (@(posedge clk) disable iff (!rst_n)
      target_insert[1].valid |-> target_insert[0].valid &&
      target_insert[0].item.particle.pt >= target_insert[1].item.particle.pt);
  assert property (@(posedge clk) disable iff (!rst_n) seed_orphan == '0 && target_orphan == '0);

  // one swap for every event, in its cycle 90
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |-> ##TimeSwap swap);
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> !swap [* SlotCycles - 1]);

  // the context is taken after the closed event's last count and before the next one's first
  assert property (@(posedge clk) disable iff (!rst_n) swap_load && take_open |-> take_first);
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |-> ##(IngestStages - 1)
      take_open && take_first);

  // the closed event's counts balance
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> int'(ctx.count.particles_in) == int'(ctx.count.below_cut) +
      int'(ctx.count.truncated) + int'(ctx.count.stored) && int'(ctx.count.stored) <= PARTICLES &&
      ctx.count.seeds_in <= ctx.count.stored && ctx.count.targets_in <= ctx.count.stored &&
      (ctx.count.truncated == '0 || int'(ctx.count.stored) == PARTICLES));
`endif

endmodule
