// Two-word input slot between one ingress source and the arbiter.
module bnl_ingress_slot
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic flush, // drops the held words and the word taken in this cycle

    // SOURCE
    input  logic     in_valid,
    input  rx_word_t in_word,
    output logic     in_ready,

    // ARBITER
    output logic     out_valid,
    output rx_word_t out_word,
    input  logic     out_ready
);

  localparam int Depth = 2;
  localparam int CountW = $clog2(Depth + 1);

  logic [CountW-1:0] count;
  logic              empty;

  // The ready towards the source is taken from the count flops and the reset
  // alone, so that no path runs from an input of the unit to it. The second
  // entry lets a word enter in every cycle in which the arbiter takes one.
  assign in_ready  = !rst && (count != CountW'(Depth));
  assign out_valid = !empty;

  bnl_bufmgr_fifo #(
      .Width($bits(rx_word_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (flush),
      .push     (in_valid && in_ready),
      .push_data(in_word),
      .pop      (out_valid && out_ready),
      .head     (out_word),
      .empty    (empty),
      .count    (count),
      /* verilator lint_off PINCONNECTEMPTY */  // only the head is read
      .entries  (),
      .occupied ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
