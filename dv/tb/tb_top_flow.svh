// an APB reset a given number of pclk edges into the counter write of record i
task automatic counter_write_reset(int i);
  wait (apb_started > i);
  check($realtime == apb_setup_time, $sformatf(
        "stim line %0d: APB reset counted from %0.3f ns, the write started at %0.3f ns",
        stim[i].line,
        $realtime,
        apb_setup_time
        ));
  repeat (stim[i].phase) @(posedge pclk);
  @(negedge pclk);
  presetn = 1'b0;
  reset_state[i] = 1;
  cover_hit("apb_reset");
  repeat (stim[i].cycles) @(posedge pclk);
  @(negedge pclk);
  presetn = 1'b1;
  reset_release_time = $realtime;
  reset_state[i] = 2;
endtask

// resets of the stimulus, once every earlier record has started
task automatic reset_records();
  int last_reset;
  last_reset = -1;
  for (int i = 0; i < stim.size(); i++) begin
    if (stim[i].kind == RecCounters && stim[i].cycles > 0) begin
      if (last_reset >= 0) wait (reset_state[last_reset] >= 3);
      counter_write_reset(i);
      last_reset = i;
      continue;
    end
    if (stim[i].kind != RecResetCore && stim[i].kind != RecResetApb) continue;
    wait (upstream_done > prev_upstream[i]);
    wait (apb_started > prev_apb[i]);
    if (prev_drain[i] >= 0) wait (drain_state.exists(prev_drain[i]));
    if (last_reset >= 0) wait (reset_state[last_reset] >= 3);

    // give the host's read a cycle to get under way, if it comes
    for (int w = 0; w < 64 && !reset_state.exists(i); w++) @(posedge pclk);
    if (reset_state.exists(i)) repeat (2) @(posedge clk);
    if (stim[i].kind == RecResetCore) begin
      @(negedge clk);
      rst_n = 1'b0;
      if (stim[i].both) begin
        presetn = 1'b0;
        cover_hit("both_resets");
      end
      reset_state[i] = 1;
      cover_hit("core_reset");
      repeat (stim[i].cycles) @(posedge clk);
      if (stim[i].both) begin
        @(negedge pclk);
        presetn = 1'b1;
      end
      @(negedge clk);
      rst_n = 1'b1;
    end else begin
      @(negedge pclk);
      presetn = 1'b0;
      reset_state[i] = 1;
      cover_hit("apb_reset");
      repeat (stim[i].cycles) @(posedge pclk);
      @(negedge pclk);
      presetn = 1'b1;
    end
    reset_release_time = $realtime;
    reset_state[i] = 2;
    last_reset = i;
  end
endtask

// watchdog
initial begin
  longint cycles;
  cycles = 0;
  forever begin
    @(posedge clk);
    cycles++;
    if (cycles == timeout_cycles) begin
      fail($sformatf(
           "watchdog: %0d cycles, records done upstream %0d APB %0d of %0d",
           cycles,
           upstream_done,
           apb_done,
           stim.size()
           ));
      finish();
    end
  end
end
