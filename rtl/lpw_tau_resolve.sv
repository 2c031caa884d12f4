module lpw_tau_resolve
  import lpw_tau_pkg::*;
  import lpw_carry_save_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic         sums_valid,
    // the centre's slot and the configuration beside the fractions are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input centre_sums_t sums,
    input tau_cfg_t     cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                      tau_valid,
    output logic [ListIndexWidth-1:0] tau_index,
    output tau_t                      tau,

    output target_word_t [LIST-1:0] targets,

    output logic                      counts_valid,
    output logic [ListCountWidth-1:0] taus,
    output logic [ListCountWidth-1:0] seeds_cleaned,
    output logic [ListCountWidth-1:0] taus_isolated,
    output logic [ListCountWidth-1:0] targets_isolated
);

  // the isolation sum f p + ~(256 a) + 1, whose bit 31 is set exactly when 256 a <= f p
  localparam int unsigned ScaleWidth = 8;
  localparam int unsigned SignBit = SumPtWidth + ScaleWidth;
  localparam logic [CentreIndexWidth-1:0] LastCentre = CentreIndexWidth'(Centres - 1);
  localparam logic [PtWidth-1:0] PtMax = '1;
  localparam logic [IsolationWidth-1:0] IsolationMax = '1;
  localparam logic [ProngWidth-1:0] ProngMax = '1;

  typedef logic [1:0][SignBit:0] sum_rows_t;

  // The fraction's eight rows of the pt and the complement of the scaled annulus, reduced to two
  // rows. They stay in carry-save form, because synthesis built the product and the compare as
  // carry chains that did not fit one cycle.
  function automatic sum_rows_t isolation_rows(input logic [FractionWidth-1:0] fraction,
                                               input logic [SumPtWidth-1:0] pt,
                                               input logic [SumPtWidth-1:0] annulus);
    tree_t row;
    rows_t rows;
    row = '0;
    for (int i = 0; i < FractionWidth; i++) begin
      row[i] = fraction[i] ? RowWidth'(pt) << i : '0;
    end
    row[FractionWidth] = RowWidth'({~annulus, {ScaleWidth{1'b1}}});
    rows = reduce(row);
    isolation_rows[0] = rows[0][SignBit:0];
    isolation_rows[1] = rows[1][SignBit:0];
  endfunction

  // carry into the sign bit of the two rows plus one, as a tree of generate and propagate pairs
  function automatic logic sign_carry(input sum_rows_t rows);
    logic [SignBit:0] generate_bits;
    logic [SignBit:0] propagate_bits;
    generate_bits = {1'b0, rows[0][SignBit-1:0] & rows[1][SignBit-1:0]};
    propagate_bits = {1'b1, rows[0][SignBit-1:0] | rows[1][SignBit-1:0]};
    generate_bits[0] = propagate_bits[0];
    for (int level = 1; level <= $clog2(SignBit + 1); level++) begin
      for (int i = 0; i < ((SignBit + 1) >> level); i++) begin
        generate_bits[i]  = generate_bits[2*i+1] | (propagate_bits[2*i+1] & generate_bits[2*i]);
        propagate_bits[i] = propagate_bits[2*i+1] & propagate_bits[2*i];
      end
    end
    sign_carry = generate_bits[0];
  endfunction

  // centre as the product stages need it
  typedef struct packed {
    logic [CentreIndexWidth-1:0] index;
    logic target;
    logic found;
    logic cleaned;
    particle_t particle;
    logic [SumPtWidth-1:0] pt_full;
    logic [ProngWidth-1:0] prongs;
    logic [SumPtWidth-1:0] annulus_pt;
    logic [SumPtWidth-1:0] multiplicand;
    logic [FractionWidth-1:0] fraction;
  } centre_t;

  // seed cleaning, one seed a centre, restarted by centre 0
  logic seed_centre;
  logic [ListIndexWidth-1:0] seed_index;
  logic [MaxList-1:0] kept;
  logic [MaxList-1:0] kept_before;
  logic seed_cleaned;
  logic seed_kept;

  assign seed_centre = !sums.index[CentreIndexWidth-1];
  assign seed_index = sums.index[ListIndexWidth-1:0];
  assign kept_before = (sums.index == '0) ? '0 : kept;
  assign seed_cleaned = sums.found && |(sums.seed_hits & kept_before);
  assign seed_kept = sums.found && !seed_cleaned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
    end else if (sums_valid && seed_centre) begin
      kept <= kept_before | (MaxList'(seed_kept) << seed_index);
    end
  end

  // fraction of the centre's kind
  logic [FractionWidth-1:0] target_fraction;

  always_comb begin
    case (sums.item.particle.kind)
      TypeElectron: target_fraction = cfg.target[TargetElectron].fraction;
      TypeMuon: target_fraction = cfg.target[TargetMuon].fraction;
      TypePhoton: target_fraction = cfg.target[TargetPhoton].fraction;
      default: target_fraction = '0;
    endcase
  end

  // stage 1, the centre
  logic centre_valid;
  centre_t centre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_valid <= 1'b0;
    end else begin
      centre_valid <= sums_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_valid) begin
      centre.index <= sums.index;
      centre.target <= !seed_centre;
      centre.found <= seed_centre ? seed_kept : sums.found;
      centre.cleaned <= seed_centre && seed_cleaned;
      centre.particle <= sums.item.particle;
      centre.pt_full <= sums.inner_pt;
      centre.prongs <= (sums.inner_charged > ChargedCountWidth'(ProngMax)) ?
          ProngMax : sums.inner_charged[ProngWidth-1:0];
      centre.annulus_pt <= sums.annulus_pt;
      centre.multiplicand <= seed_centre ? sums.inner_pt : SumPtWidth'(sums.item.particle.pt);
      centre.fraction <= seed_centre ? cfg.tau_fraction : target_fraction;
    end
  end

  // stage 2, the isolation rows
  logic product_valid;
  sum_rows_t product_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= centre_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (centre_valid) begin
      product_rows <= isolation_rows(centre.fraction, centre.multiplicand, centre.annulus_pt);
    end
  end

  // Centres come two cycles apart, so the centre register still holds this centre here.
  logic isolated;
  tau_t tau_next;
  target_word_t target_next;

  assign isolated = product_rows[0][SignBit] ^ product_rows[1][SignBit] ^ sign_carry(product_rows);

  always_comb begin
    tau_next = '0;
    if (centre.found) begin
      tau_next.found = 1'b1;
      tau_next.pt_full = centre.pt_full;
      tau_next.word.pt = |centre.pt_full[SumPtWidth-1:PtWidth] ? PtMax :
          centre.pt_full[PtWidth-1:0];
      tau_next.word.eta = centre.particle.eta;
      tau_next.word.phi = centre.particle.phi;
      tau_next.word.prongs = centre.prongs;
      tau_next.word.isolated = isolated;
      tau_next.word.pt_saturated = |centre.pt_full[SumPtWidth-1:PtWidth];
      tau_next.word.isolation_saturated = |centre.annulus_pt[SumPtWidth-1:IsolationWidth];
      tau_next.word.isolation = |centre.annulus_pt[SumPtWidth-1:IsolationWidth] ? IsolationMax :
          centre.annulus_pt[IsolationWidth-1:0];
    end
  end

  always_comb begin
    target_next = '0;
    if (centre.found) begin
      target_next.particle = centre.particle;
      target_next.isolated = isolated;
      target_next.isolation_saturated = |centre.annulus_pt[SumPtWidth-1:IsolationWidth];
      target_next.isolation = |centre.annulus_pt[SumPtWidth-1:IsolationWidth] ? IsolationMax :
          centre.annulus_pt[IsolationWidth-1:0];
    end
  end

  // stage 3, taus to the rank and target words into their entries
  logic tau_cleaned;
  logic target_valid;
  logic target_isolated;
  logic last_centre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_valid <= 1'b0;
      target_valid <= 1'b0;
      last_centre <= 1'b0;
    end else begin
      tau_valid <= product_valid && !centre.target && 32'(centre.index) < LIST;
      target_valid <= product_valid && centre.target;
      last_centre <= product_valid && centre.index == LastCentre;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      tau_index <= centre.index[ListIndexWidth-1:0];
      tau <= tau_next;
      tau_cleaned <= centre.cleaned;
      target_isolated <= centre.found && isolated;
    end
  end

  for (genvar m = 0; m < LIST; m++) begin : g_target
    always_ff @(posedge clk) begin
      if (product_valid && centre.target && centre.index[ListIndexWidth-1:0] == ListIndexWidth'(m))
      begin
        targets[m] <= target_next;
      end
    end
  end

  // counts of the event, restarted by seed 0 and held from the last centre
  logic [ListCountWidth-1:0] taus_run;
  logic [ListCountWidth-1:0] cleaned_run;
  logic [ListCountWidth-1:0] taus_isolated_run;
  logic [ListCountWidth-1:0] targets_isolated_run;
  logic [ListCountWidth-1:0] targets_isolated_next;

  assign targets_isolated_next = targets_isolated_run + ListCountWidth'(target_valid && target_isolated);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taus_run <= '0;
      cleaned_run <= '0;
      taus_isolated_run <= '0;
      targets_isolated_run <= '0;
      counts_valid <= 1'b0;
      taus <= '0;
      seeds_cleaned <= '0;
      taus_isolated <= '0;
      targets_isolated <= '0;
    end else begin
      counts_valid <= last_centre;
      if (tau_valid) begin
        if (tau_index == '0) begin
          taus_run <= ListCountWidth'(tau.found);
          cleaned_run <= ListCountWidth'(tau_cleaned);
          taus_isolated_run <= ListCountWidth'(tau.word.isolated);
          targets_isolated_run <= '0;
        end else begin
          taus_run <= taus_run + ListCountWidth'(tau.found);
          cleaned_run <= cleaned_run + ListCountWidth'(tau_cleaned);
          taus_isolated_run <= taus_isolated_run + ListCountWidth'(tau.word.isolated);
        end
      end
      if (target_valid) begin
        targets_isolated_run <= targets_isolated_next;
      end
      if (last_centre) begin
        taus <= taus_run;
        seeds_cleaned <= cleaned_run;
        taus_isolated <= taus_isolated_run;
        targets_isolated <= targets_isolated_next;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LIST >= 4 && LIST <= MaxList && LIST % 2 == 0)
    else $fatal(1, "lpw_tau_resolve: LIST must be an even number from 4 to %0d", MaxList);
    assert (SignBit + 1 == 2 ** $clog2(SignBit + 1) && FractionWidth < TreeRows)
    else $fatal(1, "lpw_tau_resolve: the isolation sum must be a power of two wide, from one tree");
  end

  // centres two cycles apart, all 32 of every event in order
  logic [CentreIndexWidth-1:0] index_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_next <= '0;
    end else if (sums_valid) begin
      index_next <= sums.index + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |=> !sums_valid);
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |-> sums.index == index_next);

  // entries past the lists are null, and every found target is an electron, muon or photon
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && 32'(sums.index[ListIndexWidth-1:0]) >= LIST |-> !sums.found);
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && !seed_centre && sums.found |-> sums.item.particle.kind inside {
      TypeElectron, TypeMuon, TypePhoton});

  // a seed lies in its own inner cone, so a found seed has pt
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && seed_centre && sums.found |-> sums.inner_pt != '0);

  // only earlier seeds are in the kept set when a seed is tested
  logic [MaxList-1:0] later_seeds;

  assign later_seeds = ~((MaxList'(1) << seed_index) - 1'b1);

  assert property (@(posedge clk) disable iff (!rst_n)
      sums_valid && seed_centre |-> (kept_before & later_seeds) == '0);

  // the rows decide the isolation compare at full width
  logic [63:0] scaled_annulus;
  logic [63:0] product_full;

  assign scaled_annulus = 64'(centre.annulus_pt) << ScaleWidth;
  assign product_full   = 64'(centre.fraction) * 64'(centre.multiplicand);

  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid |-> isolated == (scaled_annulus <= product_full));

  // a null tau is all zero, a tau's pt is never zero, and taus are two cycles apart
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid && !tau.found |-> tau == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      tau_valid && tau.found |-> tau.word.pt != '0 && !tau_cleaned);
  assert property (@(posedge clk) disable iff (!rst_n) tau_valid |=> !tau_valid);

  // the counts balance with the found seeds of the event
  logic [ListCountWidth-1:0] seeds_found_run;
  logic [ListCountWidth-1:0] seeds_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_found_run <= '0;
      seeds_found <= '0;
    end else begin
      if (sums_valid && seed_centre) begin
        seeds_found_run <= ((sums.index == '0) ? '0 : seeds_found_run) +
            ListCountWidth'(sums.found);
      end
      if (sums_valid && sums.index == LastCentre) begin
        seeds_found <= seeds_found_run;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      counts_valid |-> taus + seeds_cleaned == seeds_found && taus_isolated <= taus &&
      32'(targets_isolated) <= LIST);
`endif

endmodule
