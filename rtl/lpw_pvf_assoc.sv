module lpw_pvf_assoc
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic     start,
    // the associate needs the vertex position, the cuts and the stored count only
    /* verilator lint_off UNUSEDSIGNAL */
    input vertex_t  vertex,
    input pvf_ctx_t ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     ctx_buffer,

    output logic                         store_read_buffer,
    output logic   [TrackIndexWidth-4:0] store_read_group,
    input  track_t [    GroupTracks-1:0] store_tracks,

    output logic                               assoc_valid,
    output logic         [TrackIndexWidth-4:0] assoc_group,
    output assoc_track_t [    GroupTracks-1:0] assoc_tracks,
    output logic                               assoc_done,
    output logic         [TrackCountWidth-1:0] flagged
);

  localparam int unsigned Groups = TRACKS / GroupTracks;
  localparam int unsigned GroupWidth = TrackIndexWidth - 3;
  localparam int unsigned DistanceWidth = VertexZWidth + 1;
  localparam int unsigned GroupCountWidth = $clog2(GroupTracks + 1);

  // event state, taken at the start
  logic event_valid;
  logic signed [VertexZWidth-1:0] event_z0;
  logic [QualityWidth-1:0] quality_cut;
  logic [RegionWidth-1:0] region_last;
  logic [2:0][AbsEtaWidth-1:0] eta_bound;
  logic [Regions-1:0][DzWidth-1:0] dz_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      event_z0 <= '0;
      quality_cut <= '0;
      region_last <= '0;
      eta_bound <= '0;
      dz_cut <= '0;
    end else if (start) begin
      event_valid <= vertex.valid;
      event_z0 <= vertex.z0;
      quality_cut <= ctx.cfg.quality_cut;
      region_last <= ctx.cfg.region_last;
      eta_bound <= ctx.cfg.eta_bound;
      dz_cut <= ctx.cfg.dz_cut;
    end
  end

  // store read, one group a cycle from the start
  // The group and buffer come straight from flops, because they select among
  // every word of the store. The ingest holds the buffer and the stored count
  // until after the reads, so slot presence is taken from the context too.
  logic read_busy;
  logic read_valid;
  logic [GroupWidth-1:0] read_group;

  assign read_valid = start || read_busy;
  assign store_read_buffer = ctx_buffer;
  assign store_read_group = read_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy  <= 1'b0;
      read_group <= '0;
    end else if (read_valid) begin
      if (read_group == GroupWidth'(Groups - 1)) begin
        read_busy  <= 1'b0;
        read_group <= '0;
      end else begin
        read_busy  <= 1'b1;
        read_group <= read_group + 1'b1;
      end
    end
  end

  // fetched group
  logic fetch_valid;
  logic [GroupWidth-1:0] fetch_group;
  track_t [GroupTracks-1:0] fetch_tracks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_group <= '0;
    end else begin
      fetch_valid <= read_valid;
      fetch_group <= read_group;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      fetch_tracks <= store_tracks;
    end
  end

  // distance to the vertex, eta magnitude and quality
  logic measure_valid;
  logic [GroupWidth-1:0] measure_group;
  track_t [GroupTracks-1:0] measure_tracks;
  logic [GroupTracks-1:0] measure_present;
  logic [GroupTracks-1:0] measure_eligible;
  logic [GroupTracks-1:0][AbsEtaWidth-1:0] measure_eta;
  logic [GroupTracks-1:0][DistanceWidth-1:0] measure_dz;
  logic [GroupTracks-1:0] slot_present;
  logic [GroupTracks-1:0][AbsEtaWidth-1:0] abs_eta;
  logic [GroupTracks-1:0][DistanceWidth-1:0] distance;

  always_comb begin
    for (int k = 0; k < GroupTracks; k++) begin
      logic signed [DistanceWidth-1:0] track_position;
      logic signed [DistanceWidth-1:0] vertex_position;
      logic signed [DistanceWidth-1:0] above;
      logic signed [DistanceWidth-1:0] below;
      logic [TrackCountWidth-1:0] slot;

      slot = TrackCountWidth'(GroupTracks * int'(fetch_group) + k);
      slot_present[k] = slot < ctx.stored;

      abs_eta[k] = fetch_tracks[k].eta[EtaWidth-1] ? AbsEtaWidth'(-fetch_tracks[k].eta) :
          AbsEtaWidth'(fetch_tracks[k].eta);

      // both differences at once, so that the magnitude is a select
      track_position = DistanceWidth'(fetch_tracks[k].z0) <<< VertexFracBits;
      vertex_position = DistanceWidth'(event_z0);
      above = track_position - vertex_position;
      below = vertex_position - track_position;
      distance[k] = above[DistanceWidth-1] ? below : above;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_valid   <= 1'b0;
      measure_group   <= '0;
      measure_present <= '0;
    end else begin
      measure_valid   <= fetch_valid;
      measure_group   <= fetch_group;
      measure_present <= fetch_valid ? slot_present : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      measure_tracks <= fetch_tracks;
      measure_eta <= abs_eta;
      measure_dz <= distance;
      for (int k = 0; k < GroupTracks; k++) begin
        measure_eligible[k] <= event_valid && fetch_tracks[k].quality >= quality_cut;
      end
    end
  end

  // region, dz cut and flag
  logic [GroupTracks-1:0] track_pv;

  always_comb begin
    for (int k = 0; k < GroupTracks; k++) begin
      logic [RegionWidth-1:0] region;
      logic [Regions-1:0] within_cut;

      region = '0;
      for (int i = 0; i < Regions - 1; i++) begin
        if (RegionWidth'(i) < region_last && measure_eta[k] >= eta_bound[i]) begin
          region = region + 1'b1;
        end
      end
      for (int r = 0; r < Regions; r++) begin
        within_cut[r] = measure_dz[k] <= DistanceWidth'(dz_cut[r]);
      end
      track_pv[k] = measure_eligible[k] && within_cut[region];
    end
  end

  // associated group
  logic   [GroupTracks-1:0] out_present;
  track_t [GroupTracks-1:0] out_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assoc_valid <= 1'b0;
      assoc_group <= '0;
      out_present <= '0;
    end else begin
      assoc_valid <= measure_valid;
      assoc_group <= measure_group;
      out_present <= measure_present;
    end
  end

  always_ff @(posedge clk) begin
    if (measure_valid) begin
      for (int k = 0; k < GroupTracks; k++) begin
        out_words[k] <= measure_tracks[k];
        out_words[k].pv <= track_pv[k];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GroupTracks; k++) begin
      assoc_tracks[k].present = out_present[k];
      assoc_tracks[k].word = out_words[k];
    end
  end

  // flagged count
  logic [GroupCountWidth-1:0] group_flagged;
  logic [TrackCountWidth-1:0] flag_total;

  always_comb begin
    group_flagged = '0;
    for (int k = 0; k < GroupTracks; k++) begin
      group_flagged = group_flagged +
          GroupCountWidth'(assoc_tracks[k].present && assoc_tracks[k].word.pv);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_total <= '0;
      assoc_done <= 1'b0;
    end else begin
      if (start) begin
        flag_total <= '0;
      end else if (assoc_valid) begin
        flag_total <= flag_total + TrackCountWidth'(group_flagged);
      end
      assoc_done <= assoc_valid && assoc_group == GroupWidth'(Groups - 1);
    end
  end

  assign flagged = flag_total;

`ifndef SYNTHESIS
  initial begin
    assert (TRACKS >= 16 && TRACKS <= MaxTracks && TRACKS % GroupTracks == 0)
    else $fatal(1, "lpw_pvf_assoc: TRACKS must be a multiple of 8 from 16 to %0d", MaxTracks);
  end

  // reference rule on the outgoing words, in integers
  logic [GroupTracks-1:0] expected_pv;

  always_comb begin
    for (int k = 0; k < GroupTracks; k++) begin
      int magnitude;
      int region;
      int dz;
      magnitude = assoc_tracks[k].word.eta < 0 ? -int'(assoc_tracks[k].word.eta) :
          int'(assoc_tracks[k].word.eta);
      region = 0;
      for (int i = 0; i < int'(region_last); i++) begin
        if (magnitude >= int'(eta_bound[i])) begin
          region++;
        end
      end
      dz = 8 * int'(assoc_tracks[k].word.z0) - int'(event_z0);
      dz = dz < 0 ? -dz : dz;
      expected_pv[k] = event_valid && assoc_tracks[k].word.quality >= quality_cut &&
          dz <= int'(dz_cut[region]);
    end
  end

  logic [GroupWidth:0] groups_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_out <= '0;
    end else if (start) begin
      groups_out <= '0;
    end else if (assoc_valid) begin
      groups_out <= groups_out + 1'b1;
    end
  end

  // one event at a time, its groups in order and all of them before the done
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !read_busy && !fetch_valid && !measure_valid && !assoc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ctx.stored <= TrackCountWidth'(TRACKS));
  assert property (@(posedge clk) disable iff (!rst_n) start |-> read_group == '0);
  assert property (@(posedge clk) disable iff (!rst_n) read_busy |-> $stable(ctx_buffer));
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> $stable(ctx.stored));
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid |-> assoc_group == groups_out[GroupWidth-1:0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_done |-> groups_out == (GroupWidth + 1)'(Groups));

  // slots fill from slot 0, and the count is that of the flagged present tracks
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid |-> (assoc_tracks[0].present || !assoc_tracks[GroupTracks-1].present));
  assert property (@(posedge clk) disable iff (!rst_n) assoc_done |-> flagged <= ctx.stored);

  // flagged tracks lie within their dz cut of the vertex, and no other track is flagged
  for (genvar k = 0; k < GroupTracks; k++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        assoc_valid && assoc_tracks[k].present |-> assoc_tracks[k].word.pv == expected_pv[k]);
    assert property (@(posedge clk) disable iff (!rst_n)
        assoc_valid |-> assoc_tracks[k].present ==
        (GroupTracks * int'(assoc_group) + k < int'(ctx.stored)));
  end
`endif

endmodule
