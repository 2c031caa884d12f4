module lpw_sort_list #(
    parameter type payload_t = logic,
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned KEY_WIDTH = 16,
    parameter int unsigned COUNT_WIDTH = 5,
    parameter int unsigned TRUNCATED_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                          swap,
    input logic     [1:0]                insert_valid,
    input logic     [1:0][KEY_WIDTH-1:0] insert_key,
    input payload_t [1:0]                insert_payload,

    output logic     [        ENTRIES-1:0]                list_valid,
    output logic     [        ENTRIES-1:0][KEY_WIDTH-1:0] list_key,
    output payload_t [        ENTRIES-1:0]                list_payload,
    output logic     [    COUNT_WIDTH-1:0]                kept,
    output logic     [TRUNCATED_WIDTH-1:0]                truncated
);

  localparam int unsigned Inserts = 2;
  localparam logic [COUNT_WIDTH-1:0] Capacity = COUNT_WIDTH'(ENTRIES);

  typedef struct packed {
    logic valid;
    logic [KEY_WIDTH-1:0] key;
    payload_t payload;
  } entry_t;

  entry_t [Inserts-1:0] insert;

  // the list as this cycle's inserts see it
  entry_t [ENTRIES-1:0] current;
  entry_t [ENTRIES+1:0] source;

  // compares against both new entries
  logic [ENTRIES-1:0] ahead_first;
  logic [ENTRIES-1:0] ahead_second;
  logic [ENTRIES:0] first_above;
  logic [ENTRIES:0] second_above;
  logic [ENTRIES+1:0] second_two_above;

  // per-entry select, one-hot
  logic [ENTRIES-1:0] select_keep;
  logic [ENTRIES-1:0] select_first;
  logic [ENTRIES-1:0] select_up_one;
  logic [ENTRIES-1:0] select_second;
  logic [ENTRIES-1:0] select_up_two;
  entry_t [ENTRIES-1:0] list_next;

  // counts
  logic [COUNT_WIDTH-1:0] kept_base;
  logic [TRUNCATED_WIDTH-1:0] truncated_base;
  logic [COUNT_WIDTH-1:0] total;
  logic [COUNT_WIDTH-1:0] overflow;

  always_comb begin
    for (int k = 0; k < Inserts; k++) begin
      insert[k].valid = insert_valid[k];
      insert[k].key = insert_key[k];
      insert[k].payload = insert_payload[k];
    end
  end

  // A swap empties the list for the compare as well as for the load, so that the cycle's
  // inserts, which belong to the next event, land in entries 0 and 1.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      current[i].valid = list_valid[i] && !swap;
      current[i].key = list_key[i];
      current[i].payload = list_payload[i];
    end
  end

  assign source = {current, entry_t'('0), entry_t'('0)};

  // one compare per entry and new entry
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ahead_first[i]  = !insert[0].valid || (current[i].valid && current[i].key >= insert[0].key);
      ahead_second[i] = !insert[1].valid || (current[i].valid && current[i].key >= insert[1].key);
    end
  end

  assign first_above = {ahead_first, 1'b1};
  assign second_above = {ahead_second, 1'b1};
  assign second_two_above = {ahead_second, 2'b11};

  // The pair arrives with insert[0] at or above insert[1], so both compare vectors are runs of
  // ones followed by zeros and ahead_first implies ahead_second. Exactly one select is then
  // high per entry, and the next entry is an AND-OR of five sources instead of a priority chain.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      select_keep[i]   = ahead_first[i];
      select_first[i]  = !ahead_first[i] && first_above[i];
      select_up_one[i] = !first_above[i] && second_above[i];
      select_second[i] = !second_above[i] && second_two_above[i];
      select_up_two[i] = !second_two_above[i];
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      list_next[i] = ({$bits(entry_t) {select_keep[i]}} & current[i]) |
          ({$bits(entry_t) {select_first[i]}} & insert[0]) |
          ({$bits(entry_t) {select_up_one[i]}} & source[i+1]) |
          ({$bits(entry_t) {select_second[i]}} & insert[1]) |
          ({$bits(entry_t) {select_up_two[i]}} & source[i]);
    end
  end

  // only the valid bits are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        list_valid[i] <= list_next[i].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      list_key[i] <= list_next[i].key;
      list_payload[i] <= list_next[i].payload;
    end
  end

  // kept and truncated counts, restarted by the swap
  assign kept_base = swap ? '0 : kept;
  assign truncated_base = swap ? '0 : truncated;
  assign total = kept_base + COUNT_WIDTH'(insert[0].valid) + COUNT_WIDTH'(insert[1].valid);
  assign overflow = (total > Capacity) ? total - Capacity : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
      truncated <= '0;
    end else begin
      kept <= (total > Capacity) ? Capacity : total;
      truncated <= truncated_base + TRUNCATED_WIDTH'(overflow);
    end
  end

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] select_fault;
  logic [ENTRIES-1:0] order_fault;

  initial begin
    assert (ENTRIES >= 2 && 2 ** COUNT_WIDTH > ENTRIES + Inserts)
    else
      $fatal(1, "lpw_sort_list: ENTRIES must be at least 2 and COUNT_WIDTH must hold it and two");
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      select_fault[i] = !$onehot({select_keep[i], select_first[i], select_up_one[i],
                                  select_second[i], select_up_two[i]});
      order_fault[i] = 1'b0;
      if (i > 0) begin
        order_fault[i] = list_valid[i] && !(list_valid[i-1] && list_key[i-1] >= list_key[i]);
      end
    end
  end

  // the pair arrives ordered, a lone entry in insert[0]
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_valid[1] |-> insert_valid[0] && insert_key[0] >= insert_key[1]);

  // one source per entry, and the list stays packed and ordered by key
  assert property (@(posedge clk) disable iff (!rst_n) select_fault == '0);
  assert property (@(posedge clk) disable iff (!rst_n) order_fault == '0);
  assert property (@(posedge clk) disable iff (!rst_n) int'(kept) == $countones(
      list_valid
  ) && kept <= Capacity);

  // the truncated count never wraps within an event
  logic [TRUNCATED_WIDTH:0] truncated_sum;

  assign truncated_sum = (TRUNCATED_WIDTH + 1)'(truncated_base) + (TRUNCATED_WIDTH + 1)'(overflow);

  assert property (@(posedge clk) disable iff (!rst_n) !truncated_sum[TRUNCATED_WIDTH]);
`endif

endmodule
