module tb_jet_cluster;
  import tb_unit_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int Builds = 5;

  logic clk = 1'b0;
  logic rst_n;
  int cycles = 0;
  logic [Builds-1:0] done;

  always #5 clk = ~clk;

  // the product build, the smallest, and the other corners of the parameters
  tb_jet_cluster_env #(
      .CANDIDATES(128),
      .JETS(16),
      .RANDOM_EVENTS(400)
  ) product (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_jet_cluster_env #(
      .CANDIDATES(32),
      .JETS(4),
      .RANDOM_EVENTS(400)
  ) reduced (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_jet_cluster_env #(
      .CANDIDATES(128),
      .JETS(4),
      .RANDOM_EVENTS(200)
  ) few_jets (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  tb_jet_cluster_env #(
      .CANDIDATES(32),
      .JETS(16),
      .RANDOM_EVENTS(200)
  ) many_jets (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  tb_jet_cluster_env #(
      .CANDIDATES(64),
      .JETS(2),
      .RANDOM_EVENTS(200)
  ) two_jets (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "tb_jet_cluster: watchdog after %0d cycles", cycles);
  end

  // reset asserts between edges so that a random start state is cleared at once
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    $display("tb_jet_cluster: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_jet_cluster: %0d checks failed", failed);
    $finish;
  end

endmodule
