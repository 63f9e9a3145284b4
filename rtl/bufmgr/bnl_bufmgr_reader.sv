// Egress reader of one port: descriptor prefetch, line reads and word output.
module bnl_bufmgr_reader
  import bnl_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst,
    input  logic                                               held_off,
    input  logic                                               link_up,
    input  logic                                               link_good,
    // SCHEDULED HANDLES
    input  logic                                               deq_valid,
    input  cell_t                                              deq_handle,
    output logic                                               deq_ready,
    // DESCRIPTOR READ
    output logic                                               desc_valid,
    output cell_t                                              desc_handle,
    input  logic                                               desc_ready,
    input  logic                                               resp_valid,
    input  logic                                               resp_bad,
    input  desc_t                                              resp_desc,
    // LINE READ IN THE PORT'S TURN
    input  logic                                               turn,
    output logic                                               line_read,
    output line_addr_t                                         line_addr,
    input  logic                                               line_valid,
    input  line_addr_t                                         line_return_addr,
    input  logic       [          WordsPerLine-1:0][DataW-1:0] line_data,
    input  logic       [          WordsPerLine-1:0]            line_single,
    input  logic       [          WordsPerLine-1:0]            line_double,
    // WORDS TO THE EDITOR
    output logic                                               out_valid,
    input  logic                                               out_ready,
    output logic       [                 DataW-1:0]            out_data,
    output logic       [                BytesW-1:0]            out_bytes,
    output logic                                               out_first,
    output logic                                               out_last,
    output logic                                               out_error,
    output desc_t                                              out_desc,
    // OWED BIT CLEAR
    output logic                                               clear_valid,
    output cell_t                                              clear_handle,
    // HANDLES HELD, FOR RECOVERY
    output logic       [                       1:0]            hold_valid,
    output cell_t      [                       1:0]            hold_handle,
    // FRAMES GIVEN UP
    output logic       [                       1:0]            given_up,
    // ERRORS
    output logic       [$clog2(WordsPerLine+1)-1:0]            corrected_words,
    output logic                                               uncorrectable,
    output line_addr_t                                         error_addr
);

  localparam int WordInLineW = $clog2(WordsPerLine);
  localparam int LineCountW = $clog2(MaxCellsPerFrame * LinesPerCell);
  localparam int OutDepth = 2;
  localparam int OutCountW = $clog2(OutDepth + 1);

  typedef enum logic [2:0] {
    NEXT_EMPTY,
    NEXT_REQUEST,
    NEXT_WAIT,
    NEXT_READY,
    NEXT_DROP
  } next_state_e;

  typedef enum logic [1:0] {
    CURRENT_IDLE,
    CURRENT_READ,
    CURRENT_DONE
  } current_state_e;

  typedef struct packed {
    logic [LineCountW-1:0] last_line;
    logic [WordInLineW-1:0] last_word;
    logic [BytesW-1:0] last_bytes;
  } shape_t;

  typedef struct packed {
    logic [WordsPerLine-1:0][DataW-1:0] data;
    logic [WordInLineW-1:0] last_word;
    logic first;
    logic last;
    logic error;
    logic [BytesW-1:0] last_bytes;
    desc_t desc;
  } out_line_t;

  // PREFETCHED FRAME
  next_state_e                      next_state;
  logic                             next_kill;
  cell_t                            next_handle;
  desc_t                            next_desc;
  shape_t                           next_shape;
  logic           [       LenW-1:0] length_less_one;
  shape_t                           resp_shape;

  // FRAME BEING READ
  current_state_e                   current_state;
  cell_t                            current_handle;
  desc_t                            current_desc;
  shape_t                           current_shape;
  logic           [ LineCountW-1:0] current_line;
  logic           [ LineCountW-1:0] issued_line;
  logic                             in_flight;
  logic                             load;
  cell_t                            read_cell;
  logic                             current_clear;

  // LINE RETURN
  logic                             accept_line;
  logic                             last_line;
  logic           [WordInLineW-1:0] valid_last_word;
  logic                             error_found;
  logic           [WordInLineW-1:0] error_word;
  out_line_t                        arriving;

  // OUTPUT
  out_line_t                        head;
  logic                             out_empty;
  logic           [  OutCountW-1:0] out_count;
  logic           [WordInLineW-1:0] word_pointer;
  logic                             head_done;
  logic                             offer_held;
  logic                             abort_pending;
  logic                             flush_now;

  // FRAMES GIVEN UP
  logic           [            1:0] open_frames;  // loaded, last word not yet taken
  logic                             next_given_up;
  logic                             frame_sent;

  // FRAME SHAPE
  assign length_less_one = resp_desc.length - 1'b1;
  assign resp_shape.last_line = length_less_one[LenW-1:5];
  assign resp_shape.last_word = length_less_one[4:3];
  assign resp_shape.last_bytes = BytesW'(length_less_one[2:0]) + 1'b1;

  // PREFETCH
  assign deq_ready = (next_state == NEXT_EMPTY) && !held_off;
  assign desc_valid = (next_state == NEXT_REQUEST);
  assign desc_handle = next_handle;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_state <= NEXT_EMPTY;
    end else begin
      case (next_state)
        NEXT_EMPTY: begin
          if (deq_valid) next_state <= link_up ? NEXT_REQUEST : NEXT_DROP;
        end
        NEXT_REQUEST: begin
          if (desc_ready) next_state <= NEXT_WAIT;
        end
        NEXT_WAIT: begin
          if (resp_valid)
            next_state <= (resp_bad || next_kill || !link_up) ? NEXT_DROP : NEXT_READY;
        end
        NEXT_READY: begin
          if (!link_up) begin
            next_state <= NEXT_DROP;
          end else if (load) begin
            next_state <= NEXT_EMPTY;
          end
        end
        NEXT_DROP: begin
          if (!current_clear) next_state <= NEXT_EMPTY;
        end
        default: next_state <= NEXT_EMPTY;
      endcase
    end
  end

  // A link that drops while the descriptor is on its way condemns the handle
  // even if the link is back when the answer comes.
  always_ff @(posedge clk) begin
    if (rst || next_state == NEXT_EMPTY) begin
      next_kill <= 1'b0;
    end else if (!link_up) begin
      next_kill <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (next_state == NEXT_EMPTY && deq_valid) begin
      next_handle <= deq_handle;
    end
    if (next_state == NEXT_WAIT && resp_valid) begin
      next_desc  <= resp_desc;
      next_shape <= resp_shape;
    end
  end

  // CURRENT FRAME
  assign current_clear = (current_state == CURRENT_DONE);
  assign load = (next_state == NEXT_READY) && link_up && !abort_pending &&
      ((current_state == CURRENT_IDLE) || (current_state == CURRENT_DONE));

  always_ff @(posedge clk) begin
    if (rst) begin
      current_state <= CURRENT_IDLE;
      in_flight <= 1'b0;
      current_line <= '0;
      issued_line <= '0;
    end else begin
      case (current_state)
        CURRENT_IDLE, CURRENT_DONE: begin
          if (load) begin
            current_state <= CURRENT_READ;
            current_line  <= '0;
          end else begin
            current_state <= CURRENT_IDLE;
          end
        end
        CURRENT_READ: begin
          if (!link_good) begin
            current_state <= CURRENT_DONE;
            in_flight <= 1'b0;
          end else begin
            if (line_read) begin
              in_flight <= 1'b1;
              issued_line <= current_line;
              current_line <= current_line + 1'b1;
            end
            if (accept_line) begin
              in_flight <= 1'b0;
              if (arriving.last) current_state <= CURRENT_DONE;
            end
          end
        end
        default: current_state <= CURRENT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      current_handle <= next_handle;
      current_desc   <= next_desc;
      current_shape  <= next_shape;
    end
  end

  // LINE READS
  // A read returns five cycles after its turn and turns come every eight, so at
  // most one line of the port is in flight.
  assign line_read = turn && (current_state == CURRENT_READ) && link_good && !in_flight &&
      (out_count < OutCountW'(OutDepth));
  always_comb begin
    read_cell = '0;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      if (current_line[LineCountW-1:LineInCellW] == (LineCountW - LineInCellW)'(i)) begin
        read_cell = current_desc.cells[i];
      end
    end
  end

  assign line_addr = {read_cell, current_line[LineInCellW-1:0]};

  // LINE RETURN
  assign accept_line = line_valid && in_flight && (current_state == CURRENT_READ) && link_good;
  assign last_line = (issued_line == current_shape.last_line);
  assign valid_last_word = last_line ? current_shape.last_word : WordInLineW'(WordsPerLine - 1);

  always_comb begin
    error_found = 1'b0;
    error_word  = '0;
    for (int w = WordsPerLine - 1; w >= 0; w--) begin
      if (line_double[w] && WordInLineW'(w) <= valid_last_word) begin
        error_found = 1'b1;
        error_word  = WordInLineW'(w);
      end
    end
  end

  always_comb begin
    arriving.data = line_data;
    arriving.last_word = error_found ? error_word : valid_last_word;
    arriving.first = (issued_line == '0);
    arriving.last = last_line || error_found;
    arriving.error = error_found;
    arriving.last_bytes = (last_line && !error_found) ? current_shape.last_bytes :
        BytesW'(DataBytes);
    arriving.desc = current_desc;
  end

  always_comb begin
    corrected_words = '0;
    if (accept_line) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (line_single[w] && WordInLineW'(w) <= arriving.last_word) begin
          corrected_words = corrected_words + 1'b1;
        end
      end
    end
  end

  assign uncorrectable = accept_line && error_found;
  assign error_addr = line_return_addr;

  // OWED BIT CLEAR
  assign clear_valid = current_clear || (next_state == NEXT_DROP);
  assign clear_handle = current_clear ? current_handle : next_handle;

  assign hold_valid[0] = (current_state != CURRENT_IDLE);
  assign hold_handle[0] = current_handle;
  assign hold_valid[1] = (next_state != NEXT_EMPTY);
  assign hold_handle[1] = next_handle;

  // OUTPUT LINES
  // A link that goes down drops every buffered word, and the editor discards the
  // frame it had started. A word already offered stays offered until it is
  // taken, so the handshake is never withdrawn. A port that is only disabled
  // finishes the frame it has loaded and takes no new one.
  assign head_done = out_valid && out_ready && (word_pointer == head.last_word);
  assign flush_now = (abort_pending || !link_good) && !offer_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      offer_held <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      offer_held <= out_valid && !out_ready;
      if (flush_now) begin
        abort_pending <= 1'b0;
      end else if (!link_good) begin
        abort_pending <= 1'b1;
      end
    end
  end

  bnl_bufmgr_fifo #(
      .Width($bits(out_line_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst      (rst),
      .clear    (flush_now),
      .push     (accept_line),
      .push_data(arriving),
      .pop      (head_done),
      .head     (head),
      .empty    (out_empty),
      .count    (out_count),
      /* verilator lint_off PINCONNECTEMPTY */  // entries are only watched in the hand-over FIFO
      .entries  (),
      .occupied ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (rst || flush_now) begin
      word_pointer <= '0;
    end else if (out_valid && out_ready) begin
      word_pointer <= head_done ? '0 : word_pointer + 1'b1;
    end
  end

  assign out_valid = !out_empty && !held_off && ((link_good && !abort_pending) || offer_held);
  assign out_data = head.data[word_pointer];
  assign out_first = head.first && (word_pointer == '0);
  assign out_last = head.last && (word_pointer == head.last_word);
  assign out_error = head.error && (word_pointer == head.last_word);
  assign out_bytes = (head.last && word_pointer == head.last_word) ? head.last_bytes :
      BytesW'(DataBytes);
  assign out_desc = head.desc;

  // FRAMES GIVEN UP
  // The last line of one frame can wait in the output while the next is read,
  // so a link drop can cut two loaded frames besides the prefetched one. A last
  // word taken after the drop ends no frame, as the editor discards it.
  assign next_given_up = (next_state == NEXT_DROP) && !current_clear;
  assign frame_sent = out_valid && out_ready && out_last && link_good && !abort_pending;

  always_ff @(posedge clk) begin
    if (rst || flush_now) begin
      open_frames <= '0;
    end else begin
      open_frames <= open_frames + 2'(load) - 2'(frame_sent);
    end
  end

  assign given_up = (flush_now ? open_frames : 2'd0) + 2'(next_given_up);

endmodule
