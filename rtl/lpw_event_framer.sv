module lpw_event_framer #(
    parameter int unsigned SLOT_CYCLES = 86,
    parameter int unsigned CLOSE_CYCLE = 85,
    parameter int unsigned SEQ_WIDTH   = 16,
    parameter int unsigned AGE_WIDTH   = 7
) (
    input logic clk,
    input logic rst_n,

    input  logic s_axis_tvalid,
    output logic s_axis_tready,
    input  logic s_axis_tlast,

    output logic                 accept,
    output logic                 first_beat,
    output logic                 discard,
    output logic                 close_at_limit,
    output logic [AGE_WIDTH-1:0] slot_age,
    output logic [SEQ_WIDTH-1:0] event_seq,
    output logic                 fill_buffer
);

  localparam logic [AGE_WIDTH-1:0] AgeMax = '1;

  typedef enum logic [1:0] {
    StateIdle,
    StateOpen,
    StateDiscard
  } state_e;

  state_e                 state;
  logic                   running;
  logic   [SEQ_WIDTH-1:0] seq_ahead;

  // accept and pacing
  assign s_axis_tready = running && ((state != StateIdle) || (slot_age >= AGE_WIDTH'(SLOT_CYCLES)));
  assign accept = s_axis_tvalid && s_axis_tready;
  assign first_beat = accept && (state == StateIdle);
  assign discard = state == StateDiscard;
  assign close_at_limit = (state == StateOpen) && (slot_age == AGE_WIDTH'(CLOSE_CYCLE)) &&
      !(accept && s_axis_tlast);

  // slot, buffer and state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      state <= StateIdle;
      slot_age <= AgeMax;
      fill_buffer <= 1'b1;
    end else begin
      running <= 1'b1;

      if (first_beat) begin
        slot_age <= AGE_WIDTH'(1);
        fill_buffer <= !fill_buffer;
      end else if (slot_age != AgeMax) begin
        slot_age <= slot_age + 1'b1;
      end

      case (state)
        StateIdle: begin
          if (first_beat) begin
            state <= s_axis_tlast ? StateIdle : StateOpen;
          end
        end
        StateOpen: begin
          if (accept && s_axis_tlast) begin
            state <= StateIdle;
          end else if (close_at_limit) begin
            state <= StateDiscard;
          end
        end
        StateDiscard: begin
          if (accept && s_axis_tlast) begin
            state <= StateIdle;
          end
        end
        default: state <= StateIdle;
      endcase
    end
  end

  // The increment is registered a cycle ahead so that the input handshake only selects it and
  // never drives the carry chain. First beats are SLOT_CYCLES apart, so the one cycle in which
  // seq_ahead lags is never used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_seq <= '0;
      seq_ahead <= SEQ_WIDTH'(1);
    end else begin
      seq_ahead <= event_seq + 1'b1;
      if (first_beat) begin
        event_seq <= seq_ahead;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CLOSE_CYCLE < SLOT_CYCLES && 2 ** AGE_WIDTH > SLOT_CYCLES)
    else $fatal(1, "lpw_event_framer: slot age cannot reach SLOT_CYCLES past CLOSE_CYCLE");
  end

  // stream handshake and pacing
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> running);
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tready && state == StateIdle |-> slot_age >= AGE_WIDTH'(SLOT_CYCLES));
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat |-> state == StateIdle && s_axis_tready && s_axis_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat |=> !first_beat [* SLOT_CYCLES - 1]);
  assert property (@(posedge clk) disable iff (!rst_n) close_at_limit |=> state == StateDiscard);
  assert property (@(posedge clk) disable iff (!rst_n) first_beat |-> seq_ahead == event_seq + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateDiscard |-> !first_beat && slot_age > AGE_WIDTH'(CLOSE_CYCLE));
`endif

endmodule
