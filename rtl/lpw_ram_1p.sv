module lpw_ram_1p #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 80
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned MacroDepth = 512;
  localparam int unsigned MacroAddrWidth = 9;
  localparam int unsigned MacroWidth = 8;
  localparam int unsigned DepthTiles = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned WidthTiles = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TileWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
  localparam int unsigned PaddedWidth = WidthTiles * MacroWidth;

  if (DEPTH * WIDTH <= FlopLimit) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [TileWidth-1:0] tile;
    logic [TileWidth-1:0] read_tile;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [DepthTiles-1:0][PaddedWidth-1:0] tile_rdata;

    // split address into macro row and depth tile
    if (AddrWidth > MacroAddrWidth) begin : g_tiled
      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign tile = TileWidth'(addr[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single
      assign macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, addr};
      assign tile = '0;
    end

    if (PaddedWidth > WIDTH) begin : g_pad
      assign padded_wdata = {{(PaddedWidth - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign padded_wdata = wdata;
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        fakeram_512x8 u_macro (
            .clk(clk),
            .ce_in(en && (tile == TileWidth'(d))),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(padded_wdata[w*MacroWidth+:MacroWidth]),
            .rd_out(tile_rdata[d][w*MacroWidth+:MacroWidth])
        );
      end
    end

    // select the tile of the last read, held like the macro outputs
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_tile <= tile;
      end
    end

    assign rdata = tile_rdata[read_tile][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));
  assert property (@(posedge clk) en |-> addr < AddrWidth'(DEPTH - 1) || addr == AddrWidth'(DEPTH - 1));
`endif

endmodule
