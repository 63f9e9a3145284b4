// One-read one-write RAM built from the ASAP7 fakeregfile macros, tiled in width and depth.
module bnl_ram_1r1w_macro #(
    parameter  int Width = 32,
    parameter  int Depth = 256,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data
);

  localparam int TileW = 64;
  localparam int TileD = 128;
  localparam int TileAddrW = $clog2(TileD);
  localparam int Columns = (Width + TileW - 1) / TileW;
  localparam int Rows = (Depth + TileD - 1) / TileD;
  localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int RowSlots = 1 << RowW;

  if (Width * Depth <= 4096) begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) memory[wr_addr] <= wr_data;
      if (rd_en) rd_data <= (32'(rd_addr) < Depth) ? memory[rd_addr] : '0;
    end
  end else begin : g_tiles
    logic [Columns*TileW-1:0] wide_wdata;
    logic [RowSlots-1:0][Columns*TileW-1:0] row_rdata;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row_q;

    assign wide_wdata = (Columns * TileW)'(wr_data);
    assign read_row   = (Rows > 1) ? RowW'(rd_addr >> TileAddrW) : '0;
    assign write_row  = (Rows > 1) ? RowW'(wr_addr >> TileAddrW) : '0;

    always_ff @(posedge clk) begin
      if (rd_en) read_row_q <= read_row;
    end

    assign rd_data = Width'(row_rdata[read_row_q]);

    // Row numbers past the last row read zero, so the read index never passes
    // the end of row_rdata.
    for (genvar r = Rows; r < RowSlots; r++) begin : g_no_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(row_rdata[r][c*TileW+:TileW]),
            .ren_in   (rd_en && (read_row == RowW'(r))),
            .raddr_in (TileAddrW'(rd_addr)),
            .wen_in   (wr_en && (write_row == RowW'(r))),
            .waddr_in (TileAddrW'(wr_addr)),
            .wdata_in (wide_wdata[c*TileW+:TileW]),
            .wmask_in ({TileW{1'b1}})
        );
      end
    end
  end

endmodule
