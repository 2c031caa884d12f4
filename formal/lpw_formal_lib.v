module lpw_formal_step (
    input  d,
    output q
);
`ifdef FORMAL_LIB
  // one flop on the solver's own time step, zero in the first step
  reg state = 1'b0;
  always @($global_clock) state <= d;
  assign q = state;
`endif
endmodule

module lpw_formal_anyconst (
    output [7:0] q
);
`ifdef FORMAL_LIB
  assign q = $anyconst;
`endif
endmodule
