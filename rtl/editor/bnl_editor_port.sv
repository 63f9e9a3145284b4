// One egress editor context: input buffer, plan, sequencer, PTP update and output.
module bnl_editor_port
  import bnl_pkg::*;
  import bnl_editor_pkg::*;
#(
    parameter int PortIndex = 0
) (
    input logic clk,
    input logic rst,
    input logic link_up,
    input box_mode_e box_mode,
    input logic [15:0] tx_latency_ns,
    input logic [PortCycleW-1:0] ref_cycle,
    input ts_t ref_time,

    // FROM THE READER
    input  logic               rd_valid,
    output logic               rd_ready,
    input  logic  [ DataW-1:0] rd_data,
    input  logic  [BytesW-1:0] rd_bytes,
    input  logic               rd_first,
    input  logic               rd_last,
    input  logic               rd_error,
    /* verilator lint_off UNUSEDSIGNAL */  // the cell list and class are the reader's
    input  desc_t              rd_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // TO THE PORT
    output logic     tx_valid,
    input  logic     tx_ready,
    output tx_word_t tx_word,

    // FRAMES GIVEN UP
    output logic given_up
);

  localparam int InWordW = $bits(in_word_t);
  localparam int TxWordW = $bits(tx_word_t);
  localparam int HeldW = 4;  // frame ends in the context, fewer than its words
  localparam int GivenUpW = HeldW + 1;

  // LINK STATE
  // The link is registered before it fans out to every stage. The reader
  // stops on its own when the link drops, so the cycle of delay loses nothing.
  logic usable;
  logic flush;

  always_ff @(posedge clk) begin
    if (rst) begin
      usable <= 1'b0;
    end else begin
      usable <= link_up;
    end
  end

  assign flush = !usable;

  // MODE
  // The mode changes only while the XGMII ports are disabled, so one register
  // stage in front of the fan-out is harmless.
  box_mode_e mode;

  always_ff @(posedge clk) begin
    if (rst) begin
      mode <= MODE_PRP;
    end else begin
      mode <= box_mode;
    end
  end

  // INPUT BUFFER
  // While the port is down every word is taken and dropped, so the reader
  // never stalls on a dead port.
  in_word_t arriving;
  logic     buffer_ready;
  logic     buffered_valid;
  logic     buffered_ready;
  in_word_t buffered;

  assign arriving = '{
          data: rd_data,
          bytes: rd_bytes,
          first: rd_first,
          last: rd_last,
          error: rd_error,
          length: rd_desc.length,
          src: rd_desc.src,
          seq: rd_desc.seq,
          ingress_time: rd_desc.ingress_time,
          vlan_tags: rd_desc.vlan_tags,
          trailer_valid: rd_desc.trailer_valid,
          ptp_event: rd_desc.ptp_event,
          corr_offset: rd_desc.corr_offset,
          hsr_tagged: rd_desc.hsr_tagged,
          net_id: rd_desc.net_id,
          lan_bit: rd_desc.lan_bit,
          box_mode: mode
      };
  assign rd_ready = !rst && (flush || buffer_ready);

  bnl_editor_fifo #(
      .Width(InWordW),
      .Depth(2)
  ) u_input (
      .clk      (clk),
      .rst      (rst),
      .clear    (flush),
      .in_valid (rd_valid && !flush),
      .in_ready (buffer_ready),
      .in_data  (arriving),
      .out_valid(buffered_valid),
      .out_ready(buffered_ready),
      .out_data (buffered)
  );

  // PLAN
  logic          planned_valid;
  logic          planned_ready;
  planned_word_t planned;

  bnl_editor_setup #(
      .PortIndex(PortIndex)
  ) u_setup (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .tx_latency_ns(tx_latency_ns),
      .ref_cycle    (ref_cycle),
      .ref_time     (ref_time),
      .in_valid     (buffered_valid),
      .in_ready     (buffered_ready),
      .in_word      (buffered),
      .out_valid    (planned_valid),
      .out_ready    (planned_ready),
      .out_word     (planned)
  );

  // TAG SHIFT
  logic          shifted_valid;
  logic          shifted_ready;
  planned_word_t shifted;

  bnl_editor_shift u_shift (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (planned_valid),
      .in_ready (planned_ready),
      .in_word  (planned),
      .out_valid(shifted_valid),
      .out_ready(shifted_ready),
      .out_word (shifted)
  );

  // SEQUENCER
  logic          edited_valid;
  logic          edited_ready;
  indexed_word_t edited;
  plan_t         plan;

  bnl_editor_seq u_seq (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (shifted_valid),
      .in_ready (shifted_ready),
      .in_word  (shifted),
      .out_valid(edited_valid),
      .out_ready(edited_ready),
      .out_word (edited),
      .plan     (plan)
  );

  // PTP UPDATE
  logic     stamped_valid;
  logic     stamped_ready;
  tx_word_t stamped;

  bnl_editor_ptp u_ptp (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (edited_valid),
      .in_ready (edited_ready),
      .in_word  (edited),
      .in_plan  (plan),
      .out_valid(stamped_valid),
      .out_ready(stamped_ready),
      .out_word (stamped)
  );

  // OUTPUT BUFFER
  logic     queued_valid;
  logic     queued_ready;
  tx_word_t queued;

  bnl_editor_fifo #(
      .Width(TxWordW),
      .Depth(2)
  ) u_output (
      .clk      (clk),
      .rst      (rst),
      .clear    (flush),
      .in_valid (stamped_valid),
      .in_ready (stamped_ready),
      .in_data  (stamped),
      .out_valid(queued_valid),
      .out_ready(queued_ready),
      .out_data (queued)
  );

  // OPEN FRAME AND LINK LOSS
  // A frame cut by a link loss is closed by one error word while the link
  // stays down. If the link returns first, the port was reset and has
  // dropped the frame itself, so the closing word is withdrawn.
  logic                 open;
  logic                 closing;
  logic                 close_counted;
  logic                 withdrawn;
  tx_word_t             close_word;
  logic     [HeldW-1:0] frames_held;

  always_comb begin
    close_word = '0;
    close_word.bytes = BytesW'(1);
    close_word.last = 1'b1;
    close_word.error = 1'b1;
    close_word.counted = close_counted;
    close_word.src = port_e'(PortIndex);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b0;
      closing <= 1'b0;
      close_counted <= 1'b0;
    end else begin
      if (tx_valid && tx_ready) open <= !tx_word.last;
      if (closing) begin
        if (tx_ready || usable) closing <= 1'b0;
      end else if (flush && open) begin
        closing <= 1'b1;
        close_counted <= frames_held == '0;
        open <= 1'b0;
      end
    end
  end

  assign withdrawn = closing && usable;
  assign tx_valid = !rst && (closing ? flush : (queued_valid && !flush));
  assign tx_word = closing ? close_word : queued;
  assign queued_ready = tx_ready && !closing && !flush;

  // FRAMES HELD
  // The reader counts a frame as sent once its last word is taken with the link good, so
  // a frame whose last word is inside the context when the link drops is counted here. A
  // word with the error flag ends its frame here, as in the sequencer.
  // The open frame goes on with its closing word, which tells the port whether it was
  // counted, and is counted here only if that word is withdrawn.
  logic                last_in;
  logic                last_out;
  logic [GivenUpW-1:0] flushed;
  logic [GivenUpW-1:0] given_up_pending;

  assign last_in  = rd_valid && rd_ready && (rd_last || rd_error) && link_up && !flush;
  assign last_out = tx_valid && tx_ready && tx_word.last && !closing;

  always_comb begin
    flushed = '0;
    if (flush) begin
      flushed = GivenUpW'(frames_held) - GivenUpW'(open && frames_held != '0);
    end
    if (withdrawn && !close_counted) begin
      flushed = flushed + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      frames_held <= '0;
    end else begin
      frames_held <= frames_held + HeldW'(last_in) - HeldW'(last_out);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      given_up_pending <= '0;
    end else begin
      given_up_pending <= given_up_pending + flushed - GivenUpW'(given_up_pending != '0);
    end
  end

  assign given_up = given_up_pending != '0;

endmodule
