module lpw_recip10_rom
  import lpw_pkg::*;
(
    input  logic [RecipStatBits-1:0] index,
    output logic [             16:0] value
);

  // hidden leading one of the mantissa included
  assign value = {1'b1, lpw_tables_pkg::recip10(index)};

endmodule
