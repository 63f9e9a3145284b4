// Cover points of the test plan, bound into the top level.
module bnl_tb_cover
  import bnl_pkg::*;
  import bnl_tables_pkg::ResyncCount;
  import bnl_tables_pkg::DropDataW;
  import bnl_editor_pkg::shift_e;
  import bnl_editor_pkg::SHIFT_INSERT;
  import bnl_editor_pkg::SHIFT_REMOVE;
(
    input logic clk_core,
    input logic rst_core,
    input logic rst_bus,

    // XGMII PINS
    input logic [NumXgmii-1:0] port_clk,
    input logic [NumXgmii-1:0] port_rst,
    input logic [NumXgmii-1:0][DataW-1:0] port_rxd,
    input logic [NumXgmii-1:0][XgmiiCtlW-1:0] port_rxc,
    input logic [NumXgmii-1:0][DataW-1:0] port_txd,
    input logic [NumXgmii-1:0][XgmiiCtlW-1:0] port_txc,

    // HOST AND REGISTER BUSES
    input logic host_in_valid,
    input logic host_in_ready,
    input logic host_in_last,
    input logic host_out_valid,
    input logic host_out_ready,
    input logic host_out_last,
    input logic axil_awvalid,
    input logic axil_awready,
    input logic axil_arvalid,
    input logic axil_arready,

    // EVENTS AND CONFIGURATION
    input logic      [MibCount-1:0] mib_inc,
    input logic      [NumXgmii-1:0] stat_valid,
    input mac_stat_t [NumXgmii-1:0] stat,
    input logic      [ NumIrqs-1:0] irq_cause,
    input logic                     commit,

    // FRAME RECORDS
    input logic       rec_valid,
    input logic       rec_ready,
    input frame_rec_t rec,

    // NODE STAGE OF THE DECISION PIPELINE
    input logic            node_frame,
    input logic            node_part,
    input logic            node_known,
    input logic            node_in_window,
    input logic            node_ahead_high,
    input logic            node_below_high,
    input logic [1:0]      node_agrees,
    input logic            node_lane,
    input logic [1:0][1:0] node_agree_count,

    // HASHED TABLES, AT THE TARGET-WAY STAGE
    input logic            drop_lookup,
    input logic            drop_hit,
    input logic [3:0][2:0] drop_free_count,  // free ways per bank
    input logic            node_lookup,
    input logic            node_hit,
    input logic [3:0][2:0] node_free_count,
    input logic            proxy_lookup,
    input logic            proxy_hit,
    input logic [3:0][2:0] proxy_free_count,

    // TABLE ACCESS
    input logic      mgmt_table_valid,
    input logic      mgmt_table_ready,
    input table_e    mgmt_table_tbl,
    input table_op_e mgmt_table_op,
    input logic      sup_table_valid,
    input logic      sup_table_ready,
    input table_e    sup_table_tbl,
    input table_op_e sup_table_op,

    // QUEUE SCHEDULERS, ONE PER EGRESS PORT
    input logic [NumPorts-1:0] sched_take,
    input logic [NumPorts-1:0] sched_strict,

    // HSR MODES
    input box_mode_e                 box_mode,
    input logic      [     MacW-1:0] box_mac,
    input logic      [   NetIdW-1:0] prp_net_id,
    input logic                      commit_refused,
    input logic                      refused_net_id,     // coupling mode without a net identifier
    input logic                      late_frame,         // drop result of a frame slot
    input logic                      late_hit,
    input logic                      late_own,
    input logic                      late_ring_tagged,
    input logic                      late_part,
    input port_e                     late_src,
    input logic      [DropDataW-1:0] late_mask,          // arrival mask of the entry hit
    input logic                      own_proxy,          // source found in the proxy table
    input logic                      drop_insert,
    input logic                      drop_insert_hsr,
    input logic                      drop_victim_live,
    input logic                      drop_victim_young,
    input logic      [ NumPorts-1:0] edit_first,         // first word of a frame leaves the plan
    input shift_e    [ NumPorts-1:0] edit_shift,
    input logic                      port2_append        // port 2 appends a trailer
);

  localparam int BoxBase = NumPorts * MibPerPort;
  localparam logic [7:0] XgmiiStart = 8'hFB;
  localparam logic [7:0] XgmiiTerminate = 8'hFD;

  function automatic logic box_event(logic [MibCount-1:0] inc, mib_box_e id);
    return inc[BoxBase+int'(id)];
  endfunction

  function automatic logic port_event(logic [MibCount-1:0] inc, int port, int id);
    return inc[port*MibPerPort+id];
  endfunction

  // FRAMES OPEN AT THE PINS
  logic [NumXgmii-1:0] rx_start_lane0;
  logic [NumXgmii-1:0] rx_start_lane4;
  logic [NumXgmii-1:0] tx_start_lane0;
  logic [NumXgmii-1:0] tx_start_lane4;
  logic [NumXgmii-1:0] rx_open;
  logic [NumXgmii-1:0] tx_open;
  logic [NumXgmii-1:0] port_rose;

  for (genvar p = 0; p < NumXgmii; p++) begin : g_pins
    logic rx_end;
    logic tx_end;

    assign rx_start_lane0[p] = port_rxc[p][0] && port_rxd[p][7:0] == XgmiiStart;
    assign rx_start_lane4[p] = port_rxc[p][4] && port_rxd[p][39:32] == XgmiiStart;
    assign tx_start_lane0[p] = port_txc[p][0] && port_txd[p][7:0] == XgmiiStart;
    assign tx_start_lane4[p] = port_txc[p][4] && port_txd[p][39:32] == XgmiiStart;

    always_comb begin
      rx_end = 1'b0;
      tx_end = 1'b0;
      for (int lane = 0; lane < XgmiiCtlW; lane++) begin
        rx_end |= port_rxc[p][lane] && port_rxd[p][8*lane+:8] == XgmiiTerminate;
        tx_end |= port_txc[p][lane] && port_txd[p][8*lane+:8] == XgmiiTerminate;
      end
    end

    // A frame open when the port reset rises is still seen as open in the
    // reset's first cycle, so the tracking clears from the second.
    logic rst_q;

    always_ff @(posedge port_clk[p]) begin
      rst_q <= port_rst[p];
      if (port_rst[p] && rst_q) begin
        rx_open[p] <= 1'b0;
        tx_open[p] <= 1'b0;
      end else begin
        if (rx_start_lane0[p] || rx_start_lane4[p]) rx_open[p] <= 1'b1;
        else if (rx_end) rx_open[p] <= 1'b0;
        if (tx_start_lane0[p] || tx_start_lane4[p]) tx_open[p] <= 1'b1;
        else if (tx_end) tx_open[p] <= 1'b0;
      end
    end

    assign port_rose[p] = port_rst[p] && !rst_q;

    c_rx_start_lane0 :
    cover property (@(posedge port_clk[p]) rx_start_lane0[p]);
    c_rx_start_lane4 :
    cover property (@(posedge port_clk[p]) rx_start_lane4[p]);
    c_tx_start_lane0 :
    cover property (@(posedge port_clk[p]) tx_start_lane0[p]);
    c_tx_start_lane4 :
    cover property (@(posedge port_clk[p]) tx_start_lane4[p]);
  end

  // HOST FRAMES OPEN
  logic host_in_open;
  logic host_out_open;

  always_ff @(posedge clk_core) begin
    if (host_in_valid && host_in_ready) host_in_open <= !host_in_last;
    if (host_out_valid && host_out_ready) host_out_open <= !host_out_last;
    if (rst_bus || rst_core) begin
      host_in_open  <= 1'b0;
      host_out_open <= 1'b0;
    end
  end

  // RESETS ALONE IN MID-FRAME
  logic [4:0] resets;
  logic [4:0] resets_q;
  logic [4:0] rose;
  logic alone;

  assign resets = {rst_bus, rst_core, port_rst};
  assign rose   = resets & ~resets_q;
  assign alone  = $onehot(resets);

  always_ff @(posedge clk_core) resets_q <= resets;

  c_reset_lan_a_rx :
  cover property (@(posedge port_clk[0]) alone && port_rose[0] && rx_open[0]);
  c_reset_lan_a_tx :
  cover property (@(posedge port_clk[0]) alone && port_rose[0] && tx_open[0]);
  c_reset_lan_b_rx :
  cover property (@(posedge port_clk[1]) alone && port_rose[1] && rx_open[1]);
  c_reset_lan_b_tx :
  cover property (@(posedge port_clk[1]) alone && port_rose[1] && tx_open[1]);
  c_reset_interlink_rx :
  cover property (@(posedge port_clk[2]) alone && port_rose[2] && rx_open[2]);
  c_reset_interlink_tx :
  cover property (@(posedge port_clk[2]) alone && port_rose[2] && tx_open[2]);
  c_reset_core_rx :
  cover property (@(posedge clk_core) alone && rose[3] && rx_open != '0);
  c_reset_core_tx :
  cover property (@(posedge clk_core) alone && rose[3] && tx_open != '0);
  c_reset_bus_host_in :
  cover property (@(posedge clk_core) alone && rose[4] && host_in_open);
  c_reset_bus_host_out :
  cover property (@(posedge clk_core) alone && rose[4] && host_out_open);

  // A register access taken as early as the master can present one after a core
  // or bus reset alone. The master is held by the bus reset and drives from the
  // edge after it, so the first two cycles after the reset count.
  logic [1:0] fell_alone;
  logic [1:0] fell_alone_q;
  logic [1:0] just_out;
  logic bus_taken;

  assign just_out  = (fell_alone | fell_alone_q) & {2{resets == '0}};
  assign bus_taken = axil_awvalid && axil_awready || axil_arvalid && axil_arready;

  always_ff @(posedge clk_core) begin
    for (int r = 0; r < 2; r++) begin
      fell_alone[r] <= resets[3+r] && alone;
    end
    fell_alone_q <= fell_alone & {2{resets == '0}};
  end

  c_access_after_core_reset :
  cover property (@(posedge clk_core) just_out[0] && bus_taken);
  c_access_after_bus_reset :
  cover property (@(posedge clk_core) just_out[1] && bus_taken);

  // DUPLICATE DISCARD
  logic rec_taken;
  logic rec_lan;
  logic last_lan;
  port_e last_src;
  logic [MacW-1:0] last_mac;
  logic [SeqW-1:0] last_seq;

  assign rec_taken = rec_valid && rec_ready;
  assign rec_lan   = rec.src == PORT_LAN_A || rec.src == PORT_LAN_B;

  always_ff @(posedge clk_core) begin
    if (rec_taken) begin
      last_lan <= rec_lan && rec.parse.trailer_valid;
      last_src <= rec.src;
      last_mac <= rec.parse.src_mac;
      last_seq <= rec.parse.seq;
    end
    if (rst_core) last_lan <= 1'b0;
  end

  c_copy_a_first :
  cover property (@(posedge clk_core) box_event(mib_inc, MIB_DUP_DISCARD_B));
  c_copy_b_first :
  cover property (@(posedge clk_core) box_event(mib_inc, MIB_DUP_DISCARD_A));
  c_copies_consecutive :
  cover property (@(posedge clk_core) disable iff (rst_core)
      last_lan && rec_taken && rec_lan && rec.src != last_src
      && rec.parse.src_mac == last_mac && rec.parse.seq == last_seq);
  c_same_lan_repeat :
  cover property (@(posedge clk_core) box_event(mib_inc, MIB_SAME_LAN_REPEAT));

  // SEQUENCE WINDOW
  logic seq_wrapped;
  logic resync_done;

  assign seq_wrapped = node_frame && node_part && node_known && node_in_window
      && node_ahead_high && node_below_high;
  assign resync_done = node_frame && node_part && node_known && !node_in_window
      && node_agrees[node_lane] && node_agree_count[node_lane] == 2'(ResyncCount - 1);

  c_seq_wrap :
  cover property (@(posedge clk_core) disable iff (rst_core) seq_wrapped);
  c_out_of_window :
  cover property (@(posedge clk_core) box_event(mib_inc, MIB_OUT_OF_WINDOW));
  c_resync_done :
  cover property (@(posedge clk_core) disable iff (rst_core) resync_done);

  // TABLE INSERTS
  c_drop_eviction :
  cover property (@(posedge clk_core) box_event(mib_inc, MIB_DROP_EVICTIONS));

  covergroup cg_insert_free_ways with function sample (int tbl, int free_ways);
    cp_table: coverpoint tbl {bins drop = {0}; bins node = {1}; bins proxy = {2};}
    cp_free_ways: coverpoint free_ways {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
  endgroup

  cg_insert_free_ways insert_free_ways = new();

  logic [2:0] lookup_miss;
  logic [2:0][3:0][2:0] free_count;

  assign lookup_miss = {
    proxy_lookup && !proxy_hit, node_lookup && !node_hit, drop_lookup && !drop_hit
  };
  assign free_count = {proxy_free_count, node_free_count, drop_free_count};

  always_ff @(posedge clk_core) begin
    if (!rst_core) begin
      for (int t = 0; t < 3; t++) begin
        int most;
        most = 0;
        for (int b = 0; b < 4; b++) begin
          if (int'(free_count[t][b]) > most) most = int'(free_count[t][b]);
        end
        if (lookup_miss[t]) insert_free_ways.sample(t, most);
      end
    end
  end

  // TRAILERS AND TAGS
  covergroup cg_trailer_tags with function sample (int kind, int tags);
    cp_kind: coverpoint kind {
      bins trailer_valid = {0}; bins size_mismatch = {1}; bins wrong_lan = {2};
    }
    cp_tags: coverpoint tags {bins untagged = {0}; bins one_tag = {1}; bins two_tags = {2};}
    trailer_tags : cross cp_kind, cp_tags;
  endgroup

  cg_trailer_tags trailer_tags = new();

  always_ff @(posedge clk_core) begin
    if (!rst_core && rec_taken) begin
      if (rec.parse.trailer_valid) trailer_tags.sample(0, int'(rec.parse.vlan_tags));
      if (rec.parse.size_mismatch) trailer_tags.sample(1, int'(rec.parse.vlan_tags));
      if (rec.parse.wrong_lan) trailer_tags.sample(2, int'(rec.parse.vlan_tags));
    end
  end

  // RECEIVE OUTCOMES AND ADMISSION
  // Ingress FIFO overflow is met only in the MAC testbench (c_overflow_marker
  // of the MAC checker), because the core always drains the FIFO faster.
  covergroup cg_rx_outcome with function sample (int port, int outcome);
    cp_port: coverpoint port {bins lan_a = {0}; bins lan_b = {1}; bins interlink = {2};}
    cp_outcome: coverpoint outcome {
      bins good = {FRAME_GOOD};
      bins fcs_error = {FRAME_FCS};
      bins runt = {FRAME_RUNT};
      bins oversize = {FRAME_OVERSIZE};
      bins code_error = {FRAME_CODE, FRAME_PREAMBLE};
      bins truncated = {FRAME_TRUNCATED};
      bins disabled = {FRAME_DISABLED};
    }
    rx_outcome : cross cp_port, cp_outcome;
  endgroup

  covergroup cg_admit_refusal with function sample (int port, int tclass);
    cp_port: coverpoint port {
      bins lan_a = {0}; bins lan_b = {1}; bins interlink = {2}; bins host = {3};
    }
    cp_class: coverpoint tclass {bins tclass[] = {[0 : NumClasses - 1]};}
    admit_refusal : cross cp_port, cp_class;
  endgroup

  cg_rx_outcome rx_outcome = new();
  cg_admit_refusal admit_refusal = new();

  always_ff @(posedge clk_core) begin
    if (!rst_core) begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (stat_valid[p] && !stat[p].tx) rx_outcome.sample(p, int'(stat[p].status));
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (port_event(mib_inc, p, int'(MIB_ADMIT_DROP_CLASS0) + c)) admit_refusal.sample(p, c);
        end
      end
    end
  end

  c_strict_service :
  cover property (@(posedge clk_core) disable iff (rst_core) (sched_take & sched_strict) != '0);
  c_weighted_service :
  cover property (@(posedge clk_core) disable iff (rst_core) (sched_take & ~sched_strict) != '0);

  // MEMORY ERRORS
  covergroup cg_memory_error with function sample (int memory, int double_bit);
    cp_memory: coverpoint memory {
      bins buffer = {0};
      bins descriptor = {1};
      bins next_pointer = {2};
      bins drop_table = {3};
      bins node_table = {4};
      bins proxy_table = {5};
    }
    cp_kind: coverpoint double_bit {bins single = {0}; bins double = {1};}
    memory_error : cross cp_memory, cp_kind;
  endgroup

  cg_memory_error memory_error = new();

  always_ff @(posedge clk_core) begin
    if (!rst_core) begin
      for (int m = 0; m < 6; m++) begin
        for (int d = 0; d < 2; d++) begin
          if (mib_inc[BoxBase+int'(MIB_BUF_CORRECTED)+2*m+d]) memory_error.sample(m, d);
        end
      end
    end
  end

  c_audit_reclaim :
  cover property (@(posedge clk_core) box_event(mib_inc, MIB_AUDIT_RECLAIMED));

  // INTERRUPTS, TABLE ACCESS AND COMMIT
  covergroup cg_irq_cause with function sample (int cause);
    cp_cause: coverpoint cause {
      bins buf_uncorrectable = {IRQ_BUF_UNCORRECTABLE};
      bins desc_uncorrectable = {IRQ_DESC_UNCORRECTABLE};
      bins next_uncorrectable = {IRQ_NEXT_UNCORRECTABLE};
      bins table_uncorrectable = {IRQ_TABLE_UNCORRECTABLE};
      bins lan_a_silent = {IRQ_LAN_A_SILENT};
      bins lan_b_silent = {IRQ_LAN_B_SILENT};
      bins lan_a_restored = {IRQ_LAN_A_RESTORED};
      bins lan_b_restored = {IRQ_LAN_B_RESTORED};
      bins link_change = {IRQ_LINK_CHANGE};
      bins audit_reclaimed = {IRQ_AUDIT_RECLAIMED};
      bins drop_eviction = {IRQ_DROP_EVICTION};
      bins table_access_done = {IRQ_TABLE_ACCESS_DONE};
      bins corrected = {IRQ_CORRECTED};
      bins commit_refused = {IRQ_COMMIT_REFUSED};
    }
  endgroup

  covergroup cg_table_op with function sample (int tbl, int op);
    cp_table: coverpoint tbl {
      bins drop = {TABLE_DROP}; bins node = {TABLE_NODE}; bins proxy = {TABLE_PROXY};
    }
    cp_op: coverpoint op {
      bins read = {TABLE_OP_READ};
      bins write = {TABLE_OP_WRITE};
      bins invalidate = {TABLE_OP_INVALIDATE};
      bins search = {TABLE_OP_SEARCH};
    }
  endgroup

  cg_irq_cause irq_cause_seen = new();
  cg_table_op  table_op = new();

  always_ff @(posedge clk_core) begin
    if (!rst_core) begin
      for (int i = 0; i < NumIrqs; i++) begin
        if (irq_cause[i]) irq_cause_seen.sample(i);
      end
      if (mgmt_table_valid && mgmt_table_ready) begin
        table_op.sample(int'(mgmt_table_tbl), int'(mgmt_table_op));
      end
      if (sup_table_valid && sup_table_ready) begin
        table_op.sample(int'(sup_table_tbl), int'(sup_table_op));
      end
    end
  end

  c_commit_in_traffic :
  cover property (@(posedge clk_core) disable iff (rst_core) commit && rx_open != '0);

  // HSR RING FRAMES PER MODE
  typedef enum int {
    RING_MISS_A,
    RING_MISS_B,
    RING_JOIN_A,
    RING_JOIN_B,
    RING_REPEAT_A,
    RING_REPEAT_B,
    OWN_BOX_MAC,
    OWN_PROXY,
    OWN_REMOVED_A,
    OWN_REMOVED_B,
    THROUGH_UNICAST,
    UNTAGGED_A,
    UNTAGGED_B,
    TAG_SIZE_MISMATCH,
    EVICTION_COUNTED,
    REPLACED_PAST_HOLD
  } ring_event_e;

  covergroup cg_hsr_ring with function sample (int mode, int ring_event);
    cp_mode: coverpoint mode {
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp_a = {MODE_HSR_PRP_A};
      bins hsr_prp_b = {MODE_HSR_PRP_B};
    }
    cp_event: coverpoint ring_event {
      bins miss_a = {RING_MISS_A};
      bins miss_b = {RING_MISS_B};
      bins join_a = {RING_JOIN_A};
      bins join_b = {RING_JOIN_B};
      bins repeat_a = {RING_REPEAT_A};
      bins repeat_b = {RING_REPEAT_B};
      bins own_box_mac = {OWN_BOX_MAC};
      bins own_proxy = {OWN_PROXY};
      bins own_removed_a = {OWN_REMOVED_A};
      bins own_removed_b = {OWN_REMOVED_B};
      bins untagged_a = {UNTAGGED_A};
      bins untagged_b = {UNTAGGED_B};
      bins tag_size_mismatch = {TAG_SIZE_MISMATCH};
      bins eviction_counted = {EVICTION_COUNTED};
      bins replaced_past_hold = {REPLACED_PAST_HOLD};
    }
    hsr_ring : cross cp_mode, cp_event;
  endgroup

  cg_hsr_ring hsr_ring = new();

  localparam int NumRingEvents = REPLACED_PAST_HOLD + 1;

  logic hsr;
  logic coupling;
  logic lan_bit_b;
  logic rec_ring_tagged;
  logic [NumRingEvents-1:0] ring_events;

  assign hsr = mode_is_hsr(box_mode);
  assign coupling = mode_is_coupling(box_mode);
  assign lan_bit_b = box_mode == MODE_HSR_PRP_B;
  assign rec_ring_tagged = rec_taken && hsr && rec_lan && rec.parse.hsr_tagged;

  always_comb begin
    ring_events = '0;
    ring_events[RING_MISS_A] = late_frame && late_ring_tagged && !late_own && !late_hit
        && late_src == PORT_LAN_A;
    ring_events[RING_MISS_B] = late_frame && late_ring_tagged && !late_own && !late_hit
        && late_src == PORT_LAN_B;
    ring_events[RING_JOIN_A] = box_event(mib_inc, MIB_DUP_DISCARD_A);
    ring_events[RING_JOIN_B] = box_event(mib_inc, MIB_DUP_DISCARD_B);
    ring_events[RING_REPEAT_A] = box_event(mib_inc, MIB_RING_REPEAT_A);
    ring_events[RING_REPEAT_B] = box_event(mib_inc, MIB_RING_REPEAT_B);
    ring_events[OWN_BOX_MAC] = rec_ring_tagged && rec.parse.src_mac == box_mac;
    ring_events[OWN_PROXY] = own_proxy;
    ring_events[OWN_REMOVED_A] = box_event(mib_inc, MIB_OWN_REMOVED_A);
    ring_events[OWN_REMOVED_B] = box_event(mib_inc, MIB_OWN_REMOVED_B);
    ring_events[THROUGH_UNICAST] = box_event(mib_inc, MIB_THROUGH_UNICAST);
    ring_events[UNTAGGED_A] = box_event(mib_inc, MIB_RING_UNTAGGED_A);
    ring_events[UNTAGGED_B] = box_event(mib_inc, MIB_RING_UNTAGGED_B);
    ring_events[TAG_SIZE_MISMATCH] = box_event(mib_inc, MIB_TAG_SIZE_MISMATCH);
    ring_events[EVICTION_COUNTED] = box_event(mib_inc, MIB_DROP_EVICTIONS);
    ring_events[REPLACED_PAST_HOLD] = drop_insert && drop_insert_hsr && drop_victim_live
        && !drop_victim_young;
  end

  // A through unicast has a cover point of its own per mode and stays out of
  // the cross.
  always_ff @(posedge clk_core) begin
    if (!rst_core && hsr) begin
      for (int e = 0; e < NumRingEvents; e++) begin
        if (ring_events[e] && e != THROUGH_UNICAST) hsr_ring.sample(int'(box_mode), e);
      end
    end
  end

  c_through_unicast_hsr_san :
  cover property (@(posedge clk_core) disable iff (rst_core)
                  box_mode == MODE_HSR_SAN && ring_events[THROUGH_UNICAST]);

  c_through_unicast_hsr_prp_a :
  cover property (@(posedge clk_core) disable iff (rst_core)
                  box_mode == MODE_HSR_PRP_A && ring_events[THROUGH_UNICAST]);

  c_through_unicast_hsr_prp_b :
  cover property (@(posedge clk_core) disable iff (rst_core)
                  box_mode == MODE_HSR_PRP_B && ring_events[THROUGH_UNICAST]);

  // COUPLING: THE PRP LAN ON PORT 2
  // Port 2 takes part in the drop table with mask bit 2, so an entry can
  // collect all three arrival bits.
  typedef enum int {
    OWN_PATH_ID,
    PORT2_MISS,
    PORT2_JOIN,
    RING_JOIN_AFTER_PORT2,
    ALL_THREE_ARRIVED
  } coupling_event_e;

  localparam int NumCouplingEvents = ALL_THREE_ARRIVED + 1;

  covergroup cg_coupling with function sample (int mode, int coupling_event);
    cp_mode: coverpoint mode {bins hsr_prp_a = {MODE_HSR_PRP_A}; bins hsr_prp_b = {MODE_HSR_PRP_B};}
    cp_event: coverpoint coupling_event {
      bins own_path_id = {OWN_PATH_ID};
      bins port2_miss = {PORT2_MISS};
      bins port2_join = {PORT2_JOIN};
      bins ring_join_after_port2 = {RING_JOIN_AFTER_PORT2};
      bins all_three_arrived = {ALL_THREE_ARRIVED};
    }
    coupling : cross cp_mode, cp_event;
  endgroup

  cg_coupling coupling_seen = new();

  logic late_join;
  logic [DropDataW-1:0] late_port_bit;
  logic [NumCouplingEvents-1:0] coupling_events;

  assign late_port_bit = DropDataW'(1) << late_src;
  assign late_join = late_frame && late_part && late_hit && !late_own
      && (late_mask & late_port_bit) == '0;

  always_comb begin
    coupling_events = '0;
    coupling_events[OWN_PATH_ID] = rec_ring_tagged && rec.parse.src_mac != box_mac
        && rec.parse.path_id == {prp_net_id, lan_bit_b};
    coupling_events[PORT2_MISS] = late_frame && late_part && !late_hit
        && late_src == PORT_INTERLINK;
    coupling_events[PORT2_JOIN] = late_join && late_src == PORT_INTERLINK;
    coupling_events[RING_JOIN_AFTER_PORT2] = late_join && late_src != PORT_INTERLINK
        && late_mask[PORT_INTERLINK];
    coupling_events[ALL_THREE_ARRIVED] = late_join && (late_mask | late_port_bit) == '1;
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core && coupling) begin
      for (int e = 0; e < NumCouplingEvents; e++) begin
        if (coupling_events[e]) coupling_seen.sample(int'(box_mode), e);
      end
    end
  end

  // EGRESS TAG EDITS
  // A ring port inserts the tag, port 2 removes it (and in the coupling modes
  // appends a trailer in its place), the host removes it.
  typedef enum int {
    INSERT_PORT_A,
    INSERT_PORT_B,
    REMOVE_PORT2,
    REMOVE_HOST
  } tag_edit_e;

  covergroup cg_tag_edit with function sample (int mode, int edit);
    cp_mode: coverpoint mode {
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp_a = {MODE_HSR_PRP_A};
      bins hsr_prp_b = {MODE_HSR_PRP_B};
    }
    cp_edit: coverpoint edit {
      bins insert_port_a = {INSERT_PORT_A};
      bins insert_port_b = {INSERT_PORT_B};
      bins remove_port2 = {REMOVE_PORT2};
      bins remove_host = {REMOVE_HOST};
    }
    tag_edit : cross cp_mode, cp_edit;
  endgroup

  cg_tag_edit tag_edit = new();

  always_ff @(posedge clk_core) begin
    if (!rst_core && hsr) begin
      if (edit_first[PORT_LAN_A] && edit_shift[PORT_LAN_A] == SHIFT_INSERT) begin
        tag_edit.sample(int'(box_mode), INSERT_PORT_A);
      end
      if (edit_first[PORT_LAN_B] && edit_shift[PORT_LAN_B] == SHIFT_INSERT) begin
        tag_edit.sample(int'(box_mode), INSERT_PORT_B);
      end
      if (edit_first[PORT_INTERLINK] && edit_shift[PORT_INTERLINK] == SHIFT_REMOVE
          && port2_append == coupling) begin
        tag_edit.sample(int'(box_mode), REMOVE_PORT2);
      end
      if (edit_first[PORT_HOST] && edit_shift[PORT_HOST] == SHIFT_REMOVE) begin
        tag_edit.sample(int'(box_mode), REMOVE_HOST);
      end
    end
  end

  // MODE CHANGES AND REFUSED COMMITS
  covergroup cg_mode_change with function sample (int from_mode, int to_mode);
    cp_from: coverpoint from_mode {
      bins prp = {MODE_PRP};
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp_a = {MODE_HSR_PRP_A};
      bins hsr_prp_b = {MODE_HSR_PRP_B};
    }
    cp_to: coverpoint to_mode {
      bins prp = {MODE_PRP};
      bins hsr_san = {MODE_HSR_SAN};
      bins hsr_prp_a = {MODE_HSR_PRP_A};
      bins hsr_prp_b = {MODE_HSR_PRP_B};
    }
  endgroup

  cg_mode_change mode_change = new();
  box_mode_e box_mode_q;

  always_ff @(posedge clk_core) begin
    box_mode_q <= box_mode;
    if (!rst_core && box_mode != box_mode_q) mode_change.sample(int'(box_mode_q), int'(box_mode));
  end

  // The refusal pulse follows the commit by one cycle, so the reason is taken
  // at the commit.
  logic net_id_missing;

  always_ff @(posedge clk_core) begin
    if (commit) net_id_missing <= refused_net_id;
  end

  c_commit_refused_ports_enabled :
  cover property (@(posedge clk_core) disable iff (rst_core) commit_refused && !net_id_missing);
  c_commit_refused_no_net_id :
  cover property (@(posedge clk_core) disable iff (rst_core) commit_refused && net_id_missing);

endmodule
