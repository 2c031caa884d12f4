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

// last rising edges of both clocks, for placing a reset clear of them
realtime clk_rise_time;
realtime pclk_rise_time;

always @(posedge clk) clk_rise_time = $realtime;

always @(posedge pclk) pclk_rise_time = $realtime;

// a time moved at least 50 ps away from the rising edges of a clock
function automatic realtime clear_of_edge(realtime at, realtime last_rise, realtime period);
  realtime margin;
  realtime offset;
  margin = 0.05;
  offset = at - last_rise - $floor((at - last_rise) / period) * period;
  if (offset < margin) return at + margin - offset;
  if (offset > period - margin) return at + period - offset + margin;
  return at;
endfunction

// A core reset placed phase/steps of the way through the access that has just started, taking
// the length of the last access performed. A reset at a rising clock edge would race the
// sampling of pready or of the streams, so it is moved past the edge.
task automatic place_core_reset(int i);
  realtime at;
  check($realtime == apb_setup_time, $sformatf(
        "stim line %0d: reset placed from %0.3f ns, the access started at %0.3f ns",
        stim[i].line,
        $realtime,
        apb_setup_time
        ));
  at = $realtime + apb_performed_length * stim[i].phase / stim[i].steps;
  repeat (2) begin
    at = clear_of_edge(at, pclk_rise_time, pclk_period_ns);
    at = clear_of_edge(at, clk_rise_time, clk_period_ns);
  end
  #(at - $realtime);
  $display("%t core reset placed %0.3f ns into an access, at %0d/%0d of %0.3f ns", $realtime,
           at - apb_setup_time, stim[i].phase, stim[i].steps, apb_performed_length);
  if (apb_done_time >= apb_setup_time) cover_hit("core_reset_after_access");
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
    if (prev_drain[i] >= 0) wait (drain_state.exists(prev_drain[i]));
    if (last_reset >= 0) wait (reset_state[last_reset] >= 3);
    wait (apb_started > prev_apb[i]);

    if (stim[i].steps > 0) begin
      place_core_reset(i);
    end else begin
      // give the host's read a cycle to get under way, if it comes
      for (int w = 0; w < 64 && !reset_state.exists(i); w++) @(posedge pclk);
      if (reset_state.exists(i)) repeat (2) @(posedge clk);
      if (stim[i].kind == RecResetCore) @(negedge clk);
    end
    if (stim[i].kind == RecResetCore) begin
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
