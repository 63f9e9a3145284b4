// Frame decision pipeline with the node, drop and proxy tables.
module bnl_decide
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
(
    input logic               clk,
    input logic               rst,
    input logic               rst_bus,     // with rst: power-up, clears the send counters
          bnl_cfg_if.unit     cfg,
          bnl_time_if.user    time_bus,
          bnl_rec_if.dst      rec,
          bnl_admit_if.pipe   admit,
          bnl_commit_if.src   commit,
          bnl_table_if.tables mgmt_table,
          bnl_table_if.tables sup_table,
          bnl_inject_if.unit  inject,
          bnl_event_if.unit   events
);

  localparam int NodeWbStage = NodeWrite - 1;
  localparam int NodeResult = NodeRead + ResultDelay;

  // TIME
  coarse_t now_coarse;
  coarse_t now_node;

  always_ff @(posedge clk) begin
    now_coarse <= time_bus.now[CoarseShift+:CoarseW];
    now_node   <= time_bus.now[NodeAgeShift+:CoarseW];
  end

  // CONFIGURATION
  // The fields are registered once here, so that the input delay of the
  // configuration bus ends at a flop and not in a compare or an add. The copy
  // takes a commit one cycle late, which keeps the register-bus rule because a
  // record reaches the issue stage several cycles after its last word enters
  // the box.
  logic [MacW-1:0] box_mac;
  box_mode_e box_mode_q;
  logic [NetIdW-1:0] prp_net_id;
  coarse_t ring_hold;
  logic scrub_enable;
  logic [SeqW-1:0] seq_window;
  coarse_t node_forget;
  coarse_t drop_forget;
  coarse_t proxy_forget;

  always_ff @(posedge clk) begin
    box_mac      <= cfg.cfg.box_mac;
    box_mode_q   <= cfg.cfg.box_mode;
    prp_net_id   <= cfg.cfg.prp_net_id;
    ring_hold    <= cfg.cfg.ring_hold;
    scrub_enable <= cfg.cfg.scrub_enable;
    seq_window   <= cfg.cfg.seq_window;
    node_forget  <= cfg.cfg.node_forget;
    drop_forget  <= cfg.cfg.drop_forget;
    proxy_forget <= cfg.cfg.proxy_forget;
  end

  // CLEAR AFTER RESET
  // The node and drop tables clear at every core reset. Proxy entries and the
  // box counter survive a core reset alone and clear at power-up, when the
  // bus-interface reset comes with it.
  logic clear_pending;
  logic power_up_pending;
  logic hold;

  always_ff @(posedge clk) begin
    clear_pending    <= rst;
    power_up_pending <= rst && rst_bus;
  end

  // MODE CHANGE
  // A committed change of BOX_MODE stops the issue of slots, waits until
  // every operation in flight has written back, and then clears the node and
  // drop tables in one cycle. Records issued from then on see empty tables
  // and the new mode, and none sees a table cleared in part.
  localparam int DrainCycles = PipeDepth + 4;
  localparam int DrainW = $clog2(DrainCycles + 1);

  box_mode_e box_mode;  // mode of the records now issued
  logic mode_drain;
  logic mode_clear;
  logic [DrainW-1:0] drain_left;

  always_ff @(posedge clk) begin
    if (rst) begin
      box_mode   <= cfg.cfg.box_mode;
      mode_drain <= 1'b0;
      mode_clear <= 1'b0;
      drain_left <= '0;
    end else begin
      mode_clear <= 1'b0;
      if (mode_drain) begin
        if (drain_left == '0) begin
          box_mode   <= box_mode_q;
          mode_drain <= 1'b0;
          mode_clear <= 1'b1;
        end else begin
          drain_left <= drain_left - 1'b1;
        end
      end else if (!mode_clear && box_mode_q != box_mode) begin
        mode_drain <= 1'b1;
        drain_left <= DrainW'(DrainCycles);
      end
    end
  end

  assign hold = clear_pending || mode_drain || mode_clear;

  // TABLE ACCESS
  logic treq_valid;
  table_req_t treq;
  logic treq_take;
  logic done_valid;
  table_resp_t done;

  bnl_decide_access u_access (
      .clk            (clk),
      .rst            (rst),
      .mgmt_valid     (mgmt_table.req_valid),
      .mgmt_req       (mgmt_table.req),
      .mgmt_ready     (mgmt_table.req_ready),
      .mgmt_resp_valid(mgmt_table.resp_valid),
      .sup_valid      (sup_table.req_valid),
      .sup_req        (sup_table.req),
      .sup_ready      (sup_table.req_ready),
      .sup_resp_valid (sup_table.resp_valid),
      .resp           (mgmt_table.resp),
      .treq_valid     (treq_valid),
      .treq           (treq),
      .treq_take      (treq_take),
      .done_valid     (done_valid),
      .done           (done)
  );

  assign sup_table.resp = mgmt_table.resp;

  // ISSUE
  logic credit;
  logic store_write;
  logic [RecordTagW-1:0] store_tag;
  logic slot_frame;
  slot_frame_t slot_fields;
  logic node_use;
  op_kind_e node_kind;
  logic node_lookup;
  logic [NodeKeyW-1:0] node_key;
  logic [TableBanks-1:0][NodeSetW-1:0] node_sets;
  table_bank_t node_bank;
  table_way_t node_way;
  logic drop_use;
  op_kind_e drop_kind;
  logic drop_lookup;
  logic [DropKeyW-1:0] drop_key;
  logic [TableBanks-1:0][DropSetW-1:0] drop_sets;
  table_bank_t drop_bank;
  table_way_t drop_way;
  logic proxy_use;
  op_kind_e proxy_kind;
  logic proxy_lookup;
  logic [ProxyKeyW-1:0] proxy_key;
  logic [TableBanks-1:0][ProxySetW-1:0] proxy_sets;
  table_bank_t proxy_bank;
  table_way_t proxy_way;
  logic node_fix_valid;
  table_bank_t node_fix_bank;
  logic [NodeSetW-1:0] node_fix_set;
  logic drop_fix_valid;
  table_bank_t drop_fix_bank;
  logic [DropSetW-1:0] drop_fix_set;
  logic proxy_fix_valid;
  table_bank_t proxy_fix_bank;
  logic [ProxySetW-1:0] proxy_fix_set;

  bnl_decide_issue u_issue (
      .clk            (clk),
      .rst            (rst),
      .hold           (hold),
      .scrub_enable   (scrub_enable),
      .box_mac        (box_mac),
      .box_mode       (box_mode),
      .prp_net_id     (prp_net_id),
      .rec_valid      (rec.valid),
      .rec            (rec.rec),
      .rec_ready      (rec.ready),
      .credit         (credit),
      .store_write    (store_write),
      .store_tag      (store_tag),
      .treq_valid     (treq_valid),
      .treq           (treq),
      .treq_take      (treq_take),
      .node_fix_valid (node_fix_valid),
      .node_fix_bank  (node_fix_bank),
      .node_fix_set   (node_fix_set),
      .drop_fix_valid (drop_fix_valid),
      .drop_fix_bank  (drop_fix_bank),
      .drop_fix_set   (drop_fix_set),
      .proxy_fix_valid(proxy_fix_valid),
      .proxy_fix_bank (proxy_fix_bank),
      .proxy_fix_set  (proxy_fix_set),
      .slot_frame     (slot_frame),
      .slot_fields    (slot_fields),
      .node_use       (node_use),
      .node_kind      (node_kind),
      .node_lookup    (node_lookup),
      .node_key       (node_key),
      .node_sets      (node_sets),
      .node_bank      (node_bank),
      .node_way       (node_way),
      .drop_use       (drop_use),
      .drop_kind      (drop_kind),
      .drop_lookup    (drop_lookup),
      .drop_key       (drop_key),
      .drop_sets      (drop_sets),
      .drop_bank      (drop_bank),
      .drop_way       (drop_way),
      .proxy_use      (proxy_use),
      .proxy_kind     (proxy_kind),
      .proxy_lookup   (proxy_lookup),
      .proxy_key      (proxy_key),
      .proxy_sets     (proxy_sets),
      .proxy_bank     (proxy_bank),
      .proxy_way      (proxy_way)
  );

  // SLOT PIPELINE
  // Entry k holds the slot issued k cycles ago.
  logic [PipeDepth-1:0] frame_at;
  slot_frame_t [PipeDepth-1:0] fields_at;
  op_kind_e [NodeWbStage:0] node_kind_at;
  logic [PipeDepth-2:0] frame_q;
  slot_frame_t [PipeDepth-2:0] fields_q;
  op_kind_e [NodeWbStage-1:0] node_kind_q;
  table_op_e table_op;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_at[PipeDepth-2:0];
    end
  end

  always_ff @(posedge clk) begin
    fields_q    <= fields_at[PipeDepth-2:0];
    node_kind_q <= node_kind_at[NodeWbStage-1:0];
  end

  assign frame_at = {frame_q, slot_frame};
  assign fields_at = {fields_q, slot_fields};
  assign node_kind_at = {node_kind_q, node_kind};
  assign table_op = treq.op;

  // LATE OPERATIONS FOR THE DROP AND PROXY TABLES
  typedef struct packed {
    op_kind_e kind;
    logic lookup;
    logic [DropKeyW-1:0] key;
    logic [TableBanks-1:0][DropSetW-1:0] sets;
    table_bank_t bank;
    table_way_t way;
    logic since_on;
    coarse_t since;
    coarse_t stamp;
  } drop_op_t;

  typedef struct packed {
    op_kind_e kind;
    logic lookup;
    logic [ProxyKeyW-1:0] key;
    logic [TableBanks-1:0][ProxySetW-1:0] sets;
    table_bank_t bank;
    table_way_t way;
  } proxy_op_t;

  logic [LateRead-1:0] drop_wait_active;
  logic [LateRead-1:0] proxy_wait_active;
  drop_op_t [LateRead-1:0] drop_wait;
  proxy_op_t [LateRead-1:0] proxy_wait;
  logic [WrapW-1:0] ext_wrap;
  logic [WrapW-1:0] ext_wrap_q;
  logic ext_since_on;
  coarse_t ext_since;
  coarse_t ext_stamp;

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_wait_active  <= '0;
      proxy_wait_active <= '0;
    end else begin
      drop_wait_active  <= {drop_wait_active[LateRead-2:0], drop_use};
      proxy_wait_active <= {proxy_wait_active[LateRead-2:0], proxy_use};
    end
  end

  always_ff @(posedge clk) begin
    drop_wait[0] <= '{
        kind: drop_kind,
        lookup: drop_lookup,
        key: drop_key,
        sets: drop_sets,
        bank: drop_bank,
        way: drop_way,
        since_on: 1'b0,
        since: '0,
        stamp: '0
    };
    proxy_wait[0] <= '{
        kind: proxy_kind,
        lookup: proxy_lookup,
        key: proxy_key,
        sets: proxy_sets,
        bank: proxy_bank,
        way: proxy_way
    };
    for (int s = 1; s < LateRead; s++) begin
      drop_wait[s]  <= drop_wait[s-1];
      proxy_wait[s] <= proxy_wait[s-1];
    end
    ext_wrap_q <= ext_wrap;
  end

  logic drop_active;
  logic proxy_active;
  drop_op_t drop_op;
  proxy_op_t proxy_op;

  assign drop_active  = drop_wait_active[LateRead-1];
  assign proxy_active = proxy_wait_active[LateRead-1];

  // A frame's drop key takes the wrap count from the node stage, with the
  // node's learn limit and the frame's time stamp.
  always_comb begin
    drop_op  = drop_wait[LateRead-1];
    proxy_op = proxy_wait[LateRead-1];
    if (drop_op.kind == OP_FRAME) begin
      drop_op.key[DropKeyW-1-:WrapW] = ext_wrap_q;
      drop_op.since_on = ext_since_on;
      drop_op.since = ext_since;
      drop_op.stamp = ext_stamp;
    end
  end

  // ENGINE EVENTS
  logic node_corrected;
  logic node_uncorrectable;
  logic drop_corrected;
  logic drop_uncorrectable;
  logic proxy_corrected;
  logic proxy_uncorrectable;
  logic node_consumed;
  logic drop_consumed;
  logic proxy_consumed;

  // NODE TABLE
  logic node_res_valid;
  logic node_res_hit;
  table_bank_t node_res_bank;
  table_way_t node_res_way;
  logic [NodeSetW-1:0] node_res_set;
  logic node_res_live;
  logic node_res_entry_valid;
  logic node_res_error;
  logic node_res_damaged;
  logic [NodeKeyW-1:0] node_res_key;
  node_data_t node_res_data;
  /* verilator lint_off UNUSEDSIGNAL */  // node ages are read from the per-LAN times
  coarse_t node_res_stamp;
  /* verilator lint_on UNUSEDSIGNAL */
  wb_action_e node_wb_action;
  logic [NodeKeyW-1:0] node_wb_key;
  node_data_t node_wb_data;
  coarse_t node_wb_stamp;
  logic node_frame_wb;
  logic [NodeKeyW-1:0] node_frame_key;
  node_data_t node_frame_data;

  bnl_hash_table #(
      .KeyW      (NodeKeyW),
      .PayloadW  (NodeDataW),
      .Entries   (NodeEntries),
      .WriteDelay(NodeWrite - NodeRead),
      .StaleKeyW (0)
  ) u_node_table (
      .clk            (clk),
      .rst            (rst),
      .clear_start    (clear_pending || mode_clear),
      .now            (now_node),
      .forget         (node_forget),
      .op_valid       (node_use),
      .op_lookup      (node_lookup),
      .op_key         (node_key),
      .op_sets        (node_sets),
      .op_bank        (node_bank),
      .op_way         (node_way),
      .op_since_on    (1'b0),
      .op_since       ('0),
      .res_valid      (node_res_valid),
      .res_hit        (node_res_hit),
      .res_bank       (node_res_bank),
      .res_way        (node_res_way),
      .res_set        (node_res_set),
      .res_live       (node_res_live),
      .res_entry_valid(node_res_entry_valid),
      .res_error      (node_res_error),
      .res_key        (node_res_key),
      .res_data       (node_res_data),
      .res_stamp      (node_res_stamp),
      /* verilator lint_off PINCONNECTEMPTY */  // not built at StaleKeyW 0
      .res_stale      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .res_damaged    (node_res_damaged),
      .fix_valid      (node_fix_valid),
      .fix_bank       (node_fix_bank),
      .fix_set        (node_fix_set),
      .wb_action      (node_wb_action),
      .wb_key         (node_wb_key),
      .wb_data        (node_wb_data),
      .wb_stamp       (node_wb_stamp),
      .inject_armed   (inject.armed && inject.mem == MEM_NODE_TABLE),
      .inject_bit_a   (inject.bit_a),
      .inject_bit_b   (inject.bit_b),
      .inject_double  (inject.double_bit),
      .inject_consumed(node_consumed),
      .corrected      (node_corrected),
      .uncorrectable  (node_uncorrectable)
  );

  // A node entry removed by an uncorrectable error or by table access.
  logic node_lost;
  logic node_table_removal;
  logic [NodeWbStage-1:0] node_use_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      node_use_q <= '0;
      node_table_removal <= 1'b0;
    end else begin
      node_use_q <= {node_use_q[NodeWbStage-2:0], node_use};
      node_table_removal <= node_use_q[NodeWbStage-1] && node_kind_at[NodeWbStage] == OP_TABLE
          && (table_op == TABLE_OP_WRITE || table_op == TABLE_OP_INVALIDATE);
    end
  end

  assign node_lost = node_uncorrectable || node_table_removal;

  logic node_out_of_window;
  logic node_wrong_lan_a;
  logic node_wrong_lan_b;
  logic node_size_mismatch;
  logic node_eviction;
  logic own_squash;  // the frame at the node write-back is the box's own

  bnl_decide_node u_node (
      .clk          (clk),
      .rst          (rst),
      .seq_window   (seq_window),
      .now          (now_node),
      .now_drop     (now_coarse),
      .lost         (node_lost),
      .res_valid    (node_res_valid),
      .res_kind     (node_kind_at[NodeResult]),
      .res_fields   (fields_at[NodeResult]),
      .res_hit      (node_res_hit),
      .res_live     (node_res_live),
      .res_damaged  (node_res_damaged),
      .res_data     (node_res_data),
      .ext_wrap     (ext_wrap),
      .ext_since_on (ext_since_on),
      .ext_since    (ext_since),
      .ext_stamp    (ext_stamp),
      .wb_frame     (node_frame_wb),
      .wb_key       (node_frame_key),
      .wb_data      (node_frame_data),
      .out_of_window(node_out_of_window),
      .wrong_lan_a  (node_wrong_lan_a),
      .wrong_lan_b  (node_wrong_lan_b),
      .size_mismatch(node_size_mismatch),
      .eviction     (node_eviction)
  );

  // Node write-back: frames, table requests and scrubs.
  node_data_t node_view_data;

  always_comb begin
    node_view_data = '0;
    node_view_data[NodeViewDataW-1:0] = treq.entry[MacW+:NodeViewDataW];
    node_view_data.seq_valid = 1'b1;
    node_view_data.base = node_view_data.highest;
    node_view_data.kept_seq = {NumLans{node_view_data.highest}};
    // Software cannot see the mark, so a written node is never held back from port 2.
    node_view_data.prp_side = 1'b1;
    node_view_data.learned = now_coarse[LearnW-1:0] - LearnHeldAge;
  end

  // A written entry is aged from the later of its two last-seen times, the one
  // nearer the present tick modulo 2^16. The choice is registered off the
  // critical write-back path, which is safe because treq is held from the
  // grant until the operation has left the pipeline.
  coarse_t node_age_a;
  coarse_t node_age_b;
  coarse_t node_table_stamp;

  assign node_age_a = now_node - node_view_data.seen_a;
  assign node_age_b = now_node - node_view_data.seen_b;

  always_ff @(posedge clk) begin
    node_table_stamp <= (node_age_a <= node_age_b) ? node_view_data.seen_a : node_view_data.seen_b;
  end

  always_comb begin
    node_wb_action = WB_KEEP;
    node_wb_key = node_frame_key;
    node_wb_data = node_frame_data;
    node_wb_stamp = now_node;
    unique case (node_kind_at[NodeWbStage])
      OP_FRAME: node_wb_action = (node_frame_wb && !own_squash) ? WB_WRITE : WB_KEEP;
      OP_PROBE: node_wb_action = WB_KEEP;
      OP_TABLE: begin
        node_wb_key   = treq.entry[MacW-1:0];
        node_wb_data  = node_view_data;
        node_wb_stamp = node_table_stamp;
        if (table_op == TABLE_OP_WRITE) node_wb_action = WB_WRITE;
        else if (table_op == TABLE_OP_INVALIDATE) node_wb_action = WB_REMOVE;
      end
      default:  node_wb_action = WB_SCRUB;
    endcase
  end

  // DROP TABLE
  logic drop_res_valid;
  logic drop_res_hit;
  table_bank_t drop_res_bank;
  table_way_t drop_res_way;
  logic [DropSetW-1:0] drop_res_set;
  logic drop_res_live;
  logic drop_res_entry_valid;
  logic drop_res_error;
  logic [DropKeyW-1:0] drop_res_key;
  logic [DropDataW-1:0] drop_res_data;
  coarse_t drop_res_stamp;
  logic drop_res_stale;
  wb_action_e drop_wb_action;
  logic [DropKeyW-1:0] drop_wb_key;
  logic [DropDataW-1:0] drop_wb_data;
  coarse_t drop_wb_stamp;

  bnl_hash_table #(
      .KeyW         (DropKeyW),
      .PayloadW     (DropDataW),
      .Entries      (DropEntries),
      .WriteDelay   (DropWrite - LateRead),
      .StaleKeyW    (DropHashW),
      .ReportDamaged(1'b0)
  ) u_drop_table (
      .clk            (clk),
      .rst            (rst),
      .clear_start    (clear_pending || mode_clear),
      .now            (now_coarse),
      .forget         (drop_forget),
      .op_valid       (drop_active),
      .op_lookup      (drop_op.lookup),
      .op_key         (drop_op.key),
      .op_sets        (drop_op.sets),
      .op_bank        (drop_op.bank),
      .op_way         (drop_op.way),
      .op_since_on    (drop_op.since_on),
      .op_since       (drop_op.since),
      .res_valid      (drop_res_valid),
      .res_hit        (drop_res_hit),
      .res_bank       (drop_res_bank),
      .res_way        (drop_res_way),
      .res_set        (drop_res_set),
      .res_live       (drop_res_live),
      .res_entry_valid(drop_res_entry_valid),
      .res_error      (drop_res_error),
      .res_key        (drop_res_key),
      .res_data       (drop_res_data),
      .res_stamp      (drop_res_stamp),
      .res_stale      (drop_res_stale),
      /* verilator lint_off PINCONNECTEMPTY */  // not built
      .res_damaged    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .fix_valid      (drop_fix_valid),
      .fix_bank       (drop_fix_bank),
      .fix_set        (drop_fix_set),
      .wb_action      (drop_wb_action),
      .wb_key         (drop_wb_key),
      .wb_data        (drop_wb_data),
      .wb_stamp       (drop_wb_stamp),
      .inject_armed   (inject.armed && inject.mem == MEM_DROP_TABLE),
      .inject_bit_a   (inject.bit_a),
      .inject_bit_b   (inject.bit_b),
      .inject_double  (inject.double_bit),
      .inject_consumed(drop_consumed),
      .corrected      (drop_corrected),
      .uncorrectable  (drop_uncorrectable)
  );

  // PROXY TABLE
  logic proxy_res_valid;
  logic proxy_res_hit;
  table_bank_t proxy_res_bank;
  table_way_t proxy_res_way;
  logic [ProxySetW-1:0] proxy_res_set;
  logic proxy_res_live;
  logic proxy_res_entry_valid;
  logic proxy_res_error;
  logic [ProxyKeyW-1:0] proxy_res_key;
  logic [ProxyDataW-1:0] proxy_res_data;
  coarse_t proxy_res_stamp;
  wb_action_e proxy_wb_action;
  logic [ProxyKeyW-1:0] proxy_wb_key;
  logic [ProxyDataW-1:0] proxy_wb_data;
  coarse_t proxy_wb_stamp;

  bnl_hash_table #(
      .KeyW         (ProxyKeyW),
      .PayloadW     (ProxyDataW),
      .Entries      (ProxyEntries),
      .WriteDelay   (ProxyWrite - LateRead),
      .StaleKeyW    (0),
      .ReportDamaged(1'b0)
  ) u_proxy_table (
      .clk            (clk),
      .rst            (rst),
      .clear_start    (power_up_pending),
      .now            (now_node),
      .forget         (proxy_forget),
      .op_valid       (proxy_active),
      .op_lookup      (proxy_op.lookup),
      .op_key         (proxy_op.key),
      .op_sets        (proxy_op.sets),
      .op_bank        (proxy_op.bank),
      .op_way         (proxy_op.way),
      .op_since_on    (1'b0),
      .op_since       ('0),
      .res_valid      (proxy_res_valid),
      .res_hit        (proxy_res_hit),
      .res_bank       (proxy_res_bank),
      .res_way        (proxy_res_way),
      .res_set        (proxy_res_set),
      .res_live       (proxy_res_live),
      .res_entry_valid(proxy_res_entry_valid),
      .res_error      (proxy_res_error),
      .res_key        (proxy_res_key),
      .res_data       (proxy_res_data),
      .res_stamp      (proxy_res_stamp),
      /* verilator lint_off PINCONNECTEMPTY */  // not built
      .res_stale      (),
      .res_damaged    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .fix_valid      (proxy_fix_valid),
      .fix_bank       (proxy_fix_bank),
      .fix_set        (proxy_fix_set),
      .wb_action      (proxy_wb_action),
      .wb_key         (proxy_wb_key),
      .wb_data        (proxy_wb_data),
      .wb_stamp       (proxy_wb_stamp),
      .inject_armed   (inject.armed && inject.mem == MEM_PROXY_TABLE),
      .inject_bit_a   (inject.bit_a),
      .inject_bit_b   (inject.bit_b),
      .inject_double  (inject.double_bit),
      .inject_consumed(proxy_consumed),
      .corrected      (proxy_corrected),
      .uncorrectable  (proxy_uncorrectable)
  );

  logic dup_discard_a;
  logic dup_discard_b;
  logic same_lan_repeat;
  logic own_removed_a;
  logic own_removed_b;
  logic ring_repeat_a;
  logic ring_repeat_b;
  logic through_unicast;
  logic ring_untagged_a;
  logic ring_untagged_b;
  logic tag_size_mismatch;
  logic drop_eviction;
  logic proxy_eviction;
  logic box_corrected;
  logic box_uncorrectable;

  // LATE STAGES: DROP DECISION, SEND SEQUENCE, ADMISSION, COMMIT
  bnl_decide_late u_late (
      .clk                  (clk),
      .rst                  (rst),
      .power_up             (power_up_pending),
      .now_node             (now_node),
      .now_drop             (now_coarse),
      .ring_hold            (ring_hold),
      .coupling             (mode_is_coupling(box_mode)),
      .credit               (credit),
      .store_write          (store_write),
      .store_tag            (store_tag),
      .rec                  (rec.rec),
      .frame_at             (frame_at),
      .fields_at            (fields_at),
      .treq                 (treq),
      .drop_kind            (drop_op.kind),
      .drop_active          (drop_active),
      .drop_res_valid       (drop_res_valid),
      .drop_res_hit         (drop_res_hit),
      .drop_res_bank        (drop_res_bank),
      .drop_res_way         (drop_res_way),
      .drop_res_set         (drop_res_set),
      .drop_res_live        (drop_res_live),
      .drop_res_entry_valid (drop_res_entry_valid),
      .drop_res_error       (drop_res_error),
      .drop_res_key         (drop_res_key),
      .drop_res_data        (drop_res_data),
      .drop_res_stamp       (drop_res_stamp),
      .drop_key             (drop_op.key),
      .drop_stamp           (drop_op.stamp),
      .drop_res_stale       (drop_res_stale),
      .drop_wb_action       (drop_wb_action),
      .drop_wb_key          (drop_wb_key),
      .drop_wb_data         (drop_wb_data),
      .drop_wb_stamp        (drop_wb_stamp),
      .proxy_kind           (proxy_op.kind),
      .proxy_active         (proxy_active),
      .proxy_key            (proxy_op.key),
      .proxy_res_valid      (proxy_res_valid),
      .proxy_res_hit        (proxy_res_hit),
      .proxy_res_bank       (proxy_res_bank),
      .proxy_res_way        (proxy_res_way),
      .proxy_res_set        (proxy_res_set),
      .proxy_res_live       (proxy_res_live),
      .proxy_res_entry_valid(proxy_res_entry_valid),
      .proxy_res_error      (proxy_res_error),
      .proxy_res_key        (proxy_res_key),
      .proxy_res_data       (proxy_res_data),
      .proxy_res_stamp      (proxy_res_stamp),
      .proxy_wb_action      (proxy_wb_action),
      .proxy_wb_key         (proxy_wb_key),
      .proxy_wb_data        (proxy_wb_data),
      .proxy_wb_stamp       (proxy_wb_stamp),
      .node_kind            (node_kind_at[NodeResult]),
      .node_res_valid       (node_res_valid),
      .node_res_hit         (node_res_hit),
      .node_res_bank        (node_res_bank),
      .node_res_way         (node_res_way),
      .node_res_set         (node_res_set),
      .node_res_entry_valid (node_res_entry_valid),
      .node_res_error       (node_res_error),
      .node_res_key         (node_res_key),
      .node_res_view        (node_res_data[NodeViewDataW-1:0]),
      .node_res_prp_side    (node_res_data.prp_side),
      .own_squash           (own_squash),
      .done_valid           (done_valid),
      .done                 (done),
      .admit_req_valid      (admit.req_valid),
      .admit_req            (admit.req),
      .admit_resp_valid     (admit.resp_valid),
      .admit_accept         (admit.resp.accept),
      .admit_class          (admit.resp.tclass),
      .commit_valid         (commit.valid),
      .commit_ready         (commit.ready),
      .commit_data          (commit.commit),
      .dup_discard_a        (dup_discard_a),
      .dup_discard_b        (dup_discard_b),
      .same_lan_repeat      (same_lan_repeat),
      .own_removed_a        (own_removed_a),
      .own_removed_b        (own_removed_b),
      .ring_repeat_a        (ring_repeat_a),
      .ring_repeat_b        (ring_repeat_b),
      .through_unicast      (through_unicast),
      .ring_untagged_a      (ring_untagged_a),
      .ring_untagged_b      (ring_untagged_b),
      .tag_size_mismatch    (tag_size_mismatch),
      .drop_eviction        (drop_eviction),
      .proxy_eviction       (proxy_eviction),
      .box_corrected        (box_corrected),
      .box_uncorrectable    (box_uncorrectable)
  );

  // EVENTS
  localparam int Box = NumPorts * MibPerPort;

  always_comb begin
    events.inc = '0;
    events.inc[Box+int'(MIB_DUP_DISCARD_A)] = dup_discard_a;
    events.inc[Box+int'(MIB_DUP_DISCARD_B)] = dup_discard_b;
    events.inc[Box+int'(MIB_SAME_LAN_REPEAT)] = same_lan_repeat;
    events.inc[Box+int'(MIB_DROP_EVICTIONS)] = drop_eviction;
    events.inc[Box+int'(MIB_PROXY_EVICTIONS)] = proxy_eviction;
    events.inc[Box+int'(MIB_OWN_REMOVED_A)] = own_removed_a;
    events.inc[Box+int'(MIB_OWN_REMOVED_B)] = own_removed_b;
    events.inc[Box+int'(MIB_RING_REPEAT_A)] = ring_repeat_a;
    events.inc[Box+int'(MIB_RING_REPEAT_B)] = ring_repeat_b;
    events.inc[Box+int'(MIB_THROUGH_UNICAST)] = through_unicast;
    events.inc[Box+int'(MIB_RING_UNTAGGED_A)] = ring_untagged_a;
    events.inc[Box+int'(MIB_RING_UNTAGGED_B)] = ring_untagged_b;
    events.inc[Box+int'(MIB_TAG_SIZE_MISMATCH)] = tag_size_mismatch;
    events.inc[Box+int'(MIB_OUT_OF_WINDOW)] = node_out_of_window && !own_squash;
    events.inc[Box+int'(MIB_WRONG_LAN_A)] = node_wrong_lan_a && !own_squash;
    events.inc[Box+int'(MIB_WRONG_LAN_B)] = node_wrong_lan_b && !own_squash;
    events.inc[Box+int'(MIB_SIZE_MISMATCH)] = node_size_mismatch && !own_squash;
    events.inc[Box+int'(MIB_NODE_EVICTIONS)] = node_eviction && !own_squash;
    events.inc[Box+int'(MIB_NODE_CORRECTED)] = node_corrected;
    events.inc[Box+int'(MIB_NODE_UNCORRECTABLE)] = node_uncorrectable;
    events.inc[Box+int'(MIB_DROP_CORRECTED)] = drop_corrected;
    events.inc[Box+int'(MIB_DROP_UNCORRECTABLE)] = drop_uncorrectable;
    events.inc[Box+int'(MIB_PROXY_CORRECTED)] = proxy_corrected || box_corrected;
    events.inc[Box+int'(MIB_PROXY_UNCORRECTABLE)] = proxy_uncorrectable || box_uncorrectable;
  end

  always_comb begin
    events.irq = '0;
    events.irq[IRQ_TABLE_UNCORRECTABLE] = node_uncorrectable || drop_uncorrectable
        || proxy_uncorrectable || box_uncorrectable;
    events.irq[IRQ_CORRECTED] = node_corrected || drop_corrected || proxy_corrected
        || box_corrected;
    events.irq[IRQ_DROP_EVICTION] = drop_eviction;
  end

  always_comb begin
    inject.consumed = '0;
    inject.consumed[MEM_NODE_TABLE] = node_consumed;
    inject.consumed[MEM_DROP_TABLE] = drop_consumed;
    inject.consumed[MEM_PROXY_TABLE] = proxy_consumed;
  end

endmodule
