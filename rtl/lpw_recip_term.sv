module lpw_recip_term
  import lpw_pkg::*;
(
    input  logic                 clk,
    input  logic  [Dr2Width-1:0] dr2,
    input  logic                 keep,
    input  term_t                pt_sq,
    output logic  [ExpWidth-1:0] next_exp,
    output term_t                term
);

  localparam int unsigned LeadWidth = $clog2(Dr2Width);
  localparam int unsigned OperandWidth = TermManWidth + 1;
  localparam int unsigned LowBits = 8;
  localparam int unsigned HalfWidth = OperandWidth - LowBits;
  localparam int unsigned ProductWidth = 2 * OperandWidth;
  localparam int unsigned KeptWidth = TermManWidth + 2;

  logic [LeadWidth-1:0] lead_comb;
  logic [Dr2Width-1:0] lead_dr2;
  logic [LeadWidth-1:0] lead;
  logic lead_keep;

  logic [Dr2Width-1:0] normalized;
  logic [RecipDr2Bits-1:0] index;
  logic [LeadWidth-1:0] index_lead;
  logic index_keep;

  logic [TermManWidth-1:0] recip;
  logic [LeadWidth-1:0] recip_lead;
  logic recip_keep;

  logic [OperandWidth-1:0] pt_operand;
  logic [OperandWidth-1:0] recip_operand;
  logic [1:0][HalfWidth-1:0] pt_halves;
  logic [1:0][HalfWidth-1:0] recip_halves;
  logic [1:0][1:0][2*HalfWidth-1:0] half_product;
  logic [ExpWidth-1:0] partial_exp;
  logic partial_keep;

  logic [ProductWidth-1:0] product;
  logic [KeptWidth-1:0] product_top;
  logic product_keep;
  // kept apart so that the decrement is ready before the top bit of the product
  (* keep *) logic [ExpWidth-1:0] lower_exp;

  // leading one of dr2
  always_comb begin
    lead_comb = '0;
    for (int bit_index = 0; bit_index < Dr2Width; bit_index++) begin
      if (dr2[bit_index]) begin
        lead_comb = LeadWidth'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    lead_dr2 <= dr2;
    lead <= lead_comb;
    lead_keep <= keep;
  end

  // seven bits below the leading one
  assign normalized = lead_dr2 << (LeadWidth'(Dr2Width - 1) - lead);

  always_ff @(posedge clk) begin
    index <= lead_keep ? RecipDr2Bits'(normalized >> (Dr2Width - 1 - RecipDr2Bits)) : '0;
    index_lead <= lead;
    index_keep <= lead_keep;
  end

  // reciprocal table
  always_ff @(posedge clk) begin
    recip <= lpw_tables_pkg::recip7(index);
    recip_lead <= index_lead;
    recip_keep <= index_keep;
  end

  // mantissa product as four products of halves, then their sum
  assign pt_operand = {1'b1, pt_sq.man};
  assign recip_operand = {1'b1, recip};
  assign pt_halves = {
    HalfWidth'(pt_operand[OperandWidth-1:LowBits]), HalfWidth'(pt_operand[LowBits-1:0])
  };
  assign recip_halves = {
    HalfWidth'(recip_operand[OperandWidth-1:LowBits]), HalfWidth'(recip_operand[LowBits-1:0])
  };

  // Each product of halves is written as rows of AND gates to be added up, so
  // that no recoding of one operand comes between the registers and the rows.
  function automatic logic [2*HalfWidth-1:0] half_multiply(input logic [HalfWidth-1:0] left,
                                                           input logic [HalfWidth-1:0] right);
    logic [2*HalfWidth-1:0] total;
    total = '0;
    for (int row = 0; row < HalfWidth; row++) begin
      total = total + ((2 * HalfWidth)'(left & {HalfWidth{right[row]}}) << row);
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    for (int pt_half = 0; pt_half < 2; pt_half++) begin
      for (int recip_half = 0; recip_half < 2; recip_half++) begin
        half_product[pt_half][recip_half] <=
            half_multiply(pt_halves[pt_half], recip_halves[recip_half]);
      end
    end
    partial_exp  <= pt_sq.exp - ExpWidth'(recip_lead);
    partial_keep <= recip_keep;
  end

  assign product = ProductWidth'(half_product[0][0])
      + (ProductWidth'(half_product[0][1]) << LowBits)
      + (ProductWidth'(half_product[1][0]) << LowBits)
      + (ProductWidth'(half_product[1][1]) << (2 * LowBits));

  // The exponent is final a cycle ahead of the term, so that the accumulator can
  // order its next add while the current one is still being formed.
  assign lower_exp = partial_exp - 1'b1;

  always_ff @(posedge clk) begin
    product_top  <= KeptWidth'(product >> (ProductWidth - KeptWidth));
    product_keep <= partial_keep;
    if (!partial_keep) begin
      next_exp <= '0;
    end else if (product[ProductWidth-1]) begin
      next_exp <= partial_exp;
    end else begin
      next_exp <= lower_exp;
    end
  end

  // normalize and pack
  always_ff @(posedge clk) begin
    term.exp <= next_exp;
    if (!product_keep) begin
      term.man <= '0;
    end else if (product_top[KeptWidth-1]) begin
      term.man <= product_top[KeptWidth-2:1];
    end else begin
      term.man <= product_top[KeptWidth-3:0];
    end
  end

endmodule
