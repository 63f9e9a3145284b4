// Handshake and bookkeeping assertions of the supervision engine.
module bnl_sup_checker
  import bnl_pkg::*;
#(
    parameter int ClaimW = 3,
    parameter int FifoDepth = 4
) (
    input logic clk,
    input logic rst,

    // ROUNDS
    input box_mode_e  box_mode,
    input logic       round_start,
    input logic       round_busy,
    input port_mask_t link_up,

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

  // FRAME KINDS
  localparam port_mask_t MaskInterlink = port_mask_t'(1) << PORT_INTERLINK;

  box_mode_e             round_mode;
  port_mask_t            frame_mask;
  logic       [     1:0] interlink_frames;
  logic                  seq_seen;
  logic       [SeqW-1:0] last_seq;
  logic                  word_taken;
  logic                  round_busy_q;
  logic                  round_end;
  logic                  mask_allowed;
  logic       [     1:0] round_interlink_frames;
  logic       [     7:0] tlv1_type;
  logic       [     7:0] expected_tlv1_type;
  logic       [SeqW-1:0] word_seq;
  logic                  ring_up;
  logic                  port2_round;  // started with both ring links down

  assign word_taken = out_valid && out_ready;
  assign round_end  = round_busy_q && !round_busy;
  assign tlv1_type  = out_word.data[23:16];
  assign word_seq   = {out_word.data[7:0], out_word.data[15:8]};
  assign ring_up    = link_up[PORT_LAN_A] || link_up[PORT_LAN_B];

  always_comb begin
    mask_allowed = out_word.dest_mask == MaskLans;
    if (mode_is_coupling(round_mode) && out_word.dest_mask == MaskInterlink) mask_allowed = 1'b1;
    round_interlink_frames = mode_is_coupling(round_mode) ? 2'd1 : 2'd0;
    if (mode_is_hsr(round_mode) && frame_mask == MaskLans) begin
      expected_tlv1_type = SupTlvHsr;
    end else begin
      expected_tlv1_type = SupTlvPrpDuplicateDiscard;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      round_mode <= MODE_PRP;
      round_busy_q <= 1'b0;
      port2_round <= 1'b0;
      frame_mask <= MaskLans;
      interlink_frames <= '0;
      seq_seen <= 1'b0;
      last_seq <= '0;
    end else begin
      round_busy_q <= round_busy;

      if (round_start) begin
        round_mode <= box_mode;
        port2_round <= !ring_up;
        interlink_frames <= '0;
      end else if (word_taken && out_word.first && out_word.dest_mask == MaskInterlink) begin
        interlink_frames <= interlink_frames + 2'd1;
      end

      if (word_taken && out_word.first) frame_mask <= out_word.dest_mask;

      if (word_taken && word_count == 3'd2) begin
        seq_seen <= 1'b1;
        last_seq <= word_seq;
      end
    end
  end

  a_mask_of_mode :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      out_valid && out_word.first |-> mask_allowed);

  a_tlv1_of_mode :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      out_valid && word_count == 3'd2 |-> tlv1_type == expected_tlv1_type);

  a_one_seq_per_frame :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      out_valid && word_count == 3'd2 && seq_seen |-> word_seq == last_seq + SeqW'(1));

  a_round_needs_link :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      round_start |-> ring_up || (mode_is_coupling(
      box_mode
  ) && link_up[PORT_INTERLINK]));

  a_port2_round_interlink_only :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      out_valid && out_word.first && port2_round |-> out_word.dest_mask == MaskInterlink);

  a_port2_round_no_reads :
  assert property (@(posedge clk) disable iff (rst || !checks_on) port2_round |-> !req_valid);

  a_interlink_at_most_once :
  assert property (@(posedge clk) disable iff (rst || !checks_on) interlink_frames <= 2'd1);

  a_interlink_once_per_round :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      round_end |-> interlink_frames == round_interlink_frames);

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
