module lpw_pvf_assoc_formal
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS  = 16,
    parameter int unsigned MIN_GAP = TimeRetire - TimeClaim + 1
) (
    input logic clk,
    input logic reset_request,

    input logic     start,
    input vertex_t  vertex,
    input pvf_ctx_t ctx,
    input logic     ctx_buffer,

    input track_t [GroupTracks-1:0] store_tracks
);

  localparam int unsigned AgeWidth = 8;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  logic store_read_buffer;
  logic [TrackIndexWidth-4:0] store_read_group;
  logic assoc_valid;
  logic [TrackIndexWidth-4:0] assoc_group;
  assoc_track_t [GroupTracks-1:0] assoc_tracks;
  logic assoc_done;
  // the flagged count is checked by the associate's own assertions in simulation
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TrackCountWidth-1:0] flagged;
  /* verilator lint_on UNUSEDSIGNAL */

  logic started = 1'b0;
  logic rst_n;
  logic [AgeWidth-1:0] start_age;
  logic last_buffer;
  logic [TrackCountWidth-1:0] last_stored;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_age <= AgeMax;
    end else if (start) begin
      start_age <= AgeWidth'(1);
    end else if (start_age != AgeMax) begin
      start_age <= start_age + 1'b1;
    end
  end

  always_ff @(posedge clk) last_buffer <= ctx_buffer;
  always_ff @(posedge clk) last_stored <= ctx.stored;

  // starts as the top times them, and the ingest holds the buffer while it is read and the
  // stored count until the event's flagged count is out
  always @* begin
    if (rst_n && start) begin
      assume (start_age >= AgeWidth'(MIN_GAP));
      assume (ctx.stored <= TrackCountWidth'(TRACKS));
    end
    if (rst_n && !start && start_age < AgeWidth'(TRACKS / GroupTracks)) begin
      assume (ctx_buffer == last_buffer);
    end
    if (rst_n && !start && start_age < AgeWidth'(TRACKS / GroupTracks + 4)) begin
      assume (ctx.stored == last_stored);
    end
  end

  lpw_pvf_assoc #(
      .TRACKS(TRACKS)
  ) u_assoc (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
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

  lpw_pvf_assoc_props #(
      .TRACKS(TRACKS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .ctx(ctx),
      .ctx_buffer(ctx_buffer),
      .store_read_buffer(store_read_buffer),
      .store_read_group(store_read_group),
      .store_tracks(store_tracks),
      .assoc_valid(assoc_valid),
      .assoc_group(assoc_group),
      .assoc_tracks(assoc_tracks),
      .assoc_done(assoc_done)
  );

endmodule
