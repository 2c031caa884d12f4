module lpw_tau_lists_props
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic                           swap,
    input list_entry_t [WordsPerBeat-1:0] seed_insert,
    input list_entry_t [WordsPerBeat-1:0] target_insert,

    input list_entry_t [           LIST-1:0] seed_list,
    input logic        [ ListCountWidth-1:0] seeds_kept,
    input logic        [InputCountWidth-1:0] seeds_truncated,
    input list_entry_t [           LIST-1:0] target_list,
    input logic        [ ListCountWidth-1:0] targets_kept,
    input logic        [InputCountWidth-1:0] targets_truncated
);

  localparam int unsigned TakenWidth = InputCountWidth + 1;

  typedef list_entry_t [LIST-1:0] list_t;

  // A new entry goes after the last valid entry of equal or higher pt, and the entries behind
  // it move down one place. The entry moved past the end is lost.
  function automatic list_t place(input list_t entries, input list_entry_t entry);
    list_t result;
    int position;
    position = 0;
    for (int i = 0; i < LIST; i++) begin
      if (entries[i].valid && entries[i].item.particle.pt >= entry.item.particle.pt) begin
        position = i + 1;
      end
    end
    result = entries;
    if (entry.valid) begin
      for (int i = 1; i < LIST; i++) begin
        if (i > position) result[i] = entries[i-1];
      end
      for (int i = 0; i < LIST; i++) begin
        if (i == position) result[i] = entry;
      end
    end
    return result;
  endfunction

  function automatic logic [TakenWidth-1:0] tally(input list_entry_t [WordsPerBeat-1:0] pair);
    tally = TakenWidth'(pair[0].valid) + TakenWidth'(pair[1].valid);
  endfunction

  function automatic logic sorted(input list_t entries);
    sorted = 1'b1;
    for (int i = 1; i < LIST; i++) begin
      if (entries[i].valid && !(entries[i-1].valid &&
                                entries[i-1].item.particle.pt >= entries[i].item.particle.pt)) begin
        sorted = 1'b0;
      end
    end
  endfunction

  function automatic logic same(input list_t entries, input list_t reference);
    same = 1'b1;
    for (int i = 0; i < LIST; i++) begin
      if (entries[i].valid != reference[i].valid ||
          (entries[i].valid && entries[i].item != reference[i].item)) begin
        same = 1'b0;
      end
    end
  endfunction

  function automatic logic [ListCountWidth-1:0] valid_count(input list_t entries);
    valid_count = '0;
    for (int i = 0; i < LIST; i++) valid_count = valid_count + ListCountWidth'(entries[i].valid);
  endfunction

  // entries taken since the swap and the lists they give
  logic [TakenWidth-1:0] seeds_taken;
  logic [TakenWidth-1:0] targets_taken;
  list_t seeds_expected;
  list_t targets_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeds_taken <= '0;
      targets_taken <= '0;
      seeds_expected <= '0;
      targets_expected <= '0;
    end else begin
      seeds_taken <= (swap ? '0 : seeds_taken) + tally(seed_insert);
      targets_taken <= (swap ? '0 : targets_taken) + tally(target_insert);
      seeds_expected <= place(place(swap ? '0 : seeds_expected, seed_insert[0]), seed_insert[1]);
      targets_expected <= place(
          place(swap ? '0 : targets_expected, target_insert[0]), target_insert[1]
      );
    end
  end

  logic seeds_sorted;
  logic targets_sorted;
  logic seeds_same;
  logic targets_same;
  logic seeds_balanced;
  logic targets_balanced;

  assign seeds_sorted = sorted(seed_list);
  assign targets_sorted = sorted(target_list);
  assign seeds_same = same(seed_list, seeds_expected);
  assign targets_same = same(target_list, targets_expected);
  assign seeds_balanced = seeds_kept == valid_count(
      seed_list
  ) && TakenWidth'(seeds_kept) + TakenWidth'(seeds_truncated) == seeds_taken;
  assign targets_balanced = targets_kept == valid_count(
      target_list
  ) && TakenWidth'(targets_kept) + TakenWidth'(targets_truncated) == targets_taken;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      // valid entries first, ordered by pt
      assert (seeds_sorted);
      assert (targets_sorted);

      // the stable insertion of every entry taken since the swap, cut at the capacity
      assert (seeds_same);
      assert (targets_same);

      // every taken entry is kept or counted as truncated
      assert (seeds_balanced);
      assert (targets_balanced);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) seeds_sorted);
  assert property (@(posedge clk) disable iff (!rst_n) targets_sorted);
  assert property (@(posedge clk) disable iff (!rst_n) seeds_same);
  assert property (@(posedge clk) disable iff (!rst_n) targets_same);
  assert property (@(posedge clk) disable iff (!rst_n) seeds_balanced);
  assert property (@(posedge clk) disable iff (!rst_n) targets_balanced);
`endif

endmodule
