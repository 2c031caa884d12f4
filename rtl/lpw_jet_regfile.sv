module lpw_jet_regfile
  import lpw_jet_pkg::*;
  import lpw_jet_control_pkg::*;
#(
    parameter type req_t = jet_reg_req_t,
    parameter type rsp_t = jet_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic reg_valid,
    input  req_t reg_req,
    output rsp_t reg_rsp,

    input logic                event_start,
    input logic [SeqWidth-1:0] event_seq,

    output jet_cfg_t cfg_next,

    input  logic [CounterSlots-1:0][CountValueWidth-1:0] counter_value,
    output logic                                         counter_clear,
    output logic                                         counter_snapshot
);

  logic reg_write;
  logic [AddrWidth-1:0] reg_addr;
  logic [DataWidth-1:0] reg_wdata;
  logic [StrbWidth-1:0] reg_strb;

  jet_cfg_t staged;
  // the active copy is read here only by the range checks
  /* verilator lint_off UNUSEDSIGNAL */
  jet_cfg_t active;
  /* verilator lint_on UNUSEDSIGNAL */
  jet_cfg_t stage_value;
  logic apply_pending;
  logic [SeqWidth-1:0] apply_seq;
  logic apply_seen;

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
  logic sel_cone;
  logic sel_seed;
  logic sel_read_only;
  logic sel_known;

  logic cone_bad;
  logic seed_bad;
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
  assign in_low = (reg_addr[AddrWidth-1:5] == '0);
  assign in_counter = (reg_addr[AddrWidth-1:CounterSlotWidth+2] ==
                       AddrCounterBase[AddrWidth-1:CounterSlotWidth+2]);
  assign counter_slot = reg_addr[2+:CounterSlotWidth];

  assign sel_id = (reg_addr == AddrId);
  assign sel_control = (reg_addr == AddrControl);
  assign sel_status = (reg_addr == AddrStatus);
  assign sel_apply_event = (reg_addr == AddrApplyEvent);
  assign sel_staged = in_low && (reg_addr >= AddrConeR2) && (reg_addr <= AddrConstituentPt);
  assign sel_cone = (reg_addr == AddrConeR2);
  assign sel_seed = (reg_addr == AddrSeedPt);
  // every counter slot reads, SNAPSHOT_SEQ included
  assign sel_read_only = sel_id || sel_status || sel_apply_event || in_counter;
  assign sel_known = sel_read_only || sel_control || sel_staged;

  // refusal
  assign cone_bad = (reg_wdata[ConeR2Width-1:0] == '0);
  assign seed_bad = (reg_wdata[PtWidth-1:0] == '0);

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
      end else if (sel_cone && cone_bad) begin
        refuse = 1'b1;
      end else if (sel_seed && seed_bad) begin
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
      AddrConeR2: stage_value.cone_r2 = reg_wdata[ConeR2Width-1:0];
      AddrSeedPt: stage_value.seed_pt = reg_wdata[PtWidth-1:0];
      AddrConstituentPt: stage_value.constituent_pt = reg_wdata[PtWidth-1:0];
      default: ;
    endcase
  end

  // staged and active copies, applied at the next first beat
  lpw_staged_config #(
      .cfg_t(jet_cfg_t),
      .DEFAULT(JetCfgDefault),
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
      read_data = JetIdValue;
    end else if (sel_status) begin
      read_data[StatusApplyPendingBit] = apply_pending;
    end else if (sel_apply_event) begin
      read_data[SeqWidth-1:0] = apply_seq;
      read_data[EventSeenBit] = apply_seen;
    end else if (sel_staged) begin
      unique case (reg_addr)
        AddrConeR2: read_data[ConeR2Width-1:0] = staged.cone_r2;
        AddrSeedPt: read_data[PtWidth-1:0] = staged.seed_pt;
        AddrConstituentPt: read_data[PtWidth-1:0] = staged.constituent_pt;
        default: ;
      endcase
    end else if (in_counter) begin
      read_data = counter_value[counter_slot];
    end
  end

  assign reg_rsp.rdata = read_data;

`ifndef SYNTHESIS
  // a refused write leaves the staged copy
  assert property (@(posedge clk) disable iff (!rst_n) reg_valid && refuse |=> $stable(staged));

  // both copies stay in the legal range
  assert property (@(posedge clk) disable iff (!rst_n)
      staged.cone_r2 != '0 && staged.seed_pt != '0 && active.cone_r2 != '0 && active.seed_pt != '0);

  // the counters take a snapshot one edge late, when no access is performed
  assert property (@(posedge clk) disable iff (!rst_n) counter_snapshot |=> !reg_valid);

  assert property (@(posedge clk) disable iff (!rst_n) reg_valid |-> !$isunknown(reg_rsp.error));
`endif

endmodule
