`timescale 1ns / 1ps

`ifndef TB_TRACKS
`define TB_TRACKS 128
`endif

`ifndef TB_BINS
`define TB_BINS 256
`endif

module tb_pvf_top
  import tb_replay_pkg::*;
  import tb_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = `TB_TRACKS,
    parameter int unsigned BINS   = `TB_BINS
);

  localparam string TopName = "tb_pvf_top";
  localparam int BeatWidth = 128;
  localparam int TuserWidth = 19;
  localparam int TuserVertexBit = 18;

  logic clk;
  logic rst_n;
  logic pclk;
  logic presetn;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BeatWidth-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  `include "tb_replay_bench.svh"

  // one vertex beat, then one beat for each pair of stored tracks
  function automatic int head_beats_left();
    int head;
    head = u_scoreboard.out_order[0];
    return 1 + (u_scoreboard.events[head].stored + 1) / 2 -
        (u_scoreboard.out_active ? u_scoreboard.out_beat : 0);
  endfunction

  // a netlist has no parameters
`ifdef TB_NETLIST
  lpw_pvf_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
`else
  lpw_pvf_top #(
      .TRACKS(TRACKS),
      .BINS  (BINS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );
`endif

  tb_upstream u_upstream (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tlast(s_axis_tlast)
  );

  tb_consumer #(
      .TUSER_WIDTH(TuserWidth)
  ) u_consumer (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(m_axis_tvalid),
      .tready(consumer_ready),
      .tdata(m_axis_tdata),
      .tlast(m_axis_tlast),
      .tuser(m_axis_tuser)
  );

  tb_pvf_apb_host #(
      .BINS(BINS)
  ) u_apb (
      .pclk(pclk),
      .presetn(presetn),
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_pvf_scoreboard #(
      .TRACKS(TRACKS),
      .BINS  (BINS)
  ) u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .s_tvalid(s_axis_tvalid),
      .s_tready(s_axis_tready),
      .s_tdata(s_axis_tdata),
      .s_tlast(s_axis_tlast),
      .m_tvalid(m_axis_tvalid),
      .m_tready(m_axis_tready),
      .m_tdata(m_axis_tdata),
      .m_tlast(m_axis_tlast),
      .m_tuser(m_axis_tuser)
  );

  initial begin
    string names[$];
    replay_start();
    names = '{
        "drop",
        "last_beat_at_claim_edge",
        "drop_under_stall",
        "event_empty",
        "event_full",
        "event_overlong",
        "event_truncated",
        "event_odd_words",
        "event_no_vertex",
        "track_outside",
        "track_flagged",
        "beat_discarded",
        "overlong_input",
        "back_to_back_event",
        "first_beat_held",
        "output_backpressure",
        "vertex_beat_back_to_back",
        "core_reset",
        "apb_reset",
        "core_reset_forgets_events",
        "core_reset_in_flight",
        "apb_reset_in_flight",
        "pslverr_after_core_reset",
        "pslverr_after_apb_reset",
        "pslverr_address",
        "pslverr_read_only",
        "pslverr_read_control",
        "pslverr_window",
        "pslverr_hist",
        "pslverr_apply",
        "pslverr_pending",
        "pslverr_strobe",
        "apply",
        "staged_write",
        "counter_clear",
        "vertex_readback",
        "drain",
        "counter_balance",
        "counter_hold",
        "snapshot",
        "snapshot_in_traffic",
        "snapshot_increment_in_window",
        "snapshot_clear",
        "clear_in_traffic",
        "counter_harvest",
        "snapshot_seq",
        "snapshot_reset_completed",
        "snapshot_reset_performed",
        "snapshot_reset_lost",
        "slot_freed_at_claim",
        "core_reset_cuts_output",
        "null_word",
        "input_gap",
        "track_saturated",
        "fill_pair_one_bin",
        "peak_tie",
        "peak_at_bin_0",
        "peak_at_last_start",
        "vertex_at_min_sum",
        "vertex_below_min_sum",
        "vertex_mean_limited",
        "track_at_dz_cut",
        "track_past_dz_cut",
        "apply_after_last_beat",
        "apply_before_first_beat",
        "both_resets",
        "apply_timed",
        "apply_at_first_beat_minus_1",
        "apply_at_first_beat",
        "apply_at_first_beat_plus_1",
        "apply_at_last_beat_minus_1",
        "apply_at_last_beat",
        "apply_at_last_beat_plus_1",
        "snapshot_before_retire_edge",
        "snapshot_at_retire_edge",
        "snapshot_after_retire_edge",
        "sequence_wrap"
    };
    foreach (names[i]) cover_declare(names[i]);
    for (int window = 1; window <= 8; window++) cover_declare($sformatf("window_%0d", window));
    for (int shift = 0; shift <= 12 - $clog2(BINS); shift++)
    cover_declare($sformatf("width_shift_%0d", shift));
    for (int region = 0; region < 4; region++) cover_declare($sformatf("region_%0d", region));

    void'(read_pvf_stim({case_dir, "/stim.txt"}));
    void'(read_expect({case_dir, "/expect.txt"}));
    $display("%s: case %s, %0d records, %0d expected events, seed %0d, pclk %0d ps", TopName,
             case_dir, stim.size(), out_exp.size(), seed, pclk_ps);
    check(case_tracks == TRACKS && case_bins == BINS, $sformatf(
          "the case is written for %0d tracks and %0d bins, the build has %0d and %0d",
          case_tracks,
          case_bins,
          TRACKS,
          BINS
          ));
    replay_run();
  end

  vertex_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast |=> !m_axis_tvalid || m_axis_tuser[TuserVertexBit])
  else fail("output event does not start with its vertex beat");

  track_beats_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid &&
      !m_axis_tuser[TuserVertexBit] && m_axis_tuser[TuserVertexBit-1:0] == $past(
      m_axis_tuser[TuserVertexBit-1:0]
  ))
  else fail("track beat late, or its tuser differs from the vertex beat's");

endmodule
