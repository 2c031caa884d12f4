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

    input logic retire_valid,
    // only the claim's outcome is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] occupancy,
    input logic write_valid
);

  localparam int unsigned RetireDelay = TimeRetire - 1 - TimeClaim;
  localparam int unsigned AgeWidth = 8;

  logic taken;
  logic release_event;
  logic [1:0] kept_count;
  logic [1:0] out_count;
  logic [1:0] held;
  logic keep;
  logic dropping;
  logic last_drop;
  logic claim_kept;
  logic [AgeWidth-1:0] claim_age;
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
      claim_kept <= 1'b0;
      claim_age <= '1;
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
      if (claim_valid) begin
        claim_kept <= keep;
        claim_age  <= AgeWidth'(1);
      end else if (claim_age != '1) begin
        claim_age <= claim_age + 1'b1;
      end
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
      if (write_valid) assert (!last_drop);

      // one retire record a claim, at its fixed time, with the claim's outcome
      assert (retire_valid == (claim_age == AgeWidth'(RetireDelay)));
      if (retire_valid) begin
        assert (retire.event_out == claim_kept && retire.event_dropped == !claim_kept);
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
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !last_drop);
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid == (claim_age == AgeWidth'(RetireDelay)));
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> retire.event_out == claim_kept && retire.event_dropped == !claim_kept);
`endif

endmodule
