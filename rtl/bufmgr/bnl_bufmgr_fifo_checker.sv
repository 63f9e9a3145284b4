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

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst || !checks_on || clear) push && full |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst || !checks_on || clear) pop |-> !empty);

  a_pointers :
  assert property (@(posedge clk) disable iff (rst || !checks_on || clear)
      int'(count) <= Depth && int'(write_ptr) == (int'(read_ptr) + int'(count)) % Depth);

endmodule
