// Decision pipeline in the HSR modes against a sequential model of the ring rules.
module bnl_decide_hsr_tb;
  import bnl_pkg::*;

  localparam int Watchdog = 2_000_000;
  localparam int Box = NumPorts * MibPerPort;
  localparam logic [MacW-1:0] BoxMac = 48'h02_00_00_00_00_01;
  localparam logic [MacW-1:0] NodeMacBase = 48'h02_10_00_00_00_00;
  localparam logic [MacW-1:0] SanMacBase = 48'h02_20_00_00_00_00;
  localparam logic [MacW-1:0] DanMacBase = 48'h02_30_00_00_00_00;
  localparam logic [MacW-1:0] UnknownMacBase = 48'h02_40_00_00_00_00;
  localparam logic [MacW-1:0] GroupMac = 48'h01_0C_CD_01_00_01;
  localparam logic [MacW-1:0] SupDst = 48'h01_15_4E_00_01_00;
  localparam logic [NetIdW-1:0] NetId = 3'd5;
  localparam int DropMaskLsb = 72;
  localparam int DropTimeLsb = 80;
  localparam logic [MacW-1:0] SupKeyMark = 48'h01_00_00_00_00_00;  // group bit of a supervision key

  logic clk;
  logic rst;
  logic rst_bus;

  bnl_cfg_if cfg ();
  bnl_time_if time_bus ();
  bnl_rec_if rec ();
  bnl_admit_if admit ();
  bnl_commit_if commit ();
  bnl_table_if mgmt_table ();
  bnl_table_if sup_table ();
  bnl_inject_if inject ();
  bnl_event_if events ();

  bnl_decide dut (
      .clk       (clk),
      .rst       (rst),
      .rst_bus   (rst_bus),
      .cfg       (cfg),
      .time_bus  (time_bus),
      .rec       (rec),
      .admit     (admit),
      .commit    (commit),
      .mgmt_table(mgmt_table),
      .sup_table (sup_table),
      .inject    (inject),
      .events    (events)
  );

  // CLOCK, TIME AND WATCHDOG
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  longint unsigned time_skip;  // added once to the time of day, then cleared

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_bus.now <= time_bus.now + 64'h1_BD2F + time_skip;
    time_skip = 0;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  int errors;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // RECORDS
  typedef struct {
    frame_rec_t rec;
    bit reject;  // admission refuses every port
    bit refuse_host;  // admission takes the frame to every port but the host
    string name;
  } item_t;

  typedef struct {
    int position;
    item_t item;
  } placed_t;

  typedef struct {
    real   at;
    item_t item;
  } timed_t;

  item_t items[$];
  item_t sent [$];

  function automatic frame_rec_t base_record(input port_e src, input logic [MacW-1:0] src_mac,
                                             input logic [MacW-1:0] dst_mac,
                                             input logic [SeqW-1:0] seq);
    frame_rec_t r;
    r = '0;
    r.src = src;
    r.num_cells = 1;
    r.length = LenW'(66);
    r.cells[0] = cell_t'($urandom);
    r.handle = r.cells[0];
    r.ingress_time = ts_t'($urandom);
    r.parse.src_mac = src_mac;
    r.parse.dst_mac = dst_mac;
    r.parse.ethertype = 16'h88B8;
    r.parse.seq = seq;
    r.host_dest_mask = 4'b0011;
    return r;
  endfunction

  // A ring frame with a valid tag; PathId {net, LAN bit}.
  function automatic frame_rec_t ring_record(
      input port_e src, input logic [MacW-1:0] src_mac, input logic [MacW-1:0] dst_mac,
      input logic [SeqW-1:0] seq, input logic [PathIdW-1:0] path);
    frame_rec_t r;
    r = base_record(src, src_mac, dst_mac, seq);
    r.parse.hsr_tagged = 1'b1;
    r.parse.path_id = path;
    return r;
  endfunction

  function automatic frame_rec_t trailer_record(
      input logic [MacW-1:0] src_mac, input logic [MacW-1:0] dst_mac, input logic [SeqW-1:0] seq,
      input logic [3:0] lan_id);
    frame_rec_t r;
    r = base_record(PORT_INTERLINK, src_mac, dst_mac, seq);
    r.parse.trailer_valid = 1'b1;
    r.parse.lan_id = lan_id;
    return r;
  endfunction

  function automatic frame_rec_t sup_record(input port_e src, input logic [MacW-1:0] src_mac,
                                            input logic [SeqW-1:0] seq, input logic [7:0] tlv,
                                            input logic [MacW-1:0] tlv_mac);
    frame_rec_t r;
    r = ring_record(src, src_mac, SupDst, seq, '0);
    r.parse.ethertype = EtherTypeSupervision;
    r.parse.supervision = 1'b1;
    r.parse.sup_tlv_type = tlv;
    r.parse.sup_mac = tlv_mac;
    return r;
  endfunction

  task automatic add(input frame_rec_t r, input string name, input bit reject = 1'b0,
                     input bit refuse_host = 1'b0);
    item_t item;
    item.rec = r;
    item.reject = reject;
    item.refuse_host = refuse_host;
    item.name = name;
    items.push_back(item);
  endtask

  // MODEL
  // Written from the ring rules: own frames first, then the drop table with
  // an arrival mask per frame, destinations from the node and proxy tables
  // as they stand before the record.
  box_mode_e mode;
  bit nodes[logic [MacW-1:0]];  // PRP-side mark of each node
  int proxy_next[logic [MacW-1:0]];
  int drop_mask[logic [MacW+SeqW-1:0]];
  int box_next;
  int expect_count[MibBoxCount];
  int seen[MibCount];
  bit discard_seen[string];  // last admission request of each record name
  bit ring_node_seen[string];

  typedef struct {
    cell_t handle;
    logic [SeqW-1:0] seq;
    port_mask_t owed;
    class_t tclass;
    logic hsr_tagged;
    logic [NetIdW-1:0] net_id;
    logic lan_bit;
    string name;
  } expected_commit_t;

  expected_commit_t expected_commits[$];

  function automatic bit coupling_mode();
    return mode == MODE_HSR_PRP_A || mode == MODE_HSR_PRP_B;
  endfunction

  function automatic logic this_lan_bit();
    return mode == MODE_HSR_PRP_B;
  endfunction

  function automatic bit unicast_other(input logic [MacW-1:0] mac);
    return !mac[40] && mac != BoxMac;
  endfunction

  // ADMISSION AND MODEL STEP
  logic [AdmitLatency:0] answer_valid;
  port_mask_t [AdmitLatency:0] answer_accept;
  class_t [AdmitLatency:0] answer_class;

  always @(posedge clk) begin
    logic answer;
    port_mask_t accept;
    class_t tclass;
    answer = 1'b0;
    accept = '0;
    tclass = '0;
    if (!rst && admit.req_valid) begin
      item_t item;
      frame_rec_t r;
      admit_req_t e;
      expected_commit_t c;
      logic [MacW+SeqW-1:0] key;
      logic [2:0] bit_of_port;
      bit ring;
      bit p2_trailer;
      bit own;
      bit dan_tlv;
      logic [MacW-1:0] learn_mac;

      check(sent.size() > 0, "admission request without a record");
      item = sent.pop_front();
      r = item.rec;
      accept = item.reject ? '0 : 4'b1111 & ~(4'b0001 << r.src);
      if (item.refuse_host) accept[PORT_HOST] = 1'b0;
      tclass = class_t'($urandom);
      e = '0;
      c.handle = r.handle;
      c.owed = accept;
      c.tclass = tclass;
      c.hsr_tagged = 1'b0;
      c.net_id = '0;
      c.lan_bit = 1'b0;
      c.seq = r.parse.seq;
      c.name = item.name;
      key = {r.parse.supervision ? r.parse.src_mac | SupKeyMark : r.parse.src_mac, r.parse.seq};
      bit_of_port = 3'(1 << int'(r.src));
      ring = r.src == PORT_LAN_A || r.src == PORT_LAN_B;
      p2_trailer = coupling_mode() && r.src == PORT_INTERLINK && r.parse.trailer_valid;
      dan_tlv = r.parse.supervision && (r.parse.sup_tlv_type == 8'd20
          || r.parse.sup_tlv_type == 8'd21 || r.parse.sup_tlv_type == 8'd23);

      if (ring && r.parse.hsr_tagged) begin
        e.hsr_tagged = 1'b1;
        c.hsr_tagged = 1'b1;
        c.net_id = r.parse.path_id[3:1];
        c.lan_bit = r.parse.path_id[0];
        e.own_net = coupling_mode() && r.parse.path_id[3:1] == NetId;
        own = r.parse.src_mac == BoxMac || proxy_next.exists(r.parse.src_mac) ||
            (coupling_mode() && r.parse.path_id == {NetId, this_lan_bit()});
        if (own) begin
          e.own_frame = 1'b1;
          e.discard   = 1'b1;
          expect_count[r.src==PORT_LAN_A?MIB_OWN_REMOVED_A : MIB_OWN_REMOVED_B]++;
        end else begin
          bit hit;
          if (unicast_other(r.parse.dst_mac)) begin
            e.dst_proxied = proxy_next.exists(r.parse.dst_mac);
            // in the coupling modes a PRP-side node is reached through port 2
            e.dst_ring_node = !e.dst_proxied && nodes.exists(r.parse.dst_mac) &&
                !(coupling_mode() && nodes[r.parse.dst_mac]);
          end
          // a frame of this PRP network marks its node PRP-side for good
          learn_mac = dan_tlv ? r.parse.sup_mac : r.parse.src_mac;
          nodes[learn_mac] = (nodes.exists(learn_mac) && nodes[learn_mac]) || e.own_net;
          hit = drop_mask.exists(key);
          if (!hit) begin
            if (!item.reject) drop_mask[key] = int'(bit_of_port);
            // a frame of this PRP network is kept off port 2 by its net identifier
            if (e.dst_ring_node && !e.own_net) expect_count[MIB_THROUGH_UNICAST]++;
          end else if ((drop_mask[key] & bit_of_port) == 0) begin
            e.discard = 1'b1;
            drop_mask[key] |= int'(bit_of_port);
            if (!r.parse.ptp_event)
              expect_count[r.src==PORT_LAN_A?MIB_DUP_DISCARD_A : MIB_DUP_DISCARD_B]++;
          end else begin
            e.discard = 1'b1;
            e.ring_repeat = 1'b1;
            expect_count[r.src==PORT_LAN_A?MIB_RING_REPEAT_A : MIB_RING_REPEAT_B]++;
          end
        end
      end else if (ring) begin
        if (r.parse.hsr_size_mismatch) expect_count[MIB_TAG_SIZE_MISMATCH]++;
        else expect_count[r.src==PORT_LAN_A?MIB_RING_UNTAGGED_A : MIB_RING_UNTAGGED_B]++;
      end else if (p2_trailer) begin
        // the ring gets the frame in any case, so only the host's answer inserts
        c.net_id = NetId;
        c.lan_bit = r.parse.lan_id[0];
        nodes[r.parse.src_mac] = 1'b1;  // PRP-side
        if (!drop_mask.exists(key)) begin
          if (accept[PORT_HOST]) drop_mask[key] = int'(bit_of_port);
        end else begin
          e.discard = 1'b1;
          drop_mask[key] |= int'(bit_of_port);
        end
      end else if (r.src == PORT_HOST && r.parse.src_mac == BoxMac) begin
        c.seq = SeqW'(box_next);
        box_next = (box_next + 1) % 65536;
      end else begin
        if (!proxy_next.exists(r.parse.src_mac)) proxy_next[r.parse.src_mac] = 0;
        c.seq = SeqW'(proxy_next[r.parse.src_mac]);
        proxy_next[r.parse.src_mac] = (proxy_next[r.parse.src_mac] + 1) % 65536;
      end

      discard_seen[item.name]   = admit.req.discard;
      ring_node_seen[item.name] = admit.req.dst_ring_node;
      check(admit.req.src == r.src && admit.req.dst_mac == r.parse.dst_mac, $sformatf(
            "%s: admission request of another record", item.name));
      check(admit.req.discard == e.discard, $sformatf(
            "%s: discard %0d, expected %0d", item.name, admit.req.discard, e.discard));
      check(admit.req.hsr_tagged == e.hsr_tagged, $sformatf(
            "%s: hsr_tagged %0d, expected %0d", item.name, admit.req.hsr_tagged, e.hsr_tagged));
      check(admit.req.own_frame == e.own_frame, $sformatf(
            "%s: own_frame %0d, expected %0d", item.name, admit.req.own_frame, e.own_frame));
      check(admit.req.ring_repeat == e.ring_repeat, $sformatf(
            "%s: ring_repeat %0d, expected %0d", item.name, admit.req.ring_repeat, e.ring_repeat));
      check(admit.req.dst_proxied == e.dst_proxied, $sformatf(
            "%s: dst_proxied %0d, expected %0d", item.name, admit.req.dst_proxied, e.dst_proxied));
      check(
          admit.req.dst_ring_node == e.dst_ring_node, $sformatf(
          "%s: dst_ring_node %0d, expected %0d", item.name, admit.req.dst_ring_node, e.dst_ring_node
          ));
      check(admit.req.own_net == e.own_net, $sformatf(
            "%s: own_net %0d, expected %0d", item.name, admit.req.own_net, e.own_net));
      expected_commits.push_back(c);
      answer = 1'b1;
    end
    answer_valid[0]  <= answer;
    answer_accept[0] <= accept;
    answer_class[0]  <= tclass;
    for (int k = 1; k <= AdmitLatency; k++) begin
      answer_valid[k]  <= answer_valid[k-1];
      answer_accept[k] <= answer_accept[k-1];
      answer_class[k]  <= answer_class[k-1];
    end
  end

  assign admit.resp_valid = answer_valid[AdmitLatency-1];
  assign admit.resp = '{
          dest: answer_accept[AdmitLatency-1],
          accept: answer_accept[AdmitLatency-1],
          tclass: answer_class[AdmitLatency-1]
      };

  // COMMIT SINK
  int commits;
  int commit_stall;

  always @(posedge clk) begin
    if (!rst && commit.valid && commit.ready) begin
      expected_commit_t e;
      check(expected_commits.size() > 0, "commit without an expected record");
      e = expected_commits.pop_front();
      check(commit.commit.handle == e.handle, $sformatf("%s: commit handle order", e.name));
      check(commit.commit.desc.seq == e.seq, $sformatf(
            "%s: descriptor sequence %0d, expected %0d", e.name, commit.commit.desc.seq, e.seq));
      check(commit.commit.owed == e.owed, $sformatf("%s: commit owed mask", e.name));
      check(commit.commit.desc.tclass == e.tclass, $sformatf("%s: commit class", e.name));
      check(commit.commit.desc.hsr_tagged == e.hsr_tagged, $sformatf(
            "%s: descriptor hsr_tagged %0d", e.name, commit.commit.desc.hsr_tagged));
      check(commit.commit.desc.net_id == e.net_id && commit.commit.desc.lan_bit == e.lan_bit,
            $sformatf(
            "%s: descriptor PathId %0d/%0d, expected %0d/%0d",
            e.name,
            commit.commit.desc.net_id,
            commit.commit.desc.lan_bit,
            e.net_id,
            e.lan_bit
            ));
      commits++;
    end
    commit.ready <= $urandom_range(0, 99) >= commit_stall;
  end

  // EVENTS
  always @(posedge clk) begin
    if (!rst) for (int i = 0; i < MibCount; i++) if (events.inc[i]) seen[i]++;
  end

  // RECORD DRIVER
  int record_gap;
  int local_rate;  // percent of frames with an untagged, host or port 2 record beside them
  int first_taken = -1;
  int last_taken;
  int taken;

  task automatic drive_records();
    while (items.size() > 0) begin
      item_t item;
      int gap;
      item = items.pop_front();
      rec.valid <= 1'b1;
      rec.rec   <= item.rec;
      @(negedge clk);
      while (!rec.ready) @(negedge clk);
      @(posedge clk);
      sent.push_back(item);
      if (first_taken < 0) first_taken = cycle;
      last_taken = cycle;
      taken++;
      gap = $urandom_range(0, record_gap);
      if (gap > 0 || items.size() == 0) begin
        rec.valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((sent.size() > 0 || expected_commits.size() > 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
  endtask

  // TABLE ACCESS
  task automatic table_op(input table_e tbl, input table_op_e op,
                          input logic [TableIndexW-1:0] index, input logic [TableEntryW-1:0] entry,
                          output table_resp_t resp);
    mgmt_table.req_valid <= 1'b1;
    mgmt_table.req <= '{tbl: tbl, op: op, index: index, entry: entry};
    @(negedge clk);
    while (!mgmt_table.req_ready) @(negedge clk);
    @(posedge clk);
    mgmt_table.req_valid <= 1'b0;
    @(negedge clk);
    while (!mgmt_table.resp_valid) @(negedge clk);
    resp = mgmt_table.resp;
    @(posedge clk);
  endtask

  function automatic logic [TableEntryW-1:0] drop_search_key(input logic [MacW-1:0] mac,
                                                             input logic [SeqW-1:0] seq);
    logic [TableEntryW-1:0] entry;
    entry = '0;
    entry[MacW-1:0] = mac;
    entry[MacW+:SeqW] = seq;
    return entry;
  endfunction

  // Every node of the model is found, the removed own sources are not, and
  // every drop entry holds the model's arrival mask.
  task automatic check_tables(input logic [MacW-1:0] never_learned[$]);
    table_resp_t resp;
    int checked;
    foreach (nodes[mac]) begin
      table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      check(resp.found, $sformatf("node %h not in the node table", mac));
    end
    foreach (never_learned[k]) begin
      table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(never_learned[k]), resp);
      check(!resp.found, $sformatf("own source %h learned as a node", never_learned[k]));
    end
    checked = 0;
    foreach (drop_mask[key]) begin
      table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(key[SeqW+:MacW], key[SeqW-1:0]),
               resp);
      check(resp.found, $sformatf("drop entry %h/%0d missing", key[SeqW+:MacW], key[SeqW-1:0]));
      check(int'(resp.entry[DropMaskLsb+:3]) == drop_mask[key], $sformatf(
            "drop entry %h/%0d mask %b, expected %b",
            key[SeqW+:MacW],
            key[SeqW-1:0],
            resp.entry[DropMaskLsb+:3],
            3'(drop_mask[key])
            ));
      checked++;
      if (checked >= 400) break;
    end
  endtask

  task automatic check_counts(input string where);
    mib_box_e counted[$] = '{
        MIB_OWN_REMOVED_A,
        MIB_OWN_REMOVED_B,
        MIB_RING_REPEAT_A,
        MIB_RING_REPEAT_B,
        MIB_THROUGH_UNICAST,
        MIB_RING_UNTAGGED_A,
        MIB_RING_UNTAGGED_B,
        MIB_TAG_SIZE_MISMATCH,
        MIB_DUP_DISCARD_A,
        MIB_DUP_DISCARD_B,
        MIB_SAME_LAN_REPEAT,
        MIB_DROP_EVICTIONS,
        MIB_OUT_OF_WINDOW,
        MIB_NODE_EVICTIONS
    };
    foreach (counted[k]) begin
      check(seen[Box+int'(counted[k])] == expect_count[counted[k]], $sformatf(
            "%s: %s counted %0d, expected %0d",
            where,
            counted[k].name(),
            seen[Box+int'(counted[k])],
            expect_count[counted[k]]
            ));
    end
  endtask

  task automatic set_mode(input box_mode_e new_mode);
    cfg.cfg.box_mode <= new_mode;
    mode = new_mode;
  endtask

  // DIRECTED: EACH RULE ONCE, WITH COUNTS WRITTEN OUT BY HAND
  task automatic run_directed();
    logic [MacW-1:0] never[$];
    logic [MacW-1:0] node_x;
    logic [MacW-1:0] node_y;
    logic [MacW-1:0] san;
    frame_rec_t r;
    node_x = NodeMacBase + 1;
    node_y = NodeMacBase + 2;
    san = SanMacBase + 1;

    // HSR-SAN: a SAN behind port 2 makes a proxy entry
    add(base_record(PORT_INTERLINK, san, GroupMac, '0), "san to ring");
    add(base_record(PORT_INTERLINK, SanMacBase + 2, GroupMac, '0), "second san to ring");
    // broadcast from X: A first, then B (second copy), then A again (repeat)
    add(ring_record(PORT_LAN_A, node_x, GroupMac, 16'd10, 4'b0000), "x10 on A");
    add(ring_record(PORT_LAN_B, node_x, GroupMac, 16'd10, 4'b0001), "x10 on B");
    add(ring_record(PORT_LAN_A, node_x, GroupMac, 16'd10, 4'b0000), "x10 on A again");
    add(ring_record(PORT_LAN_B, node_x, GroupMac, 16'd10, 4'b0001), "x10 on B again");
    // Y learned, then X to Y is a through unicast, counted on the miss only
    add(ring_record(PORT_LAN_B, node_y, GroupMac, 16'd20, 4'b0001), "y20 on B");
    add(ring_record(PORT_LAN_A, node_x, node_y, 16'd11, 4'b0000), "x11 to y on A");
    add(ring_record(PORT_LAN_B, node_x, node_y, 16'd11, 4'b0001), "x11 to y on B");
    // unicast to the SAN, to the box, to an unknown address
    add(ring_record(PORT_LAN_A, node_x, san, 16'd12, 4'b0000), "x12 to san");
    add(ring_record(PORT_LAN_A, node_x, BoxMac, 16'd13, 4'b0000), "x13 to box");
    add(ring_record(PORT_LAN_A, node_x, UnknownMacBase, 16'd14, 4'b0000), "x14 to unknown");
    // own frames: the box's and the SAN's come back round the ring
    add(ring_record(PORT_LAN_B, BoxMac, GroupMac, 16'd1, 4'b0000), "box frame back on B");
    add(ring_record(PORT_LAN_A, SanMacBase + 2, GroupMac, 16'd1, 4'b0001), "san frame back on A");
    // PTP: both copies deliverable, the repeat is not
    r = ring_record(PORT_LAN_A, node_y, GroupMac, 16'd21, 4'b0000);
    r.parse.ptp_event = 1'b1;
    r.parse.ethertype = EtherTypePtp;
    add(r, "y21 ptp on A");
    r.src = PORT_LAN_B;
    add(r, "y21 ptp on B");
    add(r, "y21 ptp on B again");
    // supervision TLV 23 names Z, then a unicast to Z is a through unicast
    add(sup_record(PORT_LAN_A, node_y, 16'd22, SupTlvHsr, NodeMacBase + 3), "sup 23 for z");
    add(sup_record(PORT_LAN_B, node_y, 16'd22, SupTlvHsr, NodeMacBase + 3), "sup 23 for z on B");
    add(ring_record(PORT_LAN_A, node_x, NodeMacBase + 3, 16'd15, 4'b0000), "x15 to z");
    // a ring node that names the SAN puts it in both tables; the proxy wins
    add(sup_record(PORT_LAN_B, node_y, 16'd23, SupTlvHsr, san), "sup 23 naming the san");
    add(ring_record(PORT_LAN_B, node_x, san, 16'd17, 4'b0001), "x17 to san in both tables");
    // untagged and tag size mismatch
    add(base_record(PORT_LAN_A, node_x, BoxMac, 16'd0), "untagged on A");
    add(base_record(PORT_LAN_B, node_x, GroupMac, 16'd0), "untagged on B");
    r = base_record(PORT_LAN_B, node_x, GroupMac, 16'd0);
    r.parse.hsr_size_mismatch = 1'b1;
    add(r, "size mismatch on B");
    // a refused first copy inserts nothing, so its second copy is a miss
    add(ring_record(PORT_LAN_A, node_x, GroupMac, 16'd16, 4'b0000), "x16 refused", 1'b1);
    add(ring_record(PORT_LAN_B, node_x, GroupMac, 16'd16, 4'b0001), "x16 on B");
    // a ring copy the host refuses still inserts, as the other ring port takes it
    add(ring_record(PORT_LAN_A, node_x, GroupMac, 16'd18, 4'b0000), "x18 on A, host full", 1'b0,
        1'b1);
    add(ring_record(PORT_LAN_B, node_x, GroupMac, 16'd18, 4'b0001), "x18 on B");
    add(base_record(PORT_HOST, BoxMac, GroupMac, '0), "host frame");
    drive_records();
    drain();
    check(
        expect_count[MIB_DUP_DISCARD_A] == 0 && expect_count[MIB_DUP_DISCARD_B] == 4
          && expect_count[MIB_RING_REPEAT_A] == 1 && expect_count[MIB_RING_REPEAT_B] == 2
          && expect_count[MIB_THROUGH_UNICAST] == 2 && expect_count[MIB_OWN_REMOVED_A] == 1
          && expect_count[MIB_OWN_REMOVED_B] == 1 && expect_count[MIB_RING_UNTAGGED_A] == 1
          && expect_count[MIB_RING_UNTAGGED_B] == 1 && expect_count[MIB_TAG_SIZE_MISMATCH] == 1,
        "directed HSR-SAN part: the model disagrees with the counts written by hand");
    check_counts("HSR-SAN directed");
    never.push_back(SanMacBase + 2);
    never.push_back(BoxMac);
    check_tables(never);
  endtask

  // COUPLING: PATHID OWN FRAMES, OWN NET, THE THIRD ARRIVAL BIT
  task automatic run_coupling();
    logic [MacW-1:0] never[$];
    table_resp_t resp;
    logic [MacW-1:0] dan;
    logic [TableEntryW-1:0] entry;
    logic lan;
    int through_before;
    string through_names[$];
    string port2_names[$];
    dan = DanMacBase + 1;
    lan = this_lan_bit();
    through_before = expect_count[MIB_THROUGH_UNICAST];
    ring_node_seen.delete();
    // our own PathId back from the ring
    add(ring_record(PORT_LAN_A, DanMacBase + 9, GroupMac, 16'd5, {NetId, lan}), "own PathId");
    // a PRP node's frame: port 2 first, then the partner's ring copies
    add(trailer_record(dan, GroupMac, 16'd40, lan ? LanIdB : LanIdA), "dan40 on port 2");
    add(ring_record(PORT_LAN_A, dan, GroupMac, 16'd40, {NetId, !lan}), "dan40 from partner on A");
    add(ring_record(PORT_LAN_B, dan, GroupMac, 16'd40, {NetId, !lan}), "dan40 from partner on B");
    // the ring copy first, then port 2
    add(ring_record(PORT_LAN_B, dan, GroupMac, 16'd41, {NetId, !lan}), "dan41 from partner on B");
    add(trailer_record(dan, GroupMac, 16'd41, lan ? LanIdB : LanIdA), "dan41 on port 2");
    add(trailer_record(dan, GroupMac, 16'd41, lan ? LanIdB : LanIdA), "dan41 on port 2 again");
    // the host refuses the port 2 copy, so the partner's first ring copy must reach it
    add(trailer_record(dan, GroupMac, 16'd42, lan ? LanIdB : LanIdA), "dan42 on port 2, host full",
        1'b0, 1'b1);
    add(ring_record(PORT_LAN_A, dan, GroupMac, 16'd42, {NetId, !lan}), "dan42 from partner on A");
    add(ring_record(PORT_LAN_B, dan, GroupMac, 16'd42, {NetId, !lan}), "dan42 from partner on B");
    // another network's frame is no own net
    add(ring_record(PORT_LAN_A, dan + 1, GroupMac, 16'd3, {3'd2, 1'b0}), "net 2 frame");
    // through unicasts: a ring node is held back from port 2, a PRP-side node
    // is not, and the mark survives a later ring frame of the node
    add(ring_record(PORT_LAN_A, dan + 2, dan + 1, 16'd4, {3'd2, 1'b0}), "to ring node on A");
    add(ring_record(PORT_LAN_B, dan + 2, dan + 1, 16'd4, {3'd2, 1'b1}), "to ring node on B");
    add(ring_record(PORT_LAN_A, dan + 2, dan, 16'd5, {3'd2, 1'b0}), "to prp node");
    add(ring_record(PORT_LAN_B, dan, GroupMac, 16'd43, {3'd2, 1'b1}), "prp node with net 2");
    add(ring_record(PORT_LAN_A, dan + 2, dan, 16'd6, {3'd2, 1'b0}), "to prp node again");
    add(ring_record(PORT_LAN_A, dan + 1, GroupMac, 16'd7, {NetId, !lan}), "ring node via partner");
    add(ring_record(PORT_LAN_A, dan + 2, dan + 1, 16'd8, {3'd2, 1'b0}), "to marked node");
    add(ring_record(PORT_LAN_A, dan + 2, dan + 4, 16'd10, {3'd2, 1'b0}), "to unknown node");
    add(ring_record(PORT_LAN_A, dan + 3, dan + 2, 16'd11, {NetId, !lan}), "own net to ring node");
    through_names = '{"to ring node on A", "to ring node on B", "own net to ring node"};
    port2_names = '{
        "to prp node",
        "to prp node again",
        "to marked node",
        "to written node",
        "to unknown node"
    };
    // port 2 frame without a trailer: a SAN of the PRP LAN
    add(base_record(PORT_INTERLINK, SanMacBase + 7, GroupMac, '0), "prp san frame");
    add(base_record(PORT_HOST, BoxMac, GroupMac, '0), "host frame");
    drive_records();
    drain();
    // A node written by software counts as PRP-side. The write is a node
    // loss, which moves the learn time of nodes first seen in its drop tick,
    // so it follows the frames above and the time then skips a tick.
    table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(dan + 5), resp);
    check(!resp.found, "coupling directed: written node present before its write");
    entry = '0;
    entry[MacW-1:0] = dan + 5;
    entry[96+:CoarseW] = time_bus.now[NodeAgeShift+:CoarseW];
    entry[112+:CoarseW] = time_bus.now[NodeAgeShift+:CoarseW];
    table_op(TABLE_NODE, TABLE_OP_WRITE, resp.index, entry, resp);
    nodes[dan+5] = 1'b1;
    repeat (30) @(posedge clk);  // past the write-back
    time_skip = 64'd1 << CoarseShift;
    repeat (2) @(posedge clk);
    add(ring_record(PORT_LAN_B, dan + 2, dan + 5, 16'd12, {3'd2, 1'b1}), "to written node");
    drive_records();
    drain();
    check(discard_seen.exists("dan42 on port 2, host full") && discard_seen.exists(
          "dan42 from partner on A") && discard_seen.exists("dan42 from partner on B"
          ) && !discard_seen["dan42 on port 2, host full"] &&
              !discard_seen["dan42 from partner on A"] && discard_seen["dan42 from partner on B"],
          "coupling directed: dan42 not delivered once by its first ring copy");
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(dan, 16'd42), resp);
    check(resp.found && resp.entry[DropMaskLsb+:3] == 3'b011, $sformatf(
          "coupling directed: dan42 entry mask %b, expected 011 (ring ports only)",
          resp.entry[DropMaskLsb+:3]
          ));
    foreach (through_names[k]) begin
      check(ring_node_seen.exists(through_names[k]) && ring_node_seen[through_names[k]], $sformatf(
            "coupling directed: %s not to a ring node", through_names[k]));
    end
    foreach (port2_names[k]) begin
      check(ring_node_seen.exists(port2_names[k]) && !ring_node_seen[port2_names[k]], $sformatf(
            "coupling directed: %s taken as to a ring node", port2_names[k]));
    end
    check(expect_count[MIB_THROUGH_UNICAST] - through_before == 1,
          "coupling directed: the model disagrees with the one through unicast written by hand");
    check_counts("coupling directed");
    never.push_back(DanMacBase + 9);
    check_tables(never);
  endtask

  // SUPERVISION UNDER ANOTHER SOURCE
  // RedBox R names X and Z in supervision frames from its own counter, which
  // lies half the space from X's data and jumps 1,499 a frame. Y numbers its
  // own supervision frames on the numbers of its data. In the coupling modes
  // the PRP RedBox P sends data on port 2 across a wrap, and supervision for V
  // on port 2 and through the partner. Every copy pair must resolve as one,
  // whatever its order, and no supervision number moves a node.
  task automatic run_sup_other_source();
    logic [MacW-1:0] node_x;
    logic [MacW-1:0] node_y;
    logic [MacW-1:0] node_z;
    logic [MacW-1:0] redbox;
    logic [MacW-1:0] prp_box;
    logic [MacW-1:0] prp_node;
    logic lan;
    logic [CoarseW-1:0] now_tick;
    logic [MacW-1:0] none[$];
    logic [MacW+SeqW-1:0] wrapped[$];
    logic [TableEntryW-1:0] entry;
    table_resp_t resp;
    string first_names[$];
    string later_names[$];
    string who;
    node_x = NodeMacBase + 16'h0A00;
    node_y = NodeMacBase + 16'h0C00;
    node_z = NodeMacBase + 16'h0D00;
    redbox = NodeMacBase + 16'h0B00;
    prp_box = DanMacBase + 16'h0100;
    prp_node = DanMacBase + 16'h0200;
    lan = this_lan_bit();
    who = mode.name();
    cfg.cfg.seq_window <= 16'd200;
    repeat (4) @(posedge clk);

    for (int i = 0; i < 48; i++) begin
      frame_rec_t data_a;
      frame_rec_t data_b;
      frame_rec_t sup_a;
      frame_rec_t sup_b;
      string data_name;
      string sup_name;
      data_a = ring_record(PORT_LAN_A, node_x, GroupMac, SeqW'(65500 + i), 4'b0000);
      data_b = ring_record(PORT_LAN_B, node_x, GroupMac, SeqW'(65500 + i), 4'b0001);
      sup_a = sup_record(PORT_LAN_A, redbox, SeqW'(30000 + 1499 * i), SupTlvHsr,
                         i % 2 ? node_z : node_x);
      sup_b = sup_a;
      sup_b.src = PORT_LAN_B;
      sup_b.parse.path_id = 4'b0001;
      data_name = $sformatf("%s x%0d", who, i);
      sup_name = $sformatf("%s r%0d", who, i);
      unique case (i % 4)
        0: begin
          add(data_a, {data_name, " on A"});
          add(sup_a, {sup_name, " on A"});
          add(data_b, {data_name, " on B"});
          add(sup_b, {sup_name, " on B"});
          first_names.push_back({data_name, " on A"});
          first_names.push_back({sup_name, " on A"});
          later_names.push_back({data_name, " on B"});
          later_names.push_back({sup_name, " on B"});
        end
        1: begin
          add(sup_b, {sup_name, " on B"});
          add(data_a, {data_name, " on A"});
          add(sup_a, {sup_name, " on A"});
          add(data_b, {data_name, " on B"});
          first_names.push_back({sup_name, " on B"});
          first_names.push_back({data_name, " on A"});
          later_names.push_back({sup_name, " on A"});
          later_names.push_back({data_name, " on B"});
        end
        2: begin
          add(data_b, {data_name, " on B"});
          add(sup_a, {sup_name, " on A"});
          add(sup_b, {sup_name, " on B"});
          add(data_a, {data_name, " on A"});
          first_names.push_back({data_name, " on B"});
          first_names.push_back({sup_name, " on A"});
          later_names.push_back({sup_name, " on B"});
          later_names.push_back({data_name, " on A"});
        end
        default: begin
          add(sup_a, {sup_name, " on A"});
          add(data_b, {data_name, " on B"});
          add(data_a, {data_name, " on A"});
          add(sup_b, {sup_name, " on B"});
          first_names.push_back({sup_name, " on A"});
          first_names.push_back({data_name, " on B"});
          later_names.push_back({data_name, " on A"});
          later_names.push_back({sup_name, " on B"});
        end
      endcase

      // Y's data, then its own supervision on the same number
      data_name = $sformatf("%s y%0d", who, i);
      add(ring_record(PORT_LAN_A, node_y, GroupMac, SeqW'(400 + i), 4'b0000), {data_name, " on A"});
      add(ring_record(PORT_LAN_B, node_y, GroupMac, SeqW'(400 + i), 4'b0001), {data_name, " on B"});
      first_names.push_back({data_name, " on A"});
      later_names.push_back({data_name, " on B"});
      if (i % 4 == 1) begin
        sup_name = $sformatf("%s ysup%0d", who, i);
        sup_b = sup_record(PORT_LAN_B, node_y, SeqW'(400 + i - 1), SupTlvHsr, node_y);
        sup_a = sup_b;
        sup_a.src = PORT_LAN_A;
        add(sup_b, {sup_name, " on B"});
        add(sup_a, {sup_name, " on A"});
        first_names.push_back({sup_name, " on B"});
        later_names.push_back({sup_name, " on A"});
      end

      // P's data on port 2 across its wrap, and its supervision for V
      if (coupling_mode()) begin
        data_name = $sformatf("%s p%0d on port 2", who, i);
        add(trailer_record(prp_box, GroupMac, SeqW'(65520 + i), lan ? LanIdB : LanIdA), data_name);
        first_names.push_back(data_name);
        if (i % 6 == 5) begin
          sup_a = trailer_record(prp_box, SupDst, SeqW'(20000 + i), lan ? LanIdB : LanIdA);
          sup_a.parse.ethertype = EtherTypeSupervision;
          sup_a.parse.supervision = 1'b1;
          sup_a.parse.sup_tlv_type = SupTlvPrpDuplicateDiscard;
          sup_a.parse.sup_mac = prp_node;
          sup_b = sup_record(PORT_LAN_A, prp_box, SeqW'(20000 + i), SupTlvPrpDuplicateDiscard,
                             prp_node);
          sup_b.parse.path_id = {NetId, !lan};
          sup_name = $sformatf("%s psup%0d", who, i);
          if (i % 12 == 5) begin
            add(sup_a, {sup_name, " on port 2"});
            add(sup_b, {sup_name, " from partner on A"});
            first_names.push_back({sup_name, " on port 2"});
            later_names.push_back({sup_name, " from partner on A"});
          end else begin
            add(sup_b, {sup_name, " from partner on A"});
            add(sup_a, {sup_name, " on port 2"});
            first_names.push_back({sup_name, " from partner on A"});
            later_names.push_back({sup_name, " on port 2"});
          end
          sup_b.src = PORT_LAN_B;
          add(sup_b, {sup_name, " from partner on B"});
          later_names.push_back({sup_name, " from partner on B"});
        end
      end
    end
    drive_records();
    drain();

    foreach (first_names[k]) begin
      check(discard_seen.exists(first_names[k]) && !discard_seen[first_names[k]], $sformatf(
            "supervision under another source: %s not delivered", first_names[k]));
    end
    foreach (later_names[k]) begin
      check(discard_seen.exists(later_names[k]) && discard_seen[later_names[k]], $sformatf(
            "supervision under another source: %s delivered a second time", later_names[k]));
    end

    // X and Y keep the numbers of their data, Z has no sequence state
    now_tick = time_bus.now[NodeAgeShift+:CoarseW];
    table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(node_x), resp);
    check(
        resp.found && resp.entry[MacW+:SeqW] == 16'd11 && resp.entry[MacW+SeqW+:WrapW] == 8'd1
          && resp.entry[95],
        $sformatf(
        "%s: node X highest %0d wrap %0d DAN %0d, expected 11, 1 and 1",
        who,
        resp.entry[MacW+:SeqW],
        resp.entry[MacW+SeqW+:WrapW],
        resp.entry[95]
        ));
    table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(node_y), resp);
    check(resp.found && resp.entry[MacW+:SeqW] == 16'd447 && resp.entry[MacW+SeqW+:WrapW] == 8'd0,
          $sformatf(
          "%s: node Y highest %0d wrap %0d, expected 447 and 0",
          who,
          resp.entry[MacW+:SeqW],
          resp.entry[MacW+SeqW+:WrapW]
          ));
    table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(node_z), resp);
    check(
        resp.found && resp.entry[MacW+:SeqW+WrapW] == '0 && resp.entry[95]
          && CoarseW'(now_tick - resp.entry[96+:CoarseW]) <= 1
          && CoarseW'(now_tick - resp.entry[112+:CoarseW]) <= 1,
        $sformatf(
        "%s: node Z highest %0d wrap %0d DAN %0d seen %0d and %0d at tick %0d",
        who,
        resp.entry[MacW+:SeqW],
        resp.entry[MacW+SeqW+:WrapW],
        resp.entry[95],
        resp.entry[96+:CoarseW],
        resp.entry[112+:CoarseW],
        now_tick
        ));
    if (coupling_mode()) begin
      table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(prp_box), resp);
      check(resp.found && resp.entry[MacW+:SeqW] == 16'd31 && resp.entry[MacW+SeqW+:WrapW] == 8'd1,
            $sformatf(
            "%s: node P highest %0d wrap %0d, expected 31 and 1",
            who,
            resp.entry[MacW+:SeqW],
            resp.entry[MacW+SeqW+:WrapW]
            ));
      table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(prp_node), resp);
      check(resp.found && resp.entry[95], $sformatf("%s: node V not marked a DAN", who));
    end
    check_counts({who, " supervision under another source"});

    // the entries past X's and P's wrap are searched with wrap count 1
    foreach (drop_mask[key]) begin
      if ((key[SeqW+:MacW] == node_x || key[SeqW+:MacW] == prp_box) && key[SeqW-1:0] < 16'd100)
        wrapped.push_back(key);
    end
    foreach (wrapped[k]) begin
      entry = drop_search_key(wrapped[k][SeqW+:MacW], wrapped[k][SeqW-1:0]);
      entry[MacW+SeqW+:WrapW] = 8'd1;
      table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, entry, resp);
      check(resp.found && int'(resp.entry[DropMaskLsb+:3]) == drop_mask[wrapped[k]], $sformatf(
            "%s: drop entry %h/%0d of wrap 1 missing or mask %b",
            who,
            wrapped[k][SeqW+:MacW],
            wrapped[k][SeqW-1:0],
            resp.entry[DropMaskLsb+:3]
            ));
      drop_mask.delete(wrapped[k]);
    end
    check(wrapped.size() == (coupling_mode() ? 44 : 12), $sformatf(
          "%s: %0d entries past a wrap", who, wrapped.size()));
    check_tables(none);
    cfg.cfg.seq_window <= 16'hFFFF;
  endtask

  // RANDOM RING TRAFFIC
  task automatic run_random(input int frames, input int nodes_count, input int sans,
                            input int reject_rate);
    logic [MacW-1:0] never[$];
    int seqs[];
    placed_t placed[$];
    seqs = new[nodes_count];
    foreach (seqs[n]) seqs[n] = 100 + 37 * n;
    for (int s = 0; s < sans; s++) begin
      add(base_record(PORT_INTERLINK, SanMacBase + s, GroupMac, '0), "san learned");
    end
    for (int i = 0; i < frames; i++) begin
      int node;
      int kind;
      logic [MacW-1:0] dst;
      frame_rec_t r;
      placed_t p;
      node = $urandom_range(0, nodes_count - 1);
      unique case ($urandom_range(
          0, 5
      ))
        0: dst = NodeMacBase + $urandom_range(0, nodes_count + 3);
        1: dst = SanMacBase + $urandom_range(0, sans);
        2: dst = BoxMac;
        3: dst = UnknownMacBase + $urandom_range(0, 3);
        default: dst = GroupMac;
      endcase
      r = ring_record(PORT_LAN_A, NodeMacBase + node, dst, SeqW'(seqs[node]), 4'b0000);
      kind = $urandom_range(0, 99);
      if (kind < 5) begin
        r.parse.ptp_event = 1'b1;
      end else if (kind < 8) begin
        r = sup_record(
            PORT_LAN_A,
            NodeMacBase + node,
            SeqW'(seqs[node]),
            ($urandom_range(
                0, 1
            ) == 0) ? SupTlvHsr : SupTlvRedBox,
            NodeMacBase + nodes_count + $urandom_range(
                0, 3)
        );
      end else if (kind < 11) begin
        r.parse.src_mac = BoxMac;
      end else if (kind < 14 && sans > 0) begin
        r.parse.src_mac = SanMacBase + $urandom_range(0, sans - 1);
      end else if (kind < 17 && coupling_mode()) begin
        r.parse.path_id = {NetId, this_lan_bit()};
      end else if (kind < 20 && coupling_mode()) begin
        r.parse.path_id = {NetId, !this_lan_bit()};
      end
      // copy A, copy B at a skew, sometimes lost, sometimes back again
      for (int copy = 0; copy < 2; copy++) begin
        if ($urandom_range(0, 99) >= 5) begin
          p.position = 10 * i + copy * $urandom_range(0, 40);
          p.item.rec = r;
          p.item.rec.src = copy == 0 ? PORT_LAN_A : PORT_LAN_B;
          p.item.rec.handle = cell_t'($urandom);
          p.item.reject = $urandom_range(0, 99) < reject_rate;
          p.item.refuse_host = $urandom_range(0, 99) < 10;
          p.item.name = $sformatf("frame %0d copy %0d", i, copy);
          placed.push_back(p);
          if ($urandom_range(0, 99) < 4) begin
            p.position  = p.position + $urandom_range(1, 200);
            p.item.name = $sformatf("frame %0d copy %0d again", i, copy);
            placed.push_back(p);
          end
        end
      end
      if (coupling_mode() && r.parse.src_mac == NodeMacBase + node && $urandom_range(
              0, 99
          ) < local_rate + local_rate / 2) begin
        p.position = 10 * i + $urandom_range(0, 40);
        p.item.rec = trailer_record(r.parse.src_mac, r.parse.dst_mac, r.parse.seq,
                                    this_lan_bit() ? LanIdB : LanIdA);
        p.item.reject = 1'b0;
        p.item.refuse_host = $urandom_range(0, 99) < 25;
        p.item.name = $sformatf("frame %0d on port 2", i);
        placed.push_back(p);
      end
      if ($urandom_range(0, 99) < local_rate) begin
        p.position = 10 * i + 3;
        p.item.rec = base_record($urandom_range(0, 1) ? PORT_LAN_A : PORT_LAN_B, UnknownMacBase + 9,
                                 GroupMac, '0);
        p.item.rec.parse.hsr_size_mismatch = $urandom_range(0, 1);
        p.item.reject = 1'b0;
        p.item.refuse_host = 1'b0;
        p.item.name = $sformatf("untagged %0d", i);
        placed.push_back(p);
      end
      if ($urandom_range(0, 99) < local_rate) begin
        p.position = 10 * i + 5;
        if ($urandom_range(0, 1) == 0) p.item.rec = base_record(PORT_HOST, BoxMac, GroupMac, '0);
        else if (sans > 0)
          p.item.rec = base_record(
              PORT_INTERLINK, SanMacBase + $urandom_range(0, sans - 1), GroupMac, '0
          );
        else p.item.rec = base_record(PORT_HOST, BoxMac, GroupMac, '0);
        p.item.reject = 1'b0;
        p.item.refuse_host = 1'b0;
        p.item.name = $sformatf("local %0d", i);
        placed.push_back(p);
      end
      seqs[node] = seqs[node] + 1;
    end
    placed.sort(x) with (x.position);
    foreach (placed[k]) items.push_back(placed[k].item);
    drive_records();
    drain();
    check_counts("random");
    never.push_back(BoxMac);
    for (int s = 0; s < sans; s++) never.push_back(SanMacBase + s);
    check_tables(never);
  endtask

  // FULL CANDIDATE SET AND THE RING HOLD COUNT
  // The 16 candidate ways of a key are filled through table writes with
  // chosen times, then a ring frame of that key inserts. The oldest way must
  // go, whatever its mask, and it is counted only when younger than RING_HOLD.
  task automatic run_full_set(input bit young_victim);
    table_resp_t resp;
    logic [TableEntryW-1:0] entry;
    logic [MacW-1:0] filler_mac;
    logic [MacW-1:0] key_mac;
    logic [TableIndexW-1:0] oldest_index;
    int now_tick;
    int oldest_age;
    int ages[16];
    logic [TableIndexW-1:0] way_index[16];
    key_mac = NodeMacBase + 16'h4000 + young_victim;
    filler_mac = NodeMacBase + 16'h5000 + 16'h100 * young_victim;
    now_tick = int'(time_bus.now[CoarseShift+:CoarseW]);
    // The oldest way is 30 ticks old, or 2 in the young case where the
    // others are new.
    for (int w = 0; w < 16; w++) ages[w] = young_victim ? 0 : 10 + w;
    oldest_age = young_victim ? 2 : 30;
    for (int w = 0; w < 16; w++) begin
      table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(key_mac, 16'd7), resp);
      check(!resp.found, "full set: key present before its frame");
      way_index[w] = resp.index;
      entry = drop_search_key(filler_mac + w, 16'd7);
      entry[DropMaskLsb+:3] = 3'(1 + (w % 3));
      // the fifth way written is the oldest, with both ring bits set
      if (w == 4) begin
        entry[DropMaskLsb+:3] = 3'b011;
        entry[DropTimeLsb+:CoarseW] = CoarseW'(now_tick - oldest_age);
        oldest_index = resp.index;
      end else begin
        entry[DropTimeLsb+:CoarseW] = CoarseW'(now_tick - ages[w]);
      end
      table_op(TABLE_DROP, TABLE_OP_WRITE, resp.index, entry, resp);
    end
    // every candidate way is live now, so a search misses with a live target
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(key_mac, 16'd7), resp);
    check(!resp.found && resp.entry[MacW-1:0] == filler_mac + 4 && resp.index == oldest_index,
          $sformatf(
          "full set: search target %h, expected the oldest way %h",
          resp.entry[MacW-1:0],
          filler_mac + 4
          ));
    add(ring_record(PORT_LAN_A, key_mac, GroupMac, 16'd7, 4'b0000), "full set insert");
    if (young_victim) expect_count[MIB_DROP_EVICTIONS]++;
    drive_records();
    drain();
    // The filler keys sit outside their own hash sets, so they are read by index.
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(key_mac, 16'd7), resp);
    check(resp.found && resp.entry[DropMaskLsb+:3] == 3'b001 && resp.index == oldest_index,
          "full set: new entry not in the oldest way");
    for (int w = 0; w < 16; w++) begin
      if (w == 4) continue;
      table_op(TABLE_DROP, TABLE_OP_READ, way_index[w], '0, resp);
      check(resp.found && resp.entry[MacW-1:0] == filler_mac + w, $sformatf(
            "full set: way %0d replaced though younger", w));
    end
    check_counts(young_victim ? "full set, young victim" : "full set, old victim");
  endtask

  // A later copy joins the entry and keeps the time of the first.
  task automatic run_join_time();
    table_resp_t resp;
    logic [CoarseW-1:0] first_time;
    logic [MacW-1:0] mac;
    mac = NodeMacBase + 16'h0600;
    add(ring_record(PORT_LAN_A, mac, GroupMac, 16'd9, 4'b0000), "join time, copy A");
    drive_records();
    drain();
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(mac, 16'd9), resp);
    first_time = resp.entry[DropTimeLsb+:CoarseW];
    check(resp.found && resp.entry[DropMaskLsb+:3] == 3'b001, "join time: entry of copy A");
    time_skip = 64'd3 << CoarseShift;
    repeat (4) @(posedge clk);
    add(ring_record(PORT_LAN_B, mac, GroupMac, 16'd9, 4'b0001), "join time, copy B");
    drive_records();
    drain();
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(mac, 16'd9), resp);
    check(resp.found && resp.entry[DropMaskLsb+:3] == 3'b011, "join time: copy B not joined");
    check(
        resp.entry[DropTimeLsb+:CoarseW] == first_time, $sformatf(
        "join time: entry time %0d, first copy at %0d", resp.entry[DropTimeLsb+:CoarseW], first_time
        ));
    check_counts("join time");
  endtask

  // UNCORRECTABLE DROP ENTRY
  // Two flipped bits in the entry of copy A: copy B invalidates it, is taken
  // as a miss and inserts a fresh entry with its own port.
  always @(posedge clk) begin
    if (inject.armed && inject.consumed[MEM_DROP_TABLE]) inject.armed <= 1'b0;
  end

  task automatic run_ecc();
    table_resp_t resp;
    logic [MacW-1:0] mac;
    mac = NodeMacBase + 16'h0900;
    inject.mem = MEM_DROP_TABLE;
    inject.bit_a = InjectBitW'(5);
    inject.bit_b = InjectBitW'(40);
    inject.double_bit = 1'b1;
    inject.armed = 1'b1;
    add(ring_record(PORT_LAN_A, mac, GroupMac, 16'd12, 4'b0000), "ecc, copy A");
    drive_records();
    drain();
    check(!inject.armed, "ecc: the injection was not taken by the insert of copy A");
    drop_mask.delete({mac, 16'd12});
    add(ring_record(PORT_LAN_B, mac, GroupMac, 16'd12, 4'b0001), "ecc, copy B");
    drive_records();
    drain();
    check(seen[Box+int'(MIB_DROP_UNCORRECTABLE)] == 1, $sformatf(
          "ecc: %0d uncorrectable drop entries counted, expected 1",
          seen[Box+int'(MIB_DROP_UNCORRECTABLE)]
          ));
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(mac, 16'd12), resp);
    check(resp.found && !resp.error && resp.entry[DropMaskLsb+:3] == 3'b010,
          "ecc: copy B did not insert a fresh entry");
    check_counts("ecc");
  endtask

  // MODE CHANGE UNDER HOST TRAFFIC
  task automatic run_mode_change();
    logic [MacW-1:0] node_x;
    table_resp_t resp;
    node_x = NodeMacBase + 16'h0700;
    add(ring_record(PORT_LAN_A, node_x, GroupMac, 16'd70, 4'b0000), "before change");
    drive_records();
    drain();
    // Host frames and single ring copies of new frames flow while the mode
    // changes. Each ring copy is a miss on either side of the clear.
    for (int i = 0; i < 200; i++) begin
      if (i % 3 == 1) begin
        add(ring_record(
            i % 2 ? PORT_LAN_A : PORT_LAN_B, NodeMacBase + 16'h0800 + i, GroupMac, SeqW'(i), 4'b0000
            ), $sformatf("ring %0d", i));
      end else begin
        add(base_record(PORT_HOST, BoxMac, GroupMac, '0), "host");
      end
    end
    fork
      drive_records();
      begin
        repeat (150) @(posedge clk);
        set_mode(MODE_HSR_PRP_A);
      end
    join
    drain();
    nodes.delete();
    drop_mask.delete();
    table_op(TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(node_x), resp);
    check(!resp.found, "mode change: node table not cleared");
    table_op(TABLE_DROP, TABLE_OP_SEARCH, '0, drop_search_key(node_x, 16'd70), resp);
    check(!resp.found, "mode change: drop table not cleared");
    foreach (proxy_next[mac]) begin
      table_op(TABLE_PROXY, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      check(resp.found, "mode change: proxy table cleared");
    end
    // the same frame is new again under the new mode
    add(ring_record(PORT_LAN_A, node_x, GroupMac, 16'd70, 4'b0000), "after change");
    add(ring_record(PORT_LAN_B, node_x, GroupMac, 16'd70, 4'b0001), "after change on B");
    drive_records();
    drain();
    check_counts("mode change");
  endtask

  // LINE RATE
  // Records arrive on a schedule: both ring ports and port 2 at the line rate
  // of 64-byte frames (one every 38.6 core cycles each) and the host at one
  // one-line frame every 8 cycles. The pipeline keeps up when no record
  // waits far behind its arrival.
  task automatic run_line_rate(input int cycles, input int max_lag);
    timed_t timed[$];
    timed_t t;
    int start;
    int lag;
    int worst_lag;
    int seqs[64];
    real port_period;
    port_period = 38.64;
    for (int n = 0; n < 64; n++) seqs[n] = 500 + n;
    for (real at = 0.0; at < real'(cycles); at += port_period) begin
      int node;
      logic [MacW-1:0] dst;
      node = $urandom_range(0, 63);
      dst = ($urandom_range(0, 3) == 0) ? NodeMacBase + $urandom_range(0, 63) : GroupMac;
      // copy A now, copy B a little later, as the two directions deliver it
      t.at = at;
      t.item.rec = ring_record(PORT_LAN_A, NodeMacBase + node, dst, SeqW'(seqs[node]), 4'b0000);
      t.item.reject = 1'b0;
      t.item.refuse_host = 1'b0;
      t.item.name = "line rate ring A";
      timed.push_back(t);
      t.at = at + real'($urandom_range(0, 30));
      t.item.rec.src = PORT_LAN_B;
      t.item.name = "line rate ring B";
      timed.push_back(t);
      seqs[node]++;
      t.at = at + 13.0;
      t.item.rec = base_record(PORT_INTERLINK, SanMacBase + $urandom_range(0, 7), GroupMac, '0);
      t.item.name = "line rate port 2";
      timed.push_back(t);
    end
    for (real at = 3.0; at < real'(cycles); at += 8.0) begin
      t.at = at;
      t.item.rec = base_record(PORT_HOST, BoxMac, GroupMac, '0);
      t.item.reject = 1'b0;
      t.item.refuse_host = 1'b0;
      t.item.name = "line rate host";
      timed.push_back(t);
    end
    timed.sort(x) with (x.at);
    start = cycle;
    worst_lag = 0;
    foreach (timed[k]) begin
      while (real'(cycle - start) < timed[k].at) @(posedge clk);
      rec.valid <= 1'b1;
      rec.rec   <= timed[k].item.rec;
      @(negedge clk);
      while (!rec.ready) @(negedge clk);
      @(posedge clk);
      sent.push_back(timed[k].item);
      if (first_taken < 0) first_taken = cycle;
      last_taken = cycle;
      taken++;
      lag = cycle - start - int'(timed[k].at);
      if (lag > worst_lag) worst_lag = lag;
      if (k + 1 >= timed.size() || timed[k+1].at > real'(cycle - start)) rec.valid <= 1'b0;
    end
    rec.valid <= 1'b0;
    drain();
    $display("line rate: %0d records offered in %0d cycles, latest take %0d cycles after arrival",
             timed.size(), cycles, worst_lag);
    check(worst_lag <= max_lag, $sformatf(
          "line rate: a record waited %0d cycles, more than %0d", worst_lag, max_lag));
    check_counts("line rate");
  endtask

  // SEQUENCE
  string scenario;
  int frames;
  int min_rate;
  int max_lag;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "directed";
    if (!$value$plusargs("frames=%d", frames)) frames = 3000;
    if (!$value$plusargs("gap=%d", record_gap)) record_gap = 1;
    if (!$value$plusargs("local=%d", local_rate)) local_rate = 10;
    if (!$value$plusargs("max_lag=%d", max_lag)) max_lag = 100;
    if (!$value$plusargs("commit_stall=%d", commit_stall)) commit_stall = 10;

    rst = 1'b1;
    rst_bus = 1'b1;
    cfg.cfg = '0;
    cfg.cfg.box_mac = BoxMac;
    cfg.cfg.prp_net_id = NetId;
    cfg.cfg.ring_hold = 16'd4;
    cfg.cfg.seq_window = 16'hFFFF;
    cfg.cfg.drop_forget = 16'd6104;
    cfg.cfg.node_forget = 16'd3576;
    cfg.cfg.proxy_forget = 16'd3576;
    cfg.cfg.scrub_enable = !$test$plusargs("no_scrub");
    mode = MODE_HSR_SAN;
    if ($test$plusargs("mode_a")) mode = MODE_HSR_PRP_A;
    if ($test$plusargs("mode_b")) mode = MODE_HSR_PRP_B;
    cfg.cfg.box_mode = mode;
    time_bus.now = 64'h0000_0100_0000_0000;
    time_bus.ref_cycle = '0;
    time_bus.ref_time = '0;
    rec.valid = 1'b0;
    rec.rec = '0;
    commit.ready = 1'b1;
    mgmt_table.req_valid = 1'b0;
    mgmt_table.req = '0;
    sup_table.req_valid = 1'b0;
    sup_table.req = '0;
    inject.armed = 1'b0;
    inject.mem = MEM_DROP_TABLE;
    inject.bit_a = '0;
    inject.bit_b = '0;
    inject.double_bit = 1'b0;
    for (int k = 0; k <= AdmitLatency; k++) answer_valid[k] = 1'b0;

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    rst_bus <= 1'b0;
    repeat (5) @(posedge clk);

    unique case (scenario)
      "directed": begin
        run_directed();
        // the same box now couples to PRP network 5 as LAN A, then LAN B
        set_mode(MODE_HSR_PRP_A);
        repeat (100) @(posedge clk);
        nodes.delete();
        drop_mask.delete();
        run_coupling();
        set_mode(MODE_HSR_PRP_B);
        repeat (100) @(posedge clk);
        nodes.delete();
        drop_mask.delete();
        run_coupling();
      end
      "random": run_random(frames, 24, 4, 3);
      "full_set": begin
        run_full_set(1'b0);
        run_full_set(1'b1);
        run_join_time();
      end
      "mode_change": run_mode_change();
      "ecc": run_ecc();
      "line_rate": run_line_rate(frames, max_lag);
      "sup_other_source": begin
        run_sup_other_source();
        set_mode(MODE_HSR_PRP_A);
        repeat (100) @(posedge clk);
        nodes.delete();
        drop_mask.delete();
        run_sup_other_source();
        set_mode(MODE_HSR_PRP_B);
        repeat (100) @(posedge clk);
        nodes.delete();
        drop_mask.delete();
        run_sup_other_source();
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    check(sent.size() == 0, "records never reached admission");
    check(expected_commits.size() == 0, "records never committed");
    check(commits > 0, "nothing committed");
    if ($value$plusargs("min_rate=%d", min_rate) && last_taken > first_taken) begin
      check(100 * (taken - 1) / (last_taken - first_taken) >= min_rate, $sformatf(
            "%0d records in %0d cycles", taken, last_taken - first_taken));
    end
    $display("commits %0d, %0d records in %0d cycles", commits, taken, last_taken - first_taken);
    if (errors == 0) $display("BNL_TEST_PASS");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
