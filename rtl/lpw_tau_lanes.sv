module lpw_tau_lanes
  import lpw_tau_pkg::*;
#(
    parameter int unsigned PARTICLES = MaxParticles,
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    // the lanes keep no pv flag
    /* verilator lint_off UNUSEDSIGNAL */
    input store_write_t [WordsPerBeat-1:0] store_write,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   swap,
    input list_entry_t [LIST-1:0] seed_list,
    input list_entry_t [LIST-1:0] target_list,
    // the lanes read the radii only
    /* verilator lint_off UNUSEDSIGNAL */
    input tau_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                           half_valid,
    output logic                                           half_first,
    output logic       [CentreIndexWidth-1:0]              half_index,
    output logic                                           half_found,
    output list_item_t                                     half_item,
    output logic       [     PARTICLES/2-1:0][PtWidth-1:0] inner_pt,
    output logic       [     PARTICLES/2-1:0][PtWidth-1:0] annulus_pt,
    output logic       [     PARTICLES/2-1:0]              inner_charged,
    output logic       [         MaxList-1:0]              seed_hits
);

  localparam int unsigned Lanes = PARTICLES / 2;
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned LaneStages = 3;
  localparam int unsigned DetaWidth = EtaWidth + 1;
  localparam int unsigned RawPhiWidth = PhiWidth + 1;
  localparam int unsigned DistanceWidth = 9;
  localparam int unsigned DetaSqWidth = 2 * DistanceWidth;
  localparam int unsigned DphiSqWidth = 2 * PhiWidth - 3;
  localparam int unsigned Dr2Width = DphiSqWidth + 1;
  localparam logic signed [RawPhiWidth-1:0] HalfTurn = RawPhiWidth'(PhiHalfTurn);
  localparam logic signed [RawPhiWidth-1:0] FullTurn = RawPhiWidth'(PhiTurn);

  // what a lane reads of a stored particle
  typedef struct packed {
    logic charged;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
    logic [PtWidth-1:0] pt;
  } slot_t;

  typedef struct packed {
    logic found;
    list_item_t item;
    logic [RadiusWidth-1:0] inner;
    logic [RadiusWidth-1:0] outer;
  } centre_t;

  typedef struct packed {
    logic first;
    logic [CentreIndexWidth-1:0] index;
    logic found;
    list_item_t item;
  } tag_t;

  // a null entry is a centre with nothing in it
  function automatic centre_t centre_of(input list_entry_t entry,
                                        input logic [RadiusWidth-1:0] inner,
                                        input logic [RadiusWidth-1:0] outer);
    centre_t centre;
    centre = '0;
    if (entry.valid) begin
      centre.found = 1'b1;
      centre.item  = entry.item;
      centre.inner = inner;
      centre.outer = outer;
    end
    return centre;
  endfunction

  function automatic int unsigned group_of(input logic [TypeWidth-1:0] kind);
    case (kind)
      TypeMuon: return TargetMuon;
      TypePhoton: return TargetPhoton;
      default: return TargetElectron;
    endcase
  endfunction

  // fill store, up to two writes a cycle by slot
  slot_t [WordsPerBeat-1:0] write_slot;
  logic [PARTICLES-1:0][WordsPerBeat-1:0] write_hit;
  logic [PARTICLES-1:0] written;

  always_comb begin
    for (int w = 0; w < WordsPerBeat; w++) begin
      write_slot[w].charged = ChargedTypes[store_write[w].particle.kind];
      write_slot[w].phi = store_write[w].particle.phi;
      write_slot[w].eta = store_write[w].particle.eta;
      write_slot[w].pt = store_write[w].particle.pt;
    end
    for (int i = 0; i < PARTICLES; i++) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        write_hit[i][w] = store_write[w].valid && store_write[w].slot == SlotWidth'(i);
      end
      written[i] = |write_hit[i];
    end
  end

  slot_t [PARTICLES-1:0] fill;
  logic  [PARTICLES-1:0] fill_valid;

  always_ff @(posedge clk) begin
    for (int i = 0; i < PARTICLES; i++) begin
      if (write_hit[i][0]) begin
        fill[i] <= write_slot[0];
      end else if (write_hit[i][1]) begin
        fill[i] <= write_slot[1];
      end
    end
  end

  // The swap cycle's writes already belong to the next event, so they are
  // the only slots that stay valid across the swap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= '0;
    end else if (swap) begin
      fill_valid <= written;
    end else begin
      fill_valid <= fill_valid | written;
    end
  end

  // lane store, lane l holding slots l and l + Lanes
  slot_t [PARTICLES-1:0] store;
  logic  [PARTICLES-1:0] store_valid;

  always_ff @(posedge clk) begin
    if (swap) begin
      store <= fill;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid <= '0;
    end else if (swap) begin
      store_valid <= fill_valid;
    end
  end

  // centre list and the event's radii
  list_entry_t [LIST-1:0] seeds;
  list_entry_t [LIST-1:0] targets;
  logic [RadiusWidth-1:0] tau_inner;
  logic [RadiusWidth-1:0] tau_outer;
  logic [TargetKinds-1:0][RadiusWidth-1:0] target_inner;
  logic [TargetKinds-1:0][RadiusWidth-1:0] target_outer;

  always_ff @(posedge clk) begin
    if (swap) begin
      seeds <= seed_list;
      targets <= target_list;
      tau_inner <= cfg.tau_inner;
      tau_outer <= cfg.tau_outer;
      for (int g = 0; g < TargetKinds; g++) begin
        target_inner[g] <= cfg.target[g].inner;
        target_outer[g] <= cfg.target[g].outer;
      end
    end
  end

  // centre sequence, each centre for two cycles from the cycle after the swap
  logic passing;
  logic second;
  logic [CentreIndexWidth-1:0] index;
  logic [CentreIndexWidth-1:0] next_index;
  centre_t centre;
  centre_t next_centre;

  assign next_index = index + 1'b1;

  always_comb begin
    list_entry_t entry;
    int unsigned group;
    entry = '0;
    for (int c = 0; c < LIST; c++) begin
      if (next_index == CentreIndexWidth'(c)) entry = seeds[c];
      if (next_index == CentreIndexWidth'(MaxList + c)) entry = targets[c];
    end
    group = group_of(entry.item.particle.kind);
    if (next_index < CentreIndexWidth'(MaxList)) begin
      next_centre = centre_of(entry, tau_inner, tau_outer);
    end else begin
      next_centre = centre_of(entry, target_inner[group], target_outer[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passing <= 1'b0;
      second  <= 1'b0;
      index   <= '0;
    end else if (swap) begin
      passing <= 1'b1;
      second  <= 1'b0;
      index   <= '0;
    end else if (passing) begin
      second <= !second;
      if (second) begin
        passing <= index != CentreIndexWidth'(Centres - 1);
        index   <= next_index;
      end
    end
  end

  // centre 0 comes straight from the lists, because their copies load at the same edge
  always_ff @(posedge clk) begin
    if (swap) begin
      centre <= centre_of(seed_list[0], cfg.tau_inner, cfg.tau_outer);
    end else if (passing && second) begin
      centre <= next_centre;
    end
  end

  // centre tags beside the lane stages
  logic [LaneStages-1:1] tag_valid;
  tag_t [LaneStages-1:1] tag;
  logic [2:1][RadiusWidth-1:0] tag_inner;
  logic [2:1][RadiusWidth-1:0] tag_outer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[LaneStages-2:1], passing};
    end
  end

  always_ff @(posedge clk) begin
    tag <= {tag[LaneStages-2:1], {!second, index, centre.found, centre.item}};
    tag_inner <= {tag_inner[1], centre.inner};
    tag_outer <= {tag_outer[1], centre.outer};
  end

  // stage 1: differences and phi wrap
  // Every radius is below 2^17, so an eta distance of 363 or more is outside
  // every cone and the distance saturates at 511.
  logic [Lanes-1:0][DistanceWidth-1:0] eta_distance;
  logic [Lanes-1:0][PhiWidth-1:0] dphi;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      logic signed [EtaWidth-1:0] eta;
      logic signed [PhiWidth-1:0] phi;
      logic signed [DetaWidth-1:0] ahead;
      logic signed [DetaWidth-1:0] behind;
      logic [DetaWidth-1:0] distance;
      logic signed [RawPhiWidth-1:0] raw;

      eta = second ? store[l+Lanes].eta : store[l].eta;
      phi = second ? store[l+Lanes].phi : store[l].phi;
      ahead = DetaWidth'(eta) - DetaWidth'(centre.item.particle.eta);
      behind = DetaWidth'(centre.item.particle.eta) - DetaWidth'(eta);
      distance = ahead < 0 ? behind : ahead;
      eta_distance[l] <= distance >> DistanceWidth != '0 ? '1 : DistanceWidth'(distance);

      raw = RawPhiWidth'(phi) - RawPhiWidth'(centre.item.particle.phi);
      if (raw >= HalfTurn) begin
        dphi[l] <= PhiWidth'(raw - FullTurn);
      end else if (raw < -HalfTurn) begin
        dphi[l] <= PhiWidth'(raw + FullTurn);
      end else begin
        dphi[l] <= PhiWidth'(raw);
      end
    end
  end

  // stage 2: squares
  logic [Lanes-1:0][DetaSqWidth-1:0] deta_sq;
  logic [Lanes-1:0][DphiSqWidth-1:0] dphi_sq;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      deta_sq[l] <= eta_distance[l] * eta_distance[l];
      dphi_sq[l] <= DphiSqWidth'($signed(dphi[l]) * $signed(dphi[l]));
    end
  end

  // stage 3: dr2, both radii side by side, and the members' pt
  logic [Lanes-1:0] in_inner;
  logic [Lanes-1:0] in_outer;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [Dr2Width-1:0] dr2;
      dr2 = Dr2Width'(deta_sq[l]) + Dr2Width'(dphi_sq[l]);
      in_inner[l] = dr2 <= Dr2Width'(tag_inner[2]);
      in_outer[l] = dr2 <= Dr2Width'(tag_outer[2]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      logic [PtWidth-1:0] pt;
      logic charged;
      logic live;
      pt = tag[2].first ? store[l].pt : store[l+Lanes].pt;
      charged = tag[2].first ? store[l].charged : store[l+Lanes].charged;
      live = tag_valid[2] && tag[2].found && (tag[2].first ? store_valid[l] : store_valid[l+Lanes]);
      inner_pt[l] <= live && in_inner[l] ? pt : '0;
      annulus_pt[l] <= live && !in_inner[l] && in_outer[l] ? pt : '0;
      inner_charged[l] <= live && in_inner[l] && charged;
    end
  end

  // A seed is a stored particle, so its lane's cone test is its own. Each
  // half reports the seeds whose slots it holds.
  always_ff @(posedge clk) begin
    seed_hits <= '0;
    for (int j = 0; j < LIST; j++) begin
      logic [SlotWidth-1:0] slot;
      slot = seeds[j].item.slot;
      seed_hits[j] <= tag_valid[2] && tag[2].found && tag[2].index < CentreIndexWidth'(MaxList)
          && seeds[j].valid && slot[LaneWidth] == !tag[2].first && in_inner[slot[LaneWidth-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
    end else begin
      half_valid <= tag_valid[LaneStages-1];
    end
  end

  always_ff @(posedge clk) begin
    half_first <= tag[LaneStages-1].first;
    half_index <= tag[LaneStages-1].index;
    half_found <= tag[LaneStages-1].found;
    half_item  <= tag[LaneStages-1].item;
  end

`ifndef SYNTHESIS
  localparam logic [MaxList-1:0] ListBits = MaxList'((1 << LIST) - 1);

  initial begin
    assert (PARTICLES == 32 || PARTICLES == 64 || PARTICLES == 128)
    else $fatal(1, "lpw_tau_lanes: PARTICLES must be 32, 64 or 128");
    assert (LIST == 4 || LIST == 8 || LIST == 16)
    else $fatal(1, "lpw_tau_lanes: LIST must be 4, 8 or 16");
    assert (TimeCentreStart == TimeSwap + 1 && Centres * CentreCycles <= SlotCycles)
    else $fatal(1, "lpw_tau_lanes: the centre pass must start after the swap and fit an event");
  end

  function automatic bit list_packed(input list_entry_t [LIST-1:0] entries);
    for (int i = 1; i < LIST; i++) begin
      if (entries[i].valid && !entries[i-1].valid) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit list_stored(input list_entry_t [LIST-1:0] entries,
                                     input slot_t [PARTICLES-1:0] slots,
                                     input logic [PARTICLES-1:0] slots_valid);
    for (int i = 0; i < LIST; i++) begin
      if (entries[i].valid) begin
        int unsigned slot;
        slot = 32'(entries[i].item.slot);
        if (slot >= PARTICLES || !slots_valid[slot]) return 1'b0;
        if (slots[slot].pt != entries[i].item.particle.pt
            || slots[slot].eta != entries[i].item.particle.eta
            || slots[slot].phi != entries[i].item.particle.phi
            || slots[slot].charged != ChargedTypes[entries[i].item.particle.kind]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit targets_typed(input list_entry_t [LIST-1:0] entries);
    for (int i = 0; i < LIST; i++) begin
      if (entries[i].valid && entries[i].item.particle.kind != TypeElectron
          && entries[i].item.particle.kind != TypeMuon
          && entries[i].item.particle.kind != TypePhoton) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // writes inside the store, never two to one slot
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write[0].valid |-> 32'(store_write[0].slot) < PARTICLES);
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write[1].valid |-> 32'(store_write[1].slot) < PARTICLES);
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write[0].valid && store_write[1].valid |-> store_write[0].slot != store_write[1].slot);

  // one pass at a time; the lists hold stored particles, valid from entry 0
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !passing && tag_valid == '0);
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> list_packed(
      seed_list
  ) && list_packed(
      target_list
  ));
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> list_stored(
      seed_list, fill, fill_valid
  ) && list_stored(
      target_list, fill, fill_valid
  ));
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> targets_typed(target_list));

  // every centre for two cycles, 32 of them, from the cycle after the swap
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> ##(LaneStages + 1) half_valid && half_first && half_index == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> ##(LaneStages + CentreCycles * Centres)
      half_valid && !half_first && half_index == CentreIndexWidth'(Centres - 1)
      ##1 !half_valid);
  assert property (@(posedge clk) disable iff (!rst_n) half_valid && half_first |=>
      half_valid && !half_first && $stable(
      half_index
  ) && $stable(
      half_found
  ) && $stable(
      half_item
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && !half_first && half_index != CentreIndexWidth'(Centres - 1) |=>
      half_valid && half_first && half_index == $past(
      half_index
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && half_first && half_index != '0 |-> $past(
      half_valid
  ));

  // nothing from a null centre or outside the pass
  assert property (@(posedge clk) disable iff (!rst_n) !half_valid || !half_found |->
      inner_pt == '0 && annulus_pt == '0 && inner_charged == '0 && seed_hits == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && !half_found |-> half_item == '0);

  // a particle is in the cone or the annulus, never both
  function automatic bit lanes_apart(input logic [Lanes-1:0][PtWidth-1:0] inner,
                                     input logic [Lanes-1:0][PtWidth-1:0] annulus,
                                     input logic [Lanes-1:0] charged);
    for (int l = 0; l < Lanes; l++) begin
      if (inner[l] != '0 && annulus[l] != '0) return 1'b0;
      if (charged[l] && inner[l] == '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) half_valid |-> lanes_apart(
      inner_pt, annulus_pt, inner_charged
  ));

  // a centre is in its own cone; only seed centres report seeds, and only the listed ones
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && half_found && half_first == (32'(half_item.slot) < Lanes) |->
      inner_pt[half_item.slot[LaneWidth-1:0]] == half_item.particle.pt);
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid && half_index >= CentreIndexWidth'(MaxList) |-> seed_hits == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      half_valid |-> (seed_hits & ~ListBits) == '0);
`endif

endmodule
