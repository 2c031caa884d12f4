module lpw_egress_track
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [SlotWidth:0] track_slot,
    input logic               track_parity,

    input logic claim_valid,
    input ctx_t claim_ctx,

    input logic                       copy_valid,
    input logic                       copy_phase,
    input logic  [CopyGroupWidth-1:0] copy_group,
    input copy_t [     CopyWidth-1:0] copies,

    input logic                               neutral_valid,
    input logic         [AlphaGroupWidth-1:0] neutral_group,
    input neutral_out_t [ AlphaGroupSize-1:0] neutrals,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser
);

  localparam int unsigned PosWidth = CountWidth + 1;
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned FirstLatency = TimeFirstOut - TimeClaim;
  localparam int unsigned FirstBound = (LANES + 1 > FirstLatency) ? LANES + 1 : FirstLatency;

  // claims and output events as the spec counts them
  logic taken;
  logic release_event;
  logic [1:0] kept_count;
  logic [1:0] out_count;
  logic [1:0] held;
  logic keep;
  logic [PosWidth-2:0] out_beat;

  // charged copy of the tracked slot
  logic [LANES-1:0] pass;
  cand_t charged_word;
  logic [PosWidth-1:0] pass_total;
  logic [PosWidth-1:0] pass_below;

  // tracked event
  logic track_claim;
  logic active;
  logic collecting;
  logic [1:0] event_id;
  logic [TuserWidth-1:0] event_user;
  logic [PosWidth-1:0] charged_total;
  logic [PosWidth-1:0] charged_below;
  logic [PosWidth-1:0] neutral_total;
  logic [PosWidth-1:0] neutral_below;
  logic present;
  cand_t word;
  logic alone;
  logic waiting;
  logic ready_all;
  logic [WaitWidth-1:0] wait_cycles;

  // beat checks
  logic [PosWidth-1:0] words;
  logic [PosWidth-1:0] position;
  logic [PosWidth-2:0] last_beat;
  logic current;
  logic first_shown;
  cand_t beat_word;
  logic [PosWidth-1:0] group_total;
  logic [PosWidth-1:0] group_below;
  logic group_present;
  cand_t group_word;

  assign taken = m_axis_tvalid && m_axis_tready;
  assign release_event = taken && m_axis_tlast;
  assign held = kept_count - out_count;
  assign keep = (held < 2'd2) || release_event;
  assign track_claim = claim_valid && keep && (kept_count[0] == track_parity);

  always_comb begin
    pass_total = '0;
    pass_below = '0;
    for (int i = 0; i < LANES; i++) begin
      pass_total = pass_total + PosWidth'(pass[i]);
      if ((SlotWidth + 1)'(i) < track_slot) begin
        pass_below = pass_below + PosWidth'(pass[i]);
      end
    end
  end

  always_comb begin
    group_total = '0;
    group_below = '0;
    group_present = 1'b0;
    group_word = '0;
    for (int j = 0; j < AlphaGroupSize; j++) begin
      logic [SlotWidth:0] slot;
      slot = (SlotWidth + 1)'(LANES + AlphaGroupSize * int'(neutral_group) + j);
      group_total = group_total + PosWidth'(neutrals[j].keep);
      if (slot < track_slot) begin
        group_below = group_below + PosWidth'(neutrals[j].keep);
      end
      if (slot == track_slot) begin
        group_present = neutrals[j].keep;
        group_word = neutrals[j].word;
      end
    end
  end

  // charged copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass <= '0;
    end else if (copy_valid && !copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        if (CopyWidth * int'(copy_group) + k < LANES) begin
          pass[CopyWidth*copy_group+k] <= copies[k].valid && copies[k].word.pv;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid && !copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        if ((SlotWidth + 1)'(CopyWidth * int'(copy_group) + k) == track_slot) begin
          charged_word <= copies[k].word;
        end
      end
    end
  end

  // claim and output counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= '0;
      out_count  <= '0;
      out_beat   <= '0;
    end else begin
      if (claim_valid && keep) begin
        kept_count <= kept_count + 1'b1;
      end
      if (release_event) begin
        out_count <= out_count + 1'b1;
        out_beat  <= '0;
      end else if (taken) begin
        out_beat <= out_beat + 1'b1;
      end
    end
  end

  // tracked event, the claim opens it and its last beat closes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      collecting <= 1'b0;
      event_id <= '0;
      event_user <= '0;
      charged_total <= '0;
      charged_below <= '0;
      neutral_total <= '0;
      neutral_below <= '0;
      present <= 1'b0;
      word <= '0;
      alone <= 1'b0;
      waiting <= 1'b0;
      ready_all <= 1'b0;
      wait_cycles <= '0;
    end else begin
      if (release_event && current) begin
        active <= 1'b0;
      end
      if (claim_valid) begin
        collecting <= 1'b0;
      end else if (neutral_valid && collecting) begin
        neutral_total <= neutral_total + group_total;
        neutral_below <= neutral_below + group_below;
        if (track_slot >= (SlotWidth + 1)'(LANES + AlphaGroupSize * int'(neutral_group)) &&
            track_slot < (SlotWidth + 1)'(LANES + AlphaGroupSize * (int'(neutral_group) + 1))) begin
          present <= group_present;
          word <= group_word;
        end
      end

      if (waiting) begin
        wait_cycles <= wait_cycles + 1'b1;
        if (!m_axis_tready) begin
          ready_all <= 1'b0;
        end
        if (first_shown) begin
          waiting <= 1'b0;
        end
      end

      if (track_claim) begin
        active <= 1'b1;
        collecting <= 1'b1;
        event_id <= kept_count;
        event_user <= {claim_ctx.overlong, claim_ctx.truncated, claim_ctx.seq};
        charged_total <= pass_total;
        charged_below <= pass_below;
        neutral_total <= '0;
        neutral_below <= '0;
        present <= (track_slot < (SlotWidth + 1)'(LANES)) && pass[track_slot[SlotWidth-1:0]];
        word <= charged_word;
        alone <= (held == 2'd0) || ((held == 2'd1) && release_event);
        waiting <= 1'b1;
        ready_all <= m_axis_tready;
        wait_cycles <= WaitWidth'(1);
      end
    end
  end

  assign words = charged_total + neutral_total;
  assign position = (track_slot < (SlotWidth + 1)'(LANES)) ? charged_below : charged_total + neutral_below;
  assign last_beat = (words == '0) ? '0 : (PosWidth - 1)'((words - 1'b1) >> 1);
  assign current = active && (out_count == event_id);
  assign first_shown = current && m_axis_tvalid && (out_beat == '0);
  assign beat_word = position[0] ? m_axis_tdata[BeatWidth-1:WordWidth] : m_axis_tdata[WordWidth-1:0];

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // output events leave in claim order, each with its own tuser
      if (taken && current) assert (m_axis_tuser == event_user);

      // tlast on the last beat and no other
      if (taken && current) assert (m_axis_tlast == (out_beat == last_beat));

      // every kept word leaves once, at its position
      if (taken && current && present && out_beat == position[PosWidth-1:1])
        assert (beat_word == word);

      // an odd or empty event pads with zero
      if (taken && current && out_beat == last_beat && (words[0] || words == '0)) begin
        assert (m_axis_tdata[BeatWidth-1:WordWidth] == '0);
      end
      if (taken && current && words == '0) assert (m_axis_tdata[WordWidth-1:0] == '0);

      // first beat within the bound while the consumer is ready
      if (waiting && ready_all && wait_cycles >= WaitWidth'(FirstBound)) assert (first_shown);

      // fixed latency when no other event is held
      if (waiting && alone) assert (first_shown == (wait_cycles == WaitWidth'(FirstLatency)));
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) taken && current |-> m_axis_tuser == event_user);
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && current |-> m_axis_tlast == (out_beat == last_beat));
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && current && present && out_beat == position[PosWidth-1:1] |-> beat_word == word);
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && current && out_beat == last_beat && (words[0] || words == '0) |->
      m_axis_tdata[BeatWidth-1:WordWidth] == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      taken && current && words == '0 |-> m_axis_tdata[WordWidth-1:0] == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && ready_all && wait_cycles >= WaitWidth'(FirstBound) |-> first_shown);
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && alone |-> first_shown == (wait_cycles == WaitWidth'(FirstLatency)));
`endif

endmodule
