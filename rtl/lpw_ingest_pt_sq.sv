module lpw_ingest_pt_sq
  import lpw_pkg::*;
#(
    parameter int unsigned ProductWidth = 32,
    parameter int unsigned ProductIndexWidth = 5
) (
    input  logic  [ProductWidth-1:0] product,
    output term_t                    pt_sq
);

  logic [ProductIndexWidth-1:0] lead;
  // the leading one and the bits below the mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // leading one of the product
  always_comb begin
    lead = '0;
    for (int i = 0; i < ProductWidth; i++) begin
      if (product[i]) begin
        lead = ProductIndexWidth'(i);
      end
    end
  end

  // mantissa is the 16 bits below the leading one
  assign aligned = product << (ProductIndexWidth'(ProductWidth - 1) - lead);

  always_comb begin
    if (product == '0) begin
      pt_sq = '0;
    end else begin
      pt_sq.exp = ExpWidth'(ExpBias) + ExpWidth'(lead);
      pt_sq.man = aligned[ProductWidth-2-:TermManWidth];
    end
  end

endmodule
