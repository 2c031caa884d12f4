module lpw_egress_bank #(
    parameter type word_t = logic,
    parameter int unsigned ROWS = 2,
    parameter int unsigned ROW_WIDTH = $clog2(ROWS)
) (
    input logic clk,

    input logic                  write,
    input logic  [ROW_WIDTH-1:0] write_row,
    input word_t                 write_word,

    input  logic  [ROW_WIDTH-1:0] read_row,
    output word_t                 read_word
);

  word_t [ROWS-1:0] rows;

  // one enable a row, so that the buffer stays in flops
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    always_ff @(posedge clk) begin
      if (write && write_row == ROW_WIDTH'(row)) begin
        rows[row] <= write_word;
      end
    end
  end

  assign read_word = rows[read_row];

`ifndef SYNTHESIS
  initial begin
    assert (ROWS >= 2 && 2 ** ROW_WIDTH >= ROWS)
    else $fatal(1, "lpw_egress_bank: ROW_WIDTH must address every row");
  end
`endif

endmodule
