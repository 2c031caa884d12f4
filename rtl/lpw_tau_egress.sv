module lpw_tau_egress
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic                           swap,
    // the configuration of the context is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input tau_ctx_t                       ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [ ListCountWidth-1:0] seeds_kept,
    input logic     [InputCountWidth-1:0] seeds_truncated,
    input logic     [ ListCountWidth-1:0] targets_kept,
    input logic     [InputCountWidth-1:0] targets_truncated,

    // the full-width pt of the ranked taus is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input tau_t         [          LIST-1:0] ranked,
    /* verilator lint_on UNUSEDSIGNAL */
    input target_word_t [          LIST-1:0] targets,
    input logic         [ListCountWidth-1:0] taus,
    input logic         [ListCountWidth-1:0] seeds_cleaned,
    input logic         [ListCountWidth-1:0] taus_isolated,
    input logic         [ListCountWidth-1:0] targets_isolated,

    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [ BeatWidth-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic [TuserWidth-1:0] m_axis_tuser,

    output logic        retire_valid,
    output tau_retire_t retire
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Beats = LIST;
  localparam int unsigned TauBeats = LIST / WordsPerBeat;
  localparam int unsigned BeatIndexWidth = $clog2(Beats);
  localparam int unsigned ClaimDelay = TimeClaim - TimeSwap;
  localparam int unsigned DelayWidth = $clog2(ClaimDelay + 1);

  typedef logic [WordWidth-1:0] word_t;
  typedef word_t [WordsPerBeat-1:0] pair_t;
  typedef pair_t [Beats-1:0] event_beats_t;

  // the event's record, taken at its swap because the lists restart there
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic overlong;
    ingest_count_t count;
    logic [ListCountWidth-1:0] seeds_kept;
    logic [InputCountWidth-1:0] seeds_truncated;
    logic [ListCountWidth-1:0] targets_kept;
    logic [InputCountWidth-1:0] targets_truncated;
  } event_record_t;

  event_record_t record;

  always_ff @(posedge clk) begin
    if (swap) begin
      record.seq <= ctx.seq;
      record.overlong <= ctx.overlong;
      record.count <= ctx.count;
      record.seeds_kept <= seeds_kept;
      record.seeds_truncated <= seeds_truncated;
      record.targets_kept <= targets_kept;
      record.targets_truncated <= targets_truncated;
    end
  end

  // claim at a fixed offset from the swap, before the next event's swap
  logic claim;
  logic claim_run;
  logic [DelayWidth-1:0] claim_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_run   <= 1'b0;
      claim_count <= '0;
    end else if (swap) begin
      claim_run   <= 1'b1;
      claim_count <= DelayWidth'(1);
    end else if (claim_run) begin
      claim_count <= claim_count + 1'b1;
      if (claim_count == DelayWidth'(ClaimDelay)) begin
        claim_run <= 1'b0;
      end
    end
  end

  assign claim = claim_run && claim_count == DelayWidth'(ClaimDelay);

  // claim and slot state
  logic [1:0] occupancy;
  logic release_slot;
  logic claim_ok;
  logic write_pointer;
  logic event_slot;
  logic event_drop;

  assign release_slot = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  lpw_slot_claim u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim),
      .release_slot(release_slot),
      .claim_ok(claim_ok),
      .write_pointer(write_pointer),
      .event_slot(event_slot),
      .event_drop(event_drop),
      .occupancy(occupancy)
  );

  // slot contents, taus then targets, written in one cycle at the claim
  event_beats_t event_beats;
  event_beats_t read_beats;
  logic [Slots-1:0][TuserWidth-1:0] slot_user;
  logic [TuserWidth-1:0] event_user;
  logic read_pointer;

  always_comb begin
    for (int b = 0; b < TauBeats; b++) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        event_beats[b][w] = ranked[WordsPerBeat*b+w].word;
        event_beats[TauBeats+b][w] = targets[WordsPerBeat*b+w];
      end
    end
  end

  always_comb begin
    event_user = '0;
    event_user[SeqWidth-1:0] = record.seq;
    event_user[TuserOverlongBit] = record.overlong;
    event_user[TuserParticlesTruncatedBit] = record.count.truncated != '0;
    event_user[TuserSeedsTruncatedBit] = record.seeds_truncated != '0;
    event_user[TuserTargetsTruncatedBit] = record.targets_truncated != '0;
  end

  lpw_egress_bank #(
      .word_t(event_beats_t),
      .ROWS  (Slots)
  ) u_bank (
      .clk(clk),
      .write(claim && claim_ok),
      .write_row(write_pointer),
      .write_word(event_beats),
      .read_row(read_pointer),
      .read_word(read_beats)
  );

  always_ff @(posedge clk) begin
    if (claim && claim_ok) begin
      slot_user[write_pointer] <= event_user;
    end
  end

  // read, LIST beats from the oldest readable slot
  logic [Slots-1:0] readable;
  logic [BeatIndexWidth-1:0] read_beat;
  logic output_load;
  logic read_now;
  logic read_final;

  assign output_load = !m_axis_tvalid || m_axis_tready;
  assign read_now = readable[read_pointer] && output_load;
  assign read_final = read_beat == BeatIndexWidth'(Beats - 1);

  // a slot claimed at the edge ending 172 is read in 173, so its first beat is presented in 174
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readable <= '0;
      read_pointer <= 1'b0;
      read_beat <= '0;
      m_axis_tvalid <= 1'b0;
      m_axis_tlast <= 1'b0;
    end else begin
      if (read_now) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tlast  <= read_final;
        if (read_final) begin
          readable[read_pointer] <= 1'b0;
          read_pointer <= !read_pointer;
          read_beat <= '0;
        end else begin
          read_beat <= read_beat + 1'b1;
        end
      end else if (output_load) begin
        m_axis_tvalid <= 1'b0;
      end
      if (claim && claim_ok) begin
        readable[write_pointer] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      m_axis_tdata <= read_beats[read_beat];
      m_axis_tuser <= slot_user[read_pointer];
    end
  end

  // retire record of sent and dropped events alike, added by the control at the edge ending 173
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= claim;
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      retire.event_out <= claim_ok;
      retire.event_dropped <= !claim_ok;
      retire.event_overlong <= record.overlong;
      retire.event_truncated <= record.count.truncated != '0;
      retire.particles_in <= record.count.particles_in;
      retire.below_cut <= record.count.below_cut;
      retire.truncated <= record.count.truncated;
      retire.stored <= record.count.stored;
      retire.seeds_in <= record.count.seeds_in;
      retire.seeds_truncated <= record.seeds_truncated;
      retire.taus <= taus;
      retire.seeds_cleaned <= seeds_cleaned;
      retire.taus_sent <= claim_ok ? taus : '0;
      retire.taus_dropped <= claim_ok ? '0 : taus;
      retire.taus_isolated <= taus_isolated;
      retire.targets_in <= record.count.targets_in;
      retire.targets_truncated <= record.targets_truncated;
      retire.targets_sent <= claim_ok ? record.targets_kept : '0;
      retire.targets_dropped <= claim_ok ? '0 : record.targets_kept;
      retire.targets_isolated <= targets_isolated;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LIST >= 4 && LIST <= MaxList && LIST % 2 == 0)
    else $fatal(1, "lpw_tau_egress: LIST must be an even number from 4 to %0d", MaxList);
    assert ($bits(tau_word_t) == WordWidth && $bits(target_word_t) == WordWidth)
    else $fatal(1, "lpw_tau_egress: the tau and target words must be %0d bits", WordWidth);
    assert (TimeRetire == TimeClaim + 1 && TimeFirstOut == TimeClaim + 2)
    else
      $fatal(
          1, "lpw_tau_egress: the record leaves one cycle and the first beat two after the claim"
      );
    assert (ClaimDelay < SlotCycles)
    else $fatal(1, "lpw_tau_egress: the claim must come before the next event's swap");
  end

  // slot and beat of the beat in the output register
  logic output_slot;
  logic [BeatIndexWidth-1:0] output_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_slot <= 1'b0;
      output_beat <= '0;
    end else if (read_now) begin
      output_slot <= read_pointer;
      output_beat <= read_beat;
    end
  end

  // claims of each slot
  logic [Slots-1:0] slot_claimed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_claimed <= '0;
    end else begin
      if (release_slot) begin
        slot_claimed[output_slot] <= 1'b0;
      end
      if (claim && claim_ok) begin
        slot_claimed[write_pointer] <= 1'b1;
      end
    end
  end

  // output stream holds its beat until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  // one claim for every swap, at its cycle, each slot claimed while free and read in claim order
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !claim_run);
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> ##ClaimDelay claim);
  assert property (@(posedge clk) disable iff (!rst_n) claim |=> !claim [* SlotCycles - 1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy == 2'(slot_claimed[0]) + 2'(slot_claimed[1]));
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && claim_ok |-> !slot_claimed[write_pointer] ||
      release_slot && output_slot == write_pointer);
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && claim_ok |-> !readable[write_pointer]);
  assert property (@(posedge clk) disable iff (!rst_n)
      readable[read_pointer] |-> slot_claimed[read_pointer]);
  assert property (@(posedge clk) disable iff (!rst_n) claim |=> event_drop == !$past(
      claim_ok
  ) && (event_drop || event_slot == $past(
      write_pointer
  )));

  // every event sends exactly LIST beats, tlast on the last
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (output_beat == BeatIndexWidth'(Beats - 1)));
  assert property (@(posedge clk) disable iff (!rst_n)
      read_now && read_beat != '0 |-> read_pointer == output_slot);

  // the lists, the rank, the target words and the counts agree at the claim
  int ranked_found;
  int ranked_isolated;
  int targets_found;
  int targets_flagged;

  always_comb begin
    ranked_found = 0;
    ranked_isolated = 0;
    targets_found = 0;
    targets_flagged = 0;
    for (int k = 0; k < LIST; k++) begin
      ranked_found += int'(ranked[k].found);
      ranked_isolated += int'(ranked[k].found && ranked[k].word.isolated);
      targets_found += int'(targets[k].particle.pt != '0);
      targets_flagged += int'(targets[k].isolated);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> int'(record.count.particles_in) == int'(record.count.below_cut) +
      int'(record.count.truncated) + int'(record.count.stored));
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> int'(record.count.seeds_in) == int'(record.seeds_kept) +
      int'(record.seeds_truncated) && int'(record.count.targets_in) == int'(record.targets_kept) +
      int'(record.targets_truncated));
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> int'(record.seeds_kept) == int'(taus) + int'(seeds_cleaned) && int'(
      record.targets_kept
  ) <= LIST);
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> ranked_found == int'(taus) && ranked_isolated == int'(taus_isolated) &&
      targets_found == int'(record.targets_kept) && targets_flagged == int'(targets_isolated));

  // the record balances
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.event_out != retire.event_dropped &&
      retire.taus == retire.taus_sent + retire.taus_dropped && retire.taus_isolated <= retire.taus);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.particles_in) == int'(retire.below_cut) +
      int'(retire.truncated) + int'(retire.stored) && int'(retire.seeds_in) ==
      int'(retire.seeds_truncated) + int'(retire.taus) + int'(retire.seeds_cleaned) &&
      int'(retire.targets_in) == int'(retire.targets_truncated) + int'(retire.targets_sent) +
      int'(retire.targets_dropped));
`endif

endmodule
