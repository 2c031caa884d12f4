module lpw_acc_lane
  import lpw_pkg::*;
  import lpw_acc_pkg::*;
#(
    localparam int unsigned Partials = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  term_t [RefsPerCycle-1:0]               terms,
    input  logic  [RefsPerCycle-1:0][ExpWidth-1:0] next_exps,
    input  logic                                   term_valid,
    input  logic                                   term_first,
    input  logic                                   term_last,
    output acc_t  [    Partials-1:0]               handoff
);

  localparam int unsigned TermPad = AccManWidth - TermManWidth;

  logic last_delayed;
  logic last_delayed_twice;
  logic fresh_next;

  // local copies of the phase marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_delayed <= 1'b0;
      last_delayed_twice <= 1'b0;
    end else begin
      last_delayed <= term_last;
      last_delayed_twice <= last_delayed;
    end
  end

  // A partial restarts after the last term of a phase and after an idle cycle,
  // whose term is zero. Both are known a cycle early, when the order of the add
  // is found, so no adder reads the broadcast first mark.
  assign fresh_next = term_last || last_delayed || !term_valid;

  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_stream
    acc_t addend;
    acc_t result;
    acc_t even_partial;
    acc_t odd_partial;
    logic empty;
    logic [ExpWidth-1:0] base_exp;
    logic carry;
    logic next_zero;
    // kept, so that both are ready when the carry comes and only pick one
    (* keep *) acc_order_t [1:0] order_by_carry;
    acc_order_t next_order;

    // two partials share the adder and alternate in its two stages
    assign addend = '{exp: terms[stream].exp, man: {terms[stream].man, TermPad'(0)}};

    lpw_acc_add u_add (
        .clk(clk),
        .a(addend),
        .b(result),
        .next_order(next_order),
        .empty(empty),
        .base_exp(base_exp),
        .carry(carry),
        .sum(result)
    );

    // The next add pairs the next term with the sum being formed, so its order
    // is found now, for both outcomes of the renormalization, and the carry picks one.
    assign next_zero = next_exps[stream] == '0;

    for (genvar renormalized = 0; renormalized < 2; renormalized++) begin : g_order
      assign order_by_carry[renormalized] = acc_order(
          next_exps[stream],
          1'b0,
          base_exp,
          1'(renormalized),
          next_zero,
          empty || (renormalized == 1 && base_exp == '1),
          fresh_next
      );
    end

    assign next_order = carry ? order_by_carry[1] : order_by_carry[0];

    // hand-off of the even partial, then the odd one
    always_ff @(posedge clk) begin
      if (last_delayed) begin
        even_partial <= result;
      end
      if (last_delayed_twice) begin
        odd_partial <= result;
      end
    end

    assign handoff[2*stream]   = even_partial;
    assign handoff[2*stream+1] = odd_partial;
  end

`ifndef SYNTHESIS
  logic valid_delayed;
  logic first_delayed;
  logic fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delayed <= 1'b0;
    end else begin
      valid_delayed <= term_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_delayed <= term_first;
    fresh <= fresh_next;
  end

  a_last_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) last_delayed |-> !term_last);
  a_first_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) first_delayed |-> !term_first);
  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_check
    a_restart_at_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_first || first_delayed |-> fresh || g_stream[stream].result.exp == '0);
    a_fresh_restarts :
    assert property (@(posedge clk) disable iff (!rst_n)
        fresh |-> g_stream[stream].u_add.order.a_first && g_stream[stream].u_add.order.clear);
  end
  a_no_fresh_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_valid && valid_delayed && !term_first && !first_delayed |-> !fresh);
`endif

endmodule
