// Word arbiter over the three port FIFOs and the shared host channel.
module bnl_ingress_arb
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,

    // PORT FIFOS
    input  logic     [NumXgmii-1:0] port_valid,
    input  rx_word_t [NumXgmii-1:0] port_word,
    output logic     [NumXgmii-1:0] port_ready,

    // HOST CHANNEL
    input  logic     host_valid,
    input  rx_word_t host_word,
    output logic     host_ready,
    input  logic     sup_valid,
    input  rx_word_t sup_word,
    output logic     sup_ready,

    // FLOW CONTROL
    input port_mask_t link_good,
    input port_mask_t room,
    input logic records_high,  // record queue at or above the host hold level
    input logic [NumXgmii-1:0] time_busy,  // first word of the port still in the time pipeline

    // GRANTED WORD
    output logic     grant_valid,
    output port_e    grant_source,
    output rx_word_t grant_word
);

  localparam int StarveW = 3;
  localparam int LinePosW = $clog2(WordsPerLine);
  localparam logic [StarveW-1:0] StarveLimit = 3'd7;  // host wins the eighth cycle

  typedef enum logic {
    CHANNEL_HOST = 1'b0,
    CHANNEL_SUP  = 1'b1
  } channel_e;

  // STATE
  logic [NumXgmii-1:0] port_open;  // frame started on the port and not yet ended
  logic channel_open;
  channel_e channel_owner;
  channel_e channel_prefer;
  logic [StarveW-1:0] host_starve;
  logic [PortW-1:0] last_port;

  // LINE ROOM
  // The line writer sets room[s] while the gather line that the next word of s
  // will enter is not full, counting the word on wr in this cycle. Words granted
  // in the last two cycles are not on wr yet, so a source is held while one of
  // them closes a line (its fourth word or a frame end): the line after it is
  // only known once that word has arrived.
  logic [LinePosW-1:0] line_pos[NumPorts];  // words granted into the current line
  logic grant_closes;
  logic check_valid;
  port_e check_source;
  logic check_closes;
  port_mask_t line_room;

  always_comb begin
    for (int s = 0; s < NumPorts; s++) begin
      line_room[s] = room[s]
          & ~(grant_valid & grant_closes & (grant_source == port_e'(s)))
          & ~(check_valid & check_closes & (check_source == port_e'(s)));
    end
  end

  // PORT REQUESTS
  // An open frame whose port goes down, or that meets the first word of the next
  // frame, is closed with a synthetic error word so the line writer frees its cells.
  // The port enable is left to the MAC, which applies it at frame starts, so a frame
  // that the MAC has passed and counted is carried through a disable.
  logic [NumXgmii-1:0] port_abort;
  logic [NumXgmii-1:0] port_take;
  logic [NumXgmii-1:0] port_discard;
  logic [NumXgmii-1:0] port_request;
  logic [NumXgmii-1:0] port_busy;

  always_comb begin
    for (int p = 0; p < NumXgmii; p++) begin
      port_busy[p] = time_busy[p] | (grant_valid & grant_word.first & (grant_source == port_e'(p)));
      port_abort[p] = port_open[p] & (~link_good[p] | (port_valid[p] & port_word[p].first));
      port_discard[p] = port_valid[p] & ~port_abort[p]
          & (~link_good[p] | (~port_open[p] & ~port_word[p].first));
      port_take[p] = port_valid[p] & link_good[p] & (port_open[p] ^ port_word[p].first)
          & ~(port_word[p].last & port_busy[p]);
      port_request[p] = (port_abort[p] | port_take[p]) & line_room[p];
    end
  end

  // HOST CHANNEL REQUEST
  // The channel follows one frame from host_rx or sup_rx to its end. Between
  // frames it alternates when both offer a first word.
  // The channel gets no word while the record queue is at its hold level, so
  // the host only takes record places that the ports leave free. A held frame
  // resumes where it stopped.
  channel_e channel_pick;
  logic     pick_valid;
  rx_word_t pick_word;
  logic     host_discard;
  logic     sup_discard;
  logic     channel_abort;
  logic     channel_take;
  logic     channel_request;

  always_comb begin
    if (channel_open) begin
      channel_pick = channel_owner;
    end else if (host_valid & host_word.first & sup_valid & sup_word.first) begin
      channel_pick = channel_prefer;
    end else if (sup_valid & sup_word.first) begin
      channel_pick = CHANNEL_SUP;
    end else begin
      channel_pick = CHANNEL_HOST;
    end

    pick_valid = (channel_pick == CHANNEL_SUP) ? sup_valid : host_valid;
    pick_word = (channel_pick == CHANNEL_SUP) ? sup_word : host_word;

    host_discard = ~channel_open & host_valid & ~host_word.first;
    sup_discard = ~channel_open & sup_valid & ~sup_word.first;
    channel_abort = channel_open & pick_valid & pick_word.first;
    channel_take = pick_valid & (channel_open ^ pick_word.first);
    channel_request = (channel_abort | channel_take) & line_room[PORT_HOST] & ~records_high;
  end

  // GRANT
  logic [NumXgmii-1:0] port_pick;
  logic                host_grant;
  logic                any_port;
  logic [NumXgmii-1:0] port_grant;

  always_comb begin
    any_port   = |port_request;
    host_grant = channel_request & ((host_starve == StarveLimit) | ~any_port);

    // round robin, starting after the last port served
    port_pick  = '0;
    unique case (last_port)
      2'd0: begin
        if (port_request[1]) port_pick[1] = 1'b1;
        else if (port_request[2]) port_pick[2] = 1'b1;
        else port_pick[0] = port_request[0];
      end
      2'd1: begin
        if (port_request[2]) port_pick[2] = 1'b1;
        else if (port_request[0]) port_pick[0] = 1'b1;
        else port_pick[1] = port_request[1];
      end
      default: begin
        if (port_request[0]) port_pick[0] = 1'b1;
        else if (port_request[1]) port_pick[1] = 1'b1;
        else port_pick[2] = port_request[2];
      end
    endcase
    port_grant = host_grant ? '0 : port_pick;
  end

  // FIFO POPS
  // Nothing is taken while the unit is in reset.
  always_comb begin
    for (int p = 0; p < NumXgmii; p++) begin
      port_ready[p] = ~rst & ((port_grant[p] & port_take[p]) | port_discard[p]);
    end
    host_ready = ~rst & ((host_grant & channel_take & (channel_pick == CHANNEL_HOST)) | host_discard);
    sup_ready = ~rst & ((host_grant & channel_take & (channel_pick == CHANNEL_SUP)) | sup_discard);
  end

  // SELECTED WORD
  // Lanes past the last valid byte are cleared so the parser never sees stale bytes.
  logic     next_valid;
  port_e    next_source;
  rx_word_t next_word;
  logic     next_abort;

  always_comb begin
    next_valid  = host_grant | (|port_grant);
    next_source = PORT_HOST;
    next_word   = pick_word;
    next_abort  = channel_abort;
    for (int p = 0; p < NumXgmii; p++) begin
      if (port_grant[p]) begin
        next_source = port_e'(p);
        next_word   = port_word[p];
        next_abort  = port_abort[p];
      end
    end

    if (next_abort) begin
      next_word.data  = '0;
      next_word.bytes = BytesW'(1);
      next_word.first = 1'b0;
      next_word.last  = 1'b1;
      next_word.error = 1'b1;
    end else if (next_word.last) begin
      for (int lane = 0; lane < DataBytes; lane++) begin
        if (BytesW'(lane) >= next_word.bytes) next_word.data[8*lane+:8] = 8'h00;
      end
    end
  end

  logic next_closes;

  assign next_closes = next_word.last || (line_pos[next_source] == LinePosW'(WordsPerLine - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      grant_valid <= 1'b0;
      check_valid <= 1'b0;
      for (int s = 0; s < NumPorts; s++) line_pos[s] <= '0;
    end else begin
      grant_valid <= next_valid;
      check_valid <= grant_valid;
      if (next_valid) begin
        line_pos[next_source] <= next_closes ? '0 : line_pos[next_source] + LinePosW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_valid) grant_closes <= next_closes;
    if (grant_valid) begin
      check_source <= grant_source;
      check_closes <= grant_closes;
    end
  end

  always_ff @(posedge clk) begin
    if (next_valid) begin
      grant_source <= next_source;
      grant_word   <= next_word;
    end
  end

  // FRAME STATE
  always_ff @(posedge clk) begin
    if (rst) begin
      port_open <= '0;
      channel_open <= 1'b0;
      channel_owner <= CHANNEL_HOST;
      channel_prefer <= CHANNEL_SUP;
      host_starve <= '0;
      last_port <= '0;
    end else begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (port_grant[p]) begin
          port_open[p] <= port_take[p] & ~port_word[p].last;
        end
      end

      if (port_grant != '0) begin
        for (int p = 0; p < NumXgmii; p++) begin
          if (port_grant[p]) last_port <= PortW'(p);
        end
      end

      if (host_grant) begin
        channel_open <= channel_take & ~pick_word.last;
        if (channel_take & pick_word.first) begin
          channel_owner  <= channel_pick;
          channel_prefer <= (channel_pick == CHANNEL_SUP) ? CHANNEL_HOST : CHANNEL_SUP;
        end
      end

      // cycles since the host channel was last served, so a request held back by
      // line room still counts toward its turn
      if (host_grant) begin
        host_starve <= '0;
      end else if (host_starve != StarveLimit) begin
        host_starve <= host_starve + StarveW'(1);
      end
    end
  end

endmodule
