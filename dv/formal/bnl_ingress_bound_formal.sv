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
    localparam int SlotW = $clog2(CalendarSlots)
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

    always_comb begin
      port_word[p] = '0;
      port_word[p].bytes = BytesW'(DataBytes);
      port_word[p].first = (read_word[p] == '0);
      port_word[p].last = (read_word[p] == WordW'(FrameWords - 1));
    end
  end

  // DESIGN UNDER PROOF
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
      .port_valid  (port_valid),
      .port_word   (port_word),
      .port_ready  (port_ready),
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
