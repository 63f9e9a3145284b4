// Ingress contention tests of the top-level testbench.
// Register reads return whole words, of which a test checks some fields.
/* verilator lint_off UNUSEDSIGNAL */

// SHARED STEPS
localparam int IngressSkew = 10;  // frames by which LAN B trails LAN A
localparam int IngressDans = 4;
localparam int IngressSans = 32;
localparam int IngressFirstNode = 200;
localparam int IngressLanLongest = 1528;  // a 1,522-byte VLAN frame with its trailer
localparam int IngressInterlinkLongest = 1522;
localparam realtime CopiesOpen = 600.0;  // ns within which either LAN copy may be delivered

// Sixteen times the default addend, so that the 65.536 us tick of the time base, and with
// it a supervision round at SUP_INTERVAL 0, comes every 4.1 us.
localparam logic [31:0] FastTimeAddend = 32'h1BD3_7A70;

bit ingress_feeding = 0;  // a static flag, so that forked feeders see the test clear it
mac_t ingress_host_sources[$];
logic [3:0] ingress_host_masks[$];
int ingress_host_low = 14;
int ingress_host_high = 1518;
bit ingress_host_shared = 0;  // host frames share their source with the interlink's SAN
longint ingress_host_given = 0;
xgmii_item ingress_items[2][$];  // LAN A and LAN B copies of each pair, in the order given

// Class 0 thresholds of both LANs, and supervision rounds at every tick of the fast time base.
task automatic ingress_configure(int lan_threshold, bit supervision);
  for (int port = 0; port < 2; port++) begin
    reg_write(RegThresholdBase + 16'(port * 32), 32'(lan_threshold));
  end
  if (supervision) begin
    reg_write(RegTimeAddend, FastTimeAddend);
    reg_write(RegSupInterval, 32'd0);
  end
  commit();
  port_cycles(20);
endtask

task automatic ingress_supervision_off();
  step("supervision off");
  reg_write(RegSupControl, 32'h0);
  commit();
endtask

// Counters that must stay at zero in a run without errors, resets or evictions.
function automatic void ingress_quiet_counters();
  mib_box_e box_ids[6];
  box_ids = '{
      MIB_HOST_IN_DROPPED,
      MIB_HOST_OUT_ABORTED,
      MIB_SUP_RX,
      MIB_NODE_EVICTIONS,
      MIB_PROXY_EVICTIONS,
      MIB_AUDIT_RECLAIMED
  };
  for (int port = 0; port < 4; port++) model.count(model.port_mib(port, MIB_NO_BUFFER), 0);
  foreach (box_ids[i]) model.count(model.box_mib(box_ids[i]), 0);
  required_evictions_zero = 1;
endfunction

// Wire length, FCS included, of frame i of a port stream: mostly random over the whole
// range, and every seventh the longest frame with one or two VLAN tags.
function automatic int ingress_length(int index, int longest, output int tags);
  if (index % 7 == 3) begin
    tags = 1 + index % 2;
    return longest;
  end
  tags = $urandom_range(2, 0);
  return random_length(64, longest);
endfunction

function automatic mac_t ingress_dst(int index);
  return index % 8 == 5 ? Broadcast : DstUnicast;
endfunction

// One DAN frame on both LANs, its copies kept for the test.
function automatic void ingress_pair(int node, int wire_len, int tags, mac_t dst);
  void'(push_pair(node, wire_len, tags, 1, 1, 0, dst));
  ingress_items[0].push_back(lan_a_in.pending[$]);
  ingress_items[1].push_back(lan_b_in.pending[$]);
endfunction

function automatic void ingress_interlink(int node, int wire_len, int tags, mac_t dst);
  byte_q_t stored;
  stored = new_frame(san_mac(node), wire_len - FcsBytes, tags, 3'd0, dst);
  order_given(PortInterlink, stored);
  push_port(2, new_item(with_fcs(stored)));
endfunction

// Mixed DAN frames of the full LAN range on both LANs.
function automatic void ingress_pairs(int count);
  for (int i = 0; i < count; i++) begin
    int tags;
    int wire_len;
    wire_len = ingress_length(i, IngressLanLongest, tags);
    ingress_pair(IngressFirstNode + i % IngressDans, wire_len, tags, ingress_dst(i));
  end
endfunction

// Keeps four interlink frames of the full range waiting while the feed runs, so the
// interlink receives back to back.
task automatic ingress_interlink_feed();
  int count;
  count = 0;
  while (ingress_feeding) begin
    while (interlink_in.pending.size() < 4) begin
      int tags;
      int wire_len;
      wire_len = ingress_length(count, IngressInterlinkLongest, tags);
      ingress_interlink(IngressFirstNode + count % IngressSans, wire_len, tags,
                        ingress_dst(count));
      count++;
    end
    @(posedge interlink_clk);
  end
endtask

// Keeps four host frames waiting on s_axis while the feed runs, each from one of the
// listed sources and to one of the listed destination masks.
task automatic ingress_host_feed();
  while (ingress_feeding) begin
    while (host_in.pending.size() < 4) begin
      byte_q_t stored;
      int length;
      int pick;
      length = random_length(ingress_host_low, ingress_host_high);
      pick = $urandom_range(ingress_host_sources.size() - 1, 0);

      // A frame too short for the payload tag is told apart by its destination.
      stored = new_frame(ingress_host_sources[pick], length,
                         length >= 64 ? $urandom_range(2, 0) : 0, 3'd0,
                         length < 18 ? DstUnicast + 48'(ingress_host_given + 256) : DstUnicast);
      order_given(PortHost, stored);
      if (ingress_host_shared) from_host[model.key(pad60(stored))] = 1;
      push_host(stored, ingress_host_masks[$urandom_range(ingress_host_masks.size() - 1, 0)]);
      ingress_host_given++;
    end
    @(posedge clk_core);
  end
endtask

// Egress logs of every port, for the order check.
function automatic void ingress_logs(bit keep);
  if (keep) begin
    lan_a_out.log.delete();
    lan_b_out.log.delete();
    interlink_out.log.delete();
    host_out.log.delete();
  end
  lan_a_out.keep_log = keep;
  lan_b_out.keep_log = keep;
  interlink_out.keep_log = keep;
  host_out.keep_log = keep;
  order_checks = keep;
endfunction

// EGRESS ORDER
// Frames from one source port that go to one destination port in one class must leave in
// the order they arrived. Each interlink and host frame has its place in the arrival order of
// its port. A LAN frame is placed by the copy that the box delivers: the only copy its MAC
// kept, or the earlier of two whose last words are 600 ns or more apart. Frames whose copies
// ended closer are not placed, because either copy may then be delivered.
realtime order_position[logic [63:0]];
int order_source[logic [63:0]];
longint order_count[4] = '{0, 0, 0, 0};

function automatic void order_given(int port, byte_q_t stored);
  logic [63:0] digest_value;
  digest_value = model.key(pad60(stored));
  order_source[digest_value] = port;
  order_position[digest_value] = realtime'(order_count[port]);
  order_count[port]++;
endfunction

function automatic bit order_place(logic [63:0] digest_value, output int source,
                                   output realtime position);
  bit kept[2];
  source = -1;
  position = 0.0;
  if (order_source.exists(digest_value)) begin
    source = order_source[digest_value];
    position = order_position[digest_value];
    return 1;
  end
  for (int lan = 0; lan < 2; lan++) kept[lan] = kept_copy_end[lan].exists(digest_value);
  if (kept[0] && kept[1]) begin
    realtime apart;
    apart = kept_copy_end[1][digest_value] - kept_copy_end[0][digest_value];
    if (apart < CopiesOpen && apart > -CopiesOpen) return 0;
    source = apart > 0.0 ? 0 : 1;
  end else if (kept[0]) begin
    source = 0;
  end else if (kept[1]) begin
    source = 1;
  end else begin
    return 0;
  end
  position = kept_copy_end[source][digest_value];
  return 1;
endfunction

// Digests of the good frames that a port sent while its log was kept, in order. The LANs'
// frames are taken without their trailers.
function automatic void egress_digests(int port, output logic [63:0] digests[$]);
  xgmii_item items[$];
  digests.delete();
  if (port == PortHost) begin
    foreach (host_out.log[i]) begin
      if (!host_out.log[i].last_user[2]) digests.push_back(model.key(host_out.log[i].data));
    end
    return;
  end
  items = port == 0 ? lan_a_out.log : port == 1 ? lan_b_out.log : interlink_out.log;
  foreach (items[i]) begin
    byte_q_t stored;
    if (!good_on_wire(items[i])) continue;
    stored = strip_fcs(items[i].data);
    if (port < 2) begin
      if (!trailer_valid(stored)) continue;
      stored = drop_tail(stored, Trailer);
    end
    digests.push_back(model.key(stored));
  end
endfunction

function automatic void check_egress_order(string what);
  string names[4];
  int checked;
  int unplaced;
  names = '{"LAN A", "LAN B", "interlink", "host"};
  checked = 0;
  unplaced = 0;
  for (int port = 0; port < 4; port++) begin
    logic [63:0] digests[$];
    realtime last[4];
    bit have[4];
    have = '{0, 0, 0, 0};
    egress_digests(port, digests);
    foreach (digests[i]) begin
      int source;
      realtime position;
      if (!order_place(digests[i], source, position)) begin
        unplaced++;
        continue;
      end
      if (have[source] && position <= last[source]) begin
        tb_fail($sformatf("%s: %s sent a frame from %s out of order: %s", what, names[port],
                          names[source], model.description[digests[i]]));
      end
      last[source] = position;
      have[source] = 1;
      checked++;
    end
  end
  $display("BNL_INFO %s: order of %0d frames checked at the egress ports, %0d not placed", what,
           checked, unplaced);
  if (checked == 0) tb_fail($sformatf("%s: no frame placed for the order check", what));
endfunction

// NUMBERS OF ONE SOURCE
// Each frame of a source takes the next number of its counter as it enters the decision
// pipeline, whether or not a LAN sends it, and so does each supervision frame built for the
// source. Between two of its frames seen on a LAN, the numbers must step by the frames given
// between them plus the supervision numbers in the gap, so a frame lost before the pipeline
// or numbered twice breaks the step.
function automatic void check_numbers_exact(mac_t source);
  int last_index;
  logic [15:0] last_seq;
  int seen;
  last_index = -1;
  last_seq = 16'd0;
  seen = 0;
  if (!model.source_order.exists(source)) begin
    tb_fail($sformatf("source %h gave no frame for the LANs", source));
    return;
  end
  for (int i = 0; i < model.source_order[source].size(); i++) begin
    logic [63:0] digest_value;
    logic [15:0] seq;
    digest_value = model.source_order[source][i];
    if (model.lan_seq[0].exists(digest_value)) seq = model.lan_seq[0][digest_value];
    else if (model.lan_seq[1].exists(digest_value)) seq = model.lan_seq[1][digest_value];
    else continue;
    seen++;
    if (last_index >= 0) begin
      int gap;
      int supervision;
      gap = int'(16'(seq - last_seq));
      supervision = 0;
      if (gap > i - last_index && model.sup_seq.exists(source)) begin
        for (int offset = 1; offset < gap; offset++) begin
          if (model.sup_seq[source].exists(16'(last_seq + 16'(offset)))) supervision++;
        end
      end
      if (gap != i - last_index + supervision) begin
        tb_fail($sformatf(
                "source %h numbered %0d after %0d, %0d frames and %0d supervision numbers between",
                source,
                seq,
                last_seq,
                i - last_index - 1,
                supervision
                ));
      end
    end
    last_index = i;
    last_seq = seq;
  end
  $display("BNL_INFO source %h: %0d of %0d frames seen on a LAN, numbers checked", source, seen,
           model.source_order[source].size());
  if (seen < 2) tb_fail($sformatf("source %h: too few frames seen to check its numbers", source));
endfunction

// EGRESS ACCOUNTING
// A port sends every frame the model expects of it, or counts it as refused, flushed or cut.
// A frame cut by a link drop can be counted as stomped and as flushed, so each drop allows
// one count more. The offset adds frames the model does not expect, such as supervision
// frames built and not sent on a LAN, or takes away those missing before a core reset
// cleared the counters.
task automatic account_port(int port, longint offset, int drops, string what);
  string names[4];
  longint missing;
  longint unsigned refused;
  longint unsigned flushed;
  longint unsigned stomped;
  longint counted;
  names = '{"LAN A", "LAN B", "interlink", "host"};
  missing = longint'(port_missing(port)) + offset;
  read_admit_drops(port, refused);
  read_port_mib(port, MIB_FLUSHED, flushed);
  read_port_mib(port, MIB_TX_STOMPED, stomped);
  counted = longint'(refused + flushed + stomped);
  $display("BNL_INFO %s %s: %0d frames not sent, %0d refused, %0d flushed, %0d stomped", what,
           names[port], missing, refused, flushed, stomped);
  if (counted < missing || counted > missing + longint'(drops) || stomped > longint'(drops)) begin
    tb_fail($sformatf("%s: %s did not send %0d frames and counted %0d", what, names[port], missing,
                      counted));
  end
endtask

// Supervision frames built, each to be sent on both LANs unless refused there.
task automatic supervision_built(output longint unsigned built);
  read_box(MIB_SUP_TX, built);
  $display("BNL_INFO %0d supervision frames built, %0d and %0d sent on LAN A and LAN B", built,
           model.supervision_out[0], model.supervision_out[1]);
  if (built == 0) tb_fail("no supervision frame was built");
  for (int port = 0; port < 2; port++) begin
    if (longint'(model.supervision_out[port]) > longint'(built)) begin
      tb_fail($sformatf("LAN %0d sent %0d supervision frames of %0d built", port,
                        model.supervision_out[port], built));
    end
  end
endtask

// EVERY SOURCE AT ONCE
// LAN A, LAN B and the interlink receive back to back at line rate, 64 to 1,528 bytes with
// the largest VLAN frames among them, while the host stream sends frames of 14 to 1,518
// bytes without pause. SUP_INTERVAL 0 starts a supervision round at every tick, the
// shortest interval of the register, and with the fast time base a tick comes every
// 4.1 us, sooner than a round of the box and its 34 proxied SANs ends under this load, so
// the rounds follow each other in the host channel. LAN B trails LAN A by ten frames, so
// every LAN A copy is delivered and every LAN B copy discarded. The LANs are oversubscribed
// by the interlink and host frames, so a frame missing there must be an admission refusal,
// and their class 0 is held to 256 cells to leave the buffer room.
task automatic test_ingress_all_sources();
  int frames;
  longint start_cycle;
  longint window;
  longint unsigned built;

  frames = 400;
  void'($value$plusargs("frames=%d", frames));

  step("supervision at every tick of the fast time base, LAN class 0 at 256 cells");
  ingress_configure(256, 1);
  ingress_quiet_counters();
  for (int port = 0; port < 4; port++) begin
    model.count(model.port_mib(port, MIB_FLUSHED), 0);
    model.count(model.port_mib(port, MIB_TX_STOMPED), 0);
  end
  model.lossy[0] = 1;
  model.lossy[1] = 1;
  model.lossy[3] = 1;
  model.seq_gaps_ok = 1;
  ingress_logs(1);

  step("three ports at line rate with the host and supervision sources");
  lan_b_in.paused = 1;
  ingress_pairs(frames);
  ingress_host_sources = '{BoxMac, san_mac(IngressFirstNode + 40),
                           san_mac(IngressFirstNode + 41)};
  ingress_host_masks = '{4'b0000, 4'b0001, 4'b0010};
  host_in.gap_percent = 0;
  ingress_feeding = 1;
  fork
    ingress_interlink_feed();
    ingress_host_feed();
  join_none
  start_cycle = core_cycles;
  wait_sent(0, IngressSkew);
  lan_b_in.paused = 0;
  while (!(lan_a_in.idle() && lan_b_in.idle())) @(posedge lan_a_clk);
  window = core_cycles - start_cycle;
  ingress_feeding = 0;
  ingress_supervision_off();
  drain();
  ingress_logs(0);

  step("order, numbers and counts");
  check_egress_order("all sources");
  for (int san = 0; san < IngressSans; san++) check_numbers_exact(san_mac(IngressFirstNode + san));
  foreach (ingress_host_sources[i]) check_numbers_exact(ingress_host_sources[i]);
  supervision_built(built);
  for (int port = 0; port < 2; port++) begin
    if (longint'(model.supervision_out[port]) != longint'(built)) begin
      tb_fail($sformatf("LAN %0d sent %0d of %0d supervision frames", port,
                        model.supervision_out[port], built));
    end
    account_port(port, 0, 0, "all sources");
  end
  account_port(PortHost, 0, 0, "all sources");
  $display("BNL_MEASURE ingress_all_sources_host_frames_per_100_core_cycles=%0.2f",
           100.0 * real'(ingress_host_given) / real'(window));
  $display("BNL_MEASURE ingress_all_sources_supervision_frames_per_100_us=%0.1f",
           real'(built) * 100_000.0 / (real'(window) * core_period));
endtask

// LINK DROPS WHILE EVERY SOURCE SENDS
// The traffic of top_ingress_all_sources runs while the link of LAN A drops in mid-frame,
// stays down, and comes back in mid-stream, and then the same happens on LAN B. The cut
// frame must be dropped at ingress as truncated and reach no port, and frames that start
// while the receiver still signals the fault must be dropped as disabled. After each return
// the next frames of the restored LAN lose their copy on the other LAN, so only the restored
// port brings them in and the interlink must still get them. Frames for the failing LAN must
// be sent, cut, flushed or refused, each counted.
int ingress_single[$];  // pair indices of frames that only one LAN carries

// The next frames to leave a LAN lose their copy on the other LAN. Pairs are taken from
// beyond the head of both LANs' queues, so neither copy has started yet.
function automatic void ingress_single_copies(int port, int count);
  int head[2];
  int first;
  for (int lan = 0; lan < 2; lan++) begin
    xgmii_item next;
    head[lan] = ingress_items[lan].size();
    next = null;
    if (lan == 0 && lan_a_in.pending.size() > 0) next = lan_a_in.pending[0];
    if (lan == 1 && lan_b_in.pending.size() > 0) next = lan_b_in.pending[0];
    for (int i = 0; i < ingress_items[lan].size(); i++) begin
      if (ingress_items[lan][i] == next) begin
        head[lan] = i;
        break;
      end
    end
  end
  first = (head[0] > head[1] ? head[0] : head[1]) + 2;
  for (int i = first; i < first + count && i < ingress_items[port].size(); i++) begin
    ingress_items[1-port][i].lost = 1;
    ingress_single.push_back(i);
  end
endfunction

task automatic ingress_link_drop(int port, int down, int single);
  string name;
  longint drop_offered;
  name = port == 0 ? "LAN A" : "LAN B";
  clear_irqs();
  step({name, " drops in mid-frame"});
  lan_drop_link(port);
  drop_offered = lan_offered(port);
  wait_unusable(port);
  expect_irq(IRQ_LINK_CHANGE, 1, {name, " link drop"});
  while (lan_offered(port) < drop_offered + longint'(down)) @(posedge interlink_clk);
  if (remote_faults_sent(port) == 0) tb_fail({"no remote fault sent back on ", name});
  step({name, " returns in mid-stream"});
  lan_restore_link(port);
  wait_usable(4'hF);
  ingress_single_copies(port, single);
endtask

task automatic test_ingress_link_drops();
  int frames_before;
  int frames_down;
  int frames_between;
  int frames_after;
  int single;
  int baseline;
  longint unsigned built;

  frames_before = 120;
  frames_down = 150;
  frames_between = 120;
  frames_after = 150;
  single = 20;
  void'($value$plusargs("before=%d", frames_before));
  void'($value$plusargs("down=%d", frames_down));
  void'($value$plusargs("between=%d", frames_between));
  void'($value$plusargs("after=%d", frames_after));

  step("supervision at every tick of the fast time base, LAN class 0 at 256 cells");
  ingress_configure(256, 1);
  ingress_quiet_counters();
  read_cells(baseline);
  for (int port = 0; port < 2; port++) begin
    model.lossy[port] = 1;
    model.bad_frames_ok[port] = 1;
  end
  model.lossy[3] = 1;
  model.seq_gaps_ok = 1;
  ingress_logs(1);

  step("three ports at line rate with the host and supervision sources");
  lan_b_in.paused = 1;
  ingress_pairs(frames_before + 2 * frames_down + frames_between + frames_after);
  ingress_host_sources = '{BoxMac, san_mac(IngressFirstNode + 40),
                           san_mac(IngressFirstNode + 41)};
  ingress_host_masks = '{4'b0000, 4'b0001, 4'b0010};
  host_in.gap_percent = 0;
  ingress_feeding = 1;
  fork
    ingress_interlink_feed();
    ingress_host_feed();
  join_none
  wait_sent(0, IngressSkew);
  lan_b_in.paused = 0;

  wait_sent(0, longint'(frames_before));
  ingress_link_drop(0, frames_down, single);
  wait_sent(1, lan_b_in.frames_sent + longint'(frames_between));
  ingress_link_drop(1, frames_down, single);
  while (!(lan_a_in.idle() && lan_b_in.idle())) @(posedge lan_a_clk);
  ingress_feeding = 0;
  ingress_supervision_off();
  drain();
  ingress_logs(0);

  step("frames of one LAN after its return");
  foreach (ingress_single[k]) begin
    int i;
    int port;
    logic [63:0] digest_value;
    i = ingress_single[k];
    port = ingress_items[0][i].lost ? 1 : 0;
    digest_value = key_of_lan(ingress_items[port][i].data);
    if (!model.expected[PortInterlink].exists(digest_value) ||
        model.expected[PortInterlink][digest_value].got != 1) begin
      tb_fail($sformatf("frame %0d, carried by LAN %0d alone after its return, not delivered once",
                        i, port));
    end
  end
  $display("BNL_INFO %0d frames carried by one LAN after its return", ingress_single.size());
  if (ingress_single.size() != 2 * single) tb_fail("too few frames left after a return");

  step("losses, counts and cells");
  check_egress_order("link drops");
  for (int san = 0; san < IngressSans; san++) check_numbers_exact(san_mac(IngressFirstNode + san));
  foreach (ingress_host_sources[i]) check_numbers_exact(ingress_host_sources[i]);
  supervision_built(built);
  for (int port = 0; port < 2; port++) begin
    string name;
    longint unsigned truncated;
    longint unsigned code_errors;
    longint unsigned disabled;
    longint unsigned flushed;
    name = port == 0 ? "LAN A" : "LAN B";
    read_port_mib(port, MIB_RX_TRUNCATED, truncated);
    read_port_mib(port, MIB_RX_CODE_ERRORS, code_errors);
    read_port_mib(port, MIB_RX_DISABLED, disabled);
    read_port_mib(port, MIB_FLUSHED, flushed);
    $display("BNL_INFO %s: %0d frames lost on the wire, %0d started in the fault window", name,
             lan_lost(port), lan_in_fault(port));
    if (truncated != 1 || code_errors != 0) begin
      tb_fail($sformatf("%s: cut frame counted %0d truncated, %0d code errors", name, truncated,
                        code_errors));
    end
    if (disabled != longint'(lan_in_fault(port))) begin
      tb_fail($sformatf("%s: %0d frames started in the fault window, %0d counted disabled", name,
                        lan_in_fault(port), disabled));
    end
    if (flushed == 0) tb_fail({name, ": nothing was queued when its link dropped"});
    account_port(port, longint'(built) - longint'(model.supervision_out[port]), 1, "link drops");
  end
  account_port(PortHost, 0, 0, "link drops");
  wait_cells_back(baseline, "link drops");
  $display("BNL_MEASURE ingress_link_drops_lost_on_wire=%0d,%0d in_fault_window=%0d,%0d",
           lan_lost(0), lan_lost(1), lan_in_fault(0), lan_in_fault(1));
endtask

// HOST FRAME ENDS AGAINST PORT FRAME STARTS
// The core cycle of every start character that appears on the receive pins of each XGMII
// port, and of every last beat taken on s_axis, counted by the watch itself.
localparam int EdgeSpan = 32;  // core cycles either way of a port frame start
longint edge_starts[3][$];
longint edge_host_last[$];
bit edge_watch = 0;

function automatic bit start_on_pins(logic [63:0] data, logic [7:0] control);
  return (control[0] && data[7:0] == 8'hFB) || (control[4] && data[39:32] == 8'hFB);
endfunction

task automatic watch_edges();
  longint cycle;
  bit was_start[3];
  cycle = 0;
  was_start = '{0, 0, 0};
  while (edge_watch) begin
    bit now_start[3];
    @(posedge clk_core);
    cycle++;
    now_start[0] = start_on_pins(lan_a_rxd, lan_a_rxc);
    now_start[1] = start_on_pins(lan_b_rxd, lan_b_rxc);
    now_start[2] = start_on_pins(interlink_rxd, interlink_rxc);
    for (int port = 0; port < 3; port++) begin
      if (now_start[port] && !was_start[port]) edge_starts[port].push_back(cycle);
      was_start[port] = now_start[port];
    end
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1 && s_axis_tlast === 1'b1) begin
      edge_host_last.push_back(cycle);
    end
  end
endtask

// Host frame ends at each offset from a frame start of the port, in core cycles from
// -EdgeSpan to EdgeSpan: how many fell in the start's own cycle, and how many offsets
// were met at all.
function automatic void edge_offsets(int port, output int same_cycle, output int offsets_met);
  int hits[int];
  int first;
  first = 0;
  foreach (edge_host_last[i]) begin
    while (first < edge_starts[port].size() &&
           edge_starts[port][first] < edge_host_last[i] - EdgeSpan) begin
      first++;
    end
    for (int k = first; k < edge_starts[port].size(); k++) begin
      int offset;
      if (edge_starts[port][k] > edge_host_last[i] + EdgeSpan) break;
      offset = int'(edge_host_last[i] - edge_starts[port][k]);
      if (!hits.exists(offset)) hits[offset] = 0;
      hits[offset]++;
    end
  end
  same_cycle = hits.exists(0) ? hits[0] : 0;
  offsets_met = hits.num();
endfunction

// S_AXIS_TREADY IN A CORE RESET
// Counts the cycles in which the block's registered core reset holds its logic in reset,
// that is the cycle after each one in which rst_core is sampled high, and those of them in
// which s_axis_tready is high.
bit reset_watch = 0;
int reset_cycles = 0;
int ready_in_reset = 0;
int offered_in_reset = 0;

task automatic watch_reset_ready();
  logic pin_before;
  pin_before = 1'b0;
  while (reset_watch) begin
    @(posedge clk_core);
    if (pin_before === 1'b1) begin
      reset_cycles++;
      if (s_axis_tready !== 1'b0) ready_in_reset++;
      if (s_axis_tvalid === 1'b1) offered_in_reset++;
    end
    pin_before = rst_core;
  end
endtask

// HOST STREAM AGAINST THE PORTS, AND A CORE RESET
// Every XGMII port receives 64-byte frames back to back, a quarter of them broadcast, while
// the host sends frames of 14 to 120 bytes with random gaps in tvalid and takes its own with
// random backpressure on m_axis. Host frames must end in the cycle of a frame start on
// each port, and the offsets met within 32 core cycles either way of the starts are
// reported. The hits are far from even over the offsets, so no other offset is required.
// A core reset then comes with the host quiet, and a host frame is offered while the block
// is in reset. s_axis_tready must stay low while the logic behind it is in reset, the frame
// must enter once the reset is over and be delivered, and a register write in the first
// cycle after the reset must take effect.
task automatic test_ingress_host_stream();
  int frames;
  int same_cycle[3];
  int offsets_met[3];
  int missing_before[4];
  longint unsigned received;
  longint unsigned dropped;
  longint host_after;
  longint fall_cycle;
  longint taken_cycle;
  byte_q_t held;
  logic [31:0] value;
  logic [1:0] resp;

  frames = 1000;
  void'($value$plusargs("frames=%d", frames));

  step("LAN class 0 at 256 cells, host stream with gaps and backpressure");
  ingress_configure(256, 0);
  model.lossy[0] = 1;
  model.lossy[1] = 1;
  model.lossy[3] = 1;
  model.seq_gaps_ok = 1;
  host_in.gap_percent = 30;
  host_out.ready_percent = 40;
  ingress_logs(1);

  step("64-byte frames on every port against the host stream");
  lan_a_in.paused = 1;
  lan_b_in.paused = 1;
  interlink_in.paused = 1;
  for (int i = 0; i < frames; i++) begin
    ingress_pair(IngressFirstNode + 50 + i % IngressDans, 64, 0,
                 i % 4 == 1 ? Broadcast : DstUnicast);
    ingress_interlink(IngressFirstNode + 50 + i % IngressSans, 64, 0,
                      i % 4 == 3 ? Broadcast : DstUnicast);
  end
  ingress_host_sources = '{BoxMac, san_mac(IngressFirstNode + 90)};
  ingress_host_masks = '{4'b0000, 4'b0001, 4'b0010};
  ingress_host_low = 14;
  ingress_host_high = 120;
  ingress_feeding = 1;
  edge_watch = 1;
  fork
    ingress_host_feed();
    watch_edges();
  join_none
  lan_a_in.paused = 0;
  interlink_in.paused = 0;
  wait_sent(0, IngressSkew);
  lan_b_in.paused = 0;
  while (!(lan_a_in.idle() && lan_b_in.idle() && interlink_in.idle())) @(posedge lan_a_clk);
  ingress_feeding = 0;
  edge_watch = 0;
  drain();
  ingress_logs(0);

  step("host frame ends against port frame starts");
  for (int port = 0; port < 3; port++) begin
    edge_offsets(port, same_cycle[port], offsets_met[port]);
    $display("BNL_INFO port %0d: %0d frame starts, %0d host frame ends in their cycle, %s",
             port, edge_starts[port].size(), same_cycle[port],
             $sformatf("%0d of %0d offsets met", offsets_met[port], 2 * EdgeSpan + 1));
    if (same_cycle[port] == 0) begin
      tb_fail($sformatf("no host frame ended in the cycle of a port %0d frame start", port));
    end
  end
  $display("BNL_MEASURE ingress_host_stream_same_cycle_ends=%0d,%0d,%0d", same_cycle[0],
           same_cycle[1], same_cycle[2]);
  $display("BNL_MEASURE ingress_host_stream_offsets_met=%0d,%0d,%0d of %0d", offsets_met[0],
           offsets_met[1], offsets_met[2], 2 * EdgeSpan + 1);
  check_egress_order("host stream");
  for (int san = 0; san < IngressSans; san++) begin
    check_numbers_exact(san_mac(IngressFirstNode + 50 + san));
  end
  check_numbers_exact(san_mac(IngressFirstNode + 90));
  check_numbers_exact(BoxMac);
  for (int port = 0; port < 4; port++) begin
    if (port == PortInterlink) continue;
    account_port(port, 0, 0, "host stream");
    missing_before[port] = port_missing(port);
  end
  read_port_mib(PortHost, MIB_RX_FRAMES, received);
  if (received != longint'(ingress_host_given)) begin
    tb_fail($sformatf("host RX_FRAMES reads %0d, %0d frames given", received, ingress_host_given));
  end

  // The model does not follow the counters through the core reset, so the test reads
  // those it needs.
  step("traffic on every port, then the host falls quiet");
  model.check_counters = 0;
  for (int port = 0; port < 4; port++) model.bad_frames_ok[port] = 1;
  host_in.gap_percent = 0;
  traffic_burst(60, 1);
  wait_sent(0, lan_a_in.frames_sent + 20);
  while (!host_in.idle()) @(posedge clk_core);

  step("core reset, a host frame offered in it");
  held = new_frame(san_mac(IngressFirstNode + 91), 300);
  reset_watch = 1;
  fork
    watch_reset_ready();
  join_none
  @(posedge clk_core);
  rst_core <= 1'b1;
  repeat (4) @(posedge clk_core);
  push_host(held, 4'b0000);
  repeat (16) @(posedge clk_core);
  rst_core <= 1'b0;
  fall_cycle = core_cycles;

  // a register write in the first cycle after the reset
  axil.zero_delay = 1;
  axil.write(RegIrqEnable, 32'h0000_0100, resp);
  axil.zero_delay = 0;
  if (resp != 2'b00) tb_fail($sformatf("first write after the core reset: resp %0d", resp));
  taken_cycle = -1;
  while (taken_cycle < 0 && core_cycles < fall_cycle + 100_000) begin
    @(posedge clk_core);
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) taken_cycle = core_cycles;
  end
  repeat (4) @(posedge clk_core);
  reset_watch = 0;
  reg_read(RegIrqEnable, value);
  if (value != 32'h0000_0100) begin
    tb_fail($sformatf("IRQ enable reads %h after the first write", value));
  end
  $display("BNL_INFO core reset: %0d cycles in reset, s_axis_tready high in %0d, tvalid in %0d",
           reset_cycles, ready_in_reset, offered_in_reset);
  $display("BNL_MEASURE ingress_host_first_beat_after_reset_core_cycles=%0d",
           taken_cycle - fall_cycle);
  if (reset_cycles != 20) tb_fail($sformatf("%0d cycles in reset, 20 expected", reset_cycles));
  if (offered_in_reset == 0) tb_fail("no host beat was offered during the core reset");
  if (ready_in_reset != 0) begin
    tb_fail($sformatf("s_axis_tready high in %0d of the %0d cycles in reset", ready_in_reset,
                      reset_cycles));
  end
  if (taken_cycle < 0) tb_fail("the host frame offered in the reset was never taken");
  drain();

  step("strict traffic after the reset");
  for (int port = 0; port < 4; port++) model.bad_frames_ok[port] = 0;
  host_after = 1;
  for (int i = 0; i < 60; i++) begin
    void'(push_pair(IngressFirstNode + 100 + i % IngressDans, random_length(64, 600)));
    push_interlink(IngressFirstNode + 100 + i % 3, random_length(64, 600));
    if (i % 2 == 0) begin
      push_host(new_frame(san_mac(IngressFirstNode + 104), random_length(18, 600)), 4'b0000);
      host_after++;
    end
  end
  drain();
  for (int port = 0; port < 4; port++) begin
    if (port == PortInterlink) continue;
    account_port(port, -longint'(missing_before[port]), 0, "after the reset");
  end
  read_port_mib(PortHost, MIB_RX_FRAMES, received);
  read_box(MIB_HOST_IN_DROPPED, dropped);
  if (received != longint'(host_after) || dropped != 0) begin
    tb_fail($sformatf("after the reset host RX_FRAMES reads %0d of %0d, HOST_IN_DROPPED %0d",
                      received, host_after, dropped));
  end
endtask

// EGRESS PRESSURE WITH RECORDS WAITING
// One DAN on both LANs and one SAN on the interlink send 64-byte frames at line rate, an
// eighth of them broadcast, and the host sends 20-byte frames without pause under the
// SAN's own address, half of them for the interlink alone and half for both LANs. That is
// the worst mix for the decision pipeline, meant to fill the record queue to the level at
// which the host channel is held. The queue cannot be seen from the pins, so the test only
// reports the host's frame rate. The host keeps m_axis_tready low meanwhile, so the frames for
// it fill its thresholds and the rest are refused. DEFAULT_CLASS puts the LAN frames in
// class 4, which the interlink serves strictly above class 0, so the interlink egress is
// slow for the host frames in class 0 and refuses them, while no LAN frame may be refused
// there. Thresholds of 192 cells on the LANs and 128 on the interlink and host classes keep
// the buffer from running out, so nothing may be lost at ingress.
localparam int StallLanClass = 4;

task automatic test_ingress_egress_stall();
  int frames;
  int lan_missing;
  int host_missing;
  longint start_cycle;
  longint window;
  longint unsigned refused[NumClasses];
  logic [31:0] boundary;
  logic [63:0] digest_value;

  frames = 1500;
  void'($value$plusargs("frames=%d", frames));

  step("LAN frames in class 4, strict on the interlink, low class thresholds");
  for (int port = 0; port < 2; port++) reg_write(RegThresholdBase + 16'(port * 32), 32'd192);
  reg_write(RegThresholdBase + 16'(PortInterlink * 32), 32'd128);
  reg_write(RegThresholdBase + 16'(PortHost * 32), 32'd128);
  reg_write(RegThresholdBase + 16'(PortHost * 32 + 4 * StallLanClass), 32'd128);
  reg_write(RegDefaultClass, 32'(StallLanClass) | 32'(StallLanClass << 4));
  boundary = 32'(NumClasses - 1) | 32'((NumClasses - 1) << 4) | 32'(StallLanClass << 8) |
      32'((NumClasses - 1) << 12);
  reg_write(RegStrictBoundary, boundary);
  commit();
  port_cycles(20);
  ingress_quiet_counters();
  for (int port = 0; port < 4; port++) model.lossy[port] = 1;
  model.seq_gaps_ok = 1;
  ingress_logs(1);

  step("worst mix at line rate, the host stalled on m_axis");
  host_out.ready_percent = 0;
  host_in.gap_percent = 0;
  lan_b_in.paused = 1;
  interlink_in.paused = 1;
  for (int i = 0; i < frames; i++) begin
    ingress_pair(IngressFirstNode + 110, 64, 0, ingress_dst(i));
    ingress_interlink(IngressFirstNode + 111, 64, 0, ingress_dst(i + 4));
  end
  ingress_host_sources = '{san_mac(IngressFirstNode + 111)};
  ingress_host_masks = '{4'b0100, 4'b0000};
  ingress_host_low = 20;
  ingress_host_high = 20;
  ingress_host_shared = 1;
  ingress_feeding = 1;
  fork
    ingress_host_feed();
  join_none
  start_cycle = core_cycles;
  interlink_in.paused = 0;
  wait_sent(0, IngressSkew);
  lan_b_in.paused = 0;
  while (!(lan_a_in.idle() && lan_b_in.idle() && interlink_in.idle())) @(posedge lan_a_clk);
  window = core_cycles - start_cycle;
  ingress_feeding = 0;
  while (!host_in.idle()) @(posedge clk_core);

  step("the host takes its frames again");
  host_out.ready_percent = 100;
  drain();
  ingress_logs(0);

  step("losses and counts");
  check_egress_order("egress stall");
  check_shared_numbers(san_mac(IngressFirstNode + 111));

  // the interlink must send every LAN frame, and may refuse host frames in class 0 alone
  lan_missing = 0;
  host_missing = 0;
  if (model.expected[PortInterlink].first(digest_value)) begin
    do begin
      int missing;
      missing = model.expected[PortInterlink][digest_value].min_count -
          model.expected[PortInterlink][digest_value].got;
      if (missing <= 0) continue;
      if (order_source.exists(digest_value) && order_source[digest_value] == PortHost) begin
        host_missing += missing;
      end else begin
        lan_missing += missing;
        tb_fail($sformatf("interlink did not send %s", model.description[digest_value]));
      end
    end while (model.expected[PortInterlink].next(
        digest_value
    ));
  end
  for (int c = 0; c < NumClasses; c++) begin
    read_mib(port_counter(PortInterlink, int'(MIB_ADMIT_DROP_CLASS0) + c), refused[c]);
    if (c != 0 && refused[c] != 0) begin
      tb_fail($sformatf("interlink refused %0d frames in class %0d", refused[c], c));
    end
  end
  $display("BNL_INFO interlink: %0d host frames not sent, %0d refused in class 0, %0d %s",
           host_missing, refused[0], lan_missing, "LAN frames not sent");
  if (refused[0] != longint'(host_missing)) begin
    tb_fail($sformatf("interlink did not send %0d host frames and refused %0d", host_missing,
                      refused[0]));
  end
  if (refused[0] == 0) tb_fail("the interlink refused no host frame, so its egress never filled");
  for (int port = 0; port < 4; port++) begin
    if (port != PortInterlink) account_port(port, 0, 0, "egress stall");
  end
  read_admit_drops(PortHost, refused[0]);
  if (refused[0] == 0) tb_fail("the stalled host refused no frame, so its queue never filled");
  $display("BNL_MEASURE ingress_egress_stall_host_frames_per_100_core_cycles=%0.2f",
           100.0 * real'(ingress_host_given) / real'(window));
endtask
/* verilator lint_on UNUSEDSIGNAL */
