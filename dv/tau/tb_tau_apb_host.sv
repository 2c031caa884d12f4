`timescale 1ns / 1ps

module tb_tau_apb_host
  import tb_replay_pkg::*;
  import tb_tau_pkg::*;
(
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

  localparam string TopName = "tb_tau_top";
  localparam logic [11:0] ProbeRegAddr = AddrTauOuter;
  localparam string ProbeRegName = "TAU_OUTER";
  localparam logic [31:0] ProbeRegReset = 32'(TauOuterReset);
  localparam logic [31:0] StrobeData = 32'h0000_0123;

  `include "tb_apb_flow.svh"

  function automatic bit addr_listed(logic [11:0] addr);
    if (addr[1:0] != 0) return 0;
    if (addr <= AddrTauFraction) return 1;
    if (addr >= AddrTargetFirst && addr <= AddrTargetLast) return 1;
    return addr == AddrSnapshotSeq || is_counter(addr);
  endfunction

  function automatic bit addr_read_only(logic [11:0] addr);
    if (addr == AddrId || addr == AddrStatus || addr == AddrApplyEvent || addr == AddrSnapshotSeq)
      return 1;
    return is_counter(addr);
  endfunction

  function automatic void cover_refusal(bit write, logic [11:0] addr, logic [31:0] data);
    if (!addr_listed(addr)) cover_hit("pslverr_address");
    else if (write && addr_read_only(addr)) cover_hit("pslverr_read_only");
    else if (!write && addr == AddrControl) cover_hit("pslverr_read_control");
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

  // the scoreboard owns the drain test, and the block has no per-event register to read after it
  task automatic drain(int i);
    drain_request = i + 1;
    wait (drain_ack == i + 1);
    @(negedge pclk);
  endtask

endmodule
