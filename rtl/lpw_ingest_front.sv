module lpw_ingest_front #(
    parameter type cfg_t = logic,
    parameter int unsigned SLOT_CYCLES = 86,
    parameter int unsigned CLOSE_CYCLE = 85,
    parameter int unsigned SWAP_DELAY = 4,
    parameter int unsigned SEQ_WIDTH = 16,
    parameter int unsigned AGE_WIDTH = 7,
    parameter int unsigned BEAT_WIDTH = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [BEAT_WIDTH-1:0] s_axis_tdata,
    input  logic                  s_axis_tlast,

    input cfg_t cfg_next,

    output logic                 accept,
    output logic                 first_beat,
    output logic                 discard,
    output logic                 close_at_limit,
    output logic [AGE_WIDTH-1:0] slot_age,
    output logic [SEQ_WIDTH-1:0] event_seq,

    output logic                  in_open,
    output logic                  in_first,
    output logic                  in_discard,
    output logic                  in_buffer,
    output logic [BEAT_WIDTH-1:0] in_data,
    output cfg_t [           1:0] buffer_cfg,

    output logic                 swap_load,
    output logic                 swap_buffer,
    output cfg_t                 swap_cfg,
    output logic [SEQ_WIDTH-1:0] swap_seq
);

  localparam int unsigned Buffers = 2;

  logic fill_buffer;

  // configuration and number of each buffer's event
  cfg_t [Buffers-1:0] meta_cfg;
  logic [Buffers-1:0][SEQ_WIDTH-1:0] meta_seq;

  // swap timing
  logic [SWAP_DELAY-2:0] swap_pipe;
  logic [SWAP_DELAY-2:0] buffer_pipe;

  lpw_event_framer #(
      .SLOT_CYCLES(SLOT_CYCLES),
      .CLOSE_CYCLE(CLOSE_CYCLE),
      .SEQ_WIDTH  (SEQ_WIDTH),
      .AGE_WIDTH  (AGE_WIDTH)
  ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .accept(accept),
      .first_beat(first_beat),
      .discard(discard),
      .close_at_limit(close_at_limit),
      .slot_age(slot_age),
      .event_seq(event_seq),
      .fill_buffer(fill_buffer)
  );

  // configuration snapshot at the first beat
  always_ff @(posedge clk) begin
    if (first_beat) begin
      meta_cfg[!fill_buffer] <= cfg_next;
      meta_seq[!fill_buffer] <= event_seq;
    end
  end

  assign buffer_cfg = meta_cfg;

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open <= 1'b0;
      in_first <= 1'b0;
      in_discard <= 1'b0;
      in_buffer <= 1'b0;
    end else begin
      in_open <= accept && !discard;
      in_first <= first_beat;
      in_discard <= accept && discard;
      in_buffer <= first_beat ? !fill_buffer : fill_buffer;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data <= s_axis_tdata;
    end
  end

  // The swap is counted from the slot's close cycle, so it comes at the same cycle of every
  // event. The buffer is delayed beside it because the next event may already fill the other.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pipe   <= '0;
      buffer_pipe <= '0;
    end else begin
      swap_pipe   <= {swap_pipe[SWAP_DELAY-3:0], slot_age == AGE_WIDTH'(CLOSE_CYCLE)};
      buffer_pipe <= {buffer_pipe[SWAP_DELAY-3:0], fill_buffer};
    end
  end

  assign swap_load = swap_pipe[SWAP_DELAY-2];
  assign swap_buffer = buffer_pipe[SWAP_DELAY-2];
  assign swap_cfg = meta_cfg[swap_buffer];
  assign swap_seq = meta_seq[swap_buffer];

`ifndef SYNTHESIS
  localparam int unsigned LoadCycle = CLOSE_CYCLE + SWAP_DELAY - 1;

  initial begin
    assert (SWAP_DELAY >= 3 && LoadCycle < SLOT_CYCLES + CLOSE_CYCLE)
    else $fatal(1, "lpw_ingest_front: SWAP_DELAY must be at least 3 and end before the next close");
  end

  // input register
  assert property (@(posedge clk) disable iff (!rst_n) !(in_open && in_discard));
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> in_open);

  // one swap for every event, never from the buffer that the input register fills
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> ##(LoadCycle-1) swap_load);
  assert property (@(posedge clk) disable iff (!rst_n) swap_load |=> !swap_load [* SLOT_CYCLES - 1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_load && in_open |-> in_buffer != swap_buffer);
`endif

endmodule
