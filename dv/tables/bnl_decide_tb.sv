// Frame records through the decision pipeline against a behavioural model of the tables.
module bnl_decide_tb;
  import bnl_pkg::*;
  import bnl_tables_pkg::TableBanks;
  import bnl_tables_pkg::TableWays;
  import bnl_tables_pkg::NodeSets;

  localparam int Watchdog = 3_000_000;
  localparam int Box = NumPorts * MibPerPort;
  localparam logic [MacW-1:0] BoxMac = 48'h02_00_00_00_00_01;
  localparam logic [MacW-1:0] NodeMacBase = 48'h02_10_00_00_00_00;
  localparam logic [MacW-1:0] SanMacBase = 48'h02_20_00_00_00_00;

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
  longint unsigned time_step = 64'h1_BD2F;  // 1.739 ns with 16 fraction bits

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_bus.now <= time_bus.now + time_step + time_skip;
    time_skip = 0;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // STIMULUS RECORDS
  typedef struct {
    frame_rec_t rec;
    int frame_id;  // shared by the two copies of one LAN frame, -1 otherwise
    bit reject;  // admission refuses this copy
  } item_t;

  item_t items[$];
  int errors;
  int wrong_percent;  // LAN copies sent with the other LAN's LanId

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic frame_rec_t make_record(input port_e src, input logic [MacW-1:0] mac,
                                             input logic [SeqW-1:0] seq);
    frame_rec_t r;
    r = '0;
    r.src = src;
    r.num_cells = 1;
    r.length = LenW'(60);
    r.cells[0] = cell_t'($urandom);
    r.handle = r.cells[0];
    r.ingress_time = ts_t'($urandom);
    r.parse.src_mac = mac;
    r.parse.dst_mac = 48'h01_0C_CD_01_00_01;
    r.parse.ethertype = 16'h88B8;
    r.parse.seq = seq;
    r.host_dest_mask = MaskLans;
    if (src == PORT_LAN_A || src == PORT_LAN_B) begin
      r.parse.trailer_valid = 1'b1;
      r.parse.lan_id = (src == PORT_LAN_A) ? LanIdA : LanIdB;
    end
    return r;
  endfunction

  typedef struct {
    int position;
    item_t item;
  } placed_t;

  // Copies of a stream of frames from several nodes on both LANs, with skew and loss.
  task automatic build_lan_stream(input int frames, input int nodes, input int start_seq,
                                  input int max_skew, input int loss_a, input int loss_b,
                                  input int other_rate, input int reject_rate);
    placed_t placed[$];
    int seqs[];
    int last_a;
    int last_b;
    int lag_a;
    int lag_b;
    static int next_id = 0;
    seqs = new[nodes];
    foreach (seqs[n]) seqs[n] = start_seq;
    last_a = 0;
    last_b = 0;
    lag_a  = 0;
    lag_b  = max_skew / 2;
    // Each LAN lags by a slow random walk, so either one can lead.
    for (int i = 0; i < frames; i++) begin
      int node;
      placed_t p;
      node  = $urandom_range(0, nodes - 1);
      lag_a = lag_a + $urandom_range(0, 2) - 1;
      lag_b = lag_b + $urandom_range(0, 2) - 1;
      if (lag_a < 0) lag_a = 0;
      if (lag_a > max_skew) lag_a = max_skew;
      if (lag_b < 0) lag_b = 0;
      if (lag_b > max_skew) lag_b = max_skew;
      if ($urandom_range(0, 99) >= loss_a) begin
        p.position = 4 * (i + lag_a);
        if (p.position <= last_a) p.position = last_a + 4;
        last_a = p.position;
        p.item.rec = make_record(PORT_LAN_A, NodeMacBase + node, SeqW'(seqs[node]));
        if (wrong_percent > 0 && $urandom_range(0, 99) < wrong_percent) begin
          p.item.rec.parse.lan_id = LanIdB;
          p.item.rec.parse.wrong_lan = 1'b1;
        end
        p.item.frame_id = next_id;
        p.item.reject = $urandom_range(0, 99) < reject_rate;
        placed.push_back(p);
      end
      if ($urandom_range(0, 99) >= loss_b) begin
        p.position = 4 * (i + lag_b) + 1;
        if (p.position <= last_b) p.position = last_b + 4;
        last_b = p.position;
        p.item.rec = make_record(PORT_LAN_B, NodeMacBase + node, SeqW'(seqs[node]));
        if (wrong_percent > 0 && $urandom_range(0, 99) < wrong_percent) begin
          p.item.rec.parse.lan_id = LanIdA;
          p.item.rec.parse.wrong_lan = 1'b1;
        end
        p.item.frame_id = next_id;
        p.item.reject = $urandom_range(0, 99) < reject_rate;
        placed.push_back(p);
      end
      if ($urandom_range(0, 99) < other_rate) begin
        int san;
        san = $urandom_range(0, 3);
        p.position = 4 * i + 2;
        if ($urandom_range(0, 3) == 0) p.item.rec = make_record(PORT_HOST, BoxMac, '0);
        else if ($urandom_range(0, 3) == 0)
          p.item.rec = make_record(PORT_HOST, SanMacBase + san, '0);
        else p.item.rec = make_record(PORT_INTERLINK, SanMacBase + san, '0);
        p.item.frame_id = -1;
        p.item.reject   = $urandom_range(0, 99) < reject_rate;
        placed.push_back(p);
      end
      seqs[node] = (seqs[node] + 1) % 65536;
      next_id++;
    end
    placed.sort(x) with (x.position);
    foreach (placed[k]) items.push_back(placed[k].item);
  endtask

  // DIRECTED SEQUENCES
  task automatic add_copy(input port_e lan, input int seq, input int frame_id);
    item_t item;
    item.rec = make_record(lan, NodeMacBase, SeqW'(seq));
    item.frame_id = frame_id;
    item.reject = 1'b0;
    items.push_back(item);
  endtask

  // A node restarts its sequence from 30,999 to 0 while both LANs deliver.
  task automatic build_restart();
    for (int i = 0; i < 1000; i++) begin
      add_copy(PORT_LAN_A, 30000 + i, 30000 + i);
      add_copy(PORT_LAN_B, 30000 + i, 30000 + i);
    end
    for (int i = 0; i < 1000; i++) begin
      add_copy(PORT_LAN_A, i, 100000 + i);
      if (i >= 3) add_copy(PORT_LAN_B, i - 3, 100000 + i - 3);
    end
  endtask

  // LAN A leads by 4,000 with a window of 8,192. One LAN B copy, 20,000, comes
  // late and out of window, then LAN A moves on to 30,001.
  task automatic build_late_copy();
    for (int i = 16000; i <= 30000; i++) begin
      add_copy(PORT_LAN_A, i, i);
      if (i - 4000 >= 16000 && i - 4000 != 20000) add_copy(PORT_LAN_B, i - 4000, i - 4000);
    end
    add_copy(PORT_LAN_B, 20000, 20000);
    add_copy(PORT_LAN_A, 30001, 30001);
    for (int i = 26001; i <= 30001; i++) add_copy(PORT_LAN_B, i, i);
  endtask

  // With a window of 1,000, a stray late copy opens a run 31,000 behind the
  // highest, then LAN A, back after an outage, delivers a frame 1,800 ahead.
  // Numbering that frame from the stray copy would put it a wrap behind its
  // LAN B copy.
  task automatic build_stray_copy();
    add_copy(PORT_LAN_A, 30000, 30000);
    add_copy(PORT_LAN_B, 30000, 30000);
    add_copy(PORT_LAN_B, 64536, 64536);
    add_copy(PORT_LAN_A, 31800, 31800);
    for (int i = 30001; i <= 31800; i++) add_copy(PORT_LAN_B, i, i);
  endtask

  // With a window of 100, LAN A lags LAN B by 150 and is out of window. LAN B
  // then loses 300 frames, so both LANs deliver out of window, interleaved.
  // Each LAN's run must still reach its count and move the highest, which a
  // run shared by both LANs never does because each LAN's frames reset it.
  task automatic build_both_out();
    for (int i = 0; i < 200; i++) begin
      add_copy(PORT_LAN_B, 1000 + i, 1000 + i);
      if (i >= 150) add_copy(PORT_LAN_A, 1000 + i - 150, 1000 + i - 150);
    end
    for (int i = 200; i < 3200; i++) begin
      add_copy(PORT_LAN_B, (1300 + i) % 65536, 1300 + i);
      add_copy(PORT_LAN_A, (1000 + i - 150) % 65536, 1000 + i - 150);
    end
  endtask

  // Both copies of each frame of one node, back to back. Every record waits on
  // the node entry written by the record before it, and nothing else changes
  // the waiting record's inputs while that write leaves the interlock window.
  task automatic build_interlock_window();
    for (int i = 0; i < 400; i++) begin
      add_copy(PORT_LAN_A, 5000 + i, 5000 + i);
      add_copy(PORT_LAN_B, 5000 + i, 5000 + i);
    end
  endtask

  // The heaviest record mix the ports allow. In one 64-byte frame period
  // (38.6 core cycles) one DAN sends both copies of a frame, the interlink
  // SAN one frame, and the host five one-line frames with the SAN's source
  // address, one per eight cycles.
  task automatic build_host_burst(input int count);
    for (int i = 0; i < count; i++) begin
      item_t item;
      add_copy(PORT_LAN_A, 7000 + i, 7000 + i);
      add_copy(PORT_LAN_B, 7000 + i, 7000 + i);
      item.frame_id = -1;
      item.reject = 1'b0;
      item.rec = make_record(PORT_INTERLINK, SanMacBase, '0);
      items.push_back(item);
      for (int h = 0; h < 5; h++) begin
        item.rec = make_record(PORT_HOST, SanMacBase, '0);
        items.push_back(item);
      end
    end
  endtask

  // After the node is learned at 0, the LANs lose alternate frames from half
  // the sequence space on, so with a window of 1 no resynchronization run ever
  // agrees. Admission refuses those frames, so the drop table stays empty. Copy
  // A of 65,534 is numbered from a run, then 65,535 comes in window and ends
  // both runs, and copy B of 65,534 must still match copy A's entry.
  task automatic build_both_lose();
    item_t item;
    add_copy(PORT_LAN_A, 0, 0);
    add_copy(PORT_LAN_B, 0, 0);
    for (int s = 32766; s <= 65535; s++) begin
      if (s == 65534) begin
        add_copy(PORT_LAN_A, s, s);
        continue;
      end
      item.rec = make_record(s % 2 == 1 ? PORT_LAN_A : PORT_LAN_B, NodeMacBase, SeqW'(s));
      item.frame_id = s;
      item.reject = 1'b1;
      items.push_back(item);
    end
    add_copy(PORT_LAN_B, 65534, 65534);
  endtask

  // The node restarts from 99 to 32,800, half the space from its highest.
  // LAN A loses the first hundred frames of the new sequence and leads LAN B by
  // 1,300, so its frames come behind the highest and LAN B's first frames
  // ahead of it. Both copies of each frame must still meet.
  task automatic build_straddle();
    for (int s = 0; s < 100; s++) begin
      add_copy(PORT_LAN_A, s, s);
      add_copy(PORT_LAN_B, s, s);
    end
    for (int s = 32900; s < 34100; s++) add_copy(PORT_LAN_A, s, s);
    for (int s = 32800; s < 36000; s++) begin
      add_copy(PORT_LAN_B, s, s);
      if (s + 1300 < 36000) add_copy(PORT_LAN_A, s + 1300, s + 1300);
    end
  endtask

  // Both LANs deliver 0 to 1,000, then the node goes quiet and restarts at
  // 33,763, just past half the space from its highest. LAN A loses the first
  // eight frames, and LAN B runs 100 frames behind LAN A. Run with a window of
  // 65,535, where a restart bound taken from the window would never fire.
  task automatic build_quiet_restart();
    for (int s = 0; s <= 1000; s++) begin
      add_copy(PORT_LAN_A, s, s);
      add_copy(PORT_LAN_B, s, s);
    end
    for (int s = 33771; s < 33863; s++) add_copy(PORT_LAN_A, s, 100000 + s);
    for (int s = 33763; s < 35000; s++) begin
      add_copy(PORT_LAN_B, s, 100000 + s);
      if (s + 100 < 35000) add_copy(PORT_LAN_A, s + 100, 100000 + s + 100);
    end
  endtask

  // SUPERVISION COPIES
  // RedBox R names its SANs X and Z in supervision frames from its own
  // counter, half the space from X's data and 1,499 apart, while X's data
  // crosses a wrap. DAN Y numbers its own supervision frames on the numbers of
  // its data. Every copy pair must resolve as one in any order. W sends
  // supervision without a trailer, which both LANs deliver. LAN B loses the
  // last frame of R, so its entry stays in the table.
  localparam logic [MacW-1:0] SupDst = 48'h01_15_4E_00_01_00;
  localparam logic [MacW-1:0] GroupBitMac = 48'h01_00_00_00_00_00;
  localparam int SupRounds = 48;
  localparam int SupIdBase = 500000;
  localparam logic [MacW-1:0] SupNodeX = NodeMacBase + 48'h0A00;
  localparam logic [MacW-1:0] SupNodeY = NodeMacBase + 48'h0C00;
  localparam logic [MacW-1:0] SupNodeZ = NodeMacBase + 48'h0D00;
  localparam logic [MacW-1:0] SupRedBox = NodeMacBase + 48'h0B00;
  localparam logic [MacW-1:0] SupNodeW = NodeMacBase + 48'h0E00;
  localparam logic [MacW-1:0] SupNodeV = NodeMacBase + 48'h0F00;
  localparam logic [SeqW-1:0] SupLoneSeq = 16'd777;

  int sup_pairs;  // copy pairs that must resolve as one

  function automatic item_t sup_item(input port_e lan, input logic [MacW-1:0] src_mac,
                                     input logic [SeqW-1:0] seq, input logic [MacW-1:0] named,
                                     input int frame_id);
    item_t item;
    item.rec = make_record(lan, src_mac, seq);
    item.rec.parse.dst_mac = SupDst;
    item.rec.parse.ethertype = EtherTypeSupervision;
    item.rec.parse.supervision = 1'b1;
    item.rec.parse.sup_tlv_type = SupTlvPrpDuplicateDiscard;
    item.rec.parse.sup_mac = named;
    item.frame_id = frame_id;
    item.reject = 1'b0;
    return item;
  endfunction

  function automatic item_t data_item(input port_e lan, input logic [MacW-1:0] src_mac,
                                      input logic [SeqW-1:0] seq, input int frame_id);
    item_t item;
    item.rec = make_record(lan, src_mac, seq);
    item.frame_id = frame_id;
    item.reject = 1'b0;
    return item;
  endfunction

  task automatic build_supervision();
    for (int i = 0; i < SupRounds; i++) begin
      item_t data_a;
      item_t data_b;
      item_t sup_a;
      item_t sup_b;
      data_a = data_item(PORT_LAN_A, SupNodeX, SeqW'(65500 + i), 100000 + i);
      data_b = data_item(PORT_LAN_B, SupNodeX, SeqW'(65500 + i), 100000 + i);
      sup_a = sup_item(PORT_LAN_A, SupRedBox, SeqW'(30000 + 1499 * i),
                       i % 2 ? SupNodeZ : SupNodeX, SupIdBase + i);
      sup_b = sup_a;
      sup_b.rec.src = PORT_LAN_B;
      sup_b.rec.parse.lan_id = LanIdB;
      unique case (i % 4)
        0: items = {items, data_a, sup_a, data_b, sup_b};
        1: items = {items, sup_b, data_a, sup_a, data_b};
        2: items = {items, data_b, sup_a, sup_b, data_a};
        default: items = {items, sup_a, data_b, data_a, sup_b};
      endcase
      sup_pairs += 2;

      // Y's data, then its own supervision on a number of its data
      items.push_back(data_item(PORT_LAN_A, SupNodeY, SeqW'(400 + i), 200000 + i));
      items.push_back(data_item(PORT_LAN_B, SupNodeY, SeqW'(400 + i), 200000 + i));
      sup_pairs++;
      if (i % 4 == 1) begin
        sup_b = sup_item(PORT_LAN_B, SupNodeY, SeqW'(400 + i - 1), SupNodeY, SupIdBase + 1000 + i);
        sup_a = sup_b;
        sup_a.rec.src = PORT_LAN_A;
        sup_a.rec.parse.lan_id = LanIdA;
        items = {items, sup_b, sup_a};
        sup_pairs++;
      end

      // without a trailer the two copies cannot be told apart, so both pass
      if (i % 8 == 3) begin
        sup_a = sup_item(PORT_LAN_A, SupNodeW, SeqW'(i), SupNodeV, SupIdBase + 2000 + 2 * i);
        sup_a.rec.parse.trailer_valid = 1'b0;
        sup_a.rec.parse.lan_id = '0;
        sup_b = sup_a;
        sup_b.rec.src = PORT_LAN_B;
        sup_b.frame_id = SupIdBase + 2000 + 2 * i + 1;
        items = {items, sup_a, sup_b};
      end
    end
    items.push_back(sup_item(PORT_LAN_A, SupRedBox, SupLoneSeq, SupNodeX, SupIdBase + 3000));
  endtask

  // RELEARN WITH LIVE DROP ENTRIES
  // The node reaches wrap 1 through three jumps of 20,000, each a run lost on
  // both LANs, and its entry is then removed while its drop entries are live.
  // With LAN B dead, the relearned numbers from 100 on are those of its own
  // entries from wrap 0, and each frame is still unique. With both LANs up
  // and LAN B 50 frames behind, copies B of 250 to 299 follow the relearn and
  // can only be delivered a second time, which must then be counted.
  localparam int RelearnLag = 50;

  task automatic build_relearn_before(input bit both_lans);
    int id;
    id = 0;
    for (int s = 0; s < 200; s++) begin
      add_copy(PORT_LAN_A, s, id + s);
      if (both_lans && s >= RelearnLag) add_copy(PORT_LAN_B, s - RelearnLag, id + s - RelearnLag);
    end
    if (both_lans) for (int s = 200 - RelearnLag; s < 200; s++) add_copy(PORT_LAN_B, s, id + s);
    id = 1000;
    for (int j = 1; j <= 3; j++) begin
      add_copy(PORT_LAN_A, 20000 * j, id + j);
      if (both_lans) add_copy(PORT_LAN_B, 20000 * j, id + j);
    end
    id = 2000;
    for (int s = 0; s < (both_lans ? 300 : 100); s++) begin
      add_copy(PORT_LAN_A, s, id + s);
      if (both_lans && s >= RelearnLag) add_copy(PORT_LAN_B, s - RelearnLag, id + s - RelearnLag);
    end
  endtask

  task automatic build_relearn_after(input bit both_lans);
    int id;
    id = 2000;
    if (!both_lans) begin
      for (int s = 100; s < 200; s++) add_copy(PORT_LAN_A, s, id + s);
      return;
    end
    for (int s = 300; s < 350; s++) begin
      add_copy(PORT_LAN_A, s, id + s);
      add_copy(PORT_LAN_B, s - RelearnLag, id + s - RelearnLag);
    end
    for (int s = 350 - RelearnLag; s < 350; s++) add_copy(PORT_LAN_B, s, id + s);
  endtask

  // Moves the time of day on by one drop-table tick and a little more.
  task automatic skip_drop_tick();
    @(negedge clk);
    time_skip = 64'h1_0000_0000;
    repeat (40) @(posedge clk);
  endtask

  // Removes a node entry through table access, as an eviction or an
  // uncorrectable error would, and leaves the drop table alone. The relearn
  // follows in a later tick, or in the same one, which the whole run after it
  // stays within.
  task automatic forget_node(input logic [MacW-1:0] mac, input bit same_tick);
    table_resp_t resp;
    table_resp_t again;
    table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
    check(resp.found && !resp.error, $sformatf("node %h not found", mac));
    table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, resp.index, '0, again);
    if (same_tick) begin
      blind_valid = 1'b1;
      blind_mac   = mac;
    end else begin
      skip_drop_tick();
    end
    nodes.delete(mac);
  endtask

  // REFERENCE MODEL
  typedef struct {
    bit seq_valid;
    int highest;
    int wrap;
    bit kept_valid[2];  // latest frame behind the highest, per receiving LAN
    int kept[2];
    int base;  // window base
    int cand[2];  // one resynchronization run per receiving LAN
    int agree[2];
  } node_t;

  node_t nodes[logic [MacW-1:0]];
  int wrong_a[logic [MacW-1:0]];  // wrong-LAN frames of each node entry
  int wrong_b[logic [MacW-1:0]];
  int expect_wrong[2];
  int drop_lan[logic [MacW+WrapW+SeqW-1:0]];
  // Entries of an earlier node entry, by source MAC and sequence number.
  // They never match, and the first insert of the same number replaces one.
  int stale_lan[logic [MacW+SeqW-1:0]];
  bit second_allowed[int];  // frames whose first copy's entry was replaced and counted
  // A node relearned in the drop-table tick of its removal hits nothing until
  // the tick ends, and its own entries of that tick count as earlier ones.
  bit blind_valid;
  logic [MacW-1:0] blind_mac;
  int expect_drop_evictions;
  int proxy_next[logic [MacW-1:0]];
  int box_next;
  int window;
  bit lenient;  // uncorrectable entries are relearned, so outcomes are not predicted
  int delivered[int];
  int expect_dup_a;
  int expect_dup_b;
  int expect_same;
  int expect_outside;

  function automatic int wrap_from(input int s, input int h, input int w);
    int d;
    d = (s - h + 65536) % 65536;
    if (d < 32768) return (s < h) ? (w + 1) % 256 : w;
    return (s > h) ? (w + 255) % 256 : w;
  endfunction

  function automatic bit near(input int s, input int h);
    int d;
    d = (s - h + 65536) % 65536;
    return d <= window || d >= 65536 - window;
  endfunction

  function automatic bit ahead(input int s, input int h);
    return (s - h + 65536) % 65536 < 32768;
  endfunction

  // Extended number of a LAN frame and the node update, as the specification states them.
  function automatic int node_step(input logic [MacW-1:0] mac, input int s, input int lan);
    node_t n;
    int wrap;
    if (!nodes.exists(mac) || !nodes[mac].seq_valid) begin
      foreach (drop_lan[key]) begin
        if (key[WrapW+SeqW+:MacW] == mac) begin
          stale_lan[{mac, key[SeqW-1:0]}] = drop_lan[key];
          drop_lan.delete(key);
        end
      end
      n.seq_valid = 1;
      n.highest = s;
      n.wrap = 0;
      n.kept_valid = '{0, 0};
      n.kept = '{0, 0};
      n.base = s;
      n.cand = '{0, 0};
      n.agree = '{0, 0};
      nodes[mac] = n;
      return s;
    end
    n = nodes[mac];

    // numbering from the highest
    wrap = wrap_from(s, n.highest, n.wrap);
    if (ahead(s, n.highest)) begin
      if (n.kept_valid[1-lan] && (n.kept[1-lan] - s + 65536) % 65536 + 16384 < 32768) begin
        n.wrap = wrap_from(n.kept[1-lan], n.highest, n.wrap);
        n.highest = n.kept[1-lan];
        wrap = wrap_from(s, n.highest, n.wrap);
      end else begin
        n.highest = s;
        n.wrap = wrap;
      end
      n.kept_valid = '{0, 0};
    end else begin
      n.kept_valid[lan] = 1;
      n.kept[lan] = s;
    end

    // window and resynchronization
    if (near(s, n.base)) begin
      n.agree = '{0, 0};
      if (ahead(s, n.base)) n.base = s;
    end else begin
      expect_outside++;
      if (n.agree[lan] > 0 && near(s, n.cand[lan])) begin
        n.agree[lan]++;
        if (ahead(s, n.cand[lan])) n.cand[lan] = s;
        if (n.agree[lan] == 4) begin
          n.base = n.cand[lan];
          n.agree = '{0, 0};
        end
      end else begin
        n.agree[lan] = 1;
        n.cand[lan] = s;
      end
    end
    nodes[mac] = n;
    return wrap * 65536 + s;
  endfunction

  typedef struct {
    cell_t handle;
    logic [SeqW-1:0] seq;
    port_mask_t owed;
    class_t tclass;
  } expected_commit_t;

  item_t sent[$];
  expected_commit_t expected_commits[$];
  port_mask_t pending_accept[$];
  class_t pending_class[$];

  // ADMISSION RESPONDER AND MODEL STEP
  port_mask_t answer_accept[AdmitLatency+1];
  port_mask_t answer_dest[AdmitLatency+1];
  class_t answer_class[AdmitLatency+1];
  logic answer_valid[AdmitLatency+1];

  always @(posedge clk) begin
    logic answer;
    port_mask_t dest;
    port_mask_t accept;
    class_t tclass;
    answer = 1'b0;
    dest   = '0;
    accept = '0;
    tclass = '0;
    if (!rst && admit.req_valid) begin
      item_t item;
      bit discard;
      logic [SeqW-1:0] seq;
      check(sent.size() > 0, "admission request without a record");
      item = sent.pop_front();
      check(admit.req.src == item.rec.src, "admission request source");
      check(admit.req.num_cells == item.rec.num_cells, "admission request size");
      discard = 1'b0;
      seq = item.rec.parse.seq;
      unique case (item.rec.src)
        PORT_LAN_A, PORT_LAN_B: dest = 4'b0100;
        PORT_INTERLINK: dest = MaskLans;
        default: dest = item.rec.host_dest_mask;
      endcase
      if (item.rec.src == PORT_LAN_A || item.rec.src == PORT_LAN_B) begin
        int ext;
        int lan;
        bit part;
        bit blind;
        logic [MacW+WrapW+SeqW-1:0] key;
        lan = (item.rec.src == PORT_LAN_B);
        if (!wrong_a.exists(item.rec.parse.src_mac)) begin
          wrong_a[item.rec.parse.src_mac] = 0;
          wrong_b[item.rec.parse.src_mac] = 0;
        end
        if (item.rec.parse.wrong_lan) begin
          expect_wrong[lan]++;
          if (lan == 0) wrong_a[item.rec.parse.src_mac]++;
          else wrong_b[item.rec.parse.src_mac]++;
        end
        // A supervision frame leaves the node it names without numbers and
        // takes the drop table under its source with the group bit, wrap 0.
        part = item.rec.parse.trailer_valid;
        if (item.rec.parse.supervision) begin
          logic [MacW-1:0] named;
          named = (item.rec.parse.sup_tlv_type == SupTlvPrpDuplicateDiscard
              || item.rec.parse.sup_tlv_type == SupTlvPrpDuplicateAccept)
              ? item.rec.parse.sup_mac : item.rec.parse.src_mac;
          if (!nodes.exists(named)) nodes[named] = '{default: 0};
          key = {item.rec.parse.src_mac | GroupBitMac, WrapW'(0), item.rec.parse.seq};
        end else begin
          ext = node_step(item.rec.parse.src_mac, item.rec.parse.seq, lan);
          key = {item.rec.parse.src_mac, WrapW'(ext >> 16), SeqW'(ext)};
        end
        blind = blind_valid && item.rec.parse.src_mac == blind_mac && !item.rec.parse.supervision;
        if (part && drop_lan.exists(key) && !blind) begin
          discard = 1'b1;
          if (drop_lan[key] != lan) begin
            drop_lan.delete(key);
            if (lan == 0) expect_dup_a++;
            else expect_dup_b++;
          end else begin
            expect_same++;
          end
          check(delivered.exists(item.frame_id) && delivered[item.frame_id] > 0, $sformatf(
                "frame %0d discarded but never delivered", item.frame_id));
        end
        if (lenient) discard = admit.req.discard;
        accept = (discard || item.reject) ? '0 : dest;
        if (!discard && accept != '0 && !part) begin
          if (!delivered.exists(item.frame_id)) delivered[item.frame_id] = 0;
          delivered[item.frame_id]++;
          check(delivered[item.frame_id] == 1, $sformatf(
                "untrailered frame %0d delivered %0d times", item.frame_id,
                delivered[item.frame_id]));
        end else if (!discard && accept != '0) begin
          if (!item.rec.parse.supervision
              && stale_lan.exists({item.rec.parse.src_mac, item.rec.parse.seq})) begin
            if (stale_lan[{item.rec.parse.src_mac, item.rec.parse.seq}] != lan) begin
              expect_drop_evictions++;
              second_allowed[item.frame_id] = 1;
            end
            stale_lan.delete({item.rec.parse.src_mac, item.rec.parse.seq});
          end
          if (blind) begin
            stale_lan[{item.rec.parse.src_mac, item.rec.parse.seq}] = lan;
          end else begin
            drop_lan[key] = lan;
          end
          if (!delivered.exists(item.frame_id)) delivered[item.frame_id] = 0;
          delivered[item.frame_id]++;
          check(lenient || delivered[item.frame_id] == 1
                || (delivered[item.frame_id] == 2 && second_allowed.exists(item.frame_id)), $sformatf(
                "frame %0d delivered %0d times", item.frame_id, delivered[item.frame_id]));
        end
      end else begin
        accept = item.reject ? '0 : dest;
        if (item.rec.src == PORT_HOST && item.rec.parse.src_mac == BoxMac) begin
          seq = SeqW'(box_next);
          box_next = (box_next + 1) % 65536;
        end else begin
          if (!proxy_next.exists(item.rec.parse.src_mac)) proxy_next[item.rec.parse.src_mac] = 0;
          seq = SeqW'(proxy_next[item.rec.parse.src_mac]);
          proxy_next[item.rec.parse.src_mac] = (proxy_next[item.rec.parse.src_mac] + 1) % 65536;
        end
      end
      check(admit.req.discard == discard, $sformatf(
            "discard %0d, expected %0d, source %0d seq %0d",
            admit.req.discard,
            discard,
            item.rec.src,
            item.rec.parse.seq
            ));
      tclass = class_t'($urandom);
      answer = 1'b1;
      expected_commits.push_back('{handle: item.rec.handle, seq: seq, owed: accept,
                                 tclass: tclass});
    end
    answer_valid[0]  <= answer;
    answer_dest[0]   <= dest;
    answer_accept[0] <= accept;
    answer_class[0]  <= tclass;
    for (int k = 1; k <= AdmitLatency; k++) begin
      answer_valid[k]  <= answer_valid[k-1];
      answer_dest[k]   <= answer_dest[k-1];
      answer_accept[k] <= answer_accept[k-1];
      answer_class[k]  <= answer_class[k-1];
    end
  end

  // The answer register chain puts the response AdmitLatency cycles after the request.
  assign admit.resp_valid = answer_valid[AdmitLatency-1];
  assign admit.resp = '{
          dest: answer_dest[AdmitLatency-1],
          accept: answer_accept[AdmitLatency-1],
          tclass: answer_class[AdmitLatency-1]
      };

  // COMMIT SINK
  int commit_stall;
  int commits;
  bit commit_held;  // the sink takes nothing, as the buffer manager in its reset

  always @(posedge clk) begin
    if (!rst && commit.valid && commit.ready) begin
      expected_commit_t e;
      check(expected_commits.size() > 0, "commit without an expected record");
      e = expected_commits.pop_front();
      check(commit.commit.handle == e.handle, "commit handle order");
      check(lenient || commit.commit.desc.seq == e.seq, $sformatf(
            "commit sequence %0d, expected %0d", commit.commit.desc.seq, e.seq));
      check(commit.commit.owed == e.owed, "commit owed mask");
      check(commit.commit.desc.tclass == e.tclass, "commit class");
      commits++;
    end
    commit.ready <= !commit_held && $urandom_range(0, 99) >= commit_stall;
  end

  // RECORD DRIVER
  int record_gap;
  int max_wait;  // cycles a record may be offered before it is taken, 0 for no limit
  int first_taken = -1;
  int last_taken;
  int taken;

  // Inputs change on rising edges and handshakes are sampled on falling ones,
  // so that the result does not depend on the order of processes at an edge.
  task automatic drive_records();
    while (items.size() > 0) begin
      item_t item;
      int gap;
      int offered;
      item = items.pop_front();
      rec.valid <= 1'b1;
      rec.rec   <= item.rec;
      @(negedge clk);
      offered = 0;
      while (!rec.ready) begin
        @(negedge clk);
        offered++;
        if (max_wait > 0 && offered > max_wait) begin
          check(1'b0, $sformatf("record held for %0d cycles", offered));
          $fatal(1, "%0d checks failed", errors);
        end
      end
      @(posedge clk);
      sent.push_back(item);
      if (first_taken < 0) first_taken = cycle;
      last_taken = cycle;
      taken++;
      // one assignment per edge keeps valid high between back-to-back records
      gap = $urandom_range(0, record_gap);
      if (gap > 0 || items.size() == 0) begin
        rec.valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
  endtask

  // CORE RESET IN MID-TRAFFIC
  // Records still in the pipeline are lost with the tables. Send counters and
  // proxy entries are kept, and a record and a proxy search are offered in the
  // first cycle after the reset.
  // With reset_queued the reset comes while a commit waits in the queue and
  // the sink is held off, so the reset's own cycle sees a commit offered.
  int reset_cycles;
  bit reset_queued;

  task automatic core_reset();
    logic [MacW-1:0] some_san;
    bit have_san;
    int waited;
    have_san = proxy_next.first(some_san);
    if (reset_queued) begin
      @(negedge clk);
      commit_held = 1'b1;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!commit.valid && waited < 200);
      check(commit.valid, "no commit waiting when the reset comes");
      @(posedge clk);
    end
    rst <= 1'b1;
    repeat (reset_cycles) @(posedge clk);
    sent.delete();
    expected_commits.delete();
    nodes.delete();
    wrong_a.delete();
    wrong_b.delete();
    drop_lan.delete();
    stale_lan.delete();
    second_allowed.delete();
    delivered.delete();
    foreach (seen[i]) seen[i] = 0;
    expect_dup_a = 0;
    expect_dup_b = 0;
    expect_same = 0;
    expect_outside = 0;
    expect_drop_evictions = 0;
    expect_wrong = '{0, 0};
    rst <= 1'b0;
    commit_held = 1'b0;
    if (have_san) begin
      table_resp_t resp;
      table_op(1'b1, TABLE_PROXY, TABLE_OP_SEARCH, '0, TableEntryW'(some_san), resp);
      check(resp.found && resp.entry[MacW+:SeqW] == SeqW'(proxy_next[some_san]),
            "proxy counter lost in a core reset");
    end
  endtask

  // TABLE ACCESS
  int table_gap = 0;  // idle cycles after each operation
  task automatic table_op(input bit from_sup, input table_e tbl, input table_op_e op,
                          input logic [TableIndexW-1:0] index, input logic [TableEntryW-1:0] entry,
                          output table_resp_t resp);
    table_req_t req;
    req = '{tbl: tbl, op: op, index: index, entry: entry};
    if (from_sup) begin
      sup_table.req_valid <= 1'b1;
      sup_table.req <= req;
      @(negedge clk);
      while (!sup_table.req_ready) @(negedge clk);
      @(posedge clk);
      sup_table.req_valid <= 1'b0;
      @(negedge clk);
      while (!sup_table.resp_valid) @(negedge clk);
      resp = sup_table.resp;
    end else begin
      mgmt_table.req_valid <= 1'b1;
      mgmt_table.req <= req;
      @(negedge clk);
      while (!mgmt_table.req_ready) @(negedge clk);
      @(posedge clk);
      mgmt_table.req_valid <= 1'b0;
      @(negedge clk);
      while (!mgmt_table.resp_valid) @(negedge clk);
      resp = mgmt_table.resp;
    end
    @(posedge clk);
    repeat (table_gap) @(posedge clk);
  endtask

  // Entries read back through both requesters against the model, then an
  // indexed write, read and invalidate.
  task automatic check_tables();
    table_resp_t resp;
    table_resp_t again;
    int proxy_found;
    foreach (nodes[mac]) begin
      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      check(resp.found && !resp.error, $sformatf("node %h not found", mac));
      check(resp.entry[MacW-1:0] == mac, "node search key");
      check(resp.entry[MacW+:SeqW] == SeqW'(nodes[mac].highest), $sformatf(
            "node %h highest %0d, expected %0d", mac, resp.entry[MacW+:SeqW], nodes[mac].highest));
      check(resp.entry[MacW+SeqW+:WrapW] == WrapW'(nodes[mac].wrap), "node wrap count");
      check(resp.entry[95], "node not marked a DAN");
      if (!lenient) begin
        check(resp.entry[79:72] == 8'(wrong_a[mac] > 255 ? 255 : wrong_a[mac]), $sformatf(
              "node %h wrong-LAN count A %0d, expected %0d", mac, resp.entry[79:72], wrong_a[mac]));
        check(resp.entry[87:80] == 8'(wrong_b[mac] > 255 ? 255 : wrong_b[mac]), $sformatf(
              "node %h wrong-LAN count B %0d, expected %0d", mac, resp.entry[87:80], wrong_b[mac]));
        check(resp.entry[94:88] == 7'd0, $sformatf(
              "node %h size-mismatch count %0d without a mismatch", mac, resp.entry[94:88]));
      end
      table_op(1'b0, TABLE_NODE, TABLE_OP_READ, resp.index, '0, again);
      check(again.found && again.entry == resp.entry, "node read by index");
    end
    foreach (proxy_next[mac]) begin
      table_op(1'b1, TABLE_PROXY, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      check(resp.found && resp.entry[MacW+:SeqW] == SeqW'(proxy_next[mac]), $sformatf(
            "proxy %h counter %0d, expected %0d", mac, resp.entry[MacW+:SeqW], proxy_next[mac]));
      // an indexed write sets the counter that the next interlink frame takes
      resp.entry[MacW+:SeqW] = 16'd1234;
      table_op(1'b0, TABLE_PROXY, TABLE_OP_WRITE, resp.index, resp.entry, again);
      proxy_next[mac] = 1234;
    end
    proxy_found = 0;
    for (int i = 0; i < ProxyEntries; i++) begin
      table_op(1'b1, TABLE_PROXY, TABLE_OP_READ, TableIndexW'(i), '0, resp);
      if (resp.found) proxy_found++;
    end
    check(proxy_found == proxy_next.num(), $sformatf(
          "proxy walk found %0d entries, expected %0d", proxy_found, proxy_next.num()));
    foreach (drop_lan[key]) begin
      logic [TableEntryW-1:0] entry;
      entry = '0;
      entry[MacW-1:0] = key[WrapW+SeqW+:MacW];
      entry[MacW+:SeqW] = key[SeqW-1:0];
      entry[MacW+SeqW+:WrapW] = key[SeqW+:WrapW];
      table_op(1'b0, TABLE_DROP, TABLE_OP_SEARCH, '0, entry, resp);
      check(resp.found && resp.entry[74:72] == 3'(1 << drop_lan[key]), "drop entry search");
      break;
    end
    // an invalidated node is learned afresh by its next frame
    foreach (nodes[mac]) begin
      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, resp.index, '0, again);
      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), again);
      check(!again.found, "invalidated node still found");
      skip_drop_tick();
      nodes.delete(mac);
      wrong_a.delete(mac);
      wrong_b.delete(mac);
      break;
    end
  endtask

  // X and Y keep the numbers of their data, Z and V have none, and both LANs
  // refreshed Z. The lone frame of R is found under its key and no other.
  task automatic check_supervision();
    table_resp_t resp;
    logic [TableEntryW-1:0] entry;
    coarse_t now_tick;
    logic [MacW-1:0] numbered[2] = '{SupNodeX, SupNodeY};
    now_tick = time_bus.now[NodeAgeShift+:CoarseW];
    check(now_tick > 2, "supervision: node time too close to zero to tell a refresh");
    check(nodes[SupNodeX].highest == 11 && nodes[SupNodeX].wrap == 1
          && nodes[SupNodeY].highest == 447 && nodes[SupNodeY].wrap == 0,
          "supervision: the model disagrees with the numbers of X and Y written by hand");
    check(expect_dup_a + expect_dup_b == sup_pairs && expect_same == 0 && expect_outside == 0,
          $sformatf("supervision: model counts %0d duplicates for %0d pairs, %0d repeats, %0d outside",
                    expect_dup_a + expect_dup_b, sup_pairs, expect_same, expect_outside));

    foreach (numbered[k]) begin
      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(numbered[k]), resp);
      check(resp.found && resp.entry[MacW+:SeqW] == SeqW'(nodes[numbered[k]].highest)
            && resp.entry[MacW+SeqW+:WrapW] == WrapW'(nodes[numbered[k]].wrap) && resp.entry[95],
            $sformatf("supervision: node %h highest %0d wrap %0d DAN %0d, expected %0d, %0d and 1",
                      numbered[k], resp.entry[MacW+:SeqW], resp.entry[MacW+SeqW+:WrapW],
                      resp.entry[95], nodes[numbered[k]].highest, nodes[numbered[k]].wrap));
    end

    table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(SupNodeZ), resp);
    check(resp.found && resp.entry[MacW+:SeqW+WrapW] == '0 && resp.entry[95]
          && coarse_t'(now_tick - resp.entry[96+:CoarseW]) <= 1
          && coarse_t'(now_tick - resp.entry[112+:CoarseW]) <= 1,
          $sformatf("supervision: node Z highest %0d wrap %0d DAN %0d seen %0d and %0d at %0d",
                    resp.entry[MacW+:SeqW], resp.entry[MacW+SeqW+:WrapW], resp.entry[95],
                    resp.entry[96+:CoarseW], resp.entry[112+:CoarseW], now_tick));
    table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(SupNodeV), resp);
    check(resp.found && resp.entry[MacW+:SeqW+WrapW] == '0 && resp.entry[95],
          "supervision: node V named without a trailer not a DAN");

    entry = '0;
    entry[MacW-1:0] = SupRedBox | GroupBitMac;
    entry[MacW+:SeqW] = SupLoneSeq;
    table_op(1'b0, TABLE_DROP, TABLE_OP_SEARCH, '0, entry, resp);
    check(resp.found && resp.entry[74:72] == 3'b001, $sformatf(
          "supervision: lone frame of R not found under its key with wrap 0, mask %b",
          resp.entry[74:72]));
    entry[MacW-1:0] = SupRedBox;
    table_op(1'b0, TABLE_DROP, TABLE_OP_SEARCH, '0, entry, resp);
    check(!resp.found, "supervision: lone frame of R found without the group bit");
  endtask

  // SINGLE FLIPS REPAIRED AFTER A SEARCH
  // With background scrubbing off, an entry with one flip is written into
  // the bank 0 candidate set of a key held in bank 1. A search for the key
  // reads that set as well, so the flip is counted then, and the entry must
  // have been written back before the next search.
  function automatic logic [TableIndexW-1:0] node_index(input int set, input int bank,
                                                        input int way);
    return TableIndexW'((set * TableBanks + bank) * TableWays + way);
  endfunction

  // Places an entry in the candidate set of its key in one bank, found by
  // writing it into a free way of each set in turn until a search hits it.
  task automatic place_in_bank(input logic [TableEntryW-1:0] entry, input int bank,
                               output int set, output int way);
    table_resp_t resp;
    set = -1;
    for (int s = 0; s < NodeSets && set < 0; s++) begin
      way = -1;
      for (int w = 0; w < TableWays && way < 0; w++) begin
        table_op(1'b0, TABLE_NODE, TABLE_OP_READ, node_index(s, bank, w), '0, resp);
        if (!resp.found) way = w;
      end
      if (way < 0) continue;
      table_op(1'b0, TABLE_NODE, TABLE_OP_WRITE, node_index(s, bank, way), entry, resp);
      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(entry[MacW-1:0]), resp);
      if (resp.found && resp.index == node_index(s, bank, way)) set = s;
      else table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, node_index(s, bank, way), '0, resp);
    end
    check(set >= 0, $sformatf("key %h found in no set of bank %0d", entry[MacW-1:0], bank));
  endtask

  task automatic check_repair();
    table_resp_t resp;
    table_resp_t again;
    logic [TableEntryW-1:0] template;
    logic [TableEntryW-1:0] held;
    logic [TableEntryW-1:0] stray;
    logic [MacW-1:0] mac;
    int set_low;
    int way_low;
    int set_high;
    int way_high;
    int counted;
    int trials;
    // Operations are spaced so that each one's write-back is done before the
    // next request, because a write right after a search also lands on the
    // searched entry (tables_decide_write_after_search).
    table_gap = 32;
    cfg.cfg.scrub_enable = 1'b0;
    manual_inject = 1'b1;
    injecting = 1'b0;
    repeat (20) @(posedge clk);
    check(nodes.first(mac), "no node learned");
    table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
    check(resp.found && !resp.error, $sformatf("node %h not found", mac));
    template = resp.entry;
    trials = 0;
    for (int t = 0; t < 4; t++) begin
      held = template;
      held[MacW-1:0] = NodeMacBase + 48'h0010_0000 + 48'(t);
      place_in_bank(held, 0, set_low, way_low);
      table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, node_index(set_low, 0, way_low), '0, resp);
      place_in_bank(held, 1, set_high, way_high);

      stray = template;
      stray[MacW-1:0] = held[MacW-1:0] ^ 48'h0000_0100_0000;
      inject.mem <= MEM_NODE_TABLE;
      inject.bit_a <= InjectBitW'(3 + 5 * t);
      inject.bit_b <= '0;
      inject.double_bit <= 1'b0;
      inject.armed <= 1'b1;
      @(posedge clk);
      table_op(1'b0, TABLE_NODE, TABLE_OP_WRITE, node_index(set_low, 0, way_low), stray, resp);
      repeat (4) @(posedge clk);
      check(!inject.armed, "flip not taken by the node entry write");
      counted = seen[Box+MIB_NODE_CORRECTED];

      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(held[MacW-1:0]), again);
      check(again.found && !again.error && again.index == node_index(set_high, 1, way_high),
            $sformatf("search beside a flipped entry: found %0d error %0d index %h, held at %h",
                      again.found, again.error, again.index, node_index(set_high, 1, way_high)));
      check(seen[Box+MIB_NODE_CORRECTED] == counted + 1, $sformatf(
            "search counted %0d corrections for one flip", seen[Box+MIB_NODE_CORRECTED] - counted));
      repeat (64) @(posedge clk);
      table_op(1'b1, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(held[MacW-1:0]), again);
      check(seen[Box+MIB_NODE_CORRECTED] == counted + 1,
            "flip counted again on the next search, the entry was not written back");
      table_op(1'b0, TABLE_NODE, TABLE_OP_READ, node_index(set_low, 0, way_low), '0, again);
      check(again.found && !again.error && again.entry == stray, "repaired entry reads back");
      check(seen[Box+MIB_NODE_CORRECTED] == counted + 1, "repaired entry counted on its read");

      table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, node_index(set_low, 0, way_low), '0, resp);
      table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, node_index(set_high, 1, way_high), '0,
               resp);
      trials++;
    end
    check(trials > 0, "no entries repaired");

    // a scrub pass finds nothing left to correct
    counted = seen[Box+MIB_NODE_CORRECTED];
    cfg.cfg.scrub_enable = !$test$plusargs("no_scrub");
    repeat (2 * DropEntries) @(posedge clk);
    check(seen[Box+MIB_NODE_CORRECTED] == counted, $sformatf(
          "scrub pass corrected %0d node entries after the repairs",
          seen[Box+MIB_NODE_CORRECTED] - counted));
    check(seen[Box+MIB_NODE_UNCORRECTABLE] == 0, "node entries counted uncorrectable");
    manual_inject = 1'b0;
    table_gap = 0;
    $display("%0d node entries repaired after a search", trials);
  endtask

  // A WRITE RIGHT AFTER A SEARCH
  // Supervision writes a new entry into a free way as soon as a management
  // search has been answered. The searched node must keep its entry.
  task automatic check_write_after_search();
    table_resp_t resp;
    table_resp_t again;
    table_resp_t probe;
    logic [TableEntryW-1:0] fresh;
    logic [TableIndexW-1:0] free_index;
    int trials;
    trials = 0;
    foreach (nodes[mac]) begin
      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      check(resp.found && !resp.error, $sformatf("node %h not found", mac));
      free_index = '1;
      for (int i = 0; i < NodeEntries && free_index == '1; i++) begin
        table_op(1'b0, TABLE_NODE, TABLE_OP_READ, TableIndexW'(NodeEntries - 1 - i), '0, probe);
        if (!probe.found) free_index = TableIndexW'(NodeEntries - 1 - i);
      end
      fresh = resp.entry;
      fresh[MacW-1:0] = NodeMacBase + 48'h0020_0000 + 48'(trials);
      repeat (64) @(posedge clk);

      table_op(1'b0, TABLE_NODE, TABLE_OP_SEARCH, '0, TableEntryW'(mac), resp);
      table_op(1'b1, TABLE_NODE, TABLE_OP_WRITE, free_index, fresh, again);
      repeat (64) @(posedge clk);
      table_op(1'b0, TABLE_NODE, TABLE_OP_READ, resp.index, '0, again);
      check(again.found && again.entry == resp.entry, $sformatf(
            "node %h entry at %h changed by a write to %h: key %h", mac, resp.index, free_index,
            again.entry[MacW-1:0]));
      table_op(1'b0, TABLE_NODE, TABLE_OP_READ, free_index, '0, again);
      check(again.found && again.entry == fresh, $sformatf("written entry at %h reads %h",
            free_index, again.entry[MacW-1:0]));
      table_op(1'b0, TABLE_NODE, TABLE_OP_INVALIDATE, free_index, '0, again);
      repeat (64) @(posedge clk);
      trials++;
    end
    check(trials > 0, "no node to search");
  endtask

  // TURN-TAKING OF THE TABLE REQUESTERS
  // Management and supervision each offer a new read as soon as the last
  // one is answered. While both are busy neither may be served twice in a row.
  int grant_order[$];

  always @(negedge clk) begin
    if (!rst && mgmt_table.req_valid && mgmt_table.req_ready) grant_order.push_back(0);
    if (!rst && sup_table.req_valid && sup_table.req_ready) grant_order.push_back(1);
  end

  task automatic check_turns(input int count);
    int served[2];
    grant_order.delete();
    fork
      for (int i = 0; i < count; i++) begin
        table_resp_t resp;
        table_op(1'b0, TABLE_NODE, TABLE_OP_READ, TableIndexW'(i), '0, resp);
      end
      for (int i = 0; i < count; i++) begin
        table_resp_t resp;
        table_op(1'b1, TABLE_PROXY, TABLE_OP_READ, TableIndexW'(i), '0, resp);
      end
    join
    served = '{0, 0};
    foreach (grant_order[i]) begin
      served[grant_order[i]]++;
      if (i > 0 && served[0] < count && served[1] < count) begin
        check(grant_order[i] != grant_order[i-1], $sformatf(
              "requester %0d served twice in a row at grant %0d", grant_order[i], i));
      end
    end
    check(served[0] == count && served[1] == count, $sformatf(
          "grants %0d and %0d, expected %0d each", served[0], served[1], count));
  endtask

  // ERROR INJECTION
  // One armed flip at a time into a random table, re-armed after a pause.
  int inject_gap;
  bit inject_double;
  int injected;
  int inject_wait;

  always @(posedge clk) begin
    if (rst || (inject_gap == 0 && !manual_inject)) begin
      inject.armed <= 1'b0;
      inject_wait  <= 0;
    end else if (inject.armed) begin
      if (inject.consumed[inject.mem]) begin
        inject.armed <= 1'b0;
        injected++;
        inject_wait <= inject_gap;
      end
    end else if (inject_wait > 0) begin
      inject_wait <= inject_wait - 1;
    end else if (injecting) begin
      mem_e target;
      unique case ($urandom_range(
          0, 2
      ))
        0: target = MEM_NODE_TABLE;
        1: target = MEM_DROP_TABLE;
        default: target = MEM_PROXY_TABLE;
      endcase
      inject.armed <= 1'b1;
      inject.mem <= target;
      inject.bit_a <= InjectBitW'($urandom_range(0, 43));  // inside the shortest code word
      inject.bit_b <= InjectBitW'($urandom_range(44, 88));
      inject.double_bit <= inject_double;
    end
  end

  bit injecting;
  bit manual_inject;  // a directed test arms the flips itself

  // EVENT COUNTS
  int seen[MibCount];
  int seen_irq[NumIrqs];

  always @(posedge clk) begin
    if (!rst) begin
      for (int i = 0; i < MibCount; i++) if (events.inc[i]) seen[i]++;
      for (int i = 0; i < NumIrqs; i++) if (events.irq[i]) seen_irq[i]++;
    end
  end

  // MAIN
  initial begin
    int frames;
    int node_count;
    int start_seq;
    int skew;
    int loss_a;
    int loss_b;
    int other_rate;
    int reject_rate;
    string scenario;
    bit table_access;
    bit reset_mid;
    int min_rate;
    int start_tick;
    int tick_cycles;
    errors = 0;
    cycle = 0;
    commits = 0;
    box_next = 0;
    expect_dup_a = 0;
    expect_dup_b = 0;
    expect_same = 0;
    expect_outside = 0;
    expect_drop_evictions = 0;
    time_skip = 0;
    foreach (seen[i]) seen[i] = 0;
    foreach (seen_irq[i]) seen_irq[i] = 0;
    if (!$value$plusargs("frames=%d", frames)) frames = 3000;
    if (!$value$plusargs("nodes=%d", node_count)) node_count = 4;
    if (!$value$plusargs("start_seq=%d", start_seq)) start_seq = 100;
    if (!$value$plusargs("skew=%d", skew)) skew = 20;
    if (!$value$plusargs("loss_a=%d", loss_a)) loss_a = 2;
    if (!$value$plusargs("loss_b=%d", loss_b)) loss_b = 2;
    if (!$value$plusargs("other=%d", other_rate)) other_rate = 20;
    if (!$value$plusargs("reject=%d", reject_rate)) reject_rate = 3;
    if (!$value$plusargs("window=%d", window)) window = 8192;
    if (!$value$plusargs("commit_stall=%d", commit_stall)) commit_stall = 10;
    if (!$value$plusargs("gap=%d", record_gap)) record_gap = 1;
    if (!$value$plusargs("max_wait=%d", max_wait)) max_wait = 0;
    table_access = $test$plusargs("table_access");
    reset_mid = $test$plusargs("reset_mid");
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    reset_queued = $test$plusargs("reset_queued");
    commit_held = 1'b0;
    if (!$value$plusargs("inject=%d", inject_gap)) inject_gap = 0;
    if (!$value$plusargs("wrong_lan=%d", wrong_percent)) wrong_percent = 0;
    expect_wrong = '{0, 0};
    inject_double = $test$plusargs("inject_double");
    lenient = inject_double;
    injected = 0;
    injecting = 1'b1;
    manual_inject = 1'b0;

    rst = 1'b1;
    rst_bus = 1'b1;
    cfg.cfg = '0;
    cfg.cfg.box_mac = BoxMac;
    cfg.cfg.seq_window = SeqW'(window);
    cfg.cfg.drop_forget = 16'd6104;
    cfg.cfg.node_forget = 16'd3576;
    cfg.cfg.proxy_forget = 16'd3576;
    cfg.cfg.scrub_enable = !$test$plusargs("no_scrub");
    time_bus.now = 64'h0000_0100_0000_0000;
    // Drop-table ticks can be made to pass every few cycles, from a chosen
    // start, so that learn times age past their hold and across 2^15 ticks.
    if ($value$plusargs("start_tick=%d", start_tick)) time_bus.now[CoarseShift+:CoarseW] = start_tick;
    if ($value$plusargs("tick_cycles=%d", tick_cycles)) time_step = (64'd1 << CoarseShift) / tick_cycles;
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

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stream";
    unique case (scenario)
      "restart": build_restart();
      "late_copy": build_late_copy();
      "stray_copy": build_stray_copy();
      "both_out": build_both_out();
      "interlock_window": build_interlock_window();
      "host_burst": build_host_burst(frames);
      "both_lose": build_both_lose();
      "straddle": build_straddle();
      "quiet_restart": build_quiet_restart();
      "relearn_lan_b_dead": build_relearn_before(1'b0);
      "supervision": build_supervision();
      "relearn_late_copy", "relearn_same_tick": build_relearn_before(1'b1);
      default:
      build_lan_stream(frames, node_count, start_seq, skew, loss_a, loss_b, other_rate,
                       reject_rate);
    endcase
    drive_records();
    if (scenario == "relearn_lan_b_dead" || scenario == "relearn_late_copy"
        || scenario == "relearn_same_tick") begin
      coarse_t tick;
      repeat (200) @(posedge clk);
      tick = time_bus.now[CoarseShift+:CoarseW];
      forget_node(NodeMacBase, scenario == "relearn_same_tick");
      build_relearn_after(scenario != "relearn_lan_b_dead");
      drive_records();
      repeat (50) @(posedge clk);
      if (scenario == "relearn_same_tick") begin
        check(time_bus.now[CoarseShift+:CoarseW] == tick, "relearn run left the tick of the removal");
      end
    end
    if (reset_mid) begin
      core_reset();
      build_lan_stream(frames, node_count, (start_seq + frames) % 65536, skew, loss_a, loss_b,
                       other_rate, reject_rate);
      drive_records();
    end
    repeat (200) @(posedge clk);
    if (scenario == "supervision") check_supervision();
    if ($test$plusargs("repair")) check_repair();
    if ($test$plusargs("turns")) check_turns(40);
    if ($test$plusargs("write_after_search")) check_write_after_search();
    if (table_access) begin
      check_tables();
      build_lan_stream(200, node_count, (start_seq + frames) % 65536, skew, loss_a, loss_b,
                       other_rate, 0);
      drive_records();
      repeat (200) @(posedge clk);
    end

    // a scrub pass corrects what traffic did not rewrite
    injecting = 1'b0;
    repeat (2 * DropEntries) @(posedge clk);
    if (inject_gap > 0) begin
      int corrected;
      int uncorrectable;
      corrected = seen[Box+MIB_NODE_CORRECTED] + seen[Box+MIB_DROP_CORRECTED]
          + seen[Box+MIB_PROXY_CORRECTED];
      uncorrectable = seen[Box+MIB_NODE_UNCORRECTABLE] + seen[Box+MIB_DROP_UNCORRECTABLE]
          + seen[Box+MIB_PROXY_UNCORRECTABLE];
      check(injected > 0, "no injection was consumed");
      // tables correcting in one cycle share one interrupt pulse
      check(
          seen_irq[IRQ_CORRECTED] <= corrected && (corrected == 0) == (seen_irq[IRQ_CORRECTED] == 0),
          "corrected interrupts");
      check(
          seen_irq[IRQ_TABLE_UNCORRECTABLE] <= uncorrectable
            && (uncorrectable == 0) == (seen_irq[IRQ_TABLE_UNCORRECTABLE] == 0),
          "uncorrectable interrupts");
      if (inject_double) begin
        check(uncorrectable > 0 && uncorrectable <= injected, $sformatf(
              "%0d uncorrectable for %0d injections", uncorrectable, injected));
        check(corrected == 0, "double flips counted as corrected");
      end else begin
        check(corrected > 0 && corrected <= injected, $sformatf(
              "%0d corrected for %0d injections", corrected, injected));
        check(uncorrectable == 0, "single flips counted as uncorrectable");
      end
      $display("injected %0d corrected %0d uncorrectable %0d", injected, corrected, uncorrectable);
    end

    check(sent.size() == 0, "records never reached admission");
    check(expected_commits.size() == 0, "records never committed");
    if (!lenient) begin
      check(seen[Box+MIB_DUP_DISCARD_A] == expect_dup_a, $sformatf(
            "LAN A duplicates %0d, expected %0d", seen[Box+MIB_DUP_DISCARD_A], expect_dup_a));
      check(seen[Box+MIB_DUP_DISCARD_B] == expect_dup_b, $sformatf(
            "LAN B duplicates %0d, expected %0d", seen[Box+MIB_DUP_DISCARD_B], expect_dup_b));
      check(seen[Box+MIB_SAME_LAN_REPEAT] == expect_same, "same-LAN repeats");
      check(seen[Box+MIB_WRONG_LAN_A] == expect_wrong[0] && seen[Box+MIB_WRONG_LAN_B] == expect_wrong[1],
            $sformatf("wrong-LAN frames %0d and %0d, expected %0d and %0d",
                      seen[Box+MIB_WRONG_LAN_A], seen[Box+MIB_WRONG_LAN_B], expect_wrong[0],
                      expect_wrong[1]));
      check(seen[Box+MIB_SIZE_MISMATCH] == 0, "size mismatches counted");
      if (wrong_percent > 0) begin
        $display("wrong-LAN frames A %0d B %0d", expect_wrong[0], expect_wrong[1]);
        check(expect_wrong[0] > 0 && expect_wrong[1] > 0, "no wrong-LAN frames were sent");
      end
      check(seen[Box+MIB_OUT_OF_WINDOW] == expect_outside, $sformatf(
            "out of window %0d, expected %0d", seen[Box+MIB_OUT_OF_WINDOW], expect_outside));
      check(seen[Box+MIB_DROP_EVICTIONS] == expect_drop_evictions, $sformatf(
            "drop-table evictions %0d, expected %0d", seen[Box+MIB_DROP_EVICTIONS],
            expect_drop_evictions));
    end
    check(commits > 0, "nothing committed");
    // records taken per 100 cycles while the driver offered them back to back
    if ($value$plusargs("min_rate=%d", min_rate) && last_taken > first_taken) begin
      check(100 * (taken - 1) / (last_taken - first_taken) >= min_rate, $sformatf(
            "%0d records in %0d cycles", taken, last_taken - first_taken));
    end
    $display("commits %0d duplicates A %0d B %0d out of window %0d, %0d records in %0d cycles",
             commits, expect_dup_a, expect_dup_b, expect_outside, taken, last_taken - first_taken);
    if (errors == 0) $display("BNL_TEST_PASS");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
