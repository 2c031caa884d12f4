module lpw_rank_list #(
    parameter type item_t = logic,
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned KEY_WIDTH = 16,
    parameter int unsigned INDEX_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    item_valid,
    input logic  [INDEX_WIDTH-1:0] item_index,
    input logic                    item_found,
    input logic  [  KEY_WIDTH-1:0] item_key,
    input item_t                   item,

    output logic  [ENTRIES-1:0]                ranked_found,
    output logic  [ENTRIES-1:0][KEY_WIDTH-1:0] ranked_key,
    output item_t [ENTRIES-1:0]                ranked_item
);

  typedef struct packed {
    logic found;
    logic [KEY_WIDTH-1:0] key;
    item_t item;
  } entry_t;

  // item 0 of every event starts the list again
  logic restart;
  logic [ENTRIES-1:0] keep;
  entry_t [ENTRIES-1:0] ranked;
  entry_t [ENTRIES-1:0] ranked_next;

  // The compares are registered and the list moves a cycle after the item arrives, because the
  // compare and the select of every entry did not fit one cycle with margin. Items arrive at
  // least two cycles apart, so the list holds still between the two.
  logic placing;
  logic place_restart;
  logic [ENTRIES-1:0] place_keep;
  entry_t place_entry;

  assign restart = item_index == '0;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      keep[i] = !restart && ranked[i].found && ranked[i].key >= item_key;
    end
  end

  // a null item is never inserted, but item 0 empties the list even when it is null
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placing <= 1'b0;
    end else begin
      placing <= item_valid && (item_found || restart);
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid) begin
      place_restart <= restart;
      place_keep <= keep;
      place_entry <= item_found ? {1'b1, item_key, item} : '0;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (place_keep[i]) begin
        ranked_next[i] = ranked[i];
      end else if (i == 0 || place_keep[i-1]) begin
        ranked_next[i] = place_entry;
      end else if (place_restart) begin
        ranked_next[i] = '0;
      end else begin
        ranked_next[i] = ranked[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked <= '0;
    end else if (placing) begin
      ranked <= ranked_next;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ranked_found[i] = ranked[i].found;
      ranked_key[i]   = ranked[i].key;
      ranked_item[i]  = ranked[i].item;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES >= 2 && 2 ** INDEX_WIDTH >= ENTRIES)
    else $fatal(1, "lpw_rank_list: ENTRIES must be at least 2 and numbered in INDEX_WIDTH bits");
  end

  // items of one event arrive in order, no closer than two cycles, and no more than the list holds
  logic [INDEX_WIDTH-1:0] index_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_next <= '0;
    end else if (item_valid) begin
      index_next <= (item_index == INDEX_WIDTH'(ENTRIES - 1)) ? '0 : item_index + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid |-> item_index == index_next || item_index == '0);
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> int'(item_index) < ENTRIES);
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |=> !item_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item_found && !restart |-> !ranked[ENTRIES-1].found);

  // found entries first, by key, and every null entry all zero
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) !ranked[i].found |-> ranked[i] == '0);
    if (i > 0) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n)
          ranked[i].found |-> ranked[i-1].found && ranked[i-1].key >= ranked[i].key);
    end
  end
`endif

endmodule
