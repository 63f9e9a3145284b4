// Single-port RAM wrapper with a one-cycle registered read.
module bnl_ram_sp #(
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

`ifdef BNL_MACRO_RAMS
  bnl_ram_sp_macro #(
      .Width(Width),
      .Depth(Depth)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  // BEHAVIOURAL MODEL
  // An address past the last entry reads zero, so simulation and the netlist
  // agree where Depth is no power of two.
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
`endif

endmodule
