// Core-side handshake assertions of an XGMII port.
module bnl_port_checker
  import bnl_pkg::*;
(
    input logic     clk_core,
    input logic     rst_core,
    input logic     port_ready,
    input logic     rx_valid,
    input logic     rx_ready,
    input rx_word_t rx_word,
    input logic     tx_valid,
    input logic     tx_ready,
    input logic     handed,
    input logic     recorded,
    input logic     owed_empty,
    input logic     owed_full
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk_core),
      .rst      (rst_core),
      .checks_on(checks_on)
  );

  a_rx_hold :
  assert property (@(posedge clk_core) disable iff (rst_core || !checks_on || !port_ready)
      rx_valid && !rx_ready |=> !port_ready || rx_valid && $stable(
      rx_word
  ));

  a_rx_only_ready :
  assert property (@(posedge clk_core) disable iff (rst_core || !checks_on)
      rx_valid |-> port_ready);

  a_tx_only_ready :
  assert property (@(posedge clk_core) disable iff (rst_core || !checks_on)
      tx_ready |-> port_ready);

  // Registers take the reset at its first edge, so the rule holds from the second cycle of
  // each reset. A sequence marks that cycle, because $past at the first edge returns the
  // sampling register's initial value, which a random start may set.
  a_nothing_in_reset :
  assert property (@(posedge clk_core) disable iff (!checks_on)
      rst_core ##1 rst_core |-> !rx_valid && !tx_ready);

  // FRAMES OWED A RECORD
  a_record_owed :
  assert property (@(posedge clk_core) disable iff (rst_core || !checks_on)
      recorded |-> !owed_empty || handed)
  else $error("transmit record of a frame the core did not hand over");

  a_owed_room :
  assert property (@(posedge clk_core) disable iff (rst_core || !checks_on)
      handed |-> !owed_full || recorded)
  else $error("count of frames owed a record is full");

  c_frames_lost :
  cover property (@(posedge clk_core) disable iff (!checks_on) !owed_empty && !port_ready);

  c_tx_taken_first_cycle :
  cover property (@(posedge clk_core) disable iff (!checks_on)
      !port_ready ##1 port_ready && tx_valid && tx_ready);

endmodule
