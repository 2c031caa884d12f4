module lpw_jet_axis
  import lpw_jet_pkg::*;
  import lpw_carry_save_pkg::*;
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
  localparam int unsigned ProductWidth = MomentWidth + RecipWidth;
  localparam int unsigned MomentLowWidth = 17;
  localparam int unsigned MomentHighWidth = MomentWidth - MomentLowWidth;
  localparam int unsigned SegmentWidth = 16;
  localparam int unsigned TopWidth = ProductWidth - 2 * SegmentWidth;
  // ones that complete the complemented rows of the moments
  localparam logic [MomentWidth-1:0] EtaCorrection = MomentWidth'(2);
  localparam logic [MomentWidth-1:0] PhiCorrection = MomentWidth'(PhiTurn + 2);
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

  typedef logic [1:0][ProductWidth-1:0] product_rows_t;

  function automatic rows_t compress_four(input row_t [3:0] row);
    rows_t upper;
    upper = compress(row[0], row[1], row[2]);
    compress_four = compress(upper[0], upper[1], row[3]);
  endfunction

  // Every product and sum of the moments stays as two carry-save rows until a stage adds them
  // with a carry chain of 17 bits or less. Multiplies and whole adds there became chains that
  // were the slowest paths of the block and moved by over 100 ps with changes elsewhere.
  function automatic product_rows_t recip_rows(input logic signed [MomentWidth-1:0] moment,
                                               input logic [RecipWidth-1:0] recip);
    row_t [RecipWidth-1:0] row;
    row_t [7:0] half;
    row_t [3:0] quarter;
    rows_t sum;

    for (int i = 0; i < RecipWidth; i++) begin
      row[i] = recip[i] ? RowWidth'(moment) << i : '0;
    end

    for (int k = 0; k < 4; k++) begin
      half[2*k+1-:2] = compress_four(row[4*k+3-:4]);
    end
    for (int k = 0; k < 2; k++) begin
      quarter[2*k+1-:2] = compress_four(half[4*k+3-:4]);
    end
    sum = compress_four(quarter);
    recip_rows[0] = sum[0][ProductWidth-1:0];
    recip_rows[1] = sum[1][ProductWidth-1:0];
  endfunction

  // The sum of the product rows is split in three segments whose sums, with and without a
  // carry in, are registered. The carry selects them one stage later, because within one stage
  // synthesis joined the pairs into one chain again.
  typedef struct packed {
    logic [SegmentWidth:0] low;
    logic [SegmentWidth:0] middle;
    logic [SegmentWidth:0] middle_carry;
    logic [TopWidth-1:0] top;
    logic [TopWidth-1:0] top_carry;
  } segments_t;

  function automatic segments_t add_segments(input product_rows_t rows);
    logic [SegmentWidth-1:0] middle_a;
    logic [SegmentWidth-1:0] middle_b;
    logic [TopWidth-1:0] top_a;
    logic [TopWidth-1:0] top_b;
    middle_a = rows[0][2*SegmentWidth-1:SegmentWidth];
    middle_b = rows[1][2*SegmentWidth-1:SegmentWidth];
    top_a = rows[0][ProductWidth-1:2*SegmentWidth];
    top_b = rows[1][ProductWidth-1:2*SegmentWidth];
    add_segments.low = (SegmentWidth + 1)'(rows[0][SegmentWidth-1:0]) +
        (SegmentWidth + 1)'(rows[1][SegmentWidth-1:0]);
    add_segments.middle = (SegmentWidth + 1)'(middle_a) + (SegmentWidth + 1)'(middle_b);
    add_segments.middle_carry = (SegmentWidth + 1)'(middle_a) + (SegmentWidth + 1)'(middle_b) +
        (SegmentWidth + 1)'(1);
    add_segments.top = top_a + top_b;
    add_segments.top_carry = top_a + top_b + TopWidth'(1);
  endfunction

  function automatic logic [ProductWidth-1:0] join_segments(input segments_t sum);
    logic [SegmentWidth:0] middle;
    middle = sum.low[SegmentWidth] ? sum.middle_carry : sum.middle;
    join_segments = {
      middle[SegmentWidth] ? sum.top_carry : sum.top,
      middle[SegmentWidth-1:0],
      sum.low[SegmentWidth-1:0]
    };
  endfunction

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

  // leading one of S, seed coordinate times S as two rows each
  logic [ShiftWidth-1:0] round_shift_2;
  logic [RecipIndexWidth-1:0] recip_index;
  logic [1:0][MomentWidth-1:0] seed_eta_rows;
  logic [1:0][MomentWidth-1:0] seed_phi_rows;
  logic [MomentWidth-1:0] eta_sum_2;
  logic [MomentWidth-1:0] phi_sum_2;
  logic [SumPtWidth-1:0] up_sum_2;
  logic [SumPtWidth-1:0] down_sum_2;

  always_ff @(posedge clk) begin
    if (step[1]) begin
      logic [LeadWidth-1:0] lead;
      rows_t eta_rows;
      rows_t phi_rows;
      lead = lead_one(info[1].pt);
      round_shift_2 <= ShiftWidth'(lead) + ShiftWidth'(RoundShift);
      recip_index <= RecipIndexWidth'((info[1].pt << (LeadWidth'(SumPtWidth - 1) - lead)) >>
                                      (SumPtWidth - 1 - RecipIndexWidth));
      eta_rows = coordinate_rows(MultiplicandWidth'(info[1].pt), info[1].seed_eta);
      phi_rows =
          coordinate_rows(MultiplicandWidth'(info[1].pt), CoordinateWidth'(info[1].seed_phi));
      seed_eta_rows[0] <= eta_rows[0][MomentWidth-1:0];
      seed_eta_rows[1] <= eta_rows[1][MomentWidth-1:0];
      seed_phi_rows[0] <= phi_rows[0][MomentWidth-1:0];
      seed_phi_rows[1] <= phi_rows[1][MomentWidth-1:0];
      eta_sum_2 <= MomentWidth'(eta_sum);
      phi_sum_2 <= MomentWidth'(phi_sum);
      up_sum_2 <= up_sum;
      down_sum_2 <= down_sum;
    end
  end

  // Moments are formed modulo 2^33. They fit 33 bits whenever every particle lies inside the
  // cone, so the upper bits of E and F and of the seed terms are not needed.
  logic [ShiftWidth-1:0] round_shift_3;
  logic [RecipWidth-1:0] recip;
  logic [1:0][MomentWidth-1:0] eta_moment_rows;
  logic [1:0][MomentWidth-1:0] phi_moment_rows;

  always_ff @(posedge clk) begin
    if (step[2]) begin
      tree_t eta_tree;
      tree_t phi_tree;
      rows_t eta_rows;
      rows_t phi_rows;
      logic [MomentWidth-1:0] up;
      logic [MomentWidth-1:0] down_complement;

      eta_tree = '0;
      eta_tree[0] = RowWidth'(eta_sum_2);
      eta_tree[1] = RowWidth'(MomentWidth'(~seed_eta_rows[0]));
      eta_tree[2] = RowWidth'(MomentWidth'(~seed_eta_rows[1]));
      eta_tree[3] = RowWidth'(EtaCorrection);

      // 1440 (U - D) as U and the complement of D, each shifted by 10, 8, 7 and 5
      up = MomentWidth'(up_sum_2);
      down_complement = ~MomentWidth'(down_sum_2);
      phi_tree = '0;
      phi_tree[0] = RowWidth'(phi_sum_2);
      phi_tree[1] = RowWidth'(MomentWidth'(~seed_phi_rows[0]));
      phi_tree[2] = RowWidth'(MomentWidth'(~seed_phi_rows[1]));
      phi_tree[3] = RowWidth'(MomentWidth'(up << 10));
      phi_tree[4] = RowWidth'(MomentWidth'(up << 8));
      phi_tree[5] = RowWidth'(MomentWidth'(up << 7));
      phi_tree[6] = RowWidth'(MomentWidth'(up << 5));
      phi_tree[7] = RowWidth'(MomentWidth'(down_complement << 10));
      phi_tree[8] = RowWidth'(MomentWidth'(down_complement << 8));
      phi_tree[9] = RowWidth'(MomentWidth'(down_complement << 7));
      phi_tree[10] = RowWidth'(MomentWidth'(down_complement << 5));
      phi_tree[11] = RowWidth'(PhiCorrection);

      eta_rows = reduce(eta_tree);
      phi_rows = reduce(phi_tree);
      round_shift_3 <= round_shift_2;
      recip <= RecipTable[recip_index];
      eta_moment_rows[0] <= eta_rows[0][MomentWidth-1:0];
      eta_moment_rows[1] <= eta_rows[1][MomentWidth-1:0];
      phi_moment_rows[0] <= phi_rows[0][MomentWidth-1:0];
      phi_moment_rows[1] <= phi_rows[1][MomentWidth-1:0];
    end
  end

  // moments added in two steps, the lower bits first
  logic [ShiftWidth-1:0] round_shift_4;
  logic [RecipWidth-1:0] recip_4;
  logic [MomentLowWidth:0] eta_low;
  logic [1:0][MomentHighWidth-1:0] eta_high;
  logic [MomentLowWidth:0] phi_low;
  logic [1:0][MomentHighWidth-1:0] phi_high;

  always_ff @(posedge clk) begin
    if (step[3]) begin
      round_shift_4 <= round_shift_3;
      recip_4 <= recip;
      eta_low <= (MomentLowWidth + 1)'(eta_moment_rows[0][MomentLowWidth-1:0]) +
          (MomentLowWidth + 1)'(eta_moment_rows[1][MomentLowWidth-1:0]);
      eta_high[0] <= eta_moment_rows[0][MomentWidth-1:MomentLowWidth];
      eta_high[1] <= eta_moment_rows[1][MomentWidth-1:MomentLowWidth];
      phi_low <= (MomentLowWidth + 1)'(phi_moment_rows[0][MomentLowWidth-1:0]) +
          (MomentLowWidth + 1)'(phi_moment_rows[1][MomentLowWidth-1:0]);
      phi_high[0] <= phi_moment_rows[0][MomentWidth-1:MomentLowWidth];
      phi_high[1] <= phi_moment_rows[1][MomentWidth-1:MomentLowWidth];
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
      moment_eta <= {
        eta_high[0] + eta_high[1] + MomentHighWidth'(eta_low[MomentLowWidth]),
        eta_low[MomentLowWidth-1:0]
      };
      moment_phi <= {
        phi_high[0] + phi_high[1] + MomentHighWidth'(phi_low[MomentLowWidth]),
        phi_low[MomentLowWidth-1:0]
      };
    end
  end

  // M R as two rows, then added in segments
  logic [ShiftWidth-1:0] round_shift_6;
  product_rows_t eta_product_rows;
  product_rows_t phi_product_rows;

  always_ff @(posedge clk) begin
    if (step[5]) begin
      round_shift_6 <= round_shift_5;
      eta_product_rows <= recip_rows(moment_eta, recip_5);
      phi_product_rows <= recip_rows(moment_phi, recip_5);
    end
  end

  logic [ShiftWidth-1:0] round_shift_7;
  segments_t eta_segments;
  segments_t phi_segments;
  logic signed [ProductWidth-1:0] eta_product;
  logic signed [ProductWidth-1:0] phi_product;

  always_ff @(posedge clk) begin
    if (step[6]) begin
      round_shift_7 <= round_shift_6;
      eta_segments  <= add_segments(eta_product_rows);
      phi_segments  <= add_segments(phi_product_rows);
    end
  end

  assign eta_product = join_segments(eta_segments);
  assign phi_product = join_segments(phi_segments);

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
