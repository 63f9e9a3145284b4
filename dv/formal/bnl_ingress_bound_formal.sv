// Formal harness: port ingress FIFO bound with the real arbiter and line writers under any host load.
module bnl_ingress_bound_formal
  import bnl_pkg::*;
#(
    parameter int TakePeriod = 10,  // decision pipeline takes a waiting record this often on average
    parameter int TakeLimit = 20,  // and never later than this
    parameter int FillBound = 8,  // words a port FIFO may hold as seen by the core
    parameter int GapCycles = 2,  // idle port cycles between two frames of a port
    localparam int FifoDepth = 16,
    localparam int FillW = $clog2(FifoDepth + 1),
    localparam int FrameWords = 8,  // a 64-byte frame without its FCS
    localparam int WordW = $clog2(FrameWords),
    // A port word costs 11 credits and a core cycle gives 3, so a port cycle is
    // taken as 3.67 core cycles, slightly shorter than the real 3.68. The bucket
    // holds less than two words, so a port never writes a burst.
    localparam int CreditPerCycle = 3,
    localparam int CreditPerWord = 11,
    localparam int CreditGap = CreditPerWord * GapCycles,
    localparam int CreditTop = CreditGap + CreditPerWord + CreditPerCycle - 1,
    localparam int CreditW = $clog2(CreditTop + 1),
    localparam int RecordDepth = 4,
    localparam int RecordHoldLevel = 2,
    localparam int RecordCountW = $clog2(RecordDepth + 1),
    localparam int TakeW = $clog2(TakeLimit + 1),
    localparam int SlotW = $clog2(CalendarSlots),
    localparam int LineWordW = $clog2(WordsPerLine),
    localparam int LineCountW = 3
) (
    input logic                    clk,
    input logic                    rst,
    // PORTS
    input logic     [NumXgmii-1:0] port_write,  // MAC writes a word when its rate allows
    // HOST CHANNEL, UNCONSTRAINED
    input logic                    host_valid,
    input rx_word_t                host_word,
    input logic                    sup_valid,
    input rx_word_t                sup_word,
    // PARSER DROPS AND DECISION PIPELINE
    input logic                    parse_drop,
    input logic                    record_take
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

  // FRAME WORDS
  // Every port frame has FrameWords full words, so a word follows from its
  // position in the frame.
  function automatic rx_word_t frame_word(input logic [WordW-1:0] position);
    frame_word = '0;
    frame_word.bytes = BytesW'(DataBytes);
    frame_word.first = (position == '0);
    frame_word.last = (position == WordW'(FrameWords - 1));
  endfunction

  // PORT SOURCES
  // Each port writes good 64-byte frames at most at line rate: one word per
  // port cycle, and GapCycles idle port cycles after each last word. The FIFO
  // keeps only the count, because the frames have a fixed length.
  logic     [NumXgmii-1:0][CreditW-1:0] credit;
  logic     [NumXgmii-1:0][  WordW-1:0] write_word;
  logic     [NumXgmii-1:0][  WordW-1:0] read_word;
  logic     [NumXgmii-1:0][  FillW-1:0] fill;
  logic     [NumXgmii-1:0]              write_last;
  logic     [NumXgmii-1:0]              port_pop;
  logic     [NumXgmii-1:0]              port_valid;
  rx_word_t [NumXgmii-1:0]              port_word;
  logic     [NumXgmii-1:0]              port_ready;
  logic     [NumXgmii-1:0]              head_valid;
  rx_word_t [NumXgmii-1:0]              head_word;
  logic     [NumXgmii-1:0]              head_pop;

  // The credit is kept CreditGap above the port's real balance, so that a last
  // word can take its idle port cycles in advance.
  logic     [NumXgmii-1:0][CreditW-1:0] credit_spent;
  logic     [NumXgmii-1:0][  CreditW:0] credit_next;

  always_comb begin
    for (int p = 0; p < NumXgmii; p++) begin
      write_last[p]   = (write_word[p] == WordW'(FrameWords - 1));
      credit_spent[p] = credit[p];
      if (port_write[p]) begin
        credit_spent[p] = write_last[p] ? credit[p] - CreditW'(CreditGap + CreditPerWord)
            : credit[p] - CreditW'(CreditPerWord);
      end
      credit_next[p] = {1'b0, credit_spent[p]} + (CreditW + 1)'(CreditPerCycle);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumXgmii; p++) begin
      if (!rst && port_write[p]) assume (credit[p] >= CreditW'(CreditGap + CreditPerWord));
    end
  end

  for (genvar p = 0; p < NumXgmii; p++) begin : g_source
    assign port_valid[p] = (fill[p] != '0);
    assign port_pop[p]   = port_ready[p] && port_valid[p];

    always_ff @(posedge clk) begin
      if (rst) begin
        credit[p] <= CreditW'(CreditTop);
        write_word[p] <= '0;
        read_word[p] <= '0;
        fill[p] <= '0;
      end else begin
        credit[p] <= (credit_next[p] > (CreditW + 1)'(CreditTop)) ? CreditW'(CreditTop)
            : credit_next[p][CreditW-1:0];
        if (port_write[p]) write_word[p] <= write_word[p] + 1'b1;
        if (port_pop[p]) read_word[p] <= read_word[p] + 1'b1;
        fill[p] <= fill[p] + FillW'(port_write[p]) - FillW'(port_pop[p]);
      end
    end

    assign port_word[p] = frame_word(read_word[p]);

    // the unit's input slot between the FIFO and the arbiter
    bnl_ingress_slot u_slot (
        .clk      (clk),
        .rst      (rst),
        .flush    (1'b0),
        .in_valid (port_valid[p]),
        .in_word  (port_word[p]),
        .in_ready (port_ready[p]),
        .out_valid(head_valid[p]),
        .out_word (head_word[p]),
        .out_ready(head_pop[p])
    );
  end

  // DESIGN UNDER PROOF
  // The host and supervision words enter the arbiter free, without their
  // slots, which covers every sequence that a slot can pass on.
  logic       host_ready;
  logic       sup_ready;
  port_mask_t room;
  logic       records_high;
  logic       grant_valid;
  port_e      grant_source;
  rx_word_t   grant_word;

  bnl_ingress_arb u_arb (
      .clk         (clk),
      .rst         (rst),
      .port_valid  (head_valid),
      .port_word   (head_word),
      .port_ready  (head_pop),
      .host_valid  (host_valid),
      .host_word   (host_word),
      .host_ready  (host_ready),
      .sup_valid   (sup_valid),
      .sup_word    (sup_word),
      .sup_ready   (sup_ready),
      .link_good   ('1),
      .room        (room),
      .records_high(records_high),
      .time_busy   ('0),
      .grant_valid (grant_valid),
      .grant_source(grant_source),
      .grant_word  (grant_word)
  );

  // PARSER DELAY
  // The parser passes each granted word to the line writers two cycles later.
  // Besides the error flag it may drop any frame at its last word.
  logic     [1:0] pipe_valid;
  port_e    [1:0] pipe_source;
  rx_word_t [1:0] pipe_word;
  logic           wr_drop;

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[0], grant_valid};
    end
  end

  always_ff @(posedge clk) begin
    pipe_source <= {pipe_source[0], grant_source};
    pipe_word   <= {pipe_word[0], grant_word};
  end

  assign wr_drop = pipe_word[1].last && (pipe_word[1].error || parse_drop);

  // WRITE CALENDAR
  logic [   SlotW-1:0] slot;
  logic [NumPorts-1:0] write_turn;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  always_comb begin
    write_turn = '0;
    if (!slot[0]) write_turn[slot[SlotW-1:1]] = 1'b1;
  end

  // LINE WRITERS
  // Cells are always at hand, as the allocator keeps its prefetch FIFO full
  // until the buffer runs out, and a writer that finds none drops its frame.
  logic  [NumPorts-1:0] record_push;
  logic                 record_room;
  cell_t                new_cell;

  assign new_cell = '0;

  for (genvar s = 0; s < NumPorts; s++) begin : g_writer
    /* verilator lint_off PINCONNECTEMPTY */
    bnl_bufmgr_writer #(
        .Source(port_e'(s))
    ) u_writer (
        .clk            (clk),
        .rst            (rst),
        .word_valid     (pipe_valid[1] && (pipe_source[1] == port_e'(s))),
        .word_data      (pipe_word[1].data),
        .word_bytes     (pipe_word[1].bytes),
        .word_first     (pipe_word[1].first),
        .word_last      (pipe_word[1].last),
        .word_drop      (wr_drop),
        .word_parse     ('0),
        .word_time      ('0),
        .word_dest      ('0),
        .room           (room[s]),
        .turn           (write_turn[s]),
        .cell_valid     (1'b1),
        .new_cell       (new_cell),
        .cells_exhausted(1'b0),
        .cell_pop       (),
        .record_room    (record_room),
        .line_write     (),
        .line_addr      (),
        .line_data      (),
        .record_push    (record_push[s]),
        .record         (),
        .drop_valid     (),
        .drop_cells     (),
        .drop_mask      (),
        .no_buffer      ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // RECORD QUEUE AND DECISION PIPELINE
  // The pipeline may take a record in any cycle. While records wait it falls
  // behind one take per TakePeriod cycles by less than TakeLimit - TakePeriod
  // cycles, so a single record can wait up to TakeLimit cycles.
  logic [RecordCountW-1:0] record_count;
  logic [       TakeW-1:0] record_late;
  logic                    record_pop;

  assign record_room  = (record_count < RecordCountW'(RecordDepth));
  assign records_high = (record_count >= RecordCountW'(RecordHoldLevel));
  assign record_pop   = record_take && (record_count != '0);

  always_ff @(posedge clk) begin
    if (!rst && record_count != '0 && record_late >= TakeW'(TakeLimit - 1)) assume (record_take);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      record_count <= '0;
      record_late  <= '0;
    end else begin
      record_count <= record_count + RecordCountW'(|record_push) - RecordCountW'(record_pop);
      if (record_count == '0) begin
        record_late <= '0;
      end else if (record_pop) begin
        record_late <= (record_late >= TakeW'(TakePeriod - 1)) ?
            record_late + 1'b1 - TakeW'(TakePeriod) : '0;
      end else begin
        record_late <= record_late + 1'b1;
      end
    end
  end

  // PROPERTIES
  // The count has room past FifoDepth, so a bound below it is seen before the
  // model could wrap.
  for (genvar p = 0; p < NumXgmii; p++) begin : g_bound
    always_comb begin
      if (!rst) a_fill_bound : assert (fill[p] <= FillW'(FillBound));
    end
  end

  always_comb begin
    if (!rst) a_one_push : assert ((record_push & (record_push - 1'b1)) == '0);
  end

  // INVARIANTS
  // These strengthen the bound for induction. Each source's words in flight are
  // followed from the line writer back to the arbiter: the word at the writer,
  // the word in the first parser stage and the word just granted.
  logic [NumPorts-1:0]                 at_writer;
  logic [NumPorts-1:0]                 at_parse;
  logic [NumPorts-1:0]                 at_grant;
  logic [NumPorts-1:0][ LineWordW-1:0] line_writer;
  logic [NumPorts-1:0][ LineWordW-1:0] line_parse;
  logic [NumPorts-1:0][ LineWordW-1:0] line_grant;
  logic [NumPorts-1:0]                 parse_closes;
  logic [NumPorts-1:0]                 grant_closes;
  logic [NumPorts-1:0][LineCountW-1:0] lines_held;

  for (genvar s = 0; s < NumPorts; s++) begin : g_flight
    assign at_writer[s] = pipe_valid[1] && (pipe_source[1] == port_e'(s));
    assign at_parse[s] = pipe_valid[0] && (pipe_source[0] == port_e'(s));
    assign at_grant[s] = grant_valid && (grant_source == port_e'(s));

    // position in the gather line after each word in flight lands
    assign line_writer[s] = !at_writer[s] ? g_writer[s].u_writer.fill_word
        : g_writer[s].u_writer.closes_line ? '0 : g_writer[s].u_writer.fill_word + 1'b1;
    assign parse_closes[s] = pipe_word[0].last || (line_writer[s] == LineWordW'(WordsPerLine - 1));
    assign line_parse[s] = !at_parse[s] ? line_writer[s]
        : parse_closes[s] ? '0 : line_writer[s] + 1'b1;
    assign grant_closes[s] = grant_word.last || (line_parse[s] == LineWordW'(WordsPerLine - 1));
    assign line_grant[s] = !at_grant[s] ? line_parse[s]
        : grant_closes[s] ? '0 : line_parse[s] + 1'b1;

    // full lines, lines closed by words in flight and the open line
    assign lines_held[s] = LineCountW'(g_writer[s].u_writer.gather_full[0])
        + LineCountW'(g_writer[s].u_writer.gather_full[1])
        + LineCountW'(at_writer[s] && g_writer[s].u_writer.closes_line)
        + LineCountW'(at_parse[s] && parse_closes[s])
        + LineCountW'(at_grant[s] && grant_closes[s])
        + LineCountW'(line_grant[s] != '0);

    always_comb begin
      if (!rst) begin
        a_parse_closes : assert (!at_parse[s] || u_arb.check_closes == parse_closes[s]);
        a_grant_closes : assert (!at_grant[s] || u_arb.grant_closes == grant_closes[s]);
        a_line_pos : assert (u_arb.line_pos[s] == line_grant[s]);
        a_lines_held : assert (lines_held[s] <= LineCountW'(2));
        a_gather_order :
        assert ((g_writer[s].u_writer.fill_index == g_writer[s].u_writer.drain_index)
            ? (g_writer[s].u_writer.gather_full[0] == g_writer[s].u_writer.gather_full[1])
            : (g_writer[s].u_writer.gather_full[g_writer[s].u_writer.drain_index]
            && !g_writer[s].u_writer.gather_full[g_writer[s].u_writer.fill_index]));
        a_gather_free :
        assert (!g_writer[s].u_writer.gather_full[g_writer[s].u_writer.fill_index]
            || g_writer[s].u_writer.fill_word == '0);
      end
    end
  end

  always_comb begin
    if (!rst) begin
      a_check_valid : assert (u_arb.check_valid == pipe_valid[0]);
      a_check_source : assert (!pipe_valid[0] || u_arb.check_source == pipe_source[0]);
      a_record_count : assert (record_count <= RecordCountW'(RecordDepth));
      a_record_late : assert (record_late <= TakeW'(TakeLimit - 1));
    end
  end

  // HOST SHARE OF THE RECORD QUEUE
  // Because the host is held from the hold level on, its queued records and
  // its last lines still on the way never take all four places.
  logic [ RecordDepth-1:0] record_host;  // host flag per queued record, oldest in bit 0
  logic [RecordCountW-1:0] host_queued;
  logic [RecordCountW-1:0] host_pending;
  logic [RecordCountW-1:0] push_place;

  assign push_place = record_count - RecordCountW'(record_pop);

  always_ff @(posedge clk) begin
    if (rst) begin
      record_host <= '0;
    end else begin
      record_host <= record_pop ? (record_host >> 1) : record_host;
      if (record_push[PORT_HOST]) record_host[push_place] <= 1'b1;
    end
  end

  always_comb begin
    host_queued = '0;
    for (int r = 0; r < RecordDepth; r++) host_queued += RecordCountW'(record_host[r]);
    host_pending = RecordCountW'(at_writer[PORT_HOST] && pipe_word[1].last)
        + RecordCountW'(at_parse[PORT_HOST] && pipe_word[0].last)
        + RecordCountW'(at_grant[PORT_HOST] && grant_word.last);
    for (int i = 0; i < 2; i++) begin
      host_pending += RecordCountW'(g_writer[PORT_HOST].u_writer.gather_full[i]
          && g_writer[PORT_HOST].u_writer.gather_meta[i].last);
    end
  end

  always_comb begin
    if (!rst) begin
      a_record_host_queued : assert ((record_host >> record_count) == '0);
      a_host_places : assert (host_queued + host_pending <= RecordCountW'(RecordDepth - 1));
    end
  end

  // Ports carry whole frames of FrameWords words, so the frame position of
  // every word follows from the count of words read. The words in a port's
  // slot have been read from its FIFO but not yet granted.
  logic [NumXgmii-1:0][WordW-1:0] frame_writer;

  for (genvar p = 0; p < NumXgmii; p++) begin : g_frame
    logic [WordW-1:0] slot_count;
    logic             slot_read;
    logic [WordW-1:0] frame_slot;
    logic [WordW-1:0] frame_parse;
    logic [WordW-1:0] frame_grant;
    logic             line_index;
    logic             drain_last;

    assign slot_count = WordW'(g_source[p].u_slot.u_fifo.count);
    assign slot_read = g_source[p].u_slot.u_fifo.read_ptr;
    assign frame_slot = read_word[p] - slot_count;
    assign frame_writer[p] = frame_slot - WordW'(at_grant[p]) - WordW'(at_parse[p])
        - WordW'(at_writer[p]);
    assign frame_parse = frame_writer[p] + WordW'(at_writer[p]);
    assign frame_grant = frame_parse + WordW'(at_parse[p]);
    assign line_index = !g_writer[p].u_writer.fill_index;

    // the next line to drain closes its frame
    assign drain_last = frame_writer[p][WordW-1]
        ^ (g_writer[p].u_writer.gather_full[0] ^ g_writer[p].u_writer.gather_full[1]);

    always_comb begin
      if (!rst) begin
        a_fill_words : assert (fill[p][WordW-1:0] == write_word[p] - read_word[p]);
        a_port_open : assert (u_arb.port_open[p] == (frame_slot != '0));
        a_slot_count :
        assert (g_source[p].u_slot.u_fifo.count <= 2'd2 && g_source[p].u_slot.u_fifo.write_ptr
            == (slot_read ^ g_source[p].u_slot.u_fifo.count[0]));
        a_slot_head :
        assert (slot_count == '0 || g_source[p].u_slot.u_fifo.entries[slot_read] == frame_word(
            frame_slot
        ));
        a_slot_next :
        assert (slot_count != WordW'(2)
            || g_source[p].u_slot.u_fifo.entries[!slot_read] == frame_word(
            frame_slot + 1'b1
        ));
        a_writer_word : assert (g_writer[p].u_writer.fill_word == frame_writer[p][LineWordW-1:0]);
        a_writer_flags :
        assert (!at_writer[p] || (pipe_word[1].first == (frame_writer[p] == '0)
            && pipe_word[1].last == (frame_writer[p] == WordW'(FrameWords - 1))
            && !pipe_word[1].error));
        a_parse_flags :
        assert (!at_parse[p] || (pipe_word[0].first == (frame_parse == '0)
            && pipe_word[0].last == (frame_parse == WordW'(FrameWords - 1))
            && !pipe_word[0].error));
        a_grant_flags :
        assert (!at_grant[p] || (grant_word.first == (frame_grant == '0)
            && grant_word.last == (frame_grant == WordW'(FrameWords - 1)) && !grant_word.error));
        a_newest_line :
        assert (!g_writer[p].u_writer.gather_full[line_index]
            || (g_writer[p].u_writer.gather_meta[line_index].first == frame_writer[p][WordW-1]
            && g_writer[p].u_writer.gather_meta[line_index].last == !frame_writer[p][WordW-1]));
        a_older_line :
        assert (
            !g_writer[p].u_writer.gather_full[g_writer[p].u_writer.fill_index]
            || (g_writer[p].u_writer.gather_meta[g_writer[p].u_writer.fill_index].first
            == !frame_writer[p][WordW-1]
            && g_writer[p].u_writer.gather_meta[g_writer[p].u_writer.fill_index].last
            == frame_writer[p][WordW-1]));
        a_open_line :
        assert (frame_writer[p][LineWordW-1:0] == '0
            || g_writer[p].u_writer.gather_meta[g_writer[p].u_writer.fill_index].first
            == !frame_writer[p][WordW-1]);
        a_port_frame :
        assert (!g_writer[p].u_writer.frame_failed
            && g_writer[p].u_writer.frame_num_cells == (g_writer[p].u_writer.frame_lines != '0)
            && g_writer[p].u_writer.frame_lines <= 2
            && (g_writer[p].u_writer.frame_lines == 1) == drain_last);
      end
    end
  end

  // REACH
  // A port's last line that waits for a record place, and a port FIFO that
  // grows meanwhile.
  for (genvar p = 0; p < NumXgmii; p++) begin : g_reach
    always_comb begin
      if (!rst) begin
        c_record_wait : cover (write_turn[p] && !record_room && g_writer[p].u_writer.good_end);
        c_fill : cover (fill[p] >= FillW'(4));
      end
    end
  end

endmodule
