module lpw_tau_lists
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = MaxList
) (
    input logic clk,
    input logic rst_n,

    input logic                           swap,
    input list_entry_t [WordsPerBeat-1:0] seed_insert,
    input list_entry_t [WordsPerBeat-1:0] target_insert,

    output list_entry_t [           LIST-1:0] seed_list,
    output logic        [ ListCountWidth-1:0] seeds_kept,
    output logic        [InputCountWidth-1:0] seeds_truncated,
    output list_entry_t [           LIST-1:0] target_list,
    output logic        [ ListCountWidth-1:0] targets_kept,
    output logic        [InputCountWidth-1:0] targets_truncated
);

  // an entry without its pt, which the list keeps as the key
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic pv;
    logic [TypeWidth-1:0] kind;
    logic signed [PhiWidth-1:0] phi;
    logic signed [EtaWidth-1:0] eta;
  } payload_t;

  // inserts
  logic [WordsPerBeat-1:0] seed_valid;
  logic [WordsPerBeat-1:0][PtWidth-1:0] seed_pt;
  payload_t [WordsPerBeat-1:0] seed_payload;
  logic [WordsPerBeat-1:0] target_valid;
  logic [WordsPerBeat-1:0][PtWidth-1:0] target_pt;
  payload_t [WordsPerBeat-1:0] target_payload;

  // lists
  logic [LIST-1:0] seed_list_valid;
  logic [LIST-1:0][PtWidth-1:0] seed_list_pt;
  payload_t [LIST-1:0] seed_list_payload;
  logic [LIST-1:0] target_list_valid;
  logic [LIST-1:0][PtWidth-1:0] target_list_pt;
  payload_t [LIST-1:0] target_list_payload;

  function automatic payload_t split(input list_item_t item);
    split.slot = item.slot;
    split.pv   = item.particle.pv;
    split.kind = item.particle.kind;
    split.phi  = item.particle.phi;
    split.eta  = item.particle.eta;
  endfunction

  function automatic list_entry_t join_entry(input logic valid, input logic [PtWidth-1:0] pt,
                                             input payload_t payload);
    join_entry.valid = valid;
    join_entry.item.slot = payload.slot;
    join_entry.item.particle.pv = payload.pv;
    join_entry.item.particle.kind = payload.kind;
    join_entry.item.particle.phi = payload.phi;
    join_entry.item.particle.eta = payload.eta;
    join_entry.item.particle.pt = pt;
  endfunction

  always_comb begin
    for (int k = 0; k < WordsPerBeat; k++) begin
      seed_valid[k] = seed_insert[k].valid;
      seed_pt[k] = seed_insert[k].item.particle.pt;
      seed_payload[k] = split(seed_insert[k].item);
      target_valid[k] = target_insert[k].valid;
      target_pt[k] = target_insert[k].item.particle.pt;
      target_payload[k] = split(target_insert[k].item);
    end
  end

  // seeds
  lpw_sort_list #(
      .payload_t      (payload_t),
      .ENTRIES        (LIST),
      .KEY_WIDTH      (PtWidth),
      .COUNT_WIDTH    (ListCountWidth),
      .TRUNCATED_WIDTH(InputCountWidth)
  ) u_seeds (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert_valid(seed_valid),
      .insert_key(seed_pt),
      .insert_payload(seed_payload),
      .list_valid(seed_list_valid),
      .list_key(seed_list_pt),
      .list_payload(seed_list_payload),
      .kept(seeds_kept),
      .truncated(seeds_truncated)
  );

  // targets
  lpw_sort_list #(
      .payload_t      (payload_t),
      .ENTRIES        (LIST),
      .KEY_WIDTH      (PtWidth),
      .COUNT_WIDTH    (ListCountWidth),
      .TRUNCATED_WIDTH(InputCountWidth)
  ) u_targets (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert_valid(target_valid),
      .insert_key(target_pt),
      .insert_payload(target_payload),
      .list_valid(target_list_valid),
      .list_key(target_list_pt),
      .list_payload(target_list_payload),
      .kept(targets_kept),
      .truncated(targets_truncated)
  );

  always_comb begin
    for (int i = 0; i < LIST; i++) begin
      seed_list[i]   = join_entry(seed_list_valid[i], seed_list_pt[i], seed_list_payload[i]);
      target_list[i] = join_entry(target_list_valid[i], target_list_pt[i], target_list_payload[i]);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LIST == 4 || LIST == 8 || LIST == MaxList)
    else $fatal(1, "lpw_tau_lists: LIST must be 4, 8 or %0d", MaxList);
  end
`endif

endmodule
