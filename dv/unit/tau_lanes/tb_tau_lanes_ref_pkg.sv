package tb_tau_lanes_ref_pkg;

  import lpw_tau_pkg::*;

  // Cone sums of one centre, from the geometry of the specification in plain
  // integers: no saturation of the eta distance and no narrow widths.

  // edge cases met, over every centre the model has summed
  int inner_edges = 0;
  int outer_edges = 0;
  int wrapped_members = 0;
  int far_eta_pairs = 0;

  function automatic int wrap_dphi(input int raw);
    if (raw >= 720) return raw - 1440;
    if (raw < -720) return raw + 1440;
    return raw;
  endfunction

  function automatic int distance_sq(input particle_t centre, input particle_t particle);
    int deta;
    int dphi;
    deta = int'(particle.eta) - int'(centre.eta);
    dphi = wrap_dphi(int'(particle.phi) - int'(centre.phi));
    return deta * deta + dphi * dphi;
  endfunction

  function automatic bit charged(input particle_t particle);
    return particle.kind == 3'd1 || particle.kind == 3'd2 || particle.kind == 3'd3;
  endfunction

  // radii of a target by its type: electron, muon, photon
  function automatic int target_group(input particle_t particle);
    case (particle.kind)
      3'd2: return 0;
      3'd3: return 1;
      3'd5: return 2;
      default: return -1;
    endcase
  endfunction

  // Centre c below 16 is seed list entry c, and 16 and up target list entry
  // c - 16; an entry beyond the list or not valid is a null centre.
  function automatic centre_sums_t centre_sums(
      input int index, input bit stored_valid[], input particle_t stored[],
      input list_entry_t seeds[], input list_entry_t targets[], input tau_cfg_t cfg);
    centre_sums_t result;
    list_entry_t entry;
    bit seed_centre;
    int position;
    int inner;
    int outer;
    int inner_pt;
    int annulus_pt;
    int inner_charged;

    result = '0;
    result.index = CentreIndexWidth'(index);
    seed_centre = index < 16;
    position = index % 16;
    entry = '0;
    if (seed_centre && position < seeds.size()) entry = seeds[position];
    if (!seed_centre && position < targets.size()) entry = targets[position];
    if (!entry.valid) return result;

    result.found = 1'b1;
    result.item  = entry.item;
    if (seed_centre) begin
      inner = int'(cfg.tau_inner);
      outer = int'(cfg.tau_outer);
    end else begin
      int group;
      group = target_group(entry.item.particle);
      if (group < 0) begin
        $fatal(1, "tb_tau_lanes_ref_pkg: target of type %0d", entry.item.particle.kind);
      end
      inner = int'(cfg.target[group].inner);
      outer = int'(cfg.target[group].outer);
    end

    inner_pt = 0;
    annulus_pt = 0;
    inner_charged = 0;
    foreach (stored[i]) begin
      int dr2;
      if (!stored_valid[i]) continue;
      dr2 = distance_sq(entry.item.particle, stored[i]);
      if (dr2 <= inner) begin
        inner_pt += int'(stored[i].pt);
        inner_charged += charged(stored[i]);
      end else if (dr2 <= outer) begin
        annulus_pt += int'(stored[i].pt);
      end
      if (dr2 == inner) inner_edges++;
      if (dr2 == outer && outer > inner) outer_edges++;
      if (dr2 <= outer || dr2 <= inner) begin
        int raw;
        raw = int'(stored[i].phi) - int'(entry.item.particle.phi);
        if (raw != wrap_dphi(raw)) wrapped_members++;
      end
      if (int'(stored[i].eta) - int'(entry.item.particle.eta) >= 512
          || int'(entry.item.particle.eta) - int'(stored[i].eta) >= 512) begin
        far_eta_pairs++;
      end
    end
    if (inner_pt >= 2 ** SumPtWidth || annulus_pt >= 2 ** SumPtWidth) begin
      $fatal(1, "tb_tau_lanes_ref_pkg: a sum beyond %0d bits", SumPtWidth);
    end
    result.inner_pt = SumPtWidth'(inner_pt);
    result.annulus_pt = SumPtWidth'(annulus_pt);
    result.inner_charged = ChargedCountWidth'(inner_charged);

    // seeds in the inner cone of a seed centre
    if (seed_centre) begin
      foreach (seeds[j]) begin
        int dr2;
        dr2 = distance_sq(entry.item.particle, seeds[j].item.particle);
        if (seeds[j].valid && dr2 <= inner) result.seed_hits[j] = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
