module tb_tau_lanes_env
  import lpw_tau_pkg::*;
  import tb_unit_pkg::*;
  import tb_tau_lanes_ref_pkg::*;
#(
    parameter int unsigned PARTICLES = 128,
    parameter int unsigned LIST = 16,
    parameter int RANDOM_EVENTS = 100
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int FirstStart = 20;
  localparam int FirstWrite = IngestStages;
  localparam int LastWrite = TimeSwap - 1;
  localparam int SumsOffset = 10;
  localparam int LastSums = 163;
  localparam int ResetCycles = 3;
  localparam int Resets = 8;
  localparam int PtMax = 2 ** PtWidth - 1;
  localparam int EtaLow = -2048;
  localparam int EtaHigh = 2047;
  localparam int PhiLow = -1024;
  localparam int PhiHigh = 1023;
  localparam int RadiusMax = 2 ** RadiusWidth - 1;

  string name;
  logic  unit_rst_n;
  logic  local_reset;

  assign unit_rst_n = rst_n && !local_reset;

  // dut ports
  store_write_t [WordsPerBeat-1:0] store_write;
  logic swap;
  list_entry_t [LIST-1:0] seed_list;
  list_entry_t [LIST-1:0] target_list;
  tau_cfg_t cfg;
  logic half_valid;
  logic half_first;
  logic [CentreIndexWidth-1:0] half_index;
  logic half_found;
  list_item_t half_item;
  logic [PARTICLES/2-1:0][PtWidth-1:0] inner_pt;
  logic [PARTICLES/2-1:0][PtWidth-1:0] annulus_pt;
  logic [PARTICLES/2-1:0] inner_charged;
  logic [MaxList-1:0] seed_hits;
  logic sums_valid;
  centre_sums_t sums;

  lpw_tau_lanes #(
      .PARTICLES(PARTICLES),
      .LIST(LIST)
  ) lanes (
      .clk(clk),
      .rst_n(unit_rst_n),
      .store_write(store_write),
      .swap(swap),
      .seed_list(seed_list),
      .target_list(target_list),
      .cfg(cfg),
      .half_valid(half_valid),
      .half_first(half_first),
      .half_index(half_index),
      .half_found(half_found),
      .half_item(half_item),
      .inner_pt(inner_pt),
      .annulus_pt(annulus_pt),
      .inner_charged(inner_charged),
      .seed_hits(seed_hits)
  );

  lpw_tau_sums #(
      .PARTICLES(PARTICLES),
      .LIST(LIST)
  ) sums_unit (
      .clk(clk),
      .rst_n(unit_rst_n),
      .half_valid(half_valid),
      .half_first(half_first),
      .half_index(half_index),
      .half_found(half_found),
      .half_item(half_item),
      .inner_pt(inner_pt),
      .annulus_pt(annulus_pt),
      .inner_charged(inner_charged),
      .seed_hits(seed_hits),
      .sums_valid(sums_valid),
      .sums(sums)
  );

  // events
  typedef enum int {
    WritesDense,
    WritesSpread,
    WritesLate
  } writes_e;

  typedef struct {
    string label;
    int first_at;
    int swap_at;
    int reset_at;
    writes_e writes;
    tau_cfg_t cfg;
    particle_t stored[];
    list_entry_t [LIST-1:0] seeds;
    list_entry_t [LIST-1:0] targets;
    centre_sums_t expected[Centres];
  } event_t;

  event_t events[$];

  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int wrap_phi(input int phi);
    while (phi >= 720) phi -= 1440;
    while (phi < -720) phi += 1440;
    return phi;
  endfunction

  function automatic particle_t particle(input int pt, input int eta, input int phi, input int kind,
                                         input bit pv = 1'b0);
    particle_t p;
    p.pt   = PtWidth'(pt);
    p.eta  = EtaWidth'(eta);
    p.phi  = PhiWidth'(phi);
    p.kind = TypeWidth'(kind);
    p.pv   = pv;
    return p;
  endfunction

  // a legal particle near eta = phi = 0
  function automatic particle_t scattered(input int pt_low, input int pt_high, input int reach);
    particle_t p;
    p.pt   = PtWidth'(rand_range(pt_low, pt_high));
    p.eta  = EtaWidth'(rand_range(-reach, reach));
    p.phi  = PhiWidth'(rand_range(-reach, reach));
    p.kind = TypeWidth'(rand_range(1, 5));
    p.pv   = 1'(rand32());
    return p;
  endfunction

  function automatic particle_t random_particle();
    return particle_t'({rand32(), rand32()});
  endfunction

  // an entry past the kept ones holds whatever the list left there
  function automatic list_entry_t leftover();
    list_entry_t entry;
    entry.valid = 1'b0;
    entry.item.slot = SlotWidth'(rand32());
    entry.item.particle = random_particle();
    return entry;
  endfunction

  // configuration

  function automatic tau_cfg_t random_cfg();
    tau_cfg_t value;
    value = '0;
    for (int b = 0; b < $bits(tau_cfg_t); b += 32) begin
      value = (value << 32) | $bits(tau_cfg_t)'(rand32());
    end
    return value;
  endfunction

  function automatic tau_cfg_t cfg_of(
      input int tau_inner, input int tau_outer, input int electron_inner, input int electron_outer,
      input int muon_inner, input int muon_outer, input int photon_inner, input int photon_outer);
    tau_cfg_t value;
    value = TauCfgDefault;
    value.particle_pt = PtWidth'(rand32());
    value.seed_types = 8'h02;
    value.seed_pt = 16'd1;
    value.tau_inner = RadiusWidth'(tau_inner);
    value.tau_outer = RadiusWidth'(tau_outer);
    value.tau_fraction = FractionWidth'(rand32());
    value.target[TargetElectron].inner = RadiusWidth'(electron_inner);
    value.target[TargetElectron].outer = RadiusWidth'(electron_outer);
    value.target[TargetMuon].inner = RadiusWidth'(muon_inner);
    value.target[TargetMuon].outer = RadiusWidth'(muon_outer);
    value.target[TargetPhoton].inner = RadiusWidth'(photon_inner);
    value.target[TargetPhoton].outer = RadiusWidth'(photon_outer);
    for (int g = 0; g < TargetKinds; g++) begin
      value.target[g].enable = 1'b1;
      value.target[g].pt = 16'd1;
      value.target[g].fraction = FractionWidth'(rand32());
    end
    return value;
  endfunction

  function automatic int random_radius();
    case (pick(
        8
    ))
      0: return 0;
      1: return RadiusMax;
      2: return 525;
      3: return 8404;
      4: return rand_range(0, 100);
      5: return rand_range(0, RadiusMax);
      default: return rand_range(100, 20000);
    endcase
  endfunction

  // lists of the specification: pt falling, equal pt in arrival order, the first LIST kept

  function automatic bit seed_candidate(input particle_t p, input tau_cfg_t value);
    return value.seed_types[p.kind] && LegalTypes[p.kind] && p.pt >= value.seed_pt;
  endfunction

  function automatic bit target_candidate(input particle_t p, input tau_cfg_t value);
    int group;
    group = target_group(p);
    if (group < 0) return 1'b0;
    return value.target[group].enable && p.pt >= value.target[group].pt;
  endfunction

  function automatic list_entry_t [LIST-1:0] list_of(input particle_t stored[],
                                                     input tau_cfg_t value, input bit targets);
    list_entry_t [LIST-1:0] entries;
    int order[$];
    foreach (stored[i]) begin
      int at;
      if (targets ? !target_candidate(stored[i], value) : !seed_candidate(stored[i], value)) begin
        continue;
      end
      at = order.size();
      while (at > 0 && stored[order[at-1]].pt < stored[i].pt) at--;
      order.insert(at, i);
    end
    for (int k = 0; k < LIST; k++) begin
      if (k < order.size()) begin
        entries[k].valid = 1'b1;
        entries[k].item.slot = SlotWidth'(order[k]);
        entries[k].item.particle = stored[order[k]];
      end else begin
        entries[k] = leftover();
      end
    end
    return entries;
  endfunction

  // an event: its particles in slot order
  function automatic void add_event(input string label, input particle_t arrivals[$],
                                    input tau_cfg_t value, input writes_e writes = WritesSpread);
    event_t e;
    if (arrivals.size() > PARTICLES) begin
      $fatal(1, "%s: %s has %0d particles", name, label, arrivals.size());
    end
    e.label = label;
    e.cfg = value;
    e.writes = writes;
    e.reset_at = -1;
    e.stored = new[arrivals.size()];
    foreach (arrivals[i]) e.stored[i] = arrivals[i];
    events.push_back(e);
  endfunction

  // Lists and expected sums are filled in from one call site, because in a
  // build for Verilator each caller gets its own copy of a function.
  function automatic void expect_event(input int e);
    bit stored_valid[];
    list_entry_t seeds[];
    list_entry_t targets[];
    events[e].seeds = list_of(events[e].stored, events[e].cfg, 1'b0);
    events[e].targets = list_of(events[e].stored, events[e].cfg, 1'b1);
    stored_valid = new[events[e].stored.size()];
    foreach (stored_valid[i]) stored_valid[i] = 1'b1;
    seeds   = new[LIST];
    targets = new[LIST];
    for (int k = 0; k < LIST; k++) begin
      seeds[k]   = events[e].seeds[k];
      targets[k] = events[e].targets[k];
    end
    for (int c = 0; c < Centres; c++) begin
      events[e].expected[c] =
          centre_sums(c, stored_valid, events[e].stored, seeds, targets, events[e].cfg);
    end
  endfunction

  // directed events
  function automatic void add_directed();
    particle_t p[$];
    tau_cfg_t value;

    p.delete();
    add_event("no particle", p, cfg_of(525, 8404, 47, 8404, 5, 8404, 47, 8404), WritesDense);

    // tau cone 8100 and isolation cone 8281, electron 25 and 8281, muon 0 and 8281
    p.delete();
    p.push_back(particle(900, 0, 0, 1));
    p.push_back(particle(11, 90, 0, 1));
    p.push_back(particle(12, 0, -90, 4));
    p.push_back(particle(13, 54, 72, 2));
    p.push_back(particle(14, -72, -54, 5));
    p.push_back(particle(15, 90, 1, 1));
    p.push_back(particle(16, 0, 91, 1));
    p.push_back(particle(17, 0, -91, 4));
    p.push_back(particle(18, 35, 84, 1));
    p.push_back(particle(19, 0, 92, 1));
    p.push_back(particle(20, 91, 1, 1));
    p.push_back(particle(700, 400, 300, 2));
    p.push_back(particle(21, 403, 304, 4));
    p.push_back(particle(22, 405, 300, 3));
    p.push_back(particle(23, 406, 300, 1));
    p.push_back(particle(24, 400, 391, 4));
    p.push_back(particle(25, 400, 392, 4));
    p.push_back(particle(600, -500, -300, 3));
    p.push_back(particle(26, -500, -300, 1));
    p.push_back(particle(27, -500, -299, 1));
    p.push_back(particle(28, -409, -300, 5));
    p.push_back(particle(29, -500, -391, 5));
    add_event("particles on the inner and outer radius", p, cfg_of(
              8100, 8281, 25, 8281, 0, 8281, 25, 8281));

    p.delete();
    p.push_back(particle(800, 100, 719, 1));
    p.push_back(particle(40, 100, -720, 1));
    p.push_back(particle(41, 110, -700, 2));
    p.push_back(particle(42, 95, 700, 4));
    p.push_back(particle(43, 100, -630, 1));
    p.push_back(particle(44, 100, -629, 5));
    p.push_back(particle(700, -300, -720, 1));
    p.push_back(particle(45, -300, 719, 3));
    p.push_back(particle(46, -310, 630, 1));
    p.push_back(particle(47, -300, 629, 1));
    p.push_back(particle(48, -300, 0, 1));
    p.push_back(particle(600, 0, 710, 2));
    p.push_back(particle(49, 0, -640, 1));
    p.push_back(particle(50, 1, -640, 1));
    add_event("cones across phi = +-pi", p, cfg_of(2000, 8100, 100, 8100, 5, 8100, 47, 8100));

    p.delete();
    p.push_back(particle(900, EtaLow, 0, 1));
    p.push_back(particle(800, EtaHigh, 0, 1));
    p.push_back(particle(30, EtaLow + 362, 0, 4));
    p.push_back(particle(31, EtaLow + 363, 0, 4));
    p.push_back(particle(32, EtaHigh - 362, 0, 1));
    p.push_back(particle(33, EtaHigh - 363, 0, 1));
    p.push_back(particle(34, EtaLow + 361, 19, 1));
    p.push_back(particle(35, EtaLow + 511, 0, 4));
    p.push_back(particle(36, EtaLow + 512, 0, 4));
    p.push_back(particle(700, EtaHigh, 0, 2));
    add_event("eta at -2048 and 2047, radius 131071", p, cfg_of(
              RadiusMax, RadiusMax, RadiusMax, RadiusMax, 0, RadiusMax, 0, RadiusMax));

    p.delete();
    for (int i = 0; i < PARTICLES; i++) begin
      p.push_back(particle(PtMax, (i % 3) - 1, wrap_phi(719 + i % 2), 1 + i % 5));
    end
    value = cfg_of(RadiusMax, RadiusMax, 2, RadiusMax, 0, 1, 3, 3);
    value.seed_pt = PtMax;
    add_event("every slot at full-scale pt in one cone", p, value, WritesDense);

    p.delete();
    for (int i = 0; i < PARTICLES; i++) begin
      p.push_back(scattered(1, 3000, 200));
    end
    add_event("every slot, written late", p, cfg_of(525, 8404, 47, 8404, 5, 8404, 47, 8404),
              WritesLate);

    p.delete();
    for (int i = 0; i < PARTICLES / 2; i++) begin
      p.push_back(particle(100 - i % 4, 3 * (i % 5), 2 * (i % 7), 1 + i % 3));
    end
    add_event("zero radii", p, cfg_of(0, 0, 0, 0, 0, 0, 0, 0));

    p.delete();
    for (int i = 0; i < PARTICLES / 2; i++) begin
      p.push_back(scattered(20, 90, 60));
    end
    add_event("inner above outer", p, cfg_of(3000, 400, 2000, 100, 1000, 999, 700, 0));

    p.delete();
    for (int i = 0; i < PARTICLES; i++) begin
      p.push_back(particle(50, 7, -3, 2 + 3 * (i % 2) - (i % 3 == 0)));
    end
    value = cfg_of(1, 2, 1, 2, 1, 2, 1, 2);
    value.seed_types = 8'b0011_1110;
    add_event("coincident particles, seeds that are targets", p, value);

    p.delete();
    for (int i = 0; i < 12; i++) begin
      p.push_back(particle(60 + i, 0, PhiHigh - i, i % 8));
      p.push_back(particle(30 + i, 0, PhiLow + i, i % 8));
    end
    value = cfg_of(5000, 60000, 3000, 40000, 3000, 40000, 3000, 40000);
    value.seed_types = 8'b1111_1111;
    add_event("illegal phi and illegal types", p, value);

    // seeds and targets below their thresholds, or of a disabled group
    p.delete();
    for (int i = 0; i < 2 * LIST + 6 && i < PARTICLES; i++) begin
      p.push_back(particle(10 + 5 * (i % 9), -900 + 40 * i, -600 + 35 * i, 1 + i % 5));
    end
    value = cfg_of(900, 9000, 400, 4000, 30, 6000, 800, 9000);
    value.seed_pt = 25;
    value.target[TargetMuon].enable = 1'b0;
    value.target[TargetPhoton].pt = 40;
    add_event("more candidates than the lists hold", p, value);

    // lists that are empty though particles are stored
    p.delete();
    for (int i = 0; i < PARTICLES / 4; i++) begin
      p.push_back(scattered(1, 50, 100));
    end
    value = cfg_of(RadiusMax, RadiusMax, RadiusMax, RadiusMax, RadiusMax, RadiusMax, RadiusMax,
                   RadiusMax);
    value.seed_pt = PtMax;
    for (int g = 0; g < TargetKinds; g++) value.target[g].enable = 1'b0;
    add_event("particles but no centre", p, value);

    p.delete();
    p.push_back(particle(25, -7, 3, 1));
    add_event("one particle", p, cfg_of(0, 0, 0, 0, 0, 0, 0, 0), WritesLate);

    p.delete();
    add_event("no particle after a full event", p, cfg_of(RadiusMax, RadiusMax, 0, 0, 0, 0, 0, 0));
  endfunction

  // taus, leptons and pile-up, some at the eta edges, across the wrap and past the legal phi
  function automatic void add_random(input int number);
    particle_t p[$];
    tau_cfg_t value;
    int count;
    int axes;
    int axis_eta[4];
    int axis_phi[4];
    writes_e writes;

    case (pick(
        6
    ))
      0: count = PARTICLES;
      1: count = rand_range(0, 8);
      default: count = rand_range(0, PARTICLES);
    endcase
    axes = rand_range(0, 4);
    for (int a = 0; a < 4; a++) begin
      axis_eta[a] = chance(10) ? (chance(50) ? EtaLow + 20 : EtaHigh - 20) :
          rand_range(-1500, 1500);
      axis_phi[a] = chance(25) ? wrap_phi(710 + rand_range(0, 20)) : rand_range(-720, 719);
    end
    for (int i = 0; i < count; i++) begin
      int pt;
      int eta;
      int phi;
      int kind;
      if (axes > 0 && chance(50)) begin
        int a;
        int spread;
        a = pick(axes);
        spread = chance(50) ? 25 : 100;
        pt = rand_range(1, chance(5) ? PtMax : 800);
        eta = clamp(axis_eta[a] + rand_range(-spread, spread), EtaLow, EtaHigh);
        phi = wrap_phi(axis_phi[a] + rand_range(-spread, spread));
      end else begin
        pt  = chance(2) ? PtMax : rand_range(1, 60);
        eta = chance(5) ? (chance(50) ? EtaLow : EtaHigh) : rand_range(-1200, 1200);
        phi = rand_range(-720, 719);
      end
      if (chance(3)) phi = rand_range(PhiLow, PhiHigh);
      kind = chance(5) ? int'(pick(8)) : rand_range(1, 5);
      if (chance(10) && p.size() > 0) pt = p[pick(p.size())].pt;
      p.push_back(particle(pt, eta, phi, kind, 1'(rand32())));
    end

    value = random_cfg();
    value.tau_inner = RadiusWidth'(random_radius());
    value.tau_outer = RadiusWidth'(chance(70) ? 8404 + rand_range(-8000, 30000) : random_radius());
    value.seed_pt = PtWidth'(rand_range(0, 100));
    value.seed_types = chance(50) ? 8'h02 : 8'(rand32());
    for (int g = 0; g < TargetKinds; g++) begin
      value.target[g].enable = chance(85);
      value.target[g].pt = PtWidth'(rand_range(0, 120));
      value.target[g].inner = RadiusWidth'(chance(50) ? rand_range(0, 100) : random_radius());
      value.target[g].outer = RadiusWidth'(chance(70) ? rand_range(2000, 30000) : random_radius());
    end

    case (pick(
        3
    ))
      0: writes = WritesDense;
      1: writes = WritesLate;
      default: writes = WritesSpread;
    endcase
    add_event($sformatf("random %0d", number), p, value, writes);
  endfunction

  // schedule: events back to back with a few gaps, and a few resets during a centre pass
  store_write_t [WordsPerBeat-1:0] writes_at[int];
  int swap_event[int];
  int sums_event[int];
  int sums_centre[int];
  int expected_sums = 0;

  function automatic void place_writes(input int e);
    int slot;
    int at;
    int count;
    count = events[e].stored.size();
    at = events[e].first_at + FirstWrite;
    if (events[e].writes == WritesLate) begin
      at = events[e].first_at + LastWrite + 1 - (count + 1) / 2;
    end
    slot = 0;
    while (slot < count) begin
      int room;
      int now;
      room = events[e].first_at + LastWrite - at + 1;
      if (room <= 0) $fatal(1, "%s: writes of event %0d do not fit", name, e);
      if (events[e].writes == WritesSpread && 2 * (room - 1) >= count - slot) begin
        now = int'(pick(3));
      end else begin
        now = 2;
      end
      if (now > count - slot) now = count - slot;
      if (now > 0) begin
        store_write_t [WordsPerBeat-1:0] pair;
        int lone;
        for (int w = 0; w < WordsPerBeat; w++) begin
          pair[w] = store_write_t'({rand32(), rand32()});
          pair[w].valid = 1'b0;
        end
        if (now == 2) begin
          int swapped;
          swapped = chance(20);
          for (int w = 0; w < WordsPerBeat; w++) begin
            int which;
            which = swapped ? 1 - w : w;
            pair[w].valid = 1'b1;
            pair[w].slot = SlotWidth'(slot + which);
            pair[w].particle = events[e].stored[slot+which];
          end
        end else begin
          lone = chance(70) ? 0 : 1;
          pair[lone].valid = 1'b1;
          pair[lone].slot = SlotWidth'(slot);
          pair[lone].particle = events[e].stored[slot];
        end
        // an event abandoned by a reset writes nothing after it
        if (events[e].swap_at < 0 && at >= events[e].reset_at) break;
        writes_at[at] = pair;
        slot += now;
      end
      at++;
    end
  endfunction

  function automatic void plan(input int directed);
    int at;
    at = FirstStart;
    foreach (events[e]) begin
      int next;
      events[e].first_at = at;
      events[e].swap_at = at + TimeSwap;
      next = at + SlotCycles + (chance(15) ? rand_range(1, 40) : 0);
      // A reset in the fill abandons the event, which then has no swap; one in
      // the centre pass cuts its sums off.
      if (e >= directed && e < events.size() - 1 && chance(
              Resets * 100 / (events.size() - directed)
          )) begin
        if (chance(40)) begin
          events[e].reset_at = at + FirstWrite + rand_range(0, LastWrite - FirstWrite);
          events[e].swap_at  = -1;
        end else begin
          events[e].reset_at = events[e].swap_at + rand_range(1, SumsOffset + 2 * Centres + 2);
        end
        if (next < events[e].reset_at + ResetCycles) begin
          next = events[e].reset_at + ResetCycles + rand_range(0, 10);
        end
      end
      at = next;

      place_writes(e);
    end

    // A reset of the next event's fill can cut this event's pass too.
    foreach (events[e]) begin
      if (events[e].swap_at < 0) continue;
      swap_event[events[e].swap_at] = e;
      for (int c = 0; c < Centres; c++) begin
        int out;
        bit cut;
        out = events[e].swap_at + SumsOffset + CentreCycles * c;
        cut = 1'b0;
        foreach (events[r]) begin
          if (events[r].reset_at >= 0 && events[r].reset_at <= out
              && events[r].reset_at + ResetCycles > events[e].swap_at) begin
            cut = 1'b1;
          end
        end
        if (!cut) begin
          sums_event[out]  = e;
          sums_centre[out] = c;
          expected_sums++;
        end
      end
    end
  endfunction

  // dut inputs, random outside the writes and the swap
  int cycle = 0;

  task automatic drive();
    swap = 1'b0;
    local_reset = 1'b0;
    foreach (events[e]) begin
      if (events[e].reset_at >= 0 && cycle >= events[e].reset_at
          && cycle < events[e].reset_at + ResetCycles) begin
        local_reset = 1'b1;
      end
    end
    for (int w = 0; w < WordsPerBeat; w++) begin
      store_write[w] = store_write_t'({rand32(), rand32()});
      store_write[w].valid = 1'b0;
    end
    if (writes_at.exists(cycle)) store_write = writes_at[cycle];
    for (int k = 0; k < LIST; k++) begin
      seed_list[k]   = list_entry_t'({rand32(), rand32()});
      target_list[k] = list_entry_t'({rand32(), rand32()});
    end
    cfg = random_cfg();
    if (swap_event.exists(cycle)) begin
      int e;
      e = swap_event[cycle];
      swap = 1'b1;
      seed_list = events[e].seeds;
      target_list = events[e].targets;
      cfg = events[e].cfg;
    end
  endtask

  // scoring
  int sums_seen = 0;
  int found_seen = 0;

  function automatic string show(input centre_sums_t value);
    return $sformatf(
        "found %b slot %0d pt %0d eta %0d phi %0d type %0d pv %b inner %0d charged %0d annulus %0d hits %h",
        value.found,
        value.item.slot,
        value.item.particle.pt,
        value.item.particle.eta,
        value.item.particle.phi,
        value.item.particle.kind,
        value.item.particle.pv,
        value.inner_pt,
        value.inner_charged,
        value.annulus_pt,
        value.seed_hits
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && !unit_rst_n) begin
      check(!sums_valid && !half_valid, $sformatf("%s: strobe in reset at cycle %0d", name, cycle));
    end else if (rst_n) begin
      if (sums_event.exists(cycle)) begin
        int e;
        int c;
        centre_sums_t want;
        e = sums_event[cycle];
        c = sums_centre[cycle];
        want = events[e].expected[c];
        check(sums_valid === 1'b1, $sformatf(
              "%s event %0d (%s): no sums_valid for centre %0d at cycle %0d",
              name,
              e,
              events[e].label,
              c,
              cycle
              ));
        check(sums.index === want.index && sums === want, $sformatf(
              "%s event %0d (%s) centre %0d: index %0d %s, expected %0d %s",
              name,
              e,
              events[e].label,
              c,
              sums.index,
              show(
                  sums
              ),
              want.index,
              show(
                  want
              )
              ));
        sums_seen++;
        found_seen += want.found;
      end else begin
        check(sums_valid === 1'b0, $sformatf("%s: sums_valid out of turn at cycle %0d", name, cycle
              ));
      end
    end
    cycle++;
  end

  function automatic void summarize();
    int full;
    int empty;
    int seeds;
    int targets;
    int shared;
    full = 0;
    empty = 0;
    seeds = 0;
    targets = 0;
    shared = 0;
    foreach (events[e]) begin
      full += events[e].stored.size() == PARTICLES;
      empty += events[e].stored.size() == 0;
      for (int c = 0; c < Centres && events[e].swap_at >= 0; c++) begin
        if (c < MaxList) seeds += events[e].expected[c].found;
        else targets += events[e].expected[c].found;
        if (c < MaxList && $countones(events[e].expected[c].seed_hits) > 1) shared++;
      end
      if (events[e].swap_at < 0) begin
        $display("%s: reset in event %0d, %0d cycles after its first beat, so it has no swap",
                 name, e, events[e].reset_at - events[e].first_at);
      end else if (events[e].reset_at >= 0) begin
        $display("%s: reset in event %0d, %0d cycles after its swap", name, e,
                 events[e].reset_at - events[e].swap_at);
      end
    end
    $display(
        "%s: %0d events (%0d full, %0d empty), %0d seed and %0d target centres, %0d seeds holding another seed, %0d sums scored (%0d found)",
        name, events.size(), full, empty, seeds, targets, shared, sums_seen, found_seen);
  endfunction

  initial begin
    int seed_value;
    int last_cycle;
    int directed;
    name = $sformatf("P%0d L%0d", PARTICLES, LIST);
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    seed_xorshift32(32'h6a09_e667 ^ (seed_value * 32'h0101_0101 + PARTICLES * 257 + LIST));
    if (TimeSwap + SumsOffset + CentreCycles * (Centres - 1) > LastSums) begin
      $fatal(1, "%s: the last centre would leave after cycle %0d", name, LastSums);
    end
    done = 1'b0;
    swap = 1'b0;
    local_reset = 1'b0;
    store_write = '0;
    seed_list = '0;
    target_list = '0;
    cfg = TauCfgDefault;

    add_directed();
    directed = events.size();
    for (int n = 0; n < RANDOM_EVENTS; n++) add_random(n);
    foreach (events[e]) expect_event(e);
    plan(directed);
    last_cycle = events[events.size()-1].swap_at + SumsOffset + CentreCycles * Centres + 8;

    while (cycle < last_cycle) begin
      @(negedge clk);
      drive();
    end

    check(sums_seen == expected_sums, $sformatf(
          "%s: %0d of %0d sums scored", name, sums_seen, expected_sums));
    summarize();
    done = 1'b1;
  end

endmodule
