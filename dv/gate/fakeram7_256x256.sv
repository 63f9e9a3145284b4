// Behavioural model of the fakeram7_256x256 macro for netlist simulation.
module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [255:0] memory[256];

  // Read data is held through a write, as in the RTL model.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end

endmodule
