`timescale 1ns / 1ps

module tb_jet_scoreboard
  import tb_replay_pkg::*;
  import tb_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = 128,
    parameter int unsigned JETS = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_tvalid,
    input logic         s_tready,
    input logic [127:0] s_tdata,
    input logic         s_tlast,
    input logic         m_tvalid,
    input logic         m_tready,
    input logic [127:0] m_tdata,
    input logic         m_tlast,
    input logic [ 18:0] m_tuser
);

  localparam int SettleCycles = 16;
  localparam int DrainQuiet = 300;
  localparam int DrainTimeout = 200000;
  localparam string FirstBeatName = "first beat";
  localparam string FirstBeatCover = "first_beat_back_to_back";
  localparam int NearCycles = 16;
  localparam int EventBeats = JETS / 2;
  localparam int TuserWidth = 19;
  localparam string ProcessingCover = "core_reset_in_clustering";

  // every particle accepted since the core reset, in arrival order
  particle_t seen[$];

  `include "tb_event_flow.svh"

  function automatic void words_restart();
    seen.delete();
  endfunction

  function automatic int words_stored();
    return seen.size();
  endfunction

  function automatic void store_words(int seq, logic [127:0] data);
    particle_t particle;
    for (int w = 0; w < 2; w++) begin
      if (data[64*w+:16] == 0) begin
        cover_hit("null_word");
        continue;
      end
      particle.pt = int'(data[64*w+:16]);
      particle.eta = int'($signed(data[64*w+16+:12]));
      particle.phi = int'($signed(data[64*w+28+:11]));
      particle.arrival = events[seq].words;
      seen.push_back(particle);
      events[seq].words++;
    end
  endfunction

  function automatic counter_vec_t discard_counts(int particles);
    counter_vec_t counts;
    counts = '0;
    counts[CounterParticlesIn] = 32'(particles);
    counts[CounterParticlesDiscarded] = 32'(particles);
    return counts;
  endfunction

  // the case's records of an event against the testbench's own jets of the particles it saw
  function automatic void record_check(int seq, out_rec_t exp);
    reference_t own;
    string where;
    int words_differ;
    where = $sformatf("event %0d (seq %0d)", events[seq].event_index, seq);
    check(exp.epoch == epoch_now && exp.seq == (seq & 16'hFFFF), $sformatf(
          "%s: the case gives seq %0d of epoch %0d, the testbench counts %0d of epoch %0d",
          where,
          exp.seq,
          exp.epoch,
          seq,
          epoch_now
          ));
    jets_of(seen, events[seq].first_word, events[seq].words, event_cfg[events[seq].event_index],
            CANDIDATES, JETS, own);
    check(
        exp.particles_in == events[seq].words && exp.overlong == events[seq].overlong &&
            exp.below_cut == own.below_cut && exp.particles_truncated == own.truncated &&
            exp.truncated == (own.truncated > 0) && exp.clustered == own.clustered &&
            exp.unclustered == own.unclustered && exp.kept == own.kept &&
            exp.jets_found == own.jets_found && exp.seeds_left == own.seeds_left,
        $sformatf(
        "%s: the case gives in %0d below %0d truncated %0d %0d clustered %0d unclustered %0d kept %0d jets %0d flags %0d %0d, the testbench %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        where,
        exp.particles_in,
        exp.below_cut,
        exp.particles_truncated,
        exp.truncated,
        exp.clustered,
        exp.unclustered,
        exp.kept,
        exp.jets_found,
        exp.overlong,
        exp.seeds_left,
        events[seq].words,
        own.below_cut,
        own.truncated,
        own.clustered,
        own.unclustered,
        own.kept,
        own.jets_found,
        events[seq].overlong,
        own.seeds_left
        ));
    words_differ = -1;
    for (int r = 0; r < JETS; r++) begin
      if (out_words_exp[exp.first_word+r] != own.words[r] ||
          out_sums_exp[exp.first_word+r] != own.sums[r]) begin
        words_differ = r;
        break;
      end
    end
    check(words_differ < 0, $sformatf(
          "%s: the case gives rank %0d as %016h of pt %0d, the testbench computes %016h of %0d",
          where,
          words_differ,
          words_differ >= 0 ? out_words_exp[exp.first_word+words_differ] : '0,
          words_differ >= 0 ? out_sums_exp[exp.first_word+words_differ] : 0,
          words_differ >= 0 ? own.words[words_differ] : '0,
          words_differ >= 0 ? own.sums[words_differ] : 0
          ));
    if (events[seq].words == 0) cover_hit("event_empty");
    if (own.kept == CANDIDATES) cover_hit("event_full");
    if (own.jets_found == 0) cover_hit("event_no_jet");
    if (own.jets_found > 0 && own.jets_found < JETS) cover_hit("event_null_jets");
    if (exp.truncated) cover_hit("event_truncated");
    if (exp.overlong) cover_hit("event_overlong");
  endfunction

  // a dropped event counts its jets as dropped instead of sent
  function automatic counter_vec_t claim_counts(out_rec_t exp, bit dropped);
    counter_vec_t counts;
    counts = retire_counts(exp);
    if (dropped) begin
      counts[CounterEventsDropped] = counts[CounterEventsOut];
      counts[CounterJetsDropped] = counts[CounterJetsSent];
      counts[CounterEventsOut] = 0;
      counts[CounterJetsSent] = 0;
      if (exp.jets_found > 0) cover_hit("drop_with_jets");
    end
    return counts;
  endfunction

  function automatic void expected_beat(out_rec_t exp, int beat, output logic [127:0] data,
                                        output logic [TuserWidth-1:0] tuser);
    tuser = {exp.seeds_left, exp.overlong, exp.truncated, 16'(exp.seq)};
    data  = {out_words_exp[exp.first_word+2*beat+1], out_words_exp[exp.first_word+2*beat]};
  endfunction

  function automatic void beat_seen(int seq, int beat, logic [127:0] data);
    if (data[15:0] != 0 && data[79:64] == 0) cover_hit("beat_half_null");
  endfunction

endmodule
