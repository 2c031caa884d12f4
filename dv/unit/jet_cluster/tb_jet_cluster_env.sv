module tb_jet_cluster_env
  import lpw_jet_pkg::*;
  import tb_unit_pkg::*;
  import tb_jet_cluster_ref_pkg::*;
#(
    parameter int unsigned CANDIDATES = 128,
    parameter int unsigned JETS = 16,
    parameter int RANDOM_EVENTS = 100
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int MaxEvents = 64 + RANDOM_EVENTS;
  localparam int FirstSwap = 20;
  localparam int MaskOffset = 5;
  localparam int SumsOffset = 12;
  localparam int CountsOffset = 67;
  localparam int LastPt = 65535;
  localparam int EtaLow = -2048;
  localparam int EtaHigh = 2047;
  localparam int PhiLow = -1024;
  localparam int PhiHigh = 1023;
  localparam int ConeR2Max = 131071;
  localparam int ResetCycles = 3;
  localparam int Resets = 6;

  string name;
  logic  unit_rst_n;
  logic  local_reset;

  assign unit_rst_n = rst_n && !local_reset;

  // dut ports
  logic swap;
  entry_t [CANDIDATES-1:0] list;
  jet_cfg_t cfg;
  entry_t [CANDIDATES-1:0] store;
  logic mask_valid;
  seed_t seed;
  logic [CANDIDATES-1:0] in_cone;
  logic [CANDIDATES-1:0] wrap_up;
  logic [CANDIDATES-1:0] wrap_down;
  logic counts_valid;
  logic seeds_left;
  logic [ParticleCountWidth-1:0] clustered;
  logic sums_valid;
  jet_sums_t sums;

  lpw_jet_cluster #(
      .CANDIDATES(CANDIDATES),
      .JETS(JETS)
  ) cluster (
      .clk(clk),
      .rst_n(unit_rst_n),
      .swap(swap),
      .list(list),
      .cfg(cfg),
      .store(store),
      .mask_valid(mask_valid),
      .seed(seed),
      .in_cone(in_cone),
      .wrap_up(wrap_up),
      .wrap_down(wrap_down),
      .counts_valid(counts_valid),
      .seeds_left(seeds_left),
      .clustered(clustered)
  );

  lpw_jet_sums #(
      .CANDIDATES(CANDIDATES)
  ) sums_unit (
      .clk(clk),
      .rst_n(unit_rst_n),
      .store(store),
      .mask_valid(mask_valid),
      .seed(seed),
      .in_cone(in_cone),
      .wrap_up(wrap_up),
      .wrap_down(wrap_down),
      .sums_valid(sums_valid),
      .sums(sums)
  );

  // events
  typedef struct {
    string label;
    int swap_at;
    jet_cfg_t cfg;
    slot_t slots[];
    event_ref_t expected;
    int reset_at;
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

  function automatic slot_t particle(input int pt, input int eta, input int phi);
    slot_t p;
    p.valid = 1'b1;
    p.pt = pt;
    p.eta = eta;
    p.phi = phi;
    p.pt_eta = pt * eta;
    p.pt_phi = pt * phi;
    return p;
  endfunction

  // slots past the kept particles hold whatever the sorter left there
  function automatic slot_t leftover();
    slot_t p;
    p = particle(int'(rand32() % 65536), rand_range(EtaLow, EtaHigh), rand_range(PhiLow, PhiHigh));
    p.valid = 1'b0;
    return p;
  endfunction

  // kept particles in the sorter's order: pt falling, ties in arrival order
  function automatic void add_event(input string label, input slot_t arrivals[$], input int cone_r2,
                                    input int seed_pt);
    event_t e;
    slot_t  ordered[$];
    if (arrivals.size() > CANDIDATES)
      $fatal(1, "%s: %s has %0d particles", name, label, arrivals.size());
    foreach (arrivals[a]) begin
      int at;
      at = ordered.size();
      while (at > 0 && ordered[at-1].pt < arrivals[a].pt) at--;
      ordered.insert(at, arrivals[a]);
    end
    e.label = label;
    e.cfg.cone_r2 = ConeR2Width'(cone_r2);
    e.cfg.seed_pt = PtWidth'(seed_pt);
    e.cfg.constituent_pt = PtWidth'(rand32());
    e.slots = new[CANDIDATES];
    for (int i = 0; i < CANDIDATES; i++) begin
      e.slots[i] = i < ordered.size() ? ordered[i] : leftover();
    end
    e.expected = clustered_event(e.slots, cone_r2, seed_pt, JETS);
    e.reset_at = -1;
    events.push_back(e);
  endfunction

  // directed events
  function automatic void add_directed();
    slot_t p[$];

    p.delete();
    for (int i = 0; i < CANDIDATES; i++) begin
      p.push_back(particle(
                  rand_range(4, 400), rand_range(-30, 30), wrap_phi(700 + rand_range(-30, 30))));
    end
    add_event("every particle in one cone", p, 8404, 20);

    p.delete();
    p.push_back(particle(500, 100, 719));
    p.push_back(particle(300, 100, -720));
    p.push_back(particle(200, 105, -700));
    p.push_back(particle(100, 95, 700));
    p.push_back(particle(90, -300, -720));
    p.push_back(particle(80, -300, 719));
    p.push_back(particle(70, -310, -715));
    p.push_back(particle(60, 400, 0));
    add_event("seeds and members across phi = +-pi", p, 2000, 20);

    p.delete();
    p.push_back(particle(900, EtaHigh, 0));
    p.push_back(particle(800, EtaLow, 0));
    p.push_back(particle(700, EtaHigh - 362, 3));
    p.push_back(particle(600, EtaLow + 362, 0));
    p.push_back(particle(500, EtaLow + 361, -10));
    p.push_back(particle(400, EtaHigh, 719));
    p.push_back(particle(300, EtaLow, -720));
    add_event("eta at -2048 and 2047", p, ConeR2Max, 20);

    p.delete();
    p.push_back(particle(1000, 0, 0));
    p.push_back(particle(90, 90, 0));
    p.push_back(particle(80, 90, 1));
    p.push_back(particle(70, 0, -90));
    p.push_back(particle(60, -1, -90));
    p.push_back(particle(50, -54, 72));
    p.push_back(particle(40, 54, -73));
    add_event("dr2 at cone_r2 and one beyond", p, 8100, 1000);

    p.delete();
    p.push_back(particle(1000, 0, 710));
    p.push_back(particle(90, 0, -720 + 80));
    p.push_back(particle(80, 1, -720 + 80));
    add_event("dr2 at cone_r2 across the wrap", p, 8100, 1000);

    p.delete();
    p.push_back(particle(50, 0, 0));
    p.push_back(particle(20, 500, 0));
    p.push_back(particle(19, -500, 0));
    p.push_back(particle(20, 0, 500));
    add_event("pt at seed_pt", p, 100, 20);

    p.delete();
    for (int i = 0; i < JETS + 3; i++) begin
      p.push_back(particle(100 + 10 * i, -1500 + 150 * i, -700 + 70 * i));
    end
    add_event("more seeds than jets", p, 400, 20);

    p.delete();
    add_event("no particle", p, 8404, 20);

    p.delete();
    p.push_back(particle(25, -7, 3));
    add_event("one particle", p, 8404, 20);

    p.delete();
    p.push_back(particle(10, 7, 3));
    add_event("one particle below seed_pt", p, 8404, 20);

    p.delete();
    for (int i = 0; i < CANDIDATES; i++) begin
      p.push_back(particle(rand_range(1, 2000), rand_range(-600, 600), rand_range(-720, 719)));
    end
    add_event("all slots full", p, 8404, 20);

    p.delete();
    for (int i = 0; i < CANDIDATES; i++) begin
      p.push_back(particle(LastPt, i % 2 == 0 ? EtaLow : EtaLow + 1, i % 3 == 0 ? -720 : 719));
    end
    add_event("all slots full at full-scale pt", p, 4, 1);

    p.delete();
    for (int i = 0; i < CANDIDATES; i++) begin
      p.push_back(particle(LastPt - i % 3, EtaHigh - i % 2, 0));
    end
    add_event("full-scale pt and eta in one cone", p, 8404, LastPt);

    p.delete();
    p.push_back(particle(600, 0, PhiHigh));
    p.push_back(particle(500, 0, PhiLow));
    p.push_back(particle(400, 20, -417));
    p.push_back(particle(300, 0, PhiHigh - 20));
    p.push_back(particle(200, 0, -720));
    p.push_back(particle(100, 0, PhiLow + 30));
    add_event("illegal phi 1023 and -1024", p, 2000, 20);

    p.delete();
    p.push_back(particle(400, -50, 600));
    p.push_back(particle(400, 50, 600));
    p.push_back(particle(400, 0, 600));
    p.push_back(particle(300, 0, 601));
    p.push_back(particle(300, 0, 599));
    add_event("equal pt in arrival order", p, 1, 1);

    p.delete();
    for (int i = 0; i < CANDIDATES; i++) begin
      p.push_back(particle(rand_range(1, 50), rand_range(-100, 100), rand_range(-100, 100)));
    end
    add_event("largest cone_r2", p, ConeR2Max, 1);
  endfunction

  function automatic int random_cone_r2();
    case (pick(
        4
    ))
      0: return rand_range(1, ConeR2Max);
      1: return 8404;
      default: return rand_range(191, 52525);
    endcase
  endfunction

  // hard jets over soft particles, some at the eta edges and past the legal phi
  function automatic void add_random(input int number);
    slot_t p[$];
    int count;
    int axes;
    case (pick(
        5
    ))
      0: count = CANDIDATES;
      1: count = rand_range(0, 8);
      default: count = rand_range(0, CANDIDATES);
    endcase
    axes = rand_range(0, 4);
    for (int i = 0; i < count; i++) begin
      int pt;
      int eta;
      int phi;
      if (axes > 0 && chance(40)) begin
        int axis;
        axis = pick(axes);
        pt   = rand_range(4, chance(5) ? LastPt : 1200);
        eta  = clamp(-1800 + 900 * axis + rand_range(-120, 120), EtaLow, EtaHigh);
        phi  = wrap_phi(-700 + 380 * axis + rand_range(-120, 120));
      end else begin
        pt  = chance(2) ? LastPt : rand_range(1, 60);
        eta = chance(5) ? (chance(50) ? EtaLow : EtaHigh) : rand_range(-1200, 1200);
        phi = rand_range(-720, 719);
      end
      if (chance(3)) phi = rand_range(PhiLow, PhiHigh);
      p.push_back(particle(pt, eta, phi));
    end
    add_event($sformatf("random %0d", number), p, random_cone_r2(), rand_range(1, 120));
  endfunction

  // swap cycles: back to back with a few gaps, and a few resets inside random events
  int expected_masks = 0;
  int expected_held = 0;
  int expected_sums = 0;
  int expected_counts = 0;

  function automatic void plan(input int directed);
    int at;
    at = FirstSwap;
    foreach (events[e]) begin
      int end_at;
      events[e].swap_at = at;
      if (e >= directed && e < events.size() - 1 && chance(
              Resets * 100 / (events.size() - directed)
          )) begin
        events[e].reset_at = at + rand_range(1, CountsOffset + 2);
        at = events[e].reset_at + ResetCycles + rand_range(0, 20);
      end else begin
        at += SlotCycles + (chance(15) ? rand_range(1, 40) : 0);
      end

      end_at = events[e].reset_at < 0 ? events[e].swap_at + SlotCycles : events[e].reset_at;
      for (int k = 0; k < 4 * JETS; k++) begin
        if (events[e].swap_at + MaskOffset + k < end_at) begin
          if (k % 4 == 0) expected_masks++;
          else expected_held++;
        end
        if (k % 4 == 0 && events[e].swap_at + SumsOffset + k < end_at) expected_sums++;
      end
      expected_counts += events[e].swap_at + CountsOffset < end_at;
    end
  endfunction

  // dut inputs, random outside the swap cycle
  int cycle = 0;
  int drive_next = 0;

  function automatic entry_t to_entry(input slot_t p);
    entry_t entry;
    entry.valid = p.valid;
    entry.particle.pt = PtWidth'(p.pt);
    entry.particle.eta = EtaWidth'(p.eta);
    entry.particle.phi = PhiWidth'(p.phi);
    entry.particle.pt_eta = PtEtaWidth'(p.pt_eta);
    entry.particle.pt_phi = PtPhiWidth'(p.pt_phi);
    return entry;
  endfunction

  task automatic drive();
    swap = 1'b0;
    local_reset = 1'b0;
    foreach (events[e]) begin
      if (events[e].reset_at >= 0 && cycle >= events[e].reset_at
          && cycle < events[e].reset_at + ResetCycles) begin
        local_reset = 1'b1;
      end
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      list[i] = to_entry(leftover());
      list[i].valid = 1'(rand32());
    end
    cfg = jet_cfg_t'($bits(jet_cfg_t)'({rand32(), rand32()}));
    if (drive_next < events.size() && cycle == events[drive_next].swap_at) begin
      swap = 1'b1;
      cfg  = events[drive_next].cfg;
      for (int i = 0; i < CANDIDATES; i++) list[i] = to_entry(events[drive_next].slots[i]);
      drive_next++;
    end
  endtask

  // scoring
  int masks_seen = 0;
  int sums_seen = 0;
  int counts_seen = 0;
  int masks_held = 0;

  function automatic string tag(input int e);
    return $sformatf("%s event %0d (%s)", name, e, events[e].label);
  endfunction

  // the latest event whose output window has begun by this cycle, none once a reset has cut it off
  function automatic int event_at(input int offset);
    int found;
    found = -1;
    foreach (events[e]) begin
      if (events[e].swap_at + offset <= cycle) found = e;
    end
    if (found >= 0 && events[found].reset_at >= 0 && cycle >= events[found].reset_at) found = -1;
    return found;
  endfunction

  function automatic void check_mask(input int e, input int k, input string when);
    jet_ref_t jet;
    logic [CANDIDATES-1:0] member;
    logic [CANDIDATES-1:0] up;
    logic [CANDIDATES-1:0] down;
    seed_t want;
    jet = events[e].expected.jets[k];
    for (int i = 0; i < CANDIDATES; i++) begin
      member[i] = jet.member[i];
      up[i] = jet.up[i];
      down[i] = jet.down[i];
    end
    want.found = jet.found;
    want.index = JetIndexWidth'(k);
    want.eta   = EtaWidth'(jet.seed_eta);
    want.phi   = PhiWidth'(jet.seed_phi);
    check(seed === want, $sformatf(
          "%s jet %0d %s: seed found %b index %0d eta %0d phi %0d, expected %b %0d %0d %0d",
          tag(
              e
          ),
          k,
          when,
          seed.found,
          seed.index,
          seed.eta,
          seed.phi,
          want.found,
          want.index,
          want.eta,
          want.phi
          ));
    check(in_cone === member, $sformatf(
          "%s jet %0d %s: in_cone %h, expected %h", tag(e), k, when, in_cone, member));
    check(wrap_up === up, $sformatf(
          "%s jet %0d %s: wrap_up %h, expected %h", tag(e), k, when, wrap_up, up));
    check(wrap_down === down, $sformatf(
          "%s jet %0d %s: wrap_down %h, expected %h", tag(e), k, when, wrap_down, down));
  endfunction

  function automatic void check_sums(input int e, input int k);
    jet_ref_t  jet;
    jet_sums_t want;
    jet = events[e].expected.jets[k];
    want.found = jet.found;
    want.index = JetIndexWidth'(k);
    want.seed_eta = EtaWidth'(jet.seed_eta);
    want.seed_phi = PhiWidth'(jet.seed_phi);
    want.pt = SumPtWidth'(jet.pt);
    want.pt_eta = SumPtEtaWidth'(jet.pt_eta);
    want.pt_phi = SumPtPhiWidth'(jet.pt_phi);
    want.pt_up = SumPtWidth'(jet.pt_up);
    want.pt_down = SumPtWidth'(jet.pt_down);
    want.count = ParticleCountWidth'(jet.count);
    check(sums === want, $sformatf(
          "%s jet %0d sums: found %b index %0d seed %0d %0d S %0d E %0d F %0d U %0d D %0d count %0d, expected %b %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          tag(
              e
          ),
          k,
          sums.found,
          sums.index,
          sums.seed_eta,
          sums.seed_phi,
          sums.pt,
          sums.pt_eta,
          sums.pt_phi,
          sums.pt_up,
          sums.pt_down,
          sums.count,
          want.found,
          want.index,
          want.seed_eta,
          want.seed_phi,
          want.pt,
          want.pt_eta,
          want.pt_phi,
          want.pt_up,
          want.pt_down,
          want.count
          ));
  endfunction

  function automatic void check_store(input int e);
    bit same;
    same = 1'b1;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (store[i] !== to_entry(events[e].slots[i])) same = 1'b0;
    end
    check(same, $sformatf("%s: store differs from the list loaded at the swap", tag(e)));
  endfunction

  always @(posedge clk) begin
    if (rst_n && !unit_rst_n) begin
      check(!mask_valid && !sums_valid && !counts_valid, $sformatf(
            "%s: strobe in reset at cycle %0d", name, cycle));
    end else if (rst_n) begin
      int e;
      int offset;

      // seed and masks of jet k from cycle 95 + 4k, held for four cycles
      e = event_at(MaskOffset);
      offset = e < 0 ? -1 : cycle - events[e].swap_at - MaskOffset;
      if (offset >= 0 && offset < 4 * JETS && offset % 4 == 0) begin
        check(mask_valid === 1'b1, $sformatf(
              "%s: no mask_valid for jet %0d at cycle %0d", tag(e), offset / 4, cycle));
        check_mask(e, offset / 4, "at mask_valid");
        check_store(e);
        masks_seen++;
      end else begin
        check(mask_valid === 1'b0, $sformatf("%s: mask_valid out of turn at cycle %0d", name, cycle
              ));
        if (offset >= 0 && offset < 4 * JETS) begin
          check_mask(e, offset / 4, "held");
          masks_held++;
        end
      end

      // sums of jet k in cycle 102 + 4k
      e = event_at(SumsOffset);
      offset = e < 0 ? -1 : cycle - events[e].swap_at - SumsOffset;
      if (offset >= 0 && offset < 4 * JETS && offset % 4 == 0) begin
        check(sums_valid === 1'b1, $sformatf(
              "%s: no sums_valid for jet %0d at cycle %0d", tag(e), offset / 4, cycle));
        check_sums(e, offset / 4);
        sums_seen++;
      end else begin
        check(sums_valid === 1'b0, $sformatf("%s: sums_valid out of turn at cycle %0d", name, cycle
              ));
      end

      // event counts in cycle 157
      e = event_at(CountsOffset);
      if (e >= 0 && cycle == events[e].swap_at + CountsOffset) begin
        check(counts_valid === 1'b1, $sformatf("%s: no counts_valid at cycle %0d", tag(e), cycle));
        check(
            seeds_left === events[e].expected.seeds_left && clustered === ParticleCountWidth'(
              events[e].expected.clustered),
            $sformatf(
            "%s: seeds_left %b clustered %0d, expected %b %0d",
            tag(
                e
            ),
            seeds_left,
            clustered,
            events[e].expected.seeds_left,
            events[e].expected.clustered
            ));
        counts_seen++;
      end else begin
        check(counts_valid === 1'b0, $sformatf(
              "%s: counts_valid out of turn at cycle %0d", name, cycle));
      end
    end
    cycle++;
  end

  function automatic void summarize();
    int jets_found;
    int seeds_left_events;
    int full_events;
    int members;
    int wrapped;
    int largest;
    jets_found = 0;
    seeds_left_events = 0;
    full_events = 0;
    members = 0;
    wrapped = 0;
    largest = 0;
    foreach (events[e]) begin
      seeds_left_events += events[e].expected.seeds_left;
      full_events += events[e].expected.kept == CANDIDATES;
      foreach (events[e].expected.jets[k]) begin
        jet_ref_t jet;
        jet = events[e].expected.jets[k];
        jets_found += jet.found;
        members += jet.count;
        if (jet.count > largest) largest = jet.count;
        foreach (jet.up[i]) wrapped += jet.up[i] + jet.down[i];
      end
    end
    foreach (events[e]) begin
      if (events[e].reset_at >= 0) begin
        $display("%s: reset in event %0d, %0d cycles after its swap", name, e,
                 events[e].reset_at - events[e].swap_at);
      end
    end
    $display(
        "%s: %0d events (%0d full, %0d with seeds left), %0d jets, %0d members (%0d wrapped), largest jet %0d",
        name, events.size(), full_events, seeds_left_events, jets_found, members, wrapped, largest);
  endfunction

  initial begin
    int seed_value;
    int last_cycle;
    int directed;
    name = $sformatf("C%0d J%0d", CANDIDATES, JETS);
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    seed_xorshift32(32'h3c6e_f372 ^ (seed_value * 32'h0101_0101 + CANDIDATES * 131 + JETS));
    done = 1'b0;
    swap = 1'b0;
    local_reset = 1'b0;
    for (int i = 0; i < CANDIDATES; i++) list[i] = '0;
    cfg = JetCfgDefault;

    add_directed();
    directed = events.size();
    for (int n = 0; n < RANDOM_EVENTS; n++) add_random(n);
    plan(directed);
    last_cycle = events[events.size()-1].swap_at + SlotCycles;

    while (cycle < last_cycle) begin
      @(negedge clk);
      drive();
    end

    check(drive_next == events.size(), $sformatf(
          "%s: %0d of %0d events driven", name, drive_next, events.size()));
    check(masks_seen == expected_masks && masks_held == expected_held, $sformatf(
          "%s: %0d of %0d masks and %0d of %0d held masks scored",
          name,
          masks_seen,
          expected_masks,
          masks_held,
          expected_held
          ));
    check(sums_seen == expected_sums && counts_seen == expected_counts, $sformatf(
          "%s: %0d of %0d sums and %0d of %0d counts scored",
          name,
          sums_seen,
          expected_sums,
          counts_seen,
          expected_counts
          ));
    summarize();
    done = 1'b1;
  end

endmodule
