// Line writer of one source: two-line gather buffer, cell allocation and frame records.
module bnl_bufmgr_writer
  import bnl_pkg::*;
#(
    parameter port_e Source = PORT_LAN_A
) (
    input  logic                                         clk,
    input  logic                                         rst,
    // WORDS OF THIS SOURCE
    input  logic                                         word_valid,
    input  logic       [           DataW-1:0]            word_data,
    input  logic       [          BytesW-1:0]            word_bytes,
    input  logic                                         word_first,
    input  logic                                         word_last,
    input  logic                                         word_drop,
    input  parse_t                                       word_parse,
    input  ts_t                                          word_time,
    input  port_mask_t                                   word_dest,
    output logic                                         room,
    // WRITE SLOT
    input  logic                                         turn,
    input  logic                                         cell_valid,
    input  cell_t                                        new_cell,
    input  logic                                         cells_exhausted,
    output logic                                         cell_pop,
    input  logic                                         record_room,
    output logic                                         line_write,
    output line_addr_t                                   line_addr,
    output logic       [    WordsPerLine-1:0][DataW-1:0] line_data,
    output logic                                         record_push,
    output frame_rec_t                                   record,
    output logic                                         drop_valid,
    output cell_t      [MaxCellsPerFrame-1:0]            drop_cells,
    output logic       [MaxCellsPerFrame-1:0]            drop_mask,
    output logic                                         no_buffer
);

  localparam int WordInLineW = $clog2(WordsPerLine);
  localparam int LineCountW = $clog2(MaxCellsPerFrame * LinesPerCell + 1);

  typedef struct packed {
    logic first;
    logic last;
    logic [WordInLineW-1:0] last_word;  // index of the last valid word
    logic drop;
    logic [LenW-1:0] length;
    parse_t parse;
    ts_t ingress_time;
    port_mask_t dest_mask;
  } line_meta_t;

  // GATHER BUFFER
  logic       [                 1:0]                              gather_full;
  line_meta_t [                 1:0]                              gather_meta;
  logic       [                 1:0][WordsPerLine-1:0][DataW-1:0] gather_data;
  logic                                                           fill_index;
  logic       [     WordInLineW-1:0]                              fill_word;
  logic       [            LenW-1:0]                              fill_length;
  logic       [            LenW-1:0]                              length_before;
  logic                                                           drain_index;
  logic                                                           closes_line;
  logic                                                           fill_index_next;
  logic       [                 1:0]                              gather_full_after_fill;

  // FRAME BEING DRAINED
  logic       [      LineCountW-1:0]                              frame_lines;
  cell_t      [MaxCellsPerFrame-1:0]                              frame_cells;
  logic       [   CellsInFrameW-1:0]                              frame_num_cells;
  logic                                                           frame_failed;
  logic                                                           frame_starved;

  // DRAIN DECISION
  line_meta_t                                                     meta;
  logic       [      LineCountW-1:0]                              lines_now;
  logic       [   CellsInFrameW-1:0]                              num_cells_now;
  logic                                                           failed_now;
  logic                                                           starved_now;
  logic                                                           need_cell;
  logic                                                           too_long;
  logic                                                           get_cell;
  logic                                                           starve;
  logic                                                           wait_cell;
  logic                                                           failed_after;
  logic                                                           good_end;
  logic                                                           take;
  cell_t      [MaxCellsPerFrame-1:0]                              cells_after;
  logic       [   CellsInFrameW-1:0]                              num_cells_after;
  cell_t                                                          line_cell;
  logic       [   CellsInFrameW-1:0]                              current_cell;

  // FILL SIDE
  assign closes_line = word_valid && (word_last || fill_word == WordInLineW'(WordsPerLine - 1));
  assign fill_index_next = fill_index ^ closes_line;

  always_comb begin
    gather_full_after_fill = gather_full;
    if (closes_line) gather_full_after_fill[fill_index] = 1'b1;
  end

  // A drain in this cycle is left out of the room, which costs one cycle of room
  // every eight and keeps the slot decision off this path.
  assign room = !gather_full_after_fill[fill_index_next];
  assign length_before = word_first ? '0 : fill_length;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_index  <= 1'b0;
      fill_word   <= '0;
      fill_length <= '0;
    end else if (word_valid) begin
      fill_index  <= fill_index_next;
      fill_word   <= closes_line ? '0 : fill_word + 1'b1;
      fill_length <= length_before + LenW'(DataBytes);
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      gather_data[fill_index][fill_word] <= word_data;
      if (fill_word == '0) begin
        gather_meta[fill_index].first <= word_first;
      end
      gather_meta[fill_index].last <= word_last;
      gather_meta[fill_index].last_word <= fill_word;
      gather_meta[fill_index].drop <= word_drop;
      gather_meta[fill_index].length <= length_before + LenW'(word_bytes);
      gather_meta[fill_index].parse <= word_parse;
      gather_meta[fill_index].ingress_time <= word_time;
      gather_meta[fill_index].dest_mask <= word_dest;
    end
  end

  // DRAIN DECISION
  assign meta = gather_meta[drain_index];
  assign lines_now = meta.first ? '0 : frame_lines;
  assign num_cells_now = meta.first ? '0 : frame_num_cells;
  assign failed_now = meta.first ? 1'b0 : frame_failed;
  assign starved_now = meta.first ? 1'b0 : frame_starved;

  assign need_cell = (lines_now[LineInCellW-1:0] == '0) && !failed_now;
  assign too_long = need_cell && (num_cells_now == CellsInFrameW'(MaxCellsPerFrame));
  assign get_cell = need_cell && !too_long && cell_valid;
  assign starve = need_cell && !too_long && !cell_valid && cells_exhausted;
  assign wait_cell = need_cell && !too_long && !cell_valid && !cells_exhausted;
  assign failed_after = failed_now || too_long || starve;
  assign good_end = meta.last && !failed_after && !meta.drop;
  assign take = turn && gather_full[drain_index] && !wait_cell && !(good_end && !record_room);

  always_comb begin
    cells_after = meta.first ? '0 : frame_cells;
    num_cells_after = num_cells_now;
    if (get_cell) begin
      for (int i = 0; i < MaxCellsPerFrame; i++) begin
        if (num_cells_now == CellsInFrameW'(i)) cells_after[i] = new_cell;
      end
      num_cells_after = num_cells_now + 1'b1;
    end
  end

  assign current_cell = (num_cells_now == '0) ? '0 : num_cells_now - 1'b1;
  always_comb begin
    line_cell = new_cell;
    if (!get_cell) begin
      for (int i = 0; i < MaxCellsPerFrame; i++) begin
        if (current_cell == CellsInFrameW'(i)) line_cell = frame_cells[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_index <= 1'b0;
      frame_lines <= '0;
      frame_num_cells <= '0;
      frame_failed <= 1'b0;
      frame_starved <= 1'b0;
    end else if (take) begin
      drain_index <= !drain_index;
      frame_lines <= lines_now + 1'b1;
      frame_num_cells <= num_cells_after;
      frame_failed <= failed_after;
      frame_starved <= starved_now || starve;
    end
  end

  always_ff @(posedge clk) begin
    if (take && get_cell) begin
      frame_cells <= cells_after;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      gather_full <= '0;
    end else begin
      gather_full <= gather_full_after_fill;
      if (take) gather_full[drain_index] <= 1'b0;
    end
  end

  // LINE WRITE
  assign cell_pop   = take && get_cell;
  assign line_write = take && !failed_after;
  assign line_addr  = {line_cell, lines_now[LineInCellW-1:0]};

  // Words past the end of the frame are written as zeros so that every stored
  // word carries a valid code.
  always_comb begin
    for (int w = 0; w < WordsPerLine; w++) begin
      line_data[w] = (WordInLineW'(w) <= meta.last_word) ? gather_data[drain_index][w] : '0;
    end
  end

  // FRAME END
  assign record_push = take && good_end;
  assign drop_valid  = take && meta.last && !good_end && (num_cells_after != '0);
  assign drop_cells  = cells_after;
  assign no_buffer   = take && meta.last && (starved_now || starve) && !meta.drop;

  always_comb begin
    for (int i = 0; i < MaxCellsPerFrame; i++) begin
      drop_mask[i] = CellsInFrameW'(i) < num_cells_after;
    end
  end

  always_comb begin
    record = '0;
    record.handle = cells_after[0];
    record.cells = cells_after;
    record.num_cells = num_cells_after;
    record.length = meta.length;
    record.src = Source;
    record.parse = meta.parse;
    record.ingress_time = meta.ingress_time;
    record.host_dest_mask = meta.dest_mask;
  end

endmodule
