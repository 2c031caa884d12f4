module lpw_tau_egress_props
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic                           swap,
    input tau_ctx_t                       ctx,
    input logic     [ ListCountWidth-1:0] seeds_kept,
    input logic     [InputCountWidth-1:0] seeds_truncated,
    input logic     [ ListCountWidth-1:0] targets_kept,
    input logic     [InputCountWidth-1:0] targets_truncated,

    input tau_t         [          LIST-1:0] ranked,
    input target_word_t [          LIST-1:0] targets,
    input logic         [ListCountWidth-1:0] taus,
    input logic         [ListCountWidth-1:0] seeds_cleaned,
    input logic         [ListCountWidth-1:0] taus_isolated,
    input logic         [ListCountWidth-1:0] targets_isolated,

    input logic claim,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser,

    input logic        retire_valid,
    input tau_retire_t retire,

    input logic [1:0] occupancy
);

  localparam int unsigned Beats = LIST;
  localparam int unsigned TauBeats = LIST / WordsPerBeat;
  localparam int unsigned BeatIndexWidth = $clog2(Beats);
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned ClaimDelay = TimeClaim - TimeSwap;
  localparam int unsigned FirstLatency = TimeFirstOut - TimeClaim;
  // one ready cycle before the first beat can show, then the older event and this one
  localparam int unsigned ReadyBound = FirstLatency - 1 + 2 * Beats;

  typedef logic [WordWidth-1:0] word_t;

  // the event of the last swap, as the ingest and the lists gave it
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic overlong;
    ingest_count_t count;
    logic [InputCountWidth-1:0] seeds_truncated;
    logic [ListCountWidth-1:0] targets_kept;
    logic [InputCountWidth-1:0] targets_truncated;
  } swapped_t;

  swapped_t swapped;
  logic [AgeWidth-1:0] swap_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_age <= '0;
    end else if (swap) begin
      swap_age <= AgeWidth'(1);
    end else if (swap_age != '0 && swap_age <= AgeWidth'(ClaimDelay)) begin
      swap_age <= swap_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (swap) begin
      swapped.seq <= ctx.seq;
      swapped.overlong <= ctx.overlong;
      swapped.count <= ctx.count;
      swapped.seeds_truncated <= seeds_truncated;
      swapped.targets_kept <= targets_kept;
      swapped.targets_truncated <= targets_truncated;
    end
  end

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

  // the claim's tuser and words, taus then targets
  logic [TuserWidth-1:0] claim_user;
  word_t [2*LIST-1:0] claim_words;

  always_comb begin
    claim_user = '0;
    claim_user[SeqWidth-1:0] = swapped.seq;
    claim_user[TuserOverlongBit] = swapped.overlong;
    claim_user[TuserParticlesTruncatedBit] = swapped.count.truncated != '0;
    claim_user[TuserSeedsTruncatedBit] = swapped.seeds_truncated != '0;
    claim_user[TuserTargetsTruncatedBit] = swapped.targets_truncated != '0;
    for (int k = 0; k < LIST; k++) begin
      claim_words[k] = ranked[k].word;
      claim_words[LIST+k] = targets[k];
    end
  end

  // per buffer entry, written at the claim that keeps the event
  logic [1:0][TuserWidth-1:0] entry_user;
  word_t [1:0][2*LIST-1:0] entry_words;
  logic [1:0][AgeWidth-1:0] entry_age;
  logic [1:0][AgeWidth-1:0] entry_ready;

  // the retire record that the last claim must give
  logic last_claim;
  tau_retire_t expected_retire;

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
      entry_age <= '0;
      entry_ready <= '0;
      hold <= 1'b0;
    end else begin
      hold <= m_axis_tvalid && !m_axis_tready;
      last_claim <= claim;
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
    if (claim && keep) begin
      entry_user[kept_count[0]]  <= claim_user;
      entry_words[kept_count[0]] <= claim_words;
    end
    if (claim) begin
      expected_retire.event_out <= keep;
      expected_retire.event_dropped <= !keep;
      expected_retire.event_overlong <= swapped.overlong;
      expected_retire.event_truncated <= swapped.count.truncated != '0;
      expected_retire.particles_in <= swapped.count.particles_in;
      expected_retire.below_cut <= swapped.count.below_cut;
      expected_retire.truncated <= swapped.count.truncated;
      expected_retire.stored <= swapped.count.stored;
      expected_retire.seeds_in <= swapped.count.seeds_in;
      expected_retire.seeds_truncated <= swapped.seeds_truncated;
      expected_retire.taus <= taus;
      expected_retire.seeds_cleaned <= seeds_cleaned;
      expected_retire.taus_sent <= keep ? taus : '0;
      expected_retire.taus_dropped <= keep ? '0 : taus;
      expected_retire.taus_isolated <= taus_isolated;
      expected_retire.targets_in <= swapped.count.targets_in;
      expected_retire.targets_truncated <= swapped.targets_truncated;
      expected_retire.targets_sent <= keep ? swapped.targets_kept : '0;
      expected_retire.targets_dropped <= keep ? '0 : swapped.targets_kept;
      expected_retire.targets_isolated <= targets_isolated;
    end
  end

  // head beat, the lower-numbered word in the lower half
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

  logic claim_ok;
  logic first_early;
  logic first_due;

  assign claim_ok = claim == (swap_age == AgeWidth'(ClaimDelay));
  assign first_early = m_axis_tvalid && out_beat == '0 && entry_age[head] < AgeWidth'(FirstLatency);
  assign first_due = held != 2'd0 && out_beat == '0 && entry_age[head] >= AgeWidth'(FirstLatency);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // the claim at its fixed cycle after the swap
      assert (claim_ok);

      // tvalid and the beat held until taken
      if (hold) begin
        assert (m_axis_tvalid && m_axis_tdata == hold_data && m_axis_tlast == hold_last &&
                m_axis_tuser == hold_user);
      end

      // two events held at most, the slot count agrees, no beat without a kept event
      assert (held <= 2'd2);
      assert (occupancy == held);
      if (m_axis_tvalid) assert (held != 2'd0);

      // kept events in claim order with their own tuser and words, tlast on the last beat
      if (m_axis_tvalid) begin
        assert (m_axis_tuser == entry_user[head]);
        assert (m_axis_tdata == head_beat);
        assert (m_axis_tlast == (out_beat == BeatIndexWidth'(Beats - 1)));
      end

      // first beat never before its cycle, and shown at it once the older event has left
      assert (!first_early);
      if (first_due) assert (m_axis_tvalid);

      // every kept event leaves within the bound of ready cycles
      for (int e = 0; e < 2; e++) begin
        if (live[e]) assert (entry_ready[e] < AgeWidth'(ReadyBound));
      end

      // one retire record a claim, the cycle after it, with the claim's outcome and counts
      assert (retire_valid == last_claim);
      if (retire_valid) assert (retire == expected_retire);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) claim_ok);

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

  assert property (@(posedge clk) disable iff (!rst_n) !first_early);
  assert property (@(posedge clk) disable iff (!rst_n) first_due |-> m_axis_tvalid);

  for (genvar e = 0; e < 2; e++) begin : g_ready
    assert property (@(posedge clk) disable iff (!rst_n)
        live[e] |-> entry_ready[e] < AgeWidth'(ReadyBound));
  end

  assert property (@(posedge clk) disable iff (!rst_n) retire_valid == last_claim);
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> retire == expected_retire);
`endif

endmodule
