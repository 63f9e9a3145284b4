// XGMII transmit: start scheduling with deficit idle count, padding, one-step PTP and FCS.
module bnl_mac_tx
  import bnl_pkg::*;
  import bnl_mac_pkg::*;
#(
    parameter int CountW = 5
) (
    input logic                         clk,
    input logic                         rst,
    input logic        [PortCycleW-1:0] cycle,
    input link_fault_e                  link_fault,
    input logic                         enable,

    // EGRESS FIFO READ SIDE
    input  logic                  fifo_valid,
    input  tx_word_t              fifo_word,
    output logic                  fifo_ready,
    input  logic     [CountW-1:0] fifo_count,
    input  logic                  fifo_active,

    // XGMII TRANSMIT
    output logic [    DataW-1:0] xgmii_txd,
    output logic [XgmiiCtlW-1:0] xgmii_txc,

    // STATISTICS
    output logic      stat_valid,
    output mac_stat_t stat
);

  // Cycles from the start decision to the start word on the pins: slot, PTP, CRC and
  // output registers.
  localparam int TxPipeDepth = 4;

  // A frame starts once four words are buffered on the port side, in the prefetch, the
  // FIFO output register or the FIFO itself, or once its last word is in the prefetch.
  // Words behind the head frame in the FIFO mean the core has written all of it. The core
  // refills the crossing at up to 2.3 words a port cycle, so four words cover the pointer
  // crossing delay and a short stall of the buffer reader without an underrun.
  localparam int PrefetchDepth = 4;
  localparam int StartWords = 4;
  localparam int PrefetchAddrW = $clog2(PrefetchDepth);
  localparam int PrefetchCountW = PrefetchAddrW + 1;
  localparam int WordIndexW = LenW - $clog2(DataBytes);
  localparam int ProductW = 36;  // 16-bit count times the 19-bit port period

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_FAULT,
    SLOT_START,
    SLOT_DATA,
    SLOT_TAIL
  } slot_e;

  typedef struct packed {
    slot_e                 kind;
    logic                  shift;        // frame starts in lane 4
    logic [DataW-1:0]      data;
    logic [BytesW-1:0]     bytes;        // on the last data word and on the tail
    logic                  last;
    logic                  stomp;
    logic [WordIndexW-1:0] index;
    logic                  ptp;          // start slot only, with the three fields below
    logic [LenW-1:0]       corr_offset;
    logic [PortCycleW-1:0] delta;        // port cycles from the reference to the start
  } slot_t;

  typedef enum logic [2:0] {
    TX_GAP,
    TX_DATA,
    TX_PAD,
    TX_TAIL,
    TX_DISCARD
  } tx_state_e;

  // PREFETCH
  tx_word_t                      prefetch       [PrefetchDepth];
  logic     [ PrefetchAddrW-1:0] prefetch_read;
  logic     [ PrefetchAddrW-1:0] prefetch_write;
  logic     [PrefetchCountW-1:0] prefetch_count;
  logic     [PrefetchCountW-1:0] prefetch_lasts;
  logic                          head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // source port and trailer flag serve the host port only
  tx_word_t                      head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          pop;
  logic                          push;

  assign head_valid = prefetch_count != '0;
  assign head = prefetch[prefetch_read];
  assign fifo_ready = prefetch_count != PrefetchCountW'(PrefetchDepth);
  assign push = fifo_valid && fifo_ready;

  always_ff @(posedge clk) begin
    if (rst || !fifo_active) begin
      prefetch_read  <= '0;
      prefetch_write <= '0;
      prefetch_count <= '0;
      prefetch_lasts <= '0;
    end else begin
      if (push) begin
        prefetch_write <= prefetch_write + 1'b1;
      end
      if (pop) begin
        prefetch_read <= prefetch_read + 1'b1;
      end
      prefetch_count <= prefetch_count + PrefetchCountW'(push) - PrefetchCountW'(pop);
      prefetch_lasts <= prefetch_lasts + PrefetchCountW'(push && fifo_word.last)
          - PrefetchCountW'(pop && head.last);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      prefetch[prefetch_write] <= fifo_word;
    end
  end

  // GAP ARITHMETIC
  // The gap after a frame is counted in four-byte halves from the half holding the
  // terminate character. A gap of 12 bytes rounds down to a half boundary while the
  // deficit stays within 3 bytes, and rounds up otherwise, so the average stays 12.
  function automatic logic [4:0] gap_after(input logic [2:0] padded, input logic [1:0] deficit,
                                           input logic shift);
    logic [1:0] rest;
    logic       round_up;
    logic [1:0] idle_halves;
    logic       idle_in_last;
    logic [2:0] halves;
    logic [2:0] deficit_sum;
    rest         = padded[1:0];
    deficit_sum  = {1'b0, deficit} + {1'b0, rest};
    round_up     = rest != 2'd0 && deficit_sum > 3'd3;
    idle_halves  = round_up ? 2'd3 : 2'd2;
    idle_in_last = padded[2];  // terminate in the low half of its word
    halves       = {1'b0, idle_halves} - {2'b00, idle_in_last} + {2'b00, shift};
    // {gap slots, next shift, next deficit}
    return {halves[2:1], halves[0], 2'(deficit_sum - (round_up ? 3'd4 : 3'd0))};
  endfunction

  // FRONT STATE
  tx_state_e                  state;
  logic                       shift;
  logic                       next_shift;
  logic      [           1:0] deficit;
  logic      [           1:0] next_deficit;
  logic      [           1:0] gap_slots;
  logic                       late;
  logic      [      LenW-1:0] frame_bytes;  // padded bytes sent so far
  logic      [WordIndexW-1:0] word_index;
  logic                       frame_stomp;
  logic      [    BytesW-1:0] tail_bytes;
  cast_e                      frame_cast;
  logic                       link_ok;
  logic      [    CountW-1:0] buffered;
  logic                       can_start;

  assign link_ok = link_fault == LINK_OK;
  assign buffered = CountW'(prefetch_count) + CountW'(fifo_valid) + fifo_count;
  assign can_start = head_valid && head.first
      && (buffered >= CountW'(StartWords) || prefetch_lasts != '0);

  slot_t             slot;
  slot_t             front;

  // FRONT SLOT CHOICE
  logic  [      4:0] gap_normal;
  logic  [      4:0] gap_abort;
  logic  [ LenW-1:0] padded_total;
  logic  [ LenW-1:0] word_total;
  logic  [DataW-1:0] head_masked;
  logic  [ LenW-1:0] pad_left;

  assign word_total = frame_bytes + LenW'(head.bytes);
  assign pad_left   = LenW'(MinPaddedBytes) - frame_bytes;

  always_comb begin
    for (int lane = 0; lane < DataBytes; lane++) begin
      head_masked[8*lane+:8] = lane < int'(head.bytes) ? head.data[8*lane+:8] : 8'h00;
    end
  end

  always_comb begin
    padded_total = frame_bytes + LenW'(slot.bytes);
    gap_normal   = gap_after(padded_total[2:0], deficit, shift);
    gap_abort    = gap_after(frame_bytes[2:0], deficit, shift);
  end

  always_comb begin
    slot       = '0;
    slot.kind  = link_fault == LINK_LOCAL_FAULT ? SLOT_FAULT : SLOT_IDLE;
    slot.shift = shift;
    slot.bytes = BytesW'(DataBytes);
    slot.index = word_index;
    pop        = 1'b0;

    unique case (state)
      TX_GAP: begin
        if (gap_slots == '0 && link_ok && enable && fifo_active && can_start) begin
          slot.kind        = SLOT_START;
          slot.shift       = late ? 1'b0 : next_shift;
          slot.ptp         = head.ptp_update;
          slot.corr_offset = head.corr_offset;
          slot.delta       = cycle + PortCycleW'(TxPipeDepth) - head.ref_cycle;
        end
      end
      TX_DATA: begin
        if (link_ok && fifo_active && head_valid) begin
          pop        = 1'b1;
          slot.kind  = SLOT_DATA;
          slot.data  = head_masked;
          slot.stomp = head.error;
          if (head.last && word_total >= LenW'(MinPaddedBytes)) begin
            slot.last  = 1'b1;
            slot.bytes = head.bytes;
          end else if (head.last && pad_left <= LenW'(DataBytes)) begin
            slot.last  = 1'b1;
            slot.bytes = BytesW'(pad_left);
          end
        end else begin
          slot.kind  = SLOT_TAIL;
          slot.stomp = 1'b1;
        end
      end
      TX_PAD: begin
        slot.kind  = SLOT_DATA;
        slot.stomp = frame_stomp;
        if (!link_ok) begin
          slot.kind  = SLOT_TAIL;
          slot.stomp = 1'b1;
        end else if (pad_left <= LenW'(DataBytes)) begin
          slot.last  = 1'b1;
          slot.bytes = BytesW'(pad_left);
        end
      end
      TX_TAIL: begin
        slot.kind  = SLOT_TAIL;
        slot.bytes = tail_bytes;
        slot.stomp = frame_stomp;
      end
      TX_DISCARD: begin
        pop = head_valid;
      end
      default: ;
    endcase
  end

  // FRONT STATE UPDATE
  logic                     frame_stat_valid;
  mac_stat_t                frame_stat;
  logic          [LenW-1:0] discard_bytes;
  logic                     discard_cut;  // the frame was cut on the wire, its record waits
  logic                     end_counted;  // the last word taken closes a frame the core counted
  logic                     sent_counted;
  frame_status_e            sent_status;

  assign sent_counted = state == TX_DATA ? head.counted : end_counted;
  assign sent_status  = !slot.stomp ? FRAME_GOOD : sent_counted ? FRAME_TRUNCATED : FRAME_STOMPED;

  always_ff @(posedge clk) begin
    if (rst) begin
      state            <= TX_GAP;
      shift            <= 1'b0;
      next_shift       <= 1'b0;
      deficit          <= '0;
      next_deficit     <= '0;
      gap_slots        <= '0;
      late             <= 1'b1;
      frame_bytes      <= '0;
      word_index       <= '0;
      frame_stomp      <= 1'b0;
      tail_bytes       <= '0;
      frame_cast       <= CAST_UNICAST;
      frame_stat_valid <= 1'b0;
      discard_bytes    <= '0;
      discard_cut      <= 1'b0;
      end_counted      <= 1'b0;
    end else begin
      frame_stat_valid <= 1'b0;

      unique case (state)
        TX_GAP: begin
          if (gap_slots != '0) begin
            gap_slots <= gap_slots - 1'b1;
          end else if (slot.kind == SLOT_START) begin
            state       <= TX_DATA;
            shift       <= slot.shift;
            deficit     <= late ? 2'd0 : next_deficit;
            late        <= 1'b0;
            frame_bytes <= '0;
            word_index  <= '0;
            frame_stomp <= 1'b0;
            if (head.data[47:0] == '1) begin
              frame_cast <= CAST_BROADCAST;
            end else if (head.data[0]) begin
              frame_cast <= CAST_MULTICAST;
            end else begin
              frame_cast <= CAST_UNICAST;
            end
          end else begin
            late <= 1'b1;
            if (head_valid && (!head.first || !link_ok || !enable)) begin
              state         <= TX_DISCARD;
              discard_bytes <= '0;
              discard_cut   <= 1'b0;
            end
          end
        end
        TX_DATA, TX_PAD: begin
          if (slot.kind == SLOT_TAIL) begin
            // Underrun, link failure or a core-side reset in mid-frame. A frame cut by a
            // reset is not counted, because the counters are being cleared. A frame cut
            // before its last word was taken is recorded when that word is discarded,
            // because only that word tells whether the core has counted the frame.
            {gap_slots, next_shift, next_deficit} <= gap_abort;
            frame_stat_valid <= fifo_active && state == TX_PAD;
            frame_stat <= '{
                tx: 1'b1,
                status: end_counted ? FRAME_TRUNCATED : FRAME_STOMPED,
                cast: frame_cast,
                length: frame_bytes + LenW'(FcsBytes)
            };
            discard_cut <= 1'b1;
            discard_bytes <= '0;
            state <= state == TX_DATA && fifo_active ? TX_DISCARD : TX_GAP;
          end else begin
            word_index  <= word_index + 1'b1;
            frame_bytes <= frame_bytes + LenW'(slot.bytes);
            if (state == TX_DATA && head.last) begin
              frame_stomp <= head.error;
              end_counted <= head.counted;
            end
            if (slot.last) begin
              frame_stat_valid <= 1'b1;
              frame_stat <= '{
                  tx: 1'b1,
                  status: sent_status,
                  cast: frame_cast,
                  length: padded_total + LenW'(FcsBytes)
              };
              if (slot.bytes >= BytesW'(FcsBytes)) begin
                state      <= TX_TAIL;
                tail_bytes <= slot.bytes;
              end else begin
                state <= TX_GAP;
                {gap_slots, next_shift, next_deficit} <= gap_normal;
              end
            end else if (state == TX_DATA && head.last) begin
              state <= TX_PAD;
            end
          end
        end
        TX_TAIL: begin
          state <= TX_GAP;
          {gap_slots, next_shift, next_deficit} <= gap_after(frame_bytes[2:0], deficit, shift);
        end
        TX_DISCARD: begin
          if (!fifo_active) begin
            state <= TX_GAP;
          end else if (pop) begin
            discard_bytes <= discard_bytes + LenW'(head.bytes);
            if (head.last) begin
              state <= TX_GAP;
              if (discard_cut) begin
                frame_stat_valid  <= 1'b1;
                frame_stat.status <= head.counted ? FRAME_TRUNCATED : FRAME_STOMPED;
              end else if (!head.counted) begin
                frame_stat_valid <= 1'b1;
                frame_stat <= '{
                    tx: 1'b1,
                    status: FRAME_DISABLED,
                    cast: CAST_UNICAST,
                    length: discard_bytes + LenW'(head.bytes) + LenW'(FcsBytes)
                };
              end
            end
          end
        end
        default: state <= TX_GAP;
      endcase
    end
  end

  assign stat_valid = frame_stat_valid;
  assign stat = frame_stat;

  always_ff @(posedge clk) begin
    if (rst) begin
      front <= '0;
    end else begin
      front <= slot;
    end
  end

  // PTP CORRECTION
  // The correction is added while its first byte sits in this stage, reading the next
  // word from the slot register, so a field across a word boundary is added in one step.
  // The field must start at least 8 bytes into the frame, which leaves two cycles to form
  // the product.
  slot_t                  ptp_slot;
  logic                   ptp_enable;
  logic  [WordIndexW-1:0] ptp_word;
  logic  [           2:0] ptp_byte;
  logic                   ptp_lane4;
  logic  [PortCycleW-1:0] ptp_delta;
  logic  [  ProductW-1:0] ptp_product;
  logic  [          63:0] ptp_correction;
  logic                   ptp_here;
  logic  [         127:0] window_in;
  logic  [         127:0] window_out;
  logic  [          63:0] field;
  logic  [          63:0] field_sum;

  assign ptp_here  = ptp_enable && ptp_slot.kind == SLOT_DATA && ptp_slot.index == ptp_word;
  assign window_in = {front.data, ptp_slot.data};

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      field[63-8*k-:8] = window_in[8*(int'(ptp_byte)+k)+:8];
    end
    field_sum  = field + ptp_correction;
    window_out = window_in;
    for (int k = 0; k < 8; k++) begin
      window_out[8*(int'(ptp_byte)+k)+:8] = field_sum[63-8*k-:8];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ptp_enable     <= 1'b0;
      ptp_word       <= '0;
      ptp_byte       <= '0;
      ptp_lane4      <= 1'b0;
      ptp_delta      <= '0;
      ptp_product    <= '0;
      ptp_correction <= '0;
    end else begin
      if (front.kind == SLOT_START) begin
        ptp_enable <= front.ptp;
        ptp_word   <= front.corr_offset[LenW-1:3];
        ptp_byte   <= front.corr_offset[2:0];
        ptp_lane4  <= front.shift;
        ptp_delta  <= front.delta;
      end
      ptp_product    <= ProductW'(ptp_delta) * ProductW'(PortPeriodTs);
      ptp_correction <= 64'(ptp_product) + (ptp_lane4 ? 64'(LaneFourTs) : 64'd0);
    end
  end

  logic [DataW-1:0] front_data_next;

  always_comb begin
    front_data_next = front.data;
    if (ptp_here && front.kind == SLOT_DATA) begin
      front_data_next = window_out[127:64];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ptp_slot <= '0;
    end else begin
      ptp_slot      <= front;
      ptp_slot.data <= front_data_next;
    end
  end

  // CRC AND LANE BUILD
  // The CRC of a word and the FCS lanes it may carry are formed in the cycle before the
  // output register, which the port clock leaves ample time for.
  /* verilator lint_off UNUSEDSIGNAL */  // start fields are taken from the slot register
  slot_t                      crc_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [         31:0]      crc_state;  // through the last data word sent
  logic  [         31:0]      crc_next;
  logic  [          3:0][7:0] fcs_now;
  logic  [          3:0][7:0] fcs_tail;
  logic  [    DataW-1:0]      build_data;
  logic  [XgmiiCtlW-1:0]      build_ctl;

  always_ff @(posedge clk) begin
    if (rst) begin
      crc_slot <= '0;
    end else begin
      crc_slot      <= ptp_slot;
      crc_slot.data <= ptp_here ? window_out[63:0] : ptp_slot.data;
    end
  end

  bnl_crc32_d64 u_crc (
      .state(crc_state),
      .data (crc_slot.data),
      .bytes(crc_slot.last ? crc_slot.bytes : BytesW'(DataBytes)),
      .next (crc_next)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      crc_state <= '1;
    end else if (crc_slot.kind == SLOT_START) begin
      crc_state <= '1;
    end else if (crc_slot.kind == SLOT_DATA) begin
      crc_state <= crc_next;
    end
  end

  assign fcs_now  = crc_slot.stomp ? crc_next : ~crc_next;
  assign fcs_tail = crc_slot.stomp ? crc_state : ~crc_state;

  always_comb begin
    logic [1:0] fcs_index;
    fcs_index  = '0;
    build_data = {DataBytes{XgmiiIdle}};
    build_ctl  = '1;
    unique case (crc_slot.kind)
      SLOT_FAULT: begin
        build_data = {RemoteFaultColumn, RemoteFaultColumn};
        build_ctl  = 8'h11;
      end
      SLOT_START: begin
        build_data = StartWord;
        build_ctl  = StartWordCtl;
      end
      SLOT_DATA: begin
        for (int lane = 0; lane < DataBytes; lane++) begin
          if (!crc_slot.last || lane < int'(crc_slot.bytes)) begin
            build_data[8*lane+:8] = crc_slot.data[8*lane+:8];
            build_ctl[lane]       = 1'b0;
          end else if (lane < int'(crc_slot.bytes) + FcsBytes) begin
            fcs_index             = 2'(lane - int'(crc_slot.bytes));
            build_data[8*lane+:8] = fcs_now[fcs_index];
            build_ctl[lane]       = 1'b0;
          end else if (lane == int'(crc_slot.bytes) + FcsBytes) begin
            build_data[8*lane+:8] = XgmiiTerminate;
          end
        end
      end
      SLOT_TAIL: begin
        for (int lane = 0; lane < DataBytes; lane++) begin
          if (lane < int'(crc_slot.bytes) - FcsBytes) begin
            fcs_index             = 2'(lane + DataBytes - int'(crc_slot.bytes));
            build_data[8*lane+:8] = fcs_tail[fcs_index];
            build_ctl[lane]       = 1'b0;
          end else if (lane == int'(crc_slot.bytes) - FcsBytes) begin
            build_data[8*lane+:8] = XgmiiTerminate;
          end
        end
      end
      default: ;
    endcase
  end

  // OUTPUT REGISTER
  // A frame that starts in lane 4 leaves with every half moved up by one: the low half of
  // each built word goes out beside the high half of the word before it.
  logic [31:0] previous_high_data;
  logic [ 3:0] previous_high_ctl;

  always_ff @(posedge clk) begin
    if (rst) begin
      xgmii_txd          <= {DataBytes{XgmiiIdle}};
      xgmii_txc          <= '1;
      previous_high_data <= IdleColumn;
      previous_high_ctl  <= '1;
    end else begin
      previous_high_data <= build_data[63:32];
      previous_high_ctl  <= build_ctl[7:4];
      if (crc_slot.shift) begin
        xgmii_txd <= {build_data[31:0], previous_high_data};
        xgmii_txc <= {build_ctl[3:0], previous_high_ctl};
      end else begin
        xgmii_txd <= build_data;
        xgmii_txc <= build_ctl;
      end
    end
  end

endmodule
