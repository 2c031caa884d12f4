module lpw_tau_ingest_props
  import lpw_tau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tau_cfg_t                cfg_next,
    input logic                    event_start,
    input logic     [SeqWidth-1:0] event_seq,

    input logic     swap,
    input tau_ctx_t ctx
);

  localparam int unsigned AgeWidth = 7;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  // configuration and number of each started event whose swap has not come, two at most
  tau_cfg_t [1:0] started_cfg;
  logic [1:0][SeqWidth-1:0] started_seq;
  logic [1:0][AgeWidth-1:0] started_age;
  logic write_entry;
  logic read_entry;
  logic [1:0] pending;

  // the context of the last swap
  logic swapped;
  tau_cfg_t current_cfg;
  logic [SeqWidth-1:0] current_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_entry <= 1'b0;
      read_entry <= 1'b0;
      pending <= '0;
      started_age <= '0;
      swapped <= 1'b0;
    end else begin
      pending <= pending + 2'(event_start) - 2'(swap);
      if (event_start) write_entry <= !write_entry;
      if (swap) begin
        read_entry <= !read_entry;
        swapped <= 1'b1;
      end
      for (int e = 0; e < 2; e++) begin
        if (event_start && write_entry == 1'(e)) begin
          started_age[e] <= AgeWidth'(1);
        end else if (started_age[e] != '0 && started_age[e] != AgeMax) begin
          started_age[e] <= started_age[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_start) begin
      started_cfg[write_entry] <= cfg_next;
      started_seq[write_entry] <= event_seq;
    end
    if (swap) begin
      current_cfg <= started_cfg[read_entry];
      current_seq <= started_seq[read_entry];
    end
  end

  logic swap_due;
  logic context_ok;
  logic hold_ok;

  // one swap for each started event, at its cycle, with its own snapshot and number
  assign swap_due = pending != '0 && started_age[read_entry] == AgeWidth'(TimeSwap);
  assign context_ok = ctx.cfg == started_cfg[read_entry] && ctx.seq == started_seq[read_entry];

  // and the context held until the next swap
  assign hold_ok = ctx.cfg == current_cfg && ctx.seq == current_seq;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      assert (pending <= 2'd2);
      assert (swap == swap_due);
      if (swap) assert (context_ok);
      if (!swap && swapped) assert (hold_ok);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) swap == swap_due);
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> context_ok);
  assert property (@(posedge clk) disable iff (!rst_n) !swap && swapped |-> hold_ok);
`endif

endmodule
