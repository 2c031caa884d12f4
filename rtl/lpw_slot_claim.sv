module lpw_slot_claim (
    input logic clk,
    input logic rst_n,

    input  logic claim,
    input  logic release_slot,
    output logic claim_ok,

    output logic       write_pointer,
    output logic       event_slot,
    output logic       event_drop,
    output logic [1:0] occupancy
);

  // a slot released in this cycle can be claimed again at once
  assign claim_ok = (occupancy < 2'd2) || release_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
      write_pointer <= 1'b0;
      event_slot <= 1'b0;
      event_drop <= 1'b1;
    end else begin
      occupancy <= occupancy + 2'((claim && claim_ok) ? 1 : 0) - 2'(release_slot ? 1 : 0);
      if (claim) begin
        event_slot <= write_pointer;
        event_drop <= !claim_ok;
        if (claim_ok) begin
          write_pointer <= !write_pointer;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // two slots at most, each released once after its claim
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> occupancy != 2'd0);

  // the claimed slot is the one after the previous kept claim
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && claim_ok |=> event_slot != write_pointer && !event_drop);
  assert property (@(posedge clk) disable iff (!rst_n) claim && !claim_ok |=> event_drop && $stable(
      write_pointer
  ));
`endif

endmodule
