// Admission bounds of the XGMII ports, seen from the pins and the core interfaces.
module bnl_top_checker
  import bnl_pkg::*;
(
    input logic                                        clk_core,
    input logic                                        rst_core,
    input logic          [NumXgmii-1:0]                port_clk,
    input logic          [NumXgmii-1:0]                port_rst,
    input logic          [NumXgmii-1:0][    DataW-1:0] rxd,
    input logic          [NumXgmii-1:0][XgmiiCtlW-1:0] rxc,
    input logic          [NumXgmii-1:0][    DataW-1:0] txd,
    input logic          [NumXgmii-1:0][XgmiiCtlW-1:0] txc,
    input logic          [NumXgmii-1:0]                usable,
    // READER TAKES A FRAME
    input logic          [NumXgmii-1:0]                deq_valid,
    input logic          [NumXgmii-1:0]                deq_ready,
    // LINE WRITER INPUT
    input logic                                        wr_valid,
    input port_e                                       wr_source,
    input logic          [  BytesW-1:0]                wr_bytes,
    input logic                                        wr_last,
    input logic                                        wr_drop,
    // ADMISSION QUERY
    input logic                                        admit_valid,
    input port_e                                       admit_source,
    // FRAMES THAT END BEFORE THE LINE WRITER OR AT IT
    input logic          [NumXgmii-1:0]                stat_valid,
    input logic          [NumXgmii-1:0]                stat_tx,
    input frame_status_e [NumXgmii-1:0]                stat_status,
    input logic          [NumXgmii-1:0]                no_buffer,
    // READER MET AN UNCORRECTABLE LINE OR A BAD DESCRIPTOR
    input logic          [NumXgmii-1:0]                uncorrectable
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk_core),
      .rst      (rst_core),
      .checks_on(checks_on)
  );

  localparam int AdmitPortCycles = 96;
  localparam int Ring = 256;
  localparam int PreambleBytes = 8;
  localparam logic [7:0] Start = 8'hFB;
  localparam logic [7:0] Terminate = 8'hFD;

  // EGRESS DEPTHS
  // Storage from the reader's handshake to the pins, as tabled in the
  // interface note. Words before the sequencer are stored words, and words
  // after it are the frame as sent on the port.
  localparam int ReaderLines = 2;  // reader output FIFO
  localparam int EditorInputWords = 6;  // input FIFO 2, setup stages 4
  localparam int EditorOutputWords = 27;  // sequencer 1, PTP 3, output FIFO 2, crossing 17, MAC 4

  // A stage of W words holds the last words of 1 + (W - 1) / k frames of at
  // least k words, as only its oldest frame can have left in part. While the
  // sequencer finishes a frame, every frame behind it in the editor's input
  // is whole there, hence W / k for that stage.
  function automatic int frames_past_queues_bound(input int port, input int smallest);
    int lines;
    int stored_words;
    int sent_words;
    int reader;
    int editor_input;
    int sent_side;
    lines = (smallest + LineBytes - 1) / LineBytes;
    stored_words = (smallest + DataBytes - 1) / DataBytes;
    sent_words = (port < NumLans ? MinStoredBytes + TrailerBytes : MinStoredBytes);
    sent_words = (sent_words + DataBytes - 1) / DataBytes;
    reader = 1 + 1 + 1 + (ReaderLines - 1) / lines;  // prefetched, being read, in its FIFO
    editor_input = 1 + EditorInputWords / stored_words;
    sent_side = 1 + (EditorOutputWords - 1) / sent_words;
    return reader + editor_input + sent_side + 1;  // and one in the MAC pipeline
  endfunction

  // SMALLEST FRAME STORED
  // The reader and the editor's input hold frames as stored, so the bound
  // follows the shortest frame written to the buffer so far.
  int unsigned source_stored[NumPorts];
  int unsigned smallest;

  always @(posedge clk_core) begin
    if (rst_core) begin
      foreach (source_stored[s]) source_stored[s] <= 0;
    end else if (wr_valid) begin
      if (wr_last) begin
        source_stored[wr_source] <= 0;
        if (!wr_drop && source_stored[wr_source] + int'(wr_bytes) < smallest) begin
          smallest <= source_stored[wr_source] + int'(wr_bytes);
        end
      end else begin
        source_stored[wr_source] <= source_stored[wr_source] + int'(wr_bytes);
      end
    end
  end

  initial begin
    foreach (source_stored[s]) source_stored[s] = 0;
    smallest = MaxStoredBytes;
  end

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    // PORT DOMAIN
    // Counts of port cycles, of frames ended at the receive pins and of
    // frames sent whole, each written only here.
    int unsigned cycle;
    int unsigned rx_ended;
    int unsigned tx_sent;
    int unsigned rx_end_cycle[Ring];
    int unsigned rx_end_bytes[Ring];
    int unsigned rx_bytes;
    logic rx_open;
    logic rx_start;
    logic rx_terminate;
    int unsigned rx_lanes;
    logic tx_terminate;

    always_comb begin
      rx_start = (rxc[p][0] && rxd[p][7:0] == Start) || (rxc[p][4] && rxd[p][39:32] == Start);
      rx_terminate = 1'b0;
      rx_lanes = 0;
      for (int lane = XgmiiCtlW - 1; lane >= 0; lane--) begin
        if (rxc[p][lane] && rxd[p][8*lane+:8] == Terminate) begin
          rx_terminate = 1'b1;
          rx_lanes = lane;
        end
      end
      tx_terminate = 1'b0;
      for (int lane = 0; lane < XgmiiCtlW; lane++) begin
        if (txc[p][lane] && txd[p][8*lane+:8] == Terminate) tx_terminate = 1'b1;
      end
    end

    // A terminate in lane 0 follows the last word by a cycle. A frame can end
    // in lanes 0 to 3 of the word whose lane 4 starts the next one. The byte
    // count runs from the start character and so holds the preamble.
    always @(posedge port_clk[p]) begin
      cycle <= cycle + 1;
      if (tx_terminate) tx_sent <= tx_sent + 1;
      if (rx_open && rx_terminate) begin
        rx_end_cycle[rx_ended%Ring] <= (rx_lanes == 0) ? cycle - 1 : cycle;
        rx_end_bytes[rx_ended%Ring] <= rx_bytes + rx_lanes - PreambleBytes - FcsBytes;
        rx_ended <= rx_ended + 1;
      end
      if (rx_start) begin
        rx_open  <= 1'b1;
        rx_bytes <= (rxc[p][0] && rxd[p][7:0] == Start) ? DataBytes : DataBytes / 2;
      end else if (rx_open && rx_terminate) begin
        rx_open <= 1'b0;
      end else if (rx_open) begin
        rx_bytes <= rx_bytes + DataBytes;
      end
    end

    initial begin
      cycle = 0;
      rx_ended = 0;
      tx_sent = 0;
      rx_open = 1'b0;
      rx_bytes = 0;
    end

    // FRAMES PAST THE QUEUES
    // While the port is unusable its frames are flushed or given up, so the
    // count starts again from zero. A frame in flight then that is still sent
    // later is taken off a count that does not hold it, which can only lower
    // the count. A frame cut short by an uncorrectable buffer word, or given
    // up on a bad descriptor, is outside the bound, so the port's check ends
    // for the rest of the run at the first one its reader meets.
    int unsigned taken;
    int unsigned taken_base;
    int unsigned sent_base;
    int past_queues;

    always @(posedge clk_core) begin
      if (deq_valid[p] && deq_ready[p]) taken <= taken + 1;
      if (rst_core || !usable[p]) begin
        taken_base <= taken;
        sent_base  <= tx_sent;
      end
    end

    always_comb begin
      past_queues = int'(taken - taken_base) - int'(tx_sent - sent_base);
      if (past_queues < 0) past_queues = 0;
    end

    initial begin
      taken = 0;
      taken_base = 0;
      sent_base = 0;
    end

    int   past_queues_max;
    int   bound;
    logic errored;

    // A reader read during a core reset holds no frame, as after a random start.
    always @(posedge clk_core) begin
      if (!rst_core && uncorrectable[p]) errored <= 1'b1;
    end

    assign bound = frames_past_queues_bound(p, int'(smallest));

    initial begin
      past_queues_max = 0;
      errored = 1'b0;
    end

    always @(posedge clk_core) begin
      if (!rst_core && usable[p] && past_queues > past_queues_max) past_queues_max <= past_queues;
    end

    // Reported once as the count passes the bound, not in every cycle above it,
    // to keep the log of a long run small.
    a_frames_past_queues :
    assert property (@(posedge clk_core) disable iff (rst_core || !checks_on || !usable[p] || errored)
        past_queues > bound |-> $past(
        past_queues > bound
    ))
    else $error("port %0d: %0d frames past its queues, bound %0d", p, past_queues, bound);

    c_frames_past_queues_near_bound :
    cover property (@(posedge clk_core) disable iff (rst_core || !checks_on || !usable[p] || errored)
        past_queues >= bound - 1);

    // ADMISSION LATENCY
    // Frames are matched in order: every frame ended at the pins reaches the
    // line writer, and each one the writer keeps gets one admission query,
    // own frames and untagged ring frames included. Matching is dropped on
    // anything that breaks that order: a core reset, a port that is not
    // usable, a frame that the MAC reports in error or that finds no buffer,
    // or a writer frame whose length differs from the one at the pins.
    //
    // Matching starts, and starts again after it was dropped, once the port
    // is usable and drained: no frame open at its receive pins, none ended
    // there for twice the admission bound, and every frame the writer kept
    // has had its query. A mode change is made with the ports disabled after
    // the first start, so without a new start nothing would be timed after it.
    localparam int QuietPortCycles = 2 * AdmitPortCycles;

    int unsigned rx_idle;

    always @(posedge port_clk[p]) begin
      if (rx_start || rx_open || rx_terminate) rx_idle <= 0;
      else if (rx_idle < QuietPortCycles) rx_idle <= rx_idle + 1;
    end

    initial rx_idle = QuietPortCycles;

    logic armed;
    int unsigned starts;
    int unsigned written;
    int unsigned queried;
    int unsigned kept_end[Ring];
    int unsigned kept;
    int unsigned source_bytes;
    int awaiting;
    logic wr_frame_end;
    logic admit_now;
    logic mismatch;
    logic drained;
    int unsigned admit_latency;

    assign wr_frame_end = wr_valid && wr_last && wr_source == port_e'(p);
    assign admit_now = admit_valid && admit_source == port_e'(p);
    assign mismatch = wr_frame_end && (written >= rx_ended ||
        rx_end_bytes[written%Ring] != source_bytes + int'(wr_bytes));
    assign drained = usable[p] && !port_rst[p] && !rx_open && rx_idle >= QuietPortCycles &&
        awaiting == 0 && source_bytes == 0 && !(wr_valid && wr_source == port_e'(p));

    // Kept frames awaiting a query
    always @(posedge clk_core) begin
      if (rst_core) begin
        awaiting <= 0;
      end else begin
        awaiting <= awaiting + int'(wr_frame_end && !wr_drop) - int'(admit_now);
      end
    end

    always @(posedge clk_core) begin
      if (rst_core) begin
        armed <= 1'b0;
        source_bytes <= 0;
      end else begin
        if (wr_valid && wr_source == port_e'(p)) begin
          source_bytes <= wr_last ? 0 : source_bytes + int'(wr_bytes);
        end
        if (!armed) begin
          if (drained) begin
            armed <= 1'b1;
            starts <= starts + 1;
            written <= rx_ended;
            queried <= 0;
            kept <= 0;
          end
        end else begin
          if (!usable[p] || port_rst[p] || no_buffer[p] ||
              (stat_valid[p] && !stat_tx[p] && stat_status[p] != FRAME_GOOD) || mismatch) begin
            armed <= 1'b0;
          end
          if (wr_frame_end) begin
            written <= written + 1;
            if (!wr_drop) begin
              kept_end[kept%Ring] <= rx_end_cycle[written%Ring];
              kept <= kept + 1;
            end
          end
          if (admit_now) queried <= queried + 1;
        end
      end
    end

    initial begin
      armed = 1'b0;
      starts = 0;
      source_bytes = 0;
      awaiting = 0;
    end

    always_comb begin
      admit_latency = cycle - kept_end[queried%Ring];
    end

    int unsigned checked;
    int unsigned latency_max;

    always @(posedge clk_core) begin
      if (!rst_core && armed && admit_now) begin
        checked <= checked + 1;
        if (admit_latency > latency_max) latency_max <= admit_latency;
      end
    end

    initial begin
      checked = 0;
      latency_max = 0;
    end

    final begin
      $display(
          "bnl_top_checker: port %0d at most %0d frames past its queues (bound %0d%s), %0d admissions timed of %0d frames received (%s, %0d starts), latest %0d port cycles after the last word",
          p, past_queues_max, bound, errored ? ", checked until an uncorrectable read" : "",
          checked, rx_ended,
          starts == 0 ? "never matched" : armed ? "matched to the end" : "matching dropped",
          starts, latency_max);
    end

    // The message reads the sampled values, as the counts have moved on by then.
    a_admission_latency :
    assert property (@(posedge clk_core) disable iff (rst_core || !checks_on || !armed)
        admit_now |-> queried < kept && admit_latency <= AdmitPortCycles)
    else
      $error(
          "port %0d: admission query %0d of %0d kept, %0d port cycles after the last word",
          p,
          $sampled(
              queried
          ) + 1,
          $sampled(
              kept
          ),
          $sampled(
              admit_latency
          )
      );

    c_admission_checked :
    cover property (@(posedge clk_core) disable iff (rst_core || !checks_on || !armed) admit_now);
  end

endmodule
