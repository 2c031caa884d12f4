module lpw_pvf_egress
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic     claim,
    // the configuration of the context is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pvf_ctx_t ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input vertex_t  vertex,

    input logic                               assoc_valid,
    input logic         [TrackIndexWidth-4:0] assoc_group,
    input assoc_track_t [    GroupTracks-1:0] assoc_tracks,
    input logic                               assoc_done,
    input logic         [TrackCountWidth-1:0] flagged,

    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [ BeatWidth-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic [TuserWidth-1:0] m_axis_tuser,

    output logic           retire_valid,
    output pvf_retire_t    retire,
    output vertex_status_t vertex_status
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Groups = TRACKS / GroupTracks;
  localparam int unsigned GroupWidth = TrackIndexWidth - 3;
  localparam int unsigned Banks = GroupTracks / WordsPerBeat;
  localparam int unsigned BankIndexWidth = $clog2(Banks);
  localparam int unsigned BankRows = Slots * Groups;
  localparam int unsigned RowWidth = $clog2(BankRows);
  localparam int unsigned TrackBeatWidth = GroupWidth + BankIndexWidth;
  localparam int unsigned ReadyDelay = TimeFirstOut - TimeClaim - 2;
  localparam int unsigned RetireDelay = TimeRetire - TimeClaim;
  localparam int unsigned TimerLast = ReadyDelay > RetireDelay ? ReadyDelay : RetireDelay;
  localparam int unsigned TimerWidth = $clog2(TimerLast + 1);
  localparam int unsigned LowPadWidth = WordWidth - PtWidth - VertexZWidth - BinIndexWidth - 1;
  localparam int unsigned HighPadWidth = WordWidth - PtWidth - SumWidth - 1 - 2 * TrackCountWidth;

  typedef track_t [WordsPerBeat-1:0] track_pair_t;

  // vertex beat, lower and upper word
  typedef struct packed {
    logic [LowPadWidth-1:0] pad;
    logic valid;
    logic [BinIndexWidth-1:0] peak_bin;
    logic signed [VertexZWidth-1:0] z0;
    logic [PtWidth-1:0] null_pt;
  } vertex_low_t;

  typedef struct packed {
    logic [HighPadWidth-1:0] pad;
    logic [TrackCountWidth-1:0] flagged;
    logic [TrackCountWidth-1:0] filled;
    logic gap;
    logic [SumWidth-1:0] sum;
    logic [PtWidth-1:0] null_pt;
  } vertex_high_t;

  // claim and slot state
  logic [1:0] occupancy;
  logic release_slot;
  logic claim_ok;
  logic write_pointer;
  logic event_slot;
  logic event_drop;
  logic timer_run;
  logic [TimerWidth-1:0] timer;

  // per slot, taken at the claim
  logic [Slots-1:0][TuserWidth-1:0] slot_user;
  logic [Slots-1:0] slot_empty;
  logic [Slots-1:0][TrackBeatWidth-1:0] slot_last;
  vertex_t [Slots-1:0] slot_vertex;
  logic [Slots-1:0][TrackCountWidth-1:0] slot_filled;
  logic [Slots-1:0][TrackCountWidth-1:0] slot_flagged;

  // claim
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

  // the read opens and the record leaves at fixed times after the claim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_run <= 1'b0;
      timer <= '0;
    end else if (claim) begin
      timer_run <= 1'b1;
      timer <= TimerWidth'(1);
    end else if (timer_run) begin
      timer <= timer + 1'b1;
      if (timer == TimerWidth'(TimerLast)) begin
        timer_run <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim && claim_ok) begin
      slot_user[write_pointer] <= '0;
      slot_user[write_pointer][SeqWidth-1:0] <= ctx.seq;
      slot_user[write_pointer][TuserTruncatedBit] <= ctx.truncated;
      slot_user[write_pointer][TuserOverlongBit] <= ctx.overlong;
      slot_empty[write_pointer] <= ctx.stored == '0;
      slot_last[write_pointer] <= TrackBeatWidth'((ctx.stored - 1'b1) >> 1);
      slot_vertex[write_pointer] <= vertex;
      slot_filled[write_pointer] <= ctx.count.filled;
    end
    if (assoc_done && !event_drop) begin
      slot_flagged[event_slot] <= flagged;
    end
  end

  // track beats, four a cycle, absent words written as zero
  logic [Banks-1:0] bank_write;
  logic [RowWidth-1:0] write_row;
  track_pair_t [Banks-1:0] write_pair;

  assign write_row = RowWidth'(event_slot ? Groups : 0) + RowWidth'(assoc_group);

  always_comb begin
    for (int j = 0; j < Banks; j++) begin
      bank_write[j] = assoc_valid && !event_drop && assoc_tracks[WordsPerBeat*j].present;
      for (int w = 0; w < WordsPerBeat; w++) begin
        write_pair[j][w] = assoc_tracks[WordsPerBeat*j+w].present ?
            assoc_tracks[WordsPerBeat*j+w].word : '0;
      end
    end
  end

  // read, the vertex beat and then the track beats of the slot
  logic [Slots-1:0] readable;
  logic read_pointer;
  logic read_vertex;
  logic [TrackBeatWidth-1:0] read_beat;
  logic [RowWidth-1:0] read_row;
  logic output_load;
  logic read_now;
  logic read_final;
  track_pair_t [Banks-1:0] bank_pair;
  track_pair_t read_pair;
  logic [TuserWidth-1:0] read_user;
  vertex_low_t vertex_low;
  vertex_high_t vertex_high;

  for (genvar j = 0; j < Banks; j++) begin : g_bank
    lpw_egress_bank #(
        .word_t(track_pair_t),
        .ROWS  (BankRows)
    ) u_bank (
        .clk(clk),
        .write(bank_write[j]),
        .write_row(write_row),
        .write_word(write_pair[j]),
        .read_row(read_row),
        .read_word(bank_pair[j])
    );
  end

  assign output_load = !m_axis_tvalid || m_axis_tready;
  assign read_now = readable[read_pointer] && output_load;
  assign read_final = read_vertex ? slot_empty[read_pointer] : read_beat == slot_last[read_pointer];
  assign read_row = RowWidth'(read_pointer ? Groups : 0) +
      RowWidth'(read_beat[TrackBeatWidth-1:BankIndexWidth]);

  always_comb begin
    vertex_low = '0;
    vertex_low.valid = slot_vertex[read_pointer].valid;
    vertex_low.peak_bin = slot_vertex[read_pointer].peak_bin;
    vertex_low.z0 = slot_vertex[read_pointer].z0;
    vertex_high = '0;
    vertex_high.flagged = slot_flagged[read_pointer];
    vertex_high.filled = slot_filled[read_pointer];
    vertex_high.sum = slot_vertex[read_pointer].sum;

    if (read_vertex) begin
      read_pair = {vertex_high, vertex_low};
    end else begin
      read_pair = bank_pair[read_beat[BankIndexWidth-1:0]];
    end
    read_user = slot_user[read_pointer];
    read_user[TuserVertexBit] = read_vertex;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readable <= '0;
      read_pointer <= 1'b0;
      read_vertex <= 1'b1;
      read_beat <= '0;
      m_axis_tvalid <= 1'b0;
      m_axis_tlast <= 1'b0;
    end else begin
      if (timer_run && timer == TimerWidth'(ReadyDelay) && !event_drop) begin
        readable[event_slot] <= 1'b1;
      end
      if (read_now) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tlast  <= read_final;
        if (read_final) begin
          readable[read_pointer] <= 1'b0;
          read_pointer <= !read_pointer;
          read_vertex <= 1'b1;
          read_beat <= '0;
        end else if (read_vertex) begin
          read_vertex <= 1'b0;
        end else begin
          read_beat <= read_beat + 1'b1;
        end
      end else if (output_load) begin
        m_axis_tvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      m_axis_tdata <= read_pair;
      m_axis_tuser <= read_user;
    end
  end

  // retire record and vertex status, sent and dropped events alike
  always_ff @(posedge clk) begin
    if (claim) begin
      retire.event_out <= claim_ok;
      retire.event_dropped <= !claim_ok;
      retire.event_overlong <= ctx.overlong;
      retire.event_truncated <= ctx.truncated;
      retire.event_no_vertex <= !vertex.valid;
      retire.ingest <= ctx.count;
      retire.sent <= claim_ok ? ctx.stored : '0;
      retire.dropped <= claim_ok ? '0 : ctx.stored;
      vertex_status.seq <= ctx.seq;
      vertex_status.vertex <= vertex;
    end
    if (assoc_done) begin
      retire.flagged <= flagged;
      vertex_status.flagged <= flagged;
    end
  end

  assign retire_valid = timer_run && timer == TimerWidth'(RetireDelay);

`ifndef SYNTHESIS
  initial begin
    assert (TRACKS >= 16 && TRACKS <= MaxTracks && TRACKS % GroupTracks == 0)
    else $fatal(1, "lpw_pvf_egress: TRACKS must be a multiple of 8 from 16 to %0d", MaxTracks);
    assert ($bits(vertex_low_t) == WordWidth && $bits(vertex_high_t) == WordWidth)
    else $fatal(1, "lpw_pvf_egress: the vertex beat words must be %0d bits", WordWidth);
  end

  // slot of the beat in the output register
  logic output_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_slot <= 1'b0;
    end else if (read_now) begin
      output_slot <= read_pointer;
    end
  end

  // claims, writes and reads of each slot
  logic [Slots-1:0] slot_claimed;
  logic [Slots-1:0] slot_complete;
  logic [Slots-1:0][TrackCountWidth-1:0] slot_stored;
  logic [Slots-1:0][TrackCountWidth:0] slot_written;
  logic [Slots-1:0][TrackCountWidth:0] slot_sent;
  logic [GroupWidth:0] groups_in;
  logic [Banks*WordsPerBeat-1:0] write_present;
  logic [WordsPerBeat-1:0] output_tracks;
  int written_now;
  int sent_now;

  always_comb begin
    written_now = 0;
    for (int k = 0; k < GroupTracks; k++) begin
      write_present[k] = assoc_tracks[k].present;
      written_now += int'(assoc_valid && !event_drop && assoc_tracks[k].present);
    end
    sent_now = 0;
    for (int w = 0; w < WordsPerBeat; w++) begin
      output_tracks[w] = m_axis_tdata[WordWidth*w+:PtWidth] != '0;
      sent_now += int'(m_axis_tvalid && m_axis_tready && !m_axis_tuser[TuserVertexBit] &&
          output_tracks[w]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_claimed <= '0;
      slot_complete <= '0;
      slot_stored <= '0;
      slot_written <= '0;
      slot_sent <= '0;
      groups_in <= '0;
    end else begin
      if (release_slot) begin
        slot_claimed[output_slot] <= 1'b0;
      end
      if (assoc_done && !event_drop) begin
        slot_complete[event_slot] <= 1'b1;
      end
      if (written_now != 0) begin
        slot_written[event_slot] <= slot_written[event_slot] + (TrackCountWidth + 1)'(written_now);
      end
      if (sent_now != 0) begin
        slot_sent[output_slot] <= slot_sent[output_slot] + (TrackCountWidth + 1)'(sent_now);
      end
      // a claim can meet the release of its own slot
      if (claim && claim_ok) begin
        slot_claimed[write_pointer] <= 1'b1;
        slot_complete[write_pointer] <= 1'b0;
        slot_stored[write_pointer] <= ctx.stored;
        slot_written[write_pointer] <= '0;
        slot_sent[write_pointer] <= '0;
      end
      if (claim) begin
        groups_in <= '0;
      end else if (assoc_valid) begin
        groups_in <= groups_in + 1'b1;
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

  // each slot claimed once per event and read in claim order
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy == 2'(slot_claimed[0]) + 2'(slot_claimed[1]));
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && claim_ok |-> !slot_claimed[write_pointer] ||
      release_slot && output_slot == write_pointer);
  assert property (@(posedge clk) disable iff (!rst_n) claim |=> !claim [* SlotCycles - 1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      readable[read_pointer] |-> slot_claimed[read_pointer]);

  // no write to a slot that is read, and its read starts after its last write
  assert property (@(posedge clk) disable iff (!rst_n)
      (assoc_valid || assoc_done) && !event_drop |-> slot_claimed[event_slot] &&
      !readable[event_slot] && !slot_complete[event_slot]);
  assert property (@(posedge clk) disable iff (!rst_n)
      readable[read_pointer] |-> slot_complete[read_pointer]);
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid |-> assoc_group == groups_in[GroupWidth-1:0] &&
      groups_in < (GroupWidth + 1)'(Groups));
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid |-> write_present[0] || !write_present[GroupTracks-1]);

  // every group and the count arrive before the record leaves
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !timer_run);
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid || assoc_done |-> timer_run && timer < TimerWidth'(RetireDelay));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> groups_in == (GroupWidth + 1)'(Groups));

  // every present track is written once and leaves once, with the vertex beat first
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !event_drop |-> slot_written[event_slot] ==
      (TrackCountWidth + 1)'(slot_stored[event_slot]));
  assert property (@(posedge clk) disable iff (!rst_n)
      release_slot |-> slot_sent[output_slot] + (TrackCountWidth + 1)'(sent_now) ==
      (TrackCountWidth + 1)'(slot_stored[output_slot]));
  assert property (@(posedge clk) disable iff (!rst_n)
      read_now && read_vertex |-> !m_axis_tvalid || m_axis_tlast);
  assert property (@(posedge clk) disable iff (!rst_n)
      read_now |-> read_user[TuserVertexBit] == read_vertex);

  // the record balances
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.event_out != retire.event_dropped);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.ingest.input_tracks) == int'(retire.ingest.truncated) +
      int'(retire.sent) + int'(retire.dropped));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.flagged <= retire.sent + retire.dropped);
`endif

endmodule
