module lpw_egress
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic claim_valid,
    // only the sequence number, flags and counts of the context are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_t claim_ctx,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                       copy_valid,
    input logic                       copy_phase,
    input logic  [CopyGroupWidth-1:0] copy_group,
    input copy_t [     CopyWidth-1:0] copies,

    input logic                               neutral_valid,
    input logic         [AlphaGroupWidth-1:0] neutral_group,
    input neutral_out_t [ AlphaGroupSize-1:0] neutrals,

    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [ BeatWidth-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic [TuserWidth-1:0] m_axis_tuser,

    output logic    retire_valid,
    output retire_t retire
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Banks = AlphaGroupSize;
  localparam int unsigned BankIndexWidth = $clog2(Banks);
  localparam int unsigned Groups = LANES / AlphaGroupSize;
  localparam int unsigned GroupIndexWidth = $clog2(MaxLanes / AlphaGroupSize);
  localparam int unsigned MaxWords = 2 * LANES;
  localparam int unsigned PosWidth = CountWidth + 1;
  localparam int unsigned SlotRows = MaxWords / Banks;
  localparam int unsigned SlotRowWidth = $clog2(SlotRows);
  localparam int unsigned BankRows = Slots * SlotRows;
  localparam int unsigned BeatIndexWidth = CountWidth;
  localparam int unsigned PairsPerRow = Banks / WordsPerBeat;
  localparam int unsigned PairIndexWidth = $clog2(PairsPerRow);
  localparam int unsigned ReadyDelay = TimeFirstOut - TimeClaim - 2;
  localparam int unsigned ReadyWidth = $clog2(ReadyDelay + 1);
  localparam int unsigned RetireDelay = TimeRetire - 1 - TimeClaim;
  localparam int unsigned RetireWidth = $clog2(RetireDelay + 1);

  // charged copy
  logic [LANES-1:0] charged_pass;
  cand_t [LANES-1:0] charged_word;

  // claim and slot state
  logic [1:0] occupancy;
  logic release_slot;
  logic claim_ok;
  logic write_pointer;
  logic read_pointer;
  logic [Slots-1:0] readable;
  logic [Slots-1:0][TuserWidth-1:0] slot_user;
  logic [Slots-1:0][PosWidth-1:0] slot_words;
  logic event_slot;
  logic event_drop;
  logic ready_run;
  logic ready_slot;
  logic [ReadyWidth-1:0] ready_count;

  // gather and compact
  logic charged_active;
  logic [GroupIndexWidth-1:0] charged_index;
  logic [GroupIndexWidth-1:0] gather_group;
  logic gather_charged;
  logic gather_neutral;
  logic gather_drop;
  logic gather_slot;
  logic [Banks-1:0] gather_flag;
  cand_t [Banks-1:0] gather_word;
  logic [Banks-1:0][BankIndexWidth:0] rank;
  logic [BankIndexWidth:0] gather_count;
  cand_t [Banks-1:0] packed_word;
  logic [PosWidth-1:0] position;
  logic [PosWidth-1:0] gather_position;
  logic [GroupIndexWidth-1:0] neutral_expected;

  // bank write
  logic write_valid;
  logic write_slot;
  logic [PosWidth-1:0] write_position;
  logic [BankIndexWidth:0] write_count;
  cand_t [Banks-1:0] write_word;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0][BankIndexWidth-1:0] bank_rank;
  logic [Banks-1:0][SlotRowWidth-1:0] bank_row;
  cand_t [Banks-1:0] bank_word;

  // read
  logic [BeatIndexWidth-1:0] read_beat;
  logic [BeatIndexWidth-1:0] read_last;
  logic output_load;
  logic read_now;
  logic read_final;
  logic [PairIndexWidth-1:0] read_pair;
  logic [$clog2(BankRows)-1:0] read_row;
  cand_t read_low;
  cand_t read_high;

  // retire record
  logic retire_run;
  logic [RetireWidth-1:0] retire_time;

  // charged copy, passed candidates only
  always_ff @(posedge clk) begin
    if (copy_valid && !copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        charged_word[CopyWidth*copy_group+k] <= copies[k].word;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_pass <= '0;
    end else if (copy_valid && !copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        charged_pass[CopyWidth*copy_group+k] <= copies[k].valid && copies[k].word.pv;
      end
    end
  end

  // claim
  assign release_slot = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  lpw_slot_claim u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .claim(claim_valid),
      .release_slot(release_slot),
      .claim_ok(claim_ok),
      .write_pointer(write_pointer),
      .event_slot(event_slot),
      .event_drop(event_drop),
      .occupancy(occupancy)
  );

  // the read of a kept event opens at a fixed time after the claim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_run   <= 1'b0;
      ready_slot  <= 1'b0;
      ready_count <= '0;
    end else if (claim_valid && claim_ok) begin
      ready_run   <= 1'b1;
      ready_slot  <= write_pointer;
      ready_count <= ReadyWidth'(1);
    end else if (ready_run) begin
      ready_count <= ready_count + 1'b1;
      if (ready_count == ReadyWidth'(ReadyDelay)) begin
        ready_run <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid && claim_ok) begin
      slot_user[write_pointer] <= {claim_ctx.overlong, claim_ctx.truncated, claim_ctx.seq};
    end
  end

  // charged groups from the claim, eight slots a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_active <= 1'b0;
      charged_index <= '0;
      neutral_expected <= '0;
    end else begin
      if (claim_valid) begin
        charged_active <= Groups > 1;
        charged_index  <= GroupIndexWidth'(1);
      end else if (charged_active) begin
        charged_index <= charged_index + 1'b1;
        if (charged_index == GroupIndexWidth'(Groups - 1)) begin
          charged_active <= 1'b0;
        end
      end
      if (claim_valid) begin
        neutral_expected <= '0;
      end else if (neutral_valid) begin
        neutral_expected <= neutral_expected + 1'b1;
      end
    end
  end

  always_comb begin
    gather_charged = claim_valid || charged_active;
    gather_neutral = neutral_valid;
    gather_group = claim_valid ? '0 : charged_index;
    gather_drop = claim_valid ? !claim_ok : event_drop;
    gather_slot = claim_valid ? write_pointer : event_slot;
    gather_position = claim_valid ? '0 : position;
    for (int j = 0; j < Banks; j++) begin
      if (gather_neutral) begin
        gather_flag[j] = neutrals[j].keep;
        gather_word[j] = neutrals[j].word;
      end else begin
        gather_flag[j] = gather_charged && charged_pass[Banks*gather_group+j];
        gather_word[j] = charged_word[Banks*gather_group+j];
      end
    end
  end

  // rank of each kept word among the group, then pack them from position 0
  always_comb begin
    gather_count = '0;
    for (int j = 0; j < Banks; j++) begin
      rank[j] = gather_count;
      gather_count = gather_count + (BankIndexWidth + 1)'(gather_flag[j]);
    end
    for (int r = 0; r < Banks; r++) begin
      packed_word[r] = '0;
      for (int j = 0; j < Banks; j++) begin
        if (gather_flag[j] && rank[j] == (BankIndexWidth + 1)'(r)) begin
          packed_word[r] = gather_word[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= '0;
      write_valid <= 1'b0;
      write_slot <= 1'b0;
      write_position <= '0;
      write_count <= '0;
    end else begin
      if (gather_charged || gather_neutral) begin
        position <= gather_position + PosWidth'(gather_count);
      end
      write_valid <= (gather_charged || gather_neutral) && !gather_drop;
      write_slot <= gather_slot;
      write_position <= gather_position;
      write_count <= gather_count;
    end
  end

  always_ff @(posedge clk) begin
    write_word <= packed_word;
    if ((gather_charged || gather_neutral) && !gather_drop) begin
      slot_words[gather_slot] <= gather_position + PosWidth'(gather_count);
    end
  end

  // bank k takes the word whose position is k modulo eight
  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      // the low bits give the bank and the top bit never reaches the row
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PosWidth-1:0] word_position;
      /* verilator lint_on UNUSEDSIGNAL */
      bank_rank[k]  = BankIndexWidth'(k) - write_position[BankIndexWidth-1:0];
      bank_write[k] = write_valid && ({1'b0, bank_rank[k]} < write_count);
      word_position = write_position + PosWidth'(bank_rank[k]);
      bank_row[k]   = word_position[BankIndexWidth+:SlotRowWidth];
    end
  end

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    lpw_egress_bank #(
        .word_t(cand_t),
        .ROWS  (BankRows)
    ) u_bank (
        .clk(clk),
        .write(bank_write[k]),
        .write_row({write_slot, bank_row[k]}),
        .write_word(write_word[bank_rank[k]]),
        .read_row(read_row),
        .read_word(bank_word[k])
    );
  end

  // read, two words a beat from a bank pair
  assign output_load = !m_axis_tvalid || m_axis_tready;
  assign read_now = readable[read_pointer] && output_load;
  assign read_last = (slot_words[read_pointer] == '0) ? '0 :
      BeatIndexWidth'((slot_words[read_pointer] - 1'b1) >> 1);
  assign read_final = read_beat == read_last;
  assign read_pair = read_beat[PairIndexWidth-1:0];
  assign read_row = {read_pointer, read_beat[PairIndexWidth+:SlotRowWidth]};

  always_comb begin
    read_low  = bank_word[WordsPerBeat*read_pair];
    read_high = bank_word[WordsPerBeat*read_pair+1];
    if ({read_beat, 1'b0} >= slot_words[read_pointer]) begin
      read_low = '0;
    end
    if ({read_beat, 1'b1} >= slot_words[read_pointer]) begin
      read_high = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readable <= '0;
      read_pointer <= 1'b0;
      read_beat <= '0;
      m_axis_tvalid <= 1'b0;
      m_axis_tlast <= 1'b0;
    end else begin
      if (ready_run && ready_count == ReadyWidth'(ReadyDelay)) begin
        readable[ready_slot] <= 1'b1;
      end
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
    end
  end

  always_ff @(posedge clk) begin
    if (read_now) begin
      m_axis_tdata <= {read_high, read_low};
      m_axis_tuser <= slot_user[read_pointer];
    end
  end

  // retire record: the claim's outcome and the context's counts, then each group's
  // passed or kept words, which leave the stored rest as pile-up or cut
  always_ff @(posedge clk) begin
    if (claim_valid) begin
      retire.event_out <= claim_ok;
      retire.event_dropped <= !claim_ok;
      retire.event_overlong <= claim_ctx.overlong;
      retire.event_truncated <= claim_ctx.truncated;
      retire.charged_input <= claim_ctx.charged_input;
      retire.charged_pileup <= claim_ctx.charged_count - CountWidth'(gather_count);
      retire.charged_dropped <= claim_ok ? '0 : CountWidth'(gather_count);
      retire.charged_sent <= claim_ok ? CountWidth'(gather_count) : '0;
      retire.neutral_input <= claim_ctx.neutral_input;
      retire.neutral_cut <= claim_ctx.neutral_count;
      retire.neutral_dropped <= '0;
      retire.neutral_sent <= '0;
    end else if (gather_charged) begin
      retire.charged_pileup <= retire.charged_pileup - CountWidth'(gather_count);
      if (gather_drop) begin
        retire.charged_dropped <= retire.charged_dropped + CountWidth'(gather_count);
      end else begin
        retire.charged_sent <= retire.charged_sent + CountWidth'(gather_count);
      end
    end else if (gather_neutral) begin
      retire.neutral_cut <= retire.neutral_cut - CountWidth'(gather_count);
      if (gather_drop) begin
        retire.neutral_dropped <= retire.neutral_dropped + CountWidth'(gather_count);
      end else begin
        retire.neutral_sent <= retire.neutral_sent + CountWidth'(gather_count);
      end
    end
  end

  // the record leaves at a fixed time after the claim, whatever the lane count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_run  <= 1'b0;
      retire_time <= '0;
    end else if (claim_valid) begin
      retire_run  <= 1'b1;
      retire_time <= RetireWidth'(1);
    end else if (retire_run) begin
      retire_time <= retire_time + 1'b1;
      if (retire_time == RetireWidth'(RetireDelay)) begin
        retire_run <= 1'b0;
      end
    end
  end

  assign retire_valid = retire_run && (retire_time == RetireWidth'(RetireDelay));

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 8 && LANES <= MaxLanes && LANES % 8 == 0)
    else $fatal(1, "lpw_egress: LANES must be a multiple of 8 up to %0d", MaxLanes);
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

  // slots read in claim order
  assert property (@(posedge clk) disable iff (!rst_n)
      readable[read_pointer] |-> occupancy != 2'd0);

  // a slot is written only while claimed and before its read opens
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> !readable[write_slot] && occupancy != 2'd0);

  // schedule: the charged copy is not rewritten while the groups are read
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid && !copy_phase |-> !gather_charged);
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> !charged_active && !ready_run);
  assert property (@(posedge clk) disable iff (!rst_n)
      neutral_valid |-> !gather_charged && neutral_group == neutral_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_charged || gather_neutral |-> gather_position + PosWidth'(gather_count) <= PosWidth'(MaxWords));

  // every group of an event is counted before its record leaves, and the record balances
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> !retire_run);
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_charged || gather_neutral |-> retire_run && !retire_valid || claim_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.event_out != retire.event_dropped);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.charged_input.total) == int'(retire.charged_input.truncated) +
      int'(retire.charged_input.bad_phi) + int'(retire.charged_pileup) +
      int'(retire.charged_dropped) + int'(retire.charged_sent));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> int'(retire.neutral_input.total) == int'(retire.neutral_input.truncated) +
      int'(retire.neutral_input.bad_phi) + int'(retire.neutral_cut) +
      int'(retire.neutral_dropped) + int'(retire.neutral_sent));
`endif

endmodule
