module lpw_pvf_egress_track
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic [TrackIndexWidth-1:0] track_slot,
    input logic                       track_parity,

    input logic claim,

    input logic                               assoc_valid,
    input logic         [TrackIndexWidth-4:0] assoc_group,
    input assoc_track_t [    GroupTracks-1:0] assoc_tracks,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser
);

  localparam int unsigned BeatIndexWidth = TrackCountWidth;

  // kept events as the spec counts them
  logic taken;
  logic release_event;
  logic [1:0] kept_count;
  logic [1:0] out_count;
  logic [1:0] held;
  logic keep;
  logic [BeatIndexWidth-1:0] out_beat;

  // tracked slot of one kept event of the chosen parity
  logic track_claim;
  logic active;
  logic collecting;
  logic [1:0] event_id;
  logic present;
  track_t word;
  logic current;
  logic [BeatIndexWidth-1:0] position;
  track_t beat_word;

  assign taken = m_axis_tvalid && m_axis_tready;
  assign release_event = taken && m_axis_tlast;
  assign held = kept_count - out_count;
  assign keep = (held < 2'd2) || release_event;
  assign track_claim = claim && keep && kept_count[0] == track_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= '0;
      out_count <= '0;
      out_beat <= '0;
      active <= 1'b0;
      collecting <= 1'b0;
      event_id <= '0;
      present <= 1'b0;
      word <= '0;
    end else begin
      if (claim && keep) begin
        kept_count <= kept_count + 1'b1;
      end
      if (release_event) begin
        out_count <= out_count + 1'b1;
        out_beat  <= '0;
      end else if (taken) begin
        out_beat <= out_beat + 1'b1;
      end

      if (release_event && current) begin
        active <= 1'b0;
      end
      if (claim) begin
        collecting <= 1'b0;
      end else if (collecting && assoc_valid && assoc_group == track_slot[TrackIndexWidth-1:3]) begin
        present <= assoc_tracks[track_slot[2:0]].present;
        word <= assoc_tracks[track_slot[2:0]].word;
      end
      if (track_claim) begin
        active <= 1'b1;
        collecting <= 1'b1;
        event_id <= kept_count;
        present <= 1'b0;
        word <= '0;
      end
    end
  end

  // beat 0 is the vertex beat, so slot s leaves in beat 1 + s / 2
  assign current = active && out_count == event_id;
  assign position = BeatIndexWidth'(track_slot[TrackIndexWidth-1:1]) + 1'b1;
  assign beat_word = track_slot[0] ? m_axis_tdata[BeatWidth-1:WordWidth] :
      m_axis_tdata[WordWidth-1:0];

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // the tracked track leaves unchanged, in its own slot of its own event
      if (m_axis_tvalid && current && present && out_beat == position) assert (beat_word == word);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && current && present && out_beat == position |-> beat_word == word);
`endif

endmodule
