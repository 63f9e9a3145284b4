// Behavioural single-port RAM shared by the models of the fakeram macros.
module bnl_macro_sp_model #(
    parameter  int Width = 64,
    parameter  int Depth = 128,
    localparam int AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] memory[Depth];

  // Read data is held through a write, as in the RTL model.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end

endmodule
