// Turns the checks of a bound checker on once its reset has been seen high.
module bnl_reset_seen (
    input  logic clk,
    input  logic rst,
    output logic checks_on
);

  // A random start can leave any value in the registers, and a unit that takes
  // a registered copy of the reset sees that copy low at the first edges, so
  // nothing is checked before the reset has been high at a clock edge. The
  // flag has an initial value and no reset, which is why it is set in a plain
  // always block.
  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (rst) checks_on <= 1'b1;
  end

  // A run that never resets the unit has checked nothing, which must not pass.
  final begin
    if (!checks_on) $error("%m: no reset seen, so none of its checks ran");
  end

endmodule
