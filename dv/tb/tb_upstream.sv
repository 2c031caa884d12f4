`timescale 1ns / 1ps

module tb_upstream
  import tb_replay_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         tvalid,
    input  logic         tready,
    output logic [127:0] tdata,
    output logic         tlast
);

  // inputs are driven a little after the edge, so no sampling races them
  localparam realtime Hold = 0.1;

  task automatic step();
    @(posedge clk);
    #(Hold);
  endtask

  task automatic pause(int cycles);
    if (cycles > 0) begin
      tvalid = 1'b0;
      repeat (cycles) step();
    end
  endtask

  // hold the beat until it is taken
  task automatic offer(logic [127:0] data, bit last, output bit taken);
    tvalid = 1'b1;
    tdata  = data;
    tlast  = last;
    do begin
      @(posedge clk);
      taken = rst_n && tready;
      #(Hold);
    end while (!taken && rst_n);
  endtask

  task automatic run();
    bit taken;
    step();
    for (int i = 0; i < stim.size(); i++) begin
      case (stim[i].kind)
        RecEvent: begin
          if (apb_done <= prev_apb[i] || apb_started <= prev_counters[i]) begin
            tvalid = 1'b0;
            wait (apb_done > prev_apb[i] && apb_started > prev_counters[i]);
            step();
          end
          pause(stim[i].idle);
        end
        RecBeat: begin
          pause(stim[i].idle);
          offer(stim[i].beat, stim[i].last, taken);
          if (!taken)
            fail($sformatf("stim line %0d: beat abandoned by a core reset", stim[i].line));
          else if (i > 0 && stim[i-1].kind == RecEvent) first_beat_time[i-1] = $realtime - Hold;
        end
        RecDrain: begin
          tvalid = 1'b0;
          wait (drain_state.exists(i) && drain_state[i] >= 1);
          step();
        end
        RecResetCore: begin
          tvalid = 1'b0;
          wait (reset_state.exists(i) && reset_state[i] >= 2);
          step();
        end
        RecResetApb: begin
          tvalid = 1'b0;
          wait (reset_state.exists(i) && reset_state[i] >= 1);
          step();
        end
        default: ;
      endcase
      upstream_done = i + 1;
    end
    tvalid = 1'b0;
  endtask

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tlast  = 1'b0;
  end

endmodule
