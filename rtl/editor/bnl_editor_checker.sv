// Output rules of one egress editor context, bound into bnl_editor_port for simulation.
module bnl_editor_checker
  import bnl_pkg::*;
#(
    parameter int PortIndex = 0
) (
    input logic      clk,
    input logic      rst,
    input logic      link_up,
    input box_mode_e box_mode,
    input logic      rd_valid,
    input logic      rd_ready,
    input logic      tx_valid,
    input logic      tx_ready,
    input tx_word_t  tx_word,
    input logic      last_in,
    input logic      held_full
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // SHORTEST FRAME
  // A port that appends a trailer sends at least 66 bytes, the others 60. The
  // rule follows the mode in which the frame started on the port.
  function automatic int min_bytes_of(input box_mode_e mode);
    logic appends;
    if (mode_is_hsr(mode)) begin
      appends = mode_is_coupling(mode) && PortIndex == int'(PORT_INTERLINK);
    end else begin
      appends = PortIndex < NumLans;
    end
    return appends ? MinStoredBytes + TrailerBytes : MinStoredBytes;
  endfunction

  box_mode_e frame_mode;
  int min_out_bytes;

  logic tx_fire;

  assign tx_fire = tx_valid && tx_ready;

  // SHADOW OF THE FRAME ON THE PORT
  logic in_frame;
  int   frame_bytes;
  logic link_was_up;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      frame_bytes <= 0;
      frame_mode <= MODE_PRP;
    end else if (tx_fire) begin
      in_frame <= !tx_word.last;
      if (tx_word.first) frame_mode <= box_mode;
      frame_bytes <= tx_word.first ? int'(tx_word.bytes) : frame_bytes + int'(tx_word.bytes);
    end else if (link_up && !link_was_up) begin
      // A closing word still waiting when the link returns is withdrawn,
      // because the port was reset and has dropped the frame itself.
      in_frame <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_was_up <= 1'b0;
    end else begin
      link_was_up <= link_up;
    end
  end

  // READER SIDE
  a_rd_drained_when_down :
  assert property (@(posedge clk) disable iff (rst || !checks_on) !link_up && !rst |-> rd_ready)
  else $error("port %0d: reader held while the link is down", PortIndex);

  a_rd_held :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      rd_valid && !rd_ready |=> rd_valid)
  else $error("port %0d: reader withdrew a word before it was taken", PortIndex);

  // PORT SIDE
  a_tx_stable :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_valid && !tx_ready |=> (tx_valid && $stable(
      tx_word
  )) || $changed(
      link_up
  ))
  else $error("port %0d: word changed before it was taken", PortIndex);

  a_tx_known :
  assert property (@(posedge clk) disable iff (rst || !checks_on) tx_valid |-> !$isunknown(tx_word))
  else $error("port %0d: unknown output word", PortIndex);

  a_first_outside :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_fire && tx_word.first |-> !in_frame)
  else $error("port %0d: frame started inside a frame", PortIndex);

  a_rest_inside :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_fire && !tx_word.first |-> in_frame)
  else $error("port %0d: word outside a frame", PortIndex);

  a_byte_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_valid |-> tx_word.bytes >= BytesW'(1) && tx_word.bytes <= BytesW'(DataBytes)
      && (tx_word.last || tx_word.bytes == BytesW'(DataBytes)))
  else $error("port %0d: byte count %0d", PortIndex, tx_word.bytes);

  a_error_last :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_valid && tx_word.error |-> tx_word.last)
  else $error("port %0d: error flag before the last word", PortIndex);

  a_ptp_first :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_valid && tx_word.ptp_update |-> tx_word.first && PortIndex < NumXgmii)
  else $error("port %0d: PTP update flag misplaced", PortIndex);

  assign min_out_bytes = min_bytes_of((tx_fire && tx_word.first) ? box_mode : frame_mode);

  // The mode commit waits for the box to drain, so the mode never changes
  // under a frame on a usable port.
  a_mode_steady :
  assert property (@(posedge clk) disable iff (rst || !checks_on) link_up && $past(
      link_up
  ) && in_frame |-> $stable(
      box_mode
  ))
  else $error("port %0d: box mode changed inside a frame", PortIndex);

  a_min_length :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      tx_fire && tx_word.last && !tx_word.error |->
      (tx_word.first ? int'(tx_word.bytes) : frame_bytes + int'(tx_word.bytes)) >= min_out_bytes)
  else $error("port %0d: frame shorter than %0d bytes", PortIndex, min_out_bytes);

  a_held_room :
  assert property (@(posedge clk) disable iff (rst || !checks_on) last_in |-> !held_full)
  else $error("port %0d: count of frame ends held is full", PortIndex);

endmodule
