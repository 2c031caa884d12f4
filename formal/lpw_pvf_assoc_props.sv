module lpw_pvf_assoc_props
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic     start,
    input pvf_ctx_t ctx,
    input logic     ctx_buffer,

    input logic                         store_read_buffer,
    input logic   [TrackIndexWidth-4:0] store_read_group,
    input track_t [    GroupTracks-1:0] store_tracks,

    input logic                               assoc_valid,
    input logic         [TrackIndexWidth-4:0] assoc_group,
    input assoc_track_t [    GroupTracks-1:0] assoc_tracks,
    input logic                               assoc_done
);

  localparam int unsigned Groups = TRACKS / GroupTracks;
  localparam int unsigned GroupWidth = TrackIndexWidth - 3;
  localparam int unsigned AssocDelay = 3;
  localparam int unsigned AgeWidth = 8;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  // cycles since the start and the stored count taken at it
  logic [AgeWidth-1:0] age;
  logic [TrackCountWidth-1:0] stored;
  logic buffer;

  // store words of the last three cycles, pv cleared
  track_t [AssocDelay-1:0][GroupTracks-1:0] read_words;

  logic [AgeWidth-1:0] read_step;
  logic read_expected;
  logic [AgeWidth-1:0] out_step;
  logic out_expected;
  logic [GroupTracks-1:0] present_expected;
  logic [GroupTracks-1:0] present_seen;
  logic [GroupTracks-1:0] word_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= AgeMax;
      stored <= '0;
      buffer <= 1'b0;
    end else if (start) begin
      age <= AgeWidth'(1);
      stored <= ctx.stored;
      buffer <= ctx_buffer;
    end else if (age != AgeMax) begin
      age <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < GroupTracks; k++) begin
      read_words[0][k] <= store_tracks[k];
      read_words[0][k].pv <= 1'b0;
    end
    for (int s = 1; s < AssocDelay; s++) begin
      read_words[s] <= read_words[s-1];
    end
  end

  // group g is read g cycles after the start and leaves three cycles later
  assign read_step = start ? '0 : age;
  assign read_expected = start || age < AgeWidth'(Groups);
  assign out_step = age - AgeWidth'(AssocDelay);
  assign out_expected = age != AgeMax && age >= AgeWidth'(AssocDelay) &&
      out_step < AgeWidth'(Groups);

  always_comb begin
    for (int k = 0; k < GroupTracks; k++) begin
      track_t word;
      word = assoc_tracks[k].word;
      word.pv = 1'b0;
      present_seen[k] = assoc_tracks[k].present;
      present_expected[k] = TrackCountWidth'(GroupTracks * int'(assoc_group) + k) < stored;
      word_match[k] = word == read_words[AssocDelay-1][k];
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // one group a cycle from the start, from the event's own buffer
      if (read_expected) begin
        assert (store_read_group == GroupWidth'(read_step) && store_read_buffer == (start ? ctx_buffer : buffer));
      end

      // the groups leave three cycles later in order, then the done
      assert (assoc_valid == out_expected);
      if (assoc_valid) assert (assoc_group == GroupWidth'(out_step));
      assert (assoc_done == (age != AgeMax && out_step == AgeWidth'(Groups)));

      // present below the stored count, every word unchanged but for pv
      if (assoc_valid) begin
        for (int k = 0; k < GroupTracks; k++) begin
          assert (assoc_tracks[k].present == present_expected[k]);
          assert (word_match[k]);
        end
      end
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      read_expected |-> store_read_group == GroupWidth'(read_step) &&
      store_read_buffer == (start ? ctx_buffer : buffer));
  assert property (@(posedge clk) disable iff (!rst_n) assoc_valid == out_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid |-> assoc_group == GroupWidth'(out_step));
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_done == (age != AgeMax && out_step == AgeWidth'(Groups)));
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_valid |-> present_seen == present_expected && &word_match);
`endif

endmodule
