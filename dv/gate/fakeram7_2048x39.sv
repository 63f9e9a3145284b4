// Behavioural model of the fakeram7_2048x39 macro for netlist simulation.
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [38:0] memory[2048];

  // Read data is held through a write, as in the RTL model.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end

endmodule
