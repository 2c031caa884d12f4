module lpw_top
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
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

  // configuration and table
  cfg_t cfg_next;
  logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] cdf_table;

  // event start
  logic event_start;
  logic [SeqWidth-1:0] event_seq;

  // ingest to pair array
  logic ingest_ctx_valid;
  ctx_t ingest_ctx;
  logic target_load;
  logic target_phase;
  target_t [LANES-1:0] targets;
  logic ref_valid;
  logic ref_phase;
  ref_t [RefsPerCycle-1:0] refs;

  // copy-out
  logic copy_valid;
  logic copy_phase;
  logic [CopyGroupWidth-1:0] copy_group;
  copy_t [CopyWidth-1:0] copies;

  // pair array to accumulate and log
  logic term_ctx_valid;
  ctx_t term_ctx;
  logic term_valid;
  logic term_phase;
  logic term_first;
  logic term_last;
  logic [LANES-1:0][RefsPerCycle-1:0][ExpWidth-1:0] next_exps;
  term_t [LANES-1:0][RefsPerCycle-1:0] terms;

  // alphas
  logic alpha_ctx_valid;
  ctx_t alpha_ctx;
  logic alpha_valid;
  logic alpha_phase;
  logic [AlphaGroupWidth-1:0] alpha_group;
  logic signed [AlphaGroupSize-1:0][AlphaWidth-1:0] alphas;

  // statistics
  logic stats_valid;
  ctx_t stats_ctx;
  region_stats_t [Regions-1:0] stats;

  // weighted neutrals
  logic claim_valid;
  ctx_t claim_ctx;
  logic neutral_valid;
  logic [AlphaGroupWidth-1:0] neutral_group;
  neutral_out_t [AlphaGroupSize-1:0] neutrals;

  // counters
  ingest_count_t ingest_count;
  logic retire_valid;
  retire_t retire;

  lpw_reset_sync u_core_reset (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n(core_rst_n)
  );

  lpw_ingest #(
      .LANES(LANES)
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
      .count(ingest_count),
      .ctx_valid(ingest_ctx_valid),
      .ctx(ingest_ctx),
      .target_load(target_load),
      .target_phase(target_phase),
      .targets(targets),
      .ref_valid(ref_valid),
      .ref_phase(ref_phase),
      .refs(refs),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies)
  );

  lpw_pair_array #(
      .LANES(LANES)
  ) u_pair_array (
      .clk(clk),
      .rst_n(core_rst_n),
      .ctx_valid(ingest_ctx_valid),
      .ctx(ingest_ctx),
      .target_load(target_load),
      .target_phase(target_phase),
      .targets(targets),
      .ref_valid(ref_valid),
      .ref_phase(ref_phase),
      .refs(refs),
      .term_ctx_valid(term_ctx_valid),
      .term_ctx(term_ctx),
      .term_valid(term_valid),
      .term_phase(term_phase),
      .term_first(term_first),
      .term_last(term_last),
      .next_exps(next_exps),
      .terms(terms)
  );

  lpw_accum_log #(
      .LANES(LANES)
  ) u_accum_log (
      .clk(clk),
      .rst_n(core_rst_n),
      .term_ctx_valid(term_ctx_valid),
      .term_ctx(term_ctx),
      .term_valid(term_valid),
      .term_phase(term_phase),
      .term_first(term_first),
      .term_last(term_last),
      .terms(terms),
      .next_exps(next_exps),
      .alpha_ctx_valid(alpha_ctx_valid),
      .alpha_ctx(alpha_ctx),
      .alpha_valid(alpha_valid),
      .alpha_phase(alpha_phase),
      .alpha_group(alpha_group),
      .alphas(alphas)
  );

  lpw_pu_stats #(
      .LANES(LANES)
  ) u_pu_stats (
      .clk(clk),
      .rst_n(core_rst_n),
      .ctx_valid(alpha_ctx_valid),
      .ctx(alpha_ctx),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies),
      .alpha_valid(alpha_valid),
      .alpha_phase(alpha_phase),
      .alpha_group(alpha_group),
      .alphas(alphas),
      .stats_valid(stats_valid),
      .stats_ctx(stats_ctx),
      .stats(stats)
  );

  lpw_weight #(
      .LANES(LANES)
  ) u_weight (
      .clk(clk),
      .rst_n(core_rst_n),
      .stats_valid(stats_valid),
      .stats_ctx(stats_ctx),
      .stats(stats),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies),
      .alpha_valid(alpha_valid),
      .alpha_phase(alpha_phase),
      .alpha_group(alpha_group),
      .alphas(alphas),
      .cdf_table(cdf_table),
      .claim_valid(claim_valid),
      .claim_ctx(claim_ctx),
      .neutral_valid(neutral_valid),
      .neutral_group(neutral_group),
      .neutrals(neutrals)
  );

  lpw_egress #(
      .LANES(LANES)
  ) u_egress (
      .clk(clk),
      .rst_n(core_rst_n),
      .claim_valid(claim_valid),
      .claim_ctx(claim_ctx),
      .copy_valid(copy_valid),
      .copy_phase(copy_phase),
      .copy_group(copy_group),
      .copies(copies),
      .neutral_valid(neutral_valid),
      .neutral_group(neutral_group),
      .neutrals(neutrals),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire)
  );

  lpw_control u_control (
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
      .stats_valid(stats_valid),
      .stats_seq(stats_ctx.seq),
      .stats(stats),
      .ingest_count(ingest_count),
      .retire_valid(retire_valid),
      .retire(retire),
      .cfg_next(cfg_next),
      .cdf_table(cdf_table)
  );

endmodule
