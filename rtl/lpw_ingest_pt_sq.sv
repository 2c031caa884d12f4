module lpw_ingest_pt_sq
  import lpw_pkg::*;
#(
    parameter int unsigned ProductWidth = 32,
    parameter int unsigned ProductIndexWidth = 5
) (
    input  logic  [     ProductWidth-1:0] product,
    input  logic  [ProductIndexWidth-2:0] root_lead,
    output term_t                         pt_sq
);

  logic [ProductIndexWidth-1:0] lead;
  logic [ProductWidth-1:0] coarse;
  // the leading one and the bits below the mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // A square with its root's leading one in bit L has its own in bit 2L or 2L + 1,
  // so a shift known from the root leaves one bit to settle here.
  assign coarse = product << (ProductIndexWidth'(ProductWidth - 2) - {root_lead, 1'b0});

  // mantissa is the 16 bits below the leading one
  always_comb begin
    if (coarse[ProductWidth-1]) begin
      lead = {root_lead, 1'b1};
      aligned = coarse;
    end else begin
      lead = {root_lead, 1'b0};
      aligned = coarse << 1;
    end
  end

  always_comb begin
    if (product == '0) begin
      pt_sq = '0;
    end else begin
      pt_sq.exp = ExpWidth'(ExpBias) + ExpWidth'(lead);
      pt_sq.man = aligned[ProductWidth-2-:TermManWidth];
    end
  end

endmodule
