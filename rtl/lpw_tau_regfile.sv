module lpw_tau_regfile
  import lpw_tau_pkg::*;
  import lpw_tau_control_pkg::*;
#(
    parameter type req_t = tau_reg_req_t,
    parameter type rsp_t = tau_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic reg_valid,
    input  req_t reg_req,
    output rsp_t reg_rsp,

    input logic                event_start,
    input logic [SeqWidth-1:0] event_seq,

    output tau_cfg_t cfg_next,

    input  logic [CounterSlots-1:0][CountValueWidth-1:0] counter_value,
    output logic                                         counter_clear,
    output logic                                         counter_snapshot
);

  localparam int unsigned TargetGroupWidth = $clog2(TargetKinds);
  localparam int unsigned CounterWindow = 2 ** CounterSlotWidth;
  localparam int unsigned TargetFieldWidth = $clog2(TargetGroupBytes);
  localparam logic [AddrWidth-1:0] AddrTargetLast =
      AddrTargetBase + AddrWidth'(TargetKinds * TargetGroupBytes) - AddrWidth'(4);

  logic reg_write;
  logic [AddrWidth-1:0] reg_addr;
  logic [DataWidth-1:0] reg_wdata;
  logic [StrbWidth-1:0] reg_strb;

  tau_cfg_t staged;
  // the active copy is read here only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  tau_cfg_t active;
  /* verilator lint_on UNUSEDSIGNAL */
  tau_cfg_t stage_value;
  logic apply_pending;
  logic [SeqWidth-1:0] apply_seq;
  logic apply_seen;

  // decode
  logic aligned;
  logic in_counter;
  logic [CounterSlotWidth-1:0] counter_slot;
  logic [CounterWindow-1:0][CountValueWidth-1:0] counter_window;
  logic [TargetFieldWidth+TargetGroupWidth-1:0] target_offset;
  logic [TargetGroupWidth-1:0] target_group;
  logic [AddrWidth-1:0] target_field;

  logic sel_id;
  logic sel_control;
  logic sel_status;
  logic sel_apply_event;
  logic sel_tau;
  logic sel_target;
  logic sel_staged;
  logic sel_read_only;
  logic sel_known;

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
  assign counter_slot = reg_addr[2+:CounterSlotWidth];
  // the counter window is wider than the bank, and the slots past the last are unlisted
  assign in_counter = (reg_addr[AddrWidth-1:CounterSlotWidth+2] ==
                       AddrCounterBase[AddrWidth-1:CounterSlotWidth+2]) &&
      (counter_slot < CounterSlotWidth'(CounterSlots));

  // the unlisted slots past the bank read zero, so that no read passes its end
  assign counter_window = (CounterWindow * CountValueWidth)'(counter_value);

  assign target_offset = reg_addr[TargetFieldWidth+TargetGroupWidth-1:0] -
      AddrTargetBase[TargetFieldWidth+TargetGroupWidth-1:0];
  assign target_group = target_offset[TargetFieldWidth+:TargetGroupWidth];
  assign target_field = AddrWidth'(target_offset[TargetFieldWidth-1:0]);

  assign sel_id = (reg_addr == AddrId);
  assign sel_control = (reg_addr == AddrControl);
  assign sel_status = (reg_addr == AddrStatus);
  assign sel_apply_event = (reg_addr == AddrApplyEvent);
  assign sel_tau = (reg_addr >= AddrParticlePt) && (reg_addr <= AddrTauFraction);
  assign sel_target = (reg_addr >= AddrTargetBase) && (reg_addr <= AddrTargetLast);
  assign sel_staged = sel_tau || sel_target;
  // every counter slot reads, SNAPSHOT_SEQ included
  assign sel_read_only = sel_id || sel_status || sel_apply_event || in_counter;
  assign sel_known = sel_read_only || sel_control || sel_staged;

  // refusal, with every value of a staged field legal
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

  // staged copy with the write's field
  always_comb begin
    stage_value = staged;
    unique case (reg_addr)
      AddrParticlePt: stage_value.particle_pt = reg_wdata[PtWidth-1:0];
      AddrSeedTypes: stage_value.seed_types = reg_wdata[7:0] & SeedTypesWritable;
      AddrSeedPt: stage_value.seed_pt = reg_wdata[PtWidth-1:0];
      AddrTauInner: stage_value.tau_inner = reg_wdata[RadiusWidth-1:0];
      AddrTauOuter: stage_value.tau_outer = reg_wdata[RadiusWidth-1:0];
      AddrTauFraction: stage_value.tau_fraction = reg_wdata[FractionWidth-1:0];
      default: ;
    endcase
    for (int unsigned kind = 0; kind < TargetKinds; kind++) begin
      if (sel_target && target_group == TargetGroupWidth'(kind)) begin
        unique case (target_field)
          AddrTargetPt: begin
            stage_value.target[kind].pt = reg_wdata[PtWidth-1:0];
            stage_value.target[kind].enable = reg_wdata[TargetEnableBit];
          end
          AddrTargetInner: stage_value.target[kind].inner = reg_wdata[RadiusWidth-1:0];
          AddrTargetOuter: stage_value.target[kind].outer = reg_wdata[RadiusWidth-1:0];
          AddrTargetFraction: stage_value.target[kind].fraction = reg_wdata[FractionWidth-1:0];
          default: ;
        endcase
      end
    end
  end

  // staged and active copies, applied at the next first beat
  lpw_staged_config #(
      .cfg_t(tau_cfg_t),
      .DEFAULT(TauCfgDefault),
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

  // read mux
  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = TauIdValue;
    end else if (sel_status) begin
      read_data[StatusApplyPendingBit] = apply_pending;
    end else if (sel_apply_event) begin
      read_data[SeqWidth-1:0] = apply_seq;
      read_data[EventSeenBit] = apply_seen;
    end else if (sel_tau) begin
      unique case (reg_addr)
        AddrParticlePt: read_data[PtWidth-1:0] = staged.particle_pt;
        AddrSeedTypes: read_data[7:0] = staged.seed_types;
        AddrSeedPt: read_data[PtWidth-1:0] = staged.seed_pt;
        AddrTauInner: read_data[RadiusWidth-1:0] = staged.tau_inner;
        AddrTauOuter: read_data[RadiusWidth-1:0] = staged.tau_outer;
        AddrTauFraction: read_data[FractionWidth-1:0] = staged.tau_fraction;
        default: ;
      endcase
    end else if (sel_target) begin
      for (int unsigned kind = 0; kind < TargetKinds; kind++) begin
        if (target_group == TargetGroupWidth'(kind)) begin
          unique case (target_field)
            AddrTargetPt: begin
              read_data[PtWidth-1:0] = staged.target[kind].pt;
              read_data[TargetEnableBit] = staged.target[kind].enable;
            end
            AddrTargetInner: read_data[RadiusWidth-1:0] = staged.target[kind].inner;
            AddrTargetOuter: read_data[RadiusWidth-1:0] = staged.target[kind].outer;
            AddrTargetFraction: read_data[FractionWidth-1:0] = staged.target[kind].fraction;
            default: ;
          endcase
        end
      end
    end else if (in_counter) begin
      read_data = counter_window[counter_slot];
    end
  end

  assign reg_rsp.rdata = read_data;

`ifndef SYNTHESIS
  // a refused write leaves the staged copy
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid && refuse |=> $stable(staged));

  // seed type bits 0, 6 and 7 stay clear in both copies, so no illegal type is ever a seed
  assert property (@(posedge clk) disable iff (!rst_n)
      (staged.seed_types & ~SeedTypesWritable) == '0 &&
      (active.seed_types & ~SeedTypesWritable) == '0);

  // the counters take a snapshot one edge late, when no access is performed
  assert property (@(posedge clk) disable iff (!rst_n) counter_snapshot |=> !reg_valid);

  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> !$isunknown(reg_rsp.error));
`endif

endmodule
