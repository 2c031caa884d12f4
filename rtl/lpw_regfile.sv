module lpw_regfile
  import lpw_pkg::*;
  import lpw_control_pkg::*;
#(
    parameter type req_t = reg_req_t,
    parameter type rsp_t = reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic reg_valid,
    input  req_t reg_req,
    output rsp_t reg_rsp,

    input logic                event_start,
    input logic [SeqWidth-1:0] event_seq,

    input logic                         stats_valid,
    input logic          [SeqWidth-1:0] stats_seq,
    input region_stats_t [ Regions-1:0] stats,

    output cfg_t cfg_next,

    input  logic [     CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] cdf_table,
    input  logic [     CdfBanks-1:0]                                  cdf_valid,
    input  logic [     CdfBanks-1:0]                                  cdf_in_flight,
    output logic                                                      cdf_write,
    output logic                                                      cdf_write_bank,
    output logic [CdfIndexWidth-1:0]                                  cdf_write_index,
    output logic [  WeightWidth-1:0]                                  cdf_write_data,

    input  logic [CounterSlots-1:0][CountValueWidth-1:0] counter_value,
    output logic                                         counter_clear,
    output logic                                         counter_snapshot
);

  logic reg_write;
  logic [AddrWidth-1:0] reg_addr;
  logic [DataWidth-1:0] reg_wdata;
  logic [StrbWidth-1:0] reg_strb;

  cfg_t staged;
  // only the bank select of the active copy is read here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t active;
  /* verilator lint_on UNUSEDSIGNAL */
  cfg_t stage_value;
  logic stage_write;
  logic apply_pending;
  logic [SeqWidth-1:0] apply_seq;
  logic apply_seen;
  logic [SeqWidth-1:0] stat_seq;
  logic stat_seen;
  region_stats_t [Regions-1:0] stat_hold;

  // decode
  logic aligned;
  logic in_low;
  logic in_region;
  logic in_counter;
  logic in_cdf;
  logic [RegionWidth-1:0] region;
  logic [4:0] region_offset;
  logic [CounterSlotWidth-1:0] counter_slot;
  logic [2**CounterSlotWidth-1:0] counter_present;
  logic [2**CounterSlotWidth-1:0][CountValueWidth-1:0] counter_padded;
  logic cdf_bank;
  logic [CdfIndexWidth-1:0] cdf_index;

  logic sel_id;
  logic sel_control;
  logic sel_status;
  logic sel_apply_event;
  logic sel_stat_event;
  logic sel_global_staged;
  logic sel_window;
  logic sel_region_staged;
  logic sel_region_stat;
  logic sel_counter;
  logic sel_read_only;
  logic sel_known;

  logic refuse;
  logic write_ok;
  logic apply_ok;
  logic [DataWidth-1:0] read_data;

  assign reg_write = reg_req.write;
  assign reg_addr = reg_req.addr;
  assign reg_wdata = reg_req.wdata;
  assign reg_strb = reg_req.strb;

  assign aligned = (reg_addr[1:0] == 2'b00);
  assign in_low = (reg_addr[AddrWidth-1:6] == '0);
  assign in_region = (reg_addr >= AddrRegionBase) &&
      (reg_addr < AddrRegionBase + AddrWidth'(Regions << RegionStrideBits));
  assign region = RegionWidth'((reg_addr - AddrRegionBase) >> RegionStrideBits);
  assign region_offset = reg_addr[RegionStrideBits-1:0];
  assign in_counter = (reg_addr >= AddrCounterBase) &&
      (reg_addr < AddrCounterBase + AddrWidth'(CounterSlots * 4));
  assign counter_slot = CounterSlotWidth'((reg_addr - AddrCounterBase) >> 2);
  assign in_cdf = (reg_addr[AddrWidth-1-:2] == WindowCdf0) ||
      (reg_addr[AddrWidth-1-:2] == WindowCdf1);
  assign cdf_bank = (reg_addr[AddrWidth-1-:2] == WindowCdf1);
  assign cdf_index = reg_addr[2+:CdfIndexWidth];

  assign sel_id = (reg_addr == AddrId);
  assign sel_control = (reg_addr == AddrControl);
  assign sel_status = (reg_addr == AddrStatus);
  assign sel_apply_event = (reg_addr == AddrApplyEvent);
  assign sel_stat_event = (reg_addr == AddrStatEvent);
  assign sel_global_staged = in_low && (reg_addr >= AddrR0Sq) && (reg_addr <= AddrCdfSelect);
  assign sel_window = (reg_addr == AddrWindow);
  assign sel_region_staged = in_region && (region_offset <= OffsetCuts);
  assign sel_region_stat = in_region &&
      ((region_offset == OffsetStatTotal) || (region_offset == OffsetStatMedian));
  // slots padded to a power of two, so no read passes the end
  assign counter_present = (2 ** CounterSlotWidth)'(CounterReadable);
  assign counter_padded = (2 ** CounterSlotWidth * CountValueWidth)'(counter_value);
  assign sel_counter = in_counter && counter_present[counter_slot];
  assign sel_read_only = sel_id || sel_status || sel_apply_event || sel_stat_event ||
      sel_region_stat || sel_counter;
  assign sel_known = sel_read_only || sel_control || sel_global_staged || sel_region_staged ||
      in_cdf;

  // refusal
  always_comb begin
    refuse = 1'b0;
    if (!aligned || !sel_known) begin
      refuse = 1'b1;
    end else if (reg_write) begin
      if (reg_strb != '1) begin
        refuse = 1'b1;
      end else if (sel_read_only) begin
        refuse = 1'b1;
      end else if ((sel_global_staged || sel_region_staged) && apply_pending) begin
        refuse = 1'b1;
      end else if (sel_window && ((reg_wdata[WindowWidth-1:0] == '0) ||
                                  (reg_wdata[WindowWidth-1:0] > WindowWidth'(MaxWindow)))) begin
        refuse = 1'b1;
      end else if (sel_control && reg_wdata[ControlApplyBit] &&
                   (apply_pending || !cdf_valid[staged.cdf_bank])) begin
        refuse = 1'b1;
      end else if (in_cdf && ((cdf_bank == active.cdf_bank) ||
                              (apply_pending && (cdf_bank == staged.cdf_bank)) ||
                              cdf_in_flight[cdf_bank])) begin
        refuse = 1'b1;
      end
    end else if (sel_control) begin
      refuse = 1'b1;
    end
  end

  assign reg_rsp.error = refuse;
  assign write_ok = reg_valid && reg_write && !refuse;
  assign apply_ok = write_ok && sel_control && reg_wdata[ControlApplyBit];
  assign counter_clear = write_ok && sel_control && reg_wdata[ControlClearBit];
  assign counter_snapshot = write_ok && sel_control && reg_wdata[ControlSnapshotBit];

  assign cdf_write = write_ok && in_cdf;
  assign cdf_write_bank = cdf_bank;
  assign cdf_write_index = cdf_index;
  assign cdf_write_data = reg_wdata[WeightWidth-1:0];

  // staged copy with the write's fields
  assign stage_write = write_ok && (sel_global_staged || sel_region_staged);

  always_comb begin
    stage_value = staged;
    if (sel_global_staged) begin
      unique case (reg_addr)
        AddrR0Sq: stage_value.r0_sq = reg_wdata[Dr2Width-1:0];
        AddrRminSq: stage_value.rmin_sq = reg_wdata[Dr2Width-1:0];
        AddrRegions: stage_value.region_last = reg_wdata[RegionWidth-1:0];
        AddrEtaBound01: begin
          stage_value.eta_bound[0] = reg_wdata[AbsEtaWidth-1:0];
          stage_value.eta_bound[1] = reg_wdata[16+:AbsEtaWidth];
        end
        AddrEtaBound2: stage_value.eta_bound[2] = reg_wdata[AbsEtaWidth-1:0];
        AddrWindow: stage_value.window = reg_wdata[WindowWidth-1:0];
        AddrChiScale: stage_value.chi_scale = reg_wdata[15:0];
        AddrCdfSelect: stage_value.cdf_bank = reg_wdata[0];
        default: ;
      endcase
    end else begin
      unique case (region_offset)
        OffsetHist: begin
          stage_value.region[region].offset = reg_wdata[AlphaWidth-1:0];
          stage_value.region[region].width_shift = reg_wdata[16+:ShiftWidth];
        end
        OffsetMinEntries: stage_value.region[region].min_entries = reg_wdata[HistCountWidth-1:0];
        OffsetFallback: begin
          stage_value.region[region].fallback_median = reg_wdata[AlphaWidth-1:0];
          stage_value.region[region].fallback_rms = reg_wdata[31:16];
        end
        OffsetRmsFloor: stage_value.region[region].rms_floor = reg_wdata[15:0];
        OffsetCuts: begin
          stage_value.region[region].weight_cut = reg_wdata[WeightWidth-1:0];
          stage_value.region[region].pt_cut = reg_wdata[16+:PtWidth];
        end
        default: ;
      endcase
    end
  end

  // staged and active copies, applied at the next first beat
  lpw_staged_config #(
      .cfg_t(cfg_t),
      .DEFAULT(CfgDefault),
      .SEQ_WIDTH(SeqWidth)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .stage_write(stage_write),
      .stage_value(stage_value),
      .apply_request(apply_ok),
      .event_start(event_start),
      .event_seq(event_seq),
      .staged(staged),
      .active(active),
      .apply_pending(apply_pending),
      .apply_seq(apply_seq),
      .apply_seen(apply_seen),
      .cfg_next(cfg_next)
  );

  // statistics readback
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_seq  <= '0;
      stat_seen <= 1'b0;
      stat_hold <= '0;
    end else if (stats_valid) begin
      stat_seq  <= stats_seq;
      stat_seen <= 1'b1;
      stat_hold <= stats;
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = IdValue;
    end else if (sel_status) begin
      read_data[StatusPendingBit] = apply_pending;
      read_data[StatusActiveBankBit] = active.cdf_bank;
      read_data[StatusValidBit+:CdfBanks] = cdf_valid;
      read_data[StatusInFlightBit+:CdfBanks] = cdf_in_flight;
    end else if (sel_apply_event) begin
      read_data[SeqWidth-1:0] = apply_seq;
      read_data[EventSeenBit] = apply_seen;
    end else if (sel_stat_event) begin
      read_data[SeqWidth-1:0] = stat_seq;
      read_data[EventSeenBit] = stat_seen;
    end else if (sel_global_staged) begin
      unique case (reg_addr)
        AddrR0Sq: read_data[Dr2Width-1:0] = staged.r0_sq;
        AddrRminSq: read_data[Dr2Width-1:0] = staged.rmin_sq;
        AddrRegions: read_data[RegionWidth-1:0] = staged.region_last;
        AddrEtaBound01: begin
          read_data[AbsEtaWidth-1:0] = staged.eta_bound[0];
          read_data[16+:AbsEtaWidth] = staged.eta_bound[1];
        end
        AddrEtaBound2: read_data[AbsEtaWidth-1:0] = staged.eta_bound[2];
        AddrWindow: read_data[WindowWidth-1:0] = staged.window;
        AddrChiScale: read_data[15:0] = staged.chi_scale;
        AddrCdfSelect: read_data[0] = staged.cdf_bank;
        default: ;
      endcase
    end else if (in_region) begin
      unique case (region_offset)
        OffsetHist: begin
          read_data[AlphaWidth-1:0] = staged.region[region].offset;
          read_data[16+:ShiftWidth] = staged.region[region].width_shift;
        end
        OffsetMinEntries: read_data[HistCountWidth-1:0] = staged.region[region].min_entries;
        OffsetFallback: begin
          read_data[AlphaWidth-1:0] = staged.region[region].fallback_median;
          read_data[31:16] = staged.region[region].fallback_rms;
        end
        OffsetRmsFloor: read_data[15:0] = staged.region[region].rms_floor;
        OffsetCuts: begin
          read_data[WeightWidth-1:0] = staged.region[region].weight_cut;
          read_data[16+:PtWidth] = staged.region[region].pt_cut;
        end
        OffsetStatTotal: begin
          read_data[HistCountWidth-1:0] = stat_hold[region].total;
          read_data[16] = stat_hold[region].fallback;
          read_data[17] = stat_hold[region].floored;
        end
        OffsetStatMedian: read_data = DataWidth'(signed'(stat_hold[region].median));
        default: ;
      endcase
    end else if (sel_counter) begin
      read_data = counter_padded[counter_slot];
    end else if (in_cdf) begin
      read_data[WeightWidth-1:0] = cdf_table[cdf_bank][cdf_index];
    end
  end

  assign reg_rsp.rdata = read_data;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_pending |-> cdf_valid[staged.cdf_bank]);
  assert property (@(posedge clk) disable iff (!rst_n) cdf_write |=> !reg_valid);
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> !$isunknown(reg_rsp.error));
`endif

endmodule
