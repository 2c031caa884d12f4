module lpw_recip_term
  import lpw_pkg::*;
(
    input  logic                 clk,
    input  logic  [Dr2Width-1:0] dr2,
    input  logic                 keep,
    input  term_t                pt_sq,
    output term_t                term
);

  localparam int unsigned LeadWidth = $clog2(Dr2Width);
  localparam int unsigned OperandWidth = TermManWidth + 1;
  localparam int unsigned DigitBits = 6;
  localparam int unsigned Digits = (OperandWidth + DigitBits - 1) / DigitBits;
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
  logic [Digits*DigitBits-1:0] recip_digits;
  logic [Digits-1:0][OperandWidth+DigitBits-1:0] digit_product;
  logic [ExpWidth-1:0] partial_exp;
  logic partial_keep;

  logic [ProductWidth-1:0] product;
  logic [KeptWidth-1:0] product_top;
  logic [ExpWidth-1:0] product_exp;
  logic product_keep;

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

  // mantissa product in three digits of the reciprocal, then their sum
  assign pt_operand = {1'b1, pt_sq.man};
  assign recip_operand = {1'b1, recip};
  assign recip_digits = (Digits * DigitBits)'(recip_operand);

  always_ff @(posedge clk) begin
    for (int digit = 0; digit < Digits; digit++) begin
      digit_product[digit] <= pt_operand * recip_digits[digit*DigitBits+:DigitBits];
    end
    partial_exp  <= pt_sq.exp - ExpWidth'(recip_lead);
    partial_keep <= recip_keep;
  end

  assign product = ProductWidth'(digit_product[0]) + (ProductWidth'(digit_product[1]) << DigitBits)
      + (ProductWidth'(digit_product[2]) << (2 * DigitBits));

  always_ff @(posedge clk) begin
    product_top  <= KeptWidth'(product >> (ProductWidth - KeptWidth));
    product_exp  <= partial_exp;
    product_keep <= partial_keep;
  end

  // normalize and pack
  always_ff @(posedge clk) begin
    if (!product_keep) begin
      term <= '0;
    end else if (product_top[KeptWidth-1]) begin
      term.exp <= product_exp;
      term.man <= product_top[KeptWidth-2:1];
    end else begin
      term.exp <= product_exp - 1'b1;
      term.man <= product_top[KeptWidth-3:0];
    end
  end

endmodule
