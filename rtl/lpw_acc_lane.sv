module lpw_acc_lane
  import lpw_pkg::*;
#(
    localparam int unsigned Partials = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  term_t [RefsPerCycle-1:0] terms,
    input  logic                     term_first,
    input  logic                     term_last,
    output acc_t  [    Partials-1:0] handoff
);

  localparam int unsigned TermPad = AccManWidth - TermManWidth;

  logic first_delayed;
  logic last_delayed;
  logic last_delayed_twice;
  logic fresh;

  // local copies of the phase marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_delayed <= 1'b0;
      last_delayed <= 1'b0;
      last_delayed_twice <= 1'b0;
    end else begin
      first_delayed <= term_first;
      last_delayed <= term_last;
      last_delayed_twice <= last_delayed;
    end
  end

  assign fresh = term_first || first_delayed;

  for (genvar stream = 0; stream < RefsPerCycle; stream++) begin : g_stream
    acc_t addend;
    acc_t feedback;
    acc_t sum;
    acc_t even_partial;
    acc_t odd_partial;

    // two partials share the adder and alternate in its two stages
    assign addend   = '{exp: terms[stream].exp, man: {terms[stream].man, TermPad'(0)}};
    assign feedback = fresh ? '0 : sum;

    lpw_acc_add u_add (
        .clk(clk),
        .a  (addend),
        .b  (feedback),
        .sum(sum)
    );

    // hand-off of the even partial, then the odd one
    always_ff @(posedge clk) begin
      if (last_delayed) begin
        even_partial <= sum;
      end
      if (last_delayed_twice) begin
        odd_partial <= sum;
      end
    end

    assign handoff[2*stream]   = even_partial;
    assign handoff[2*stream+1] = odd_partial;
  end

`ifndef SYNTHESIS
  a_last_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) last_delayed |-> !term_last);
  a_first_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) first_delayed |-> !term_first);
`endif

endmodule
