`timescale 1ns / 1ps

module tb_pvf_apb_host
  import tb_replay_pkg::*;
  import tb_pvf_pkg::*;
#(
    parameter int unsigned BINS = 256
) (
    input  logic        pclk,
    input  logic        presetn,
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int WidthShiftLimit = 12 - $clog2(BINS);

  localparam string TopName = "tb_pvf_top";
  localparam logic [11:0] ProbeRegAddr = AddrHist;
  localparam string ProbeRegName = "HIST";
  localparam logic [31:0] ProbeRegReset = HistReset;
  localparam logic [31:0] StrobeData = 32'h0000_0123;

  `include "tb_apb_flow.svh"

  function automatic bit addr_listed(logic [11:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr <= AddrDzCut23) return 1;
    if (addr >= AddrVertexEvent && addr <= AddrVertexSum) return 1;
    return addr == AddrSnapshotSeq || is_counter(addr);
  endfunction

  function automatic bit addr_read_only(logic [11:0] addr);
    if (addr == AddrId || addr == AddrStatus || addr == AddrApplyEvent || addr == AddrSnapshotSeq)
      return 1;
    if (addr >= AddrVertexEvent && addr <= AddrVertexSum) return 1;
    return is_counter(addr);
  endfunction

  function automatic void cover_refusal(bit write, logic [11:0] addr, logic [31:0] data);
    if (!addr_listed(addr)) cover_hit("pslverr_address");
    else if (write && addr_read_only(addr)) cover_hit("pslverr_read_only");
    else if (!write && addr == AddrControl) cover_hit("pslverr_read_control");
    else if (write && addr == AddrWindow && (data[3:0] == 0 || data[3:0] > 8))
      cover_hit("pslverr_window");
    else if (write && addr == AddrHist && data[18:16] > 3'(WidthShiftLimit))
      cover_hit("pslverr_hist");
    else if (write && addr == AddrControl) cover_hit("pslverr_apply");
    else if (write) cover_hit("pslverr_pending");
  endfunction

  function automatic void write_performed(int i);
    if (stim[i].addr == AddrControl && stim[i].data[0]) begin
      cover_hit("apply");
      last_apply_edge = window_last;
      if (last_tlast_edge >= last_event_edge && window_first - last_tlast_edge <= SlotCycles)
        cover_hit("apply_after_last_beat");
    end
    if (stim[i].addr != AddrControl) cover_hit("staged_write");
  endfunction

  // the scoreboard owns the drain test; the vertex of the last event is read after it
  task automatic drain(int i);
    int last;
    logic [31:0] expected[3];
    logic [31:0] data;
    bit err;
    drain_request = i + 1;
    wait (drain_ack == i + 1);
    @(negedge pclk);
    last = last_retired;
    expected = '{default: '0};
    if (last >= 0 && out_exp.exists(last)) begin
      expected[0] = 32'h1_0000 | 32'(out_exp[last].seq);
      expected[1] = {7'd0, out_exp[last].valid, 8'(out_exp[last].peak_bin), 16'(out_exp[last].z0)};
      expected[2] = {8'(out_exp[last].flagged), 1'b0, 23'(out_exp[last].sum)};
    end else if (last >= 0) begin
      fail($sformatf("after stim line %0d: event %0d retired without a record", stim[i].line, last
           ));
      return;
    end
    foreach (expected[r]) begin
      read(AddrVertexEvent + 12'(4 * r), data, err);
      check(!err && data == expected[r], $sformatf(
            "after stim line %0d: %03h reads %08h err %0d, expected %08h",
            stim[i].line,
            AddrVertexEvent + 12'(4 * r),
            data,
            err,
            expected[r]
            ));
    end
    cover_hit(last >= 0 ? "vertex_readback" : "vertex_readback_empty");
  endtask

endmodule
