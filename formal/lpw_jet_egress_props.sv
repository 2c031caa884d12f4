module lpw_jet_egress_props
  import lpw_jet_pkg::*;
#(
    parameter int unsigned JETS = MaxJets
) (
    input logic clk,
    input logic rst_n,

    input logic                  claim,
    input jet_event_t            event_info,
    input jet_t       [JETS-1:0] ranked,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser,

    input logic        retire_valid,
    input jet_retire_t retire,

    input logic [1:0] occupancy
);

  localparam int unsigned Beats = JETS / WordsPerBeat;
  localparam int unsigned BeatIndexWidth = Beats > 1 ? $clog2(Beats) : 1;
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned FirstLatency = TimeFirstOut - TimeClaim;
  // one ready cycle before the first beat can show, then the older event and this one
  localparam int unsigned ReadyBound = FirstLatency - 1 + 2 * Beats;

  // kept events, two at most
  logic taken;
  logic release_event;
  logic [1:0] kept_count;
  logic [1:0] out_count;
  logic [1:0] held;
  logic keep;
  logic head;
  logic [BeatIndexWidth-1:0] out_beat;

  assign taken = m_axis_tvalid && m_axis_tready;
  assign release_event = taken && m_axis_tlast;
  assign held = kept_count - out_count;
  assign keep = held < 2'd2 || release_event;
  assign head = out_count[0];

  // the claim's tuser and found jets
  logic [TuserWidth-1:0] claim_user;
  logic [JetCountWidth-1:0] claim_found;

  always_comb begin
    claim_user = '0;
    claim_user[SeqWidth-1:0] = event_info.ctx.seq;
    claim_user[TuserTruncatedBit] = event_info.truncated != '0;
    claim_user[TuserOverlongBit] = event_info.ctx.overlong;
    claim_user[TuserSeedsLeftBit] = event_info.seeds_left;
    claim_found = '0;
    for (int k = 0; k < JETS; k++) claim_found = claim_found + JetCountWidth'(ranked[k].found);
  end

  // per buffer entry, written at the claim that keeps the event
  logic [1:0][TuserWidth-1:0] entry_user;
  jet_word_t [1:0][JETS-1:0] entry_words;
  logic [1:0][AgeWidth-1:0] entry_age;
  logic [1:0][AgeWidth-1:0] entry_ready;

  // the last claim, for the retire record
  logic last_claim;
  logic last_kept;
  logic [JetCountWidth-1:0] last_found;

  // beat shown and not taken in the previous cycle
  logic hold;
  logic [BeatWidth-1:0] hold_data;
  logic hold_last;
  logic [TuserWidth-1:0] hold_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= '0;
      out_count <= '0;
      out_beat <= '0;
      last_claim <= 1'b0;
      last_kept <= 1'b0;
      entry_age <= '0;
      entry_ready <= '0;
      hold <= 1'b0;
    end else begin
      hold <= m_axis_tvalid && !m_axis_tready;
      last_claim <= claim;
      if (claim) begin
        last_kept <= keep;
      end
      if (claim && keep) begin
        kept_count <= kept_count + 1'b1;
      end
      if (release_event) begin
        out_count <= out_count + 1'b1;
        out_beat  <= '0;
      end else if (taken) begin
        out_beat <= out_beat + 1'b1;
      end

      for (int e = 0; e < 2; e++) begin
        if (claim && keep && kept_count[0] == 1'(e)) begin
          entry_age[e]   <= AgeWidth'(1);
          entry_ready[e] <= '0;
        end else begin
          // both counts stop at their bound, which keeps the proof's state small
          if (entry_age[e] < AgeWidth'(FirstLatency)) begin
            entry_age[e] <= entry_age[e] + 1'b1;
          end
          if (m_axis_tready && entry_ready[e] < AgeWidth'(ReadyBound)) begin
            entry_ready[e] <= entry_ready[e] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hold_data <= m_axis_tdata;
    hold_last <= m_axis_tlast;
    hold_user <= m_axis_tuser;
    if (claim) begin
      last_found <= claim_found;
    end
    if (claim && keep) begin
      entry_user[kept_count[0]] <= claim_user;
      for (int k = 0; k < JETS; k++) entry_words[kept_count[0]][k] <= ranked[k].word;
    end
  end

  // head beat, the higher-ranked jet in the lower word
  logic [BeatWidth-1:0] head_beat;
  logic [1:0] live;

  always_comb begin
    head_beat = '0;
    for (int b = 0; b < Beats; b++) begin
      if (out_beat == BeatIndexWidth'(b)) begin
        head_beat = {entry_words[head][WordsPerBeat*b+1], entry_words[head][WordsPerBeat*b]};
      end
    end
    for (int e = 0; e < 2; e++) begin
      live[e] = held == 2'd2 || (held == 2'd1 && head == 1'(e));
    end
  end

  logic retire_ok;

  assign retire_ok = retire.event_out == last_kept && retire.event_dropped == !last_kept &&
      retire.jets_found == last_found && retire.jets_sent == (last_kept ? last_found : '0) &&
      retire.jets_dropped == (last_kept ? '0 : last_found);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // tvalid and the beat held until taken
      if (hold) begin
        assert (m_axis_tvalid && m_axis_tdata == hold_data && m_axis_tlast == hold_last &&
                m_axis_tuser == hold_user);
      end

      // two events held at most, the slot count agrees, no beat without a kept event
      assert (held <= 2'd2);
      assert (occupancy == held);
      if (m_axis_tvalid) assert (held != 2'd0);

      // kept events in claim order with their own tuser and jets, tlast on the last beat
      if (m_axis_tvalid) begin
        assert (m_axis_tuser == entry_user[head]);
        assert (m_axis_tdata == head_beat);
        assert (m_axis_tlast == (out_beat == BeatIndexWidth'(Beats - 1)));
      end

      // first beat never before its cycle, and shown at it once the older event has left
      if (m_axis_tvalid && out_beat == '0) assert (entry_age[head] >= AgeWidth'(FirstLatency));
      if (held != 2'd0 && out_beat == '0 && entry_age[head] >= AgeWidth'(FirstLatency)) begin
        assert (m_axis_tvalid);
      end

      // every kept event leaves within the bound of ready cycles
      for (int e = 0; e < 2; e++) begin
        if (live[e]) assert (entry_ready[e] < AgeWidth'(ReadyBound));
      end

      // one retire record a claim, the cycle after it, with the claim's outcome
      assert (retire_valid == last_claim);
      if (retire_valid) assert (retire_ok);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == held);
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> held != 2'd0);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == entry_user[head] && m_axis_tdata == head_beat);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (out_beat == BeatIndexWidth'(Beats - 1)));

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_beat == '0 |-> entry_age[head] >= AgeWidth'(FirstLatency));
  assert property (@(posedge clk) disable iff (!rst_n)
      held != 2'd0 && out_beat == '0 && entry_age[head] >= AgeWidth'(FirstLatency) |->
      m_axis_tvalid);

  for (genvar e = 0; e < 2; e++) begin : g_ready
    assert property (@(posedge clk) disable iff (!rst_n)
        live[e] |-> entry_ready[e] < AgeWidth'(ReadyBound));
  end

  assert property (@(posedge clk) disable iff (!rst_n) retire_valid == last_claim);
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> retire_ok);
`endif

endmodule
