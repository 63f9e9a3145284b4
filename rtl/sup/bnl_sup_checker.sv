// Handshake and bookkeeping assertions of the supervision engine.
module bnl_sup_checker
  import bnl_pkg::*;
#(
    parameter int ClaimW = 3,
    parameter int FifoDepth = 4
) (
    input logic clk,
    input logic rst,

    // FRAME WORDS
    input logic     out_valid,
    input logic     out_ready,
    input rx_word_t out_word,

    // TABLE READS
    input logic       req_valid,
    input logic       req_ready,
    input table_req_t req,

    // WALK BOOKKEEPING
    input logic [ClaimW-1:0] claimed,
    input logic              fifo_push,
    input logic              fifo_pop,
    input logic              fifo_empty,
    input logic              fifo_full,

    // SILENCE
    input logic [NumLans-1:0] silent,
    input logic [NumLans-1:0] went_silent,
    input logic [NumLans-1:0] restored
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  a_out_hold :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      out_valid && !out_ready |=> out_valid && $stable(
      out_word
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_req_proxy_read :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      req_valid |-> req.tbl == TABLE_PROXY && req.op == TABLE_OP_READ
      && req.index < TableIndexW'(ProxyEntries));

  a_claims_bounded :
  assert property (@(posedge clk) disable iff (rst || !checks_on) claimed <= ClaimW'(FifoDepth));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst || !checks_on) fifo_pop |-> !fifo_empty);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst || !checks_on) fifo_push |-> !fifo_full);

  a_fifo_push_claimed :
  assert property (@(posedge clk) disable iff (rst || !checks_on) fifo_push |-> claimed != '0);

  // A frame is eight words, the last one holding four bytes.
  logic [2:0] word_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      word_count <= '0;
    end else if (out_valid && out_ready) begin
      word_count <= out_word.last ? '0 : word_count + 3'd1;
    end
  end

  a_frame_shape :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      out_valid |-> (out_word.first == (word_count == 3'd0))
      && (out_word.last == (word_count == 3'd7))
      && (out_word.bytes == (out_word.last ? BytesW'(4) : BytesW'(8))));

  for (genvar l = 0; l < NumLans; l++) begin : g_lan
    a_silent_edge :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        went_silent[l] |-> silent[l] && !$past(
        silent[l]
    ));

    a_restored_edge :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        restored[l] |-> !silent[l] && $past(
        silent[l]
    ));
  end

endmodule
