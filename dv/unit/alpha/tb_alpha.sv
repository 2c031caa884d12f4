module tb_alpha;
  import tb_unit_pkg::*;

  localparam int WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;
  logic done_full;
  logic done_layout;

  always #5 clk = ~clk;

  tb_alpha_env #(
      .LANES(64)
  ) u_full (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_full)
  );

  tb_alpha_env #(
      .LANES(16)
  ) u_layout (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done_layout)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "tb_alpha: watchdog after %0d cycles", cycles);
  end

  initial begin
    real worst;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    wait (done_full && done_layout);
    worst = u_full.worst_error > u_layout.worst_error ? u_full.worst_error : u_layout.worst_error;
    $display("alpha worst error: %.6f", worst);
    $display("alpha accuracy: %0d alphas, log2 sum %.2f to %.2f GeV^2, %0d octaves of 48",
             u_full.accuracy_points + u_layout.accuracy_points,
             u_full.lowest_sum < u_layout.lowest_sum ? u_full.lowest_sum : u_layout.lowest_sum,
             u_full.highest_sum > u_layout.highest_sum ? u_full.highest_sum : u_layout.highest_sum,
             $countones(u_full.octaves | u_layout.octaves));
    if (worst > 0.01) fail($sformatf("alpha error %.6f above 0.01", worst));
    $display("tb_alpha: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
