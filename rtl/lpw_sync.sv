module lpw_sync #(
    parameter type data_t = logic,
    parameter int unsigned STAGES = 2,
    parameter data_t RESET_VALUE = '0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  data_t d,
    output data_t q
);

  data_t [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= {STAGES{RESET_VALUE}};
    end else begin
      chain <= {chain[STAGES-2:0], d};
    end
  end

  assign q = chain[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "lpw_sync: STAGES must be at least 2");
  end
`endif

endmodule
