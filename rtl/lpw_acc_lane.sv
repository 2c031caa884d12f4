module lpw_acc_lane
  import lpw_pkg::*;
#(
    localparam int unsigned Partials = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  term_t [RefsPerCycle-1:0] terms,
    input  logic                     term_valid,
    input  logic                     term_first,
    input  logic                     term_last,
    output acc_t  [    Partials-1:0] handoff
);

  localparam int unsigned TermPad = AccManWidth - TermManWidth;

  logic last_delayed;
  logic last_delayed_twice;
  logic [RefsPerCycle-1:0] fresh;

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
  // whose term is zero. Both are known a cycle early, so each adder sees a local
  // flop instead of the broadcast first mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '1;
    end else begin
      fresh <= {RefsPerCycle{term_last || last_delayed || !term_valid}};
    end
  end

  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_stream
    acc_t addend;
    acc_t result;
    acc_t even_partial;
    acc_t odd_partial;

    // two partials share the adder and alternate in its two stages
    assign addend = '{exp: terms[stream].exp, man: {terms[stream].man, TermPad'(0)}};

    lpw_acc_add u_add (
        .clk(clk),
        .a(addend),
        .b(result),
        .restart(fresh[stream]),
        .sum(result)
    );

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delayed <= 1'b0;
    end else begin
      valid_delayed <= term_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_delayed <= term_first;
  end

  a_last_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) last_delayed |-> !term_last);
  a_first_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) first_delayed |-> !term_first);
  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_check
    a_restart_at_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_first || first_delayed |-> fresh[stream] || g_stream[stream].result.exp == '0);
  end
  a_no_fresh_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_valid && valid_delayed && !term_first && !first_delayed |-> fresh == '0);
`endif

endmodule
