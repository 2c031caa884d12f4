module lpw_pvf_store
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                                           write_buffer,
    input logic   [WordsPerBeat-1:0]                      write,
    input logic   [WordsPerBeat-1:0][TrackIndexWidth-1:0] write_slot,
    input track_t [WordsPerBeat-1:0]                      write_word,

    input  logic                         read_buffer,
    input  logic   [TrackIndexWidth-4:0] read_group,
    output track_t [    GroupTracks-1:0] read_tracks
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned Groups = TRACKS / GroupTracks;

  track_t [Buffers-1:0][TRACKS-1:0] slots;
  logic   [Buffers-1:0][TRACKS-1:0] slot_write;
  logic   [Buffers-1:0][TRACKS-1:0] slot_select;

  // write decode
  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      for (int i = 0; i < TRACKS; i++) begin
        slot_write[b][i]  = 1'b0;
        slot_select[b][i] = 1'b0;
        if (write_buffer == 1'(b)) begin
          if (write[0] && write_slot[0] == TrackIndexWidth'(i)) begin
            slot_write[b][i] = 1'b1;
          end else if (write[1] && write_slot[1] == TrackIndexWidth'(i)) begin
            slot_write[b][i]  = 1'b1;
            slot_select[b][i] = 1'b1;
          end
        end
      end
    end
  end

  // one enable a slot, so that the store stays in flops
  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    for (genvar i = 0; i < TRACKS; i++) begin : g_slot
      always_ff @(posedge clk) begin
        if (slot_write[b][i]) begin
          slots[b][i] <= write_word[slot_select[b][i]];
        end
      end
    end
  end

  // eight slots a cycle
  always_comb begin
    read_tracks = '0;
    for (int g = 0; g < Groups; g++) begin
      if (read_group == (TrackIndexWidth - 3)'(g)) begin
        read_tracks = slots[read_buffer][g*GroupTracks+:GroupTracks];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (TRACKS >= 16 && TRACKS <= MaxTracks && TRACKS % GroupTracks == 0)
    else
      $fatal(
          1,
          "lpw_pvf_store: TRACKS must be a multiple of %0d from 16 to %0d",
          GroupTracks,
          MaxTracks
      );
  end

  // both words of a beat never name one slot, and no slot lies past the store
  assert property (@(posedge clk) disable iff (!rst_n)
      write[0] && write[1] |-> write_slot[0] != write_slot[1]);
  for (genvar w = 0; w < WordsPerBeat; w++) begin : g_slot_check
    assert property (@(posedge clk) disable iff (!rst_n) write[w] |-> int'(write_slot[w]) < TRACKS);
  end
`endif

endmodule
