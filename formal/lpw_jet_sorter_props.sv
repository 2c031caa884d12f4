module lpw_jet_sorter_props
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates
) (
    input logic clk,
    input logic rst_n,

    input logic                      swap,
    input entry_t [WordsPerBeat-1:0] insert,

    input entry_t [        CANDIDATES-1:0] list,
    input logic   [ParticleCountWidth-1:0] kept,
    input logic   [   InputCountWidth-1:0] truncated
);

  localparam int unsigned TakenWidth = InputCountWidth + 1;

  // A new word goes after the last valid entry of equal or higher pt, and the entries
  // behind it move down one place. The entry moved past the end is lost.
  function automatic entry_t [CANDIDATES-1:0] place(input entry_t [CANDIDATES-1:0] entries,
                                                    input entry_t word);
    entry_t [CANDIDATES-1:0] result;
    int position;
    position = 0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (entries[i].valid && entries[i].particle.pt >= word.particle.pt) position = i + 1;
    end
    result = entries;
    if (word.valid) begin
      for (int i = 1; i < CANDIDATES; i++) begin
        if (i > position) result[i] = entries[i-1];
      end
      for (int i = 0; i < CANDIDATES; i++) begin
        if (i == position) result[i] = word;
      end
    end
    return result;
  endfunction

  // words taken since the swap and the list they give
  logic   [TakenWidth-1:0] taken;
  logic   [TakenWidth-1:0] taken_next;
  entry_t [CANDIDATES-1:0] expected;
  entry_t [CANDIDATES-1:0] expected_next;

  assign taken_next = (swap ? '0 : taken) + TakenWidth'(insert[0].valid) +
      TakenWidth'(insert[1].valid);
  assign expected_next = place(place(swap ? '0 : expected, insert[0]), insert[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
      expected <= '0;
    end else begin
      taken <= taken_next;
      expected <= expected_next;
    end
  end

  // checks on the list
  logic [CANDIDATES-1:0] order_ok;
  logic [CANDIDATES-1:0] entry_ok;
  logic [ParticleCountWidth-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      order_ok[i] = 1'b1;
      if (i > 0) begin
        order_ok[i] = !list[i].valid ||
            (list[i-1].valid && list[i-1].particle.pt >= list[i].particle.pt);
      end
      entry_ok[i] = list[i].valid == expected[i].valid &&
          (!list[i].valid || list[i].particle == expected[i].particle);
      valid_count = valid_count + ParticleCountWidth'(list[i].valid);
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // valid entries first, ordered by pt
      assert (&order_ok);

      // the stable insertion of every word taken since the swap, cut at the capacity
      assert (&entry_ok);

      // every taken word is kept or counted as truncated
      assert (kept == valid_count);
      assert (TakenWidth'(kept) + TakenWidth'(truncated) == taken);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) &order_ok);
  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok);
  assert property (@(posedge clk) disable iff (!rst_n) kept == valid_count);
  assert property (@(posedge clk) disable iff (!rst_n)
      TakenWidth'(kept) + TakenWidth'(truncated) == taken);
`endif

endmodule
