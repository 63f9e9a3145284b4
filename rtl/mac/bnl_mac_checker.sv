// Statistics merge assertion of the MAC: no record is overwritten.
module bnl_mac_checker (
    input logic clk,
    input logic rst,
    input logic rx_stat_valid,
    input logic tx_stat_valid,
    input logic tx_stat_held
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  a_no_lost_record :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_stat_valid |-> !(tx_stat_held && rx_stat_valid));

endmodule
