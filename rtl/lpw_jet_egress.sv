module lpw_jet_egress
  import lpw_jet_pkg::*;
#(
    parameter int unsigned JETS = MaxJets
) (
    input logic clk,
    input logic rst_n,

    input logic                  claim,
    // the configuration of the context is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input jet_event_t            event_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input jet_t       [JETS-1:0] ranked,

    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [ BeatWidth-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic [TuserWidth-1:0] m_axis_tuser,

    output logic        retire_valid,
    output jet_retire_t retire
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Beats = JETS / WordsPerBeat;
  localparam int unsigned BeatIndexWidth = Beats > 1 ? $clog2(Beats) : 1;

  typedef jet_word_t [WordsPerBeat-1:0] jet_pair_t;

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

  // slot contents, written in one cycle at the claim
  jet_pair_t [Slots-1:0][Beats-1:0] slot_beats;
  logic [Slots-1:0][TuserWidth-1:0] slot_user;
  logic [TuserWidth-1:0] event_user;

  always_comb begin
    event_user = '0;
    event_user[SeqWidth-1:0] = event_info.ctx.seq;
    event_user[TuserTruncatedBit] = event_info.truncated != '0;
    event_user[TuserOverlongBit] = event_info.ctx.overlong;
    event_user[TuserSeedsLeftBit] = event_info.seeds_left;
  end

  always_ff @(posedge clk) begin
    if (claim && claim_ok) begin
      for (int b = 0; b < Beats; b++) begin
        for (int w = 0; w < WordsPerBeat; w++) begin
          slot_beats[write_pointer][b][w] <= ranked[WordsPerBeat*b+w].word;
        end
      end
      slot_user[write_pointer] <= event_user;
    end
  end

  // read, JETS/2 beats from the oldest readable slot
  logic [Slots-1:0] readable;
  logic read_pointer;
  logic [BeatIndexWidth-1:0] read_beat;
  logic output_load;
  logic read_now;
  logic read_final;

  assign output_load = !m_axis_tvalid || m_axis_tready;
  assign read_now = readable[read_pointer] && output_load;
  assign read_final = read_beat == BeatIndexWidth'(Beats - 1);

  // a slot claimed at the edge ending 180 is read in 181, so its first beat is presented in 182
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
      m_axis_tdata <= slot_beats[read_pointer][read_beat];
      m_axis_tuser <= slot_user[read_pointer];
    end
  end

  // retire record of sent and dropped events alike, added by the control at the edge ending 181
  logic [JetCountWidth-1:0] jets_found;

  always_comb begin
    jets_found = '0;
    for (int k = 0; k < JETS; k++) begin
      jets_found = jets_found + JetCountWidth'(ranked[k].found);
    end
  end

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
      retire.event_overlong <= event_info.ctx.overlong;
      retire.event_truncated <= event_info.truncated != '0;
      retire.event_seeds_left <= event_info.seeds_left;
      retire.particles_in <= event_info.ctx.count.particles_in;
      retire.below_cut <= event_info.ctx.count.below_cut;
      retire.truncated <= event_info.truncated;
      retire.clustered <= event_info.clustered;
      retire.unclustered <= event_info.kept - event_info.clustered;
      retire.jets_found <= jets_found;
      retire.jets_sent <= claim_ok ? jets_found : '0;
      retire.jets_dropped <= claim_ok ? '0 : jets_found;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (JETS >= 2 && JETS <= MaxJets && JETS % 2 == 0)
    else $fatal(1, "lpw_jet_egress: JETS must be an even number from 2 to %0d", MaxJets);
    assert ($bits(jet_word_t) == WordWidth)
    else $fatal(1, "lpw_jet_egress: the jet word must be %0d bits", WordWidth);
    assert (TimeRetire == TimeClaim + 1 && TimeFirstOut == TimeClaim + 2)
    else
      $fatal(
          1, "lpw_jet_egress: the record leaves one cycle and the first beat two after the claim"
      );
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

  // one claim a slot of 86 cycles, each slot claimed while free and read in claim order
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

  // every event sends exactly JETS/2 beats, tlast on the last
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (output_beat == BeatIndexWidth'(Beats - 1)));
  assert property (@(posedge clk) disable iff (!rst_n)
      read_now && read_beat != '0 |-> read_pointer == output_slot);

  // the ranked list and the record balance
  assert property (@(posedge clk) disable iff (!rst_n)
      claim |-> event_info.clustered <= event_info.kept && 32'(
      event_info.kept
  ) + 32'(
      event_info.truncated
  ) == 32'(
      event_info.ctx.count.passed
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.event_out != retire.event_dropped &&
      retire.jets_found == retire.jets_sent + retire.jets_dropped);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> 32'(retire.particles_in) == 32'(retire.below_cut) + 32'(retire.truncated) +
      32'(retire.clustered) + 32'(retire.unclustered));
`endif

endmodule
