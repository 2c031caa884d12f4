`timescale 1ns / 1ps

// the primary-vertex finder, the jet finder and the tau and isolation engine have the same
// ports, with widths from their own packages
`ifdef TB_GLS_PVF
`define TB_GLS_DUT lpw_pvf_top
`define TB_GLS_PKG lpw_pvf_pkg
`elsif TB_GLS_JET
`define TB_GLS_DUT lpw_jet_top
`define TB_GLS_PKG lpw_jet_pkg
`elsif TB_GLS_TAU
`define TB_GLS_DUT lpw_tau_top
`define TB_GLS_PKG lpw_tau_pkg
`else
`define TB_GLS_DUT lpw_top
`define TB_GLS_PKG lpw_pkg
`endif

module tb_gls_reset;

  import `TB_GLS_PKG::*;

  localparam realtime ClkHalf = 0.8695;
  localparam realtime PclkHalf = 1.15;
  localparam int UnknownResetCycles = 4;
  localparam int SettleCycles = 4;
  localparam int ResetCycles = 24;
  localparam int ReleaseGapCycles = 5;
  localparam int RunCycles = 400;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'bx;
  logic presetn = 1'bx;

  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [BeatWidth-1:0] s_axis_tdata = 'x;
  logic s_axis_tlast = 1'bx;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [TuserWidth-1:0] m_axis_tuser;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'bx;
  logic [11:0] paddr = 'x;
  logic [31:0] pwdata = 'x;
  logic [3:0] pstrb = 'x;
  logic [2:0] pprot = 'x;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  int checks_passed = 0;
  int checks_failed = 0;
  int unknown_count[string];
  bit core_checked = 1'b0;
  bit apb_checked = 1'b0;

  always #(ClkHalf) clk = ~clk;

  // the second clock starts out of phase with the first
  initial begin
    #0.37;
    forever #(PclkHalf) pclk = ~pclk;
  end

  `TB_GLS_DUT dut (
      .clk(clk),
      .rst_n(rst_n),
      .pclk(pclk),
      .presetn(presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  task automatic check_known(string name, logic value);
    if ($isunknown(value)) begin
      checks_failed++;
      if (!unknown_count.exists(name)) begin
        unknown_count[name] = 0;
        $display("%0t tb_gls_reset: %s is %b", $time, name, value);
      end
      unknown_count[name]++;
    end else begin
      checks_passed++;
    end
  endtask

  // outputs sampled ahead of each rising edge of their own clock
  always @(negedge clk) begin
    if (core_checked) begin
      check_known("s_axis_tready", s_axis_tready);
      check_known("m_axis_tvalid", m_axis_tvalid);
      check_known("m_axis_tlast", m_axis_tlast);
    end
  end

  always @(negedge pclk) begin
    if (apb_checked) begin
      check_known("pready", pready);
      check_known("pslverr", pslverr);
    end
  end

  initial begin
    repeat (UnknownResetCycles) @(posedge clk);
    rst_n   = 1'b0;
    presetn = 1'b0;

    // known from a few cycles into reset until the end
    repeat (SettleCycles) @(posedge clk);
    core_checked = 1'b1;
    apb_checked  = 1'b1;
    repeat (ResetCycles - SettleCycles) @(posedge clk);

    @(negedge pclk);
    presetn = 1'b1;
    repeat (ReleaseGapCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);

    foreach (unknown_count[name]) begin
      $display("tb_gls_reset: %s unknown in %0d samples", name, unknown_count[name]);
    end
    $display("tb_gls_reset: %0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "tb_gls_reset: control outputs unknown after reset");
    $finish;
  end

endmodule
