localparam int AccessTimeout = 2000;
localparam logic [11:0] ApplyEventAddr = 12'h00C;
// clk cycles from the first beat of the last event that can take a timed apply to the read of
// APPLY_EVENT
localparam int ApplySettleCycles = 4;

int unsigned state;
bit busy;
bit core_reset_hit;

// results of the last access
logic [31:0] read_data;
bit read_err;
bit abandoned;
bit refused_by_reset;
bit pready_rose;
longint window_first;
longint window_last;
realtime pready_rise_time;

always @(negedge rst_n) if (busy) core_reset_hit = 1;

always @(pready) if (pready === 1'b1) pready_rise_time = $realtime;

// the bus is driven a little after the edge, so no sampling races it
localparam realtime Hold = 0.1;

task automatic access (bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                       int record);
  int waited;
  abandoned = 0;
  read_err = 0;
  read_data = '0;
  core_reset_hit = !rst_n;
  busy = 1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : 32'(next_random(state));
  pstrb = write ? strb : 4'(next_random(state));
  pprot = 3'(next_random(state));
  if (record >= 0) apb_started = record + 1;
  apb_setup_time = $realtime;
  window_first   = edge_at_or_after(apb_setup_time);
  @(posedge pclk);
  if (!presetn) begin
    abandoned = 1;
  end else begin
    #(Hold);
    penable = 1'b1;
    waited  = 0;
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        abandoned = 1;
        break;
      end
      if (pready) begin
        read_err  = pslverr;
        read_data = prdata;
        break;
      end
      waited++;
      if (waited == AccessTimeout) begin
        fail($sformatf("APB access to %03h hangs", addr));
        abandoned = 1;
        break;
      end
    end
  end
  refused_by_reset = core_reset_hit || !rst_n;
  if (!abandoned) begin
    apb_done_time = $realtime;
    if (!read_err) apb_performed_length = apb_done_time - apb_setup_time;
  end

  // the core performs the access between the setup phase and the rise of pready
  pready_rose = !abandoned && pready_rise_time > apb_setup_time;
  window_last = edge_at_or_before(pready_rose ? pready_rise_time : $realtime);
  #(Hold);
  psel = 1'b0;
  penable = 1'b0;
  busy = 0;
endtask

// edges at which the last completed write can have been performed, one edge once the
// timed applies have fixed the delay
task automatic performed_window(output longint first, output longint last);
  first = window_first;
  last  = window_last;
  if (perform_delay_known() && !abandoned && pready_rose) begin
    first = window_first + perform_delay_low;
    last  = first;
    check(first <= window_last, $sformatf(
          "write performed %0d edges after its setup phase, after the rise of pready",
          perform_delay_low
          ));
  end
endtask

task automatic gap();
  repeat (next_random(state) % 4) @(posedge pclk);
  #(Hold);
endtask

// returns the response; checks only that a refused read gives zero
task automatic read(logic [11:0] addr, output logic [31:0] data, output bit err);
  access (0, addr, '0, 4'hF, -1);
  data = read_data;
  err  = read_err;
  if (!abandoned && read_err)
    check(read_data == 0, $sformatf("refused read of %03h gives %08h", addr, read_data));
endtask


task automatic perform(int i);
  bit write;
  bit expect_err;
  write = stim[i].kind inside {RecWrite, RecWriteAt};
  access (write, stim[i].addr, stim[i].data, 4'hF, i);
  if (abandoned) begin
    cover_hit("apb_reset_in_flight");
    return;
  end
  expect_err = stim[i].err;
  if (refused_by_reset) begin
    expect_err = 1;
    cover_hit("core_reset_in_flight");
  end
  check(read_err == expect_err, $sformatf(
        "stim line %0d: %s %03h gives pslverr %0d, expected %0d",
        stim[i].line,
        write ? "write" : "read",
        stim[i].addr,
        read_err,
        expect_err
        ));
  if (read_err && !write)
    check(read_data == 0, $sformatf(
          "stim line %0d: refused read gives %08h", stim[i].line, read_data));
  if (!read_err && !write)
    check(read_data == stim[i].data, $sformatf(
          "stim line %0d: read %03h gives %08h, expected %08h",
          stim[i].line,
          stim[i].addr,
          read_data,
          stim[i].data
          ));
  if (read_err && expect_err && !refused_by_reset) cover_refusal(write, stim[i].addr, stim[i].data);
  if (!read_err && write) write_performed(i);
  if (!read_err && write && stim[i].addr == AddrControl && stim[i].data[2]) begin
    snapshot_known = 0;
    snapshots_done++;
  end
  if (!read_err && write && stim[i].addr == AddrControl && stim[i].data[1]) begin
    longint first;
    longint last;
    performed_window(first, last);
    cover_hit("counter_clear");
    clear_performed(first, last);
  end
endtask

// after a reset ends: one access in its first pclk cycle, then accesses until
// one started past the bound is performed
task automatic probe(bit core, realtime released);
  realtime bound;
  realtime started;
  logic [31:0] data;
  bit err;
  int attempts;
  string name;
  name = core ? "core" : "APB";
  bound = released + ReadyBoundPclk * pclk_period_ns + ReadyBoundClk * clk_period_ns;
  attempts = 0;
  do begin
    started = $realtime;
    read(AddrId, data, err);
    attempts++;
    if (abandoned) begin
      fail("access after a reset abandoned");
      break;
    end
    if (err) begin
      cover_hit(core ? "pslverr_after_core_reset" : "pslverr_after_apb_reset");
      check(started < bound, $sformatf(
            "access started %0.3f ns after the %s reset ends is refused", started - released, name
            ));
    end else begin
      check(data == IdValue, $sformatf("ID reads %08h after a reset", data));
      if (attempts == 1)
        cover_hit(core ? "first_access_core_reset_ok" : "first_access_apb_reset_ok");
    end
  end while (err && attempts < 100);
  $display("%t %s: %s reset recovery %0.3f ns, %0d accesses", $realtime, TopName, name,
           started - released, attempts);
endtask

// a read that the reset meets on its way; it must be refused or abandoned, and
// its answer must never reach the access after the reset
task automatic in_flight(int i);
  logic [31:0] data;
  bit err;
  wait (upstream_done > prev_upstream[i]);
  @(negedge pclk);
  if (reset_state.exists(i)) return;
  reset_state[i] = 0;
  read(ProbeRegAddr, data, err);
  if (abandoned) begin
    cover_hit("apb_reset_in_flight");
  end else if (refused_by_reset) begin
    cover_hit("core_reset_in_flight");
    check(err, "access in flight at the core reset not refused");
  end
endtask

// A write whose setup phase starts on the first pclk edge IDLE cycles after the first beat of
// the event before it. Events after it do not wait for it. A snapshot or clear is read back as
// a K record is, and an apply by a read of APPLY_EVENT once the two events after it have
// opened, or the one event before the next APB record.
task automatic timed_write(int i);
  realtime due;
  string where;
  counter_vec_t value;
  logic [31:0] data;
  bit ok;
  bit err;
  int last_open;
  int opened;
  timed_apply_t result;
  where = $sformatf("stim line %0d", stim[i].line);
  if (prev_event[i] < 0) begin
    fail($sformatf("%s: a timed write needs an event before it", where));
    return;
  end
  wait (upstream_done > prev_event[i] + 1);
  due = first_beat_time[prev_event[i]] + stim[i].idle * clk_period_ns;
  check($realtime <= due, $sformatf(
        "%s: write due %0.3f ns after the first beat, the host was free only after %0.3f ns",
        where,
        due - first_beat_time[prev_event[i]],
        $realtime - first_beat_time[prev_event[i]]
        ));
  if ($realtime < due) #(due - $realtime);
  @(posedge pclk);
  #(Hold);
  if (stim[i].addr == AddrControl && stim[i].data[2:0] inside {3'b010, 3'b100, 3'b110}) begin
    check(perform_delay_known(), $sformatf(
          "%s: timed counter write before the timed applies have fixed the perform delay", where));
    counters_access(stim[i].data, i, where, 1, value, ok);
    return;
  end

  perform(i);
  if (abandoned || read_err || stim[i].addr != AddrControl || !stim[i].data[0]) return;
  result.line = stim[i].line;
  result.first = window_first;
  result.last = window_last;
  last_open = -1;
  opened = 0;
  for (int j = i + 1; j < stim.size() && stim[j].kind inside {RecEvent, RecBeat}; j++) begin
    if (stim[j].kind == RecEvent && opened < 2) begin
      last_open = j;
      opened++;
    end
  end
  if (last_open >= 0) wait (upstream_done > last_open + 1);
  repeat (ApplySettleCycles) @(posedge clk);
  @(posedge pclk);
  #(Hold);
  read(ApplyEventAddr, data, err);
  result.read_err = err;
  result.apply_event = data;
  timed_applies.push_back(result);
endtask

task automatic run_records();
  realtime ready_by;
  for (int i = 0; i < stim.size(); i++) begin
    case (stim[i].kind)
      RecWrite, RecRead: begin
        wait (upstream_done > prev_upstream[i]);
        @(posedge pclk);
        gap();
        perform(i);
      end
      RecDrain: begin
        wait (upstream_done > prev_upstream[i]);
        drain(i);
        drain_state[i] = 1;
      end
      // a counter record meets the traffic: it starts idle cycles after the
      // first beat of the event before it, and the next event waits for it
      RecCounters: begin
        if (prev_event[i] >= 0) begin
          wait (upstream_done > prev_event[i] + 1);
          while (clk_edge < last_event_edge + stim[i].idle) @(posedge clk);
        end else begin
          repeat (stim[i].idle) @(posedge clk);
        end
        @(posedge pclk);
        gap();
        counter_record(i);
      end
      RecWriteAt: timed_write(i);
      RecResetCore, RecResetApb: begin
        if (stim[i].steps == 0) in_flight(i);
        wait (reset_state.exists(i) && reset_state[i] >= 2);
        probe(stim[i].kind == RecResetCore, reset_release_time);

        // a placed reset is followed by its read-back only once the core must be ready
        if (stim[i].steps > 0) begin
          ready_by = reset_release_time + ReadyBoundPclk * pclk_period_ns +
              ReadyBoundClk * clk_period_ns;
          if ($realtime < ready_by) #(ready_by - $realtime);
        end
        reset_state[i] = 3;
      end
      default: ;
    endcase
    apb_done = i + 1;
  end
endtask

task automatic read_counters(output counter_vec_t value, output bit ok);
  bit err;
  ok = 1;
  for (int c = 0; c < Counters; c++) begin
    read(CounterAddr[c], value[c], err);
    check(!err, $sformatf("read of %s refused", CounterName[c]));
    if (err) ok = 0;
  end
endtask

task automatic sequence_check(string where);
  logic [31:0] data;
  bit err;
  read(AddrSnapshotSeq, data, err);
  check(!err && data == 32'(16'(snapshots_done)), $sformatf(
        "%s: SNAPSHOT_SEQ reads %08h err %0d, expected %04h", where, data, err, 16'(snapshots_done)
        ));
  cover_hit("snapshot_seq");
endtask

// a CONTROL write of snapshot or clear, or none, then every counter register
// and, if asked, SNAPSHOT_SEQ
task automatic counters_access(logic [31:0] control, int record, string where, bit with_sequence,
                               output counter_vec_t value, output bit ok);
  longint first;
  longint last;
  string  value_text;
  string  last_text;
  ok = 0;
  value = '0;
  if (record >= 0) apb_started = record + 1;
  if (control != 0) begin
    access (1, AddrControl, control, 4'hF, record);
    performed_window(first, last);
    check(!abandoned && !read_err, $sformatf("%s: CONTROL write %0h refused", where, control));
    if (abandoned || read_err) return;
    check(pready_rose, $sformatf("%s: pready did not rise to complete the CONTROL write", where));
    if (control[2]) snapshots_done++;
  end
  if (control == ControlClear) begin
    clear_performed(first, last);
    cover_hit("counter_clear");
    if (with_sequence) begin
      gap();
      sequence_check(where);
    end
    ok = 1;
    return;
  end
  if (control == 0 && !snapshot_known) begin
    fail($sformatf("%s: no snapshot known to compare the counter registers with", where));
    return;
  end
  gap();
  read_counters(value, ok);
  if (with_sequence) sequence_check(where);
  if (!ok) return;
  if (control == 0) begin
    value_text = counter_text(value);
    last_text  = counter_text(snapshot_last);
    check(value == snapshot_last, $sformatf(
          "%s: counter registers%s changed without a snapshot from%s", where, value_text, last_text
          ));
    cover_hit("counter_hold");
  end else begin
    snapshot_check(value, first, last, control[1], where);
  end
endtask

// A counter write met by an APB reset. SNAPSHOT_SEQ tells whether it was
// performed, and one that was not is written again, as software would.
task automatic counter_reset_record(int i);
  string where;
  counter_vec_t value;
  logic [31:0] data;
  logic [15:0] previous_seq;
  bit err;
  bit ok;
  bit completed;
  bit performed;
  longint first;
  longint last;
  string value_text;
  string last_text;
  string alternative;
  where = $sformatf("stim line %0d", stim[i].line);
  previous_seq = 16'(snapshots_done);
  access (1, AddrControl, stim[i].data, 4'hF, i);
  first = window_first;
  last = window_last;
  completed = !abandoned;
  if (completed)
    check(!read_err && pready_rose, $sformatf(
          "%s: CONTROL write %0h refused or not completed by a rising pready", where, stim[i].data
          ));

  wait (reset_state.exists(i) && reset_state[i] >= 2);
  probe(0, reset_release_time);
  gap();
  read(AddrSnapshotSeq, data, err);

  // an abandoned write is performed before the core answers the next access, if at all
  if (!completed) last = window_last;
  performed   = !err && data == 32'(previous_seq + 16'd1);
  alternative = completed ? "" : $sformatf(" or %04h", previous_seq);
  check(performed || (!completed && !err && data == 32'(previous_seq)), $sformatf(
        "%s: SNAPSHOT_SEQ reads %08h err %0d after the APB reset, expected %04h%s",
        where,
        data,
        err,
        previous_seq + 16'd1,
        alternative
        ));
  if (!completed) cover_hit("apb_reset_in_flight");
  if (completed) cover_hit("snapshot_reset_completed");
  else if (performed) cover_hit("snapshot_reset_performed");
  else cover_hit("snapshot_reset_lost");

  if (performed) begin
    snapshots_done++;
    gap();
    read_counters(value, ok);
    if (ok) snapshot_check(value, first, last, stim[i].data[1], where);
  end else begin
    if (snapshot_known) begin
      gap();
      read_counters(value, ok);
      value_text = counter_text(value);
      last_text  = counter_text(snapshot_last);
      if (ok)
        check(value == snapshot_last, $sformatf(
              "%s: counter registers%s changed by a write that was not performed, from%s",
              where,
              value_text,
              last_text
              ));
    end
    gap();
    counters_access(stim[i].data, -1, where, 1, value, ok);
  end
  reset_state[i] = 3;
endtask

task automatic counter_record(int i);
  counter_vec_t value;
  bit ok;
  if (stim[i].cycles > 0) counter_reset_record(i);
  else counters_access(stim[i].data, i, $sformatf("stim line %0d", stim[i].line), 1, value, ok);
endtask

// a write with partial strobes must be refused and change nothing
task automatic strobe_check();
  logic [31:0] data;
  bit err;
  @(negedge pclk);
  access (1, ProbeRegAddr, StrobeData, 4'h7, -1);
  check(read_err, "write with pstrb 0111 not refused");
  if (read_err) cover_hit("pslverr_strobe");
  read(ProbeRegAddr, data, err);
  check(!err && data == ProbeRegReset, $sformatf(
        "%s reads %08h after a refused write", ProbeRegName, data));
endtask

initial begin
  int unsigned seed;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  pprot = '0;
  busy = 0;
  seed = 1;
  void'($value$plusargs("seed=%d", seed));
  state = seed_state(seed, 7);
end
