module lpw_egress_props
  import lpw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic claim_valid,

    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [ BeatWidth-1:0] m_axis_tdata,
    input logic                  m_axis_tlast,
    input logic [TuserWidth-1:0] m_axis_tuser,

    input egress_count_t count,
    input logic [1:0] occupancy,
    input logic write_valid
);

  logic taken;
  logic release_event;
  logic [1:0] kept_count;
  logic [1:0] out_count;
  logic [1:0] held;
  logic keep;
  logic dropping;
  logic last_drop;
  logic last_kept;
  logic last_dropped;
  logic hold;
  logic [BeatWidth-1:0] hold_data;
  logic hold_last;
  logic [TuserWidth-1:0] hold_user;

  assign taken = m_axis_tvalid && m_axis_tready;
  assign release_event = taken && m_axis_tlast;
  assign held = kept_count - out_count;
  assign keep = (held < 2'd2) || release_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= '0;
      out_count <= '0;
      dropping <= 1'b1;
      last_drop <= 1'b1;
      last_kept <= 1'b0;
      last_dropped <= 1'b0;
      hold <= 1'b0;
    end else begin
      if (claim_valid && keep) begin
        kept_count <= kept_count + 1'b1;
      end
      if (release_event) begin
        out_count <= out_count + 1'b1;
      end
      if (claim_valid) begin
        dropping <= !keep;
      end
      last_drop <= claim_valid ? !keep : dropping;
      last_kept <= claim_valid && keep;
      last_dropped <= claim_valid && !keep;
      hold <= m_axis_tvalid && !m_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    hold_data <= m_axis_tdata;
    hold_last <= m_axis_tlast;
    hold_user <= m_axis_tuser;
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // AXI hold until taken
      if (hold) begin
        assert (m_axis_tvalid && m_axis_tdata == hold_data && m_axis_tlast == hold_last &&
                m_axis_tuser == hold_user);
      end

      // two slots at most, none shown without a claim
      assert (held <= 2'd2);
      assert (occupancy == held);
      if (m_axis_tvalid) assert (held != 2'd0);

      // a claim with both slots held drops the event and writes nothing
      assert (count.event_out == last_kept);
      assert (count.event_dropped == last_dropped);
      if (write_valid) assert (!last_drop);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tlast) && $stable(m_axis_tuser));
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == held);
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> held != 2'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid |=> count.event_out == $past(keep) && count.event_dropped == !$past(keep));
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !last_drop);
`endif

endmodule
