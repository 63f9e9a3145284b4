// Single-port RAM built from the ASAP7 fakeram macros, tiled in width and depth.
module bnl_ram_sp_macro #(
    parameter  int Width = 32,
    parameter  int Depth = 256,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // MACRO CHOICE
  localparam int MacroKind = (Width * Depth <= 4096) ? 0 :
                             (Depth <= 64) ? 1 :
                             (Depth <= 128) ? 2 :
                             (Depth <= 256 && Width >= 128) ? 3 :
                             (Depth <= 256) ? 4 : 5;
  localparam int TileW = (MacroKind == 1) ? 256 : (MacroKind == 2) ? 64 :
                         (MacroKind == 3) ? 256 : (MacroKind == 4) ? 32 : 39;
  localparam int TileD = (MacroKind == 1) ? 64 : (MacroKind == 2) ? 128 :
                         (MacroKind == 3 || MacroKind == 4) ? 256 : 2048;
  localparam int TileAddrW = $clog2(TileD);
  localparam int Columns = (Width + TileW - 1) / TileW;
  localparam int Rows = (Depth + TileD - 1) / TileD;
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int RowSlots = 1 << RowW;

  if (MacroKind == 0) begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= (32'(addr) < Depth) ? memory[addr] : '0;
        end
      end
    end
  end else begin : g_tiles
    logic [Columns*TileW-1:0] wide_wdata;
    logic [RowSlots-1:0][Columns*TileW-1:0] row_rdata;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row;
    logic [TileAddrW-1:0] tile_addr;

    assign wide_wdata = (Columns * TileW)'(wdata);
    assign tile_addr = TileAddrW'(addr);
    assign row = (Rows > 1) ? RowW'(addr >> TileAddrW) : '0;

    // The row of a read is kept to steer the macro outputs a cycle later.
    always_ff @(posedge clk) begin
      if (en && !we) read_row <= row;
    end

    assign rdata = Width'(row_rdata[read_row]);

    // Row numbers past the last row read zero, so the read index never passes
    // the end of row_rdata.
    for (genvar r = Rows; r < RowSlots; r++) begin : g_no_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_enable;
      assign row_enable = en && (row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileW-1:0] tile_rdata;
        assign row_rdata[r][c*TileW+:TileW] = tile_rdata;

        if (MacroKind == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .rd_out (tile_rdata),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (wide_wdata[c*TileW+:TileW]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else if (MacroKind == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (tile_rdata),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (wide_wdata[c*TileW+:TileW]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else if (MacroKind == 3) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (tile_rdata),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (wide_wdata[c*TileW+:TileW]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else if (MacroKind == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out (tile_rdata),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (wide_wdata[c*TileW+:TileW]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out (tile_rdata),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (wide_wdata[c*TileW+:TileW]),
              .clk    (clk),
              .ce_in  (row_enable)
          );
        end
      end
    end
  end

endmodule
