`timescale 1ns / 1ps

module tb_consumer
  import tb_replay_pkg::*;
#(
    parameter int unsigned TUSER_WIDTH = 18
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tvalid,
    output logic                   tready,
    input  logic [          127:0] tdata,
    input  logic                   tlast,
    input  logic [TUSER_WIDTH-1:0] tuser
);

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyStall
  } mode_e;

  mode_e mode;
  int percent;
  int period;
  int stall;
  int unsigned state;
  longint cycle;
  int beats_file;

  initial begin
    string text;
    int unsigned seed;
    tready = 1'b0;
    mode = ReadyAlways;
    percent = 100;
    period = 1;
    stall = 0;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    state = seed_state(seed, 3);
    if ($value$plusargs("ready=%s", text)) begin
      if (text == "always") begin
        mode = ReadyAlways;
      end else if ($sscanf(text, "random:%d", percent) == 1) begin
        mode = ReadyRandom;
      end else if ($sscanf(text, "stall:%d:%d", period, stall) == 2) begin
        mode = ReadyStall;
      end else begin
        $fatal(1, "tb_consumer: unknown +ready=%s", text);
      end
    end
    cycle = 0;
    beats_file = 0;
    if ($value$plusargs("beats=%s", text)) begin
      beats_file = $fopen(text, "w");
      if (beats_file == 0) $fatal(1, "tb_consumer: cannot open +beats=%s", text);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      case (mode)
        ReadyRandom: tready <= (next_random(state) % 100) < percent;
        ReadyStall: tready <= (cycle % period) < (period - stall);
        default: tready <= 1'b1;
      endcase
    end
  end

  always @(posedge clk) begin
    if (beats_file != 0 && rst_n && tready && tvalid === 1'b1) begin
      $fdisplay(beats_file, "%0d %05h %032h", tlast, tuser, tdata);
    end
  end

  final begin
    if (beats_file != 0) $fclose(beats_file);
  end

endmodule
