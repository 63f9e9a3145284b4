// Frame-level reference model of the redundancy box, with its scoreboards.
// Class fields are read by other models, which lint does not follow.
/* verilator lint_off UNUSEDSIGNAL */
// The package file also holds its classes.
/* verilator lint_off DECLFILENAME */
// Associative array iterators return int by definition.
/* verilator lint_off WIDTHTRUNC */
// Counts are widened to the 64-bit counter width on purpose.
/* verilator lint_off WIDTHEXPAND */
package bnl_ref_model;
  import bnl_pkg::*;
  import bnl_tb_pkg::*;

  localparam int PortLanA = 0;
  localparam int PortLanB = 1;
  localparam int PortInterlink = 2;
  localparam int PortHost = 3;
  localparam realtime CloseCopies = 200.0;  // ns between copies whose order is open

  // LINE RATE AND ADMISSION ALLOWANCES
  localparam realtime ByteTime = 0.8;  // ns at 10 Gb/s
  localparam int WireOverhead = 20;  // preamble, delimiter and the 12-byte average gap
  localparam real ClockTolerance = 100.0e-6;
  localparam realtime LateAdmission = 96 * 6.4;  // ns from last word in to admission

  // FRAMES PAST THE QUEUES
  // The interface note's bound on the frames of a port taken by its reader
  // and not yet sent whole, when no frame written to the buffer is shorter
  // than smallest bytes as stored. Its stages are the reader (one frame
  // prefetched, one being read, and those whose last line waits in its
  // two-line FIFO), the editor's input of six words with the frame in the
  // sequencer, the 27 words from the sequencer's output to the MAC in frames
  // as sent, and the MAC's own pipeline.
  localparam int ReaderLines = 2;
  localparam int EditorInputWords = 6;
  localparam int EditorOutputWords = 27;

  function automatic int frames_past_queues(int port, int smallest);
    int lines;
    int stored_words;
    int sent_words;
    int reader;
    int editor_input;
    int sent_side;
    lines = (smallest + LineBytes - 1) / LineBytes;
    stored_words = (smallest + DataBytes - 1) / DataBytes;
    sent_words = (port < NumLans ? MinStoredBytes + TrailerBytes : MinStoredBytes);
    sent_words = (sent_words + DataBytes - 1) / DataBytes;
    reader = 3 + (ReaderLines - 1) / lines;
    editor_input = 1 + EditorInputWords / stored_words;
    sent_side = 1 + (EditorOutputWords - 1) / sent_words;
    return reader + editor_input + sent_side + 1;
  endfunction

  // DROP-TABLE AGING
  localparam realtime DropTick = 65_536.0;  // ns
  localparam int DropForgetReset = 6104;
  localparam int DropForgetLimit = 15872;

  typedef enum int {
    ENTRY_LIVE,
    ENTRY_EXPIRED,
    ENTRY_OPEN  // either, by the tick granularity
  } entry_state_e;

  // DROP_FORGET holds bits 15:0 of a write, and a value above the limit
  // is held as the limit.
  function automatic logic [15:0] held_drop_forget(logic [31:0] written);
    if (int'(written[15:0]) > DropForgetLimit) return 16'(DropForgetLimit);
    return written[15:0];
  endfunction

  typedef struct {
    int min_count;
    int max_count;
    int got;
    logic [3:0] sources;  // ports the host may name in tuser
    bit trailer;  // trailer_valid the host must see
  } expect_t;

  class copy_template;
    byte_q_t bytes;
    int seq_offset;  // a number the box draws, -1 when the bytes are fixed

    function new(byte_q_t data, int offset);
      bytes = data;
      seq_offset = offset;
    endfunction
  endclass

  class prp_model;

    // CONFIGURATION
    mac_t box_mac = 48'h02_00_00_00_00_01;
    bit host_broadcast = 1;
    bit host_broadcast_open = 0;  // a commit may apply either value of host_broadcast
    bit host_multicast = 0;
    bit host_promiscuous = 0;
    bit host_supervision = 0;
    int max_len[3] = '{1528, 1528, 1522};
    bit seq_gaps_ok = 0;  // admission may drop a numbered frame
    bit lossy[4] = '{0, 0, 0, 0};  // missing frames tolerated on a port
    bit bad_frames_ok[4] = '{0, 0, 0, 0};  // aborted frames tolerated on a port
    bit tolerant_port[4] = '{0, 0, 0, 0};  // frames given now may be lost on a port
    bit host_refuses = 0;  // every host class at threshold 0, so the host admits nothing
    bit verbose = 0;

    // HSR MODES
    box_mode_e mode = MODE_PRP;  // active
    logic [2:0] prp_net_id = 3'd1;
    int ring_hold = 4;  // 65.536 us ticks
    box_mode_e shadow_mode = MODE_PRP;
    logic [2:0] shadow_net_id = 3'd1;
    int shadow_ring_hold = 4;
    logic [3:0] port_enable = 4'hF;
    logic [3:0] shadow_port_enable = 4'hF;
    bit commit_refused = 0;
    bit hsr_used = 0;  // an HSR mode was active, so its counters are checked

    // CLASSES AND ADMISSION
    // A copy of a class marked refusable at its egress port may be refused
    // there. Its refusal is then expected in that port's admission drop
    // counter of the class.
    int pcp_class[8];
    int default_class[4];
    int ptp_class;
    int shadow_pcp_class[8];
    int shadow_default_class[4];
    int shadow_ptp_class;
    bit refusable[4][NumClasses] = '{default: 0};
    int refusable_class[4][logic [63:0]];  // class of the refusable copies of a frame
    int refusable_copies[4][logic [63:0]];

    // STATE
    typedef struct {
      logic [15:0] highest;  // modular maximum of the numbers seen
      logic [7:0] wrap;
      logic [15:0] base;  // window base, for counting only
      int run[2];  // agreeing out-of-window frames so far, per receiving LAN
      logic [15:0] candidate[2];  // number each run would move the base to
      bit kept_valid[2];  // latest frame behind the highest, per receiving LAN
      logic [15:0] kept[2];
    } node_t;
    typedef logic [71:0] drop_key_t;

    int seq_window = 16384;
    int drop_forget = DropForgetReset;  // active value
    node_t nodes[mac_t];
    realtime learn_time[mac_t];
    bit learn_held[mac_t];  // learn time held back, so it excludes nothing live
    int drop_table[drop_key_t];
    realtime drop_time[drop_key_t];
    int drop_back[drop_key_t];  // ticks by which table access moved the stamp back
    // Entries of a removed node entry, or stamped before the node's learn
    // time, by source MAC and sequence number. A relearned node never
    // matches them, and its first insert of the same number replaces one,
    // counted when it is live and came from the other LAN.
    int earlier_entry[logic [63:0]];
    drop_key_t earlier_key[logic [63:0]];
    realtime earlier_time[logic [63:0]];
    int earlier_back[logic [63:0]];
    bit replaced_counted;  // the last copy passed replaced a counted entry
    bit replaced_expired;  // the last copy passed met its first copy's entry expired
    longint other_lan_discards = 0;
    int out_of_window = 0;
    int discards = 0;
    int passed_copies[logic [63:0]];  // copies of each trailered frame that passed discard
    int rule_duplicates = 0;  // frames the rules themselves let through twice
    bit check_counters = 1;
    bit evictions_possible = 0;  // the box may have evicted the entry a copy hits here
    longint mib_low[int];  // counters the box must show at least
    longint mib_high[int];  // and at most
    expect_t expected[4][logic [63:0]];
    string description[logic [63:0]];
    bit lan_unique[logic [63:0]];
    logic [15:0] lan_seq[2][logic [63:0]];
    logic [15:0] port2_seq[logic [63:0]];  // coupling: number of each frame's port 2 copy
    logic [63:0] source_order[mac_t][$];
    bit sup_seq[mac_t][logic [15:0]];
    logic [15:0] sup_lan_seq[2][logic [47:0]];
    int errors = 0;
    int frames_in[4] = '{0, 0, 0, 0};
    int frames_out[4] = '{0, 0, 0, 0};
    int supervision_out[3] = '{0, 0, 0};
    bit reading_counters = 0;  // the counters are being read at the end
    int supervision_while_reading[2] = '{0, 0};
    int bad_out[4] = '{0, 0, 0, 0};
    int dropped_at_ingress = 0;

    function new();
      reset_classes();
    endfunction

    function void fail(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    // Digest of a stored frame, with the PTP correctionField masked
    // because the box rewrites it.
    function logic [63:0] key(byte_q_t data);
      byte_q_t masked;
      int offset;
      masked = data;
      if (is_ptp_event(data)) begin
        offset = 22 + 4 * vlan_tags(data);
        for (int i = 0; i < 8 && offset + i < masked.size(); i++) masked[offset+i] = 8'h00;
      end
      return digest(masked);
    endfunction

    function bit host_wanted(byte_q_t data);
      if (get_mac(data, 0) == box_mac) return 1;
      if (host_promiscuous) return 1;
      if (is_broadcast(data)) return host_broadcast || host_broadcast_open;
      if (is_group(data)) return host_multicast;
      return 0;
    endfunction

    function void expect_frame(int port, logic [63:0] digest_value, bit tolerant,
                               logic [3:0] sources = 4'b0000, bit trailer = 0);
      if (port == PortHost && host_refuses) return;
      if (!expected[port].exists(digest_value)) begin
        expected[port][digest_value] = '{0, 0, 0, 4'b0000, 0};
      end
      if (!tolerant && !tolerant_port[port]) expected[port][digest_value].min_count++;
      expected[port][digest_value].max_count++;
      expected[port][digest_value].sources |= sources;
      expected[port][digest_value].trailer = trailer;
      if (!description.exists(digest_value)) description[digest_value] = "";
    endfunction

    function void describe(logic [63:0] digest_value, byte_q_t data, string origin);
      string text;
      text = $sformatf("%s, %0d bytes %s", origin, data.size(), hex(data));
      if (text.len() > 96) text = {text.substr(0, 95), "..."};
      description[digest_value] = text;
    endfunction

    // INGRESS RULES
    // Returns 1 when the port's receive side keeps the frame.
    // COUNTERS
    // An uncertain event raises only the upper bound, for outcomes the
    // rules leave open or frames caught by a reset.
    function void count(int index, longint amount = 1, bit uncertain = 0);
      if (!mib_low.exists(index)) begin
        mib_low[index]  = 0;
        mib_high[index] = 0;
      end
      if (!uncertain) mib_low[index] += amount;
      mib_high[index] += amount;
    endfunction

    // Counters checked in every test, zero unless the model counted them.
    function void add_standard_counters();
      mib_port_e port_ids[10];
      mib_box_e  box_ids [17];
      port_ids = '{
          MIB_RX_FRAMES,
          MIB_RX_OCTETS,
          MIB_RX_FCS_ERRORS,
          MIB_RX_RUNTS,
          MIB_RX_OVERSIZE,
          MIB_RX_CODE_ERRORS,
          MIB_RX_TRUNCATED,
          MIB_RX_OVERFLOW,
          MIB_TX_FRAMES,
          MIB_NO_BUFFER
      };
      box_ids = '{
          MIB_DUP_DISCARD_A,
          MIB_DUP_DISCARD_B,
          MIB_SAME_LAN_REPEAT,
          MIB_OUT_OF_WINDOW,
          MIB_DROP_EVICTIONS,
          MIB_WRONG_LAN_A,
          MIB_WRONG_LAN_B,
          MIB_SIZE_MISMATCH,
          MIB_NO_TRAILER,
          MIB_OWN_REMOVED_A,
          MIB_OWN_REMOVED_B,
          MIB_RING_REPEAT_A,
          MIB_RING_REPEAT_B,
          MIB_THROUGH_UNICAST,
          MIB_RING_UNTAGGED_A,
          MIB_RING_UNTAGGED_B,
          MIB_TAG_SIZE_MISMATCH
      };
      for (int port = 0; port < 3; port++) begin
        foreach (port_ids[i]) count(port_mib(port, port_ids[i]), 0);
      end
      foreach (box_ids[i]) begin
        if (hsr_used || int'(box_ids[i]) < int'(MIB_OWN_REMOVED_A)) begin
          count(box_mib(box_ids[i]), 0);
        end
      end
    endfunction

    function int port_mib(int port, mib_port_e id);
      return port * MibPerPort + int'(id);
    endfunction

    function int box_mib(mib_box_e id);
      return NumPorts * MibPerPort + int'(id);
    endfunction

    // Receive outcome of the MAC, first rule that applies.
    function bit admitted_at_port(int port, byte_q_t framed, bit code_error, bit truncated,
                                  bit tolerant);
      if (truncated) begin
        count(port_mib(port, MIB_RX_TRUNCATED), 1, 1);
        count(port_mib(port, MIB_RX_CODE_ERRORS), 1, 1);
        return 0;
      end
      if (code_error) begin
        count(port_mib(port, MIB_RX_CODE_ERRORS), 1, tolerant);
        return 0;
      end
      if (framed.size() < 64) begin
        count(port_mib(port, MIB_RX_RUNTS), 1, tolerant);
        return 0;
      end
      if (framed.size() > mac_limit(port)) begin
        count(port_mib(port, MIB_RX_OVERSIZE), 1, tolerant);
        return 0;
      end
      if (!fcs_good(framed)) begin
        count(port_mib(port, MIB_RX_FCS_ERRORS), 1, tolerant);
        return 0;
      end
      count(port_mib(port, MIB_RX_FRAMES), 1, tolerant);
      count(port_mib(port, MIB_RX_OCTETS), framed.size(), tolerant);
      return 1;
    endfunction

    // NODE STAGE AND DROP TABLE
    // Extended number of s within half the sequence space of a reference.
    function logic [23:0] extend(logic [7:0] ref_wrap, logic [15:0] ref_seq, logic [15:0] seq);
      logic [15:0] distance;
      logic [ 7:0] wrap;
      distance = seq - ref_seq;
      if (distance < 16'd32768) wrap = ref_wrap + 8'(seq < ref_seq);
      else wrap = ref_wrap - 8'(seq > ref_seq);
      return {wrap, seq};
    endfunction

    function bit near(logic [15:0] seq, logic [15:0] base);
      logic [15:0] distance;
      distance = seq - base;
      return int'(distance) <= seq_window || int'(distance) >= 65536 - seq_window;
    endfunction

    function bit ahead(logic [15:0] seq, logic [15:0] base);
      logic [15:0] distance;
      distance = seq - base;
      return distance != 16'd0 && distance < 16'd32768;
    endfunction

    // Returns 1 when this copy goes on, 0 when the drop table discards it.
    // Numbering follows the node's highest alone, and the window with its
    // runs only counts out-of-window frames.
    // A node entry removed through table access: the node is relearned by
    // its next frame, and its drop entries stay in the table.
    function void forget_node(mac_t source);
      drop_key_t keys[$];
      void'(nodes.delete(source));
      void'(ring_known.delete(source));
      void'(prp_side.delete(source));
      foreach (drop_table[entry_key]) begin
        if (entry_key[71:24] == source) keys.push_back(entry_key);
      end
      foreach (keys[k]) move_to_earlier(keys[k]);
    endfunction

    function int back_of(drop_key_t entry_key);
      return drop_back.exists(entry_key) ? drop_back[entry_key] : 0;
    endfunction

    function void move_to_earlier(drop_key_t entry_key);
      logic [63:0] short_key;
      short_key = {entry_key[71:24], entry_key[15:0]};
      earlier_entry[short_key] = drop_table[entry_key];
      earlier_key[short_key] = entry_key;
      earlier_time[short_key] = drop_time[entry_key];
      earlier_back[short_key] = back_of(entry_key);
      remove_entry(entry_key);
    endfunction

    function void remove_entry(drop_key_t entry_key);
      void'(drop_table.delete(entry_key));
      void'(drop_time.delete(entry_key));
      void'(drop_back.delete(entry_key));
    endfunction

    function void remove_earlier(logic [63:0] short_key);
      void'(earlier_entry.delete(short_key));
      void'(earlier_key.delete(short_key));
      void'(earlier_time.delete(short_key));
      void'(earlier_back.delete(short_key));
    endfunction

    // State of an entry made at a given time and moved back by some ticks.
    // Its age in ticks is known to within one tick either way, so an entry
    // is sure to be live below (DROP_FORGET - 1) ticks and sure to be
    // expired from (DROP_FORGET + 1) ticks.
    function entry_state_e entry_state(realtime made, int back);
      int whole;
      if (drop_forget == 0) return ENTRY_EXPIRED;
      whole = int'($floor(($realtime - made) / DropTick));
      if (back + whole + 1 < drop_forget) return ENTRY_LIVE;
      if (back + whole - 1 >= drop_forget) return ENTRY_EXPIRED;
      return ENTRY_OPEN;
    endfunction

    // The stamp of one drop entry moved back through table access. An entry
    // then stamped before its node's learn time counts as one of an earlier
    // node entry, unless that learn time is held back.
    function void age_entry(mac_t source, logic [15:0] seq, int ticks);
      drop_key_t keys  [$];
      realtime   stamp;
      foreach (drop_table[entry_key]) begin
        if (entry_key[71:24] == source && entry_key[15:0] == seq) keys.push_back(entry_key);
      end
      if (keys.size() != 1) begin
        fail($sformatf("%0d entries of %h number %0d to age", keys.size(), source, seq));
        return;
      end
      drop_back[keys[0]] = ticks;
      if (learn_held.exists(source) && learn_held[source]) return;
      stamp = drop_time[keys[0]] - realtime'(ticks) * DropTick;
      if (stamp < learn_time[source] - 2 * DropTick) move_to_earlier(keys[0]);
      else if (stamp < learn_time[source]) begin
        fail($sformatf("entry of %h number %0d aged to the tick of its learn", source, seq));
      end
    endfunction

    // A node entry learned now, its window based at its highest
    function void learn_node(mac_t source, logic [15:0] highest, logic [7:0] wrap, bit held);
      nodes[source] = '{
          highest: highest,
          wrap: wrap,
          base: highest,
          run: '{0, 0},
          candidate: '{16'd0, 16'd0},
          kept_valid: '{0, 0},
          kept: '{16'd0, 16'd0}
      };
      learn_time[source] = $realtime;
      learn_held[source] = held;
    endfunction

    // A node entry written through table access. Its learn time starts held
    // back, so the live entries of earlier node entries count again.
    function void write_node(mac_t source, logic [15:0] highest, logic [7:0] wrap);
      logic [63:0] short_keys[$];
      learn_node(source, highest, wrap, 1);

      // Software cannot see the PRP-side mark, so a written entry starts
      // PRP-side and never holds a unicast back from port 2.
      if (!ring_known.exists(source)) ring_known[source] = $realtime;
      mark_prp_side(source);
      foreach (earlier_entry[short_key]) begin
        if (short_key[63:16] == source) short_keys.push_back(short_key);
      end
      foreach (short_keys[k]) begin
        case (entry_state(
            earlier_time[short_keys[k]], earlier_back[short_keys[k]]
        ))
          ENTRY_LIVE: begin
            drop_table[earlier_key[short_keys[k]]] = earlier_entry[short_keys[k]];
            drop_time[earlier_key[short_keys[k]]]  = earlier_time[short_keys[k]];
            drop_back[earlier_key[short_keys[k]]]  = earlier_back[short_keys[k]];
          end
          ENTRY_OPEN:
          fail($sformatf("earlier entry of %h met in the open band of DROP_FORGET", source));
          default: ;
        endcase
        remove_earlier(short_keys[k]);
      end
    endfunction

    function bit discard_pass(int port, mac_t source, logic [15:0] seq);
      logic [23:0] extended;
      replaced_counted = 0;
      replaced_expired = 0;
      extended = number_frame(port == PortLanA ? 0 : 1, source, seq);
      return discard_decide(port, source, seq, extended);
    endfunction

    // Supervision frames are keyed on their source with the group bit set,
    // their number and wrap count 0, so they never meet a data frame's entry.
    function mac_t sup_source(mac_t source);
      return source | 48'h01_00_00_00_00_00;
    endfunction

    // Node stage: learns the source and numbers the frame from the node's
    // highest, with the receiving LAN's kept frame and window runs.
    function logic [23:0] number_frame(int lan, mac_t source, logic [15:0] seq);
      node_t node;
      logic [23:0] extended;
      int other;
      other = 1 - lan;
      if (!nodes.exists(source)) begin
        learn_node(source, seq, 8'd0, 0);
        extended = {8'd0, seq};
      end else begin
        node = nodes[source];

        // extended number
        if (ahead(seq, node.highest) || seq == node.highest) begin
          if (node.kept_valid[other] && int'(16'(node.kept[other] - seq)) < 16384) begin
            {node.wrap, node.highest} = extend(node.wrap, node.highest, node.kept[other]);
            extended = extend(node.wrap, node.highest, seq);
          end else begin
            extended = extend(node.wrap, node.highest, seq);
            {node.wrap, node.highest} = extended;
          end
          node.kept_valid = '{0, 0};
        end else begin
          extended = extend(node.wrap, node.highest, seq);
          node.kept_valid[lan] = 1;
          node.kept[lan] = seq;
        end

        // window and resynchronization runs
        if (near(seq, node.base)) begin
          if (ahead(seq, node.base)) node.base = seq;
          node.run = '{0, 0};
        end else begin
          out_of_window++;
          count(box_mib(MIB_OUT_OF_WINDOW));
          if (node.run[lan] > 0 && near(seq, node.candidate[lan])) begin
            node.run[lan]++;
            if (ahead(seq, node.candidate[lan])) node.candidate[lan] = seq;
          end else begin
            node.run[lan] = 1;
            node.candidate[lan] = seq;
          end
          if (node.run[lan] == 4) begin
            node.base = node.candidate[lan];
            node.run  = '{0, 0};
          end
        end
        nodes[source] = node;
      end
      return extended;
    endfunction

    function bit discard_decide(int port, mac_t source, logic [15:0] seq, logic [23:0] extended,
                                input bit insert = 1);
      drop_key_t entry_key;
      entry_key = {source, extended};
      if (verbose) begin
        $display("model: port %0d source %h seq %0d extended %0d:%0d", port, source, seq,
                 extended[23:16], extended[15:0]);
      end
      if (drop_table.exists(entry_key)) begin
        case (entry_state(
            drop_time[entry_key], back_of(entry_key)
        ))
          ENTRY_EXPIRED: begin
            remove_entry(entry_key);
            replaced_expired = 1;
          end
          ENTRY_OPEN: begin
            fail($sformatf("entry of %h number %0d met in the open band of DROP_FORGET", source, seq
                 ));
          end
          default: ;
        endcase
      end
      if (drop_table.exists(entry_key)) begin
        if (drop_table[entry_key] != port) begin
          // copies that end close together may reach the table in either
          // order, so only their sum is certain
          bit close;
          close = $realtime - drop_time[entry_key] < CloseCopies || evictions_possible;
          remove_entry(entry_key);
          other_lan_discards++;
          if (close) begin
            count(box_mib(MIB_DUP_DISCARD_A), 1, 1);
            count(box_mib(MIB_DUP_DISCARD_B), 1, 1);
          end else begin
            count(box_mib(port == PortLanA ? MIB_DUP_DISCARD_A : MIB_DUP_DISCARD_B));
          end
        end else begin
          count(box_mib(MIB_SAME_LAN_REPEAT));
        end
        discards++;
        return 0;
      end
      if (!insert) return 1;
      if (earlier_entry.exists({source, seq})) begin
        case (entry_state(
            earlier_time[{source, seq}], earlier_back[{source, seq}]
        ))
          ENTRY_LIVE: begin
            if (earlier_entry[{source, seq}] != port) begin
              count(box_mib(MIB_DROP_EVICTIONS));
              replaced_counted = 1;
            end
          end
          ENTRY_EXPIRED: replaced_expired = 1;
          default: begin
            fail($sformatf(
                 "earlier entry of %h number %0d met in the open band of DROP_FORGET", source, seq
                 ));
          end
        endcase
        remove_earlier({source, seq});
      end
      drop_table[entry_key] = port;
      drop_time[entry_key]  = $realtime;
      return 1;
    endfunction

    function void lan_in(int port, byte_q_t framed, bit code_error = 0, bit tolerant = 0,
                         bit truncated = 0);
      byte_q_t stored;
      byte_q_t out;
      bit has_trailer;
      bit too_long;
      logic [15:0] sup_number;
      logic [63:0] digest_value;
      if (mode_is_hsr(mode)) begin
        ring_in(port, framed, code_error, tolerant, truncated);
        return;
      end
      frames_in[port]++;
      if (!admitted_at_port(port, framed, code_error, truncated, tolerant)) begin
        dropped_at_ingress++;
        return;
      end
      stored = strip_fcs(framed);
      has_trailer = trailer_valid(stored);
      too_long = !has_trailer && framed.size() > max_len[PortInterlink];
      if (has_trailer) begin
        if (trailer_lan(stored) != (port == PortLanA ? 4'hA : 4'hB)) begin
          count(box_mib(port == PortLanA ? MIB_WRONG_LAN_A : MIB_WRONG_LAN_B), 1, tolerant);
        end
      end else if (get16(stored, stored.size() - 2) == Suffix) begin
        count(box_mib(MIB_SIZE_MISMATCH), 1, tolerant || too_long);
      end
      if (!has_trailer) begin
        count(box_mib(MIB_NO_TRAILER), 1, tolerant || too_long || is_supervision(stored));
      end
      // A trailered supervision frame takes the drop table under its own key
      // and leaves every node's numbers alone, so the host takes one copy.
      // The host is its only destination, and a copy the host does not take
      // inserts no entry.
      if (is_supervision(stored)) begin
        if (!has_trailer) begin
          if (host_supervision) expect_frame(PortHost, key(pad60(stored)), 1, 4'b0011, 0);
          return;
        end
        replaced_counted = 0;
        replaced_expired = 0;
        sup_number = trailer_seq(stored);
        if (!discard_decide(port, sup_source(get_mac(stored, 6)), sup_number, {8'd0, sup_number},
                            host_supervision && !host_refuses))
          return;
        out = pad60(drop_tail(stored, Trailer));
        if (host_supervision) expect_frame(PortHost, key(out), tolerant, 4'b0011, 1);
        return;
      end
      if (too_long) begin
        count(port_mib(port, MIB_RX_OVERSIZE), 1, tolerant);
        dropped_at_ingress++;
        return;
      end
      out = pad60(has_trailer ? drop_tail(stored, Trailer) : stored);
      digest_value = key(out);
      describe(digest_value, framed, has_trailer ? $sformatf(
               "LAN %0d seq %0d", port, trailer_seq(stored)) : $sformatf("LAN %0d untrailered", port
               ));
      if (has_trailer && !is_ptp_event(stored)) begin
        if (!discard_pass(port, get_mac(stored, 6), trailer_seq(stored))) begin
          // a reset may have cleared the entry that discards this copy
          if (tolerant) expect_outputs(out, digest_value, 1, has_trailer);
          return;
        end
        if (passed_copies.exists(digest_value)) begin
          passed_copies[digest_value]++;
          if (!tolerant && !evictions_possible && !replaced_counted && !replaced_expired) begin
            rule_duplicates++;
            $display("model: both copies numbered apart and delivered: %s",
                     description[digest_value]);
          end
        end else begin
          passed_copies[digest_value] = 1;
        end
      end
      expect_outputs(out, digest_value, tolerant, has_trailer);
    endfunction

    function void expect_outputs(byte_q_t out, logic [63:0] digest_value, bit tolerant,
                                 bit has_trailer);
      expect_frame(PortInterlink, digest_value, tolerant);
      if (host_wanted(out)) begin
        expect_frame(PortHost, digest_value, tolerant, 4'b0011, has_trailer);
      end
    endfunction

    function void interlink_in(byte_q_t framed, bit code_error = 0, bit tolerant = 0,
                               bit truncated = 0);
      byte_q_t out;
      logic [63:0] digest_value;
      if (mode_is_hsr(mode)) begin
        hsr_interlink_in(framed, code_error, tolerant, truncated);
        return;
      end
      frames_in[PortInterlink]++;
      if (!admitted_at_port(PortInterlink, framed, code_error, truncated, tolerant)) begin
        dropped_at_ingress++;
        return;
      end
      out = pad60(strip_fcs(framed));
      digest_value = key(out);
      describe(digest_value, framed, "interlink");
      if (host_wanted(out)) expect_frame(PortHost, digest_value, tolerant, 4'b0100, 0);
      expect_frame(PortLanA, digest_value, tolerant);
      expect_frame(PortLanB, digest_value, tolerant);
      source_order[get_mac(out, 6)].push_back(digest_value);
    endfunction

    // A host frame carries no FCS. An empty mask means both LANs.
    function void host_in(byte_q_t stored, logic [3:0] mask, bit tolerant = 0);
      byte_q_t out;
      logic [63:0] digest_value;
      if (mode_is_hsr(mode)) begin
        hsr_host_in(stored, mask, tolerant);
        return;
      end
      frames_in[PortHost]++;
      count(port_mib(PortHost, MIB_RX_FRAMES), 1, tolerant);
      if (mask[2:0] == 3'b000) mask = 4'b0011;
      mask[PortHost] = 1'b0;
      out = pad60(stored);
      digest_value = key(out);
      describe(digest_value, stored, $sformatf("host mask %b", mask));
      if (mask[PortLanA]) expect_frame(PortLanA, digest_value, tolerant);
      if (mask[PortLanB]) expect_frame(PortLanB, digest_value, tolerant);
      if (mask[PortInterlink]) expect_frame(PortInterlink, digest_value, tolerant);
      if (mask[PortLanA] || mask[PortLanB]) source_order[get_mac(out, 6)].push_back(digest_value);
    endfunction

    // HSR MODES
    // Ring ports are 0 and 1. A drop entry holds the mask of the ports its
    // frame arrived on (bit 2 for port 2 in the coupling modes).
    typedef enum int {
      RING_MISS,
      RING_OTHER_PORT,
      RING_REPEAT
    } ring_hit_e;

    int ring_mask[drop_key_t];
    realtime ring_time[drop_key_t];
    longint ring_order[drop_key_t];
    longint ring_inserts = 0;
    bit poison_next_insert = 0;  // the next insert is written with an uncorrectable error
    bit poisoned[drop_key_t];
    int prior_mask;  // mask the last hit found
    realtime ring_known[mac_t];  // node table entries of the HSR modes, by learn time
    realtime prp_side[mac_t];  // coupling: entries marked PRP-side, by time of the mark
    int interlink_sent[logic [63:0]];  // port 2 frames of the HSR modes, expected or not
    realtime proxied[mac_t];  // proxy table entries, by learn time
    copy_template templates[4][logic [63:0]][$];  // copies a ring or port 2 frame may carry
    longint other_lan_discards_open = 0;  // discards the rules may count or not
    int ring_repeats = 0;
    int own_removed = 0;
    realtime RecentLearn = 2000.0;  // ns in which a learn and a lookup may cross

    function logic [3:0] own_lan_id();
      return mode == MODE_HSR_PRP_B ? 4'hB : 4'hA;
    endfunction

    function logic own_lan_bit();
      return mode == MODE_HSR_PRP_B;
    endfunction

    // The port 2 MAC takes the LAN maximum in the coupling modes.
    function int mac_limit(int port);
      if (port == PortInterlink && mode_is_coupling(mode)) return max_len[PortLanA];
      return max_len[port];
    endfunction

    function void set_mode(box_mode_e new_mode, logic [2:0] net_id);
      if (new_mode != mode) clear_tables();
      mode = new_mode;
      prp_net_id = net_id;
      if (mode_is_hsr(mode)) hsr_used = 1;
      shadow_mode   = new_mode;
      shadow_net_id = net_id;
    endfunction

    function void clear_tables();
      nodes.delete();
      learn_time.delete();
      learn_held.delete();
      drop_table.delete();
      drop_time.delete();
      drop_back.delete();
      earlier_entry.delete();
      earlier_key.delete();
      earlier_time.delete();
      earlier_back.delete();
      ring_mask.delete();
      ring_time.delete();
      ring_order.delete();
      ring_known.delete();
      prp_side.delete();
    endfunction

    // REGISTERS OF THE MODES
    function int held_class(logic [2:0] written);
      return int'(written) >= NumClasses ? NumClasses - 1 : int'(written);
    endfunction

    function void reset_classes();
      for (int k = 0; k < 8; k++) shadow_pcp_class[k] = k * NumClasses / 8;
      for (int p = 0; p < 4; p++) shadow_default_class[p] = 0;
      shadow_ptp_class = NumClasses - 1;
      pcp_class = shadow_pcp_class;
      default_class = shadow_default_class;
      ptp_class = shadow_ptp_class;
    endfunction

    function void cfg_write(logic [15:0] addr, logic [31:0] data);
      case (addr)
        RegPcpClass: for (int k = 0; k < 8; k++) shadow_pcp_class[k] = held_class(data[3*k+:3]);
        RegDefaultClass:
        for (int p = 0; p < 4; p++) shadow_default_class[p] = held_class(data[4*p+:3]);
        RegPtpClass: shadow_ptp_class = held_class(data[2:0]);
        RegBoxMode: begin
          shadow_mode   = box_mode_e'(data[1:0]);
          shadow_net_id = data[6:4];
        end
        RegRingHold: shadow_ring_hold = int'(data[15:0]);
        RegPortEnable: shadow_port_enable = data[3:0];
        default: ;
      endcase
    endfunction

    // Returns 1 when the commit is refused. A change of mode or net
    // identifier needs ports 0 to 2 disabled in the active configuration.
    function bit cfg_commit();
      bit changes;
      changes = shadow_mode != mode || shadow_net_id != prp_net_id;
      if ((changes && port_enable[2:0] != 3'b000) || (mode_is_coupling(
              shadow_mode
          ) && shadow_net_id == 3'd0)) begin
        commit_refused = 1;
        return 1;
      end
      if (shadow_mode != mode) clear_tables();
      mode = shadow_mode;
      prp_net_id = shadow_net_id;
      if (mode_is_hsr(mode)) hsr_used = 1;
      ring_hold = shadow_ring_hold;
      port_enable = shadow_port_enable;
      pcp_class = shadow_pcp_class;
      default_class = shadow_default_class;
      ptp_class = shadow_ptp_class;
      commit_refused = 0;
      return 0;
    endfunction

    // A core reset alone keeps the mode and net identifier.
    function void core_reset();
      clear_tables();
      ring_hold = 4;
      shadow_ring_hold = 4;
      port_enable = 4'hF;
      shadow_port_enable = 4'hF;
      shadow_mode = mode;
      shadow_net_id = prp_net_id;
      reset_classes();
      commit_refused = 0;
    endfunction

    function void full_reset();
      core_reset();
      mode = MODE_PRP;
      prp_net_id = 3'd1;
      shadow_mode = MODE_PRP;
      shadow_net_id = 3'd1;
      proxied.delete();
    endfunction

    // TABLES
    function bit known_node(mac_t mac, output bit recent);
      recent = 0;
      if (!ring_known.exists(mac)) return 0;
      recent = $realtime - ring_known[mac] < RecentLearn;
      return 1;
    endfunction

    // A PRP-side mark stays for the life of the entry.
    function void mark_prp_side(mac_t mac);
      if (!prp_side.exists(mac)) prp_side[mac] = $realtime;
    endfunction

    function bit is_prp_side(mac_t mac, output bit recent);
      recent = 0;
      if (!prp_side.exists(mac)) return 0;
      recent = $realtime - prp_side[mac] < RecentLearn;
      return 1;
    endfunction

    function bit is_proxied(mac_t mac, output bit recent);
      recent = 0;
      if (!proxied.exists(mac)) return 0;
      recent = $realtime - proxied[mac] < RecentLearn;
      return 1;
    endfunction

    function void learn_proxy(mac_t mac);
      if (!proxied.exists(mac)) proxied[mac] = $realtime;
    endfunction

    // A supervision frame of type 20, 21 or 23 teaches the node table its
    // TLV1 MAC. In the coupling modes the entry is marked PRP-side when the
    // partner RedBox brought the frame in.
    function bit learn_supervision(byte_q_t plain, logic [3:0] path);
      int offset;
      offset = 12 + 4 * vlan_tags(plain);
      if (plain.size() < offset + 14) return 0;
      if (plain[offset+6] inside {SupTlvPrpDuplicateDiscard, SupTlvPrpDuplicateAccept, SupTlvHsr})
      begin
        if (!ring_known.exists(get_mac(plain, offset + 8))) begin
          ring_known[get_mac(plain, offset+8)] = $realtime;
        end
        if (mode_is_coupling(mode) && path[3:1] == prp_net_id) begin
          mark_prp_side(get_mac(plain, offset + 8));
        end
        return 1;
      end
      return 0;
    endfunction

    // Entries still certain to be in the table: far fewer inserted since
    // than the table holds, and not expired.
    function bit ring_entry_sure(drop_key_t entry_key);
      return ring_inserts - ring_order[entry_key] < longint'(DropEntries / 2);
    endfunction

    // Copies that end close together may reach the table in either order,
    // so which of them is delivered, and which port counts the other, is
    // open (close).
    function ring_hit_e ring_lookup(int port, mac_t source, logic [15:0] seq, output bit open,
                                    output bit close, input bit insert = 1,
                                    input bit supervision = 0);
      logic [23:0] extended;
      drop_key_t entry_key;
      open  = 0;
      close = 0;
      if (supervision) begin
        entry_key = {sup_source(source), 8'd0, seq};
      end else begin
        // a port 2 frame takes the node-stage lane of this RedBox's LAN
        extended  = number_frame(port == PortInterlink ? int'(own_lan_bit()) : port, source, seq);
        entry_key = {source, extended};
      end
      if (ring_mask.exists(entry_key)) begin
        case (entry_state(
            ring_time[entry_key], 0
        ))
          ENTRY_EXPIRED: begin
            void'(ring_mask.delete(entry_key));
            void'(ring_time.delete(entry_key));
            void'(ring_order.delete(entry_key));
          end
          ENTRY_OPEN: open = 1;
          default: ;
        endcase
      end
      if (ring_mask.exists(entry_key) && poisoned.exists(entry_key)) begin
        void'(ring_mask.delete(entry_key));
        void'(ring_time.delete(entry_key));
        void'(ring_order.delete(entry_key));
        void'(poisoned.delete(entry_key));
        count(box_mib(MIB_DROP_UNCORRECTABLE));
      end
      if (ring_mask.exists(entry_key)) begin
        if (!ring_entry_sure(entry_key)) open = 1;
        close = $realtime - ring_time[entry_key] < CloseCopies;
        prior_mask = ring_mask[entry_key];
        if (ring_mask[entry_key][port]) return RING_REPEAT;
        ring_mask[entry_key] |= 1 << port;
        return RING_OTHER_PORT;
      end
      if (!insert) return RING_MISS;
      ring_mask[entry_key]  = 1 << port;
      ring_time[entry_key]  = $realtime;
      ring_order[entry_key] = ring_inserts;
      ring_inserts++;
      if (poison_next_insert) begin
        poisoned[entry_key] = 1;
        poison_next_insert  = 0;
      end
      // the oldest way is replaced from here on, counted when it is younger
      // than RING_HOLD
      if (ring_inserts > longint'(DropEntries / 2)) begin
        evictions_possible = 1;
        count(box_mib(MIB_DROP_EVICTIONS), 1, 1);
      end
      return RING_MISS;
    endfunction

    // An uncorrectable entry met by a frame is invalidated and the frame
    // taken as a miss.
    function void ring_entry_lost(mac_t source, logic [15:0] seq);
      drop_key_t keys[$];
      foreach (ring_mask[entry_key]) begin
        if (entry_key[71:24] == source && entry_key[15:0] == seq) keys.push_back(entry_key);
      end
      foreach (keys[k]) begin
        void'(ring_mask.delete(keys[k]));
        void'(ring_time.delete(keys[k]));
        void'(ring_order.delete(keys[k]));
      end
      count(box_mib(MIB_DROP_UNCORRECTABLE));
    endfunction

    // EXPECTED COPIES
    // Class of a frame at its destinations. The HSR tag sits behind the VLAN
    // tags and is not one of them.
    function int frame_class(int source_port, byte_q_t plain);
      if (is_ptp_event(plain)) return ptp_class;
      if (vlan_tags(plain) > 0) return pcp_class[plain[14][7:5]];
      return default_class[source_port];
    endfunction

    function void expect_copy(int port, logic [63:0] digest_value, byte_q_t bytes, int seq_offset,
                              bit tolerant, int tclass = -1);
      if (tclass >= 0 && refusable[port][tclass]) begin
        refusable_class[port][digest_value] = tclass;
        if (!refusable_copies[port].exists(digest_value)) refusable_copies[port][digest_value] = 0;
        refusable_copies[port][digest_value]++;
        tolerant = 1;
      end
      expect_frame(port, digest_value, tolerant);
      begin
        copy_template wanted;
        wanted = new(bytes, seq_offset);
        templates[port][digest_value].push_back(wanted);
      end
    endfunction

    // correctionField of a PTP event frame, which the box rewrites
    function int correction_at(byte_q_t data);
      int offset;
      offset = 12 + 4 * vlan_tags(data);
      if (data.size() < offset + 2) return -1;
      if (get16(data, offset) == HsrEtherType) offset += HsrTag;
      if (data.size() < offset + 3) return -1;
      if (get16(data, offset) != 16'h88F7 || data[offset+2][3:0] >= 4) return -1;
      return offset + 10;
    endfunction

    // Compares a sent copy with its template, except a number the box draws
    // and a correctionField.
    // Returns the first byte where a sent copy differs from a template,
    // except a number the box draws and a correctionField, or -1.
    function int first_difference(copy_template wanted, byte_q_t seen);
      int correction;
      correction = correction_at(wanted.bytes);
      if (seen.size() != wanted.bytes.size()) return 0;
      foreach (seen[i]) begin
        if (wanted.seq_offset >= 0 && (i == wanted.seq_offset || i == wanted.seq_offset + 1))
          continue;
        if (correction >= 0 && i >= correction && i < correction + 8) continue;
        if (seen[i] !== wanted.bytes[i]) return i;
      end
      return -1;
    endfunction

    // A frame can leave a port as more than one copy (the box's own and one
    // passed on), so the sent copy takes the first template it matches.
    function void check_template(int port, logic [63:0] digest_value, byte_q_t seen);
      copy_template wanted;
      int seq_offset;
      int at;
      logic [15:0] seq;
      if (!templates[port].exists(digest_value) || templates[port][digest_value].size() == 0)
        return;
      at = -1;
      for (int k = 0; k < templates[port][digest_value].size(); k++) begin
        if (at < 0 && first_difference(templates[port][digest_value][k], seen) < 0) at = k;
      end
      if (at < 0) begin
        wanted = templates[port][digest_value][0];
        fail($sformatf(
             "port %0d sent %0d bytes differing at byte %0d: %s, model %0d bytes %s",
             port,
             seen.size(),
             first_difference(
                 wanted, seen
             ),
             hex(
                 seen
             ),
             wanted.bytes.size(),
             hex(
                 wanted.bytes
             )
             ));
        templates[port][digest_value].delete(0);
        return;
      end
      seq_offset = templates[port][digest_value][at].seq_offset;
      templates[port][digest_value].delete(at);
      if (seq_offset < 0) return;
      seq = get16(seen, seq_offset);
      for (int other = 0; other < 2; other++) begin
        if (other != port && lan_seq[other].exists(
                digest_value
            ) && lan_seq[other][digest_value] != seq) begin
          fail($sformatf(
               "copies numbered %0d on port %0d and %0d on port %0d: %s",
               lan_seq[other][digest_value],
               other,
               seq,
               port,
               hex(
                   seen
               )
               ));
        end
      end
      if (port != PortInterlink && port2_seq.exists(
              digest_value
          ) && port2_seq[digest_value] != seq) begin
        fail($sformatf(
             "copies numbered %0d on port 2 and %0d on port %0d: %s",
             port2_seq[digest_value],
             seq,
             port,
             hex(
                 seen
             )
             ));
      end
      if (port == PortInterlink) port2_seq[digest_value] = seq;
      else lan_seq[port][digest_value] = seq;
    endfunction

    // RING INGRESS
    function void ring_in(int port, byte_q_t framed, bit code_error, bit tolerant, bit truncated);
      byte_q_t stored;
      byte_q_t plain;
      mac_t src;
      mac_t dst;
      logic [3:0] path;
      logic [15:0] seq;
      logic [63:0] digest_value;
      ring_hit_e hit;
      bit open;
      bit too_long;
      bit stop_unicast;
      bit deliver;
      bit recent;
      bit dst_proxied;
      bit ptp;
      bit supervision;
      bit named;
      bit close;
      int forward_class;
      frames_in[port]++;
      if (!admitted_at_port(port, framed, code_error, truncated, tolerant)) begin
        dropped_at_ingress++;
        return;
      end
      stored = strip_fcs(framed);
      dst = get_mac(stored, 0);
      src = get_mac(stored, 6);
      too_long = !hsr_valid(stored) && framed.size() > max_len[PortInterlink];

      // over the interlink maximum without a valid tag, counted as oversize alone
      if (too_long) begin
        count(port_mib(port, MIB_RX_OVERSIZE), 1, tolerant);
        dropped_at_ingress++;
        return;
      end

      // untagged, or a tag of the wrong size
      if (!hsr_valid(stored)) begin
        if (hsr_tag_seen(stored)) count(box_mib(MIB_TAG_SIZE_MISMATCH), 1, tolerant);
        else
          count(box_mib(port == PortLanA ? MIB_RING_UNTAGGED_A : MIB_RING_UNTAGGED_B), 1, tolerant);
        if (dst == box_mac) begin
          plain = pad60(stored);
          digest_value = key(plain);
          describe(digest_value, framed, $sformatf("ring %0d untagged", port));
          expect_frame(PortHost, digest_value, tolerant, 4'b0011, 0);
        end
        return;
      end
      path = hsr_path(stored);
      seq = hsr_seq(stored);
      plain = strip_hsr_tag(stored);
      digest_value = key(pad60(plain));
      describe(digest_value, framed, $sformatf("ring %0d path %h seq %0d", port, path, seq));

      // own frame gone round
      if (src == box_mac || proxied.exists(
              src
          ) || (mode_is_coupling(
              mode
          ) && path == {prp_net_id, own_lan_bit()})) begin
        own_removed++;
        count(box_mib(port == PortLanA ? MIB_OWN_REMOVED_A : MIB_OWN_REMOVED_B), 1, tolerant);
        return;
      end

      // node stage and drop table, a supervision frame learning the node it names
      supervision = is_supervision(plain);
      ptp = is_ptp_event(plain);
      named = supervision && learn_supervision(plain, path);
      if (!named && !ring_known.exists(src)) ring_known[src] = $realtime;
      if (!supervision && mode_is_coupling(mode) && path[3:1] == prp_net_id) mark_prp_side(src);
      hit = ring_lookup(port, src, seq, open, close, 1, supervision);
      tolerant = tolerant || open;
      if (hit == RING_REPEAT) begin
        ring_repeats++;
        count(box_mib(port == PortLanA ? MIB_RING_REPEAT_A : MIB_RING_REPEAT_B), 1, tolerant);
        if (open) begin
          other_lan_discards_open++;
          count(box_mib(MIB_DUP_DISCARD_A), 1, 1);
          count(box_mib(MIB_DUP_DISCARD_B), 1, 1);
          expect_ring_copies(port, stored, plain, digest_value, 1, 0);
        end
        return;
      end
      if (hit == RING_OTHER_PORT) begin
        if (!ptp && !open && !close) begin
          other_lan_discards++;
          count(box_mib(port == PortLanA ? MIB_DUP_DISCARD_A : MIB_DUP_DISCARD_B));
        end else if (!ptp && !open && !prior_mask[PortInterlink]) begin
          // one of the two copies is discarded, on either port
          other_lan_discards++;
          count(box_mib(MIB_DUP_DISCARD_A), 1, 1);
          count(box_mib(MIB_DUP_DISCARD_B), 1, 1);
        end else begin
          other_lan_discards_open++;
          count(box_mib(MIB_DUP_DISCARD_A), 1, 1);
          count(box_mib(MIB_DUP_DISCARD_B), 1, 1);
        end
      end

      // forwarding, except a unicast to the box or a proxied SAN
      dst_proxied  = is_proxied(dst, recent);
      stop_unicast = !is_group(plain) && (dst == box_mac || dst_proxied);
      if (!stop_unicast) begin
        forward_class = frame_class(port, plain);
        expect_copy(1 - port, digest_value, stored, -1, tolerant || recent, forward_class);
      end
      deliver = hit == RING_MISS || ptp || open;
      if (!deliver) return;
      expect_ring_copies(port, stored, plain, digest_value, tolerant || hit != RING_MISS,
                         hit == RING_MISS);
    endfunction

    // Copies of a ring frame for port 2 and the host.
    function void expect_ring_copies(int port, byte_q_t stored, byte_q_t plain,
                                     logic [63:0] digest_value, bit tolerant, bit first_copy);
      mac_t dst;
      bit recent_proxy;
      bit recent_node;
      bit recent_mark;
      bit dst_proxied;
      bit dst_known;
      bit dst_prp_side;
      bit through;
      bit to_port2;
      bit open;
      logic [3:0] path;
      int tclass;
      dst = get_mac(plain, 0);
      path = hsr_path(stored);
      dst_proxied = is_proxied(dst, recent_proxy);
      dst_known = known_node(dst, recent_node);
      dst_prp_side = mode_is_coupling(mode) && is_prp_side(dst, recent_mark);
      open = recent_proxy || recent_node || (mode_is_coupling(mode) && recent_mark);
      if (is_supervision(plain)) begin
        if (host_supervision) expect_frame(PortHost, digest_value, tolerant, 4'b0011, 1);
        return;
      end

      // A unicast to a ring node of the node table passes the box between
      // two ring nodes. In the coupling modes a node marked PRP-side takes
      // its unicasts from port 2, as the partner RedBox holds them back
      // from its own LAN. A frame of this PRP network never goes to port 2
      // and is no through unicast.
      if (is_group(plain) || dst_proxied) begin
        to_port2 = 1;
      end else begin
        through  = dst_known && !dst_prp_side;
        to_port2 = dst != box_mac && !through;
        if (first_copy && through && !(mode_is_coupling(mode) && path[3:1] == prp_net_id)) begin
          count(box_mib(MIB_THROUGH_UNICAST), 1, tolerant || open);
        end
      end
      if (is_group(plain)) open = 0;

      // frames the partner RedBox brought in
      if (mode_is_coupling(mode) && path[3:1] == prp_net_id) begin
        to_port2 = 0;
        open = 0;
      end
      if (to_port2 || open) begin
        byte_q_t out;
        out = pad60(plain);
        if (mode_is_coupling(mode)) out = add_trailer(out, hsr_seq(stored), own_lan_id());
        tclass = frame_class(port, plain);
        expect_copy(PortInterlink, digest_value, out, -1, tolerant || open, tclass);
      end
      if (host_wanted(plain)) expect_frame(PortHost, digest_value, tolerant, 4'b0011, 1);
    endfunction

    // PORT 2 INGRESS
    function void hsr_interlink_in(byte_q_t framed, bit code_error, bit tolerant, bit truncated);
      byte_q_t stored;
      byte_q_t body;
      logic [63:0] digest_value;
      bit has_trailer;
      bit too_long;
      frames_in[PortInterlink]++;
      if (!admitted_at_port(PortInterlink, framed, code_error, truncated, tolerant)) begin
        dropped_at_ingress++;
        return;
      end
      stored = strip_fcs(framed);
      has_trailer = mode_is_coupling(mode) && trailer_valid(stored);
      too_long = mode_is_coupling(mode) && !has_trailer && framed.size() > max_len[PortInterlink];
      if (mode_is_coupling(mode)) begin
        if (has_trailer) begin
          if (trailer_lan(stored) != own_lan_id()) begin
            count(box_mib(own_lan_bit() ? MIB_WRONG_LAN_B : MIB_WRONG_LAN_A), 1, tolerant);
          end
        end else begin
          if (get16(stored, stored.size() - 2) == Suffix) begin
            count(box_mib(MIB_SIZE_MISMATCH), 1, tolerant || too_long);
          end
          count(box_mib(MIB_NO_TRAILER), 1, tolerant || too_long || is_supervision(stored));
        end
        if (too_long) begin
          count(port_mib(PortInterlink, MIB_RX_OVERSIZE), 1, tolerant);
          dropped_at_ingress++;
          return;
        end
      end
      if (has_trailer) begin
        prp_lan_in(stored, tolerant);
        return;
      end

      // a SAN: both ring ports, numbered from its proxy entry
      body = pad60(stored);
      digest_value = key(body);
      describe(digest_value, framed, "port 2 SAN");
      learn_proxy(get_mac(stored, 6));
      for (int port = 0; port < 2; port++) begin
        expect_copy(port, digest_value, add_hsr_tag(stored, {3'd0, 1'(port)}, 16'd0), hsr_offset(
                    stored) + 4, tolerant, frame_class(PortInterlink, stored));
      end
      if (host_wanted(body)) expect_frame(PortHost, digest_value, tolerant, 4'b0100, 0);
      source_order[get_mac(stored, 6)].push_back(digest_value);
    endfunction

    // A trailered frame from the PRP LAN of this RedBox: into the ring with
    // its own number, and to the host once with its ring copies.
    function void prp_lan_in(byte_q_t stored, bit tolerant);
      byte_q_t body;
      logic [63:0] digest_value;
      logic [15:0] seq;
      logic [3:0] path;
      ring_hit_e hit;
      bit open;
      bit close;
      bit host_takes;
      int tclass;
      body = drop_tail(stored, Trailer);
      seq = trailer_seq(stored);
      path = {prp_net_id, trailer_lan(stored) == 4'hB};
      digest_value = key(pad60(body));
      tclass = frame_class(PortInterlink, body);
      describe(digest_value, stored, $sformatf("port 2 seq %0d", seq));
      for (int port = 0; port < 2; port++) begin
        expect_copy(port, digest_value, add_hsr_tag(body, path, seq), -1, tolerant, tclass);
      end
      if (!ring_known.exists(get_mac(stored, 6))) ring_known[get_mac(stored, 6)] = $realtime;
      mark_prp_side(get_mac(stored, 6));
      // the entry is inserted only when the host takes the frame
      host_takes = is_supervision(body) ? host_supervision : host_wanted(body);
      if (host_refuses) host_takes = 0;
      hit = ring_lookup(PortInterlink, get_mac(stored, 6), seq, open, close, host_takes,
                        is_supervision(body));
      // A port 2 frame that hits is not counted. Close to its ring copy the
      // box may have taken the ring copy second, which counts.
      if (hit != RING_MISS && close) begin
        other_lan_discards_open++;
        count(box_mib(MIB_DUP_DISCARD_A), 1, 1);
        count(box_mib(MIB_DUP_DISCARD_B), 1, 1);
      end
      // close copies: the host takes one of them, whichever came first
      if (hit == RING_MISS || open || is_ptp_event(body)) begin
        open = open || hit != RING_MISS;
        if (is_supervision(body)) begin
          if (host_supervision) expect_frame(PortHost, digest_value, 1, 4'b0111, 1);
        end else if (host_wanted(body)) begin
          expect_frame(PortHost, digest_value, tolerant || open, 4'b0111, 1);
        end
      end
    endfunction

    // HOST INGRESS
    // Both ring ports unless the mask says otherwise, and port 2 with a
    // trailer in the coupling modes.
    function void hsr_host_in(byte_q_t stored, logic [3:0] mask, bit tolerant);
      byte_q_t out;
      logic [63:0] digest_value;
      int tclass;
      frames_in[PortHost]++;
      count(port_mib(PortHost, MIB_RX_FRAMES), 1, tolerant);
      if (mask[2:0] == 3'b000) mask = 4'b0011;
      mask[PortHost] = 1'b0;
      if (mode_is_coupling(mode) && (mask[0] || mask[1]) && !is_supervision(stored)) begin
        mask[PortInterlink] = 1'b1;
      end
      out = pad60(stored);
      digest_value = key(out);
      tclass = frame_class(PortHost, stored);
      describe(digest_value, stored, $sformatf("host mask %b", mask));
      if (get_mac(stored, 6) != box_mac) learn_proxy(get_mac(stored, 6));
      for (int port = 0; port < 2; port++) begin
        if (mask[port]) begin
          expect_copy(port, digest_value, add_hsr_tag(stored, {3'd0, 1'(port)}, 16'd0), hsr_offset(
                      stored) + 4, tolerant, tclass);
        end
      end
      if (mask[PortInterlink]) begin
        if (mode_is_coupling(mode)) begin
          expect_copy(PortInterlink, digest_value, add_trailer(out, 16'd0, own_lan_id()),
                      out.size(), tolerant, tclass);
        end else begin
          expect_copy(PortInterlink, digest_value, out, -1, tolerant, tclass);
        end
      end
      if (mask[0] || mask[1]) source_order[get_mac(out, 6)].push_back(digest_value);
    endfunction

    // RING EGRESS
    function void ring_out(int port, xgmii_item item);
      byte_q_t stored;
      byte_q_t plain;
      mac_t src;
      logic [63:0] digest_value;
      if (!frame_ok(port, item)) return;
      stored = strip_fcs(item.data);
      if (!hsr_valid(stored)) begin
        fail($sformatf("ring port %0d frame without a valid HSR tag: %s", port, hex(stored)));
        return;
      end
      plain = strip_hsr_tag(stored);
      src   = get_mac(plain, 6);
      if (is_supervision(plain) && (src == box_mac || proxied.exists(src))) begin
        if (hsr_path(stored) != {3'd0, 1'(port)}) begin
          fail($sformatf("ring port %0d supervision frame with PathId %h", port, hsr_path(stored)));
        end
        // a round may start while the counters are read at the end
        mib_low[port_mib(port, MIB_TX_FRAMES)]--;
        supervision_out[port]++;
        sup_seq[src][hsr_seq(stored)] = 1;
        check_supervision(port, pad60(plain), hsr_seq(stored), SupTlvHsr);
        return;
      end
      digest_value = key(pad60(plain));
      count_out(port, digest_value, hex(stored));
      check_template(port, digest_value, stored);
    endfunction

    // PORT 2 EGRESS
    function void hsr_interlink_out(xgmii_item item);
      byte_q_t stored;
      byte_q_t body;
      logic [63:0] digest_value;
      if (!frame_ok(PortInterlink, item)) return;
      stored = strip_fcs(item.data);
      if (item.data.size() > mac_limit(PortInterlink)) begin
        fail($sformatf("port 2 frame of %0d bytes", item.data.size()));
      end
      body = stored;
      if (mode_is_coupling(mode)) begin
        if (!trailer_valid(stored)) begin
          fail($sformatf("port 2 frame without a valid trailer: %s", hex(stored)));
          return;
        end
        if (trailer_lan(stored) != own_lan_id()) begin
          fail($sformatf("port 2 frame with LanId %h", trailer_lan(stored)));
        end
        body = drop_tail(stored, Trailer);
        if (is_supervision(body) && get_mac(body, 6) == box_mac) begin
          mib_low[port_mib(PortInterlink, MIB_TX_FRAMES)]--;
          supervision_out[PortInterlink]++;
          sup_seq[box_mac][trailer_seq(stored)] = 1;
          check_supervision(PortInterlink, body, trailer_seq(stored), SupTlvPrpDuplicateDiscard);
          return;
        end
      end
      if (body.size() < MinStored) begin
        fail($sformatf("port 2 frame of %0d bytes before FCS and trailer", body.size()));
      end
      digest_value = key(body);
      if (!interlink_sent.exists(digest_value)) interlink_sent[digest_value] = 0;
      interlink_sent[digest_value]++;
      count_out(PortInterlink, digest_value, hex(stored));
      check_template(PortInterlink, digest_value, stored);
    endfunction

    // EGRESS CHECKS
    function void count_out(int port, logic [63:0] digest_value, string what);
      frames_out[port]++;
      if (!expected[port].exists(digest_value)) begin
        fail($sformatf("port %0d sent a frame nobody expected: %s", port, what));
        return;
      end
      expected[port][digest_value].got++;
      if (port != PortInterlink &&
          expected[port][digest_value].got > expected[port][digest_value].max_count) begin
        fail($sformatf(
             "port %0d sent a frame %0d times: %s", port, expected[port][digest_value].got, what));
      end
    endfunction

    function bit frame_ok(int port, xgmii_item item);
      if (item.fcs_ok && item.preamble_ok && !item.code_error) begin
        count(port_mib(port, MIB_TX_FRAMES));
        return 1;
      end
      bad_out[port]++;
      if (!bad_frames_ok[port]) begin
        fail($sformatf(
             "port %0d sent a bad frame (fcs %0d preamble %0d code error %0d): %s",
             port,
             item.fcs_ok,
             item.preamble_ok,
             item.code_error,
             hex(
                 item.data
             )
             ));
      end
      return 0;
    endfunction

    function void lan_out(int port, xgmii_item item);
      byte_q_t stored;
      byte_q_t body;
      logic [63:0] digest_value;
      logic [3:0] lan_id;
      if (mode_is_hsr(mode)) begin
        ring_out(port, item);
        return;
      end
      if (!frame_ok(port, item)) return;
      stored = strip_fcs(item.data);
      lan_id = port == PortLanA ? 4'hA : 4'hB;
      if (!trailer_valid(stored)) begin
        fail($sformatf("LAN %0d frame without a valid trailer: %s", port, hex(stored)));
        return;
      end
      if (trailer_lan(stored) != lan_id) begin
        fail($sformatf("LAN %0d frame with LanId %h", port, trailer_lan(stored)));
      end
      body = drop_tail(stored, Trailer);
      if (body.size() < MinStored) begin
        fail($sformatf("LAN %0d frame not padded before its trailer: %s", port, hex(stored)));
      end
      if (is_supervision(body)) begin
        // A round can still start while the counters are read at the end,
        // and a counter read before its frames then misses them.
        if (reading_counters) begin
          mib_low[port_mib(port, MIB_TX_FRAMES)]--;
          supervision_while_reading[port]++;
        end
        supervision_out[port]++;
        sup_seq[get_mac(body, 6)][trailer_seq(stored)] = 1;
        check_supervision(port, body, trailer_seq(stored));
        return;
      end
      digest_value = key(body);
      count_out(port, digest_value, hex(stored));
      lan_seq[port][digest_value] = trailer_seq(stored);
      if (lan_seq[1-port].exists(
              digest_value
          ) && lan_seq[1-port][digest_value] != trailer_seq(
              stored
          )) begin
        fail($sformatf(
             "LAN copies carry sequence numbers %0d and %0d: %s",
             lan_seq[1-port][digest_value],
             trailer_seq(
                 stored
             ),
             hex(
                 body
             )
             ));
      end
    endfunction

    // A supervision frame built by the box: untagged, version 1, TLV1 of
    // type 20 naming the sender, then TLV2 with the box MAC for a proxied
    // node, then TLV0. Both LANs carry it with one sequence number.
    function void check_supervision(int port, byte_q_t body, logic [15:0] seq,
                                    logic [7:0] tlv1 = 8'd20);
      mac_t source;
      int tlv0;
      logic [47:0] sup_key;
      source = get_mac(body, 6);
      if (get16(
              body, 12
          ) != Suffix || get16(
              body, 14
          ) != 16'h0001 || body[18] != tlv1 || body[19] != 8'd6 || get_mac(
              body, 20
          ) != source) begin
        fail($sformatf("LAN %0d supervision frame malformed: %s", port, hex(body)));
        return;
      end
      tlv0 = 26;
      if (source != box_mac) begin
        if (body[26] != 8'd30 || body[27] != 8'd6 || get_mac(body, 28) != box_mac) begin
          fail($sformatf("LAN %0d proxy supervision frame without RedBox TLV: %s", port, hex(body)
               ));
        end
        tlv0 = 34;
      end
      if (body[tlv0] != 8'd0 || body[tlv0+1] != 8'd0) begin
        fail($sformatf("LAN %0d supervision frame without TLV0: %s", port, hex(body)));
      end
      if (port == PortInterlink) return;
      sup_key = {source[31:0], get16(body, 16)};
      if (sup_lan_seq[1-port].exists(sup_key) && sup_lan_seq[1-port][sup_key] != seq) begin
        fail($sformatf("supervision copies numbered %0d and %0d", sup_lan_seq[1-port][sup_key], seq
             ));
      end
      sup_lan_seq[port][sup_key] = seq;
    endfunction

    function void interlink_out(xgmii_item item);
      byte_q_t stored;
      if (mode_is_hsr(mode)) begin
        hsr_interlink_out(item);
        return;
      end
      if (!frame_ok(PortInterlink, item)) return;
      stored = strip_fcs(item.data);
      if (stored.size() < MinStored) begin
        fail($sformatf("interlink runt of %0d bytes", item.data.size()));
      end
      if (item.data.size() > max_len[PortInterlink]) begin
        fail($sformatf("interlink frame of %0d bytes", item.data.size()));
      end
      count_out(PortInterlink, key(stored), hex(stored));
    endfunction

    function void host_out(byte_q_t data, logic [3:0] first_user, logic [3:0] last_user);
      logic [63:0] digest_value;
      if (last_user[2]) begin
        bad_out[PortHost]++;
        if (!bad_frames_ok[PortHost]) fail($sformatf("host frame flagged in error: %s", hex(data)));
        return;
      end
      if (mode_is_hsr(mode) && data.size() < MinStored) begin
        fail($sformatf("host frame of %0d bytes: %s", data.size(), hex(data)));
      end
      digest_value = key(data);
      count(port_mib(PortHost, MIB_TX_FRAMES));
      count_out(PortHost, digest_value, hex(data));
      if (expected[PortHost].exists(digest_value)) begin
        if (!expected[PortHost][digest_value].sources[first_user[1:0]]) begin
          fail($sformatf("host frame names source port %0d", first_user[1:0]));
        end
        if (expected[PortHost][digest_value].trailer != first_user[3]) begin
          fail($sformatf("host frame trailer flag %0d", first_user[3]));
        end
      end
    endfunction

    // OVERSUBSCRIBED LAN
    // Frames of one wire length offered to a LAN faster than its line rate,
    // from the start of its first frame (first_out) until the last one is in
    // (last_in). The bounds follow from the admission rules of the interface
    // note. A port with frames queued sends back to back, at an average gap
    // of 12 bytes give or take 3/N, so with the clock tolerance it sends
    // between window / frame_time frames, less the frames cut at either end
    // of the window, and (window + LateAdmission) / frame_time frames, plus
    // the one in progress. Every frame sent in the window and offered was
    // admitted, which gives the most refusals. The frames sent in the window
    // that were not offered (not_offered, such as supervision frames) take
    // slots of the offered ones. Every admitted frame was sent by the last
    // admission, which comes at most LateAdmission after last_in, or was still
    // held then: in the lowest class up to its threshold in frames of
    // cells_per_frame cells, in each loaded higher class up to
    // frames_per_higher_class, and past the queues up to past_queues. That
    // gives the fewest refusals.
    function void oversubscribed_drops(
        int offered, realtime first_out, realtime last_in, int wire_bytes, int lowest_threshold,
        int cells_per_frame, int higher_classes, int frames_per_higher_class, int past_queues,
        output int low, output int high, input int not_offered = 0);
      realtime frame_time;
      realtime window;
      int sent_min;
      int sent_max;
      int queued_max;
      frame_time = realtime'(wire_bytes + WireOverhead) * ByteTime;
      window = last_in - first_out;
      sent_min = int'($floor(window * (1.0 - ClockTolerance) / frame_time)) - 2 - not_offered;
      sent_max = int'($ceil((window + LateAdmission) * (1.0 + ClockTolerance) / frame_time)) + 1;
      queued_max = lowest_threshold / cells_per_frame + frames_per_higher_class * higher_classes +
          past_queues;
      high = offered - sent_min;
      low = offered - sent_max - queued_max;
      if (low < 0) low = 0;
    endfunction

    // REFUSED COPIES
    // Copies of a refusable class that a port did not send. A frame's copies
    // that are open for another reason may be missing without a refusal,
    // which lowers the certain count.
    function void refused_copies(int port, int tclass, output int low, output int high);
      logic [63:0] digest_value;
      low  = 0;
      high = 0;
      if (!refusable_class[port].first(digest_value)) return;
      do begin
        expect_t entry;
        int unsent;
        int open_copies;
        if (refusable_class[port][digest_value] != tclass) continue;
        entry  = expected[port][digest_value];
        unsent = entry.max_count - entry.got;
        if (unsent <= 0) continue;
        open_copies = entry.max_count - entry.min_count - refusable_copies[port][digest_value];
        high += unsent < refusable_copies[port][digest_value] ? unsent :
            refusable_copies[port][digest_value];
        if (unsent > open_copies) low += unsent - open_copies;
      end while (refusable_class[port].next(
          digest_value
      ));
    endfunction

    // Every admission drop counter of a port with a refusable class, zero
    // in the classes that must not refuse.
    function void count_refusals();
      for (int port = 0; port < 4; port++) begin
        bit any;
        any = 0;
        for (int c = 0; c < NumClasses; c++) any |= refusable[port][c];
        if (!any) continue;
        for (int c = 0; c < NumClasses; c++) begin
          int low;
          int high;
          int index;
          index = port * MibPerPort + int'(MIB_ADMIT_DROP_CLASS0) + c;
          refused_copies(port, c, low, high);
          count(index, low);
          if (high > low) count(index, high - low, 1);
        end
      end
    endfunction

    // Inserting more live drop entries than the table holds evicts the rest.
    function int forced_evictions(int live_entries);
      return live_entries > DropEntries ? live_entries - DropEntries : 0;
    endfunction

    // Frames the interlink has sent twice, and deliveries past the second.
    function void interlink_repeats(output int second, output int third);
      logic [63:0] digest_value;
      second = 0;
      third  = 0;
      if (!expected[PortInterlink].first(digest_value)) return;
      do begin
        if (expected[PortInterlink][digest_value].got >= 2) second++;
        if (expected[PortInterlink][digest_value].got >= 3) begin
          third += expected[PortInterlink][digest_value].got - 2;
        end
      end while (expected[PortInterlink].next(
          digest_value
      ));
    endfunction

    // END OF TEST
    // Returns the interlink deliveries beyond the one each unique frame
    // is allowed. The caller compares them with the counted causes.
    function int finish(output int missing_total);
      int excess;
      missing_total = 0;
      excess = 0;
      for (int port = 0; port < 4; port++) begin
        logic [63:0] digest_value;
        expect_t entry;
        if (!expected[port].first(digest_value)) continue;
        do begin
          entry = expected[port][digest_value];
          if (entry.got < entry.min_count) begin
            missing_total += entry.min_count - entry.got;
            if (!lossy[port]) begin
              fail($sformatf(
                   "port %0d missed a frame (%0d of %0d): %s",
                   port,
                   entry.got,
                   entry.min_count,
                   description[digest_value]
                   ));
            end
          end
          if (port == PortInterlink && entry.got > entry.max_count) begin
            excess += entry.got - entry.max_count;
            if (entry.got > entry.max_count + 1) begin
              fail($sformatf(
                   "interlink delivered a frame %0d times: %s", entry.got, description[digest_value]
                   ));
            end
          end
        end while (expected[port].next(
            digest_value
        ));
      end
      check_sequences();
      count_refusals();
      return excess;
    endfunction

    // Frames of one source leave with consecutive numbers, except for
    // numbers taken by that source's supervision frames.
    function void check_sequences();
      foreach (source_order[source]) begin
        bit have_previous;
        logic [15:0] previous;
        have_previous = 0;
        for (int i = 0; i < source_order[source].size(); i++) begin
          logic [63:0] digest_value;
          logic [15:0] seq;
          digest_value = source_order[source][i];
          if (lan_seq[0].exists(digest_value)) seq = lan_seq[0][digest_value];
          else if (lan_seq[1].exists(digest_value)) seq = lan_seq[1][digest_value];
          else begin
            have_previous = 0;
            continue;
          end
          if (have_previous) begin
            logic [15:0] next;
            next = previous + 16'd1;
            while (next != seq && sup_seq.exists(
                source
            ) && sup_seq[source].exists(
                next
            )) begin
              next++;
            end
            if (next != seq) begin
              if (!seq_gaps_ok || 16'(seq - previous) > 16'd32767 || seq == previous) begin
                fail($sformatf("source %h numbered %0d after %0d", source, seq, previous));
              end
            end
          end
          previous = seq;
          have_previous = 1;
        end
      end
    endfunction

  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
