module lpw_pvf_regfile
  import lpw_pvf_pkg::*;
  import lpw_pvf_control_pkg::*;
#(
    parameter int unsigned BINS = MaxBins,
    parameter type req_t = pvf_reg_req_t,
    parameter type rsp_t = pvf_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic reg_valid,
    input  req_t reg_req,
    output rsp_t reg_rsp,

    input logic                event_start,
    input logic [SeqWidth-1:0] event_seq,

    input logic           retire_valid,
    input vertex_status_t vertex_status,

    output pvf_cfg_t cfg_next,

    input  logic [CounterSlots-1:0][CountValueWidth-1:0] counter_value,
    output logic                                         counter_clear,
    output logic                                         counter_snapshot
);

  // widest bins whose histogram still covers every z0
  localparam int unsigned MaxWidthShift = Z0Width - $clog2(BINS);

  logic reg_write;
  logic [AddrWidth-1:0] reg_addr;
  logic [DataWidth-1:0] reg_wdata;
  logic [StrbWidth-1:0] reg_strb;

  pvf_cfg_t staged;
  // the active copy is read here only by the range checks
  /* verilator lint_off UNUSEDSIGNAL */
  pvf_cfg_t active;
  /* verilator lint_on UNUSEDSIGNAL */
  pvf_cfg_t stage_value;
  logic apply_pending;
  logic [SeqWidth-1:0] apply_seq;
  logic apply_seen;
  vertex_status_t vertex_hold;
  logic vertex_seen;

  // decode
  logic aligned;
  logic in_low;
  logic in_counter;
  logic [CounterSlotWidth-1:0] counter_slot;

  logic sel_id;
  logic sel_control;
  logic sel_status;
  logic sel_apply_event;
  logic sel_staged;
  logic sel_window;
  logic sel_hist;
  logic sel_vertex;
  logic sel_counter;
  logic sel_read_only;
  logic sel_known;

  logic window_bad;
  logic shift_bad;
  logic refuse;
  logic write_ok;
  logic apply_ok;
  logic staged_write;
  logic [DataWidth-1:0] read_data;

  assign reg_write = reg_req.write;
  assign reg_addr = reg_req.addr;
  assign reg_wdata = reg_req.wdata;
  assign reg_strb = reg_req.strb;

  assign aligned = (reg_addr[1:0] == 2'b00);
  assign in_low = (reg_addr[AddrWidth-1:7] == '0);
  assign in_counter = (reg_addr[AddrWidth-1:CounterSlotWidth+2] ==
                       AddrCounterBase[AddrWidth-1:CounterSlotWidth+2]);
  assign counter_slot = reg_addr[2+:CounterSlotWidth];

  assign sel_id = (reg_addr == AddrId);
  assign sel_control = (reg_addr == AddrControl);
  assign sel_status = (reg_addr == AddrStatus);
  assign sel_apply_event = (reg_addr == AddrApplyEvent);
  assign sel_staged = in_low && (reg_addr >= AddrHist) && (reg_addr <= AddrDzCut23);
  assign sel_window = (reg_addr == AddrWindow);
  assign sel_hist = (reg_addr == AddrHist);
  assign sel_vertex = in_low && (reg_addr >= AddrVertexEvent) && (reg_addr <= AddrVertexSum);
  assign sel_counter = in_counter && CounterReadable[counter_slot];
  assign sel_read_only = sel_id || sel_status || sel_apply_event || sel_vertex || sel_counter;
  assign sel_known = sel_read_only || sel_control || sel_staged;

  // refusal
  assign window_bad = (reg_wdata[WindowWidth-1:0] == '0) ||
      (reg_wdata[WindowWidth-1:0] > WindowWidth'(MaxWindow));
  assign shift_bad = (reg_wdata[HighHalf+:ShiftWidth] > ShiftWidth'(MaxWidthShift));

  always_comb begin
    refuse = 1'b0;
    if (!aligned || !sel_known) begin
      refuse = 1'b1;
    end else if (reg_write) begin
      if (reg_strb != '1) begin
        refuse = 1'b1;
      end else if (sel_read_only) begin
        refuse = 1'b1;
      end else if (sel_staged && apply_pending) begin
        refuse = 1'b1;
      end else if (sel_window && window_bad) begin
        refuse = 1'b1;
      end else if (sel_hist && shift_bad) begin
        refuse = 1'b1;
      end else if (sel_control && reg_wdata[ControlApplyBit] && apply_pending) begin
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
  assign staged_write = write_ok && sel_staged;

  // staged copy with the write's fields
  always_comb begin
    stage_value = staged;
    unique case (reg_addr)
      AddrHist: begin
        stage_value.offset = reg_wdata[Z0Width-1:0];
        stage_value.width_shift = reg_wdata[HighHalf+:ShiftWidth];
      end
      AddrWindow: stage_value.window = reg_wdata[WindowWidth-1:0];
      AddrTrackCut: begin
        stage_value.quality_cut = reg_wdata[QualityWidth-1:0];
        stage_value.pt_cut = reg_wdata[HighHalf+:PtWidth];
      end
      AddrPtSaturation: stage_value.pt_saturation = reg_wdata[PtWidth-1:0];
      AddrMinSum: stage_value.min_sum = reg_wdata[SumWidth-1:0];
      AddrRegions: stage_value.region_last = reg_wdata[RegionWidth-1:0];
      AddrEtaBound01: begin
        stage_value.eta_bound[0] = reg_wdata[AbsEtaWidth-1:0];
        stage_value.eta_bound[1] = reg_wdata[HighHalf+:AbsEtaWidth];
      end
      AddrEtaBound2: stage_value.eta_bound[2] = reg_wdata[AbsEtaWidth-1:0];
      AddrDzCut01: begin
        stage_value.dz_cut[0] = reg_wdata[DzWidth-1:0];
        stage_value.dz_cut[1] = reg_wdata[HighHalf+:DzWidth];
      end
      AddrDzCut23: begin
        stage_value.dz_cut[2] = reg_wdata[DzWidth-1:0];
        stage_value.dz_cut[3] = reg_wdata[HighHalf+:DzWidth];
      end
      default: ;
    endcase
  end

  // staged and active copies, applied at the next first beat
  lpw_staged_config #(
      .cfg_t(pvf_cfg_t),
      .DEFAULT(PvfCfgDefault),
      .SEQ_WIDTH(SeqWidth)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .stage_write(staged_write),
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

  // vertex registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_hold <= '0;
      vertex_seen <= 1'b0;
    end else if (retire_valid) begin
      vertex_hold <= vertex_status;
      vertex_seen <= 1'b1;
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = PvfIdValue;
    end else if (sel_status) begin
      read_data[StatusApplyPendingBit] = apply_pending;
    end else if (sel_apply_event) begin
      read_data[SeqWidth-1:0] = apply_seq;
      read_data[EventSeenBit] = apply_seen;
    end else if (sel_staged) begin
      unique case (reg_addr)
        AddrHist: begin
          read_data[Z0Width-1:0] = staged.offset;
          read_data[HighHalf+:ShiftWidth] = staged.width_shift;
        end
        AddrWindow: read_data[WindowWidth-1:0] = staged.window;
        AddrTrackCut: begin
          read_data[QualityWidth-1:0]  = staged.quality_cut;
          read_data[HighHalf+:PtWidth] = staged.pt_cut;
        end
        AddrPtSaturation: read_data[PtWidth-1:0] = staged.pt_saturation;
        AddrMinSum: read_data[SumWidth-1:0] = staged.min_sum;
        AddrRegions: read_data[RegionWidth-1:0] = staged.region_last;
        AddrEtaBound01: begin
          read_data[AbsEtaWidth-1:0] = staged.eta_bound[0];
          read_data[HighHalf+:AbsEtaWidth] = staged.eta_bound[1];
        end
        AddrEtaBound2: read_data[AbsEtaWidth-1:0] = staged.eta_bound[2];
        AddrDzCut01: begin
          read_data[DzWidth-1:0] = staged.dz_cut[0];
          read_data[HighHalf+:DzWidth] = staged.dz_cut[1];
        end
        AddrDzCut23: begin
          read_data[DzWidth-1:0] = staged.dz_cut[2];
          read_data[HighHalf+:DzWidth] = staged.dz_cut[3];
        end
        default: ;
      endcase
    end else if (sel_vertex) begin
      unique case (reg_addr)
        AddrVertexEvent: begin
          read_data[SeqWidth-1:0] = vertex_hold.seq;
          read_data[EventSeenBit] = vertex_seen;
        end
        AddrVertex: begin
          read_data[VertexZWidth-1:0] = vertex_hold.vertex.z0;
          read_data[VertexPeakBinLsb+:BinIndexWidth] = vertex_hold.vertex.peak_bin;
          read_data[VertexValidBit] = vertex_hold.vertex.valid;
        end
        AddrVertexSum: begin
          read_data[SumWidth-1:0] = vertex_hold.vertex.sum;
          read_data[VertexSumFlaggedLsb+:TrackCountWidth] = vertex_hold.flagged;
        end
        default: ;
      endcase
    end else if (sel_counter) begin
      read_data = counter_value[counter_slot];
    end
  end

  assign reg_rsp.rdata = read_data;

`ifndef SYNTHESIS
  initial begin
    assert (BINS >= 64 && BINS <= MaxBins && (BINS & (BINS - 1)) == 0)
    else $fatal(1, "lpw_pvf_regfile: BINS must be a power of two from 64 to %0d", MaxBins);
  end

  // a refused write leaves the staged copy
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid && refuse |=> $stable(staged));

  // both copies stay in the legal range
  assert property (@(posedge clk) disable iff (!rst_n)
      staged.window != '0 && staged.window <= WindowWidth'(MaxWindow) &&
      active.window != '0 && active.window <= WindowWidth'(MaxWindow));
  assert property (@(posedge clk) disable iff (!rst_n)
      staged.width_shift <= ShiftWidth'(MaxWidthShift) &&
      active.width_shift <= ShiftWidth'(MaxWidthShift));

  // vertex registers change only at a retire edge
  assert property (@(posedge clk) disable iff (!rst_n) !retire_valid |=> $stable(vertex_hold));

  // the counters take a snapshot one edge late, when no access is performed
  assert property (@(posedge clk) disable iff (!rst_n) counter_snapshot |=> !reg_valid);

  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> !$isunknown(reg_rsp.error));
`endif

endmodule
