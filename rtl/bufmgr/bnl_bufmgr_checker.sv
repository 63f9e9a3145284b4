// Invariants of the shared buffer manager, bound into bnl_bufmgr for simulation.
module bnl_bufmgr_checker
  import bnl_pkg::*;
#(
    parameter  int PrefetchCountW = 3,
    parameter  int OutstandingW   = 3,
    parameter  int FifoDepth      = 4,
    parameter  int WordW          = 32,
    localparam int FifoCountW     = $clog2(FifoDepth + 1),
    localparam int ReclaimCountW  = $clog2(WordW + 1),
    localparam int FreeingW       = CellW + 1 + MaxCellsPerFrame * CellW + CellsInFrameW
) (
    input logic                                           clk,
    input logic                                           rst,
    // CELL STATE
    input logic        [      NumCells-1:0]               free_map,
    input logic        [      NumCells-1:0]               uncommitted_map,
    input logic        [      NumCells-1:0]               picked_now,
    input logic        [      NumCells-1:0]               returned_now,
    input cell_count_t                                    free_cells,
    input cell_count_t                                    alloc_cells,
    input logic        [PrefetchCountW-1:0]               prefetched,
    input logic                                           drop_valid,
    input logic                                           reclaim_valid,
    input logic        [      NumCells-1:0]               reclaim_map,
    input logic        [      NumCells-1:0]               mark_map,
    input logic                                           audit_reclaiming,
    input logic        [      NumCells-1:0]               emptied,
    input logic                                           recover_clearing,
    input logic        [      NumCells-1:0]               recover_keep,
    input logic                                           starve_drop,
    input logic                                           poison_drop,
    input logic        [  OutstandingW-1:0]               audit_outstanding,
    // PIPELINES BEHIND THE COUNTS
    input cell_t       [     FifoDepth-1:0]               prefetch_entries,
    input logic        [     FifoDepth-1:0]               prefetch_occupied,
    input logic                                           finder_selected,
    input logic                                           audit_walking,
    input logic                                           audit_draining,
    input logic                                           audit_tainted,
    input logic                                           audit_request,
    input logic                                           audit_found,
    input logic                                           audit_sweeping,
    input logic        [              31:0]               audit_interval,
    input logic        [         WordW-1:0]               reclaim_bits,
    input logic        [ ReclaimCountW-1:0]               reclaim_count,
    input logic        [  OutstandingW-1:0]               release_outstanding,
    input logic        [    FifoCountW-1:0]               release_cells_count,
    input cell_t       [     FifoDepth-1:0]               release_handles,
    input logic        [     FifoDepth-1:0]               release_handles_held,
    input logic        [     FifoDepth-1:0][FreeingW-1:0] release_freeing,
    input logic        [     FifoDepth-1:0]               release_freeing_held,
    input logic        [      NumCells-1:0]               pending_map,
    input logic                                           release_done,
    input cell_t                                          release_done_handle,
    // HANDLE STATE
    input logic        [      NumPorts-1:0][NumCells-1:0] owed_map,
    input logic        [      NumCells-1:0]               releasing_map,
    input logic        [      NumCells-1:0]               live_map,
    input logic                                           stage_valid,
    input cell_t                                          stage_handle,
    input desc_t                                          stage_desc,
    input port_mask_t                                     stage_owed,
    input logic        [      NumPorts-1:0]               reader_clear_valid,
    input cell_t       [      NumPorts-1:0]               reader_clear_handle,
    input port_mask_t                                     flush_clear_valid,
    input cell_t       [      NumPorts-1:0]               flush_clear_handle,
    // HANDSHAKES
    input logic                                           rec_valid,
    input logic                                           rec_ready,
    input frame_rec_t                                     rec_payload,
    input logic                                           enq_valid,
    input logic                                           enq_ready,
    input enqueue_t                                       enq_payload,
    input logic                                           wr_valid,
    input port_e                                          wr_source,
    input port_mask_t                                     wr_room,
    input logic        [      NumPorts-1:0]               rd_valid,
    input logic        [      NumPorts-1:0]               rd_ready,
    input logic        [      NumPorts-1:0][   DataW-1:0] rd_data,
    input logic        [      NumPorts-1:0]               rd_last
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  logic [NumCells-1:0] any_owed;
  logic [NumCells-1:0] committed_cells;

  always_comb begin
    any_owed = '0;
    for (int p = 0; p < NumPorts; p++) any_owed = any_owed | owed_map[p];
    committed_cells = '0;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      if (CellsInFrameW'(i) < stage_desc.num_cells) committed_cells[stage_desc.cells[i]] = 1'b1;
    end
  end

  // CONSERVATION
  a_conservation :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      int'(free_cells) + int'(alloc_cells) == NumCells);

  a_free_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on) int'(free_cells) == $countones(
      free_map
  ) + int'(prefetched));

  a_free_committed_disjoint :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      (free_map & uncommitted_map) == '0);

  // PREFETCHED CELLS
  logic [NumCells-1:0] prefetch_map;
  logic                prefetch_repeated;

  always_comb begin
    prefetch_map = '0;
    prefetch_repeated = 1'b0;
    for (int k = 0; k < FifoDepth; k++) begin
      if (prefetch_occupied[k]) begin
        if (prefetch_map[prefetch_entries[k]]) prefetch_repeated = 1'b1;
        prefetch_map[prefetch_entries[k]] = 1'b1;
      end
    end
  end

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      int'(prefetched) + int'(finder_selected) <= FifoDepth);

  // Every cell neither free nor prefetched is held by a writer or a frame.
  a_alloc_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on) int'(alloc_cells) == $countones(
      ~free_map & ~prefetch_map
  ));

  a_prefetch_cells :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !prefetch_repeated && (prefetch_map & (free_map | ~uncommitted_map)) == '0);

  // ALLOCATION AND FREEING
  a_pick_free_cell :
  assert property (@(posedge clk) disable iff (rst || !checks_on) (picked_now & ~free_map) == '0);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (rst || !checks_on) (returned_now & free_map) == '0);

  a_drop_frees_uncommitted :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      drop_valid |-> (returned_now & ~uncommitted_map) == '0);

  a_release_frees_committed :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !drop_valid |-> (returned_now & uncommitted_map) == '0);

  a_release_not_owed :
  assert property (@(posedge clk) disable iff (rst || !checks_on) (returned_now & any_owed) == '0);

  a_reclaim_orphans_only :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      reclaim_valid |-> (reclaim_map & (free_map | uncommitted_map | live_map | mark_map)) == '0);

  a_reclaim_after_marks :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      audit_reclaiming |-> audit_outstanding == '0);

  // LEAK AUDIT
  // Reads are in flight only while the walk runs or drains, and a sweep that met
  // an unreadable live descriptor never reclaims.
  a_audit_idle :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !audit_walking && !audit_draining |-> audit_outstanding == '0);

  a_audit_request :
  assert property (@(posedge clk) disable iff (rst || !checks_on) audit_request |-> audit_walking);

  a_reclaim_untainted :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      audit_reclaiming |-> !audit_tainted);

  a_reclaim_in_sweep :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      audit_found || reclaim_valid |-> audit_reclaiming);

  a_reclaim_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      reclaim_valid |-> int'(reclaim_count) == $countones(
      reclaim_bits
  ) && reclaim_bits != '0);

  // SWEEP SPACING
  // With the interval unchanged since the previous sweep ended, the wait lasts
  // one cycle more than the interval. After a reset a sweep starts at once.
  logic [32:0] wait_cycles;
  logic [31:0] interval_last;
  logic        interval_steady;
  logic        sweep_seen;
  logic        sweeping_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_cycles <= '0;
      interval_last <= audit_interval;
      interval_steady <= 1'b1;
      sweep_seen <= 1'b0;
      // The audit takes its reset a cycle after the checker, so a sweep can
      // start as the reset arrives. It is not taken for a start.
      sweeping_last <= 1'b1;
    end else begin
      interval_last <= audit_interval;
      sweeping_last <= audit_sweeping;
      if (audit_sweeping) begin
        wait_cycles <= '0;
        interval_steady <= 1'b1;
        sweep_seen <= 1'b1;
      end else begin
        wait_cycles <= wait_cycles + 1'b1;
        if (audit_interval != interval_last) interval_steady <= 1'b0;
      end
    end
  end

  a_sweep_spacing :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      audit_sweeping && !sweeping_last && interval_steady |->
      wait_cycles == (sweep_seen ? {1'b0, interval_last} + 1'b1 : 33'd1));

  // Every cell of a live frame is marked before the audit frees anything.
  cell_t [NumCells-1:0][MaxCellsPerFrame-1:0] frame_cells;
  logic  [NumCells-1:0][   CellsInFrameW-1:0] frame_num_cells;
  logic                                       live_cell_unmarked;

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      frame_cells[stage_handle] <= stage_desc.cells;
      frame_num_cells[stage_handle] <= stage_desc.num_cells;
    end
  end

  always_comb begin
    live_cell_unmarked = 1'b0;
    if (audit_reclaiming) begin
      for (int h = 0; h < NumCells; h++) begin
        for (int i = 0; i < MaxCellsPerFrame; i++) begin
          if (live_map[h] && CellsInFrameW'(i) < frame_num_cells[h]
              && !mark_map[frame_cells[h][i]]) begin
            live_cell_unmarked = 1'b1;
          end
        end
      end
    end
  end

  a_live_frames_marked :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      audit_reclaiming |-> !live_cell_unmarked);

  // LIVE FRAMES
  // Nothing frees a cell of a live frame but that frame's own release. The cells
  // are gathered only in cycles that free some, to keep the simulation fast.
  logic                live_frames_checked;
  logic [NumCells-1:0] live_cells;

  assign live_frames_checked = reclaim_valid || (!drop_valid && returned_now != '0);

  always_comb begin
    live_cells = '0;
    if (live_frames_checked) begin
      for (int h = 0; h < NumCells; h++) begin
        for (int i = 0; i < MaxCellsPerFrame; i++) begin
          if (live_map[h] && !(release_done && release_done_handle == cell_t'(h))
              && CellsInFrameW'(i) < frame_num_cells[h]) begin
            live_cells[frame_cells[h][i]] = 1'b1;
          end
        end
      end
    end
  end

  a_live_cells_allocated :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      live_frames_checked |-> (live_cells & (free_map | uncommitted_map)) == '0);

  a_release_spares_live :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !drop_valid |-> (returned_now & live_cells) == '0);

  a_reclaim_spares_live :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      reclaim_valid |-> (reclaim_map & live_cells) == '0);

  // RELEASE PIPELINE
  logic  [NumCells-1:0] release_map;
  logic                 release_repeated;
  cell_t                freeing_handle;

  always_comb begin
    release_map = '0;
    release_repeated = 1'b0;
    for (int k = 0; k < FifoDepth; k++) begin
      if (release_handles_held[k]) begin
        if (release_map[release_handles[k]]) release_repeated = 1'b1;
        release_map[release_handles[k]] = 1'b1;
      end
      freeing_handle = release_freeing[k][FreeingW-1-:CellW];
      if (release_freeing_held[k]) begin
        if (release_map[freeing_handle]) release_repeated = 1'b1;
        release_map[freeing_handle] = 1'b1;
      end
    end
  end

  a_release_room :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      int'(release_outstanding) + int'(release_cells_count) <= FifoDepth);

  a_release_handles :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !release_repeated && (release_map & (~releasing_map | pending_map)) == '0);

  // OWED MASKS
  a_commit_uncommitted :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      stage_valid |-> uncommitted_map[stage_handle] && !live_map[stage_handle]
      && (committed_cells & ~uncommitted_map) == '0 && committed_cells[stage_handle]);

  // Sets reach the masks two cycles after the commit stage, through the owed
  // masks' request stage.
  for (genvar p = 0; p < NumPorts; p++) begin : g_owed
    a_owed_set_at_commit :
    assert property (@(posedge clk) disable iff (rst || !checks_on) (owed_map[p] & ~$past(
        owed_map[p]
    )) == '0 || ($past(
        stage_valid, 2
    ) && $past(
        stage_owed[p], 2
    ) && (owed_map[p] & ~$past(
        owed_map[p]
    )) == (NumCells'(1) << $past(
        stage_handle, 2
    ))));
  end

  // Each owed bit is cleared exactly once, by whoever holds the handle for that
  // port, so a clear of a bit that is already clear means a lost claim.
  for (genvar p = 0; p < NumPorts; p++) begin : g_clear
    a_reader_clears_owed_bit :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        reader_clear_valid[p] |-> owed_map[p][reader_clear_handle[p]]);

    a_flush_clears_owed_bit :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        flush_clear_valid[p] |-> owed_map[p][flush_clear_handle[p]]);

    a_one_clear_per_handle :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        !(reader_clear_valid[p] && flush_clear_valid[p]
          && reader_clear_handle[p] == flush_clear_handle[p]));
  end

  a_releasing_not_owed :
  assert property (@(posedge clk) disable iff (rst || !checks_on) (releasing_map & any_owed) == '0);

  // HANDSHAKES
  a_rec_stable :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_payload
  ));

  a_enq_stable :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      enq_valid && !enq_ready |=> enq_valid && $stable(
      enq_payload
  ));

  port_mask_t room_before;

  always_ff @(posedge clk) room_before <= wr_room;

  a_wr_room :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      wr_valid |-> room_before[wr_source]);

  for (genvar p = 0; p < NumPorts; p++) begin : g_rd
    a_rd_stable :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        rd_valid[p] && !rd_ready[p]
        |=> rd_valid[p] && $stable(
        rd_data[p]
    ) && $stable(
        rd_last[p]
    ));
  end

  // COVER POINTS
  c_two_ports_clear_one_handle :
  cover property (@(posedge clk) disable iff (rst || !checks_on)
      reader_clear_valid[0] && reader_clear_valid[1]
      && reader_clear_handle[0] == reader_clear_handle[1]
      || reader_clear_valid[0] ##1 reader_clear_valid[1]
      && reader_clear_handle[1] == $past(
      reader_clear_handle[0]
  ));

  c_several_masks_empty :
  cover property (@(posedge clk) disable iff (rst || !checks_on) $countones(emptied) > 1);

  c_recovery_keeps_handles :
  cover property (@(posedge clk) disable iff (rst || !checks_on)
      recover_clearing && recover_keep != '0);

  c_frame_without_cell :
  cover property (@(posedge clk) disable iff (rst || !checks_on) starve_drop);

  c_poisoned_handle_dropped :
  cover property (@(posedge clk) disable iff (rst || !checks_on) poison_drop);

  c_orphans_reclaimed :
  cover property (@(posedge clk) disable iff (rst || !checks_on) reclaim_valid);

endmodule
