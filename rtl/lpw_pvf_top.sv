module lpw_pvf_top
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128,
    parameter int unsigned BINS   = 256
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

  localparam int unsigned VertexDelay = TimeVertexStart - TimeSwap;
  localparam int unsigned ClaimDelay = TimeClaim - TimeSwap;
  localparam int unsigned DelayWidth = $clog2(ClaimDelay + 1);

  logic core_rst_n;

  // configuration and event start
  pvf_cfg_t cfg_next;
  logic event_start;
  logic [SeqWidth-1:0] event_seq;
  discard_count_t discard_count;

  // ingest to histogram
  fill_t [WordsPerBeat-1:0] fill;
  logic fill_bank;

  // closed event
  logic ctx_valid;
  pvf_ctx_t ctx;
  logic ctx_buffer;

  // histogram scan and clear
  logic scan_bank;
  logic [BinIndexWidth-4:0] scan_group;
  logic [ScanBins-1:0][SumWidth-1:0] scan_bins;
  logic hist_clear;
  logic hist_clear_bank;

  // peak and vertex
  logic peak_valid;
  peak_t peak;
  logic vertex_start;
  logic vertex_valid;
  vertex_t vertex;

  // association
  logic claim;
  logic store_read_buffer;
  logic [TrackIndexWidth-4:0] store_read_group;
  track_t [GroupTracks-1:0] store_tracks;
  logic assoc_valid;
  logic [TrackIndexWidth-4:0] assoc_group;
  assoc_track_t [GroupTracks-1:0] assoc_tracks;
  logic assoc_done;
  logic [TrackCountWidth-1:0] flagged;

  // retire
  logic retire_valid;
  pvf_retire_t retire;
  vertex_status_t vertex_status;

  lpw_reset_sync u_core_reset (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n(core_rst_n)
  );

  // vertex start and claim at fixed offsets from the close, one event at a time
  logic delay_run;
  logic [DelayWidth-1:0] delay_count;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      delay_run   <= 1'b0;
      delay_count <= '0;
    end else if (ctx_valid) begin
      delay_run   <= 1'b1;
      delay_count <= DelayWidth'(1);
    end else if (delay_run) begin
      delay_count <= delay_count + 1'b1;
      if (delay_count == DelayWidth'(ClaimDelay)) begin
        delay_run <= 1'b0;
      end
    end
  end

  assign vertex_start = delay_run && delay_count == DelayWidth'(VertexDelay);
  assign claim = delay_run && delay_count == DelayWidth'(ClaimDelay);

  lpw_pvf_ingest #(
      .TRACKS(TRACKS),
      .BINS  (BINS)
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
      .fill(fill),
      .fill_bank(fill_bank),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_buffer(ctx_buffer),
      .store_read_buffer(store_read_buffer),
      .store_read_group(store_read_group),
      .store_tracks(store_tracks)
  );

  lpw_pvf_hist #(
      .BINS(BINS)
  ) u_hist (
      .clk(clk),
      .rst_n(core_rst_n),
      .fill(fill),
      .fill_bank(fill_bank),
      .scan_bank(scan_bank),
      .scan_group(scan_group),
      .scan_bins(scan_bins),
      .clear(hist_clear),
      .clear_bank(hist_clear_bank)
  );

  lpw_pvf_peak #(
      .BINS(BINS)
  ) u_peak (
      .clk(clk),
      .rst_n(core_rst_n),
      .start(ctx_valid),
      .start_bank(ctx_buffer),
      .window(ctx.cfg.window),
      .scan_bank(scan_bank),
      .scan_group(scan_group),
      .scan_bins(scan_bins),
      .clear(hist_clear),
      .clear_bank(hist_clear_bank),
      .peak_valid(peak_valid),
      .peak(peak)
  );

  lpw_pvf_vertex u_vertex (
      .clk(clk),
      .rst_n(core_rst_n),
      .start(vertex_start),
      .peak(peak),
      .cfg(ctx.cfg),
      .vertex_valid(vertex_valid),
      .vertex(vertex)
  );

  lpw_pvf_assoc #(
      .TRACKS(TRACKS)
  ) u_assoc (
      .clk(clk),
      .rst_n(core_rst_n),
      .start(claim),
      .vertex(vertex),
      .ctx(ctx),
      .ctx_buffer(ctx_buffer),
      .store_read_buffer(store_read_buffer),
      .store_read_group(store_read_group),
      .store_tracks(store_tracks),
      .assoc_valid(assoc_valid),
      .assoc_group(assoc_group),
      .assoc_tracks(assoc_tracks),
      .assoc_done(assoc_done),
      .flagged(flagged)
  );

  lpw_pvf_egress #(
      .TRACKS(TRACKS)
  ) u_egress (
      .clk(clk),
      .rst_n(core_rst_n),
      .claim(claim),
      .ctx(ctx),
      .vertex(vertex),
      .assoc_valid(assoc_valid),
      .assoc_group(assoc_group),
      .assoc_tracks(assoc_tracks),
      .assoc_done(assoc_done),
      .flagged(flagged),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .retire_valid(retire_valid),
      .retire(retire),
      .vertex_status(vertex_status)
  );

  lpw_pvf_control #(
      .BINS(BINS)
  ) u_control (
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
      .vertex_status(vertex_status),
      .cfg_next(cfg_next)
  );

`ifndef SYNTHESIS
  // each step finds the previous one done
  logic peak_ready;
  logic vertex_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      peak_ready   <= 1'b0;
      vertex_ready <= 1'b0;
    end else begin
      if (ctx_valid) begin
        peak_ready <= 1'b0;
      end else if (peak_valid) begin
        peak_ready <= 1'b1;
      end
      if (vertex_start) begin
        vertex_ready <= 1'b0;
      end else if (vertex_valid) begin
        vertex_ready <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!core_rst_n) ctx_valid |-> !delay_run);
  assert property (@(posedge clk) disable iff (!core_rst_n)
      vertex_start |-> peak_ready || peak_valid);
  assert property (@(posedge clk) disable iff (!core_rst_n) claim |-> vertex_ready);
`endif

endmodule
