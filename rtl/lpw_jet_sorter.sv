module lpw_jet_sorter
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = MaxCandidates
) (
    input logic clk,
    input logic rst_n,

    input logic                      swap,
    input entry_t [WordsPerBeat-1:0] insert,

    output entry_t [        CANDIDATES-1:0] list,
    output logic   [ParticleCountWidth-1:0] kept,
    output logic   [   InputCountWidth-1:0] truncated
);

  localparam logic [ParticleCountWidth-1:0] Capacity = ParticleCountWidth'(CANDIDATES);

  // list state, only the valid bits are reset
  logic [CANDIDATES-1:0] list_valid;
  particle_t [CANDIDATES-1:0] list_particle;

  // the list as this cycle's inserts see it
  entry_t [CANDIDATES-1:0] current;
  entry_t [CANDIDATES+1:0] source;

  // compares against both new words
  logic [CANDIDATES-1:0] ahead_first;
  logic [CANDIDATES-1:0] ahead_second;
  logic [CANDIDATES:0] first_above;
  logic [CANDIDATES:0] second_above;
  logic [CANDIDATES+1:0] second_two_above;

  // per-entry select, one-hot
  logic [CANDIDATES-1:0] select_keep;
  logic [CANDIDATES-1:0] select_first;
  logic [CANDIDATES-1:0] select_up_one;
  logic [CANDIDATES-1:0] select_second;
  logic [CANDIDATES-1:0] select_up_two;
  entry_t [CANDIDATES-1:0] list_next;

  // counts
  logic [ParticleCountWidth-1:0] kept_base;
  logic [InputCountWidth-1:0] truncated_base;
  logic [ParticleCountWidth-1:0] total;
  logic [ParticleCountWidth-1:0] overflow;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      list[i].valid = list_valid[i];
      list[i].particle = list_particle[i];
    end
  end

  // A swap empties the list for the compare as well as for the load, so that the cycle's
  // inserts, which belong to the next event, land in entries 0 and 1.
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      current[i] = list[i];
      current[i].valid = list_valid[i] && !swap;
    end
  end

  assign source = {current, entry_t'('0), entry_t'('0)};

  // one compare per entry and new word
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      ahead_first[i] = !insert[0].valid ||
          (current[i].valid && current[i].particle.pt >= insert[0].particle.pt);
      ahead_second[i] = !insert[1].valid ||
          (current[i].valid && current[i].particle.pt >= insert[1].particle.pt);
    end
  end

  assign first_above = {ahead_first, 1'b1};
  assign second_above = {ahead_second, 1'b1};
  assign second_two_above = {ahead_second, 2'b11};

  // The ingest presents insert[0] at or above insert[1], so both compare vectors are runs of
  // ones followed by zeros and ahead_first implies ahead_second. Exactly one select is then
  // high per entry, and the next entry is an AND-OR of five sources instead of a priority chain.
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      select_keep[i]   = ahead_first[i];
      select_first[i]  = !ahead_first[i] && first_above[i];
      select_up_one[i] = !first_above[i] && second_above[i];
      select_second[i] = !second_above[i] && second_two_above[i];
      select_up_two[i] = !second_two_above[i];
    end
  end

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      list_next[i] = ({$bits(entry_t) {select_keep[i]}} & current[i]) |
          ({$bits(entry_t) {select_first[i]}} & insert[0]) |
          ({$bits(entry_t) {select_up_one[i]}} & source[i+1]) |
          ({$bits(entry_t) {select_second[i]}} & insert[1]) |
          ({$bits(entry_t) {select_up_two[i]}} & source[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= '0;
    end else begin
      for (int i = 0; i < CANDIDATES; i++) begin
        list_valid[i] <= list_next[i].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CANDIDATES; i++) begin
      list_particle[i] <= list_next[i].particle;
    end
  end

  // kept and truncated counts, restarted by the swap
  assign kept_base = swap ? '0 : kept;
  assign truncated_base = swap ? '0 : truncated;
  assign total = kept_base + ParticleCountWidth'(insert[0].valid) +
      ParticleCountWidth'(insert[1].valid);
  assign overflow = (total > Capacity) ? total - Capacity : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
      truncated <= '0;
    end else begin
      kept <= (total > Capacity) ? Capacity : total;
      truncated <= truncated_base + InputCountWidth'(overflow);
    end
  end

`ifndef SYNTHESIS
  logic [CANDIDATES-1:0] select_fault;
  logic [CANDIDATES-1:0] order_fault;

  initial begin
    assert (CANDIDATES >= 4 && CANDIDATES <= MaxCandidates && (CANDIDATES & (CANDIDATES - 1)) == 0)
    else
      $fatal(1, "lpw_jet_sorter: CANDIDATES must be a power of two from 4 to %0d", MaxCandidates);
    assert (2 ** ParticleCountWidth > CANDIDATES + WordsPerBeat)
    else $fatal(1, "lpw_jet_sorter: ParticleCountWidth cannot hold the list and two inserts");
  end

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      select_fault[i] = !$onehot({select_keep[i], select_first[i], select_up_one[i],
                                  select_second[i], select_up_two[i]});
      order_fault[i] = 1'b0;
      if (i > 0) begin
        order_fault[i] = list_valid[i] &&
            !(list_valid[i-1] && list_particle[i-1].pt >= list_particle[i].pt);
      end
    end
  end

  // the pair arrives ordered, a lone word in insert[0]
  assert property (@(posedge clk) disable iff (!rst_n)
      insert[1].valid |-> insert[0].valid && insert[0].particle.pt >= insert[1].particle.pt);

  // one source per entry, and the list stays packed and ordered by pt
  assert property (@(posedge clk) disable iff (!rst_n) select_fault == '0);
  assert property (@(posedge clk) disable iff (!rst_n) order_fault == '0);
  assert property (@(posedge clk) disable iff (!rst_n) int'(kept) == $countones(
      list_valid
  ) && kept <= Capacity);

  // the truncated count never wraps within an event
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(truncated_base) + int'(overflow) < 2 ** InputCountWidth);
`endif

endmodule
