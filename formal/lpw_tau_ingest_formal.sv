module lpw_tau_ingest_formal
  import lpw_tau_pkg::*;
#(
    parameter int unsigned PARTICLES = 32
) (
    input logic clk,
    input logic reset_request,

    input logic                     s_axis_tvalid,
    input logic                     s_axis_tlast,
    input logic     [BeatWidth-1:0] s_axis_tdata,
    input tau_cfg_t                 cfg_next
);

  logic s_axis_tready;
  logic event_start;
  logic [SeqWidth-1:0] event_seq;
  discard_count_t discard_count;
  store_write_t [WordsPerBeat-1:0] store_write;
  list_entry_t [WordsPerBeat-1:0] seed_insert;
  list_entry_t [WordsPerBeat-1:0] target_insert;
  logic swap;
  tau_ctx_t ctx;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  lpw_tau_ingest #(
      .PARTICLES(PARTICLES)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .event_start(event_start),
      .event_seq(event_seq),
      .discard_count(discard_count),
      .store_write(store_write),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .swap(swap),
      .ctx(ctx)
  );

  lpw_tau_ingest_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_next(cfg_next),
      .event_start(event_start),
      .event_seq(event_seq),
      .swap(swap),
      .ctx(ctx)
  );

  // The induction needs the ingest's slot timing to follow the property module's event ages, so
  // the harness asserts, as helpers, how the two agree at every step.
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned SwapStages = TimeSwap - TimeClose - 1;

  logic newest;
  logic older;
  logic [AgeWidth-1:0] newest_age;
  logic [AgeWidth-1:0] older_age;
  logic [1:0] live_count;
  logic [SwapStages-1:0] swap_stage_ok;

  assign newest = !u_props.write_entry;
  assign older = u_props.write_entry;
  assign newest_age = u_props.started_age[newest];
  assign older_age = u_props.started_age[older];
  assign live_count = 2'(newest_age != '0 && newest_age <= AgeWidth'(TimeSwap)) +
      2'(older_age != '0 && older_age <= AgeWidth'(TimeSwap));

  always_comb begin
    for (int i = 0; i < SwapStages; i++) begin
      swap_stage_ok[i] = u_ingest.u_front.swap_pipe[i] ==
          (newest_age == AgeWidth'(TimeClose + 1 + i) ||
           older_age == AgeWidth'(TimeClose + 1 + i));
      if (newest_age == AgeWidth'(TimeClose + 1 + i)) begin
        swap_stage_ok[i] = swap_stage_ok[i] && u_ingest.u_front.buffer_pipe[i] == newest;
      end
      if (older_age == AgeWidth'(TimeClose + 1 + i)) begin
        swap_stage_ok[i] = swap_stage_ok[i] && u_ingest.u_front.buffer_pipe[i] == older;
      end
    end
  end

  // neither copy is reset, and both start at zero
  always @(posedge clk) begin
    assert (u_props.started_cfg == u_ingest.u_front.meta_cfg);
    assert (u_props.started_seq == u_ingest.u_front.meta_seq);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_ingest.u_front.u_framer.fill_buffer == newest);
      assert (u_ingest.u_front.u_framer.slot_age == (newest_age == '0 ? '1 : newest_age));
      assert (older_age == '0 || older_age == '1 || int'(older_age) >= int'(newest_age) + SlotCycles);
      assert (newest_age != '0 || older_age == '0);
      assert (&swap_stage_ok);
      assert (u_props.pending == live_count);
      if (u_props.pending == 2'd2) assert (u_props.read_entry == older);
      if (u_props.pending == 2'd1) begin
        assert (u_props.read_entry == ((older_age != '0 && older_age <= AgeWidth'(TimeSwap)) ?
                                       older : newest));
      end
      if (u_props.pending == 2'd0) assert (u_props.read_entry == u_props.write_entry);
      assert (u_ingest.swap == (newest_age == AgeWidth'(TimeSwap) ||
                                older_age == AgeWidth'(TimeSwap)));
      if (u_props.swapped && !u_ingest.swap) begin
        assert (u_ingest.ctx.cfg == u_props.current_cfg && u_ingest.ctx.seq == u_props.current_seq);
      end
    end
  end

endmodule
