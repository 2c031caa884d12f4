module lpw_tau_top
  import lpw_tau_pkg::*;
#(
    parameter int unsigned PARTICLES = MaxParticles,
    parameter int unsigned LIST = MaxList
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

  logic core_rst_n;

  // configuration and event start
  tau_cfg_t cfg_next;
  logic event_start;
  logic [SeqWidth-1:0] event_seq;
  discard_count_t discard_count;

  // ingest to the store and the lists, and the swap
  store_write_t [WordsPerBeat-1:0] store_write;
  list_entry_t [WordsPerBeat-1:0] seed_insert;
  list_entry_t [WordsPerBeat-1:0] target_insert;
  logic swap;
  tau_ctx_t ctx;
  list_entry_t [LIST-1:0] seed_list;
  logic [ListCountWidth-1:0] seeds_kept;
  logic [InputCountWidth-1:0] seeds_truncated;
  list_entry_t [LIST-1:0] target_list;
  logic [ListCountWidth-1:0] targets_kept;
  logic [InputCountWidth-1:0] targets_truncated;

  // lanes to sums, one half of a centre a cycle
  logic half_valid;
  logic half_first;
  logic [CentreIndexWidth-1:0] half_index;
  logic half_found;
  list_item_t half_item;
  logic [PARTICLES/2-1:0][PtWidth-1:0] inner_pt;
  logic [PARTICLES/2-1:0][PtWidth-1:0] annulus_pt;
  logic [PARTICLES/2-1:0] inner_charged;
  logic [MaxList-1:0] seed_hits;

  // taus and targets
  logic sums_valid;
  centre_sums_t sums;
  logic tau_valid;
  logic [ListIndexWidth-1:0] tau_index;
  tau_t tau;
  tau_t [LIST-1:0] ranked;
  target_word_t [LIST-1:0] targets;
  logic counts_valid;
  logic [ListCountWidth-1:0] taus;
  logic [ListCountWidth-1:0] seeds_cleaned;
  logic [ListCountWidth-1:0] taus_isolated;
  logic [ListCountWidth-1:0] targets_isolated;

  // retire
  logic retire_valid;
  tau_retire_t retire;

  lpw_reset_sync u_core_reset (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n(core_rst_n)
  );

  lpw_tau_ingest #(
      .PARTICLES(PARTICLES)
  ) u_ingest (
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
      .store_write(store_write),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .swap(swap),
      .ctx(ctx)
  );

  lpw_tau_lists #(
      .LIST(LIST)
  ) u_lists (
      .clk(clk),
      .rst_n(core_rst_n),
      .swap(swap),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .seed_list(seed_list),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .target_list(target_list),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated)
  );

  lpw_tau_lanes #(
      .PARTICLES(PARTICLES),
      .LIST(LIST)
  ) u_lanes (
      .clk(clk),
      .rst_n(core_rst_n),
      .store_write(store_write),
      .swap(swap),
      .seed_list(seed_list),
      .target_list(target_list),
      .cfg(ctx.cfg),
      .half_valid(half_valid),
      .half_first(half_first),
      .half_index(half_index),
      .half_found(half_found),
      .half_item(half_item),
      .inner_pt(inner_pt),
      .annulus_pt(annulus_pt),
      .inner_charged(inner_charged),
      .seed_hits(seed_hits)
  );

  lpw_tau_sums #(
      .PARTICLES(PARTICLES),
      .LIST(LIST)
  ) u_sums (
      .clk(clk),
      .rst_n(core_rst_n),
      .half_valid(half_valid),
      .half_first(half_first),
      .half_index(half_index),
      .half_found(half_found),
      .half_item(half_item),
      .inner_pt(inner_pt),
      .annulus_pt(annulus_pt),
      .inner_charged(inner_charged),
      .seed_hits(seed_hits),
      .sums_valid(sums_valid),
      .sums(sums)
  );

  // The ingest holds the context until the next swap (cycle 176 at the earliest), so the
  // resolve reads its fractions there after the lanes have taken the radii.
  lpw_tau_resolve #(
      .LIST(LIST)
  ) u_resolve (
      .clk(clk),
      .rst_n(core_rst_n),
      .sums_valid(sums_valid),
      .sums(sums),
      .cfg(ctx.cfg),
      .tau_valid(tau_valid),
      .tau_index(tau_index),
      .tau(tau),
      .targets(targets),
      .counts_valid(counts_valid),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated)
  );

  lpw_tau_rank #(
      .LIST(LIST)
  ) u_rank (
      .clk(clk),
      .rst_n(core_rst_n),
      .tau_valid(tau_valid),
      .tau_index(tau_index),
      .tau(tau),
      .ranked(ranked)
  );

  // the egress keeps the event's record from its swap and claims a slot a fixed time later
  lpw_tau_egress #(
      .LIST(LIST)
  ) u_egress (
      .clk(clk),
      .rst_n(core_rst_n),
      .swap(swap),
      .ctx(ctx),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated),
      .ranked(ranked),
      .targets(targets),
      .taus(taus),
      .seeds_cleaned(seeds_cleaned),
      .taus_isolated(taus_isolated),
      .targets_isolated(targets_isolated),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  lpw_tau_control u_control (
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
    assert (PARTICLES == 32 || PARTICLES == 64 || PARTICLES == MaxParticles)
    else $fatal(1, "lpw_tau_top: PARTICLES must be 32, 64 or %0d", MaxParticles);
    assert (LIST == 4 || LIST == 8 || LIST == MaxList)
    else $fatal(1, "lpw_tau_top: LIST must be 4, 8 or %0d", MaxList);
  end

  // every step of an event between its swap and its claim, with the kept seeds resolved
  localparam int unsigned TimeFinal = 170;
  localparam int unsigned SwapWidth = $clog2(TimeClaim - TimeSwap + 1);

  logic swap_seen;
  logic [SwapWidth-1:0] since_swap;
  logic [ListCountWidth-1:0] check_seeds_kept;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      swap_seen <= 1'b0;
      since_swap <= '0;
      check_seeds_kept <= '0;
    end else begin
      if (swap) begin
        swap_seen <= 1'b1;
        since_swap <= SwapWidth'(1);
        check_seeds_kept <= seeds_kept;
      end else if (since_swap != '1) begin
        since_swap <= since_swap + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!core_rst_n)
      sums_valid || tau_valid || counts_valid |-> swap_seen && !swap &&
      since_swap <= SwapWidth'(TimeFinal - TimeSwap));
  assert property (@(posedge clk) disable iff (!core_rst_n)
      counts_valid |-> taus + seeds_cleaned == check_seeds_kept);
  assert property (@(posedge clk) disable iff (!core_rst_n)
      tau_valid && tau_index == '0 |-> since_swap > SwapWidth'(TimeCentreStart - TimeSwap));
`endif

endmodule
