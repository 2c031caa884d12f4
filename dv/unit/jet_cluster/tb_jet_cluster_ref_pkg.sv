package tb_jet_cluster_ref_pkg;

  // Cone loop and jet sums of the seeded-cone jet finder arithmetic
  // specification, in plain integers over the kept particles in list order.

  localparam int HalfTurn = 720;
  localparam int Turn = 1440;

  typedef struct {
    bit valid;
    int pt;
    int eta;
    int phi;
    int pt_eta;
    int pt_phi;
  } slot_t;

  typedef enum {
    WrapNone,
    WrapUp,
    WrapDown
  } wrap_e;

  typedef struct {
    bit found;
    int seed_slot;
    int seed_eta;
    int seed_phi;
    bit member[];
    bit up[];
    bit down[];
    longint pt;
    longint pt_eta;
    longint pt_phi;
    longint pt_up;
    longint pt_down;
    int count;
  } jet_ref_t;

  typedef struct {
    jet_ref_t jets[];
    bit seeds_left;
    int clustered;
    int kept;
  } event_ref_t;

  function automatic int wrapped_dphi(input int phi, input int seed_phi, output wrap_e wrap);
    int raw;
    raw = phi - seed_phi;
    if (raw >= HalfTurn) begin
      wrap = WrapDown;
      return raw - Turn;
    end
    if (raw < -HalfTurn) begin
      wrap = WrapUp;
      return raw + Turn;
    end
    wrap = WrapNone;
    return raw;
  endfunction

  function automatic event_ref_t clustered_event(input slot_t slots[], input int cone_r2,
                                                 input int seed_pt, input int jets);
    event_ref_t result;
    int index[$];
    bit used[];

    // the kept particles P[0] to P[n - 1], in slot order
    for (int i = 0; i < slots.size(); i++) begin
      if (slots[i].valid) index.push_back(i);
    end
    used = new[index.size()];
    result.kept = index.size();
    result.clustered = 0;
    result.jets = new[jets];

    for (int k = 0; k < jets; k++) begin
      jet_ref_t jet;
      int s;
      jet.member = new[slots.size()];
      jet.up = new[slots.size()];
      jet.down = new[slots.size()];
      jet.seed_slot = -1;
      jet.seed_eta = 0;
      jet.seed_phi = 0;
      jet.pt = 0;
      jet.pt_eta = 0;
      jet.pt_phi = 0;
      jet.pt_up = 0;
      jet.pt_down = 0;
      jet.count = 0;

      s = -1;
      for (int i = 0; i < index.size(); i++) begin
        if (!used[i]) begin
          s = i;
          break;
        end
      end
      jet.found = s >= 0 && slots[index[s]].pt >= seed_pt;

      if (jet.found) begin
        slot_t seed;
        bit joins[];
        seed = slots[index[s]];
        jet.seed_slot = index[s];
        jet.seed_eta = seed.eta;
        jet.seed_phi = seed.phi;
        joins = new[index.size()];
        for (int i = 0; i < index.size(); i++) begin
          slot_t p;
          int deta;
          int dphi;
          int dr2;
          wrap_e wrap;
          if (used[i]) continue;
          p = slots[index[i]];
          deta = p.eta - seed.eta;
          dphi = wrapped_dphi(p.phi, seed.phi, wrap);
          dr2 = deta * deta + dphi * dphi;
          if (dr2 <= cone_r2) begin
            joins[i] = 1'b1;
            jet.member[index[i]] = 1'b1;
            jet.up[index[i]] = wrap == WrapUp;
            jet.down[index[i]] = wrap == WrapDown;
            jet.pt += p.pt;
            jet.pt_eta += p.pt_eta;
            jet.pt_phi += p.pt_phi;
            if (wrap == WrapUp) jet.pt_up += p.pt;
            if (wrap == WrapDown) jet.pt_down += p.pt;
            jet.count++;
          end
        end
        for (int i = 0; i < index.size(); i++) begin
          if (joins[i]) used[i] = 1'b1;
        end
        result.clustered += jet.count;
      end
      result.jets[k] = jet;
    end

    result.seeds_left = 1'b0;
    for (int i = 0; i < index.size(); i++) begin
      if (!used[i] && slots[index[i]].pt >= seed_pt) result.seeds_left = 1'b1;
    end
    return result;
  endfunction

endpackage
