// Residence-time update of the PTP correctionField in the outgoing words.
module bnl_editor_ptp
  import bnl_pkg::*;
  import bnl_editor_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic flush,

    input  logic          in_valid,
    output logic          in_ready,
    input  indexed_word_t in_word,
    /* verilator lint_off UNUSEDSIGNAL */  // the word layout part is the sequencer's
    input  plan_t         in_plan,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     out_valid,
    input  logic     out_ready,
    output tx_word_t out_word
);

  localparam int ChunkW = 16;  // bits added per step
  localparam int Chunks = CorrW / ChunkW;
  localparam int WindowBytes = 2 * DataBytes;

  typedef enum logic [2:0] {
    PTP_PASS,
    PTP_SECOND,
    PTP_EXTRACT,
    PTP_ADD,
    PTP_INSERT,
    PTP_EMIT_FIRST,
    PTP_EMIT_SECOND
  } ptp_state_e;

  ptp_state_e                       state;
  logic                             frame_ptp;
  logic        [          LenW-1:0] frame_offset;
  logic        [         CorrW-1:0] residence;
  word_t       [               1:0] held;
  logic        [         LaneW-1:0] field_lane;
  word_index_t                      field_word;
  logic                             straddle;
  logic        [         CorrW-1:0] field;
  logic        [$clog2(Chunks)-1:0] chunk;
  logic                             sum_carry;
  logic                             advance;
  logic                             pass;
  logic                             capture;
  logic                             emit;
  word_t                            emit_word;

  assign field_lane = frame_offset[LaneW-1:0];
  assign field_word = frame_offset[LenW-1:LaneW];
  assign straddle = field_lane != '0;
  assign advance = !out_valid || out_ready;

  // The first word carries the frame's plan and is never the one captured. A
  // field that runs past the last word is left alone.
  assign capture = (state == PTP_PASS) && in_valid && advance && !in_word.word.first
      && frame_ptp && (in_word.index == field_word) && !(straddle && in_word.word.last);
  assign pass = (state == PTP_PASS) && in_valid && advance && !capture;
  assign in_ready = pass || capture || ((state == PTP_SECOND) && in_valid);
  assign emit = advance && ((state == PTP_EMIT_FIRST) || (state == PTP_EMIT_SECOND));
  assign emit_word = (state == PTP_EMIT_SECOND) ? held[1] : held[0];

  // FIELD WINDOW
  logic [WindowBytes*8-1:0] window;
  logic [CorrW-1:0] extracted;

  assign window = {held[1].data, held[0].data};

  always_comb begin
    for (int i = 0; i < CorrW / 8; i++) begin
      extracted[CorrW-8-8*i+:8] = window[(int'(field_lane)+i)*8+:8];
    end
  end

  // Field bytes in wire order, most significant first
  logic [CorrW/8-1:0][7:0] field_bytes;

  always_comb begin
    for (int i = 0; i < CorrW / 8; i++) field_bytes[i] = field[CorrW-8-8*i+:8];
  end

  // STATE
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      frame_ptp <= 1'b0;
    end else if (pass && in_word.word.first) begin
      frame_ptp <= in_plan.ptp_update;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush || state != PTP_ADD) begin
      chunk <= '0;
    end else begin
      chunk <= chunk + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      state <= PTP_PASS;
    end else begin
      unique case (state)
        PTP_PASS: if (capture) state <= straddle ? PTP_SECOND : PTP_EXTRACT;
        PTP_SECOND: if (in_valid) state <= PTP_EXTRACT;
        PTP_EXTRACT: state <= PTP_ADD;
        PTP_ADD: if (chunk == '1) state <= PTP_INSERT;
        PTP_INSERT: state <= PTP_EMIT_FIRST;
        PTP_EMIT_FIRST: if (advance) state <= straddle ? PTP_EMIT_SECOND : PTP_PASS;
        PTP_EMIT_SECOND: if (advance) state <= PTP_PASS;
        default: state <= PTP_PASS;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pass && in_word.word.first) begin
      frame_offset <= in_plan.corr_offset;
      residence <= in_plan.residence;
    end
    if (capture) held[0] <= in_word.word;
    if (state == PTP_SECOND && in_valid) held[1] <= in_word.word;
    if (state == PTP_EXTRACT) field <= extracted;
    // The sum is built sixteen bits a step, low part first, with field and
    // residence shifting right so each step adds the same bit positions.
    if (state == PTP_EXTRACT) sum_carry <= 1'b0;
    if (state == PTP_ADD) begin
      logic [ChunkW:0] step;
      step = {1'b0, field[ChunkW-1:0]} + {1'b0, residence[ChunkW-1:0]} + (ChunkW + 1)'(sum_carry);
      field <= {step[ChunkW-1:0], field[CorrW-1:ChunkW]};
      residence <= {ChunkW'(0), residence[CorrW-1:ChunkW]};
      sum_carry <= step[ChunkW];
    end
    if (state == PTP_INSERT) begin
      for (int lane = 0; lane < WindowBytes; lane++) begin
        logic [LaneW-1:0] offset;
        offset = lane[LaneW-1:0] - field_lane;
        if (lane >= int'(field_lane) && lane < int'(field_lane) + CorrW / 8) begin
          if (lane < DataBytes) begin
            held[0].data[lane*8+:8] <= field_bytes[offset];
          end else begin
            held[1].data[(lane-DataBytes)*8+:8] <= field_bytes[offset];
          end
        end
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= pass || emit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && (pass || emit)) begin
      out_word.data <= pass ? in_word.word.data : emit_word.data;
      out_word.bytes <= pass ? in_word.word.bytes : emit_word.bytes;
      out_word.first <= pass ? in_word.word.first : emit_word.first;
      out_word.last <= pass ? in_word.word.last : emit_word.last;
      out_word.error <= pass ? in_word.word.error : emit_word.error;
      out_word.counted <= 1'b0;
      out_word.ptp_update <= pass && in_word.word.first && in_plan.ptp_update;
      out_word.corr_offset <= in_plan.corr_offset;
      out_word.ref_cycle <= in_plan.ref_cycle;
      out_word.src <= in_plan.src;
      out_word.trailer_valid <= pass && in_word.word.first && in_plan.trailer_valid;
    end
  end

endmodule
