// Supervision frames of a RedBox of another make, sent for its SANs under its own key.
// Register reads return whole words, of which a test checks some fields.
/* verilator lint_off UNUSEDSIGNAL */

// REMOTE REDBOX
// Such a RedBox sends the data of its SAN with the SAN's source and numbers,
// and the SAN's supervision frames with its own source and counter, so the
// node named in TLV1 sees two number series. Each case gives the first data
// number, the distance of the supervision counter from it (modulo 2^16), the
// data frames per supervision frame and how many frames the later copies lag.
typedef struct {
  string name;
  int data_first;
  int sup_offset;
  int interval;
  int lag;
  int frames;
} remote_case_t;

localparam int RemoteCases = 9;
localparam mac_t RemoteSanBase = 48'h02_00_00_00_60_00;
localparam mac_t RemoteRedBoxBase = 48'h02_00_00_00_61_00;
localparam int RemoteBackground = 200;  // first DAN and SAN number of the other traffic

remote_case_t remote_cases[RemoteCases];
int remote_failed_cases = 0;

// Offsets at the window edge follow SEQ_WINDOW as the model holds it. In the
// last case the second supervision frame is the SAN's last frame on LAN A,
// so LAN A keeps no frame behind h, and every LAN B copy comes after it. A
// supervision frame that moved the SAN's h 33,000 ahead would number those
// copies a wrap apart from their first copies.
function automatic void remote_case_table(int window);
  remote_cases[0] = '{"30,000 ahead, one per 16 frames", 100, 30000, 16, 64, 320};
  remote_cases[1] = '{"30,000 behind, one per 4 frames", 40000, -30000, 4, 64, 320};
  remote_cases[2] = '{"just inside the window ahead", 2000, window - 8, 1, 32, 200};
  remote_cases[3] = '{"just outside the window ahead", 2000, window + 8, 1, 32, 200};
  remote_cases[4] = '{"just inside the window behind", 30000, -(window - 8), 1, 0, 200};
  remote_cases[5] = '{"just outside the window behind", 30000, -(window + 8), 1, 0, 200};
  remote_cases[6] = '{"counter wraps, one per 2 frames", 61000, 4500, 2, 100, 300};
  remote_cases[7] = '{"both wrap, 30,000 ahead, one per 50 frames", 65300, 30000, 50, 300, 600};
  remote_cases[8] = '{"33,000 ahead, later copies after the last", 5000, 33000, 500, 2400, 1000};
endfunction

// TLV1 names the SAN and TLV2 the RedBox, and the frame leaves the RedBox
// with the RedBox as source.
function automatic byte_q_t remote_sup_frame(mac_t redbox, mac_t san, logic [7:0] tlv_type,
                                             logic [15:0] number);
  byte_q_t frame;
  mac_t destination;
  destination = {SupPrefix, 8'h00};
  for (int i = 5; i >= 0; i--) frame.push_back(destination[8*i+:8]);
  for (int i = 5; i >= 0; i--) frame.push_back(redbox[8*i+:8]);
  frame.push_back(Suffix[15:8]);
  frame.push_back(Suffix[7:0]);
  frame.push_back(8'h00);
  frame.push_back(8'h01);
  frame.push_back(number[15:8]);
  frame.push_back(number[7:0]);
  frame.push_back(tlv_type);
  frame.push_back(8'd6);
  for (int i = 5; i >= 0; i--) frame.push_back(san[8*i+:8]);
  frame.push_back(SupTlvRedBox);
  frame.push_back(8'd6);
  for (int i = 5; i >= 0; i--) frame.push_back(redbox[8*i+:8]);
  frame.push_back(8'd0);
  frame.push_back(8'd0);
  return pad60(frame);
endfunction

// Each frame reaches the port exactly once.
function automatic int remote_once_at(int port, logic [63:0] keys[$], string what);
  int wrong;
  int got;
  wrong = 0;
  foreach (keys[i]) begin
    got = model.expected[port].exists(keys[i]) ? model.expected[port][keys[i]].got : 0;
    if (got != 1) begin
      if (wrong < 4) begin
        tb_fail($sformatf(
                "%s: port %0d took frame %0d of %0d %0d times: %s",
                what,
                port,
                i,
                keys.size(),
                got,
                model.description.exists(
                    keys[i]
                ) ? model.description[keys[i]] : "supervision frame"
                ));
      end
      wrong++;
    end
  end
  if (wrong != 0) begin
    tb_fail($sformatf(
            "%s: %0d of %0d frames reached port %0d other than once", what, wrong, keys.size(), port
            ));
  end
  return wrong;
endfunction

// The SAN's node entry holds the highest number of its own data frames.
task automatic remote_node_check(mac_t san, logic [15:0] last, string what);
  bit found;
  logic [127:0] entry;
  node_entry(san, found, entry);
  if (!model.nodes.exists(san) || model.nodes[san].highest != last) begin
    tb_fail($sformatf(
            "%s: model holds node %h at %0d, last data number %0d",
            what,
            san,
            model.nodes.exists(
                san
            ) ? int'(model.nodes[san].highest) : -1,
            last
            ));
    return;
  end
  if (!found) begin
    tb_fail($sformatf("%s: node %h not in the node table", what, san));
  end else if (entry[63:48] != model.nodes[san].highest || entry[71:64] != model.nodes[san].wrap ||
               !entry[95]) begin
    tb_fail($sformatf(
            "%s: node %h reads highest %0d wrap %0d DAN %0d, model highest %0d wrap %0d DAN 1",
            what,
            san,
            entry[63:48],
            entry[71:64],
            entry[95],
            model.nodes[san].highest,
            model.nodes[san].wrap
            ));
  end
endtask

// Counter rises over one case against the model's.
task automatic remote_counter_check(string what, longint unsigned window_before,
                                    longint unsigned discards_before, int model_window_before,
                                    longint model_discards_before, longint model_open_before);
  longint unsigned window_after;
  longint unsigned discard_a;
  longint unsigned discard_b;
  longint rise;
  longint low;
  longint high;
  read_box(MIB_OUT_OF_WINDOW, window_after);
  read_box(MIB_DUP_DISCARD_A, discard_a);
  read_box(MIB_DUP_DISCARD_B, discard_b);
  if (longint'(window_after - window_before) != longint'(model.out_of_window - model_window_before))
  begin
    tb_fail($sformatf(
            "%s: MIB_OUT_OF_WINDOW rose by %0d, model %0d",
            what,
            window_after - window_before,
            model.out_of_window - model_window_before
            ));
  end
  rise = longint'(discard_a + discard_b - discards_before);
  low  = model.other_lan_discards - model_discards_before;
  high = low + model.other_lan_discards_open - model_open_before;
  if (rise < low || rise > high) begin
    tb_fail($sformatf("%s: duplicate discards rose by %0d, model %0d to %0d", what, rise, low, high
            ));
  end
  $display("BNL_INFO %s: out of window +%0d, duplicate discards +%0d", what,
           window_after - window_before, rise);
endtask

task automatic remote_counters_before(output longint unsigned window_before,
                                      output longint unsigned discards_before);
  longint unsigned discard_a;
  longint unsigned discard_b;
  read_box(MIB_OUT_OF_WINDOW, window_before);
  read_box(MIB_DUP_DISCARD_A, discard_a);
  read_box(MIB_DUP_DISCARD_B, discard_b);
  discards_before = discard_a + discard_b;
endtask

// PRP
// Both LANs carry the SAN's data and supervision frames among DANs at line
// rate, with interlink traffic at about half the rate so that the trailers
// do not oversubscribe the LANs. LAN B is held until LAN A has sent the
// case's lag.
task automatic remote_sup_prp_case(int index, output mac_t san, output mac_t redbox,
                                   output logic [15:0] sup_next);
  remote_case_t c;
  logic [63:0] data_keys[$];
  logic [63:0] sup_keys[$];
  logic [15:0] data_seq;
  logic [15:0] sup_seq;
  longint sent_before;
  longint unsigned window_before;
  longint unsigned discards_before;
  int model_window_before;
  longint model_discards_before;
  longint model_open_before;
  int sup_frames;
  int lan_a_frames;
  string what;
  c = remote_cases[index];
  what = $sformatf("PRP case %0d (%s)", index, c.name);
  san = RemoteSanBase + 48'(index);
  redbox = RemoteRedBoxBase + 48'(index);
  data_seq = 16'(c.data_first);
  sup_seq = 16'(c.data_first + c.sup_offset);
  step($sformatf("%s: data from %0d, supervision counter from %0d", what, data_seq, sup_seq));
  remote_counters_before(window_before, discards_before);
  model_window_before = model.out_of_window;
  model_discards_before = model.other_lan_discards;
  model_open_before = model.other_lan_discards_open;
  sup_frames = 0;

  lan_b_in.paused = c.lag > 0;
  sent_before = lan_a_in.frames_sent;
  lan_a_frames = 0;
  for (int i = 0; i < c.frames; i++) begin
    byte_q_t stored;
    stored = new_frame(san, random_length(64, 200) - FcsBytes - Trailer);
    push_port(0, new_item(frame_builder::on_lan(stored, data_seq, 4'hA)));
    push_port(1, new_item(frame_builder::on_lan(stored, data_seq, 4'hB)));
    data_keys.push_back(model.key(pad60(stored)));
    data_seq++;
    lan_a_frames += 2;
    if (i % c.interval == c.interval - 1) begin
      lan_a_frames++;
      stored = remote_sup_frame(redbox, san, SupTlvPrpDuplicateDiscard, sup_seq);
      push_port(0, new_item(frame_builder::on_lan(stored, sup_seq, 4'hA)));
      push_port(1, new_item(frame_builder::on_lan(stored, sup_seq, 4'hB)));
      sup_keys.push_back(model.key(stored));
      sup_seq++;
      sup_frames++;
    end

    // other sources
    void'(push_pair(RemoteBackground + i % 5, random_length(64, 300)));
    if (i % 2 == 0) push_interlink(RemoteBackground + i % 3, random_length(64, 300));
  end
  if (c.lag > 0) begin
    wait_sent(0, sent_before + longint'(c.lag < lan_a_frames ? c.lag : lan_a_frames));
    lan_b_in.paused = 0;
  end
  drain();
  model.count(model.box_mib(MIB_SUP_RX), 2 * sup_frames);

  step($sformatf("%s: checks", what));
  if (remote_once_at(
          PortInterlink, data_keys, {what, ", SAN data"}
      ) + remote_once_at(
          PortHost, sup_keys, {what, ", supervision frames"}
      ) != 0) begin
    remote_failed_cases++;
  end
  remote_node_check(san, data_seq - 16'd1, what);
  remote_counter_check(what, window_before, discards_before, model_window_before,
                       model_discards_before, model_open_before);
  sup_next = sup_seq;
endtask

// A supervision frame alone on LAN B must bring the SAN's LAN B time to the
// present and leave LAN A's time and the numbers as they are. The times are
// first written five ticks back through table access.
task automatic remote_sup_refresh(mac_t san, mac_t redbox, logic [15:0] sup_seq);
  bit found;
  bit error;
  int index;
  logic [127:0] entry;
  logic [127:0] written;
  logic [31:0] value;
  logic [15:0] now;
  step("supervision frame alone refreshes its SAN");
  node_entry(san, found, entry);
  if (!found) begin
    tb_fail($sformatf("node %h not learned", san));
    return;
  end
  reg_read(RegTableIndex, value);
  index = int'(value[15:0]);
  now = entry[127:112];
  written = entry;
  written[111:96] = now - 16'd5;
  written[127:112] = now - 16'd5;
  table_access(TABLE_NODE, TABLE_OP_WRITE, index, written, found, error, entry);
  model.write_node(san, written[63:48], written[71:64]);
  push_port(1, new_item(
            frame_builder::on_lan(
                remote_sup_frame(redbox, san, SupTlvPrpDuplicateDiscard, sup_seq), sup_seq, 4'hB)
            ));
  model.count(model.box_mib(MIB_SUP_RX), 1);
  drain();
  table_access(TABLE_NODE, TABLE_OP_READ, index, '0, found, error, entry);
  if (!found || entry[47:0] != san || !entry[95] || entry[71:48] != written[71:48] ||
      entry[111:96] != now - 16'd5 || (entry[127:112] != now && entry[127:112] != now + 16'd1))
  begin
    tb_fail($sformatf(
            "node %h after a LAN B supervision frame alone: found %0d, entry %h, now %0d",
            san,
            found,
            entry,
            now
            ));
  end
endtask

task automatic test_sup_remote_redbox_prp();
  mac_t san;
  mac_t redbox;
  logic [15:0] sup_next;
  remote_case_table(model.seq_window);

  // supervision frames to the host, and the box's own rounds among the traffic
  reg_write(RegHostFilter, 32'h5);
  reg_write(RegSupInterval, 32'd2);
  commit();
  model.host_supervision = 1;
  for (int i = 0; i < 3; i++) push_interlink(RemoteBackground + i, 100);
  drain();

  for (int index = 0; index < RemoteCases; index++) begin
    mac_t case_san;
    mac_t case_redbox;
    logic [15:0] case_next;
    remote_sup_prp_case(index, case_san, case_redbox, case_next);
    if (index == 0) begin
      san = case_san;
      redbox = case_redbox;
      sup_next = case_next;
    end
  end
  remote_sup_refresh(san, redbox, sup_next);

  // The rounds slow down before the end. A round that was already due can
  // still fall among the counter reads, and the model allows for its frames.
  reg_write(RegSupInterval, 32'd30518);
  commit();
  drain();
  $display("BNL_INFO %0d of %0d PRP cases delivered a frame other than once", remote_failed_cases,
           RemoteCases);
endtask

// HSR-SAN
// Ring nodes 1 to 9 are the remote RedBoxes of the cases, each with its SAN
// behind it, and nodes 0 and 10 send to the box's SANs at line rate. Those
// unicasts stop at the box, and the SANs answer the ring nodes at about half
// the rate. The link next to ring port B takes the case's lag, so the copies
// on port B come that many frames after those on port A.
localparam int RemoteRingNodes = 11;
localparam realtime RemoteFrameTime = 150.0;  // ns, about one frame of the mix

task automatic remote_sup_hsr_case(int index);
  remote_case_t c;
  logic [63:0] data_keys[$];
  logic [63:0] sup_keys[$];
  logic [15:0] data_seq;
  longint unsigned window_before;
  longint unsigned discards_before;
  int model_window_before;
  longint model_discards_before;
  longint model_open_before;
  longint unsigned received_before;
  longint unsigned received_after;
  int sup_frames;
  int node;
  realtime short_link;
  mac_t san;
  string what;
  c = remote_cases[index];
  what = $sformatf("HSR case %0d (%s)", index, c.name);
  node = index + 1;
  san = RemoteSanBase + 48'(16 + index);
  data_seq = 16'(c.data_first);
  ring.node_behind[san] = node;
  ring.node_seq[node] = 16'(c.data_first + c.sup_offset);
  step($sformatf(
       "%s: data from %0d, supervision counter from %0d", what, data_seq, ring.node_seq[node]));
  remote_counters_before(window_before, discards_before);
  read_box(MIB_SUP_RX, received_before);
  model_window_before = model.out_of_window;
  model_discards_before = model.other_lan_discards;
  model_open_before = model.other_lan_discards_open;
  sup_frames = 0;
  short_link = ring.link_delay[0];
  ring.set_delay_ns(0, short_link + RemoteFrameTime * c.lag);

  for (int i = 0; i < c.frames; i++) begin
    byte_q_t stored;
    int other;
    stored = new_frame(san, random_length(64, 200) - FcsBytes - HsrTag);
    ring.node_send_copy(node, stored, data_seq, TowardA);
    ring.node_send_copy(node, stored, data_seq, TowardB);
    data_keys.push_back(model.key(pad60(stored)));
    data_seq++;
    if (i % c.interval == c.interval - 1) begin
      stored = remote_sup_frame(ring.node_mac(node), san, SupTlvHsr, ring.node_seq[node]);
      void'(ring.node_send(node, stored));
      sup_keys.push_back(model.key(stored));
      sup_frames++;
    end

    // other sources
    other = i % 2 == 0 ? 0 : RemoteRingNodes - 1;
    void'(ring.node_send(other, hsr_node_frame(other, random_length(64, 300), 0, san_mac(i % 3))));
    if (i % 2 == 0) begin
      push_port(
          2, new_item(
          frame_builder::on_wire(san_frame(i % 3, random_length(60, 300), ring.node_mac(other)))));
    end
  end
  drain();
  ring.set_delay_ns(0, short_link);

  step($sformatf("%s: checks", what));
  if (remote_once_at(
          PortInterlink, data_keys, {what, ", SAN data"}
      ) + remote_once_at(
          PortHost, sup_keys, {what, ", supervision frames"}
      ) != 0) begin
    remote_failed_cases++;
  end
  remote_node_check(san, data_seq - 16'd1, what);
  remote_counter_check(what, window_before, discards_before, model_window_before,
                       model_discards_before, model_open_before);
  read_box(MIB_SUP_RX, received_after);
  if (received_after - received_before != longint'(2 * sup_frames)) begin
    tb_fail($sformatf(
            "%s: MIB_SUP_RX rose by %0d for %0d frames on both ring ports",
            what,
            received_after - received_before,
            sup_frames
            ));
  end
endtask

// A SAN named by supervision frames alone is a DAN without numbers (h and w
// read 0), and its first data frame numbers it as a new node. A supervision
// frame that reaches ring port B alone, through a break next to port A, must
// then bring the SAN's port B time to the present and leave port A's time and
// the numbers as they are. The times are first written five ticks back.
task automatic remote_sup_hsr_alone();
  localparam int Node = 1;
  localparam logic [15:0] DataFirst = 16'd20000;
  logic [63:0] data_keys[$];
  logic [127:0] entry;
  logic [127:0] written;
  logic [31:0] value;
  logic [15:0] now;
  bit found;
  bit error;
  int index;
  mac_t san;
  san = RemoteSanBase + 48'h20;
  ring.node_behind[san] = Node;

  step("HSR: SAN named by supervision frames alone");
  for (int i = 0; i < 3; i++) begin
    void'(ring.node_send(
        Node, remote_sup_frame(ring.node_mac(Node), san, SupTlvHsr, ring.node_seq[Node])
    ));
    drain(1000.0);
  end
  node_entry(san, found, entry);
  if (!found || !entry[95] || entry[71:48] != '0) begin
    tb_fail($sformatf(
            "node %h named by supervision frames alone: found %0d, entry %h", san, found, entry));
  end
  for (int i = 0; i < 50; i++) begin
    byte_q_t stored;
    stored = new_frame(san, random_length(64, 200) - FcsBytes - HsrTag);
    ring.node_send_copy(Node, stored, DataFirst + 16'(i), TowardA);
    ring.node_send_copy(Node, stored, DataFirst + 16'(i), TowardB);
    data_keys.push_back(model.key(pad60(stored)));
  end
  drain();
  void'(remote_once_at(PortInterlink, data_keys, "HSR: data of a SAN first named alone"));
  remote_node_check(san, DataFirst + 16'd49, "HSR: SAN first named alone");

  step("HSR: supervision frame alone refreshes its SAN on ring port B");
  node_entry(san, found, entry);
  reg_read(RegTableIndex, value);
  index = int'(value[15:0]);
  now = entry[127:112];
  written = entry;
  written[111:96] = now - 16'd5;
  written[127:112] = now - 16'd5;
  table_access(TABLE_NODE, TABLE_OP_WRITE, index, written, found, error, entry);
  model.write_node(san, written[63:48], written[71:64]);
  ring.break_link(RemoteRingNodes);
  void'(ring.node_send(
      Node, remote_sup_frame(ring.node_mac(Node), san, SupTlvHsr, ring.node_seq[Node])
  ));
  drain();
  ring.repair_link(RemoteRingNodes);
  table_access(TABLE_NODE, TABLE_OP_READ, index, '0, found, error, entry);
  if (!found || entry[47:0] != san || !entry[95] || entry[71:48] != written[71:48] ||
      entry[111:96] != now - 16'd5 || (entry[127:112] != now && entry[127:112] != now + 16'd1))
  begin
    tb_fail($sformatf(
            "node %h after a supervision frame on ring port B alone: %0d, %h, now %0d",
            san,
            found,
            entry,
            now
            ));
  end
endtask

task automatic test_sup_remote_redbox_hsr();
  remote_case_table(model.seq_window);
  hsr_mode(MODE_HSR_SAN, 1, RemoteRingNodes);
  reg_write(RegHostFilter, 32'h5);
  commit();
  model.host_supervision = 1;
  hsr_learn_sans(3);
  drain();
  for (int index = 0; index < RemoteCases; index++) remote_sup_hsr_case(index);
  remote_sup_hsr_alone();
  $display("BNL_INFO %0d of %0d HSR cases delivered a frame other than once", remote_failed_cases,
           RemoteCases);
endtask
/* verilator lint_on UNUSEDSIGNAL */
