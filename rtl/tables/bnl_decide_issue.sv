// Slot issue of the decision pipeline: waiting token, hashes, interlocks and scrubs.
module bnl_decide_issue
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   hold,          // tables clearing
    input logic                   scrub_enable,
    input logic      [  MacW-1:0] box_mac,
    input box_mode_e              box_mode,
    input logic      [NetIdW-1:0] prp_net_id,

    // FRAME RECORDS
    input  logic                        rec_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the record store keeps the rest
    input  frame_rec_t                  rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        rec_ready,
    input  logic                        credit,       // room for one more record
    output logic                        store_write,
    output logic       [RecordTagW-1:0] store_tag,

    // TABLE REQUEST
    input  logic       treq_valid,
    input  table_req_t treq,
    output logic       treq_take,

    // REPAIR REQUESTS
    input logic                        node_fix_valid,
    input table_bank_t                 node_fix_bank,
    input logic        [ NodeSetW-1:0] node_fix_set,
    input logic                        drop_fix_valid,
    input table_bank_t                 drop_fix_bank,
    input logic        [ DropSetW-1:0] drop_fix_set,
    input logic                        proxy_fix_valid,
    input table_bank_t                 proxy_fix_bank,
    input logic        [ProxySetW-1:0] proxy_fix_set,

    // ISSUED SLOT, VISIBLE ON THE NODE READ CYCLE
    output logic slot_frame,
    output slot_frame_t slot_fields,
    output logic node_use,
    output op_kind_e node_kind,
    output logic node_lookup,
    output logic [NodeKeyW-1:0] node_key,
    output logic [TableBanks-1:0][NodeSetW-1:0] node_sets,
    output table_bank_t node_bank,
    output table_way_t node_way,
    output logic drop_use,
    output op_kind_e drop_kind,
    output logic drop_lookup,
    output logic [DropKeyW-1:0] drop_key,  // wrap count from the table request only
    output logic [TableBanks-1:0][DropSetW-1:0] drop_sets,
    output table_bank_t drop_bank,
    output table_way_t drop_way,
    output logic proxy_use,
    output op_kind_e proxy_kind,
    output logic proxy_lookup,
    output logic [ProxyKeyW-1:0] proxy_key,
    output logic [TableBanks-1:0][ProxySetW-1:0] proxy_sets,
    output table_bank_t proxy_bank,
    output table_way_t proxy_way
);

  localparam int IndexSetLsb = TableBankW + TableWayW;
  localparam int WideSetW = (NodeSetW > DropSetW) ? ((NodeSetW > ProxySetW) ? NodeSetW : ProxySetW)
                                                  : ((DropSetW > ProxySetW) ? DropSetW : ProxySetW);
  localparam int GroupBit = MacW - 8;  // first octet, least significant bit

  // SLOT PHASE
  // Decisions are taken on odd cycles so that the node table reads on even ones.
  logic phase;
  logic slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  assign slot = phase && !hold;

  // WAITING TOKEN
  typedef struct packed {
    logic active;
    logic lookup;
    table_bank_t bank;
    table_way_t way;
  } op_place_t;

  logic cand_valid;
  logic cand_frame;
  logic cand_probe;  // the ring frame's probe goes first
  logic [$clog2(ProbeGap)-1:0] cand_gap;  // slots left before the frame may follow its probe
  slot_frame_t cand_fields;
  op_place_t cand_node;
  op_place_t cand_drop;
  op_place_t cand_proxy;
  logic [NodeKeyW-1:0] cand_node_key;
  logic [DropKeyW-1:0] cand_drop_key;
  logic [ProxyKeyW-1:0] cand_proxy_key;
  logic [TableBanks-1:0][NodeSetW-1:0] cand_node_sets;
  logic [TableBanks-1:0][DropSetW-1:0] cand_drop_sets;
  logic [TableBanks-1:0][ProxySetW-1:0] cand_proxy_sets;

  // Operations of the frame slot, held while the probe issues.
  op_place_t next_node;
  op_place_t next_drop;
  logic [NodeKeyW-1:0] next_node_key;
  logic [ProxyKeyW-1:0] next_proxy_key;
  logic [TableBanks-1:0][NodeSetW-1:0] next_node_sets;
  logic [TableBanks-1:0][ProxySetW-1:0] next_proxy_sets;

  logic token_go;
  logic load_frame;
  logic load_table;
  logic free_cand;
  logic table_turn;  // a table request goes before the next frame

  // The waiting token is refilled the cycle after it issues, which keeps one
  // record every two cycles without a path from the interlocks to rec.ready.
  assign free_cand  = !cand_valid;
  assign rec_ready  = free_cand && credit && !hold && !rst && !(table_turn && treq_valid);
  assign load_frame = rec_valid && rec_ready;
  assign load_table = free_cand && !hold && !rst && treq_valid && !load_frame;
  assign treq_take  = load_table;

  always_ff @(posedge clk) begin
    if (rst) begin
      table_turn <= 1'b0;
    end else if (load_table) begin
      table_turn <= 1'b0;
    end else if (load_frame && treq_valid) begin
      table_turn <= 1'b1;
    end
  end

  // RECORD STORE TAG
  always_ff @(posedge clk) begin
    if (rst) begin
      store_tag <= '0;
    end else if (load_frame) begin
      store_tag <= store_tag + RecordTagW'(1);
    end
  end

  assign store_write = load_frame;

  // FRAME CLASSIFICATION
  slot_frame_t fields;
  logic [MacW-1:0] learn_mac;
  logic needs_probe;

  always_comb begin
    logic is_lan;
    logic hsr;
    logic coupling;
    logic lan_bit_b;  // this RedBox's LAN is B
    logic has_tag;
    logic port2_trailer;
    logic own_source;
    logic own_path;
    logic dan_tlv;

    is_lan = rec.src == PORT_LAN_A || rec.src == PORT_LAN_B;
    hsr = mode_is_hsr(box_mode);
    coupling = mode_is_coupling(box_mode);
    lan_bit_b = box_mode == MODE_HSR_PRP_B;
    has_tag = hsr && is_lan && rec.parse.hsr_tagged;
    port2_trailer = coupling && rec.src == PORT_INTERLINK && rec.parse.trailer_valid;
    own_source = rec.parse.src_mac == box_mac;
    own_path = coupling && rec.parse.path_id == {prp_net_id, lan_bit_b};
    dan_tlv = rec.parse.sup_tlv_type == SupTlvPrpDuplicateDiscard
        || rec.parse.sup_tlv_type == SupTlvPrpDuplicateAccept
        || (hsr && rec.parse.sup_tlv_type == SupTlvHsr);

    fields.tag = store_tag;
    fields.src = rec.src;
    fields.hsr = hsr;
    fields.ring_tagged = has_tag;
    fields.own_early = has_tag && (own_source || own_path);
    fields.own_net = has_tag && coupling && rec.parse.path_id[PathIdW-1:1] == prp_net_id;
    fields.unicast_dst = !rec.parse.dst_mac[GroupBit] && rec.parse.dst_mac != box_mac;
    fields.ring_untagged = hsr && is_lan && !rec.parse.hsr_tagged && !rec.parse.hsr_size_mismatch;
    fields.tag_mismatch = hsr && is_lan && rec.parse.hsr_size_mismatch;
    fields.ptp_event = rec.parse.ptp_event;
    fields.lane_b = rec.src == PORT_LAN_B || (port2_trailer && lan_bit_b);
    fields.use_box = rec.src == PORT_HOST && own_source;
    fields.use_proxy = (rec.src == PORT_INTERLINK && !port2_trailer)
        || (rec.src == PORT_HOST && !own_source);
    fields.wrong_lan = rec.parse.wrong_lan;
    fields.size_mismatch = rec.parse.size_mismatch;
    fields.seq = rec.parse.seq;
    fields.supervision = rec.parse.supervision;
    if (hsr) begin
      // Tagged ring frames, PTP and supervision included, and trailered
      // port 2 frames of the coupling modes take part. Other ring frames
      // touch no table.
      fields.learn = (has_tag && !fields.own_early) || port2_trailer;
      fields.part = fields.learn;
      fields.sup_mark = has_tag && rec.parse.supervision && dan_tlv;
      fields.trailer_valid = has_tag || port2_trailer;
      fields.own_seq = is_lan || port2_trailer;
    end else begin
      fields.learn = is_lan;
      fields.part = is_lan && rec.parse.trailer_valid && !rec.parse.ptp_event
          && !rec.parse.supervision;
      fields.sup_mark = is_lan && rec.parse.supervision && dan_tlv;
      fields.trailer_valid = rec.parse.trailer_valid;
      fields.own_seq = is_lan;
    end
    if (has_tag) begin
      fields.net_id  = rec.parse.path_id[PathIdW-1:1];
      fields.lan_bit = rec.parse.path_id[0];
    end else if (port2_trailer) begin
      fields.net_id  = prp_net_id;
      fields.lan_bit = rec.parse.lan_id[0];
    end else begin
      fields.net_id  = '0;
      fields.lan_bit = 1'b0;
    end
    learn_mac = fields.sup_mark ? rec.parse.sup_mac : rec.parse.src_mac;
    fields.node_mac = learn_mac;
  end

  assign needs_probe = fields.ring_tagged && !fields.own_early;

  // KEYS OF A TABLE REQUEST
  logic [NodeKeyW-1:0] req_mac;
  drop_key_t req_drop_key;
  logic [WideSetW-1:0] req_set;

  assign req_mac = treq.entry[MacW-1:0];
  assign req_drop_key = '{
          wrap: treq.entry[MacW+SeqW+:WrapW],
          mac: treq.entry[MacW-1:0],
          seq: treq.entry[MacW+:SeqW]
      };
  assign req_set = treq.index[IndexSetLsb+:WideSetW];

  // A supervision frame's key sets the group bit of its source MAC, because
  // its number can come from another counter than its source's data frames.
  logic [MacW-1:0] drop_mac;
  drop_key_t frame_drop_key;

  assign drop_mac = rec.parse.src_mac | (MacW'(rec.parse.supervision) << GroupBit);
  assign frame_drop_key = '{wrap: '0, mac: drop_mac, seq: rec.parse.seq};

  // HASHES
  logic [NodeKeyW-1:0] node_hash_key;
  logic [DropHashW-1:0] drop_hash_key;
  logic [ProxyKeyW-1:0] proxy_hash_key;
  logic [TableBanks-1:0][NodeSetW-1:0] node_hash;
  logic [TableBanks-1:0][DropSetW-1:0] drop_hash;
  logic [TableBanks-1:0][ProxySetW-1:0] proxy_hash;
  logic [TableBanks-1:0][NodeSetW-1:0] node_dst_hash;
  logic [TableBanks-1:0][ProxySetW-1:0] proxy_dst_hash;

  assign node_hash_key = load_frame ? learn_mac : req_mac;
  assign drop_hash_key = load_frame ? {drop_mac, rec.parse.seq}
                                    : {req_drop_key.mac, req_drop_key.seq};
  assign proxy_hash_key = load_frame ? rec.parse.src_mac : req_mac;

  bnl_hash_h3 #(
      .KeyW(NodeKeyW),
      .SetW(NodeSetW)
  ) u_node_hash (
      .key (node_hash_key),
      .sets(node_hash)
  );

  bnl_hash_h3 #(
      .KeyW(NodeKeyW),
      .SetW(NodeSetW)
  ) u_node_dst_hash (
      .key (rec.parse.dst_mac),
      .sets(node_dst_hash)
  );

  bnl_hash_h3 #(
      .KeyW(ProxyKeyW),
      .SetW(ProxySetW)
  ) u_proxy_dst_hash (
      .key (rec.parse.dst_mac),
      .sets(proxy_dst_hash)
  );

  bnl_hash_h3 #(
      .KeyW(DropHashW),
      .SetW(DropSetW)
  ) u_drop_hash (
      .key (drop_hash_key),
      .sets(drop_hash)
  );

  bnl_hash_h3 #(
      .KeyW(ProxyKeyW),
      .SetW(ProxySetW)
  ) u_proxy_hash (
      .key (proxy_hash_key),
      .sets(proxy_hash)
  );

  // LOAD
  function automatic op_place_t request_place(input table_e request_table, input table_op_e op,
                                              input logic [IndexSetLsb-1:0] index,
                                              input table_e table_id);
    op_place_t place;
    place.active = request_table == table_id;
    place.lookup = op == TABLE_OP_SEARCH;
    place.bank = index[TableWayW+:TableBankW];
    place.way = index[TableWayW-1:0];
    return place;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      cand_valid <= 1'b0;
    end else if (load_frame || load_table) begin
      cand_valid <= 1'b1;
    end else if (token_go && !cand_probe) begin
      cand_valid <= 1'b0;
    end
  end

  // PROBE AND FRAME OF A RING RECORD
  always_ff @(posedge clk) begin
    if (rst) begin
      cand_probe <= 1'b0;
      cand_gap   <= '0;
    end else if (load_frame) begin
      cand_probe <= needs_probe;
      cand_gap   <= '0;
    end else if (load_table) begin
      cand_probe <= 1'b0;
      cand_gap   <= '0;
    end else if (token_go && cand_probe) begin
      cand_probe <= 1'b0;
      cand_gap   <= ($clog2(ProbeGap))'(ProbeGap - 1);
    end else if (slot && cand_gap != '0) begin
      cand_gap <= cand_gap - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_frame) begin
      cand_frame <= 1'b1;
      cand_fields <= fields;
      cand_drop_key <= frame_drop_key;
      cand_drop_sets <= drop_hash;
      next_node <= '{active: fields.learn, lookup: 1'b1, bank: '0, way: '0};
      next_drop <= '{active: fields.part, lookup: 1'b1, bank: '0, way: '0};
      next_node_key <= learn_mac;
      next_node_sets <= node_hash;
      next_proxy_key <= rec.parse.dst_mac;
      next_proxy_sets <= proxy_dst_hash;
      if (needs_probe) begin
        // probe: the destination in the node table, the source in the proxy table
        cand_node <= '{active: 1'b1, lookup: 1'b1, bank: '0, way: '0};
        cand_drop <= '{active: 1'b0, lookup: 1'b1, bank: '0, way: '0};
        cand_proxy <= '{active: 1'b1, lookup: 1'b1, bank: '0, way: '0};
        cand_node_key <= rec.parse.dst_mac;
        cand_node_sets <= node_dst_hash;
        cand_proxy_key <= rec.parse.src_mac;
        cand_proxy_sets <= proxy_hash;
      end else begin
        cand_node <= '{active: fields.learn, lookup: 1'b1, bank: '0, way: '0};
        cand_drop <= '{active: fields.part, lookup: 1'b1, bank: '0, way: '0};
        cand_proxy <= '{active: fields.use_proxy, lookup: 1'b1, bank: '0, way: '0};
        cand_node_key <= learn_mac;
        cand_node_sets <= node_hash;
        cand_proxy_key <= rec.parse.src_mac;
        cand_proxy_sets <= proxy_hash;
      end
    end else if (token_go && cand_probe) begin
      // frame slot: the source in the node and drop tables, the destination
      // in the proxy table
      cand_node <= next_node;
      cand_drop <= next_drop;
      cand_proxy <= '{active: 1'b1, lookup: 1'b1, bank: '0, way: '0};
      cand_node_key <= next_node_key;
      cand_node_sets <= next_node_sets;
      cand_proxy_key <= next_proxy_key;
      cand_proxy_sets <= next_proxy_sets;
    end else if (load_table) begin
      cand_frame <= 1'b0;
      cand_fields <= '0;
      cand_node <= request_place(treq.tbl, treq.op, treq.index[IndexSetLsb-1:0], TABLE_NODE);
      cand_drop <= request_place(treq.tbl, treq.op, treq.index[IndexSetLsb-1:0], TABLE_DROP);
      cand_proxy <= request_place(treq.tbl, treq.op, treq.index[IndexSetLsb-1:0], TABLE_PROXY);
      cand_node_key <= req_mac;
      cand_drop_key <= req_drop_key;
      cand_proxy_key <= req_mac;
      for (int b = 0; b < TableBanks; b++) begin
        cand_node_sets[b]  <= (treq.op == TABLE_OP_SEARCH) ? node_hash[b] : NodeSetW'(req_set);
        cand_drop_sets[b]  <= (treq.op == TABLE_OP_SEARCH) ? drop_hash[b] : DropSetW'(req_set);
        cand_proxy_sets[b] <= (treq.op == TABLE_OP_SEARCH) ? proxy_hash[b] : ProxySetW'(req_set);
      end
    end
  end

  // INTERLOCKS
  logic node_clear;
  logic drop_clear;
  logic proxy_clear;
  logic node_scrub;
  logic drop_scrub;
  logic proxy_scrub;
  table_bank_t node_scrub_bank;
  table_bank_t drop_scrub_bank;
  table_bank_t proxy_scrub_bank;
  logic [NodeSetW-1:0] node_scrub_set;
  logic [DropSetW-1:0] drop_scrub_set;
  logic [ProxySetW-1:0] proxy_scrub_set;

  assign token_go = slot && cand_valid && cand_gap == '0 && node_clear && drop_clear && proxy_clear;

  bnl_table_interlock #(
      .SetW  (NodeSetW),
      .Window(NodeWindow)
  ) u_node_interlock (
      .clk         (clk),
      .rst         (rst),
      .slot        (slot),
      .scrub_enable(scrub_enable),
      .cand_use    (cand_valid && cand_node.active),
      .cand_lookup (cand_node.lookup),
      .cand_sets   (cand_node_sets),
      .cand_bank   (cand_node.bank),
      .cand_clear  (node_clear),
      .token_go    (token_go && cand_node.active),
      .fix_valid   (node_fix_valid),
      .fix_bank    (node_fix_bank),
      .fix_set     (node_fix_set),
      .scrub_go    (node_scrub),
      .scrub_bank  (node_scrub_bank),
      .scrub_set   (node_scrub_set)
  );

  bnl_table_interlock #(
      .SetW  (DropSetW),
      .Window(DropWindow)
  ) u_drop_interlock (
      .clk         (clk),
      .rst         (rst),
      .slot        (slot),
      .scrub_enable(scrub_enable),
      .cand_use    (cand_valid && cand_drop.active),
      .cand_lookup (cand_drop.lookup),
      .cand_sets   (cand_drop_sets),
      .cand_bank   (cand_drop.bank),
      .cand_clear  (drop_clear),
      .token_go    (token_go && cand_drop.active),
      .fix_valid   (drop_fix_valid),
      .fix_bank    (drop_fix_bank),
      .fix_set     (drop_fix_set),
      .scrub_go    (drop_scrub),
      .scrub_bank  (drop_scrub_bank),
      .scrub_set   (drop_scrub_set)
  );

  bnl_table_interlock #(
      .SetW  (ProxySetW),
      .Window(ProxyWindow)
  ) u_proxy_interlock (
      .clk         (clk),
      .rst         (rst),
      .slot        (slot),
      .scrub_enable(scrub_enable),
      .cand_use    (cand_valid && cand_proxy.active),
      .cand_lookup (cand_proxy.lookup),
      .cand_sets   (cand_proxy_sets),
      .cand_bank   (cand_proxy.bank),
      .cand_clear  (proxy_clear),
      .token_go    (token_go && cand_proxy.active),
      .fix_valid   (proxy_fix_valid),
      .fix_bank    (proxy_fix_bank),
      .fix_set     (proxy_fix_set),
      .scrub_go    (proxy_scrub),
      .scrub_bank  (proxy_scrub_bank),
      .scrub_set   (proxy_scrub_set)
  );

  // ISSUED SLOT
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_frame <= 1'b0;
      node_use   <= 1'b0;
      drop_use   <= 1'b0;
      proxy_use  <= 1'b0;
    end else begin
      slot_frame <= token_go && cand_frame && !cand_probe;
      node_use   <= (token_go && cand_node.active) || node_scrub;
      drop_use   <= (token_go && cand_drop.active) || drop_scrub;
      proxy_use  <= (token_go && cand_proxy.active) || proxy_scrub;
    end
  end

  always_ff @(posedge clk) begin
    if (slot) begin
      slot_fields <= cand_fields;
      if (token_go && cand_node.active) begin
        node_kind   <= cand_probe ? OP_PROBE : (cand_frame ? OP_FRAME : OP_TABLE);
        node_lookup <= cand_node.lookup;
        node_key    <= cand_node_key;
        node_sets   <= cand_node_sets;
        node_bank   <= cand_node.bank;
        node_way    <= cand_node.way;
      end else begin
        node_kind   <= OP_SCRUB;
        node_lookup <= 1'b0;
        node_key    <= '0;
        node_sets   <= {TableBanks{node_scrub_set}};
        node_bank   <= node_scrub_bank;
        node_way    <= '0;
      end
      if (token_go && cand_drop.active) begin
        drop_kind   <= cand_frame ? OP_FRAME : OP_TABLE;
        drop_lookup <= cand_drop.lookup;
        drop_key    <= cand_drop_key;
        drop_sets   <= cand_drop_sets;
        drop_bank   <= cand_drop.bank;
        drop_way    <= cand_drop.way;
      end else begin
        drop_kind   <= OP_SCRUB;
        drop_lookup <= 1'b0;
        drop_key    <= '0;
        drop_sets   <= {TableBanks{drop_scrub_set}};
        drop_bank   <= drop_scrub_bank;
        drop_way    <= '0;
      end
      if (token_go && cand_proxy.active) begin
        proxy_kind   <= cand_probe ? OP_PROBE : (cand_frame ? OP_FRAME : OP_TABLE);
        proxy_lookup <= cand_proxy.lookup;
        proxy_key    <= cand_proxy_key;
        proxy_sets   <= cand_proxy_sets;
        proxy_bank   <= cand_proxy.bank;
        proxy_way    <= cand_proxy.way;
      end else begin
        proxy_kind   <= OP_SCRUB;
        proxy_lookup <= 1'b0;
        proxy_key    <= '0;
        proxy_sets   <= {TableBanks{proxy_scrub_set}};
        proxy_bank   <= proxy_scrub_bank;
        proxy_way    <= '0;
      end
    end
  end

endmodule
