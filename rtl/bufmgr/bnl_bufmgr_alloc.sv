// Free-cell bitmap, prefetch of free cells and the uncommitted-cell bitmap.
module bnl_bufmgr_alloc
  import bnl_pkg::*;
#(
    parameter  int WordW         = 32,
    localparam int NumWords      = NumCells / WordW,
    localparam int WordIndexW    = (NumWords > 1) ? $clog2(NumWords) : 1,
    localparam int CountW        = $clog2(WordW + 1),
    localparam int PrefetchDepth = 4,
    localparam int SpaceW        = $clog2(PrefetchDepth + 1)
) (
    input  logic                               clk,
    input  logic                               rst,
    // PREFETCHED CELLS
    output logic                               head_valid,
    output cell_t                              head_cell,
    input  logic                               head_pop,
    output logic                               exhausted,
    // CELLS OF A DROPPED FRAME (never stalls)
    input  logic                               drop_valid,
    input  cell_t       [MaxCellsPerFrame-1:0] drop_cells,
    input  logic        [MaxCellsPerFrame-1:0] drop_mask,
    // CELLS OF A RELEASED HANDLE
    input  logic                               release_valid,
    output logic                               release_ready,
    input  cell_t       [MaxCellsPerFrame-1:0] release_cells,
    input  logic        [MaxCellsPerFrame-1:0] release_mask,
    // CELLS NAMED BY A NEW DESCRIPTOR
    input  logic                               commit_valid,
    input  cell_t       [MaxCellsPerFrame-1:0] commit_cells,
    input  logic        [   CellsInFrameW-1:0] commit_num_cells,
    // ORPHANS FOUND BY THE AUDIT
    input  logic                               reclaim_valid,
    input  logic        [      WordIndexW-1:0] reclaim_word,
    input  logic        [           WordW-1:0] reclaim_bits,
    input  logic        [          CountW-1:0] reclaim_count,
    // STATE
    output logic        [        NumCells-1:0] free_map,
    output logic        [        NumCells-1:0] uncommitted_map,
    output logic        [        NumCells-1:0] committed_now,
    output logic        [        NumCells-1:0] returned_now,
    output logic        [        NumCells-1:0] picked_now,
    output logic        [          SpaceW-1:0] prefetched,
    output cell_count_t                        free_cells,
    output cell_count_t                        alloc_cells
);


  logic                               pick_valid;
  cell_t                              pick_cell;
  logic        [          SpaceW-1:0] prefetch_count;
  logic        [          SpaceW-1:0] prefetch_space;
  logic                               prefetch_empty;
  logic                               return_valid;
  cell_t       [MaxCellsPerFrame-1:0] return_cells;
  logic        [MaxCellsPerFrame-1:0] return_mask;
  logic        [   CellsInFrameW-1:0] return_count;
  logic        [        NumCells-1:0] reclaim_map;
  cell_count_t                        back_count;
  cell_count_t                        free_kept;
  cell_count_t                        free_popped;
  cell_count_t                        alloc_kept;
  cell_count_t                        alloc_popped;

  // FIND FIRST FREE CELL
  bnl_bufmgr_finder #(
      .Width (NumCells),
      .WordW (WordW),
      .SpaceW(SpaceW)
  ) u_finder (
      .clk       (clk),
      .rst       (rst),
      .bits      (free_map),
      .space     (prefetch_space),
      .pick_valid(pick_valid),
      .pick_index(pick_cell)
  );

  assign prefetch_space = SpaceW'(PrefetchDepth) - prefetch_count;
  assign prefetched = prefetch_count;

  // PREFETCH FIFO
  bnl_bufmgr_fifo #(
      .Width(CellW),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst      (rst),
      .clear    (1'b0),
      .push     (pick_valid),
      .push_data(pick_cell),
      .pop      (head_pop),
      .head     (head_cell),
      .empty    (prefetch_empty),
      .count    (prefetch_count),
      /* verilator lint_off PINCONNECTEMPTY */  // entries are only watched in the hand-over FIFO
      .entries  (),
      .occupied ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head_valid = !prefetch_empty;
  assign exhausted = (free_cells == '0);

  // RETURN SELECT
  // A dropped frame comes from a write slot and cannot wait, so it goes first.
  assign release_ready = !drop_valid;
  assign return_valid = drop_valid || release_valid;
  assign return_cells = drop_valid ? drop_cells : release_cells;
  assign return_mask = !return_valid ? '0 : drop_valid ? drop_mask : release_mask;

  always_comb begin
    return_count = '0;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      return_count = return_count + CellsInFrameW'(return_mask[i]);
    end
  end

  // DECODED UPDATES
  always_comb begin
    picked_now = '0;
    returned_now = '0;
    committed_now = '0;
    reclaim_map = '0;
    if (pick_valid) picked_now[pick_cell] = 1'b1;
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      if (return_mask[i]) returned_now[return_cells[i]] = 1'b1;
      if (commit_valid && CellsInFrameW'(i) < commit_num_cells) begin
        committed_now[commit_cells[i]] = 1'b1;
      end
    end
    if (reclaim_valid) reclaim_map[reclaim_word*WordW+:WordW] = reclaim_bits;
  end

  // COUNTS WITH AND WITHOUT A POP
  // The pop comes late from the line writers, so both sums are formed from
  // registers and the pop only picks one. A pop needs a prefetched cell, which
  // free_cells includes, so free_popped never wraps.
  assign back_count = cell_count_t'(return_count) +
      (reclaim_valid ? cell_count_t'(reclaim_count) : '0);
  assign free_kept = free_cells + back_count;
  assign free_popped = (free_cells - 1'b1) + back_count;
  assign alloc_kept = alloc_cells - back_count;
  assign alloc_popped = (alloc_cells + 1'b1) - back_count;

  // BITMAPS AND COUNTS
  always_ff @(posedge clk) begin
    if (rst) begin
      free_map <= '1;
      uncommitted_map <= '0;
      free_cells <= cell_count_t'(NumCells);
      alloc_cells <= '0;
    end else begin
      free_map <= (free_map & ~picked_now) | returned_now | reclaim_map;
      uncommitted_map <= (uncommitted_map | picked_now) & ~committed_now & ~returned_now;
      free_cells <= head_pop ? free_popped : free_kept;
      alloc_cells <= head_pop ? alloc_popped : alloc_kept;
    end
  end

endmodule
