module lpw_jet_sorter_formal
  import lpw_jet_pkg::*;
#(
    parameter int unsigned CANDIDATES = 4,
    parameter int unsigned PT_BITS = 2
) (
    input logic clk,
    input logic reset_request,

    input logic                                 swap,
    input logic [WordsPerBeat-1:0]              insert_valid,
    input logic [WordsPerBeat-1:0][PT_BITS-1:0] insert_pt
);

  // the ingest sends at most two words in each of the 86 cycles of an event
  localparam int unsigned EventWords = WordsPerBeat * SlotCycles;
  localparam int unsigned TagWidth = 8;

  entry_t [WordsPerBeat-1:0] insert;
  entry_t [CANDIDATES-1:0] list;
  logic [ParticleCountWidth-1:0] kept;
  logic [InputCountWidth-1:0] truncated;

  // reset in the first cycle and wherever the solver asks for it
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // arrival tags, counted from zero at each swap
  logic [TagWidth-1:0] arrivals;
  logic [TagWidth-1:0] tag_base;

  assign tag_base = swap ? '0 : arrivals;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals <= '0;
    end else begin
      arrivals <= tag_base + TagWidth'(insert_valid[0]) + TagWidth'(insert_valid[1]);
    end
  end

  // The sorter reads only pt, so each word carries a few free pt bits and its arrival tag
  // in eta, and every other field is zero.
  always_comb begin
    insert = '0;
    for (int k = 0; k < WordsPerBeat; k++) begin
      insert[k].valid = insert_valid[k];
      insert[k].particle.pt = PtWidth'(insert_pt[k]);
      insert[k].particle.eta = EtaWidth'(tag_base + TagWidth'(k));
    end
  end

  // the ingest orders the pair and puts a lone word in insert[0]
  always @* begin
    if (insert_valid[1]) begin
      assume (insert_valid[0] && insert_pt[0] >= insert_pt[1]);
    end
    assume (int'(tag_base) + WordsPerBeat <= EventWords);
  end

  lpw_jet_sorter #(
      .CANDIDATES(CANDIDATES)
  ) u_sorter (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert(insert),
      .list(list),
      .kept(kept),
      .truncated(truncated)
  );

  lpw_jet_sorter_props #(
      .CANDIDATES(CANDIDATES)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .swap(swap),
      .insert(insert),
      .list(list),
      .kept(kept),
      .truncated(truncated)
  );

  // tags of the list: equal pt in arrival order, every tag already given out
  logic [CANDIDATES-1:0] stable_ok;
  logic [CANDIDATES-1:0] arrived_ok;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      stable_ok[i] = 1'b1;
      if (i > 0) begin
        stable_ok[i] = !list[i].valid || list[i-1].particle.pt != list[i].particle.pt ||
            list[i-1].particle.eta[TagWidth-1:0] < list[i].particle.eta[TagWidth-1:0];
      end
      arrived_ok[i] = !list[i].valid || list[i].particle.eta[TagWidth-1:0] < arrivals;
    end
  end

  // the tags count the same words as the property module, which bounds the count for induction
  always @(posedge clk) begin
    if (rst_n) begin
      assert (int'(arrivals) == int'(u_props.taken));
      assert (&stable_ok);
      assert (&arrived_ok);
    end
  end

endmodule
