// Shared frame buffer: line writers, cell allocation, descriptors, owed masks and readers.
module bnl_bufmgr
  import bnl_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
          bnl_cfg_if.unit       cfg,
          bnl_link_if.dst       link,
          bnl_wr_if.dst         wr,
          bnl_rec_if.src        rec,
          bnl_commit_if.dst     commit,
          bnl_enq_if.src        enq,
          bnl_deq_if.dst        deq   [NumPorts],
          bnl_flush_if.buf_side flush,
          bnl_rd_if.src         rd    [NumPorts],
          bnl_inject_if.unit    inject,
          bnl_status_if.bufmgr  status,
          bnl_event_if.unit     events
);

  localparam int WordW = 32;
  localparam int NumWords = NumCells / WordW;
  localparam int WordIndexW = (NumWords > 1) ? $clog2(NumWords) : 1;
  localparam int ReclaimCountW = $clog2(WordW + 1);
  localparam int EnqDepth = 4;
  localparam int RecordDepth = 4;
  localparam int RecordHoldLevel = 2;  // host channel held at the ingress from here
  localparam int RecordCountW = $clog2(RecordDepth + 1);
  localparam int SpaceW = 3;
  localparam int NumRequesters = 2 + NumPorts;
  localparam int TagW = $clog2(NumRequesters);
  localparam int TagRelease = 0;
  localparam int TagReader = 1;
  localparam int TagAudit = 1 + NumPorts;
  localparam int CorrectedW = $clog2(WordsPerLine + 1);
  localparam int BoxBase = NumPorts * MibPerPort;
  localparam int PrefetchCountW = 3;  // up to four prefetched cells
  localparam int GivenUpW = 3;

  // RESET
  logic                                                                core_rst;
  logic                                                                held_off;

  // CALENDAR
  logic        [        NumPorts-1:0]                                  write_turn;
  logic        [        NumPorts-1:0]                                  read_turn;
  logic        [        NumPorts-1:0]                                  line_write;
  line_addr_t  [        NumPorts-1:0]                                  write_addr;
  logic        [        NumPorts-1:0][    WordsPerLine-1:0][DataW-1:0] write_data;
  logic        [        NumPorts-1:0]                                  line_read;
  line_addr_t  [        NumPorts-1:0]                                  read_addr;
  logic        [        NumPorts-1:0]                                  line_return;
  line_addr_t                                                          return_addr;
  logic        [    WordsPerLine-1:0][           DataW-1:0]            return_data;
  logic        [    WordsPerLine-1:0]                                  return_single;
  logic        [    WordsPerLine-1:0]                                  return_double;
  logic                                                                buffer_inject_consumed;

  // WRITERS
  logic        [        NumPorts-1:0]                                  word_valid;
  logic        [        NumPorts-1:0]                                  writer_room;
  logic        [        NumPorts-1:0]                                  cell_pop;
  logic        [        NumPorts-1:0]                                  record_push;
  frame_rec_t  [        NumPorts-1:0]                                  writer_record;
  logic        [        NumPorts-1:0]                                  writer_drop;
  cell_t       [        NumPorts-1:0][MaxCellsPerFrame-1:0]            writer_drop_cells;
  logic        [        NumPorts-1:0][MaxCellsPerFrame-1:0]            writer_drop_mask;
  logic        [        NumPorts-1:0]                                  no_buffer;
  logic                                                                record_room;
  logic        [    RecordCountW-1:0]                                  record_count;
  logic                                                                record_empty;
  logic                                                                any_record_push;
  frame_rec_t                                                          pushed_record;
  logic                                                                drop_valid;
  cell_t       [MaxCellsPerFrame-1:0]                                  drop_cells;
  logic        [MaxCellsPerFrame-1:0]                                  drop_mask;
  logic                                                                dropped_valid;
  cell_t       [MaxCellsPerFrame-1:0]                                  dropped_cells;
  logic        [MaxCellsPerFrame-1:0]                                  dropped_mask;

  // ALLOCATOR
  logic                                                                head_valid;
  cell_t                                                               head_cell;
  logic                                                                exhausted;
  logic        [        NumCells-1:0]                                  free_map;
  logic        [        NumCells-1:0]                                  uncommitted_map;
  logic        [        NumCells-1:0]                                  committed_now;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [        NumCells-1:0]                                  returned_now;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [        NumCells-1:0]                                  picked_now;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_count_t                                                         free_cells;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [  PrefetchCountW-1:0]                                  prefetched;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_count_t                                                         alloc_cells;

  // COMMIT
  logic                                                                stage_valid;
  cell_t                                                               stage_handle;
  desc_t                                                               stage_desc;
  port_mask_t                                                          stage_owed;
  logic        [        EnqDepth-1:0]                                  pending_valid;
  enqueue_t    [        EnqDepth-1:0]                                  pending;

  // DESCRIPTORS
  logic        [   NumRequesters-1:0]                                  desc_valid;
  cell_t       [   NumRequesters-1:0]                                  desc_handle;
  logic        [   NumRequesters-1:0]                                  desc_ready;
  logic                                                                resp_valid;
  logic        [            TagW-1:0]                                  resp_tag;
  cell_t                                                               resp_handle;
  logic                                                                resp_bad;
  desc_t                                                               resp_desc;
  logic                                                                desc_inject_consumed;
  logic                                                                desc_corrected;
  logic                                                                desc_uncorrectable;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [        NumCells-1:0]                                  poison_map;
  /* verilator lint_on UNUSEDSIGNAL */

  // OWED MASKS AND RELEASE
  logic        [        NumPorts-1:0]                                  reader_clear_valid;
  cell_t       [        NumPorts-1:0]                                  reader_clear_handle;
  logic        [        NumPorts-1:0][                 1:0]            reader_hold_valid;
  cell_t       [        NumPorts-1:0][                 1:0]            reader_hold_handle;
  logic        [        NumPorts-1:0][                 1:0]            reader_given_up;
  logic        [        NumPorts-1:0][        GivenUpW-1:0]            given_up_pending;
  logic        [        NumPorts-1:0]                                  deq_pop;
  cell_t       [        NumPorts-1:0]                                  deq_handle;
  logic        [          SpaceW-1:0]                                  release_space;
  logic                                                                release_pick;
  cell_t                                                               release_handle;
  logic                                                                release_done;
  cell_t                                                               release_done_handle;
  logic                                                                release_free_valid;
  logic                                                                release_free_ready;
  cell_t       [MaxCellsPerFrame-1:0]                                  release_free_cells;
  logic        [MaxCellsPerFrame-1:0]                                  release_free_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [        NumPorts-1:0][        NumCells-1:0]            owed_map;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [        NumCells-1:0]                                  releasing_map;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        NumCells-1:0]                                  live_map;
  logic        [        NumPorts-1:0]                                  recover_ack;

  // AUDIT
  logic                                                                reclaim_valid;
  logic        [      WordIndexW-1:0]                                  reclaim_word;
  logic        [           WordW-1:0]                                  reclaim_bits;
  logic        [   ReclaimCountW-1:0]                                  reclaim_count;
  logic                                                                reclaimed_pulse;
  logic                                                                reclaimed_irq;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic                                                                sweeping;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic        [        NumCells-1:0]                                  mark_map;
  /* verilator lint_on UNUSEDSIGNAL */

  // READERS
  logic        [        NumPorts-1:0][      CorrectedW-1:0]            reader_corrected;
  logic        [        NumPorts-1:0]                                  reader_uncorrectable;
  line_addr_t  [        NumPorts-1:0]                                  reader_error_addr;
  logic        [      CorrectedW+1:0]                                  corrected_sum;
  logic        [      CorrectedW+1:0]                                  corrected_sum_q;
  logic                                                                corrected_pulse;
  logic                                                                any_uncorrectable;
  line_addr_t                                                          error_addr;

  // RESET
  // The registers take the reset from a local copy, one cycle after the port, so
  // that the port drives only that copy and the gates below. The handshakes are
  // held off while either is asserted, and the flops that drive the event and
  // status outputs are cleared by both, so a reset of one cycle still shows
  // nothing of the old state after it.
  always_ff @(posedge clk) core_rst <= rst;

  assign held_off = rst || core_rst;

  // SLOT CALENDAR AND FRAME BUFFER
  bnl_bufmgr_calendar u_calendar (
      .clk            (clk),
      .rst            (core_rst),
      .write_turn     (write_turn),
      .read_turn      (read_turn),
      .line_write     (line_write),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .line_read      (line_read),
      .read_addr      (read_addr),
      .line_return    (line_return),
      .return_addr    (return_addr),
      .return_data    (return_data),
      .return_single  (return_single),
      .return_double  (return_double),
      .inject_armed   (inject.armed),
      .inject_mem     (inject.mem),
      .inject_bit_a   (inject.bit_a),
      .inject_bit_b   (inject.bit_b),
      .inject_double  (inject.double_bit),
      .inject_consumed(buffer_inject_consumed)
  );

  // LINE WRITERS
  for (genvar p = 0; p < NumPorts; p++) begin : g_writer
    assign word_valid[p] = wr.valid && (wr.source == port_e'(p));

    bnl_bufmgr_writer #(
        .Source(port_e'(p))
    ) u_writer (
        .clk            (clk),
        .rst            (core_rst),
        .word_valid     (word_valid[p]),
        .word_data      (wr.data),
        .word_bytes     (wr.bytes),
        .word_first     (wr.first),
        .word_last      (wr.last),
        .word_drop      (wr.drop),
        .word_parse     (wr.parse),
        .word_time      (wr.ingress_time),
        .word_dest      (wr.dest_mask),
        .room           (writer_room[p]),
        .turn           (write_turn[p]),
        .cell_valid     (head_valid),
        .new_cell       (head_cell),
        .cells_exhausted(exhausted),
        .cell_pop       (cell_pop[p]),
        .record_room    (record_room),
        .line_write     (line_write[p]),
        .line_addr      (write_addr[p]),
        .line_data      (write_data[p]),
        .record_push    (record_push[p]),
        .record         (writer_record[p]),
        .drop_valid     (writer_drop[p]),
        .drop_cells     (writer_drop_cells[p]),
        .drop_mask      (writer_drop_mask[p]),
        .no_buffer      (no_buffer[p])
    );
  end

  assign wr.room = held_off ? '0 : writer_room;

  // Only the writer whose turn it is can push a record or drop a frame.
  always_comb begin
    any_record_push = 1'b0;
    pushed_record = writer_record[0];
    drop_valid = 1'b0;
    drop_cells = writer_drop_cells[0];
    drop_mask = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (write_turn[p]) begin
        any_record_push = record_push[p];
        pushed_record = writer_record[p];
        drop_valid = writer_drop[p];
        drop_cells = writer_drop_cells[p];
        drop_mask = writer_drop_mask[p];
      end
    end
  end

  // The cells of a dropped frame go back one cycle later, which keeps the slot
  // decision off the free-list update.
  always_ff @(posedge clk) begin
    if (core_rst) begin
      dropped_valid <= 1'b0;
    end else begin
      dropped_valid <= drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    dropped_cells <= drop_cells;
    dropped_mask  <= drop_mask;
  end

  // FRAME RECORDS
  assign record_room = (record_count < RecordCountW'(RecordDepth));
  assign wr.records_high = (record_count >= RecordCountW'(RecordHoldLevel));

  bnl_bufmgr_fifo #(
      .Width($bits(frame_rec_t)),
      .Depth(RecordDepth)
  ) u_records (
      .clk      (clk),
      .rst      (core_rst),
      .clear    (1'b0),
      .push     (any_record_push),
      .push_data(pushed_record),
      .pop      (rec.valid && rec.ready),
      .head     (rec.rec),
      .empty    (record_empty),
      .count    (record_count),
      /* verilator lint_off PINCONNECTEMPTY */  // entries are only watched in the hand-over FIFO
      .entries  (),
      .occupied ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Every handshake of the unit is held off while it is in reset, because the
  // first reset cycle still shows the state from before it.
  assign rec.valid = !record_empty && !held_off;

  // CELL ALLOCATION
  bnl_bufmgr_alloc #(
      .WordW(WordW)
  ) u_alloc (
      .clk             (clk),
      .rst             (core_rst),
      .head_valid      (head_valid),
      .head_cell       (head_cell),
      .head_pop        (|cell_pop),
      .exhausted       (exhausted),
      .drop_valid      (dropped_valid),
      .drop_cells      (dropped_cells),
      .drop_mask       (dropped_mask),
      .release_valid   (release_free_valid),
      .release_ready   (release_free_ready),
      .release_cells   (release_free_cells),
      .release_mask    (release_free_mask),
      .commit_valid    (stage_valid),
      .commit_cells    (stage_desc.cells),
      .commit_num_cells(stage_desc.num_cells),
      .reclaim_valid   (reclaim_valid),
      .reclaim_word    (reclaim_word),
      .reclaim_bits    (reclaim_bits),
      .reclaim_count   (reclaim_count),
      .free_map        (free_map),
      .uncommitted_map (uncommitted_map),
      .committed_now   (committed_now),
      .returned_now    (returned_now),
      .picked_now      (picked_now),
      .prefetched      (prefetched),
      .free_cells      (free_cells),
      .alloc_cells     (alloc_cells)
  );

  // COMMIT AND QUEUE HAND-OVER
  bnl_bufmgr_commit #(
      .EnqDepth(EnqDepth)
  ) u_commit (
      .clk          (clk),
      .rst          (core_rst),
      .held_off     (held_off),
      .commit       (commit),
      .enq          (enq),
      .stage_valid  (stage_valid),
      .stage_handle (stage_handle),
      .stage_desc   (stage_desc),
      .stage_owed   (stage_owed),
      .pending_valid(pending_valid),
      .pending      (pending)
  );

  // DESCRIPTOR TABLE
  bnl_bufmgr_desc #(
      .NumRequesters(NumRequesters)
  ) u_desc (
      .clk            (clk),
      .rst            (core_rst),
      .write_valid    (stage_valid),
      .write_handle   (stage_handle),
      .write_desc     (stage_desc),
      .read_valid     (desc_valid),
      .read_handle    (desc_handle),
      .read_ready     (desc_ready),
      .resp_valid     (resp_valid),
      .resp_tag       (resp_tag),
      .resp_handle    (resp_handle),
      .resp_bad       (resp_bad),
      .resp_desc      (resp_desc),
      .inject_armed   (inject.armed),
      .inject_mem     (inject.mem),
      .inject_bit_a   (inject.bit_a),
      .inject_bit_b   (inject.bit_b),
      .inject_double  (inject.double_bit),
      .inject_consumed(desc_inject_consumed),
      .corrected      (desc_corrected),
      .uncorrectable  (desc_uncorrectable),
      .poison_map     (poison_map)
  );

  // OWED MASKS
  bnl_bufmgr_owed #(
      .EnqDepth(EnqDepth),
      .SpaceW  (SpaceW)
  ) u_owed (
      .clk                (clk),
      .rst                (core_rst),
      .set_valid          (stage_valid),
      .set_handle         (stage_handle),
      .set_mask           (stage_owed),
      .reader_clear_valid (reader_clear_valid),
      .reader_clear_handle(reader_clear_handle),
      .flush_clear_valid  (flush.clear_valid),
      .flush_clear_handle (flush.clear_handle),
      .recover_req        (flush.recover_req),
      .recover_ack        (recover_ack),
      .reader_hold_valid  (reader_hold_valid),
      .reader_hold_handle (reader_hold_handle),
      .deq_pop            (deq_pop),
      .deq_handle         (deq_handle),
      .pending_valid      (pending_valid),
      .pending            (pending),
      .release_space      (release_space),
      .release_pick       (release_pick),
      .release_handle     (release_handle),
      .release_done       (release_done),
      .release_done_handle(release_done_handle),
      .owed_map           (owed_map),
      .releasing_map      (releasing_map),
      .live_map           (live_map)
  );

  assign flush.recover_ack = held_off ? '0 : recover_ack;

  // RELEASE
  bnl_bufmgr_release #(
      .SpaceW(SpaceW)
  ) u_release (
      .clk           (clk),
      .rst           (core_rst),
      .pick_valid    (release_pick),
      .pick_handle   (release_handle),
      .space         (release_space),
      .desc_valid    (desc_valid[TagRelease]),
      .desc_handle   (desc_handle[TagRelease]),
      .desc_ready    (desc_ready[TagRelease]),
      .resp_valid    (resp_valid && resp_tag == TagW'(TagRelease)),
      .resp_handle   (resp_handle),
      .resp_bad      (resp_bad),
      .resp_cells    (resp_desc.cells),
      .resp_num_cells(resp_desc.num_cells),
      .free_valid    (release_free_valid),
      .free_ready    (release_free_ready),
      .free_cells    (release_free_cells),
      .free_mask     (release_free_mask),
      .done          (release_done),
      .done_handle   (release_done_handle)
  );

  // LEAK AUDIT
  bnl_bufmgr_audit #(
      .WordW(WordW)
  ) u_audit (
      .clk            (clk),
      .rst            (core_rst),
      .interval       (cfg.cfg.audit_interval),
      .live_map       (live_map),
      .free_map       (free_map),
      .uncommitted_map(uncommitted_map),
      .committed_now  (committed_now),
      .desc_valid     (desc_valid[TagAudit]),
      .desc_handle    (desc_handle[TagAudit]),
      .desc_ready     (desc_ready[TagAudit]),
      .resp_valid     (resp_valid && resp_tag == TagW'(TagAudit)),
      .resp_handle    (resp_handle),
      .resp_bad       (resp_bad),
      .resp_cells     (resp_desc.cells),
      .resp_num_cells (resp_desc.num_cells),
      .reclaim_valid  (reclaim_valid),
      .reclaim_word   (reclaim_word),
      .reclaim_bits   (reclaim_bits),
      .reclaim_count  (reclaim_count),
      .reclaimed_pulse(reclaimed_pulse),
      .reclaimed_irq  (reclaimed_irq),
      .sweeping       (sweeping),
      .mark_map       (mark_map)
  );

  // PORT READERS
  for (genvar p = 0; p < NumPorts; p++) begin : g_reader
    assign deq_pop[p] = deq[p].valid && deq[p].ready;
    assign deq_handle[p] = deq[p].handle;

    bnl_bufmgr_reader u_reader (
        .clk             (clk),
        .rst             (core_rst),
        .held_off        (held_off),
        .link_up         (link.up[p]),
        .link_good       (link.good[p]),
        .deq_valid       (deq[p].valid),
        .deq_handle      (deq[p].handle),
        .deq_ready       (deq[p].ready),
        .desc_valid      (desc_valid[TagReader+p]),
        .desc_handle     (desc_handle[TagReader+p]),
        .desc_ready      (desc_ready[TagReader+p]),
        .resp_valid      (resp_valid && resp_tag == TagW'(TagReader + p)),
        .resp_bad        (resp_bad),
        .resp_desc       (resp_desc),
        .turn            (read_turn[p]),
        .line_read       (line_read[p]),
        .line_addr       (read_addr[p]),
        .line_valid      (line_return[p]),
        .line_return_addr(return_addr),
        .line_data       (return_data),
        .line_single     (return_single),
        .line_double     (return_double),
        .out_valid       (rd[p].valid),
        .out_ready       (rd[p].ready),
        .out_data        (rd[p].data),
        .out_bytes       (rd[p].bytes),
        .out_first       (rd[p].first),
        .out_last        (rd[p].last),
        .out_error       (rd[p].error),
        .out_desc        (rd[p].desc),
        .clear_valid     (reader_clear_valid[p]),
        .clear_handle    (reader_clear_handle[p]),
        .hold_valid      (reader_hold_valid[p]),
        .hold_handle     (reader_hold_handle[p]),
        .given_up        (reader_given_up[p]),
        .corrected_words (reader_corrected[p]),
        .uncorrectable   (reader_uncorrectable[p]),
        .error_addr      (reader_error_addr[p])
    );
  end

  // FRAMES GIVEN UP BY THE READERS
  // A link drop can cut two loaded frames and the prefetched one in one cycle,
  // and a reader takes a handle at most every other cycle. One count leaves
  // per cycle, so no more than four wait and three bits held_off them.
  always_ff @(posedge clk) begin
    if (core_rst) begin
      given_up_pending <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        given_up_pending[p] <= given_up_pending[p] + GivenUpW'(reader_given_up[p])
            - GivenUpW'(given_up_pending[p] != '0);
      end
    end
  end

  // BUFFER ERRORS
  // Lines return in one port's slot at a time, so at most one reader reports in
  // a cycle.
  always_comb begin
    corrected_sum = '0;
    any_uncorrectable = 1'b0;
    error_addr = reader_error_addr[0];
    for (int p = 0; p < NumPorts; p++) begin
      corrected_sum = corrected_sum + (CorrectedW + 2)'(reader_corrected[p]);
      if (reader_uncorrectable[p]) begin
        any_uncorrectable = 1'b1;
        error_addr = reader_error_addr[p];
      end
    end
  end

  // The sum is registered before the pulse counter, because the readers'
  // counts follow the unit's link inputs within the same cycle.
  always_ff @(posedge clk) begin
    if (core_rst) begin
      corrected_sum_q <= '0;
    end else begin
      corrected_sum_q <= corrected_sum;
    end
  end

  bnl_bufmgr_pulse #(
      .AddW(CorrectedW + 2)
  ) u_corrected (
      .clk  (clk),
      .rst  (core_rst),
      .add  (corrected_sum_q),
      .pulse(corrected_pulse)
  );

  // STATUS
  always_ff @(posedge clk) begin
    if (held_off) begin
      status.buf_error_valid <= 1'b0;
      status.buf_error_addr  <= '0;
    end else begin
      status.buf_error_valid <= any_uncorrectable;
      if (any_uncorrectable) status.buf_error_addr <= error_addr;
    end
  end

  assign status.free_cells  = core_rst ? cell_count_t'(NumCells) : free_cells;
  assign status.alloc_cells = core_rst ? '0 : alloc_cells;

  // EVENTS
  always_ff @(posedge clk) begin
    if (held_off) begin
      events.inc <= '0;
      events.irq <= '0;
      inject.consumed <= '0;
    end else begin
      events.inc <= '0;
      events.irq <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        events.inc[p*MibPerPort+int'(MIB_NO_BUFFER)] <= no_buffer[p];
        events.inc[p*MibPerPort+int'(MIB_FLUSHED)]   <= given_up_pending[p] != '0;
      end
      events.inc[BoxBase+int'(MIB_BUF_CORRECTED)] <= corrected_pulse;
      events.inc[BoxBase+int'(MIB_BUF_UNCORRECTABLE)] <= any_uncorrectable;
      events.inc[BoxBase+int'(MIB_DESC_CORRECTED)] <= desc_corrected;
      events.inc[BoxBase+int'(MIB_DESC_UNCORRECTABLE)] <= desc_uncorrectable;
      events.inc[BoxBase+int'(MIB_AUDIT_RECLAIMED)] <= reclaimed_pulse;
      events.irq[IRQ_BUF_UNCORRECTABLE] <= any_uncorrectable;
      events.irq[IRQ_DESC_UNCORRECTABLE] <= desc_uncorrectable;
      events.irq[IRQ_AUDIT_RECLAIMED] <= reclaimed_irq;
      inject.consumed <= '0;
      inject.consumed[MEM_BUFFER] <= buffer_inject_consumed;
      inject.consumed[MEM_DESCRIPTOR] <= desc_inject_consumed;
    end
  end

endmodule
