// One-read one-write RAM wrapper with a one-cycle registered read.
module bnl_ram_1r1w #(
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

`ifdef BNL_MACRO_RAMS
  bnl_ram_1r1w_macro #(
      .Width(Width),
      .Depth(Depth)
  ) u_macro (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );
`else
  // BEHAVIOURAL MODEL
  // An address past the last entry reads zero, so simulation and the netlist
  // agree where Depth is no power of two.
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (wr_en) memory[wr_addr] <= wr_data;
    if (rd_en) begin
      rd_data <= (32'(rd_addr) < Depth) ? memory[rd_addr] : '0;
    end
  end
`endif

endmodule
