module lpw_jet_ingest
  import lpw_jet_pkg::*;
  import lpw_carry_save_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,

    input  jet_cfg_t                      cfg_next,
    output logic                          event_start,
    output logic           [SeqWidth-1:0] event_seq,
    output discard_count_t                discard_count,

    output entry_t [WordsPerBeat-1:0] insert,

    output logic     swap,
    output jet_ctx_t ctx
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned SwapDelay = TimeSwap - TimeClose;
  localparam int unsigned LowWidth = 14;
  localparam int unsigned EtaHighWidth = PtEtaWidth - LowWidth;
  localparam int unsigned PhiHighWidth = PtPhiWidth - LowWidth;

  // one word with pt*eta and pt*phi as two rows each, whose sum is the product
  typedef struct packed {
    logic [PtWidth-1:0] pt;
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
    logic [1:0][PtEtaWidth-1:0] eta_rows;
    logic [1:0][PtPhiWidth-1:0] phi_rows;
  } partial_t;

  // a word's pt and position
  typedef struct packed {
    logic [PtWidth-1:0] pt;
    logic signed [EtaWidth-1:0] eta;
    logic signed [PhiWidth-1:0] phi;
  } position_t;

  // both products with their lower bits added, the carry out on top, and their upper rows
  typedef struct packed {
    logic [LowWidth:0] eta_low;
    logic [1:0][EtaHighWidth-1:0] eta_high;
    logic [LowWidth:0] phi_low;
    logic [1:0][PhiHighWidth-1:0] phi_high;
  } split_t;

  logic accept;
  logic first_beat;
  logic discard;
  logic close_at_limit;

  // configuration of each buffer's event
  jet_cfg_t [Buffers-1:0] meta_cfg;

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

  // cut and partial products
  logic [WordsPerBeat-1:0] present_next;
  logic [WordsPerBeat-1:0] pass_next;
  partial_t [WordsPerBeat-1:0] partial_next;
  discard_count_t discard_next;
  logic cut_open;
  logic cut_first;
  logic [WordsPerBeat-1:0] cut_present;
  logic [WordsPerBeat-1:0] cut_pass;
  partial_t [WordsPerBeat-1:0] cut_partial;
  discard_count_t cut_discard;

  // lower bits of the products
  logic product_open;
  logic product_first;
  logic [WordsPerBeat-1:0] product_present;
  logic [WordsPerBeat-1:0] product_pass;
  position_t [WordsPerBeat-1:0] product_particle;
  split_t [WordsPerBeat-1:0] product_split;

  // full products and pair order
  particle_t [WordsPerBeat-1:0] full_particle;
  logic order_cross;
  logic [WordsPerBeat-1:0] insert_valid;
  particle_t [WordsPerBeat-1:0] insert_particle;

  // event counts and flags
  ingest_count_t count_base;
  ingest_count_t event_count;
  logic event_overlong;

  // context
  logic swap_load;
  jet_cfg_t swap_cfg;
  logic [SeqWidth-1:0] swap_seq;

  lpw_ingest_front #(
      .cfg_t      (jet_cfg_t),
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

  // The products of pt and a signed coordinate leave the cut stage as the two rows of a
  // carry-save tree, five levels deep, because a multiply with its carry chain there left too
  // little slack.
  always_comb begin
    discard_next = '0;

    for (int w = 0; w < WordsPerBeat; w++) begin
      rows_t eta_rows;
      rows_t phi_rows;

      present_next[w] = in_open && (in_word[w].pt != '0);
      pass_next[w] = present_next[w] && (in_word[w].pt >= meta_cfg[in_buffer].constituent_pt);

      eta_rows = coordinate_rows(MultiplicandWidth'(in_word[w].pt), in_word[w].eta);
      phi_rows =
          coordinate_rows(MultiplicandWidth'(in_word[w].pt), CoordinateWidth'(in_word[w].phi));
      partial_next[w].pt = in_word[w].pt;
      partial_next[w].eta = in_word[w].eta;
      partial_next[w].phi = in_word[w].phi;
      partial_next[w].eta_rows[0] = eta_rows[0][PtEtaWidth-1:0];
      partial_next[w].eta_rows[1] = eta_rows[1][PtEtaWidth-1:0];
      partial_next[w].phi_rows[0] = phi_rows[0][PtPhiWidth-1:0];
      partial_next[w].phi_rows[1] = phi_rows[1][PtPhiWidth-1:0];

      if (in_discard && (in_word[w].pt != '0)) begin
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
      cut_discard <= '0;
    end else begin
      cut_open <= in_open;
      cut_first <= in_first;
      cut_present <= present_next;
      cut_pass <= pass_next;
      cut_discard <= discard_next;
    end
  end

  always_ff @(posedge clk) begin
    cut_partial <= partial_next;
  end

  // lower bits of the products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_open <= 1'b0;
      product_first <= 1'b0;
      product_present <= '0;
      product_pass <= '0;
      discard_count <= '0;
    end else begin
      product_open <= cut_open;
      product_first <= cut_first;
      product_present <= cut_present;
      product_pass <= cut_pass;
      discard_count <= cut_discard;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      product_particle[w].pt <= cut_partial[w].pt;
      product_particle[w].eta <= cut_partial[w].eta;
      product_particle[w].phi <= cut_partial[w].phi;
      product_split[w].eta_low <= (LowWidth + 1)'(cut_partial[w].eta_rows[0][LowWidth-1:0]) +
          (LowWidth + 1)'(cut_partial[w].eta_rows[1][LowWidth-1:0]);
      product_split[w].eta_high[0] <= cut_partial[w].eta_rows[0][PtEtaWidth-1:LowWidth];
      product_split[w].eta_high[1] <= cut_partial[w].eta_rows[1][PtEtaWidth-1:LowWidth];
      product_split[w].phi_low <= (LowWidth + 1)'(cut_partial[w].phi_rows[0][LowWidth-1:0]) +
          (LowWidth + 1)'(cut_partial[w].phi_rows[1][LowWidth-1:0]);
      product_split[w].phi_high[0] <= cut_partial[w].phi_rows[0][PtPhiWidth-1:LowWidth];
      product_split[w].phi_high[1] <= cut_partial[w].phi_rows[1][PtPhiWidth-1:LowWidth];
    end
  end

  // upper bits of the products, added beside the pt compare and ahead of the pair select
  always_comb begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      full_particle[w].pt = product_particle[w].pt;
      full_particle[w].eta = product_particle[w].eta;
      full_particle[w].phi = product_particle[w].phi;
      full_particle[w].pt_eta = {
        product_split[w].eta_high[0] + product_split[w].eta_high[1] +
            EtaHighWidth'(product_split[w].eta_low[LowWidth]),
        product_split[w].eta_low[LowWidth-1:0]
      };
      full_particle[w].pt_phi = {
        product_split[w].phi_high[0] + product_split[w].phi_high[1] +
            PhiHighWidth'(product_split[w].phi_low[LowWidth]),
        product_split[w].phi_low[LowWidth-1:0]
      };
    end
  end

  // The pair is ordered here so that the sorter's loop holds one compare. The higher pt goes
  // to insert[0], and the lower word on a tie or when it is the only one kept.
  assign order_cross = product_pass[1] &&
      (!product_pass[0] || product_particle[1].pt > product_particle[0].pt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_valid <= '0;
    end else begin
      insert_valid[0] <= order_cross || product_pass[0];
      insert_valid[1] <= order_cross ? product_pass[0] : product_pass[1];
    end
  end

  always_ff @(posedge clk) begin
    insert_particle[0] <= order_cross ? full_particle[1] : full_particle[0];
    insert_particle[1] <= order_cross ? full_particle[0] : full_particle[1];
  end

  always_comb begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      insert[w].valid = insert_valid[w];
      insert[w].particle = insert_particle[w];
    end
  end

  // event counts, restarted by the first beat in the same stage as the inserts
  assign count_base = product_first ? '0 : event_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count <= '0;
    end else if (product_open) begin
      event_count.particles_in <= count_base.particles_in +
          InputCountWidth'(product_present[0]) + InputCountWidth'(product_present[1]);
      event_count.below_cut <= count_base.below_cut +
          InputCountWidth'(product_present[0] && !product_pass[0]) +
          InputCountWidth'(product_present[1] && !product_pass[1]);
      event_count.passed <= count_base.passed + InputCountWidth'(product_pass[0]) +
          InputCountWidth'(product_pass[1]);
    end
  end

  // The overlong flag is set at the forced close and restarted when the next event's first beat
  // reaches the count stage, at the same edge that takes the closed event's context.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_overlong <= 1'b0;
    end else if (close_at_limit) begin
      event_overlong <= 1'b1;
    end else if (product_open && product_first) begin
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
  initial begin
    assert (2 ** InputCountWidth > WordsPerBeat * SlotCycles)
    else $fatal(1, "lpw_jet_ingest: InputCountWidth cannot hold an event's particles");
    assert (TimeSwap - TimeClose >= 3 && TimeSwap == TimeClose + IngestStages + 1)
    else $fatal(1, "lpw_jet_ingest: the swap must follow the last insert of the closed event");
  end

  // discarded particles come three cycles after their beat
  assert property (@(posedge clk) disable iff (!rst_n) discard_count != '0 |-> $past(
      accept && discard, 3
  ));

  // inserts only for an open event, the pair ordered by pt with a lone word first
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid != '0 |-> $past(
      accept && !discard, IngestStages
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      insert[1].valid |-> insert[0].valid && insert[0].particle.pt >= insert[1].particle.pt);

  // one swap for every event, in its cycle 90
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |-> ##TimeSwap swap);
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> !swap [* SlotCycles - 1]);

  // the split products add up to pt times eta and phi
  logic [WordsPerBeat-1:0] product_fault;

  always_comb begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      logic signed [PtWidth:0] signed_pt;
      signed_pt = $signed({1'b0, full_particle[w].pt});
      product_fault[w] = full_particle[w].pt_eta != PtEtaWidth'(signed_pt * full_particle[w].eta);
      product_fault[w] |= full_particle[w].pt_phi != PtPhiWidth'(signed_pt * full_particle[w].phi);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) product_open |-> product_fault == '0);

  // the context is taken after the closed event's last count and before the next one's first
  assert property (@(posedge clk) disable iff (!rst_n) swap_load && product_open |-> product_first);
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> int'(ctx.count.particles_in) == int'(ctx.count.below_cut) + int'(ctx.count.passed));
`endif

endmodule
