`timescale 1ns / 1ps

module tb_apb_host
  import tb_replay_pkg::*;
  import tb_pkg::*;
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

  localparam string TopName = "tb_top";
  localparam logic [11:0] ProbeRegAddr = AddrR0Sq;
  localparam string ProbeRegName = "R0_SQ";
  localparam logic [31:0] ProbeRegReset = R0SqReset;
  localparam logic [31:0] StrobeData = 32'h0001_FFFF;

  `include "tb_apb_flow.svh"

  realtime core_reset_fall;
  realtime setup_edge;

  always @(negedge rst_n) core_reset_fall = $realtime;

  // Every access that a core reset meets, from the start of its setup phase to the edge that
  // samples its completing pready, must be refused, wherever in the access the reset falls.
  always @(posedge pclk) begin
    if (busy && psel && !penable) setup_edge = $realtime;
    if (busy && presetn && psel && penable && pready === 1'b1 && (core_reset_hit || !rst_n)) begin
      string met;
      met = "in reset from before its setup phase";
      if (core_reset_fall >= apb_setup_time) begin
        met = $sformatf("%0.3f ns into it", core_reset_fall - apb_setup_time);
        if (core_reset_fall < setup_edge) cover_hit("core_reset_in_setup_phase");
        else cover_hit("core_reset_in_access_phase");
      end
      check(pslverr === 1'b1, $sformatf(
            "%s %03h completes OKAY %0.3f ns after a core reset that asserted %s",
            pwrite ? "write" : "read",
            paddr,
            $realtime - core_reset_fall,
            met
            ));
    end
  end

  function automatic bit addr_listed(logic [11:0] addr);
    int offset;
    if (addr[1:0] != 0) return 0;
    if (addr <= 12'h030) return 1;
    if (addr >= 12'h040 && addr < 12'h0C0) begin
      offset = (addr - 12'h040) % 32;
      return offset <= 12'h18;
    end
    if (addr == AddrSnapshotSeq) return 1;
    if (addr >= 12'h100 && addr <= 12'h158) return is_counter(addr);
    return addr >= 12'h400 && addr < 12'hC00;
  endfunction

  function automatic bit addr_read_only(logic [11:0] addr);
    int offset;
    if (addr == AddrId || addr == AddrStatus || addr == AddrApplyEvent || addr == AddrStatEvent ||
        addr == AddrSnapshotSeq)
      return 1;
    if (addr >= 12'h040 && addr < 12'h0C0) begin
      offset = (addr - 12'h040) % 32;
      return offset == 12'h14 || offset == 12'h18;
    end
    return is_counter(addr);
  endfunction

  function automatic void cover_refusal(bit write, logic [11:0] addr, logic [31:0] data);
    if (!addr_listed(addr)) cover_hit("pslverr_address");
    else if (write && addr_read_only(addr)) cover_hit("pslverr_read_only");
    else if (!write && addr == AddrControl) cover_hit("pslverr_read_control");
    else if (write && addr == AddrWindow && (data[6:0] == 0 || data[6:0] > 64))
      cover_hit("pslverr_window");
    else if (write && addr == AddrControl) cover_hit("pslverr_apply");
    else if (write && addr >= AddrCdf0) cover_hit("pslverr_table");
    else if (write) cover_hit("pslverr_pending");
  endfunction

  function automatic void write_performed(int i);
    if (stim[i].addr == AddrControl && stim[i].data[0]) cover_hit("apply");
    if (stim[i].addr == AddrCdfSelect) cover_hit("cdf_select_write");
    if (stim[i].addr >= AddrCdf0) cover_hit("table_write");
  endfunction

  // the scoreboard owns the drain test; statistics of the last event are read after it
  task automatic drain(int i);
    int seq;
    int epoch;
    int k;
    logic [31:0] data;
    bit err;
    drain_request = i + 1;
    wait (drain_ack == i + 1);
    @(negedge pclk);
    seq   = -1;
    epoch = stim[i].epoch;
    for (int j = i - 1; j >= 0 && stim[j].epoch == epoch; j--) begin
      if (stim[j].kind == RecEvent) begin
        seq = stim[j].seq;
        break;
      end
    end
    if (seq < 0) return;
    read(AddrStatEvent, data, err);
    check(!err && data == (32'h1_0000 | 32'(seq)), $sformatf(
          "after stim line %0d: STAT_EVENT reads %08h err %0d, expected %05h",
          stim[i].line,
          data,
          err,
          32'h1_0000 | 32'(seq)
          ));
    k = key(epoch, seq);
    if (!stat_first.exists(k)) return;
    for (int s = stat_first[k]; s < stat_first[k] + stat_count[k]; s++) begin
      logic [11:0] base;
      logic [31:0] total;
      base = AddrRegionBase + 12'(stat_exp[s].region) * AddrRegionStride;
      total = 32'(stat_exp[s].total) | (32'(stat_exp[s].fallback) << 16) |
          (32'(stat_exp[s].floored) << 17);
      read(base + 12'h14, data, err);
      check(!err && data == total, $sformatf(
            "event %0d region %0d: STAT_TOTAL reads %08h, expected %08h",
            seq,
            stat_exp[s].region,
            data,
            total
            ));
      read(base + 12'h18, data, err);
      check(!err && data == 32'(stat_exp[s].median), $sformatf(
            "event %0d region %0d: STAT_MEDIAN reads %08h, expected %08h",
            seq,
            stat_exp[s].region,
            data,
            32'(stat_exp[s].median)
            ));
      cover_hit("stat_readback");
    end
  endtask

endmodule
