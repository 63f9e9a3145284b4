// Leak audit: background mark and sweep that frees orphaned cells.
module bnl_bufmgr_audit
  import bnl_pkg::*;
#(
    parameter  int WordW      = 32,
    localparam int NumWords   = NumCells / WordW,
    localparam int WordIndexW = (NumWords > 1) ? $clog2(NumWords) : 1,
    localparam int CountW     = $clog2(WordW + 1)
) (
    input  logic                         clk,
    input  logic                         rst,
    input  logic  [                31:0] interval,
    // STATE OF THE BUFFER
    input  logic  [        NumCells-1:0] live_map,
    input  logic  [        NumCells-1:0] free_map,
    input  logic  [        NumCells-1:0] uncommitted_map,
    input  logic  [        NumCells-1:0] committed_now,
    // DESCRIPTOR READ
    output logic                         desc_valid,
    output cell_t                        desc_handle,
    input  logic                         desc_ready,
    input  logic                         resp_valid,
    input  cell_t                        resp_handle,
    input  logic                         resp_bad,
    input  cell_t [MaxCellsPerFrame-1:0] resp_cells,
    input  logic  [   CellsInFrameW-1:0] resp_num_cells,
    // ORPHANS BACK TO THE FREE LIST
    output logic                         reclaim_valid,
    output logic  [      WordIndexW-1:0] reclaim_word,
    output logic  [           WordW-1:0] reclaim_bits,
    output logic  [          CountW-1:0] reclaim_count,
    // EVENTS
    output logic                         reclaimed_pulse,
    output logic                         reclaimed_irq,
    output logic                         sweeping,
    output logic  [        NumCells-1:0] mark_map
);

  typedef enum logic [2:0] {
    AUDIT_WAIT,
    AUDIT_WALK,
    AUDIT_DRAIN,
    AUDIT_RECLAIM,
    AUDIT_FINISH
  } audit_state_e;

  localparam int OutstandingW = 3;
  localparam int PipeDepth = 2;

  audit_state_e                           state;
  logic         [                   31:0] interval_q;
  logic         [                   31:0] countdown;
  logic         [                CellW:0] walk_index;
  logic                                   walk_end;
  logic                                   walk_step;
  logic         [       OutstandingW-1:0] outstanding;
  logic                                   tainted;
  logic         [           NumCells-1:0] response_map;
  logic         [           WordIndexW:0] sweep_word;
  logic                                   sweep_end;
  logic         [              WordW-1:0] word_orphans;
  logic                                   r1_valid;
  logic         [         WordIndexW-1:0] r1_word;
  logic         [              WordW-1:0] r1_bits;
  logic         [$clog2(PipeDepth+1)-1:0] drain_count;
  logic                                   found_any;
  logic         [             CountW-1:0] r1_count;

  assign walk_end  = (walk_index == (CellW + 1)'(NumCells));
  assign sweep_end = (sweep_word == (WordIndexW + 1)'(NumWords));
  assign sweeping  = (state != AUDIT_WAIT);

  // INTERVAL
  // The interval is copied into the unit before the compare, because the input
  // port leaves too little of the cycle. The copy is also taken during reset,
  // so a non-zero interval still starts a sweep right after reset.
  always_ff @(posedge clk) begin
    interval_q <= interval;
  end

  // SWEEP SEQUENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= AUDIT_WAIT;
      countdown <= '0;
      walk_index <= '0;
      sweep_word <= '0;
      tainted <= 1'b0;
      drain_count <= '0;
    end else begin
      case (state)
        AUDIT_WAIT: begin
          // A countdown at or above the interval is clamped one below it. This
          // is the plain decrement in steady state, and it makes a shorter
          // interval give the same countdown as if it had been seen a cycle
          // earlier without the copy.
          if (interval_q == '0) begin
            countdown <= '0;
          end else if (countdown >= interval_q) begin
            countdown <= interval_q - 1'b1;
          end else if (countdown != '0) begin
            countdown <= countdown - 1'b1;
          end else begin
            state <= AUDIT_WALK;
            walk_index <= '0;
            tainted <= 1'b0;
          end
        end
        AUDIT_WALK: begin
          if (walk_step) walk_index <= walk_index + 1'b1;
          if (walk_end && !desc_valid) state <= AUDIT_DRAIN;
        end
        AUDIT_DRAIN: begin
          sweep_word <= '0;
          if (outstanding == '0 && !resp_valid) begin
            state <= tainted ? AUDIT_FINISH : AUDIT_RECLAIM;
          end
        end
        AUDIT_RECLAIM: begin
          if (!sweep_end) begin
            sweep_word  <= sweep_word + 1'b1;
            drain_count <= '0;
          end else if (drain_count == ($clog2(PipeDepth + 1))'(PipeDepth)) begin
            state <= AUDIT_FINISH;
          end else begin
            drain_count <= drain_count + 1'b1;
          end
        end
        AUDIT_FINISH: begin
          // The first wait cycle clamps the countdown to the copied interval.
          state <= AUDIT_WAIT;
          countdown <= '1;
        end
        default: state <= AUDIT_WAIT;
      endcase

      // A live handle whose descriptor cannot be read may still have a reader in
      // its cells, so the sweep that met it frees nothing.
      if (resp_valid && resp_bad && live_map[resp_handle]) tainted <= 1'b1;
    end
  end

  // WALK OVER LIVE HANDLES
  assign walk_step = (state == AUDIT_WALK) && !walk_end && (!desc_valid || desc_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_valid  <= 1'b0;
      desc_handle <= '0;
    end else if (!desc_valid || desc_ready) begin
      desc_valid  <= walk_step && live_map[walk_index[CellW-1:0]];
      desc_handle <= walk_index[CellW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingW'(desc_valid && desc_ready) -
          OutstandingW'(resp_valid);
    end
  end

  // MARKS
  always_comb begin
    response_map = '0;
    if (resp_valid) begin
      response_map[resp_handle] = 1'b1;
      if (!resp_bad) begin
        for (int i = 0; i < MaxCellsPerFrame; i++) begin
          if (CellsInFrameW'(i) < resp_num_cells) response_map[resp_cells[i]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mark_map <= '0;
    end else if (state == AUDIT_WAIT) begin
      mark_map <= '0;
    end else begin
      mark_map <= mark_map | response_map | committed_now;
    end
  end

  // RECLAIM
  // Cells are freed two cycles after they are found. Nothing can take or free an
  // orphan in between, because only allocated, committed and unmarked cells are
  // found and no live handle names them.
  always_comb begin
    word_orphans = '0;
    for (int b = 0; b < WordW; b++) begin
      word_orphans[b] = !free_map[sweep_word[WordIndexW-1:0]*WordW+b] &&
          !uncommitted_map[sweep_word[WordIndexW-1:0]*WordW+b] &&
          !mark_map[sweep_word[WordIndexW-1:0]*WordW+b];
    end
  end

  always_comb begin
    r1_count = '0;
    for (int b = 0; b < WordW; b++) r1_count = r1_count + CountW'(r1_bits[b]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      r1_valid <= 1'b0;
      reclaim_valid <= 1'b0;
    end else begin
      r1_valid <= (state == AUDIT_RECLAIM) && !sweep_end;
      reclaim_valid <= r1_valid && (r1_bits != '0);
    end
  end

  always_ff @(posedge clk) begin
    r1_word <= sweep_word[WordIndexW-1:0];
    r1_bits <= word_orphans;
    reclaim_word <= r1_word;
    reclaim_bits <= r1_bits;
    reclaim_count <= r1_count;
  end

  // EVENTS
  bnl_bufmgr_pulse #(
      .AddW(CountW)
  ) u_reclaimed (
      .clk  (clk),
      .rst  (rst),
      .add  (reclaim_valid ? reclaim_count : '0),
      .pulse(reclaimed_pulse)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      found_any <= 1'b0;
      reclaimed_irq <= 1'b0;
    end else begin
      reclaimed_irq <= (state == AUDIT_FINISH) && found_any;
      if (state == AUDIT_WAIT) begin
        found_any <= 1'b0;
      end else if (reclaim_valid) begin
        found_any <= 1'b1;
      end
    end
  end

endmodule
