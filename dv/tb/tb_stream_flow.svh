// the first beat of an event comes at its fixed cycle, or right after the previous event's last beat
function automatic void latency_check();
  int seq;
  longint due;
  first_valid_seen = 1;
  if (out_order.size() == 0) return;
  seq = out_order[0];
  due = events[seq].t0 + FirstOutCycles;
  if (last_out_edge + 1 > due) begin
    due = last_out_edge + 1;
    cover_hit(FirstBeatCover);
  end else begin
    if (latency_count == 0 || edge_count - events[seq].t0 < latency_min)
      latency_min = int'(edge_count - events[seq].t0);
    if (latency_count == 0 || edge_count - events[seq].t0 > latency_max)
      latency_max = int'(edge_count - events[seq].t0);
    latency_count++;
  end
  check(edge_count == due, $sformatf(
        "event %0d: %s presented at cycle %0d, expected %0d",
        seq,
        FirstBeatName,
        edge_count - events[seq].t0,
        due - events[seq].t0
        ));
endfunction

always @(posedge clk) begin
  edge_count <= edge_count + 1;
  clk_edge = edge_count;
  clk_edge_time = $realtime;
  if (!rst_n) begin
    if (!in_reset && started) begin
      epoch_now++;
      restart();
    end
    in_reset = 1;
    settled  = 0;
    if (started) begin
      if (s_tready !== 1'b0) fail("s_axis_tready high in reset");
      if (m_tvalid !== 1'b0) fail("m_axis_tvalid high in reset");
    end
  end else begin
    if (in_reset) begin
      in_reset = 0;
      started = 1;
      release_edge = edge_count;
    end
    if (!settled) begin
      if (s_tready === 1'b1) settled = 1;
      else if (edge_count - release_edge > SettleCycles) begin
        fail($sformatf(
             "s_axis_tready low %0d cycles after the core reset", edge_count - release_edge));
        settled = 1;
      end
    end

    // upstream link, with the forced close at the end of cycle 85
    if (in_state == InOpen && edge_count - prev_t0 >= WindowCycles) begin
      events[current_index].overlong = 1;
      cover_hit("overlong_input");
      in_state = InDiscard;
    end
    if (s_tvalid && (!last_s_tvalid || last_s_handshake)) offer_edge = edge_count;
    if (in_state == InOpen && !s_tvalid) cover_hit("input_gap");
    if ($isunknown(s_tready)) fail("s_axis_tready unknown");
    if (in_state == InWaitFirst && have_prev && edge_count - prev_t0 < SlotCycles) begin
      if (s_tvalid && s_tready) fail("first beat accepted before cycle 86 of the previous event");
      if (s_tvalid && !s_tready) cover_hit("first_beat_held");
    end else if (settled && s_tready !== 1'b1) begin
      fail($sformatf("s_axis_tready low outside the hold-off (%s)", in_state.name()));
    end
    if (s_tvalid && s_tready === 1'b1) input_beat();
    last_s_tvalid = s_tvalid;
    last_s_handshake = s_tvalid && s_tready;

    // output stream
    if ($isunknown(m_tvalid)) fail("m_axis_tvalid unknown");
    if (last_m_tvalid && !last_m_tready) begin
      if (!(m_tvalid === 1'b1 && m_tdata === last_m_tdata && m_tlast === last_m_tlast &&
            m_tuser === last_m_tuser))
        fail("output beat changed or withdrawn before it was taken");
    end
    if (expect_valid && m_tvalid !== 1'b1)
      fail($sformatf("event %0d: gap between beats with the consumer ready", out_seq));
    expect_valid = 0;
    if (m_tvalid === 1'b1 && !out_active && !first_valid_seen) latency_check();
    if (m_tvalid === 1'b1 && !m_tready) cover_hit("output_backpressure");
    if (m_tvalid === 1'b1 && m_tready) begin
      if ($isunknown({m_tdata, m_tlast, m_tuser})) fail("output beat has unknown bits");
      output_beat();
      expect_valid = !m_tlast;
    end
    last_m_tvalid = m_tvalid === 1'b1;
    last_m_tready = m_tready;
    last_m_tdata  = m_tdata;
    last_m_tlast  = m_tlast;
    last_m_tuser  = m_tuser;

    // a slot freed by this cycle's last beat can take this cycle's claim
    if (claim_next < event_count && events[claim_next].t0 + ClaimCycles <= edge_count) claim();
    if (retire_next < claim_next && events[retire_next].t0 + RetireCycles <= edge_count) retire();
    while (applies_resolved < timed_applies.size()) begin
      resolve_apply(timed_applies[applies_resolved]);
      applies_resolved++;
    end
  end

  // drain service for the stimulus
  if (drain_request > drain_ack) begin
    drain_total++;
    if (pending == 0 && claim_next == event_count && !out_active && m_tvalid !== 1'b1 && rst_n)
      drain_wait++;
    else drain_wait = 0;
    if (drain_wait >= DrainQuiet) begin
      drain_ack   = drain_request;
      drain_wait  = 0;
      drain_total = 0;
      cover_hit("drain");
    end else if (drain_total >= DrainTimeout) begin
      fail($sformatf(
           "drain: %0d events never left (next expected %0d)",
           pending,
           out_order.size() > 0 ? out_order[0] : -1
           ));
      events_forgotten += out_order.size();
      out_order.delete();
      occupied = 0;
      pending = 0;
      drain_ack = drain_request;
      drain_wait = 0;
      drain_total = 0;
    end
  end
end
