module lpw_pu_stats
  import lpw_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk,
    input logic rst_n,

    input logic ctx_valid,
    input ctx_t ctx,

    input logic                       copy_valid,
    input logic                       copy_phase,
    input logic  [CopyGroupWidth-1:0] copy_group,
    input copy_t [     CopyWidth-1:0] copies,

    input logic                                              alpha_valid,
    input logic                                              alpha_phase,
    input logic        [AlphaGroupWidth-1:0]                 alpha_group,
    input logic signed [ AlphaGroupSize-1:0][AlphaWidth-1:0] alphas,

    output logic                        stats_valid,
    output ctx_t                        stats_ctx,
    output region_stats_t [Regions-1:0] stats
);

  localparam int unsigned Groups = LANES / AlphaGroupSize;
  localparam int unsigned WordGroupWidth = 3;
  localparam int unsigned SlotIndexWidth = 6;
  localparam int unsigned HistoryDepth = MaxWindow * MaxLanes / AlphaGroupSize;
  localparam int unsigned HistoryAddrWidth = $clog2(HistoryDepth);
  localparam int unsigned SumWidth1 = HistCountWidth + BinWidth;
  localparam int unsigned SumWidth2 = HistCountWidth + 2 * BinWidth;

  // steps after the token, which arrives at step 0
  localparam int unsigned StepWidth = 6;
  localparam int unsigned StepIdle = 2 ** StepWidth - 1;
  localparam int unsigned FillStages = 2;
  localparam int unsigned StepScanStart = MaxLanes / AlphaGroupSize + FillStages;
  localparam int unsigned ScanGroups = Bins / AlphaGroupSize;
  localparam int unsigned StepScanResult = StepScanStart + ScanGroups - 1 + 5;
  localparam int unsigned StepSubtractStart = StepScanResult + 4;
  localparam int unsigned StepSubtractPrepare = StepSubtractStart - 1;
  localparam int unsigned StepOutput = TimeStats - TimeAlphaCharged;

  typedef struct packed {
    logic valid;
    logic [RegionWidth-1:0] region;
    logic [BinWidth-1:0] bin;
  } history_entry_t;

  localparam int unsigned HistoryWidth = AlphaGroupSize * $bits(history_entry_t);

  logic [StepWidth-1:0] step;
  ctx_t event_ctx;

  // event step counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= StepWidth'(StepIdle);
    end else if (ctx_valid) begin
      step <= StepWidth'(1);
    end else if (step != StepWidth'(StepIdle)) begin
      step <= step + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_ctx <= '0;
    end else if (ctx_valid) begin
      event_ctx <= ctx;
    end
  end

  assign stats_ctx = event_ctx;

  // charged region and pile-up flag of every slot
  logic [LANES-1:0] slot_pileup;
  logic [LANES-1:0][RegionWidth-1:0] slot_region;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pileup <= '0;
      slot_region <= '0;
    end else if (copy_valid && !copy_phase) begin
      for (int k = 0; k < CopyWidth; k++) begin
        slot_pileup[CopyWidth*int'(copy_group)+k] <= copies[k].valid && !copies[k].word.pv;
        slot_region[CopyWidth*int'(copy_group)+k] <= copies[k].region;
      end
    end
  end

  // restarts and events held
  // only the fields that restart a region are compared
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t previous_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic previous_valid;
  logic restart_all;
  logic [Regions-1:0] restart;
  logic [Regions-1:0] restart_clear;
  logic [Regions-1:0][WindowWidth-1:0] events_held;
  logic [SlotIndexWidth-1:0] event_index, event_slot;

  always_comb begin
    restart_all = !previous_valid
        || ctx.cfg.window != previous_cfg.window
        || ctx.cfg.region_last != previous_cfg.region_last
        || ctx.cfg.eta_bound != previous_cfg.eta_bound
        || ctx.cfg.r0_sq != previous_cfg.r0_sq
        || ctx.cfg.rmin_sq != previous_cfg.rmin_sq;
    for (int r = 0; r < Regions; r++) begin
      restart[r] = restart_all
          || ctx.cfg.region[r].offset != previous_cfg.region[r].offset
          || ctx.cfg.region[r].width_shift != previous_cfg.region[r].width_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_cfg <= '0;
      previous_valid <= 1'b0;
      restart_clear <= '0;
      events_held <= '0;
      event_index <= '0;
      event_slot <= '0;
    end else begin
      restart_clear <= '0;
      if (ctx_valid) begin
        previous_cfg <= ctx.cfg;
        previous_valid <= 1'b1;
        restart_clear <= restart;
        event_slot <= event_index;
        event_index <= event_index + 1'b1;
        for (int r = 0; r < Regions; r++) begin
          if (restart[r]) begin
            events_held[r] <= WindowWidth'(1);
          end else if (events_held[r] != ctx.cfg.window) begin
            events_held[r] <= events_held[r] + 1'b1;
          end
        end
      end
    end
  end

  // fill: input register, bin, histogram and history write
  logic fill_valid;
  logic [AlphaGroupWidth-1:0] fill_group;
  logic signed [AlphaGroupSize-1:0][AlphaWidth-1:0] fill_alpha;
  logic [AlphaGroupSize-1:0] fill_pileup;
  logic [AlphaGroupSize-1:0][RegionWidth-1:0] fill_region;
  logic signed [AlphaGroupSize-1:0][AlphaWidth-1:0] fill_offset;
  logic [AlphaGroupSize-1:0][ShiftWidth-1:0] fill_shift;
  region_cfg_t [Regions-1:0] fill_cfg;
  logic entry_valid;
  logic [AlphaGroupWidth-1:0] entry_group;
  history_entry_t [AlphaGroupSize-1:0] entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid  <= 1'b0;
      entry_valid <= 1'b0;
    end else begin
      fill_valid  <= alpha_valid && !alpha_phase;
      entry_valid <= fill_valid;
    end
  end

  // the first group comes with the token, ahead of the event's configuration
  assign fill_cfg = ctx_valid ? ctx.cfg.region : event_ctx.cfg.region;

  always_ff @(posedge clk) begin
    if (alpha_valid && !alpha_phase) begin
      fill_group <= alpha_group;
      fill_alpha <= alphas;
      for (int k = 0; k < AlphaGroupSize; k++) begin
        fill_pileup[k] <= slot_pileup[AlphaGroupSize*int'(alpha_group)+k];
        fill_region[k] <= slot_region[AlphaGroupSize*int'(alpha_group)+k];
        fill_offset[k] <= fill_cfg[slot_region[AlphaGroupSize*int'(alpha_group)+k]].offset;
        fill_shift[k]  <= fill_cfg[slot_region[AlphaGroupSize*int'(alpha_group)+k]].width_shift;
      end
    end
  end

  // subtraction of the event that leaves the window at the next event. the
  // next event's restart is known only at its token, so the removal follows
  // this event's window and counts, and a restart at the token clears the
  // region before the fill.
  logic [Regions-1:0] subtract_enable;
  logic [SlotIndexWidth-1:0] subtract_slot;
  logic subtract_read;
  logic [WordGroupWidth-1:0] subtract_word;
  logic subtract_data_valid;
  logic subtract_valid;
  logic [HistoryWidth-1:0] history_rdata;
  history_entry_t [AlphaGroupSize-1:0] history_entries;
  history_entry_t [AlphaGroupSize-1:0] next_entries;
  (* keep *) logic [Regions-1:0] hist_update;
  (* keep *) logic [Regions-1:0] hist_subtract;
  logic [Regions-1:0][AlphaGroupSize-1:0] hist_valid;
  (* keep *) logic [Regions-1:0][AlphaGroupSize-1:0][BinWidth-1:0] hist_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subtract_enable <= '0;
      subtract_slot <= '0;
      subtract_read <= 1'b0;
      subtract_word <= '0;
      subtract_data_valid <= 1'b0;
      subtract_valid <= 1'b0;
    end else begin
      if (step == StepWidth'(StepSubtractPrepare)) begin
        for (int r = 0; r < Regions; r++) begin
          subtract_enable[r] <= events_held[r] == event_ctx.cfg.window;
        end
        subtract_slot <= event_index - event_ctx.cfg.window[SlotIndexWidth-1:0];
      end
      if (step == StepWidth'(StepSubtractStart)) begin
        subtract_read <= |subtract_enable;
        subtract_word <= '0;
      end else if (subtract_read) begin
        subtract_word <= subtract_word + 1'b1;
        if (subtract_word == WordGroupWidth'(Groups - 1)) begin
          subtract_read <= 1'b0;
        end
      end
      subtract_data_valid <= subtract_read;
      subtract_valid <= subtract_data_valid;
    end
  end

  assign history_entries = history_rdata;

  // the entries of a fill group and of a history word share one register, and
  // each region has its own copy with the entries of other regions masked off,
  // so that the histograms take their updates from flops. each region also has
  // its own copy of the update and subtract flags.
  always_comb begin
    for (int k = 0; k < AlphaGroupSize; k++) begin
      logic signed [AlphaWidth:0] distance;
      logic signed [AlphaWidth:0] bin;
      distance = (AlphaWidth + 1)'($signed(fill_alpha[k])) -
          (AlphaWidth + 1)'($signed(fill_offset[k]));
      bin = distance >>> fill_shift[k];
      if (subtract_data_valid) begin
        next_entries[k] = history_entries[k];
        next_entries[k].valid = history_entries[k].valid &&
            subtract_enable[history_entries[k].region];
      end else begin
        next_entries[k].valid  = fill_pileup[k] && fill_alpha[k] != AlphaSentinel;
        next_entries[k].region = fill_region[k];
        if (bin < 0) begin
          next_entries[k].bin = '0;
        end else if (bin > (AlphaWidth + 1)'(Bins - 1)) begin
          next_entries[k].bin = BinWidth'(Bins - 1);
        end else begin
          next_entries[k].bin = BinWidth'(bin);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_update   <= '0;
      hist_subtract <= '0;
    end else begin
      hist_update   <= {Regions{fill_valid || subtract_data_valid}};
      hist_subtract <= {Regions{subtract_data_valid}};
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid || subtract_data_valid) begin
      entries <= next_entries;
      for (int r = 0; r < Regions; r++) begin
        for (int k = 0; k < AlphaGroupSize; k++) begin
          hist_valid[r][k] <= next_entries[k].valid && next_entries[k].region == RegionWidth'(r);
          hist_bin[r][k]   <= next_entries[k].bin;
        end
      end
    end
    if (fill_valid) begin
      entry_group <= fill_group;
    end
  end

  // history of the window, eight entries a word
  logic history_en;
  logic history_we;
  logic [HistoryAddrWidth-1:0] history_addr;

  always_comb begin
    history_en = entry_valid || subtract_read;
    history_we = entry_valid;
    if (entry_valid) begin
      history_addr = {event_slot, entry_group};
    end else begin
      history_addr = {subtract_slot, subtract_word};
    end
  end

  lpw_ram_1p #(
      .DEPTH(HistoryDepth),
      .WIDTH(HistoryWidth)
  ) u_history (
      .clk(clk),
      .en(history_en),
      .we(history_we),
      .addr(history_addr),
      .wdata(entries),
      .rdata(history_rdata)
  );

  // histograms, scan and arithmetic of each region
  logic scan_read;
  logic scan_first;
  logic [CopyGroupWidth-1:0] scan_group;

  assign scan_read = step >= StepWidth'(StepScanStart)
      && step < StepWidth'(StepScanStart + ScanGroups);
  assign scan_first = step == StepWidth'(StepScanStart);
  assign scan_group = CopyGroupWidth'(step - StepWidth'(StepScanStart));

  region_stats_t [Regions-1:0] results;

  for (genvar r = 0; r < Regions; r++) begin : g_region
    logic [AlphaGroupSize-1:0][HistCountWidth-1:0] scan_bins;
    logic [HistCountWidth-1:0] total;
    logic [HistCountWidth-1:0] scan_total;
    logic [BinWidth-1:0] median_bin;
    logic [HistCountWidth-1:0] median_count;
    logic [HistCountWidth-1:0] left_count;
    logic [SumWidth1-1:0] left_sum1;
    logic [SumWidth2-1:0] left_sum2;

    lpw_hist u_hist (
        .clk(clk),
        .rst_n(rst_n),
        .clear(restart_clear[r]),
        .update(hist_update[r]),
        .subtract(hist_subtract[r]),
        .entry_valid(hist_valid[r]),
        .entry_bin(hist_bin[r]),
        .scan_group(scan_group),
        .scan_bins(scan_bins),
        .total(total)
    );

    lpw_stats_scan #(
        .SumWidth1(SumWidth1),
        .SumWidth2(SumWidth2)
    ) u_scan (
        .clk(clk),
        .rst_n(rst_n),
        .read_valid(scan_read),
        .read_first(scan_first),
        .counts(scan_bins),
        .total(total),
        .scan_total(scan_total),
        .median_bin(median_bin),
        .median_count(median_count),
        .left_count(left_count),
        .left_sum1(left_sum1),
        .left_sum2(left_sum2)
    );

    lpw_stats_arith #(
        .SumWidth1 (SumWidth1),
        .SumWidth2 (SumWidth2),
        .StepWidth (StepWidth),
        .StepConfig(1),
        .StepScan  (StepScanResult)
    ) u_arith (
        .clk(clk),
        .rst_n(rst_n),
        .step(step),
        .region_cfg(event_ctx.cfg.region[r]),
        .chi_scale(event_ctx.cfg.chi_scale),
        .scan_total(scan_total),
        .median_bin(median_bin),
        .median_count(median_count),
        .left_count(left_count),
        .left_sum1(left_sum1),
        .left_sum2(left_sum2),
        .result(results[r])
    );
  end

  // results at the fixed offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_valid <= 1'b0;
      stats <= '0;
    end else begin
      stats_valid <= step == StepWidth'(StepOutput - 1);
      if (step == StepWidth'(StepOutput - 1)) begin
        stats <= results;
      end
    end
  end

`ifndef SYNTHESIS
  // schedule of the inputs
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> step == StepWidth'(StepIdle));
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> ctx.cfg.window >= 1 && ctx.cfg.window <= WindowWidth'(MaxWindow));
  assert property (@(posedge clk) disable iff (!rst_n)
      alpha_valid && !alpha_phase |-> (ctx_valid ? alpha_group == '0
      : step == StepWidth'(alpha_group)));
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid && !copy_phase |-> step == StepWidth'(StepIdle));
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_valid == (step == StepWidth'(StepOutput)));

  // the fill, the subtraction and the scan never overlap
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_valid && subtract_valid));
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_valid && subtract_read));
  assert property (@(posedge clk) disable iff (!rst_n)
      subtract_read |-> step > StepWidth'(StepScanStart + ScanGroups));
  assert property (@(posedge clk) disable iff (!rst_n)
      |restart_clear |-> !entry_valid && !subtract_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && subtract_data_valid));
  assert property (@(posedge clk) disable iff (!rst_n) subtract_valid |-> !$isunknown(entries));
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_update == {Regions{entry_valid || subtract_valid}});
  assert property (@(posedge clk) disable iff (!rst_n) hist_subtract == {Regions{subtract_valid}});
`endif

endmodule
