module lpw_pair_pipe
  import lpw_pkg::*;
(
    input  logic                   clk,
    input  target_t                target,
    input  target_t                reference,
    input  logic    [Dr2Width-1:0] r0_sq,
    input  logic    [Dr2Width-1:0] rmin_sq,
    output logic    [Dr2Width-1:0] dr2,
    output logic                   keep
);

  localparam int unsigned EtaDiffWidth = EtaWidth + 1;
  localparam int unsigned PhiDiffWidth = PhiWidth + 1;
  localparam int unsigned SquareWidth = 2 * DeltaWidth;
  localparam logic signed [EtaDiffWidth-1:0] EtaLimit = EtaDiffWidth'(DeltaLimit);
  localparam logic signed [PhiDiffWidth-1:0] PhiHalfTurn = PhiDiffWidth'(PhiTurn / 2);
  localparam logic signed [PhiDiffWidth-1:0] PhiFullTurn = PhiDiffWidth'(PhiTurn);
  localparam logic [PhiDiffWidth-1:0] PhiLimit = PhiDiffWidth'(DeltaLimit);

  logic signed [EtaDiffWidth-1:0] eta_diff;
  logic signed [PhiDiffWidth-1:0] phi_diff;
  logic diff_keep;

  logic [DeltaWidth-1:0] eta_negated;
  logic eta_near;
  logic [PhiDiffWidth-1:0] phi_magnitude;
  logic phi_near;
  logic [DeltaWidth-1:0] eta_abs;
  logic [DeltaWidth-1:0] phi_abs;
  logic abs_keep;

  logic [SquareWidth-1:0] eta_square;
  logic [SquareWidth-1:0] phi_square;
  logic square_keep;

  logic [Dr2Width-1:0] dr2_sum;
  logic [Dr2Width:0] above_rmin;
  logic [Dr2Width:0] reach_r0;

  // deltas
  always_ff @(posedge clk) begin
    eta_diff  <= EtaDiffWidth'(target.eta) - EtaDiffWidth'(reference.eta);
    phi_diff  <= PhiDiffWidth'(target.phi) - PhiDiffWidth'(reference.phi);
    diff_keep <= target.valid && reference.valid;
  end

  // wrap delta-phi into [-720, 719] and take magnitudes
  always_comb begin
    eta_negated = -eta_diff[DeltaWidth-1:0];
    eta_near = eta_diff > -EtaLimit && eta_diff < EtaLimit;
    if (phi_diff >= PhiHalfTurn) begin
      phi_magnitude = PhiFullTurn - phi_diff;
    end else if (phi_diff < -PhiHalfTurn) begin
      phi_magnitude = phi_diff + PhiFullTurn;
    end else if (phi_diff < 0) begin
      phi_magnitude = -phi_diff;
    end else begin
      phi_magnitude = phi_diff;
    end
    phi_near = phi_magnitude < PhiLimit;
  end

  always_ff @(posedge clk) begin
    eta_abs  <= eta_diff[EtaDiffWidth-1] ? eta_negated : eta_diff[DeltaWidth-1:0];
    phi_abs  <= phi_magnitude[DeltaWidth-1:0];
    abs_keep <= diff_keep && eta_near && phi_near;
  end

  // squares
  always_ff @(posedge clk) begin
    eta_square  <= eta_abs * eta_abs;
    phi_square  <= phi_abs * phi_abs;
    square_keep <= abs_keep;
  end

  // dr2 and window
  assign dr2_sum = Dr2Width'(eta_square) + Dr2Width'(phi_square);

  // Each bound is compared through a three-operand sum whose top bit shows dr2
  // above rmin_sq or at r0_sq and beyond, so the compares run beside the dr2 add.
  assign above_rmin = (Dr2Width + 1)'(eta_square) + (Dr2Width + 1)'(phi_square) + {1'b0, ~rmin_sq};
  assign reach_r0 = (Dr2Width + 1)'(eta_square) + (Dr2Width + 1)'(phi_square) + {1'b0, ~r0_sq} + 1'b1;

  always_ff @(posedge clk) begin
    dr2  <= dr2_sum;
    keep <= square_keep && above_rmin[Dr2Width] && !reach_r0[Dr2Width];
  end

endmodule
