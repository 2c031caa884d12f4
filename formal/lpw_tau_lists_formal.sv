module lpw_tau_lists_formal
  import lpw_tau_pkg::*;
#(
    parameter int unsigned LIST = 4,
    parameter int unsigned PT_BITS = 2
) (
    input logic clk,
    input logic reset_request,

    input logic                                 swap,
    input logic [WordsPerBeat-1:0]              seed_valid,
    input logic [WordsPerBeat-1:0][PT_BITS-1:0] seed_pt,
    input logic [WordsPerBeat-1:0][        3:0] seed_bits,
    input logic [WordsPerBeat-1:0]              target_valid,
    input logic [WordsPerBeat-1:0][PT_BITS-1:0] target_pt,
    input logic [WordsPerBeat-1:0][        3:0] target_bits
);

  // the ingest sends at most two entries to each list in each of the 86 cycles of an event
  localparam int unsigned EventEntries = WordsPerBeat * SlotCycles;
  localparam int unsigned TagWidth = 8;

  list_entry_t [WordsPerBeat-1:0] seed_insert;
  list_entry_t [WordsPerBeat-1:0] target_insert;
  list_entry_t [LIST-1:0] seed_list;
  list_entry_t [LIST-1:0] target_list;
  logic [ListCountWidth-1:0] seeds_kept;
  logic [InputCountWidth-1:0] seeds_truncated;
  logic [ListCountWidth-1:0] targets_kept;
  logic [InputCountWidth-1:0] targets_truncated;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // arrival tags of each list, counted from zero at each swap
  logic [TagWidth-1:0] seed_arrivals;
  logic [TagWidth-1:0] target_arrivals;
  logic [TagWidth-1:0] seed_tag_base;
  logic [TagWidth-1:0] target_tag_base;

  assign seed_tag_base   = swap ? '0 : seed_arrivals;
  assign target_tag_base = swap ? '0 : target_arrivals;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_arrivals   <= '0;
      target_arrivals <= '0;
    end else begin
      seed_arrivals   <= seed_tag_base + TagWidth'(seed_valid[0]) + TagWidth'(seed_valid[1]);
      target_arrivals <= target_tag_base + TagWidth'(target_valid[0]) + TagWidth'(target_valid[1]);
    end
  end

  // The lists read only pt, so each entry carries a few free pt bits, its arrival tag in eta and
  // one free bit in each other field, which tells a misplaced field from its neighbour.
  function automatic list_entry_t entry(input logic valid, input logic [PT_BITS-1:0] pt,
                                        input logic [3:0] bits, input logic [TagWidth-1:0] tag);
    entry = '0;
    entry.valid = valid;
    entry.item.particle.pt = PtWidth'(pt);
    entry.item.particle.eta = EtaWidth'(tag);
    entry.item.particle.phi[PhiWidth-1] = bits[0];
    entry.item.particle.kind[TypeWidth-1] = bits[1];
    entry.item.particle.pv = bits[2];
    entry.item.slot[SlotWidth-1] = bits[3];
  endfunction

  always_comb begin
    for (int k = 0; k < WordsPerBeat; k++) begin
      seed_insert[k] = entry(seed_valid[k], seed_pt[k], seed_bits[k], seed_tag_base + TagWidth'(k));
      target_insert[k] =
          entry(target_valid[k], target_pt[k], target_bits[k], target_tag_base + TagWidth'(k));
    end
  end

  // the ingest orders each pair and puts a lone entry in insert[0]
  always @* begin
    if (seed_valid[1]) assume (seed_valid[0] && seed_pt[0] >= seed_pt[1]);
    if (target_valid[1]) assume (target_valid[0] && target_pt[0] >= target_pt[1]);
    assume (int'(seed_tag_base) + WordsPerBeat <= EventEntries);
    assume (int'(target_tag_base) + WordsPerBeat <= EventEntries);
  end

  lpw_tau_lists #(
      .LIST(LIST)
  ) u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .seed_list(seed_list),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .target_list(target_list),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated)
  );

  lpw_tau_lists_props #(
      .LIST(LIST)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .seed_insert(seed_insert),
      .target_insert(target_insert),
      .seed_list(seed_list),
      .seeds_kept(seeds_kept),
      .seeds_truncated(seeds_truncated),
      .target_list(target_list),
      .targets_kept(targets_kept),
      .targets_truncated(targets_truncated)
  );

  // tags of each list: equal pt in arrival order, every tag already given out
  logic [LIST-1:0] stable_ok;
  logic [LIST-1:0] arrived_ok;

  function automatic logic stable(input list_entry_t ahead, input list_entry_t behind);
    stable = !behind.valid || ahead.item.particle.pt != behind.item.particle.pt ||
        ahead.item.particle.eta[TagWidth-1:0] < behind.item.particle.eta[TagWidth-1:0];
  endfunction

  always_comb begin
    for (int i = 0; i < LIST; i++) begin
      stable_ok[i] = 1'b1;
      if (i > 0) begin
        stable_ok[i] = stable(seed_list[i-1], seed_list[i]) &&
            stable(target_list[i-1], target_list[i]);
      end
      arrived_ok[i] = (!seed_list[i].valid ||
                       seed_list[i].item.particle.eta[TagWidth-1:0] < seed_arrivals) &&
          (!target_list[i].valid ||
           target_list[i].item.particle.eta[TagWidth-1:0] < target_arrivals);
    end
  end

  // the tags count the same entries as the property module, which bounds the count for induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (int'(seed_arrivals) == int'(u_props.seeds_taken));
      assert (int'(target_arrivals) == int'(u_props.targets_taken));
      assert (&stable_ok);
      assert (&arrived_ok);
    end
  end

endmodule
