// Overflow and underflow checks of the buffer manager's small FIFOs.
module bnl_bufmgr_fifo_checker #(
    parameter  int Depth  = 4,
    localparam int PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst,
    input logic              clear,
    input logic              push,
    input logic              pop,
    input logic              empty,
    input logic              full,
    input logic [  PtrW-1:0] read_ptr,
    input logic [  PtrW-1:0] write_ptr,
    input logic [CountW-1:0] count
);

  // The FIFOs take a registered copy of the reset, which holds any value before
  // the first clock edge, so the checks start once that copy has been seen high.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst || clear || !reset_seen) push && full |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst || clear || !reset_seen) pop |-> !empty);

  a_pointers :
  assert property (@(posedge clk) disable iff (rst || clear || !reset_seen)
      int'(count) <= Depth && int'(write_ptr) == (int'(read_ptr) + int'(count)) % Depth);

endmodule
