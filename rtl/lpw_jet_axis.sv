module lpw_jet_axis
  import lpw_jet_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      sums_valid,
    input jet_sums_t sums,

    output logic                     jet_valid,
    output logic [JetIndexWidth-1:0] jet_index,
    output jet_t                     jet
);

  localparam int unsigned Stages = 8;
  localparam int unsigned RecipEntries = 1 << RecipIndexWidth;
  localparam int unsigned LeadWidth = $clog2(SumPtWidth);
  localparam int unsigned ShiftWidth = $clog2(SumPtWidth + RecipWidth);
  localparam int unsigned RoundShift = RecipWidth - 1;
  localparam int unsigned SumLowWidth = 12;
  localparam int unsigned SumHighWidth = SumPtWidth - SumLowWidth;
  localparam int unsigned EtaLowWidth = EtaWidth + SumLowWidth + 1;
  localparam int unsigned EtaHighWidth = EtaWidth + SumHighWidth + 1;
  localparam int unsigned PhiLowWidth = PhiWidth + SumLowWidth + 1;
  localparam int unsigned PhiHighWidth = PhiWidth + SumHighWidth + 1;
  localparam int unsigned WrapWidth = SumPtWidth + 1;
  localparam int unsigned MomentLowWidth = 16;
  localparam int unsigned MomentHighWidth = MomentWidth - MomentLowWidth;
  localparam int unsigned PartLowWidth = MomentLowWidth + RecipWidth;
  localparam int unsigned PartHighWidth = MomentHighWidth + RecipWidth;
  localparam int unsigned ProductWidth = MomentWidth + RecipWidth;
  // every mean offset lies inside the cone, below 363 units
  localparam int unsigned DeltaWidth = 11;
  localparam int unsigned RoundWidth = DeltaWidth + 1;
  localparam int unsigned PositionWidth = PhiWidth + 1;

  // RECIP[f] = floor(2^26 / (1025 + 2 f) + 1/2), as an integer quotient
  function automatic logic [RecipEntries-1:0][RecipWidth-1:0] recip_table();
    for (int f = 0; f < RecipEntries; f++) begin
      recip_table[f] = RecipWidth'(((1 << 27) + 1025 + 2 * f) / (2050 + 4 * f));
    end
  endfunction

  localparam logic [RecipEntries-1:0][RecipWidth-1:0] RecipTable = recip_table();

  function automatic logic [LeadWidth-1:0] lead_one(input logic [SumPtWidth-1:0] value);
    lead_one = '0;
    for (int i = 0; i < SumPtWidth; i++) begin
      if (value[i]) begin
        lead_one = LeadWidth'(i);
      end
    end
  endfunction

  // what the jet word needs besides its means
  typedef struct packed {
    logic found;
    logic [JetIndexWidth-1:0] index;
    logic signed [EtaWidth-1:0] seed_eta;
    logic signed [PhiWidth-1:0] seed_phi;
    logic [SumPtWidth-1:0] pt;
    logic [ParticleCountWidth-1:0] count;
  } jet_info_t;

  logic [Stages:1] step;
  jet_info_t [Stages:1] info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[Stages-1:1], sums_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (sums_valid) begin
      info[1] <= '{
          found: sums.found,
          index: sums.index,
          seed_eta: sums.seed_eta,
          seed_phi: sums.seed_phi,
          pt: sums.pt,
          count: sums.count
      };
    end
    for (int k = 1; k < Stages; k++) begin
      if (step[k]) begin
        info[k+1] <= info[k];
      end
    end
  end

  // input register
  logic signed [SumPtEtaWidth-1:0] eta_sum;
  logic signed [SumPtPhiWidth-1:0] phi_sum;
  logic [SumPtWidth-1:0] up_sum;
  logic [SumPtWidth-1:0] down_sum;

  always_ff @(posedge clk) begin
    if (sums_valid) begin
      eta_sum  <= sums.pt_eta;
      phi_sum  <= sums.pt_phi;
      up_sum   <= sums.pt_up;
      down_sum <= sums.pt_down;
    end
  end

  // leading one of S, seed coordinate times S in two pieces each, wrap balance
  logic [ShiftWidth-1:0] round_shift_2;
  logic [RecipIndexWidth-1:0] recip_index;
  logic signed [EtaLowWidth-1:0] seed_eta_low;
  logic signed [EtaHighWidth-1:0] seed_eta_high;
  logic signed [PhiLowWidth-1:0] seed_phi_low;
  logic signed [PhiHighWidth-1:0] seed_phi_high;
  logic signed [WrapWidth-1:0] wrap;
  logic [MomentWidth-1:0] eta_sum_2;
  logic [MomentWidth-1:0] phi_sum_2;

  always_ff @(posedge clk) begin
    if (step[1]) begin
      logic [LeadWidth-1:0] lead;
      lead = lead_one(info[1].pt);
      round_shift_2 <= ShiftWidth'(lead) + ShiftWidth'(RoundShift);
      recip_index <= RecipIndexWidth'((info[1].pt << (LeadWidth'(SumPtWidth - 1) - lead)) >>
                                      (SumPtWidth - 1 - RecipIndexWidth));
      seed_eta_low <= info[1].seed_eta * $signed({1'b0, info[1].pt[SumLowWidth-1:0]});
      seed_eta_high <= info[1].seed_eta * $signed({1'b0, info[1].pt[SumPtWidth-1:SumLowWidth]});
      seed_phi_low <= info[1].seed_phi * $signed({1'b0, info[1].pt[SumLowWidth-1:0]});
      seed_phi_high <= info[1].seed_phi * $signed({1'b0, info[1].pt[SumPtWidth-1:SumLowWidth]});
      wrap <= $signed({1'b0, up_sum}) - $signed({1'b0, down_sum});
      eta_sum_2 <= MomentWidth'(eta_sum);
      phi_sum_2 <= MomentWidth'(phi_sum);
    end
  end

  // reciprocal, seed terms joined, 1440 (U - D) as 32 (40 + 5) (U - D)
  logic [ ShiftWidth-1:0] round_shift_3;
  logic [ RecipWidth-1:0] recip;
  logic [MomentWidth-1:0] seed_eta_term;
  logic [MomentWidth-1:0] seed_phi_term;
  logic [MomentWidth-1:0] wrap_40;
  logic [MomentWidth-1:0] wrap_5;
  logic [MomentWidth-1:0] eta_sum_3;
  logic [MomentWidth-1:0] phi_sum_3;

  always_ff @(posedge clk) begin
    if (step[2]) begin
      logic [MomentWidth-1:0] wrap_wide;
      wrap_wide = MomentWidth'(wrap);
      round_shift_3 <= round_shift_2;
      recip <= RecipTable[recip_index];
      seed_eta_term <= (MomentWidth'(seed_eta_high) << SumLowWidth) + MomentWidth'(seed_eta_low);
      seed_phi_term <= (MomentWidth'(seed_phi_high) << SumLowWidth) + MomentWidth'(seed_phi_low);
      wrap_40 <= (wrap_wide << 5) + (wrap_wide << 3);
      wrap_5 <= (wrap_wide << 2) + wrap_wide;
      eta_sum_3 <= eta_sum_2;
      phi_sum_3 <= phi_sum_2;
    end
  end

  // Moments are formed modulo 2^33. They fit 33 bits whenever every particle lies inside
  // the cone, so the upper bits of E and F and of the seed terms are not needed.
  logic [ ShiftWidth-1:0] round_shift_4;
  logic [ RecipWidth-1:0] recip_4;
  logic [MomentWidth-1:0] moment_eta_4;
  logic [MomentWidth-1:0] phi_base;
  logic [MomentWidth-1:0] wrap_45;

  always_ff @(posedge clk) begin
    if (step[3]) begin
      round_shift_4 <= round_shift_3;
      recip_4 <= recip;
      moment_eta_4 <= eta_sum_3 - seed_eta_term;
      phi_base <= phi_sum_3 - seed_phi_term;
      wrap_45 <= wrap_40 + wrap_5;
    end
  end

  logic [ShiftWidth-1:0] round_shift_5;
  logic [RecipWidth-1:0] recip_5;
  logic signed [MomentWidth-1:0] moment_eta;
  logic signed [MomentWidth-1:0] moment_phi;

  always_ff @(posedge clk) begin
    if (step[4]) begin
      round_shift_5 <= round_shift_4;
      recip_5 <= recip_4;
      moment_eta <= moment_eta_4;
      moment_phi <= phi_base + (wrap_45 << 5);
    end
  end

  // M R from two products a moment, the upper piece signed
  logic [ShiftWidth-1:0] round_shift_6;
  logic [PartLowWidth-1:0] eta_part_low;
  logic signed [PartHighWidth-1:0] eta_part_high;
  logic [PartLowWidth-1:0] phi_part_low;
  logic signed [PartHighWidth-1:0] phi_part_high;

  always_ff @(posedge clk) begin
    if (step[5]) begin
      round_shift_6 <= round_shift_5;
      eta_part_low <= moment_eta[MomentLowWidth-1:0] * recip_5;
      eta_part_high <= PartHighWidth'($signed(
          moment_eta[MomentWidth-1:MomentLowWidth]
      ) * $signed(
          {1'b0, recip_5}
      ));
      phi_part_low <= moment_phi[MomentLowWidth-1:0] * recip_5;
      phi_part_high <= PartHighWidth'($signed(
          moment_phi[MomentWidth-1:MomentLowWidth]
      ) * $signed(
          {1'b0, recip_5}
      ));
    end
  end

  logic [ShiftWidth-1:0] round_shift_7;
  logic signed [ProductWidth-1:0] eta_product;
  logic signed [ProductWidth-1:0] phi_product;

  always_ff @(posedge clk) begin
    if (step[6]) begin
      round_shift_7 <= round_shift_6;
      eta_product <= (ProductWidth'(eta_part_high) <<< MomentLowWidth) + $signed(
          ProductWidth'(eta_part_low)
      );
      phi_product <= (ProductWidth'(phi_part_high) <<< MomentLowWidth) + $signed(
          ProductWidth'(phi_part_low)
      );
    end
  end

  // d = (M R + 2^(e+15)) >> (e+16), taken as ((M R >> (e+15)) + 1) >> 1
  logic signed [DeltaWidth-1:0] delta_eta;
  logic signed [DeltaWidth-1:0] delta_phi;

  always_ff @(posedge clk) begin
    if (step[7]) begin
      logic signed [RoundWidth-1:0] eta_halves;
      logic signed [RoundWidth-1:0] phi_halves;
      eta_halves = RoundWidth'(eta_product >>> round_shift_7);
      phi_halves = RoundWidth'(phi_product >>> round_shift_7);
      delta_eta <= DeltaWidth'((eta_halves + RoundWidth'(1)) >>> 1);
      delta_phi <= DeltaWidth'((phi_halves + RoundWidth'(1)) >>> 1);
    end
  end

  // jet word, phi wrapped by one step, pt saturated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jet_valid <= 1'b0;
    end else begin
      jet_valid <= step[Stages];
    end
  end

  always_ff @(posedge clk) begin
    if (step[Stages]) begin
      logic signed [PositionWidth-1:0] position;
      logic signed [PhiWidth-1:0] phi_wrapped;
      position = PositionWidth'(info[Stages].seed_phi) + PositionWidth'(delta_phi);
      if (position >= PositionWidth'(PhiHalfTurn)) begin
        phi_wrapped = PhiWidth'(position - PositionWidth'(PhiTurn));
      end else if (position < -PositionWidth'(PhiHalfTurn)) begin
        phi_wrapped = PhiWidth'(position + PositionWidth'(PhiTurn));
      end else begin
        phi_wrapped = PhiWidth'(position);
      end

      jet_index <= info[Stages].index;
      jet <= '0;
      if (info[Stages].found) begin
        jet.found <= 1'b1;
        jet.pt_full <= info[Stages].pt;
        jet.word.pt <= |info[Stages].pt[SumPtWidth-1:PtWidth] ? '1 : info[Stages].pt[PtWidth-1:0];
        jet.word.saturated <= |info[Stages].pt[SumPtWidth-1:PtWidth];
        jet.word.count <= JetPtCountWidth'(info[Stages].count);
        jet.word.eta <= info[Stages].seed_eta + EtaWidth'(delta_eta);
        jet.word.phi <= phi_wrapped;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (RecipTable[0] == 16'd65472 && RecipTable[RecipEntries-1] == 16'd32784)
    else $fatal(1, "lpw_jet_axis: reciprocal table ends differ from 65472 and 32784");
    assert (ParticleCountWidth <= JetPtCountWidth)
    else $fatal(1, "lpw_jet_axis: the count field is narrower than the particle count");
  end

  // a found jet has a particle, and both moments fit 33 bits
  localparam int unsigned EtaWideWidth = SumPtEtaWidth + 2;
  localparam int unsigned PhiWideWidth = SumPtPhiWidth + 3;

  logic signed [EtaWideWidth-1:0] seed_eta_wide;
  logic signed [PhiWideWidth-1:0] seed_phi_wide;
  logic signed [PhiWideWidth-1:0] wrap_wide;
  logic signed [EtaWideWidth-1:0] moment_eta_wide;
  logic signed [PhiWideWidth-1:0] moment_phi_wide;

  assign seed_eta_wide = info[1].seed_eta * $signed({1'b0, info[1].pt});
  assign seed_phi_wide = info[1].seed_phi * $signed({1'b0, info[1].pt});
  assign wrap_wide = PhiWideWidth'(PhiTurn) * (PhiWideWidth'(up_sum) - PhiWideWidth'(down_sum));
  assign moment_eta_wide = EtaWideWidth'(eta_sum) - seed_eta_wide;
  assign moment_phi_wide = PhiWideWidth'(phi_sum) - seed_phi_wide + wrap_wide;

  assert property (@(posedge clk) disable iff (!rst_n)
      step[1] && info[1].found |-> info[1].pt != '0 && info[1].count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      step[1] && info[1].found |-> moment_eta_wide == EtaWideWidth'(MomentWidth'(
      moment_eta_wide
  )) && moment_phi_wide == PhiWideWidth'(MomentWidth'(
      moment_phi_wide
  )));

  // the rounded offsets fit their registers
  assert property (@(posedge clk) disable iff (!rst_n)
      step[7] && info[7].found |-> (eta_product >>> round_shift_7) == ProductWidth'(RoundWidth'(
      eta_product >>> round_shift_7
  )) && (phi_product >>> round_shift_7) == ProductWidth'(RoundWidth'(
      phi_product >>> round_shift_7
  )));

  // a null jet is all zero, and one wrap step brings every jet phi into [-720, 719]
  assert property (@(posedge clk) disable iff (!rst_n) jet_valid && !jet.found |-> jet == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      jet_valid |-> jet.word.phi >= -PhiWidth'(PhiHalfTurn) && jet.word.phi < PhiWidth'(PhiHalfTurn));
`endif

endmodule
