module lpw_cdf_banks
  import lpw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     write,
    input logic                     write_bank,
    input logic [CdfIndexWidth-1:0] write_index,
    input logic [  WeightWidth-1:0] write_data,

    input logic event_start,
    input logic event_bank,

    output logic [CdfBanks-1:0][CdfEntries-1:0][WeightWidth-1:0] table_data,
    output logic [CdfBanks-1:0]                                  valid,
    output logic [CdfBanks-1:0]                                  in_flight
);

  localparam int unsigned LifeWidth = $clog2(TimeCdfLastUse + 1);
  localparam logic [LifeWidth-1:0] LifeStart = LifeWidth'(TimeCdfLastUse);

  logic [CdfBanks-1:0][CdfEntries-1:0] entry_ok;
  logic [CdfBanks-1:0][ LifeWidth-1:0] life;

  for (genvar bank = 0; bank < CdfBanks; bank++) begin : g_bank

    // entries
    for (genvar entry = 0; entry < CdfEntries; entry++) begin : g_entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          table_data[bank][entry] <= lpw_tables_pkg::cdf_default(CdfIndexWidth'(entry));
        end else if (write && (write_bank == bank[0]) && (write_index == entry[CdfIndexWidth-1:0]))
        begin
          table_data[bank][entry] <= write_data;
        end
      end

      if (entry == 0) begin : g_first
        assign entry_ok[bank][entry] = table_data[bank][entry] <= WeightOne;
      end else begin : g_next
        assign entry_ok[bank][entry] = (table_data[bank][entry] <= WeightOne) &&
            (table_data[bank][entry] >= table_data[bank][entry-1]);
      end
    end

    // validity, one cycle behind the table
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid[bank] <= 1'b1;
      end else begin
        valid[bank] <= &entry_ok[bank];
      end
    end

    // in use from an event's cycle 0 to its last table read; a later start on
    // the same bank always ends later, so one count a bank is enough
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        life[bank] <= '0;
      end else if (event_start && (event_bank == bank[0])) begin
        life[bank] <= LifeStart;
      end else if (life[bank] != '0) begin
        life[bank] <= life[bank] - 1'b1;
      end
    end

    assign in_flight[bank] = (life[bank] != '0) || (event_start && (event_bank == bank[0]));
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !in_flight[write_bank]);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));
`endif

endmodule
