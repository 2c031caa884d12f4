module tb_tau_lanes;
  import tb_unit_pkg::*;
  import tb_tau_lanes_ref_pkg::*;

  localparam int WatchdogCycles = 100000;
  localparam int Builds = 5;

  logic clk = 1'b0;
  logic rst_n;
  int cycles = 0;
  logic [Builds-1:0] done;

  always #5 clk = ~clk;

  // the product build, the layout build, and the other corners of the parameters
  tb_tau_lanes_env #(
      .PARTICLES(128),
      .LIST(16),
      .RANDOM_EVENTS(150)
  ) product (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_tau_lanes_env #(
      .PARTICLES(32),
      .LIST(4),
      .RANDOM_EVENTS(150)
  ) reduced (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_tau_lanes_env #(
      .PARTICLES(64),
      .LIST(8),
      .RANDOM_EVENTS(100)
  ) middle (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  tb_tau_lanes_env #(
      .PARTICLES(128),
      .LIST(4),
      .RANDOM_EVENTS(100)
  ) short_lists (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  tb_tau_lanes_env #(
      .PARTICLES(32),
      .LIST(16),
      .RANDOM_EVENTS(100)
  ) long_lists (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "tb_tau_lanes: watchdog after %0d cycles", cycles);
  end

  // reset asserts between edges so that a random start state is cleared at once
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    $display(
        "tb_tau_lanes: edges met: %0d on an inner radius, %0d on an outer radius, %0d members across the phi wrap, %0d pairs 512 or more apart in eta",
        inner_edges, outer_edges, wrapped_members, far_eta_pairs);
    $display("tb_tau_lanes: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_tau_lanes: %0d checks failed", failed);
    $finish;
  end

endmodule
