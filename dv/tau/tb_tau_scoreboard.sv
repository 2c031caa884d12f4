`timescale 1ns / 1ps

module tb_tau_scoreboard
  import tb_replay_pkg::*;
  import tb_tau_pkg::*;
#(
    parameter int unsigned PARTICLES = 128,
    parameter int unsigned LIST = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_tvalid,
    input logic                  s_tready,
    input logic [         127:0] s_tdata,
    input logic                  s_tlast,
    input logic                  m_tvalid,
    input logic                  m_tready,
    input logic [         127:0] m_tdata,
    input logic                  m_tlast,
    input logic [TuserWidth-1:0] m_tuser
);

  localparam int SettleCycles = 16;
  localparam int DrainQuiet = 300;
  localparam int DrainTimeout = 200000;
  localparam string FirstBeatName = "first beat";
  localparam string FirstBeatCover = "first_beat_back_to_back";
  localparam string ProcessingCover = "core_reset_in_processing";
  localparam int NearCycles = 16;
  localparam int EventBeats = LIST;
  localparam int TauBeats = LIST / 2;

  // every particle accepted since the core reset, in arrival order
  particle_t seen[$];
  logic [15:0] tau_pt_before;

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
      particle.bits = data[64*w+:43];
      particle.pt   = int'(data[64*w+:16]);
      particle.eta  = int'($signed(data[64*w+16+:12]));
      particle.phi  = int'($signed(data[64*w+28+:11]));
      particle.kind = int'(data[64*w+39+:3]);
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

  // the case's records of an event against the testbench's own taus of the particles it saw
  function automatic void record_check(int seq, out_rec_t exp);
    reference_t own;
    string where;
    int differ;
    logic [63:0] own_word;
    longint own_sum;
    longint own_isolation;
    where = $sformatf("event %0d (seq %0d)", events[seq].event_index, seq);
    check(exp.epoch == epoch_now && exp.seq == (seq & 16'hFFFF), $sformatf(
          "%s: the case gives seq %0d of epoch %0d, the testbench counts %0d of epoch %0d",
          where,
          exp.seq,
          exp.epoch,
          seq,
          epoch_now
          ));
    taus_of(seen, events[seq].first_word, events[seq].words, event_cfg[events[seq].event_index],
            PARTICLES, LIST, own);
    check(
        exp.particles_in == events[seq].words && exp.overlong == events[seq].overlong &&
            exp.below_cut == own.below_cut && exp.truncated == own.truncated &&
            exp.stored == own.stored && exp.kept == own.stored &&
            exp.particles_flag == (own.truncated > 0) &&
            exp.seeds_in == own.seeds_in && exp.seeds_truncated == own.seeds_truncated &&
            exp.seeds_flag == (own.seeds_truncated > 0) && exp.taus == own.taus &&
            exp.seeds_cleaned == own.seeds_cleaned && exp.taus_isolated == own.taus_isolated &&
            exp.targets_in == own.targets_in && exp.targets_truncated == own.targets_truncated &&
            exp.targets_flag == (own.targets_truncated > 0) &&
            exp.targets_kept == own.targets_kept && exp.targets_isolated == own.targets_isolated,
        $sformatf(
        "%s: the case gives counts %0d %0d %0d %0d, %0d %0d %0d %0d %0d, %0d %0d %0d %0d, flags %0d %0d %0d %0d; the testbench %0d %0d %0d %0d, %0d %0d %0d %0d %0d, %0d %0d %0d %0d, flags %0d",
        where,
        exp.particles_in,
        exp.below_cut,
        exp.truncated,
        exp.stored,
        exp.seeds_in,
        exp.seeds_truncated,
        exp.taus,
        exp.seeds_cleaned,
        exp.taus_isolated,
        exp.targets_in,
        exp.targets_truncated,
        exp.targets_kept,
        exp.targets_isolated,
        exp.overlong,
        exp.particles_flag,
        exp.seeds_flag,
        exp.targets_flag,
        events[seq].words,
        own.below_cut,
        own.truncated,
        own.stored,
        own.seeds_in,
        own.seeds_truncated,
        own.taus,
        own.seeds_cleaned,
        own.taus_isolated,
        own.targets_in,
        own.targets_truncated,
        own.targets_kept,
        own.targets_isolated,
        events[seq].overlong
        ));
    differ = -1;
    for (int w = 0; w < 2 * LIST && differ < 0; w++) begin
      own_word = w < LIST ? own.tau_words[w] : own.target_words[w-LIST];
      own_sum = w < LIST ? own.tau_sums[w] : 0;
      own_isolation = w < LIST ? own.tau_isolations[w] : own.target_isolations[w-LIST];
      if (out_words_exp[exp.first_word+w] != own_word || out_sums_exp[exp.first_word+w] != own_sum ||
          out_isolations_exp[exp.first_word+w] != own_isolation)
        differ = w;
    end
    if (differ >= 0)
      fail($sformatf(
           "%s: the case gives %s %0d as %016h (pt %0d isolation %0d), the testbench computes %016h (%0d %0d)",
           where,
           differ < LIST ? "tau" : "target",
           differ < LIST ? differ : differ - LIST,
           out_words_exp[exp.first_word+differ],
           out_sums_exp[exp.first_word+differ],
           out_isolations_exp[exp.first_word+differ],
           own_word,
           own_sum,
           own_isolation
           ));
    else pass();
    if (events[seq].words == 0) cover_hit("event_empty");
    if (own.stored == PARTICLES) cover_hit("event_full");
    if (own.taus == 0) cover_hit("event_no_tau");
    if (own.targets_kept == 0) cover_hit("event_no_target");
    if (exp.particles_flag) cover_hit("event_particles_truncated");
    if (exp.seeds_flag) cover_hit("event_seeds_truncated");
    if (exp.targets_flag) cover_hit("event_targets_truncated");
    if (exp.overlong) cover_hit("event_overlong");
  endfunction

  function automatic counter_vec_t claim_counts(out_rec_t exp, bit dropped);
    if (dropped && exp.taus > 0) cover_hit("drop_with_taus");
    if (dropped && exp.targets_kept > 0) cover_hit("drop_with_targets");
    return retire_counts(exp, dropped);
  endfunction

  function automatic void expected_beat(out_rec_t exp, int beat, output logic [127:0] data,
                                        output logic [TuserWidth-1:0] tuser);
    tuser = {exp.targets_flag, exp.seeds_flag, exp.particles_flag, exp.overlong, 16'(exp.seq)};
    data  = {out_words_exp[exp.first_word+2*beat+1], out_words_exp[exp.first_word+2*beat]};
  endfunction

  // Own rules of the beat as the block sent it: taus leave in descending pt, and every
  // target word carries bits 42:0 of a particle of its event.
  function automatic void beat_seen(int seq, int beat, logic [127:0] data);
    logic [63:0] word;
    bit found;
    if (beat == 0) tau_pt_before = 16'hFFFF;
    for (int w = 0; w < 2; w++) begin
      word = data[64*w+:64];
      if (beat < TauBeats) begin
        check(word[15:0] <= tau_pt_before, $sformatf(
              "event %0d beat %0d: tau pt %0d after %0d", seq, beat, word[15:0], tau_pt_before));
        tau_pt_before = word[15:0];
        if (word[15:0] != 0) cover_hit("tau_sent");
      end else if (word != 0) begin
        found = 0;
        for (int i = 0; i < events[seq].words && !found; i++)
        if (seen[events[seq].first_word+i].bits == word[42:0]) found = 1;
        check(found, $sformatf(
              "event %0d beat %0d: target %016h is no particle of the event", seq, beat, word));
        cover_hit("target_sent");
      end
    end
    if (data[15:0] != 0 && data[79:64] == 0) cover_hit("beat_half_null");
  endfunction

endmodule
