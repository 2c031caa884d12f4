module lpw_jet_top
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates,
    parameter int unsigned JETS = MaxJets
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,

    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [ BeatWidth-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic [TuserWidth-1:0] m_axis_tuser,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr
);

  // the cluster gives its counts in cycle 157 for every JETS
  localparam int unsigned TimeCounts = TimeLoopStart + LoopStages * MaxJets + 2;
  localparam int unsigned ClaimDelay = TimeClaim - TimeCounts;
  localparam int unsigned DelayWidth = $clog2(ClaimDelay + 1);

  logic core_rst_n;

  // configuration and event start
  jet_cfg_t cfg_next;
  logic event_start;
  logic [SeqWidth-1:0] event_seq;
  discard_count_t discard_count;

  // ingest to sorter, and the swap
  entry_t [WordsPerBeat-1:0] insert;
  logic swap;
  jet_ctx_t ctx;
  entry_t [CANDIDATES-1:0] list;
  logic [ParticleCountWidth-1:0] kept;
  logic [InputCountWidth-1:0] truncated;

  // cone loop and counts
  entry_t [CANDIDATES-1:0] store;
  logic mask_valid;
  seed_t seed;
  logic [CANDIDATES-1:0] in_cone;
  logic [CANDIDATES-1:0] wrap_up;
  logic [CANDIDATES-1:0] wrap_down;
  logic counts_valid;
  logic seeds_left;
  logic [ParticleCountWidth-1:0] clustered;

  // jets
  logic sums_valid;
  jet_sums_t sums;
  logic jet_valid;
  logic [JetIndexWidth-1:0] jet_index;
  jet_t jet;
  jet_t [JETS-1:0] ranked;

  // claim and retire
  logic claim;
  jet_event_t claim_event;
  logic retire_valid;
  jet_retire_t retire;

  lpw_reset_sync u_core_reset (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n(core_rst_n)
  );

  // The context is taken at the swap, because the ingest replaces it at the next event's swap
  // (176 at the earliest), before this event's claim. The cluster's flag and count join it.
  jet_ctx_t swap_ctx;
  logic [ParticleCountWidth-1:0] swap_kept;
  logic [InputCountWidth-1:0] swap_truncated;

  always_ff @(posedge clk) begin
    if (swap) begin
      swap_ctx <= ctx;
      swap_kept <= kept;
      swap_truncated <= truncated;
    end
    if (counts_valid) begin
      claim_event <= '{
          ctx: swap_ctx,
          kept: swap_kept,
          truncated: swap_truncated,
          seeds_left: seeds_left,
          clustered: clustered
      };
    end
  end

  // claim at a fixed offset from the counts, one event at a time
  logic delay_run;
  logic [DelayWidth-1:0] delay_count;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      delay_run   <= 1'b0;
      delay_count <= '0;
    end else if (counts_valid) begin
      delay_run   <= 1'b1;
      delay_count <= DelayWidth'(1);
    end else if (delay_run) begin
      delay_count <= delay_count + 1'b1;
      if (delay_count == DelayWidth'(ClaimDelay)) begin
        delay_run <= 1'b0;
      end
    end
  end

  assign claim = delay_run && delay_count == DelayWidth'(ClaimDelay);

  lpw_jet_ingest u_ingest (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .cfg_next(cfg_next),
      .event_start(event_start),
      .event_seq(event_seq),
      .discard_count(discard_count),
      .insert(insert),
      .swap(swap),
      .ctx(ctx)
  );

  lpw_jet_sorter #(
      .CANDIDATES(CANDIDATES)
  ) u_sorter (
      .clk(clk),
      .rst_n(core_rst_n),
      .swap(swap),
      .insert(insert),
      .list(list),
      .kept(kept),
      .truncated(truncated)
  );

  lpw_jet_cluster #(
      .CANDIDATES(CANDIDATES),
      .JETS(JETS)
  ) u_cluster (
      .clk(clk),
      .rst_n(core_rst_n),
      .swap(swap),
      .list(list),
      .cfg(ctx.cfg),
      .store(store),
      .mask_valid(mask_valid),
      .seed(seed),
      .in_cone(in_cone),
      .wrap_up(wrap_up),
      .wrap_down(wrap_down),
      .counts_valid(counts_valid),
      .seeds_left(seeds_left),
      .clustered(clustered)
  );

  lpw_jet_sums #(
      .CANDIDATES(CANDIDATES)
  ) u_sums (
      .clk(clk),
      .rst_n(core_rst_n),
      .store(store),
      .mask_valid(mask_valid),
      .seed(seed),
      .in_cone(in_cone),
      .wrap_up(wrap_up),
      .wrap_down(wrap_down),
      .sums_valid(sums_valid),
      .sums(sums)
  );

  lpw_jet_axis u_axis (
      .clk(clk),
      .rst_n(core_rst_n),
      .sums_valid(sums_valid),
      .sums(sums),
      .jet_valid(jet_valid),
      .jet_index(jet_index),
      .jet(jet)
  );

  lpw_jet_rank #(
      .JETS(JETS)
  ) u_rank (
      .clk(clk),
      .rst_n(core_rst_n),
      .jet_valid(jet_valid),
      .jet_index(jet_index),
      .jet(jet),
      .ranked(ranked)
  );

  lpw_jet_egress #(
      .JETS(JETS)
  ) u_egress (
      .clk(clk),
      .rst_n(core_rst_n),
      .claim(claim),
      .event_info(claim_event),
      .ranked(ranked),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  lpw_jet_control u_control (
      .clk(clk),
      .rst_n(core_rst_n),
      .rst_n_async(rst_n),
      .pclk(pclk),
      .presetn_async(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .event_start(event_start),
      .event_seq(event_seq),
      .discard_count(discard_count),
      .retire_valid(retire_valid),
      .retire(retire),
      .cfg_next(cfg_next)
  );

`ifndef SYNTHESIS
  initial begin
    assert (CANDIDATES == 32 || CANDIDATES == 64 || CANDIDATES == 128)
    else $fatal(1, "lpw_jet_top: CANDIDATES must be 32, 64 or 128");
    assert (JETS >= 2 && JETS <= MaxJets && JETS % 2 == 0)
    else $fatal(1, "lpw_jet_top: JETS must be an even number from 2 to %0d", MaxJets);
  end

  // each step at its cycle after the swap, and every jet ranked before the claim
  localparam int unsigned SwapWidth = $clog2(TimeClaim - TimeSwap + 1);

  logic swap_seen;
  logic [SwapWidth-1:0] since_swap;
  logic [JetCountWidth-1:0] jets_ranked;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      swap_seen   <= 1'b0;
      since_swap  <= '0;
      jets_ranked <= '0;
    end else begin
      if (swap) begin
        swap_seen  <= 1'b1;
        since_swap <= SwapWidth'(1);
      end else if (since_swap != '1) begin
        since_swap <= since_swap + 1'b1;
      end
      if (jet_valid) begin
        jets_ranked <= (jet_index == '0) ? JetCountWidth'(1) : jets_ranked + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!core_rst_n)
      counts_valid |-> swap_seen && since_swap == SwapWidth'(TimeCounts - TimeSwap));
  assert property (@(posedge clk) disable iff (!core_rst_n) counts_valid |-> !delay_run);
  assert property (@(posedge clk) disable iff (!core_rst_n)
      claim |-> jets_ranked == JetCountWidth'(JETS) && !jet_valid);
  assert property (@(posedge clk) disable iff (!core_rst_n)
      jet_valid && jet_index == '0 |-> !delay_run);
`endif

endmodule
