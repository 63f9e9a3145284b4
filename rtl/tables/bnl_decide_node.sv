// Node stage: learning, per-node counts, window check and extended sequence numbers.
module bnl_decide_node
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
(
    input logic               clk,
    input logic               rst,
    input logic    [SeqW-1:0] seq_window,
    input coarse_t            now,         // node ticks
    input coarse_t            now_drop,    // drop-table ticks
    input logic               lost,        // a node entry was removed by an error or table access

    // ENGINE RESULT AND THE SLOT IT BELONGS TO
    input logic        res_valid,
    input op_kind_e    res_kind,
    input slot_frame_t res_fields,
    input logic        res_hit,
    input logic        res_live,
    input logic        res_damaged,
    input node_data_t  res_data,

    // EXTENDED NUMBER, TWO CYCLES AFTER THE RESULT
    output logic [WrapW-1:0] ext_wrap,

    // DROP LOOKUP LIMIT AND INSERT STAMP, THREE CYCLES AFTER THE RESULT
    output logic    ext_since_on,
    output coarse_t ext_since,
    output coarse_t ext_stamp,

    // NEW ENTRY, FIVE CYCLES AFTER THE RESULT
    output logic                      wb_frame,  // a frame writes its node
    output logic       [NodeKeyW-1:0] wb_key,
    output node_data_t                wb_data,

    // EVENTS, PULSED ONCE PER FRAME
    output logic out_of_window,
    output logic wrong_lan_a,
    output logic wrong_lan_b,
    output logic size_mismatch,
    output logic eviction
);

  localparam int WbDelay = NodeWrite - 1 - (NodeRead + ResultDelay) - 3;
  localparam logic [WrapW-1:0] WrapOne = WrapW'(1);
  localparam logic [WrapW-1:0] WrapTwo = WrapW'(2);
  localparam logic [SeqW:0] HalfSpace = (SeqW + 1)'(1) << (SeqW - 1);

  // STAGE A: DISTANCES
  typedef struct packed {
    logic frame;
    slot_frame_t fields;
    logic numbered;  // takes part and moves the node's sequence state
    logic known;  // node found with a sequence state
    logic hit;
    logic live;
    logic [NodeKeyW-1:0] key;
    node_data_t entry;
    logic [SeqW-1:0] dist_high;
    logic below_high;
    logic above_high;
    logic [WrapW-1:0] wrap_up;
    logic [WrapW-1:0] wrap_down;
    logic [WrapW-1:0] wrap_down_two;
    logic [SeqW-1:0] dist_base;
    logic [NumLans-1:0][SeqW-1:0] dist_cand;
    logic [NumLans-1:0][SeqW-1:0] dist_kept;  // kept frame minus this frame
    logic [NumLans-1:0] kept_valid;
    logic [NumLans-1:0] kept_above_high;
    logic [NumLans-1:0] above_kept;
    logic lane;  // receiving LAN, 1 for B
    logic damaged;
    logic silent;  // not seen on either LAN for LearnSilentTicks
  } stage_a_t;

  stage_a_t a;
  logic lane;
  coarse_t silence_a;
  coarse_t silence_b;
  logic silent;

  assign lane = res_fields.lane_b;
  assign silence_a = now - res_data.seen_a;
  assign silence_b = now - res_data.seen_b;
  assign silent = silence_a >= CoarseW'(LearnSilentTicks) && silence_b >= CoarseW'(LearnSilentTicks);

  always_ff @(posedge clk) begin
    a.frame         <= res_valid && res_kind == OP_FRAME;
    a.fields        <= res_fields;
    a.numbered      <= res_fields.part && !res_fields.supervision;
    a.known         <= res_hit && res_data.seq_valid;
    a.hit           <= res_hit;
    a.live          <= res_live;
    a.key           <= res_fields.node_mac;
    a.entry         <= res_data;
    a.dist_high     <= res_fields.seq - res_data.highest;
    a.below_high    <= res_fields.seq < res_data.highest;
    a.above_high    <= res_fields.seq > res_data.highest;
    a.wrap_up       <= res_data.wrap + WrapOne;
    a.wrap_down     <= res_data.wrap - WrapOne;
    a.wrap_down_two <= res_data.wrap - WrapTwo;
    a.dist_base     <= res_fields.seq - res_data.base;
    a.lane          <= lane;
    a.damaged       <= res_damaged;
    a.silent        <= silent;
    for (int k = 0; k < NumLans; k++) begin
      a.dist_cand[k]       <= res_fields.seq - res_data.cand_seq[k];
      a.dist_kept[k]       <= res_data.kept_seq[k] - res_fields.seq;
      a.kept_valid[k]      <= res_data.kept_seq[k] != res_data.highest;
      a.kept_above_high[k] <= res_data.kept_seq[k] > res_data.highest;
      a.above_kept[k]      <= res_fields.seq > res_data.kept_seq[k];
    end
  end

  // STAGE B: NUMBERING AND WINDOW RULES
  logic ahead_high;
  logic ahead_base;
  logic in_window;
  logic [NumLans-1:0] ahead_cand;
  logic [NumLans-1:0] agrees;
  logic [WrapW-1:0] wrap_from_high;
  logic [SeqW:0] base_sum;
  logic [NumLans-1:0][SeqW:0] cand_sum;
  logic [SeqW:0] kept_sum;
  logic other;
  logic straddle;
  logic [WrapW-1:0] kept_wrap;
  logic [WrapW-1:0] straddle_wrap;

  // A distance at or past 2^16 - window is a small step back.
  assign base_sum = {1'b0, a.dist_base} + {1'b0, seq_window};
  assign ahead_high = !a.dist_high[SeqW-1];
  assign ahead_base = !a.dist_base[SeqW-1];
  assign in_window = a.dist_base <= seq_window || base_sum[SeqW];
  assign other = !a.lane;

  // A frame at or ahead of the highest that lies less than a quarter of the
  // space behind the other LAN's kept frame can only follow a restart across
  // the far side of the highest. The kept frame is then the newest, and both
  // are numbered from it. The bound is fixed rather than taken from the
  // window, because a window near half the space would switch the rule off.
  assign kept_sum = {1'b0, a.dist_kept[other]} + RestartBound;
  assign straddle = ahead_high && a.kept_valid[other] && kept_sum < HalfSpace;
  assign kept_wrap = a.kept_above_high[other] ? a.wrap_down : a.entry.wrap;

  always_comb begin
    if (ahead_high) wrap_from_high = a.below_high ? a.wrap_up : a.entry.wrap;
    else wrap_from_high = a.above_high ? a.wrap_down : a.entry.wrap;
    if (!a.above_kept[other]) straddle_wrap = kept_wrap;
    else straddle_wrap = a.kept_above_high[other] ? a.wrap_down_two : a.wrap_down;
    for (int k = 0; k < NumLans; k++) begin
      cand_sum[k] = {1'b0, a.dist_cand[k]} + {1'b0, seq_window};
      ahead_cand[k] = !a.dist_cand[k][SeqW-1];
      agrees[k] = a.entry.agree[k] != '0 && (a.dist_cand[k] <= seq_window || cand_sum[k][SeqW]);
    end
  end

  node_data_t seq_state;
  logic [WrapW-1:0] frame_wrap;
  logic outside;

  // A supervision frame can carry a number from another counter than the
  // node it names, so it leaves the node's sequence state alone and takes
  // wrap count 0.
  always_comb begin
    seq_state = a.entry;
    frame_wrap = wrap_from_high;
    outside = 1'b0;
    if (!a.numbered) begin
      seq_state  = a.hit ? a.entry : '0;
      frame_wrap = '0;
    end else if (!a.known) begin
      seq_state.seq_valid = 1'b1;
      seq_state.highest = a.fields.seq;
      seq_state.wrap = '0;
      seq_state.base = a.fields.seq;
      seq_state.agree = '0;
      seq_state.cand_seq = '0;
      seq_state.kept_seq = {NumLans{a.fields.seq}};
      frame_wrap = '0;
    end else begin
      // highest and the frame's wrap count
      if (ahead_high) begin
        if (straddle) begin
          seq_state.highest = a.entry.kept_seq[other];
          seq_state.kept_seq[a.lane] = a.entry.kept_seq[other];
          seq_state.wrap = kept_wrap;
          frame_wrap = straddle_wrap;
        end else begin
          seq_state.highest = a.fields.seq;
          seq_state.kept_seq = {NumLans{a.fields.seq}};
          seq_state.wrap = wrap_from_high;
        end
      end else begin
        seq_state.kept_seq[a.lane] = a.fields.seq;
      end

      // window and resynchronization runs
      if (in_window) begin
        seq_state.agree = '0;
        if (ahead_base) seq_state.base = a.fields.seq;
      end else begin
        outside = 1'b1;
        if (agrees[a.lane]) begin
          if (a.entry.agree[a.lane] == 2'(ResyncCount - 1)) begin
            seq_state.base  = ahead_cand[a.lane] ? a.fields.seq : a.entry.cand_seq[a.lane];
            seq_state.agree = '0;
          end else begin
            seq_state.agree[a.lane] = a.entry.agree[a.lane] + 2'd1;
            if (ahead_cand[a.lane]) seq_state.cand_seq[a.lane] = a.fields.seq;
          end
        end else begin
          seq_state.agree[a.lane] = 2'd1;
          seq_state.cand_seq[a.lane] = a.fields.seq;
        end
      end
    end
  end

  typedef struct packed {
    logic frame;
    slot_frame_t fields;
    logic numbered;
    logic known;
    logic hit;
    logic live;
    logic [NodeKeyW-1:0] key;
    node_data_t entry;
    node_data_t seq_state;
    logic outside;
    logic damaged;
    logic silent;
  } stage_b_t;

  stage_b_t b;

  always_ff @(posedge clk) begin
    b.frame     <= a.frame;
    b.fields    <= a.fields;
    b.numbered  <= a.numbered;
    b.known     <= a.known;
    b.damaged   <= a.damaged;
    b.silent    <= a.silent;
    b.hit       <= a.hit;
    b.live      <= a.live;
    b.key       <= a.key;
    b.entry     <= a.entry;
    b.seq_state <= seq_state;
    b.outside   <= a.frame && outside;
    ext_wrap    <= frame_wrap;
  end

  // STAGE C: LEARN TIME
  // Every frame samples the drop-table time here, in pipeline order, and its
  // drop entry carries that stamp. A relearned node then ignores the drop
  // entries of its earlier entry, which are all stamped before its learn
  // time. When the earlier entry was lost in the present tick, or the lookup
  // met an uncorrectable way, entries of this tick are ambiguous, and the
  // learn time is set to the next tick. The node's own entries of that tick
  // then count as earlier ones too.
  logic loss_valid;
  coarse_t loss_tick;
  logic loss_now;
  logic evicting;

  assign evicting = b.frame && !b.hit && b.live;
  assign loss_now = lost || (loss_valid && loss_tick == now_drop);

  always_ff @(posedge clk) begin
    if (rst) begin
      loss_valid <= 1'b0;
      loss_tick  <= '0;
    end else if (lost || evicting) begin
      loss_valid <= 1'b1;
      loss_tick  <= now_drop;
    end else if (loss_tick != now_drop) begin
      loss_valid <= 1'b0;
    end
  end

  logic [LearnW-1:0] now_learn;
  logic [LearnW-1:0] since_age;
  logic next_tick;
  logic learned_ahead;
  logic held;
  logic first_frame;
  logic [LearnW-1:0] learned;
  logic since_on;
  coarse_t since;

  assign now_learn = now_drop[LearnW-1:0];
  assign since_age = now_learn - b.entry.learned;
  assign next_tick = b.entry.learned == now_learn + LearnW'(1);
  assign learned_ahead = b.entry.learned > now_learn;
  assign first_frame = b.numbered && !b.known;
  assign held = b.known && ((since_age[LearnW-1] && !next_tick) || b.silent);

  // A learn time within 2^14 ticks back takes the top stamp bit from the
  // present time, less one where its low bits lie ahead. This keeps a second
  // subtract off the path.
  always_comb begin
    learned  = b.seq_state.learned;
    since_on = 1'b0;
    since    = now_drop + CoarseW'(1);
    if (first_frame) begin
      learned  = (loss_now || b.damaged) ? now_learn + LearnW'(1) : now_learn;
      since_on = 1'b1;
    end else if (held) begin
      learned = now_learn - LearnHeldAge;
    end else if (b.known) begin
      since_on = 1'b1;
      if (!next_tick) since = {now_drop[CoarseW-1] ^ learned_ahead, b.entry.learned};
    end
  end

  always_ff @(posedge clk) begin
    ext_since_on <= b.frame && b.numbered && since_on;
    ext_since    <= since;
    ext_stamp    <= now_drop;
  end

  // STAGE C: COUNTS, TIMES AND DAN
  function automatic logic [7:0] saturate_up(input logic [7:0] count, input logic step);
    return (step && count != '1) ? count + 8'd1 : count;
  endfunction

  node_data_t next_entry;
  logic on_lan_b;
  logic prp_evidence;

  // PRP-side evidence: a ring frame of this PRP network, or a trailered port 2
  // frame, which the HSR modes take in the coupling modes alone.
  assign on_lan_b = b.fields.lane_b;
  assign prp_evidence = b.fields.own_net
      || (b.fields.hsr && b.fields.src == PORT_INTERLINK && b.fields.trailer_valid);

  always_comb begin
    logic [7:0] size_count;
    next_entry = b.seq_state;
    next_entry.learned = learned;
    next_entry.spare = 1'b0;
    next_entry.prp_side = (b.hit && b.entry.prp_side) || prp_evidence;
    if (b.hit) begin
      next_entry.dan = b.entry.dan;
      next_entry.seen_a = b.entry.seen_a;
      next_entry.seen_b = b.entry.seen_b;
      next_entry.wrong_a = b.entry.wrong_a;
      next_entry.wrong_b = b.entry.wrong_b;
      next_entry.size_mismatch = b.entry.size_mismatch;
    end else begin
      next_entry.dan = 1'b0;
      next_entry.seen_a = '0;
      next_entry.seen_b = '0;
      next_entry.wrong_a = '0;
      next_entry.wrong_b = '0;
      next_entry.size_mismatch = '0;
    end
    next_entry.dan = next_entry.dan || b.fields.trailer_valid || b.fields.sup_mark;
    if (on_lan_b) begin
      next_entry.seen_b  = now;
      next_entry.wrong_b = saturate_up(next_entry.wrong_b, b.fields.wrong_lan);
    end else begin
      next_entry.seen_a  = now;
      next_entry.wrong_a = saturate_up(next_entry.wrong_a, b.fields.wrong_lan);
    end
    size_count = saturate_up({1'b0, next_entry.size_mismatch}, b.fields.size_mismatch);
    next_entry.size_mismatch = size_count[7] ? 7'h7F : size_count[6:0];
  end

  logic c_frame;
  logic [NodeKeyW-1:0] c_key;
  node_data_t c_entry;

  always_ff @(posedge clk) begin
    if (rst) begin
      c_frame       <= 1'b0;
      out_of_window <= 1'b0;
      wrong_lan_a   <= 1'b0;
      wrong_lan_b   <= 1'b0;
      size_mismatch <= 1'b0;
      eviction      <= 1'b0;
    end else begin
      c_frame       <= b.frame;
      out_of_window <= b.outside;
      wrong_lan_a   <= b.frame && b.fields.wrong_lan && !on_lan_b;
      wrong_lan_b   <= b.frame && b.fields.wrong_lan && on_lan_b;
      size_mismatch <= b.frame && b.fields.size_mismatch;
      eviction      <= b.frame && !b.hit && b.live;
    end
  end

  always_ff @(posedge clk) begin
    c_key   <= b.key;
    c_entry <= next_entry;
  end

  // ALIGN TO THE WRITE-BACK
  if (WbDelay > 0) begin : g_delay
    logic [WbDelay-1:0] frame_q;
    logic [WbDelay-1:0][NodeKeyW-1:0] key_q;
    node_data_t [WbDelay-1:0] entry_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        frame_q <= '0;
      end else begin
        frame_q[0] <= c_frame;
        for (int s = 1; s < WbDelay; s++) frame_q[s] <= frame_q[s-1];
      end
    end

    always_ff @(posedge clk) begin
      key_q[0]   <= c_key;
      entry_q[0] <= c_entry;
      for (int s = 1; s < WbDelay; s++) begin
        key_q[s]   <= key_q[s-1];
        entry_q[s] <= entry_q[s-1];
      end
    end

    assign wb_frame = frame_q[WbDelay-1];
    assign wb_key   = key_q[WbDelay-1];
    assign wb_data  = entry_q[WbDelay-1];
  end else begin : g_direct
    assign wb_frame = c_frame;
    assign wb_key   = c_key;
    assign wb_data  = c_entry;
  end

endmodule
