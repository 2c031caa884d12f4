`timescale 1ns / 1ps

package tb_jet_pkg;

  import tb_replay_pkg::*;

  typedef struct {
    int cone_r2;
    int seed_pt;
    int constituent_pt;
  } cfg_t;

  // one particle as the testbench saw it accepted
  typedef struct {
    int pt;
    int eta;
    int phi;
    int arrival;
  } particle_t;

  // records of expect.txt, one entry an event
  typedef struct {
    int event_index;
    int epoch;
    int seq;
    bit truncated;
    bit overlong;
    bit seeds_left;
    int kept;
    int first_word;
    int words;
    bit have_counts;
    int particles_in;
    int below_cut;
    int particles_truncated;
    int clustered;
    int unclustered;
    int jets_found;
  } out_rec_t;

  // register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrControl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrApplyEvent = 12'h00C;
  localparam logic [11:0] AddrConeR2 = 12'h010;
  localparam logic [11:0] AddrSeedPt = 12'h014;
  localparam logic [11:0] AddrConstituentPt = 12'h018;
  localparam logic [11:0] AddrSnapshotSeq = 12'h118;
  localparam logic [31:0] IdValue = 32'h4C4A_0100;
  localparam logic [31:0] ControlApply = 32'h1;
  localparam int ConeR2Reset = 8404;
  localparam int SeedPtReset = 20;
  localparam int ConstituentPtReset = 4;

  localparam int Counters = 15;
  string CounterName[Counters] = '{
      "EVENTS_IN",
      "EVENTS_OUT",
      "EVENTS_DROPPED",
      "EVENTS_OVERLONG",
      "EVENTS_TRUNCATED",
      "EVENTS_SEEDS_LEFT",
      "JETS_FOUND",
      "PARTICLES_IN",
      "PARTICLES_BELOW_CUT",
      "PARTICLES_TRUNCATED",
      "PARTICLES_DISCARDED",
      "PARTICLES_CLUSTERED",
      "PARTICLES_UNCLUSTERED",
      "JETS_SENT",
      "JETS_DROPPED"
  };
  localparam int CounterEventsIn = 0;
  localparam int CounterEventsOut = 1;
  localparam int CounterEventsDropped = 2;
  localparam int CounterEventsOverlong = 3;
  localparam int CounterEventsTruncated = 4;
  localparam int CounterEventsSeedsLeft = 5;
  localparam int CounterJetsFound = 6;
  localparam int CounterParticlesIn = 7;
  localparam int CounterParticlesBelowCut = 8;
  localparam int CounterParticlesTruncated = 9;
  localparam int CounterParticlesDiscarded = 10;
  localparam int CounterParticlesClustered = 11;
  localparam int CounterParticlesUnclustered = 12;
  localparam int CounterJetsSent = 13;
  localparam int CounterJetsDropped = 14;
  localparam logic [11:0] CounterAddr[Counters] = '{
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h114,
      12'h11C,
      12'h120,
      12'h124,
      12'h128,
      12'h12C,
      12'h130,
      12'h134,
      12'h138,
      12'h13C
  };

  // schedule figures of the interface specification
  localparam int SlotCycles = 86;
  localparam int WindowCycles = 86;
  localparam int ClaimCycles = 180;
  localparam int RetireCycles = 181;
  localparam int FirstOutCycles = 182;
  localparam int BeatCountCycles = 3;
  localparam int ReadyBoundPclk = 16;
  localparam int ReadyBoundClk = 16;

  // arithmetic of the jet word
  localparam int PhiHalfTurn = 720;
  localparam int PhiTurn = 1440;
  localparam int PtLimit = 65535;
  localparam int RecipEntries = 512;

  localparam int MaxJets = 16;

  // what the testbench itself computes for one event, by the arithmetic specification
  typedef struct {
    int below_cut;
    int kept;
    int truncated;
    int clustered;
    int unclustered;
    int jets_found;
    bit seeds_left;
    logic [63:0] words[MaxJets];
    longint sums[MaxJets];
  } reference_t;

  `include "tb_counter_timeline.svh"

  // a group of expect.txt that holds only if the timed apply of stim line LINE is taken by
  // the event with sequence number TAKER
  typedef struct {
    int line;
    int taker;
    out_rec_t out;
  } variant_t;

  // case contents
  int case_candidates;
  int case_jets;
  cfg_t event_cfg[int];
  cfg_t event_cfg_late[int];
  out_rec_t out_exp[int];
  logic [63:0] out_words_exp[$];
  longint out_sums_exp[$];
  int discard_exp[int];
  variant_t variants[$];
  int variant_wait[int];

  `include "tb_expect_lines.svh"

  function automatic cfg_t cfg_default();
    cfg_t cfg;
    cfg.cone_r2 = ConeR2Reset;
    cfg.seed_pt = SeedPtReset;
    cfg.constituent_pt = ConstituentPtReset;
    return cfg;
  endfunction

  // a staged register written with the data that the model accepted
  function automatic void cfg_write(ref cfg_t cfg, input logic [11:0] addr, logic [31:0] data);
    case (addr)
      AddrConeR2: cfg.cone_r2 = int'(data[16:0]);
      AddrSeedPt: cfg.seed_pt = int'(data[15:0]);
      AddrConstituentPt: cfg.constituent_pt = int'(data[15:0]);
      default: ;
    endcase
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    for (int i = 0; i < Counters; i++) if (CounterAddr[i] == addr) return 1;
    return 0;
  endfunction

  function automatic int recip(int f);
    return ((1 << 27) + 1025 + 2 * f) / (2 * (1025 + 2 * f));
  endfunction

  function automatic int phi_wrap(int value);
    if (value >= PhiHalfTurn) return value - PhiTurn;
    if (value < -PhiHalfTurn) return value + PhiTurn;
    return value;
  endfunction

  function automatic int floor_log2(longint value);
    int e;
    e = 0;
    while ((value >> (e + 1)) != 0) e++;
    return e;
  endfunction

  // mean offset of a moment about the seed, through the reciprocal of the pt sum
  function automatic longint mean_offset(longint moment, longint sum);
    int e;
    int f;
    e = floor_log2(sum);
    f = int'(((sum << (22 - e)) >> 13) - 512);
    return (moment * recip(f) + (longint'(1) << (e + 15))) >>> (e + 16);
  endfunction

  // kept particles, cone loop, axis and rank of one event
  function automatic void jets_of(const ref particle_t particles[$], input int first, int count,
                                  cfg_t cfg, int candidates, int jets, output reference_t result);
    particle_t kept[$];
    bit used[$];
    longint sum_pt[MaxJets];
    longint sum_eta[MaxJets];
    longint sum_phi[MaxJets];
    longint sum_up[MaxJets];
    longint sum_down[MaxJets];
    int members[MaxJets];
    int seed_eta[MaxJets];
    int seed_phi[MaxJets];
    int order[$];
    int passing;
    int position;
    int seed;
    int deta;
    int dphi;
    int raw;
    int dr2;
    int phi;
    longint moment_eta;
    longint moment_phi;
    longint pt;
    longint word_eta;
    longint turn;
    particle_t particle;

    result = '{default: 0};
    foreach (result.words[j]) begin
      result.words[j] = '0;
      result.sums[j]  = 0;
    end

    // cut, then a stable order by pt, highest first
    passing = 0;
    for (int i = first; i < first + count; i++) begin
      particle = particles[i];
      if (particle.pt < cfg.constituent_pt) begin
        result.below_cut++;
        cover_hit("particle_below_cut");
        continue;
      end
      if (particle.pt == cfg.constituent_pt) cover_hit("particle_at_cut");
      if (particle.phi < -PhiHalfTurn || particle.phi >= PhiHalfTurn) cover_hit("phi_illegal");
      if (particle.eta == -2048 || particle.eta == 2047) cover_hit("eta_edge");
      passing++;
      position = kept.size();
      while (position > 0 && kept[position-1].pt < particle.pt) position--;
      kept.insert(position, particle);
    end
    result.kept = passing < candidates ? passing : candidates;
    result.truncated = passing - result.kept;
    if (result.truncated > 0 && kept[result.kept].pt == kept[result.kept-1].pt)
      cover_hit("truncated_at_equal_pt");
    while (kept.size() > result.kept) void'(kept.pop_back());
    for (int i = 1; i < kept.size(); i++) if (kept[i].pt == kept[i-1].pt) cover_hit("pt_tie_kept");
    foreach (kept[i]) used.push_back(0);

    // cone loop
    for (int k = 0; k < jets; k++) begin
      sum_pt[k] = 0;
      sum_eta[k] = 0;
      sum_phi[k] = 0;
      sum_up[k] = 0;
      sum_down[k] = 0;
      members[k] = 0;
      seed = -1;
      foreach (kept[i]) begin
        if (!used[i]) begin
          seed = i;
          break;
        end
      end
      if (seed < 0) break;
      if (kept[seed].pt < cfg.seed_pt) begin
        cover_hit("seed_below_threshold");
        break;
      end
      if (kept[seed].pt == cfg.seed_pt) cover_hit("seed_at_threshold");
      seed_eta[k] = kept[seed].eta;
      seed_phi[k] = kept[seed].phi;
      foreach (kept[i]) begin
        if (used[i]) continue;
        deta = kept[i].eta - seed_eta[k];
        raw  = kept[i].phi - seed_phi[k];
        dphi = phi_wrap(raw);
        dr2  = deta * deta + dphi * dphi;
        if (dr2 > cfg.cone_r2) continue;
        if (dr2 == cfg.cone_r2) cover_hit("particle_at_cone_edge");
        used[i] = 1;
        members[k]++;
        sum_pt[k] += kept[i].pt;
        sum_eta[k] += longint'(kept[i].pt) * kept[i].eta;
        sum_phi[k] += longint'(kept[i].pt) * kept[i].phi;
        if (raw < -PhiHalfTurn) begin
          sum_up[k] += kept[i].pt;
          cover_hit("wrap_up");
        end
        if (raw >= PhiHalfTurn) begin
          sum_down[k] += kept[i].pt;
          cover_hit("wrap_down");
        end
      end
      result.jets_found++;
      result.clustered += members[k];
      if (members[k] == 1) cover_hit("jet_one_particle");
      if (members[k] == kept.size() && members[k] > 1) cover_hit("jet_takes_all");
    end
    result.unclustered = kept.size() - result.clustered;
    foreach (kept[i]) if (!used[i] && kept[i].pt >= cfg.seed_pt) result.seeds_left = 1;

    // rank by the full pt sum, the earlier jet first on a tie
    for (int k = 0; k < result.jets_found; k++) begin
      position = order.size();
      while (position > 0 && sum_pt[order[position-1]] < sum_pt[k]) position--;
      if (position > 0 && sum_pt[order[position-1]] == sum_pt[k]) cover_hit("rank_tie");
      order.insert(position, k);
    end

    // axis and word of each found jet
    foreach (order[r]) begin
      int k;
      k = order[r];
      turn = longint'(PhiTurn) * (sum_up[k] - sum_down[k]);
      moment_eta = sum_eta[k] - longint'(seed_eta[k]) * sum_pt[k];
      moment_phi = sum_phi[k] - longint'(seed_phi[k]) * sum_pt[k] + turn;
      word_eta = seed_eta[k] + mean_offset(moment_eta, sum_pt[k]);
      phi = seed_phi[k] + int'(mean_offset(moment_phi, sum_pt[k]));
      if (phi != phi_wrap(phi)) cover_hit("jet_phi_wrapped");
      phi = phi_wrap(phi);
      pt  = sum_pt[k] > PtLimit ? PtLimit : sum_pt[k];
      if (sum_pt[k] > PtLimit) cover_hit("jet_saturated");
      if (word_eta < -2048 || word_eta > 2047 || phi < -PhiHalfTurn || phi >= PhiHalfTurn)
        fail($sformatf("the testbench's jet %0d leaves its field: eta %0d phi %0d", k, word_eta, phi
             ));
      result.sums[r] = sum_pt[k];
      result.words[r] = {
        16'd0, 1'(sum_pt[k] > PtLimit), 8'(members[k]), 11'(phi), 12'(word_eta), 16'(pt)
      };
    end
    if (result.jets_found == jets) cover_hit("jets_all_found");
    if (result.seeds_left) cover_hit("seeds_left");
    if (cfg.cone_r2 <= 525) cover_hit("cone_smallest");
    if (cfg.cone_r2 >= 52525) cover_hit("cone_largest");
  endfunction

  // the header names the build that the case was written for
  function automatic void read_header(string line, string path);
    int position;
    int candidate_count;
    int jet_count;
    for (position = 0; position + 11 < line.len(); position++)
    if (line.substr(position, position + 10) == "candidates ") break;
    if (position + 11 >= line.len()) begin
      fail($sformatf("%s: the header '%s' names no build", path, line));
      return;
    end
    if ($sscanf(
            line.substr(
                position, line.len() - 1
            ),
            "candidates %d, jets %d",
            candidate_count,
            jet_count
        ) == 2) begin
      case_candidates = candidate_count;
      case_jets = jet_count;
    end else begin
      fail($sformatf("%s: cannot parse the header '%s'", path, line));
    end
  endfunction

  // the configuration that each event meets, from the writes that the model accepted
  function automatic bit read_jet_stim(string path);
    cfg_t staged;
    cfg_t active;
    cfg_t late;
    bit   late_known;
    bit   opened;
    opened = read_stim(path, 1);
    if (case_header != "") read_header(case_header, path);
    else fail($sformatf("%s: no '# case' header", path));
    staged = cfg_default();
    active = cfg_default();
    late_known = 0;
    foreach (stim[i]) begin
      case (stim[i].kind)
        RecWrite, RecWriteAt: begin
          if (!stim[i].err && stim[i].addr == AddrControl && stim[i].data[0]) begin
            // the first event after a timed apply keeps the old configuration if it takes it late
            late = active;
            late_known = stim[i].kind == RecWriteAt;
            active = staged;
          end else if (!stim[i].err) begin
            cfg_write(staged, stim[i].addr, stim[i].data);
          end
        end
        RecEvent: begin
          event_cfg[stim[i].seq] = active;
          if (late_known) event_cfg_late[stim[i].seq] = late;
          late_known = 0;
        end
        RecResetCore: begin
          staged = cfg_default();
          active = cfg_default();
          late_known = 0;
        end
        default: ;
      endcase
    end
    return opened;
  endfunction

  // a finished group of expect.txt, under a Y record or on its own
  function automatic void add_group(out_rec_t out, bit is_variant, int line, int taker,
                                    int words_left, string where);
    if (words_left != 0)
      fail($sformatf("%s: event %0d lacks %0d jet words", where, out.event_index, words_left));
    if (!out.have_counts)
      fail($sformatf("%s: event %0d lacks its C record", where, out.event_index));
    if (is_variant) begin
      variants.push_back('{line, taker, out});
      variant_wait[out.event_index] = line;
    end else if (out_exp.exists(out.event_index)) begin
      fail($sformatf("%s: event %0d has two O records", where, out.event_index));
    end else begin
      out_exp[out.event_index] = out;
    end
  endfunction

  // J, C and A records belong to the O record before them, and a Y record to the group after it
  function automatic bit read_expect(string path, int jets);
    string line;
    string token;
    string lines[$];
    int numbers[$];
    int shifts[$];
    string where;
    int items;
    int epoch;
    int words_left;
    int stim_line;
    int discarded;
    int number[6];
    logic [63:0] word;
    longint sum;
    out_rec_t out;
    bit have_group;
    bit is_variant;
    bit next_variant;
    int variant_line;
    int variant_taker;
    int next_line;
    int next_taker;

    if (!expect_lines(path, lines, numbers, shifts)) return 0;
    epoch = 0;
    words_left = 0;
    have_group = 0;
    is_variant = 0;
    next_variant = 0;
    variant_line = 0;
    variant_taker = 0;
    foreach (lines[k]) begin
      line  = lines[k];
      where = $sformatf("%s:%0d", path, numbers[k]);
      void'(first_token(line, token));
      items = 0;
      if (token inside {"X", "O", "Y"} && have_group) begin
        add_group(out, is_variant, variant_line, variant_taker, words_left, where);
        have_group = 0;
        words_left = 0;
      end
      case (token)
        "X": begin
          epoch++;
          items = 1;
        end
        "Y": begin
          items = $sscanf(line, "%s %d %d", token, next_line, next_taker) - 2;
          next_variant = items == 1;
        end
        "O": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d %d",
              token,
              number[0],
              number[1],
              number[2],
              number[3],
              number[4],
              number[5]
          ) - 6;
          if (items == 1) begin
            out = '{default: 0};
            out.event_index = number[0] + shifts[k];
            out.epoch = epoch;
            out.seq = (number[1] + shifts[k]) & 16'hFFFF;
            out.truncated = number[2] != 0;
            out.overlong = number[3] != 0;
            out.seeds_left = number[4] != 0;
            out.kept = number[5];
            out.first_word = out_words_exp.size();
            words_left = jets;
            have_group = 1;
            is_variant = next_variant;
            variant_line = next_line;
            variant_taker = next_taker;
            next_variant = 0;
          end
        end
        "J": begin
          items = $sscanf(line, "%s %h %d", token, word, sum) - 2;
          if (items == 1 && have_group && words_left > 0) begin
            out_words_exp.push_back(word);
            out_sums_exp.push_back(sum);
            words_left--;
          end else begin
            items = 0;
          end
        end
        "C": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d %d",
              token,
              number[0],
              number[1],
              number[2],
              number[3],
              number[4],
              number[5]
          ) - 6;
          if (items == 1 && have_group && words_left == 0) begin
            out.particles_in = number[0];
            out.below_cut = number[1];
            out.particles_truncated = number[2];
            out.clustered = number[3];
            out.unclustered = number[4];
            out.jets_found = number[5];
            out.have_counts = 1;
          end else begin
            items = 0;
          end
        end
        "A": begin
          items = $sscanf(line, "%s %d %d", token, stim_line, discarded) - 2;
          if (items == 1) discard_exp[stim_line] = discarded;
        end
        default: items = 0;
      endcase
      if (items != 1) fail($sformatf("%s: cannot parse '%s'", where, line));
    end
    if (have_group) add_group(out, is_variant, variant_line, variant_taker, words_left, path);
    if (next_variant) fail($sformatf("%s: Y record without a group after it", path));
    return 1;
  endfunction

  // counts of an event at its retire edge, as if it were sent
  function automatic counter_vec_t retire_counts(out_rec_t out);
    counter_vec_t counts;
    counts = '0;
    counts[CounterEventsIn] = 1;
    counts[CounterEventsOut] = 1;
    counts[CounterEventsOverlong] = 32'(out.overlong);
    counts[CounterEventsTruncated] = 32'(out.truncated);
    counts[CounterEventsSeedsLeft] = 32'(out.seeds_left);
    counts[CounterJetsFound] = 32'(out.jets_found);
    counts[CounterParticlesIn] = 32'(out.particles_in);
    counts[CounterParticlesBelowCut] = 32'(out.below_cut);
    counts[CounterParticlesTruncated] = 32'(out.particles_truncated);
    counts[CounterParticlesClustered] = 32'(out.clustered);
    counts[CounterParticlesUnclustered] = 32'(out.unclustered);
    counts[CounterJetsSent] = 32'(out.jets_found);
    return counts;
  endfunction

  // the three balances of the interface specification, modulo 2^32
  function automatic bit counters_balance(counter_vec_t value);
    logic [31:0] particles;
    particles = value[CounterParticlesBelowCut] + value[CounterParticlesTruncated] +
        value[CounterParticlesDiscarded] + value[CounterParticlesClustered] +
        value[CounterParticlesUnclustered];
    return value[CounterParticlesIn] == particles &&
        value[CounterEventsIn] == value[CounterEventsOut] + value[CounterEventsDropped] &&
        value[CounterJetsFound] == value[CounterJetsSent] + value[CounterJetsDropped];
  endfunction

endpackage
