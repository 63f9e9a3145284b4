// Ingress FIFO write assertions of the MAC receiver: reserve entry and frame structure.
module bnl_mac_rx_checker
  import bnl_pkg::*;
#(
    parameter int SpaceW = 5
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  fifo_valid,
    input rx_word_t              fifo_word,
    input logic     [SpaceW-1:0] fifo_space,
    input logic                  fifo_active
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // FIFO WRITES
  a_write_fits :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      fifo_valid && fifo_active |-> fifo_space != '0);

  a_reserve_kept :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      fifo_valid && fifo_active && !fifo_word.last |-> fifo_space >= SpaceW'(2));

  a_error_on_last :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      fifo_valid && fifo_word.error |-> fifo_word.last);

  a_full_middle_words :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      fifo_valid && !fifo_word.last |-> fifo_word.bytes == BytesW'(DataBytes));

  a_byte_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      fifo_valid |-> fifo_word.bytes != '0 && fifo_word.bytes <= BytesW'(DataBytes));

  // FRAME STRUCTURE
  // Every frame written starts with its first word and ends with a last word, also when it
  // is cut by overflow. A cleared FIFO forgets the frame it held.
  logic in_frame;

  always_ff @(posedge clk) begin
    if (rst || !fifo_active) begin
      in_frame <= 1'b0;
    end else if (fifo_valid) begin
      in_frame <= !fifo_word.last;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (rst || !checks_on || !fifo_active)
      fifo_valid |-> fifo_word.first == !in_frame);

  a_good_frame_length :
  assert property (@(posedge clk) disable iff (rst || !checks_on || !fifo_active)
      fifo_valid && fifo_word.first |-> !fifo_word.last);

  c_overflow_marker :
  cover property (@(posedge clk) disable iff (rst || !checks_on)
      fifo_valid && fifo_word.error && fifo_space == SpaceW'(1));

endmodule
