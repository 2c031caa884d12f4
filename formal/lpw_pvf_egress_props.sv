module lpw_pvf_egress_props
  import lpw_pvf_pkg::*;
#(
    parameter int unsigned TRACKS = 128,
    // the proof can check the order and the progress properties in separate runs
    parameter bit ORDER = 1'b1,
    parameter bit PROGRESS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic     claim,
    input pvf_ctx_t ctx,
    input vertex_t  vertex,

    input logic                       assoc_done,
    input logic [TrackCountWidth-1:0] flagged,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser,

    input logic [1:0] occupancy
);

  localparam int unsigned BeatIndexWidth = TrackCountWidth;
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned MaxBeats = 1 + TRACKS / WordsPerBeat;
  localparam int unsigned FirstLatency = TimeFirstOut - TimeClaim;
  // cycles before the read opens, then the older event and this one beat by beat
  localparam int unsigned ReadyBound = FirstLatency - 1 + 2 * MaxBeats;

  // kept events as the spec counts them, two at most
  logic taken;
  logic release_event;
  logic [1:0] kept_count;
  logic [1:0] out_count;
  logic [1:0] held;
  logic keep;
  logic last_kept;
  logic [BeatIndexWidth-1:0] out_beat;

  // per buffer entry, written at the claim that keeps the event
  logic [1:0][TuserWidth-1:0] entry_user;
  vertex_t [1:0] entry_vertex;
  logic [1:0][TrackCountWidth-1:0] entry_filled;
  logic [1:0][TrackCountWidth-1:0] entry_flagged;
  logic [1:0][TrackCountWidth-1:0] entry_stored;
  logic [1:0][AgeWidth-1:0] entry_age;
  logic [1:0][AgeWidth-1:0] entry_ready;

  // beat shown and not taken in the previous cycle
  logic hold;
  logic [BeatWidth-1:0] hold_data;
  logic hold_last;
  logic [TuserWidth-1:0] hold_user;

  // head event, the oldest one held
  logic head;
  logic [BeatIndexWidth-1:0] head_last;
  logic [TuserWidth-1:0] head_user;
  logic [BeatWidth-1:0] head_vertex_beat;
  logic head_pad;

  assign taken = m_axis_tvalid && m_axis_tready;
  assign release_event = taken && m_axis_tlast;
  assign held = kept_count - out_count;
  assign keep = (held < 2'd2) || release_event;
  assign head = out_count[0];
  assign head_last = BeatIndexWidth'((entry_stored[head] + 1'b1) >> 1);
  assign head_pad = entry_stored[head][0] || entry_stored[head] == '0;

  always_comb begin
    head_user = entry_user[head];
    head_user[TuserVertexBit] = out_beat == '0;

    // vertex beat as the interface spec lays it out
    head_vertex_beat = '0;
    head_vertex_beat[31:16] = entry_vertex[head].z0;
    head_vertex_beat[39:32] = entry_vertex[head].peak_bin;
    head_vertex_beat[40] = entry_vertex[head].valid;
    head_vertex_beat[64+38:64+16] = entry_vertex[head].sum;
    head_vertex_beat[64+47:64+40] = entry_filled[head];
    head_vertex_beat[64+55:64+48] = entry_flagged[head];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= '0;
      out_count <= '0;
      out_beat <= '0;
      last_kept <= 1'b0;
      entry_age <= '0;
      entry_ready <= '0;
      hold <= 1'b0;
    end else begin
      hold <= m_axis_tvalid && !m_axis_tready;
      if (claim) begin
        last_kept <= keep;
      end
      if (claim && keep) begin
        kept_count <= kept_count + 1'b1;
      end
      if (release_event) begin
        out_count <= out_count + 1'b1;
        out_beat  <= '0;
      end else if (taken) begin
        out_beat <= out_beat + 1'b1;
      end

      for (int e = 0; e < 2; e++) begin
        if (claim && keep && kept_count[0] == 1'(e)) begin
          entry_age[e]   <= AgeWidth'(1);
          entry_ready[e] <= '0;
        end else begin
          // both counts stop at their bound, which keeps the proof's state small
          if (entry_age[e] < AgeWidth'(FirstLatency)) begin
            entry_age[e] <= entry_age[e] + 1'b1;
          end
          if (m_axis_tready && entry_ready[e] < AgeWidth'(ReadyBound)) begin
            entry_ready[e] <= entry_ready[e] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hold_data <= m_axis_tdata;
    hold_last <= m_axis_tlast;
    hold_user <= m_axis_tuser;
    if (claim && keep) begin
      entry_user[kept_count[0]]   <= TuserWidth'({ctx.overlong, ctx.truncated, ctx.seq});
      entry_vertex[kept_count[0]] <= vertex;
      entry_filled[kept_count[0]] <= ctx.count.filled;
      entry_stored[kept_count[0]] <= ctx.stored;
    end
    if (assoc_done && last_kept) begin
      entry_flagged[!kept_count[0]] <= flagged;
    end
  end

  // live entries
  logic [1:0] live;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      live[e] = (held == 2'd2) || (held == 2'd1 && head == 1'(e));
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // tvalid and the beat held until taken
      if (hold) begin
        assert (m_axis_tvalid && m_axis_tdata == hold_data && m_axis_tlast == hold_last &&
                m_axis_tuser == hold_user);
      end

      // two events held at most, the buffer count agrees, no beat without a kept event
      assert (held <= 2'd2);
      assert (occupancy == held);
      if (m_axis_tvalid) assert (held != 2'd0);

      // events in claim order, vertex beat first, tlast on the last beat only
      if (ORDER && m_axis_tvalid) begin
        assert (m_axis_tuser == head_user);
        assert (m_axis_tlast == (out_beat == head_last));
        assert (out_beat <= head_last);
      end
      if (ORDER && m_axis_tvalid && out_beat == '0) assert (m_axis_tdata == head_vertex_beat);
      if (ORDER && m_axis_tvalid && out_beat != '0 && out_beat == head_last && head_pad) begin
        assert (m_axis_tdata[BeatWidth-1:WordWidth] == '0);
      end

      // vertex beat never before the fixed cycle, and at it once the older events have left
      if (PROGRESS && m_axis_tvalid && out_beat == '0) begin
        assert (entry_age[head] >= AgeWidth'(FirstLatency));
      end
      if (PROGRESS && held != 2'd0 && out_beat == '0 &&
          entry_age[head] >= AgeWidth'(FirstLatency)) begin
        assert (m_axis_tvalid);
      end

      // every kept event leaves within the bound of ready cycles
      for (int e = 0; e < 2; e++) begin
        if (PROGRESS && live[e]) assert (entry_ready[e] < AgeWidth'(ReadyBound));
      end
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == held);
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> held != 2'd0);

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser == head_user);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (out_beat == head_last) && out_beat <= head_last);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_beat == '0 |-> m_axis_tdata == head_vertex_beat);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_beat != '0 && out_beat == head_last && head_pad |->
      m_axis_tdata[BeatWidth-1:WordWidth] == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_beat == '0 |-> entry_age[head] >= AgeWidth'(FirstLatency));
  assert property (@(posedge clk) disable iff (!rst_n)
      held != 2'd0 && out_beat == '0 && entry_age[head] >= AgeWidth'(FirstLatency) |->
      m_axis_tvalid);

  for (genvar e = 0; e < 2; e++) begin : g_ready
    assert property (@(posedge clk) disable iff (!rst_n)
        live[e] |-> entry_ready[e] < AgeWidth'(ReadyBound));
  end
`endif

endmodule
