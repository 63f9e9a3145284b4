// Formal harness: cell conservation through allocation, owed masks, release and the leak audit.
module bnl_bufmgr_cells_formal
  import bnl_pkg::*;
#(
    localparam int WordW         = (NumCells >= 32) ? 8 : 2,
    localparam int OwedWordW     = (NumCells >= 32) ? 32 : NumCells,
    localparam int NumWords      = NumCells / WordW,
    localparam int WordIndexW    = (NumWords > 1) ? $clog2(NumWords) : 1,
    localparam int CountW        = $clog2(WordW + 1),
    localparam int EnqDepth      = 4,
    localparam int SpaceW        = 3,
    localparam int NumRequesters = 2 + NumPorts,
    localparam int TagW          = $clog2(NumRequesters),
    localparam int TagRelease    = 0,
    localparam int TagReader     = 1,
    localparam int TagAudit      = 1 + NumPorts
) (
    input logic                                   clk,
    input logic                                   rst,
    // WRITERS
    input logic                                   pop_request,
    input logic                                   drop_valid,
    input cell_t      [MaxCellsPerFrame-1:0]      drop_cells,
    input logic       [MaxCellsPerFrame-1:0]      drop_mask,
    // COMMIT STAGE
    input logic                                   stage_valid,
    input cell_t      [MaxCellsPerFrame-1:0]      stage_cells,
    input logic       [   CellsInFrameW-1:0]      stage_num_cells,
    input port_mask_t                             stage_owed,
    // READERS, FLUSHES AND RECOVERY
    input logic       [        NumPorts-1:0]      reader_clear_valid,
    input cell_t      [        NumPorts-1:0]      reader_clear_handle,
    input logic       [        NumPorts-1:0]      flush_clear_valid,
    input cell_t      [        NumPorts-1:0]      flush_clear_handle,
    input logic       [        NumPorts-1:0]      recover_req,
    input logic       [        NumPorts-1:0][1:0] reader_hold_valid,
    input cell_t      [        NumPorts-1:0][1:0] reader_hold_handle,
    input logic       [        NumPorts-1:0]      deq_pop,
    input cell_t      [        NumPorts-1:0]      deq_handle,
    input logic       [        EnqDepth-1:0]      pending_valid,
    input enqueue_t   [        EnqDepth-1:0]      pending,
    // DESCRIPTOR ANSWERS
    input logic                                   desc_stall,
    input logic                                   answer_bad,
    input cell_t      [MaxCellsPerFrame-1:0]      answer_cells,
    input logic       [   CellsInFrameW-1:0]      answer_num_cells,
    // AUDIT
    input logic       [                31:0]      interval
);

  cell_t stage_handle;

  assign stage_handle = stage_cells[0];

  // DESIGN UNDER PROOF
  /* verilator lint_off UNUSEDSIGNAL */  // unit outputs that no property here reads
  logic                                             head_valid;
  cell_t                                            head_cell;
  logic                                             head_pop;
  logic                                             exhausted;
  logic                                             release_free_valid;
  logic                                             release_free_ready;
  cell_t       [MaxCellsPerFrame-1:0]               release_free_cells;
  logic        [MaxCellsPerFrame-1:0]               release_free_mask;
  logic                                             reclaim_valid;
  logic        [      WordIndexW-1:0]               reclaim_word;
  logic        [           WordW-1:0]               reclaim_bits;
  logic        [          CountW-1:0]               reclaim_count;
  logic        [        NumCells-1:0]               free_map;
  logic        [        NumCells-1:0]               uncommitted_map;
  logic        [        NumCells-1:0]               committed_now;
  logic        [        NumCells-1:0]               returned_now;
  logic        [        NumCells-1:0]               picked_now;
  logic        [                 2:0]               prefetched;
  cell_count_t                                      free_cells;
  cell_count_t                                      alloc_cells;
  logic        [   NumRequesters-1:0]               desc_valid;
  cell_t       [   NumRequesters-1:0]               desc_handle;
  logic        [   NumRequesters-1:0]               desc_ready;
  logic                                             resp_valid;
  logic        [            TagW-1:0]               resp_tag;
  cell_t                                            resp_handle;
  logic                                             resp_bad;
  cell_t       [MaxCellsPerFrame-1:0]               resp_cells;
  logic        [   CellsInFrameW-1:0]               resp_num_cells;
  cell_t       [MaxCellsPerFrame-1:0]               resp_stored_cells;
  logic        [   CellsInFrameW-1:0]               resp_stored_num;
  logic        [          SpaceW-1:0]               release_space;
  logic                                             release_pick;
  cell_t                                            release_handle;
  logic                                             release_done;
  cell_t                                            release_done_handle;
  logic        [        NumPorts-1:0]               recover_ack;
  logic        [        NumPorts-1:0][NumCells-1:0] owed_map;
  logic        [        NumCells-1:0]               releasing_map;
  logic        [        NumCells-1:0]               live_map;
  logic                                             reclaimed_pulse;
  logic                                             reclaimed_irq;
  logic                                             sweeping;
  logic        [        NumCells-1:0]               mark_map;

  /* verilator lint_on UNUSEDSIGNAL */

  assign head_pop = pop_request && head_valid;

  bnl_bufmgr_alloc #(
      .WordW(WordW)
  ) u_alloc (
      .clk             (clk),
      .rst             (rst),
      .head_valid      (head_valid),
      .head_cell       (head_cell),
      .head_pop        (head_pop),
      .exhausted       (exhausted),
      .drop_valid      (drop_valid),
      .drop_cells      (drop_cells),
      .drop_mask       (drop_mask),
      .release_valid   (release_free_valid),
      .release_ready   (release_free_ready),
      .release_cells   (release_free_cells),
      .release_mask    (release_free_mask),
      .commit_valid    (stage_valid),
      .commit_cells    (stage_cells),
      .commit_num_cells(stage_num_cells),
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

  // DESCRIPTOR TABLE
  // The table is reduced to the cells of the last frame committed per handle, read
  // with the latency of the real one. Any answer may come back bad with arbitrary
  // cells, which covers every error that the decoder detects, and other readers
  // are seen only as stalls.
  localparam int AnswerDelay = 3;

  cell_t [   NumCells-1:0][MaxCellsPerFrame-1:0] stored_cells;
  logic  [   NumCells-1:0][   CellsInFrameW-1:0] stored_num_cells;
  logic                                          grant_valid;
  logic                                          grant_audit;
  cell_t                                         grant_handle;
  logic  [AnswerDelay-1:0]                       answer_valid;
  logic  [AnswerDelay-1:0]                       answer_audit;
  cell_t [AnswerDelay-1:0]                       answer_handle;
  cell_t [AnswerDelay-1:0][MaxCellsPerFrame-1:0] answer_stored;
  logic  [AnswerDelay-1:0][   CellsInFrameW-1:0] answer_stored_num;

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      stored_cells[stage_handle] <= stage_cells;
      stored_num_cells[stage_handle] <= stage_num_cells;
    end
  end

  always_comb begin
    grant_valid = !stage_valid && !desc_stall && (desc_valid[TagRelease] || desc_valid[TagAudit]);
    grant_audit = !desc_valid[TagRelease];
    grant_handle = grant_audit ? desc_handle[TagAudit] : desc_handle[TagRelease];
    desc_ready = '0;
    desc_ready[TagRelease] = grant_valid && !grant_audit;
    desc_ready[TagAudit] = grant_valid && grant_audit;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      answer_valid <= '0;
      resp_valid   <= 1'b0;
    end else begin
      answer_valid <= {answer_valid[AnswerDelay-2:0], grant_valid};
      resp_valid   <= answer_valid[AnswerDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    answer_audit <= {answer_audit[AnswerDelay-2:0], grant_audit};
    answer_handle <= {answer_handle[AnswerDelay-2:0], grant_handle};
    answer_stored <= {answer_stored[AnswerDelay-2:0], stored_cells[grant_handle]};
    answer_stored_num <= {answer_stored_num[AnswerDelay-2:0], stored_num_cells[grant_handle]};
    resp_tag <= answer_audit[AnswerDelay-1] ? TagW'(TagAudit) : TagW'(TagRelease);
    resp_handle <= answer_handle[AnswerDelay-1];
    resp_stored_cells <= answer_stored[AnswerDelay-1];
    resp_stored_num <= answer_stored_num[AnswerDelay-1];
  end

  assign resp_bad = answer_bad;
  assign resp_cells = answer_bad ? answer_cells : resp_stored_cells;
  assign resp_num_cells = answer_bad ? answer_num_cells : resp_stored_num;

  for (genvar p = 0; p < NumPorts; p++) begin : g_no_readers
    assign desc_valid[TagReader+p]  = 1'b0;
    assign desc_handle[TagReader+p] = '0;
  end

  // OWED MASKS
  bnl_bufmgr_owed #(
      .EnqDepth(EnqDepth),
      .SpaceW  (SpaceW),
      .WordW   (OwedWordW)
  ) u_owed (
      .clk                (clk),
      .rst                (rst),
      .set_valid          (stage_valid),
      .set_handle         (stage_handle),
      .set_mask           (stage_owed),
      .reader_clear_valid (reader_clear_valid),
      .reader_clear_handle(reader_clear_handle),
      .flush_clear_valid  (flush_clear_valid),
      .flush_clear_handle (flush_clear_handle),
      .recover_req        (recover_req),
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

  bnl_bufmgr_release #(
      .SpaceW(SpaceW)
  ) u_release (
      .clk           (clk),
      .rst           (rst),
      .pick_valid    (release_pick),
      .pick_handle   (release_handle),
      .space         (release_space),
      .desc_valid    (desc_valid[TagRelease]),
      .desc_handle   (desc_handle[TagRelease]),
      .desc_ready    (desc_ready[TagRelease]),
      .resp_valid    (resp_valid && resp_tag == TagW'(TagRelease)),
      .resp_handle   (resp_handle),
      .resp_bad      (resp_bad),
      .resp_cells    (resp_cells),
      .resp_num_cells(resp_num_cells),
      .free_valid    (release_free_valid),
      .free_ready    (release_free_ready),
      .free_cells    (release_free_cells),
      .free_mask     (release_free_mask),
      .done          (release_done),
      .done_handle   (release_done_handle)
  );

  bnl_bufmgr_audit #(
      .WordW(WordW)
  ) u_audit (
      .clk            (clk),
      .rst            (rst),
      .interval       (interval),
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
      .resp_cells     (resp_cells),
      .resp_num_cells (resp_num_cells),
      .reclaim_valid  (reclaim_valid),
      .reclaim_word   (reclaim_word),
      .reclaim_bits   (reclaim_bits),
      .reclaim_count  (reclaim_count),
      .reclaimed_pulse(reclaimed_pulse),
      .reclaimed_irq  (reclaimed_irq),
      .sweeping       (sweeping),
      .mark_map       (mark_map)
  );

  // RESET FIRST
  // The solver starts from the declared value, which stands for power-up.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    if (first_cycle) assume (rst);
  end

  // DECODED REQUESTS
  logic [NumCells-1:0] pop_map;
  logic [NumCells-1:0] drop_map;
  logic [NumCells-1:0] commit_map;
  logic [NumCells-1:0] release_map;
  logic [NumCells-1:0] reclaim_map;
  logic                repeated_cell;

  always_comb begin
    pop_map = '0;
    drop_map = '0;
    commit_map = '0;
    reclaim_map = '0;
    if (head_pop) pop_map[head_cell] = 1'b1;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      if (drop_valid && drop_mask[i]) begin
        drop_map[drop_cells[i]] = 1'b1;
      end
      if (stage_valid && CellsInFrameW'(i) < stage_num_cells) begin
        commit_map[stage_cells[i]] = 1'b1;
      end
    end
    if (reclaim_valid) reclaim_map[reclaim_word*WordW+:WordW] = reclaim_bits;
    release_map = drop_valid ? '0 : returned_now;
  end

  always_comb begin
    repeated_cell = 1'b0;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      for (int j = i + 1; j < MaxCellsPerFrame; j++) begin
        if (drop_valid && drop_mask[i] && drop_mask[j] && drop_cells[i] == drop_cells[j]) begin
          repeated_cell = 1'b1;
        end
        if (stage_valid && CellsInFrameW'(j) < stage_num_cells
            && stage_cells[i] == stage_cells[j]) begin
          repeated_cell = 1'b1;
        end
      end
    end
  end

  // CELL OWNERSHIP SEEN FROM OUTSIDE
  logic [NumCells-1:0]               held_open;  // popped by a writer, no descriptor yet
  logic [NumCells-1:0]               held_done;  // named by a committed descriptor
  logic [NumCells-1:0][NumCells-1:0] frame_of;  // cells of the last frame committed per handle

  always_ff @(posedge clk) begin
    if (rst) begin
      held_open <= '0;
      held_done <= '0;
    end else begin
      held_open <= (held_open | pop_map) & ~drop_map & ~commit_map;
      held_done <= (held_done | commit_map) & ~release_map & ~reclaim_map;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) frame_of[stage_handle] <= commit_map;
  end

  // LEGAL WRITERS, READERS AND FLUSHES
  // A writer drops or commits only distinct cells that it holds, and a frame is
  // named by its first cell. Each owed bit is cleared once, by the port that owes it.
  always_comb begin
    if (!rst) begin
      assume (!repeated_cell);
      assume ((drop_map & ~held_open) == '0);
      assume ((commit_map & ~held_open) == '0);
      assume ((drop_map & commit_map) == '0);
      if (stage_valid) begin
        assume (stage_num_cells != '0);
        assume (stage_num_cells <= CellsInFrameW'(MaxCellsPerFrame));
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (reader_clear_valid[p]) assume (owed_map[p][reader_clear_handle[p]]);
        if (flush_clear_valid[p]) assume (owed_map[p][flush_clear_handle[p]]);
        assume (!(reader_clear_valid[p] && flush_clear_valid[p]
                  && reader_clear_handle[p] == flush_clear_handle[p]));
      end
    end
  end

  // The gap between sweeps only delays them, so a short one is enough here.
  always_comb begin
    assume (interval < 32'd4);
  end

  // CELLS THAT NOTHING MAY FREE
  logic [NumCells-1:0] protected_cells;
  logic [NumCells-1:0] live_cells;
  logic                live_outside_held;

  always_comb begin
    protected_cells = '0;
    live_cells = '0;
    live_outside_held = 1'b0;
    for (int h = 0; h < NumCells; h++) begin
      if (live_map[h]) begin
        live_cells = live_cells | frame_of[h];
        if ((frame_of[h] & ~held_done) != '0) live_outside_held = 1'b1;
        if (!(release_done && release_done_handle == cell_t'(h))) begin
          protected_cells = protected_cells | frame_of[h];
        end
      end
    end
  end

  // OWED MASKS AS THE 4-CELL PROOF TAKES THEM
  // The proof in bnl_bufmgr_audit_formal.sv lets any owed handle empty at any
  // time while the release queue has room. These rules tie the real unit to it.
  logic [NumCells-1:0] any_owed;

  always_comb begin
    any_owed = '0;
    for (int p = 0; p < NumPorts; p++) any_owed = any_owed | owed_map[p];
  end

  // The request stage of the owed masks holds each handle as two one-hot halves,
  // and a staged set names a handle that is neither owed nor being released.
  localparam int LowW = CellW / 2;
  localparam int OnehotW = (1 << (CellW - LowW)) + (1 << LowW);
  localparam logic [1:0] RecoverApply = 2'd2;  // state encoding of bnl_bufmgr_owed

  function automatic logic well_formed(input logic [OnehotW-1:0] handle);
    logic [(1<<(CellW-LowW))-1:0] high;
    logic [(1<<LowW)-1:0] low;
    {high, low} = handle;
    well_formed = $countones(high) <= 1 && $countones(low) <= 1 && ((high == '0) == (low == '0));
  endfunction

  logic requests_single;

  always_comb begin
    requests_single = well_formed(u_owed.set_cell);
    for (int p = 0; p < NumPorts; p++) begin
      if (!well_formed(u_owed.reader_clear[p])) requests_single = 1'b0;
      if (!well_formed(u_owed.flush_clear[p])) requests_single = 1'b0;
    end
    if (u_owed.set_none && u_owed.set_ports != '0) requests_single = 1'b0;
    for (int k = 0; k < EnqDepth + 3; k++) begin
      if (!well_formed(u_owed.keep_cell[k])) requests_single = 1'b0;
      if (u_owed.keep_cell[k] != '0 && 2'(u_owed.recover_state) != RecoverApply)
        requests_single = 1'b0;
    end
    if (u_owed.recover_clear != ((2'(u_owed.recover_state) == RecoverApply) ?
        NumPorts'(1) << u_owed.recover_port : '0))
      requests_single = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst && !first_cycle) begin
      l_requests_single : assert (requests_single);
      l_staged_apart : assert ((u_owed.staged_map & (any_owed | releasing_map)) == '0);
      l_owed_not_releasing : assert ((any_owed & releasing_map) == '0);
      l_pending_releasing : assert ((u_owed.pending_map & ~releasing_map) == '0);
      l_pick_pending : assert (!release_pick || u_owed.pending_map[release_handle]);
      l_pick_room : assert (!release_pick || u_release.u_handles.count < 3'(4));
      l_live : assert (live_map == (any_owed | releasing_map | u_owed.staged_map));
    end
  end

  // INDUCTION INVARIANTS
  // As in bnl_bufmgr_audit_formal.sv, with the release backlog of the owed masks.
  // They are left out of the 32-cell bounded check, which they slow sixfold.
`ifdef BNL_CELLS_INDUCTION
  localparam int FifoDepth = 4;
  localparam int NumSlots = 2 * FifoDepth + AnswerDelay + 1;  // places a release can be in

  typedef logic [1:0] slot_t;

  function automatic logic [NumCells-1:0] frame_map(input cell_t [MaxCellsPerFrame-1:0] cells,
                                                    input logic [CellsInFrameW-1:0] num_cells);
    frame_map = '0;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      if (CellsInFrameW'(i) < num_cells) frame_map[cells[i]] = 1'b1;
    end
  endfunction

  function automatic logic frame_sound(input cell_t [MaxCellsPerFrame-1:0] cells,
                                       input logic [CellsInFrameW-1:0] num_cells);
    frame_sound = (num_cells != '0) && (num_cells <= CellsInFrameW'(MaxCellsPerFrame));
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      for (int j = i + 1; j < MaxCellsPerFrame; j++) begin
        if (CellsInFrameW'(j) < num_cells && cells[i] == cells[j]) frame_sound = 1'b0;
      end
    end
  endfunction

  function automatic logic slot_held(input slot_t slot, input slot_t read_ptr,
                                     input logic [2:0] count);
    slot_held = {1'b0, slot_t'(slot - read_ptr)} < count;
  endfunction

  // Prefetched cells
  logic [NumCells-1:0] prefetch_map;
  logic                prefetch_distinct;
  logic                prefetch_pointers;

  always_comb begin
    prefetch_map = '0;
    prefetch_distinct = 1'b1;
    for (int k = 0; k < FifoDepth; k++) begin
      if (slot_held(slot_t'(k), u_alloc.u_prefetch.read_ptr, u_alloc.u_prefetch.count)) begin
        if (prefetch_map[u_alloc.u_prefetch.entries[k]]) prefetch_distinct = 1'b0;
        prefetch_map[u_alloc.u_prefetch.entries[k]] = 1'b1;
      end
    end
    prefetch_pointers = u_alloc.u_prefetch.count <= 3'(FifoDepth) &&
        u_alloc.u_prefetch.write_ptr == slot_t'(u_alloc.u_prefetch.read_ptr
        + slot_t'(u_alloc.u_prefetch.count));
  end

  // Live frames
  logic frames_sound;
  logic frames_disjoint;

  always_comb begin
    frames_sound = 1'b1;
    frames_disjoint = 1'b1;
    for (int h = 0; h < NumCells; h++) begin
      if (live_map[h]) begin
        if (!frame_sound(stored_cells[h], stored_num_cells[h])) frames_sound = 1'b0;
        if (stored_cells[h][0] != cell_t'(h)) frames_sound = 1'b0;
        if (frame_map(stored_cells[h], stored_num_cells[h]) != frame_of[h]) frames_sound = 1'b0;
        for (int g = h + 1; g < NumCells; g++) begin
          if (live_map[g] && (frame_of[h] & frame_of[g]) != '0) frames_disjoint = 1'b0;
        end
      end
    end
  end

  // Handles on their way through the release pipeline
  typedef struct packed {
    cell_t handle;
    logic bad;
    cell_t [MaxCellsPerFrame-1:0] cells;
    logic [CellsInFrameW-1:0] num_cells;
  } freeing_t;  // as in bnl_bufmgr_release

  freeing_t [FifoDepth-1:0] freeing;

  assign freeing = u_release.u_cells.entries;

  logic  [        NumSlots-1:0] slot_valid;
  cell_t [        NumSlots-1:0] slot_handle;
  logic                         slots_releasing;
  logic                         slots_distinct;
  logic                         release_copies;
  logic  [$clog2(NumSlots)-1:0] release_in_flight;
  logic  [$clog2(NumSlots)-1:0] audit_in_flight;
  logic                         release_pointers;

  always_comb begin
    release_copies = 1'b1;
    release_in_flight = '0;
    audit_in_flight = '0;
    for (int k = 0; k < FifoDepth; k++) begin
      slot_valid[k] =
          slot_held(slot_t'(k), u_release.u_handles.read_ptr, u_release.u_handles.count);
      slot_handle[k] = u_release.u_handles.entries[k];
      slot_valid[FifoDepth+k] =
          slot_held(slot_t'(k), u_release.u_cells.read_ptr, u_release.u_cells.count);
      slot_handle[FifoDepth+k] = freeing[k].handle;
      if (slot_valid[FifoDepth+k] && !freeing[k].bad
          && (freeing[k].cells != stored_cells[slot_handle[FifoDepth+k]]
          || freeing[k].num_cells != stored_num_cells[slot_handle[FifoDepth+k]]))
        release_copies = 1'b0;
    end
    for (int i = 0; i < AnswerDelay; i++) begin
      slot_valid[2*FifoDepth+i]  = answer_valid[i] && !answer_audit[i];
      slot_handle[2*FifoDepth+i] = answer_handle[i];
      if (slot_valid[2*FifoDepth+i] && (answer_stored[i] != stored_cells[answer_handle[i]]
          || answer_stored_num[i] != stored_num_cells[answer_handle[i]]))
        release_copies = 1'b0;
      release_in_flight = release_in_flight + ($clog2(NumSlots))'(slot_valid[2*FifoDepth+i]);
      audit_in_flight   = audit_in_flight + ($clog2(NumSlots))'(answer_valid[i] && answer_audit[i]);
    end
    slot_valid[2*FifoDepth+AnswerDelay]  = resp_valid && resp_tag == TagW'(TagRelease);
    slot_handle[2*FifoDepth+AnswerDelay] = resp_handle;
    if (slot_valid[2*FifoDepth+AnswerDelay] && (resp_stored_cells != stored_cells[resp_handle]
        || resp_stored_num != stored_num_cells[resp_handle]))
      release_copies = 1'b0;
    release_in_flight = release_in_flight +
        ($clog2(NumSlots))'(slot_valid[2*FifoDepth+AnswerDelay]);
    audit_in_flight = audit_in_flight +
        ($clog2(NumSlots))'(resp_valid && resp_tag == TagW'(TagAudit));
    slots_releasing = 1'b1;
    slots_distinct = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_valid[s] && (!releasing_map[slot_handle[s]] || u_owed.pending_map[slot_handle[s]]))
        slots_releasing = 1'b0;
      for (int t = s + 1; t < NumSlots; t++) begin
        if (slot_valid[s] && slot_valid[t] && slot_handle[s] == slot_handle[t])
          slots_distinct = 1'b0;
      end
    end
    release_pointers = u_release.u_handles.count <= 3'(FifoDepth) &&
        u_release.u_handles.write_ptr == slot_t'(u_release.u_handles.read_ptr
        + slot_t'(u_release.u_handles.count)) &&
        u_release.u_cells.count <= 3'(FifoDepth) &&
        u_release.u_cells.write_ptr == slot_t'(u_release.u_cells.read_ptr
        + slot_t'(u_release.u_cells.count));
  end

  // Audit sweep
  // A live frame not yet marked must still have its descriptor read ahead of it,
  // in the walk, in the request register or in flight with the cells it names.
  localparam logic [2:0] AuditWalk = 3'd1;  // state encoding of bnl_bufmgr_audit
  localparam logic [2:0] AuditDrain = 3'd2;
  localparam logic [2:0] AuditReclaim = 3'd3;
  localparam logic [2:0] AuditFinish = 3'd4;

  logic [NumCells-1:0] audit_pending;
  logic                marks_sound;
  logic                reclaim_sound;
  logic                audit_walking;
  logic                audit_draining;
  logic                audit_reclaiming;

  assign audit_walking = 3'(u_audit.state) == AuditWalk;
  assign audit_draining = 3'(u_audit.state) == AuditDrain;
  assign audit_reclaiming = 3'(u_audit.state) == AuditReclaim;

  always_comb begin
    audit_pending = '0;
    for (int h = 0; h < NumCells; h++) begin
      if (audit_walking && u_audit.walk_index <= (CellW + 1)'(h)) audit_pending[h] = 1'b1;
      if (desc_valid[TagAudit] && desc_handle[TagAudit] == cell_t'(h)) audit_pending[h] = 1'b1;
      for (int i = 0; i < AnswerDelay; i++) begin
        if (answer_valid[i] && answer_audit[i] && answer_handle[i] == cell_t'(h)
            && answer_stored[i] == stored_cells[h] && answer_stored_num[i] == stored_num_cells[h])
          audit_pending[h] = 1'b1;
      end
      if (resp_valid && resp_tag == TagW'(TagAudit) && resp_handle == cell_t'(h)
          && resp_stored_cells == stored_cells[h] && resp_stored_num == stored_num_cells[h])
        audit_pending[h] = 1'b1;
    end
    marks_sound = 1'b1;
    for (int h = 0; h < NumCells; h++) begin
      if (live_map[h] && (frame_of[h] & ~u_audit.mark_map) != '0) begin
        if (audit_reclaiming) marks_sound = 1'b0;
        if ((audit_walking || audit_draining) && !u_audit.tainted && !audit_pending[h])
          marks_sound = 1'b0;
      end
    end
  end

  // Found orphans stay orphans until they are freed, one word per stage.
  logic [NumCells-1:0] r1_map;
  logic [WordIndexW:0] sweep_word;

  assign sweep_word = u_audit.sweep_word;

  always_comb begin
    r1_map = '0;
    if (u_audit.r1_valid) r1_map[u_audit.r1_word*WordW+:WordW] = u_audit.r1_bits;
    reclaim_sound = ((r1_map | reclaim_map) & ~(held_done & ~live_cells)) == '0
        && reclaim_count == CountW'($countones(reclaim_bits)) &&
        (!reclaim_valid || reclaim_bits != '0) && sweep_word <= (WordIndexW + 1)'(NumWords);
    if (!audit_reclaiming) begin
      if (u_audit.r1_valid || reclaim_valid) reclaim_sound = 1'b0;
    end else if (sweep_word != (WordIndexW + 1)'(NumWords)) begin
      if (u_audit.r1_valid != (sweep_word != '0)) reclaim_sound = 1'b0;
      if (u_audit.r1_valid && (WordIndexW + 1)'(u_audit.r1_word) != sweep_word - 1'b1)
        reclaim_sound = 1'b0;
      if (reclaim_valid && (sweep_word < 2 || (WordIndexW + 1)'(reclaim_word) != sweep_word - 2))
        reclaim_sound = 1'b0;
    end else begin
      if (u_audit.drain_count > 2) reclaim_sound = 1'b0;
      if (u_audit.r1_valid && (u_audit.drain_count != 0
          || (WordIndexW + 1)'(u_audit.r1_word) != sweep_word - 1'b1))
        reclaim_sound = 1'b0;
      if (reclaim_valid && (u_audit.drain_count == 2
          || (WordIndexW + 1)'(reclaim_word)
          != sweep_word - 2 + (WordIndexW + 1)'(u_audit.drain_count)))
        reclaim_sound = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && !first_cycle) begin
      i_prefetch_pointers : assert (prefetch_pointers);
      i_prefetch_distinct : assert (prefetch_distinct);
      i_prefetch_room :
      assert (u_alloc.u_prefetch.count + 3'(u_alloc.u_finder.select_valid) <= 3'(FifoDepth));
      i_cells_accounted : assert ((free_map | prefetch_map | held_open | held_done) == '1);
      i_prefetch_apart : assert ((prefetch_map & (free_map | held_open | held_done)) == '0);
      i_open_apart : assert ((held_open & held_done) == '0);
      i_uncommitted : assert (uncommitted_map == (prefetch_map | held_open));
      i_frames_sound : assert (frames_sound);
      i_frames_disjoint : assert (frames_disjoint);
      i_release_room :
      assert (u_release.u_handles.count + 3'(u_owed.u_finder.select_valid) <= 3'(FifoDepth));
      i_release_pointers : assert (release_pointers);
      i_release_in_flight : assert (u_release.outstanding == 3'(release_in_flight));
      i_release_answer_room :
      assert ({1'b0, u_release.outstanding} + {1'b0, u_release.u_cells.count} <= 4'(FifoDepth));
      i_release_slots : assert (slots_releasing && slots_distinct);
      i_release_copies : assert (release_copies);
      i_answer_tag : assert (resp_tag == TagW'(TagRelease) || resp_tag == TagW'(TagAudit));
      i_audit_state : assert (3'(u_audit.state) <= AuditFinish);
      i_audit_in_flight : assert (u_audit.outstanding == 3'(audit_in_flight));
      i_audit_idle : assert (audit_walking || audit_draining || u_audit.outstanding == '0);
      i_audit_request : assert (audit_walking || !desc_valid[TagAudit]);
      i_walk_index : assert (u_audit.walk_index <= (CellW + 1)'(NumCells));
      i_reclaim_clean : assert (!audit_reclaiming || !u_audit.tainted);
      i_marks : assert (marks_sound);
      i_reclaim : assert (reclaim_sound);
    end
  end
`endif

  // PROPERTIES
  // The buffer manager checker states the same rules for simulation: a_conservation,
  // a_free_count, a_pick_free_cell and a_no_double_free for the counts and the free map,
  // a_commit_uncommitted, a_drop_frees_uncommitted and a_release_frees_committed for the
  // uncommitted map, a_release_not_owed for releases and a_reclaim_orphans_only for the
  // audit. Rules that need the ownership maps above exist only here.
  always_ff @(posedge clk) begin
    if (!rst && !first_cycle) begin
      a_conservation :
      assert ({1'b0, free_cells} + {1'b0, alloc_cells} == (CellCountW + 1)'(NumCells));
      a_free_count :
      assert (free_cells == cell_count_t'($countones(free_map)) + cell_count_t'(prefetched));
      a_alloc_count : assert (alloc_cells == cell_count_t'($countones(held_open | held_done)));
      a_free_not_held : assert ((free_map & (held_open | held_done)) == '0);
      a_pop_not_held : assert (!head_pop || (!held_open[head_cell] && !held_done[head_cell]));
      a_open_uncommitted : assert ((held_open & ~uncommitted_map) == '0);
      a_done_committed : assert ((held_done & uncommitted_map) == '0);
      a_release_frees_done : assert ((release_map & ~held_done) == '0);
      a_reclaim_frees_done : assert ((reclaim_map & ~held_done) == '0);
      a_reclaim_not_uncommitted : assert ((reclaim_map & uncommitted_map) == '0);
      a_reclaim_not_live : assert ((reclaim_map & live_cells) == '0);
      a_release_not_live : assert ((release_map & protected_cells) == '0);
      a_live_cells_held : assert (!live_outside_held);
      a_live_committed : assert ((live_map & ~held_done) == '0);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (!rst && !first_cycle) begin
      c_release : cover (release_done && release_map != '0);
      c_recovery_with_live_handles : cover (recover_ack != '0 && live_map != '0);
      c_two_frames_live : cover ($countones(live_map) >= 2);
`ifdef BNL_CELLS_INDUCTION
      c_orphan_reclaimed : cover (reclaim_valid && reclaim_bits != '0);
      c_sweep_finished : cover (3'(u_audit.state) == AuditFinish && live_map != '0);
`endif
    end
  end

endmodule
