`timescale 1ns / 1ps

`ifndef TB_CANDIDATES
`define TB_CANDIDATES 128
`endif

`ifndef TB_JETS
`define TB_JETS 16
`endif

module tb_jet_top
  import tb_replay_pkg::*;
  import tb_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = `TB_CANDIDATES,
    parameter int unsigned JETS = `TB_JETS
);

  localparam string TopName = "tb_jet_top";
  localparam int BeatWidth = 128;
  localparam int TuserWidth = 19;
  localparam int EventBeats = JETS / 2;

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

  `include "tb_replay_top.svh"

  // a netlist has no parameters
`ifdef TB_NETLIST
  lpw_jet_top dut (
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
  lpw_jet_top #(
      .CANDIDATES(CANDIDATES),
      .JETS(JETS)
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

  tb_jet_apb_host u_apb (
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

  tb_jet_scoreboard #(
      .CANDIDATES(CANDIDATES),
      .JETS(JETS)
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
        "drop_with_jets",
        "slot_freed_at_claim",
        "event_empty",
        "event_full",
        "event_overlong",
        "event_truncated",
        "event_no_jet",
        "event_null_jets",
        "beat_discarded",
        "overlong_input",
        "back_to_back_event",
        "first_beat_held",
        "input_gap",
        "null_word",
        "output_backpressure",
        "first_beat_back_to_back",
        "beat_half_null",
        "particle_below_cut",
        "particle_at_cut",
        "pt_tie_kept",
        "truncated_at_equal_pt",
        "phi_illegal",
        "eta_edge",
        "seed_at_threshold",
        "seed_below_threshold",
        "particle_at_cone_edge",
        "wrap_up",
        "wrap_down",
        "jet_one_particle",
        "jet_takes_all",
        "jets_all_found",
        "seeds_left",
        "rank_tie",
        "jet_phi_wrapped",
        "jet_saturated",
        "cone_smallest",
        "cone_largest",
        "core_reset",
        "apb_reset",
        "both_resets",
        "core_reset_forgets_events",
        "core_reset_cuts_output",
        "core_reset_in_input",
        "core_reset_in_clustering",
        "core_reset_in_output",
        "core_reset_idle",
        "core_reset_in_flight",
        "apb_reset_in_flight",
        "pslverr_after_core_reset",
        "pslverr_after_apb_reset",
        "pslverr_address",
        "pslverr_read_only",
        "pslverr_read_control",
        "pslverr_cone_zero",
        "pslverr_seed_zero",
        "pslverr_apply",
        "pslverr_pending",
        "pslverr_strobe",
        "apply",
        "staged_write",
        "apply_after_last_beat",
        "apply_before_first_beat",
        "counter_clear",
        "drain",
        "counter_balance",
        "counter_hold",
        "snapshot",
        "snapshot_seq",
        "snapshot_in_traffic",
        "snapshot_increment_in_window",
        "snapshot_clear",
        "clear_in_traffic",
        "counter_harvest",
        "snapshot_reset_completed",
        "snapshot_reset_performed",
        "snapshot_reset_lost",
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

    void'(read_jet_stim({case_dir, "/stim.txt"}));
    void'(read_expect({case_dir, "/expect.txt"}, JETS));
    $display("%s: case %s, %0d records, %0d expected events, seed %0d, pclk %0d ps", TopName,
             case_dir, stim.size(), out_exp.size(), seed, pclk_ps);
    check(case_candidates == CANDIDATES && case_jets == JETS, $sformatf(
          "the case is written for %0d candidates and %0d jets, the build has %0d and %0d",
          case_candidates,
          case_jets,
          CANDIDATES,
          JETS
          ));
    replay_run();
  end

  null_jets_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tdata[15:0] == 0 |-> m_axis_tdata[127:64] == '0 && m_axis_tdata[63:0] == '0)
  else fail("a found jet follows a null jet in a beat, or a null jet word is not all zero");

endmodule
