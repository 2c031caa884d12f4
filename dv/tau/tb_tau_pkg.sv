`timescale 1ns / 1ps

package tb_tau_pkg;

  import tb_replay_pkg::*;

  localparam int TuserWidth = 20;
  localparam int MaxList = 16;

  // target groups, in register order
  localparam int TargetKinds = 3;
  localparam int GroupElectron = 0;
  localparam int GroupMuon = 1;
  localparam int GroupPhoton = 2;

  typedef struct {
    bit enable;
    int pt;
    int inner;
    int outer;
    int fraction;
  } target_cfg_t;

  typedef struct {
    int particle_pt;
    logic [7:0] seed_types;
    int seed_pt;
    int tau_inner;
    int tau_outer;
    int tau_fraction;
    target_cfg_t target[TargetKinds];
  } cfg_t;

  // one particle as the testbench saw it accepted
  typedef struct {
    logic [42:0] bits;
    int pt;
    int eta;
    int phi;
    int kind;
  } particle_t;

  // records of expect.txt, one entry an event
  typedef struct {
    int event_index;
    int epoch;
    int seq;
    bit overlong;
    bit particles_flag;
    bit seeds_flag;
    bit targets_flag;
    int kept;
    int first_word;
    bit have_counts;
    int particles_in;
    int below_cut;
    int truncated;
    int stored;
    int seeds_in;
    int seeds_truncated;
    int taus;
    int seeds_cleaned;
    int taus_isolated;
    int targets_in;
    int targets_truncated;
    int targets_kept;
    int targets_isolated;
  } out_rec_t;

  // register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrControl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrApplyEvent = 12'h00C;
  localparam logic [11:0] AddrParticlePt = 12'h010;
  localparam logic [11:0] AddrSeedTypes = 12'h014;
  localparam logic [11:0] AddrSeedPt = 12'h018;
  localparam logic [11:0] AddrTauInner = 12'h01C;
  localparam logic [11:0] AddrTauOuter = 12'h020;
  localparam logic [11:0] AddrTauFraction = 12'h024;
  localparam logic [11:0] AddrTargetFirst = 12'h030;
  localparam logic [11:0] AddrTargetLast = 12'h05C;
  localparam logic [11:0] AddrSnapshotSeq = 12'h114;
  localparam logic [31:0] IdValue = 32'h4C54_0100;
  localparam int TauOuterReset = 8404;

  localparam int Counters = 22;
  string CounterName[Counters] = '{
      "EVENTS_IN",
      "EVENTS_OUT",
      "EVENTS_DROPPED",
      "EVENTS_OVERLONG",
      "EVENTS_TRUNCATED",
      "PARTICLES_IN",
      "PARTICLES_BELOW_CUT",
      "PARTICLES_TRUNCATED",
      "PARTICLES_DISCARDED",
      "PARTICLES_STORED",
      "SEEDS_IN",
      "SEEDS_TRUNCATED",
      "TAUS",
      "SEEDS_CLEANED",
      "TAUS_SENT",
      "TAUS_DROPPED",
      "TAUS_ISOLATED",
      "TARGETS_IN",
      "TARGETS_TRUNCATED",
      "TARGETS_SENT",
      "TARGETS_DROPPED",
      "TARGETS_ISOLATED"
  };
  localparam int CounterEventsIn = 0;
  localparam int CounterEventsOut = 1;
  localparam int CounterEventsDropped = 2;
  localparam int CounterEventsOverlong = 3;
  localparam int CounterEventsTruncated = 4;
  localparam int CounterParticlesIn = 5;
  localparam int CounterParticlesBelowCut = 6;
  localparam int CounterParticlesTruncated = 7;
  localparam int CounterParticlesDiscarded = 8;
  localparam int CounterParticlesStored = 9;
  localparam int CounterSeedsIn = 10;
  localparam int CounterSeedsTruncated = 11;
  localparam int CounterTaus = 12;
  localparam int CounterSeedsCleaned = 13;
  localparam int CounterTausSent = 14;
  localparam int CounterTausDropped = 15;
  localparam int CounterTausIsolated = 16;
  localparam int CounterTargetsIn = 17;
  localparam int CounterTargetsTruncated = 18;
  localparam int CounterTargetsSent = 19;
  localparam int CounterTargetsDropped = 20;
  localparam int CounterTargetsIsolated = 21;

  // every slot from 0x100 is a counter but slot 5, SNAPSHOT_SEQ
  localparam logic [11:0] CounterAddr[Counters] = '{
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h118,
      12'h11C,
      12'h120,
      12'h124,
      12'h128,
      12'h12C,
      12'h130,
      12'h134,
      12'h138,
      12'h13C,
      12'h140,
      12'h144,
      12'h148,
      12'h14C,
      12'h150,
      12'h154,
      12'h158
  };

  // schedule figures of the interface specification
  localparam int SlotCycles = 86;
  localparam int WindowCycles = 86;
  localparam int ClaimCycles = 172;
  localparam int RetireCycles = 173;
  localparam int FirstOutCycles = 174;
  localparam int BeatCountCycles = 3;
  localparam int ReadyBoundPclk = 16;
  localparam int ReadyBoundClk = 16;

  // arithmetic of the tau and target words
  localparam int PhiHalfTurn = 720;
  localparam int PhiTurn = 1440;
  localparam int PtLimit = 65535;
  localparam int ProngLimit = 7;
  localparam int FractionScale = 256;

  // what the testbench itself computes for one event, by the interface specification
  typedef struct {
    int below_cut;
    int truncated;
    int stored;
    int seeds_in;
    int seeds_truncated;
    int taus;
    int seeds_cleaned;
    int taus_isolated;
    int targets_in;
    int targets_truncated;
    int targets_kept;
    int targets_isolated;
    logic [63:0] tau_words[MaxList];
    longint tau_sums[MaxList];
    longint tau_isolations[MaxList];
    logic [63:0] target_words[MaxList];
    longint target_isolations[MaxList];
  } reference_t;

  `include "tb_counter_timeline.svh"

  // a group of expect.txt that holds only if the timed apply of stim line LINE is taken by
  // the event with sequence number TAKER
  typedef struct {
    int line;
    int taker;
    out_rec_t out;
  } variant_t;

  // case contents; each event has LIST tau words and then LIST target words, each word with
  // its full-width pt (zero for a target) and isolation
  int case_particles;
  int case_list;
  cfg_t event_cfg[int];
  cfg_t event_cfg_late[int];
  out_rec_t out_exp[int];
  logic [63:0] out_words_exp[$];
  longint out_sums_exp[$];
  longint out_isolations_exp[$];
  int discard_exp[int];
  variant_t variants[$];
  int variant_wait[int];

  `include "tb_expect_lines.svh"

  function automatic cfg_t cfg_default();
    cfg_t cfg;
    cfg.particle_pt = 4;
    cfg.seed_types = 8'h02;
    cfg.seed_pt = 20;
    cfg.tau_inner = 525;
    cfg.tau_outer = TauOuterReset;
    cfg.tau_fraction = 64;
    cfg.target[GroupElectron] = '{enable: 1, pt: 40, inner: 47, outer: 8404, fraction: 26};
    cfg.target[GroupMuon] = '{enable: 1, pt: 20, inner: 5, outer: 8404, fraction: 51};
    cfg.target[GroupPhoton] = '{enable: 1, pt: 40, inner: 47, outer: 8404, fraction: 26};
    return cfg;
  endfunction

  // a staged register written with the data that the model accepted
  function automatic void cfg_write(ref cfg_t cfg, input logic [11:0] addr, logic [31:0] data);
    int group;
    case (addr)
      AddrParticlePt: cfg.particle_pt = int'(data[15:0]);
      AddrSeedTypes: cfg.seed_types = {2'b00, data[5:1], 1'b0};
      AddrSeedPt: cfg.seed_pt = int'(data[15:0]);
      AddrTauInner: cfg.tau_inner = int'(data[16:0]);
      AddrTauOuter: cfg.tau_outer = int'(data[16:0]);
      AddrTauFraction: cfg.tau_fraction = int'(data[7:0]);
      default: begin
        if (addr >= AddrTargetFirst && addr <= AddrTargetLast) begin
          group = int'(addr - AddrTargetFirst) / 16;
          case (addr[3:0])
            4'h0: begin
              cfg.target[group].pt = int'(data[15:0]);
              cfg.target[group].enable = data[16];
            end
            4'h4: cfg.target[group].inner = int'(data[16:0]);
            4'h8: cfg.target[group].outer = int'(data[16:0]);
            default: cfg.target[group].fraction = int'(data[7:0]);
          endcase
        end
      end
    endcase
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    for (int i = 0; i < Counters; i++) if (CounterAddr[i] == addr) return 1;
    return 0;
  endfunction

  function automatic int phi_wrap(int value);
    if (value >= PhiHalfTurn) return value - PhiTurn;
    if (value < -PhiHalfTurn) return value + PhiTurn;
    return value;
  endfunction

  function automatic int dr2_of(particle_t centre, particle_t other);
    int deta;
    int dphi;
    deta = other.eta - centre.eta;
    dphi = phi_wrap(other.phi - centre.phi);
    return deta * deta + dphi * dphi;
  endfunction

  function automatic int group_of(int kind);
    case (kind)
      2: return GroupElectron;
      3: return GroupMuon;
      5: return GroupPhoton;
      default: return -1;
    endcase
  endfunction

  function automatic bit charged(int kind);
    return kind >= 1 && kind <= 3;
  endfunction

  // stable insertion by pt, highest first, equal pt in arrival order
  function automatic void insert_by_pt(const ref particle_t stored[$], ref int order[$],
                                       input int index);
    int position;
    position = order.size();
    while (position > 0 && stored[order[position-1]].pt < stored[index].pt) position--;
    if (position > 0 && stored[order[position-1]].pt == stored[index].pt) cover_hit("list_pt_tie");
    order.insert(position, index);
  endfunction

  // cone sums around one centre; an annulus with inner above outer is empty
  function automatic void cone_sums(const ref particle_t stored[$], input particle_t centre,
                                    int inner, int outer, output longint inner_pt,
                                    output int inner_charged, output longint annulus_pt);
    int dr2;
    inner_pt = 0;
    inner_charged = 0;
    annulus_pt = 0;
    foreach (stored[i]) begin
      dr2 = dr2_of(centre, stored[i]);
      if (dr2 <= inner) begin
        inner_pt += stored[i].pt;
        if (charged(stored[i].kind)) inner_charged++;
        if (dr2 == inner && dr2 > 0) cover_hit("particle_at_inner_edge");
      end else if (dr2 <= outer) begin
        annulus_pt += stored[i].pt;
        if (dr2 == outer) cover_hit("particle_at_outer_edge");
      end
      if (stored[i].phi - centre.phi >= PhiHalfTurn && dr2 <= outer) cover_hit("wrap_down");
      if (stored[i].phi - centre.phi < -PhiHalfTurn && dr2 <= outer) cover_hit("wrap_up");
    end
    if (inner >= outer) cover_hit("annulus_empty");
  endfunction

  // store, lists, cleaning, sums, words and rank of one event
  function automatic void taus_of(const ref particle_t particles[$], input int first, int count,
                                  cfg_t cfg, int capacity, int list, output reference_t result);
    particle_t stored[$];
    int seeds[$];
    int targets[$];
    int tau_seeds[$];
    longint tau_full[$];
    longint tau_isolation[$];
    logic [63:0] tau_words[$];
    int order[$];
    particle_t particle;
    particle_t centre;
    longint inner_pt;
    longint annulus_pt;
    int inner_charged;
    int group;
    int position;
    bit cleaned;
    bit isolated;
    int prongs;

    result = '{default: 0};
    foreach (result.tau_words[j]) begin
      result.tau_words[j] = '0;
      result.tau_sums[j] = 0;
      result.tau_isolations[j] = 0;
      result.target_words[j] = '0;
      result.target_isolations[j] = 0;
    end

    // cut and store in arrival order
    for (int i = first; i < first + count; i++) begin
      particle = particles[i];
      if (particle.pt < cfg.particle_pt) begin
        result.below_cut++;
        cover_hit("particle_below_cut");
        continue;
      end
      if (particle.pt == cfg.particle_pt) cover_hit("particle_at_cut");
      if (stored.size() == capacity) begin
        result.truncated++;
        continue;
      end
      if (particle.phi < -PhiHalfTurn || particle.phi >= PhiHalfTurn) cover_hit("phi_illegal");
      if (particle.eta == -2048 || particle.eta == 2047) cover_hit("eta_edge");
      if (particle.kind == 0 || particle.kind > 5) cover_hit("type_illegal");
      stored.push_back(particle);
    end
    result.stored = stored.size();

    // seed and target lists
    foreach (stored[i]) begin
      bit seed;
      seed  = 0;
      group = group_of(stored[i].kind);
      if (cfg.seed_types[stored[i].kind] && stored[i].pt >= cfg.seed_pt) begin
        seed = 1;
        result.seeds_in++;
        if (stored[i].pt == cfg.seed_pt) cover_hit("seed_at_threshold");
        insert_by_pt(stored, seeds, i);
      end
      if (group >= 0 && !cfg.target[group].enable) cover_hit("target_disabled");
      if (group >= 0 && cfg.target[group].enable && stored[i].pt >= cfg.target[group].pt) begin
        result.targets_in++;
        if (stored[i].pt == cfg.target[group].pt) cover_hit("target_at_threshold");
        if (seed) cover_hit("seed_also_target");
        insert_by_pt(stored, targets, i);
      end
    end
    result.seeds_truncated   = seeds.size() > list ? seeds.size() - list : 0;
    result.targets_truncated = targets.size() > list ? targets.size() - list : 0;
    if (result.seeds_truncated > 0 && stored[seeds[list]].pt == stored[seeds[list-1]].pt)
      cover_hit("seed_truncated_at_equal_pt");
    while (seeds.size() > list) void'(seeds.pop_back());
    while (targets.size() > list) void'(targets.pop_back());
    result.targets_kept = targets.size();

    // cleaning in seed order, then the sums of each tau
    foreach (seeds[k]) begin
      centre  = stored[seeds[k]];
      cleaned = 0;
      foreach (tau_seeds[j]) if (dr2_of(stored[tau_seeds[j]], centre) <= cfg.tau_inner) cleaned = 1;
      if (cleaned) begin
        result.seeds_cleaned++;
        cover_hit("seed_cleaned");
        continue;
      end
      cone_sums(stored, centre, cfg.tau_inner, cfg.tau_outer, inner_pt, inner_charged, annulus_pt);
      prongs = inner_charged > ProngLimit ? ProngLimit : inner_charged;
      if (inner_charged > ProngLimit) cover_hit("prongs_saturated");
      isolated = annulus_pt * FractionScale <= longint'(cfg.tau_fraction) * inner_pt;
      if (annulus_pt * FractionScale == longint'(cfg.tau_fraction) * inner_pt)
        cover_hit("tau_isolation_at_limit");
      cover_hit(isolated ? "tau_isolated" : "tau_not_isolated");
      if (inner_pt > PtLimit) cover_hit("tau_pt_saturated");
      if (annulus_pt > PtLimit) cover_hit("tau_isolation_saturated");
      result.taus++;
      result.taus_isolated += int'(isolated);
      tau_seeds.push_back(seeds[k]);
      tau_full.push_back(inner_pt);
      tau_isolation.push_back(annulus_pt);
      tau_words.push_back({
                          16'(annulus_pt > PtLimit ? PtLimit : annulus_pt),
                          3'b000,
                          1'(annulus_pt > PtLimit),
                          1'(inner_pt > PtLimit),
                          isolated,
                          3'(prongs),
                          11'(centre.phi),
                          12'(centre.eta),
                          16'(inner_pt > PtLimit ? PtLimit : inner_pt)
                          });
    end

    // rank by the full pt, the earlier seed first on a tie
    foreach (tau_full[t]) begin
      position = order.size();
      while (position > 0 && tau_full[order[position-1]] < tau_full[t]) position--;
      if (position > 0 && tau_full[order[position-1]] == tau_full[t]) cover_hit("rank_tie");
      if (position < order.size()) cover_hit("rank_reordered");
      order.insert(position, t);
    end
    foreach (order[r]) begin
      result.tau_words[r] = tau_words[order[r]];
      result.tau_sums[r] = tau_full[order[r]];
      result.tau_isolations[r] = tau_isolation[order[r]];
    end

    // isolation of each target by its group's cones
    foreach (targets[m]) begin
      centre = stored[targets[m]];
      group  = group_of(centre.kind);
      cone_sums(stored, centre, cfg.target[group].inner, cfg.target[group].outer, inner_pt,
                inner_charged, annulus_pt);
      isolated = annulus_pt * FractionScale <= longint'(cfg.target[group].fraction) * centre.pt;
      if (annulus_pt * FractionScale == longint'(cfg.target[group].fraction) * centre.pt)
        cover_hit("target_isolation_at_limit");
      cover_hit(isolated ? "target_isolated" : "target_not_isolated");
      cover_hit(
          group == GroupElectron ? "target_electron" :
                group == GroupMuon ? "target_muon" : "target_photon");
      if (annulus_pt > PtLimit) cover_hit("target_isolation_saturated");
      if (centre.bits[42]) cover_hit("target_pv");
      result.targets_isolated += int'(isolated);
      result.target_isolations[m] = annulus_pt;
      result.target_words[m] = {
        16'(annulus_pt > PtLimit ? PtLimit : annulus_pt),
        3'b000,
        1'(annulus_pt > PtLimit),
        isolated,
        centre.bits
      };
    end
    if (result.taus == list) cover_hit("taus_all_found");
    if (result.targets_kept == list) cover_hit("targets_all_kept");
  endfunction

  // the header names the build that the case was written for
  function automatic void read_header(string line, string path);
    int position;
    int particle_count;
    int list_count;
    for (position = 0; position + 10 < line.len(); position++)
    if (line.substr(position, position + 9) == "particles ") break;
    if (position + 10 >= line.len()) begin
      fail($sformatf("%s: the header '%s' names no build", path, line));
      return;
    end
    if ($sscanf(
            line.substr(
                position, line.len() - 1
            ),
            "particles %d, list %d",
            particle_count,
            list_count
        ) == 2) begin
      case_particles = particle_count;
      case_list = list_count;
    end else begin
      fail($sformatf("%s: cannot parse the header '%s'", path, line));
    end
  endfunction

  // the configuration that each event meets, from the writes that the model accepted
  function automatic bit read_tau_stim(string path);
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
      fail($sformatf("%s: event %0d lacks %0d words", where, out.event_index, words_left));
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

  // LIST T records (taus), LIST G records (targets) and a C record belong to the O record
  // before them, and a Y record to the group after it
  function automatic bit read_expect(string path, int list);
    string line;
    string token;
    string lines[$];
    int numbers[$];
    int shifts[$];
    string where;
    int items;
    int epoch;
    int taus_left;
    int targets_left;
    int stim_line;
    int discarded;
    int number[13];
    logic [63:0] word;
    longint sum;
    longint isolation;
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
    taus_left = 0;
    targets_left = 0;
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
        add_group(out, is_variant, variant_line, variant_taker, taus_left + targets_left, where);
        have_group = 0;
        taus_left = 0;
        targets_left = 0;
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
              "%s %d %d %d %d %d %d %d",
              token,
              number[0],
              number[1],
              number[2],
              number[3],
              number[4],
              number[5],
              number[6]
          ) - 7;
          if (items == 1) begin
            out = '{default: 0};
            out.event_index = number[0] + shifts[k];
            out.epoch = epoch;
            out.seq = (number[1] + shifts[k]) & 16'hFFFF;
            out.overlong = number[2] != 0;
            out.particles_flag = number[3] != 0;
            out.seeds_flag = number[4] != 0;
            out.targets_flag = number[5] != 0;
            out.kept = number[6];
            out.first_word = out_words_exp.size();
            taus_left = list;
            targets_left = list;
            have_group = 1;
            is_variant = next_variant;
            variant_line = next_line;
            variant_taker = next_taker;
            next_variant = 0;
          end
        end
        "T": begin
          items = $sscanf(line, "%s %h %d %d", token, word, sum, isolation) - 3;
          if (items == 1 && have_group && taus_left > 0) begin
            out_words_exp.push_back(word);
            out_sums_exp.push_back(sum);
            out_isolations_exp.push_back(isolation);
            taus_left--;
          end else begin
            items = 0;
          end
        end
        "G": begin
          items = $sscanf(line, "%s %h %d", token, word, isolation) - 2;
          if (items == 1 && have_group && taus_left == 0 && targets_left > 0) begin
            out_words_exp.push_back(word);
            out_sums_exp.push_back(0);
            out_isolations_exp.push_back(isolation);
            targets_left--;
          end else begin
            items = 0;
          end
        end
        "C": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
              token,
              number[0],
              number[1],
              number[2],
              number[3],
              number[4],
              number[5],
              number[6],
              number[7],
              number[8],
              number[9],
              number[10],
              number[11],
              number[12]
          ) - 13;
          if (items == 1 && have_group && taus_left + targets_left == 0) begin
            out.particles_in = number[0];
            out.below_cut = number[1];
            out.truncated = number[2];
            out.stored = number[3];
            out.seeds_in = number[4];
            out.seeds_truncated = number[5];
            out.taus = number[6];
            out.seeds_cleaned = number[7];
            out.taus_isolated = number[8];
            out.targets_in = number[9];
            out.targets_truncated = number[10];
            out.targets_kept = number[11];
            out.targets_isolated = number[12];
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
    if (have_group)
      add_group(out, is_variant, variant_line, variant_taker, taus_left + targets_left, path);
    if (next_variant) fail($sformatf("%s: Y record without a group after it", path));
    return 1;
  endfunction

  // counts of an event at its retire edge, sent or dropped
  function automatic counter_vec_t retire_counts(out_rec_t out, bit dropped);
    counter_vec_t counts;
    counts = '0;
    counts[CounterEventsIn] = 1;
    counts[dropped?CounterEventsDropped : CounterEventsOut] = 1;
    counts[CounterEventsOverlong] = 32'(out.overlong);
    counts[CounterEventsTruncated] = 32'(out.particles_flag);
    counts[CounterParticlesIn] = 32'(out.particles_in);
    counts[CounterParticlesBelowCut] = 32'(out.below_cut);
    counts[CounterParticlesTruncated] = 32'(out.truncated);
    counts[CounterParticlesStored] = 32'(out.stored);
    counts[CounterSeedsIn] = 32'(out.seeds_in);
    counts[CounterSeedsTruncated] = 32'(out.seeds_truncated);
    counts[CounterTaus] = 32'(out.taus);
    counts[CounterSeedsCleaned] = 32'(out.seeds_cleaned);
    counts[dropped?CounterTausDropped : CounterTausSent] = 32'(out.taus);
    counts[CounterTausIsolated] = 32'(out.taus_isolated);
    counts[CounterTargetsIn] = 32'(out.targets_in);
    counts[CounterTargetsTruncated] = 32'(out.targets_truncated);
    counts[dropped?CounterTargetsDropped : CounterTargetsSent] = 32'(out.targets_kept);
    counts[CounterTargetsIsolated] = 32'(out.targets_isolated);
    return counts;
  endfunction

  // the five balances of the interface specification, modulo 2^32
  function automatic bit counters_balance(counter_vec_t value);
    logic [31:0] particles;
    logic [31:0] seeds;
    logic [31:0] targets;
    particles = value[CounterParticlesBelowCut] + value[CounterParticlesTruncated] +
        value[CounterParticlesDiscarded] + value[CounterParticlesStored];
    seeds = value[CounterSeedsTruncated] + value[CounterTaus] + value[CounterSeedsCleaned];
    targets = value[CounterTargetsTruncated] + value[CounterTargetsSent] +
        value[CounterTargetsDropped];
    return value[CounterEventsIn] == value[CounterEventsOut] + value[CounterEventsDropped] &&
        value[CounterParticlesIn] == particles && value[CounterSeedsIn] == seeds &&
        value[CounterTaus] == value[CounterTausSent] + value[CounterTausDropped] &&
        value[CounterTargetsIn] == targets;
  endfunction

endpackage
