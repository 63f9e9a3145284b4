// Occupancy rules of the editor's flop FIFO, bound into bnl_editor_fifo for simulation.
module bnl_editor_fifo_checker #(
    parameter int Depth  = 2,
    parameter int CountW = 2
) (
    input logic              clk,
    input logic              rst,
    input logic              clear,
    input logic              in_valid,
    input logic              in_ready,
    input logic              out_valid,
    input logic              out_ready,
    input logic [CountW-1:0] count
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  a_count_range :
  assert property (@(posedge clk) disable iff (rst || !checks_on) int'(count) <= Depth)
  else $error("FIFO holds %0d entries, depth %0d", count, Depth);

  a_valid_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on) out_valid == (count != '0))
  else $error("FIFO output valid disagrees with its count");

  a_full_refuses :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      int'(count) == Depth |-> !in_ready)
  else $error("full FIFO shows ready");

  a_count_step :
  assert property (@(posedge clk) disable iff (rst || !checks_on || clear) ##1 !$past(
      clear
  ) |-> count == $past(
      count
  ) + CountW'($past(
      in_valid && in_ready
  )) - CountW'($past(
      out_valid && out_ready
  )))
  else $error("FIFO count moved by other than its pushes and pops");

endmodule
