`timescale 1ns / 1ps

package tb_pvf_pkg;

  import tb_replay_pkg::*;

  // configuration fields that the testbench recomputes pv from
  typedef struct {
    logic signed [11:0] offset;
    int width_shift;
    int window;
    int quality_cut;
    int pt_cut;
    int pt_saturation;
    int min_sum;
    int region_last;
    int eta_bound[3];
    int dz_cut[4];
  } cfg_t;

  // records of expect.txt, one entry an event
  typedef struct {
    int event_index;
    int epoch;
    int seq;
    bit truncated;
    bit overlong;
    int stored;
    bit valid;
    int z0;
    int peak_bin;
    int sum;
    int filled;
    int flagged;
    int first_word;
    bit have_vertex;
    bit have_counts;
    int tracks_in;
    int tracks_truncated;
    int count_filled;
    int outside;
    int count_flagged;
    int no_vertex;
  } out_rec_t;

  // register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrControl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrApplyEvent = 12'h00C;
  localparam logic [11:0] AddrHist = 12'h010;
  localparam logic [11:0] AddrWindow = 12'h014;
  localparam logic [11:0] AddrTrackCut = 12'h018;
  localparam logic [11:0] AddrPtSaturation = 12'h01C;
  localparam logic [11:0] AddrMinSum = 12'h020;
  localparam logic [11:0] AddrRegions = 12'h024;
  localparam logic [11:0] AddrEtaBound01 = 12'h028;
  localparam logic [11:0] AddrEtaBound2 = 12'h02C;
  localparam logic [11:0] AddrDzCut01 = 12'h030;
  localparam logic [11:0] AddrDzCut23 = 12'h034;
  localparam logic [11:0] AddrVertexEvent = 12'h040;
  localparam logic [11:0] AddrVertex = 12'h044;
  localparam logic [11:0] AddrVertexSum = 12'h048;
  localparam logic [11:0] AddrSnapshotSeq = 12'h118;
  localparam logic [31:0] IdValue = 32'h4C56_0100;
  localparam logic [31:0] ControlApply = 32'h1;
  localparam logic [31:0] HistReset = 32'h0004_0800;

  localparam int Counters = 14;
  string CounterName[Counters] = '{
      "EVENTS_IN",
      "EVENTS_OUT",
      "EVENTS_DROPPED",
      "EVENTS_OVERLONG",
      "EVENTS_TRUNCATED",
      "EVENTS_NO_VERTEX",
      "TRACKS_IN",
      "TRACKS_TRUNCATED",
      "TRACKS_DISCARDED",
      "TRACKS_FILLED",
      "TRACKS_OUTSIDE",
      "TRACKS_FLAGGED",
      "TRACKS_SENT",
      "TRACKS_DROPPED"
  };
  localparam int CounterEventsIn = 0;
  localparam int CounterEventsOut = 1;
  localparam int CounterEventsDropped = 2;
  localparam int CounterEventsOverlong = 3;
  localparam int CounterEventsTruncated = 4;
  localparam int CounterEventsNoVertex = 5;
  localparam int CounterTracksIn = 6;
  localparam int CounterTracksTruncated = 7;
  localparam int CounterTracksDiscarded = 8;
  localparam int CounterTracksFilled = 9;
  localparam int CounterTracksOutside = 10;
  localparam int CounterTracksFlagged = 11;
  localparam int CounterTracksSent = 12;
  localparam int CounterTracksDropped = 13;
  localparam logic [11:0] CounterAddr[Counters] = '{
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h114,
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
  localparam int ClaimCycles = 141;
  localparam int RetireCycles = 166;
  localparam int FirstOutCycles = 168;
  localparam int BeatCountCycles = 3;
  localparam int ReadyBoundPclk = 16;
  localparam int ReadyBoundClk = 16;

  `include "tb_counter_timeline.svh"

  // a group of expect.txt that holds only if the timed apply of stim line LINE is taken by
  // the event with sequence number TAKER
  typedef struct {
    int line;
    int taker;
    out_rec_t out;
  } variant_t;

  // case contents
  int case_tracks;
  int case_bins;
  cfg_t event_cfg[int];
  cfg_t event_cfg_late[int];
  out_rec_t out_exp[int];
  logic [63:0] out_words_exp[$];
  int discard_exp[int];
  variant_t variants[$];
  int variant_wait[int];

  `include "tb_expect_lines.svh"

  // progress of the record streams
  int last_retired;

  function automatic cfg_t cfg_default();
    cfg_t cfg;
    cfg.offset = -12'sd2048;
    cfg.width_shift = 4;
    cfg.window = 3;
    cfg.quality_cut = 1;
    cfg.pt_cut = 8;
    cfg.pt_saturation = 400;
    cfg.min_sum = 40;
    cfg.region_last = 0;
    cfg.eta_bound = '{344, 573, 688};
    cfg.dz_cut = '{80, 120, 160, 200};
    return cfg;
  endfunction

  // a staged register written with the data that the model accepted
  function automatic void cfg_write(ref cfg_t cfg, input logic [11:0] addr, logic [31:0] data);
    case (addr)
      AddrHist: begin
        cfg.offset = data[11:0];
        cfg.width_shift = int'(data[18:16]);
      end
      AddrWindow: cfg.window = int'(data[3:0]);
      AddrTrackCut: begin
        cfg.quality_cut = int'(data[2:0]);
        cfg.pt_cut = int'(data[31:16]);
      end
      AddrPtSaturation: cfg.pt_saturation = int'(data[15:0]);
      AddrMinSum: cfg.min_sum = int'(data[22:0]);
      AddrRegions: cfg.region_last = int'(data[1:0]);
      AddrEtaBound01: begin
        cfg.eta_bound[0] = int'(data[11:0]);
        cfg.eta_bound[1] = int'(data[27:16]);
      end
      AddrEtaBound2: cfg.eta_bound[2] = int'(data[11:0]);
      AddrDzCut01: begin
        cfg.dz_cut[0] = int'(data[15:0]);
        cfg.dz_cut[1] = int'(data[31:16]);
      end
      AddrDzCut23: begin
        cfg.dz_cut[2] = int'(data[15:0]);
        cfg.dz_cut[3] = int'(data[31:16]);
      end
      default: ;
    endcase
  endfunction

  // association rule of the arithmetic specification
  function automatic int region_of(cfg_t cfg, logic [63:0] word);
    int abs_eta;
    int region;
    abs_eta = int'($signed(word[27:16]));
    if (abs_eta < 0) abs_eta = -abs_eta;
    region = 0;
    for (int i = 0; i < cfg.region_last; i++) if (abs_eta >= cfg.eta_bound[i]) region++;
    return region;
  endfunction

  function automatic int dz_of(logic [63:0] word, int vertex_z0);
    int dz;
    dz = int'($signed(word[59:48])) * 8 - vertex_z0;
    return dz < 0 ? -dz : dz;
  endfunction

  function automatic bit pv_of(cfg_t cfg, logic [63:0] word, bit valid, int vertex_z0);
    return valid && int'(word[45:43]) >= cfg.quality_cut &&
        dz_of(word, vertex_z0) <= cfg.dz_cut[region_of(cfg, word)];
  endfunction

  function automatic bit is_counter(logic [11:0] addr);
    for (int i = 0; i < Counters; i++) if (CounterAddr[i] == addr) return 1;
    return 0;
  endfunction

  // the header names the build that the case was written for
  function automatic void read_header(string line, string path);
    int position;
    int track_count;
    int bin_count;
    for (position = 0; position + 7 < line.len(); position++)
    if (line.substr(position, position + 6) == "tracks ") break;
    if (position + 7 >= line.len()) return;
    if ($sscanf(
            line.substr(position, line.len() - 1), "tracks %d, bins %d", track_count, bin_count
        ) == 2) begin
      case_tracks = track_count;
      case_bins   = bin_count;
    end else begin
      fail($sformatf("%s: cannot parse the header '%s'", path, line));
    end
  endfunction

  // the configuration that each event meets, from the writes that the model accepted
  function automatic bit read_pvf_stim(string path);
    cfg_t staged;
    cfg_t active;
    cfg_t late;
    bit   late_known;
    bit   opened;
    opened = read_stim(path, 1);
    if (case_header != "") read_header(case_header, path);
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
      fail($sformatf("%s: event %0d lacks %0d track words", where, out.event_index, words_left));
    if (!out.have_vertex || !out.have_counts)
      fail($sformatf("%s: event %0d lacks its V or C record", where, out.event_index));
    if (is_variant) begin
      variants.push_back('{line, taker, out});
      variant_wait[out.event_index] = line;
    end else if (out_exp.exists(out.event_index)) begin
      fail($sformatf("%s: event %0d has two O records", where, out.event_index));
    end else begin
      out_exp[out.event_index] = out;
    end
  endfunction

  // V, T and C records belong to the O record before them, and a Y record to the group after it
  function automatic bit read_expect(string path);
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
              "%s %d %d %d %d %d",
              token,
              number[0],
              number[1],
              number[2],
              number[3],
              number[4]
          ) - 5;
          if (items == 1) begin
            out = '{default: 0};
            out.event_index = number[0] + shifts[k];
            out.epoch = epoch;
            out.seq = (number[1] + shifts[k]) & 16'hFFFF;
            out.truncated = number[2] != 0;
            out.overlong = number[3] != 0;
            out.stored = number[4];
            out.first_word = out_words_exp.size();
            words_left = out.stored;
            have_group = 1;
            is_variant = next_variant;
            variant_line = next_line;
            variant_taker = next_taker;
            next_variant = 0;
          end
        end
        "V": begin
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
          if (items == 1 && have_group && words_left == out.stored) begin
            out.valid = number[0] != 0;
            out.z0 = number[1];
            out.peak_bin = number[2];
            out.sum = number[3];
            out.filled = number[4];
            out.flagged = number[5];
            out.have_vertex = 1;
          end else begin
            items = 0;
          end
        end
        "T": begin
          items = $sscanf(line, "%s %h", token, word) - 1;
          if (items == 1 && have_group && words_left > 0) begin
            out_words_exp.push_back(word);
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
            out.tracks_in = number[0];
            out.tracks_truncated = number[1];
            out.count_filled = number[2];
            out.outside = number[3];
            out.count_flagged = number[4];
            out.no_vertex = number[5];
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
    counts[CounterEventsNoVertex] = 32'(out.no_vertex);
    counts[CounterTracksIn] = 32'(out.tracks_in);
    counts[CounterTracksTruncated] = 32'(out.tracks_truncated);
    counts[CounterTracksFilled] = 32'(out.count_filled);
    counts[CounterTracksOutside] = 32'(out.outside);
    counts[CounterTracksFlagged] = 32'(out.count_flagged);
    counts[CounterTracksSent] = 32'(out.stored);
    return counts;
  endfunction

  // tracks and events against their causes, modulo 2^32
  function automatic bit counters_balance(counter_vec_t value);
    logic [31:0] tracks;
    tracks = value[CounterTracksTruncated] + value[CounterTracksDiscarded] +
        value[CounterTracksSent] + value[CounterTracksDropped];
    return value[CounterTracksIn] == tracks &&
        value[CounterEventsIn] == value[CounterEventsOut] + value[CounterEventsDropped];
  endfunction

endpackage
