// Handshake and order assertions of an ingress input slot.
module bnl_ingress_slot_checker
  import bnl_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input logic     flush,
    input logic     in_valid,
    input rx_word_t in_word,
    input logic     in_ready,
    input logic     out_valid,
    input rx_word_t out_word,
    input logic     out_ready
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // EXPECTED CONTENTS
  // The words taken from the source and not yet passed on, oldest first
  localparam int Depth = 2;

  rx_word_t       held       [Depth];
  logic     [1:0] held_count;
  logic           push;
  logic           pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      held_count <= '0;
    end else begin
      if (pop) held[0] <= held[1];
      if (push) held[int'(held_count)-int'(pop)] <= in_word;
      held_count <= held_count + 2'(push) - 2'(pop);
    end
  end

  // SOURCE SIDE
  // The antecedents test rst as sampled, because disable iff sees the value
  // after the clock edge.
  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) rst |-> !in_ready);

  // A port source may drop its word only together with its link, which flushes the slot.
  a_source_hold :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !rst && in_valid && !in_ready |=> flush || (in_valid && $stable(
      in_word
  )));

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !rst |-> in_ready == (held_count != 2'(Depth)));

  // A slot with room that passes a word on keeps its room, so one word per
  // cycle can flow through it.
  a_full_rate :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !rst && in_ready && pop |=> rst || in_ready);

  // ARBITER SIDE
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !rst |-> out_valid == (held_count != '0));

  a_head_order :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !rst && out_valid |-> out_word == held[0]);

  a_head_hold :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !rst && out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_word
  ));

endmodule
