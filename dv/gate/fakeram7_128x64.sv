// Behavioural model of the fakeram7_128x64 macro for netlist simulation.
module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [63:0] memory[128];

  // Read data is held through a write, as in the RTL model.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end

endmodule
