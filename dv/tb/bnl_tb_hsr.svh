// Top-level tests of the HSR modes: ring, coupling, commit rule and capture checks.
// Register reads return whole words, of which a test checks some fields.
/* verilator lint_off UNUSEDSIGNAL */

// RING PORT TAPS
// Frames on the ring pins, taken word by word only while a test taps them,
// so that a test can time and inspect frames without taking them from the
// checks of the testbench. Taps 0 and 1 receive on ports A and B, taps 2
// and 3 transmit on them.
bit hsr_tap_busy[4] = '{0, 0, 0, 0};
int hsr_tap_skip[4] = '{0, 0, 0, 0};
byte_q_t hsr_tap_data[4];
realtime hsr_tap_start[4];
bit hsr_tap_lane4[4] = '{0, 0, 0, 0};

typedef struct {
  realtime reference;  // edge that samples the start word, lane 4 included
  logic [63:0] correction;
} hsr_ptp_seen_t;

bit hsr_tapping = 0;
realtime hsr_rx_end[2][logic [63:0]];  // last word of a frame in, per ring port
realtime hsr_tx_start[2][logic [63:0]];  // first word of a frame out, per ring port
hsr_ptp_seen_t hsr_ptp_in[2][int];  // tagged Sync frames by sequenceId
hsr_ptp_seen_t hsr_ptp_out[2][int];
int hsr_ptp_repeats = 0;
int hsr_sup_sources[2][mac_t];  // supervision frames out, per ring port and TLV1 MAC
int hsr_sup_bad[2];  // supervision frames out without TLV1 type 23

// Supervision frames behind the tag carry TLV1 at offset 24 of the tagged frame.
function automatic void hsr_note_supervision(int port, byte_q_t stored);
  int   offset;
  mac_t named;
  if (stored.size() < 40 || get_mac(stored, 0) >> 8 != SupPrefix) return;
  offset = hsr_offset(stored);
  if (get16(stored, offset) != HsrEtherType || get16(stored, offset + 6) != Suffix) return;
  if (stored[offset+12] != 8'd23) hsr_sup_bad[port]++;
  named = get_mac(stored, offset + 14);
  if (!hsr_sup_sources[port].exists(named)) hsr_sup_sources[port][named] = 0;
  hsr_sup_sources[port][named] += 1;
endfunction

// Untagged Sync frames behind the tag, correctionField 6 bytes further on.
function automatic void hsr_note_ptp(bit egress, int port, xgmii_item item);
  byte_q_t stored;
  hsr_ptp_seen_t seen;
  int id;
  stored = strip_fcs(item.data);
  if (!item.fcs_ok || stored.size() < 52 || vlan_tags(stored) != 0) return;
  if (get16(stored, 12) != HsrEtherType || get16(stored, 18) != 16'h88F7) return;
  if (stored[20][3:0] != 4'h0) return;
  id = int'(get16(stored, 50));
  seen.reference = item.start_time + (item.start_lane4 ? 3.2 : 0.0);
  for (int i = 0; i < 8; i++) seen.correction[63-8*i-:8] = stored[28+i];
  if (egress) begin
    if (hsr_ptp_out[port].exists(id)) hsr_ptp_repeats++;
    hsr_ptp_out[port][id] = seen;
  end else begin
    hsr_ptp_in[port][id] = seen;
  end
endfunction

function automatic void hsr_tap_in(int port, xgmii_item item);
  hsr_rx_end[port][digest(strip_fcs(item.data))] = item.end_time;
  hsr_note_ptp(0, port, item);
endfunction

function automatic void hsr_tap_out(int port, xgmii_item item);
  hsr_tx_start[port][digest(strip_fcs(item.data))] = item.start_time;
  hsr_note_supervision(port, strip_fcs(item.data));
  hsr_note_ptp(1, port, item);
endfunction

function automatic void hsr_tap_word(int tap, logic [63:0] word, logic [7:0] control);
  logic [7:0] value;
  if (!hsr_tapping) begin
    hsr_tap_busy[tap] = 0;
    return;
  end
  for (int lane = 0; lane < 8; lane++) begin
    value = word[8*lane+:8];
    if (!hsr_tap_busy[tap]) begin
      if (control[lane] && value == 8'hFB && (lane == 0 || lane == 4)) begin
        hsr_tap_busy[tap]  = 1;
        hsr_tap_skip[tap]  = 7;
        hsr_tap_data[tap]  = {};
        hsr_tap_start[tap] = $realtime;
        hsr_tap_lane4[tap] = lane == 4;
      end
    end else if (hsr_tap_skip[tap] > 0) begin
      hsr_tap_skip[tap]--;
    end else if (!control[lane]) begin
      hsr_tap_data[tap].push_back(value);
    end else begin
      hsr_tap_busy[tap] = 0;
      if (value == 8'hFD) begin
        xgmii_item item;
        item = new(hsr_tap_data[tap]);
        item.start_time = hsr_tap_start[tap];
        item.start_lane4 = hsr_tap_lane4[tap];
        item.end_time = $realtime;
        item.fcs_ok = fcs_good(hsr_tap_data[tap]);
        if (tap < 2) hsr_tap_in(tap, item);
        else hsr_tap_out(tap - 2, item);
      end
    end
  end
endfunction

always @(posedge lan_a_clk) begin
  hsr_tap_word(0, lan_a_rxd, lan_a_rxc);
  hsr_tap_word(2, lan_a_txd, lan_a_txc);
end

always @(posedge lan_b_clk) begin
  hsr_tap_word(1, lan_b_rxd, lan_b_rxc);
  hsr_tap_word(3, lan_b_txd, lan_b_txc);
end

// SHARED STEPS
localparam mac_t HsrMulticast = 48'h01_00_5E_00_00_17;

function automatic mac_t hsr_ring_dst(int pick, int node);
  case (pick % 4)
    0: return Broadcast;
    1: return san_mac(pick % 3);
    2: return BoxMac;
    default: return ring.node_mac((node + 1) % ring.nodes);
  endcase
endfunction

// A stored frame of wire_len bytes untagged, FCS included.
function automatic byte_q_t hsr_node_frame(int node, int wire_len, int tags, mac_t dst);
  return ring_frame(node, wire_len - FcsBytes, dst, tags);
endfunction

// SANs behind port 2 make themselves known with a frame each.
task automatic hsr_learn_sans(int count);
  for (int i = 0; i < count; i++) begin
    push_port(2, new_item(frame_builder::on_wire(san_frame(i, 60, Broadcast))));
  end
  drain();
endtask

// Ring node frames and SAN frames of the full length range, with 0, 1 and 2
// VLAN tags, to every kind of destination.
task automatic hsr_mixed_traffic(int rounds, int gap_ns = 300, bit tolerant = 0);
  for (int i = 0; i < rounds; i++) begin
    int node;
    node = i % ring.nodes;
    void'(ring.node_send(
        node, hsr_node_frame(node, random_length(64, 1522), i % 3, hsr_ring_dst(i, node))
    ));
    push_port(2, new_item(
              frame_builder::on_wire(
                  san_frame(
                      i % 3,
                      random_length(
                          60, 1518
                      ),
                      i % 2 ? Broadcast : ring.node_mac(
                          node
                      ),
                      (i + 1) % 3)
              ),
              tolerant
              ));
    if (i % 5 == 0)
      push_host(
          new_frame(
          BoxMac, random_length(60, 1518), i % 3, 3'd0, i % 2 ? Broadcast : ring.node_mac(node)),
          4'b0000, tolerant);
    if (tolerant) hsr_ring_tolerant();
    #(gap_ns);
  end
endtask

// Copies the ring still has to bring to the box may be lost or come again.
function automatic void hsr_ring_tolerant();
  for (int p = 0; p < 2; p++) begin
    for (int i = 0; i < ring.to_box[p].size(); i++) ring.to_box[p][i].item.tolerant = 1;
  end
  for (int i = 0; i < ring.to_interlink.size(); i++) ring.to_interlink[i].item.tolerant = 1;
endfunction

// Runs the tshark check of the HSR captures. The pcaps are closed first.
task automatic hsr_pcap_check(string arguments);
  string command;
  int status;
  if (pcap_dir == "") begin
    tb_fail("no +bnl_out_dir given, egress pcaps cannot be checked");
    return;
  end
  for (int p = 0; p < 4; p++) begin
    if (egress_pcap[p] != null) egress_pcap[p].close();
    egress_pcap[p] = null;
  end
  command = $sformatf("python3 dv/scripts/check_hsr_pcap.py --dir %s --test %s %s", pcap_dir,
                      pcap_name, arguments);
  step("dissector check");
  status = $system(command);
  if (status != 0) tb_fail($sformatf("%s exited with %0d", command, status));
endtask

// Egress pcaps under a new prefix, for a test with several modes.
function automatic void hsr_pcap_restart(string name);
  string names[4];
  names = '{"lan_a", "lan_b", "interlink", "host"};
  if (pcap_dir == "") return;
  for (int p = 0; p < 4; p++) begin
    if (egress_pcap[p] != null) egress_pcap[p].close();
    egress_pcap[p] = new($sformatf("%s/%s_%s.pcap", pcap_dir, name, names[p]));
  end
  pcap_name = name;
endfunction

task automatic hsr_expect_mib(int index, longint unsigned start_value, longint low, longint high,
                              string what);
  longint unsigned value;
  read_mib(index, value);
  if (longint'(value - start_value) < low || longint'(value - start_value) > high) begin
    tb_fail($sformatf(
            "%s: %s rose by %0d, expected %0d to %0d",
            what,
            mib_name(
                index
            ),
            value - start_value,
            low,
            high
            ));
  end
endtask

// Each of the frames reached the interlink exactly once.
function automatic void hsr_once_at_interlink(logic [63:0] keys[$], string what);
  int wrong;
  wrong = 0;
  foreach (keys[i]) begin
    if (!model.expected[PortInterlink].exists(
            keys[i]
        ) || model.expected[PortInterlink][keys[i]].got != 1) begin
      wrong++;
    end
  end
  if (wrong != 0) begin
    tb_fail($sformatf(
            "%s: %0d of %0d frames reached port 2 other than once", what, wrong, keys.size()));
  end
endfunction

// COMMIT RULE
// Commits and checks STATUS and IRQ_COMMIT_REFUSED against the rule.
task automatic hsr_commit_checked(bit refused, string what);
  logic [31:0] status;
  logic [31:0] irqs;
  reg_write(RegIrqStatus, 32'(1 << int'(IRQ_COMMIT_REFUSED)));
  hsr_commit_expect(refused);
  reg_read(RegStatus, status);
  reg_read(RegIrqStatus, irqs);
  if (status[4] != refused) begin
    tb_fail($sformatf("%s: STATUS %h, commit_refused expected %0d", what, status, refused));
  end
  if (refused && !status[3]) tb_fail($sformatf("%s: commit_pending clear after a refusal", what));
  if (!refused && status[3]) tb_fail($sformatf("%s: commit_pending set after a commit", what));
  if (irqs[IRQ_COMMIT_REFUSED] != refused) begin
    tb_fail($sformatf("%s: IRQ_STATUS %h, IRQ_COMMIT_REFUSED expected %0d", what, irqs, refused));
  end
endtask

task automatic hsr_expect_box_mode(logic [6:0] wanted, string what);
  logic [31:0] value;
  reg_read(RegBoxMode, value);
  if (value[6:0] != wanted)
    tb_fail($sformatf("%s: BOX_MODE reads %h, expected %h", what, value, wanted));
endtask

// Node and drop entries of a DAN and the proxy entry of a SAN.
task automatic hsr_table_state(mac_t dan, logic [15:0] seq, mac_t san, output bit node_found,
                               output bit drop_found, output bit proxy_found);
  logic [127:0] entry;
  int index;
  node_entry(dan, node_found, entry);
  table_search(TABLE_DROP, {56'd0, 8'd0, seq, dan}, drop_found, entry);
  proxy_entry(san, proxy_found, index, entry);
endtask

// Leaves the HSR modes by the commit rule and opens the ring model.
task automatic hsr_back_to_prp();
  step("back to PRP");
  drain();
  hsr_write(RegPortEnable, 32'h8);
  hsr_commit_checked(0, "ports off");
  hsr_write(RegBoxMode, 32'h10);
  hsr_commit_checked(0, "PRP mode");
  hsr_write(RegPortEnable, 32'hF);
  hsr_commit_checked(0, "ports on");
  ring = null;
  wait_usable(4'hF);
endtask

// THE COMMIT RULE AND A ROUND OF MODES
task automatic test_hsr_mode_change();
  localparam int Dan = 200;
  logic [31:0] value;
  logic [15:0] first_seq;
  bit node_found;
  bit drop_found;
  bit proxy_found;

  step("reset values");
  hsr_expect_box_mode(7'h10, "after reset");
  reg_read(RegRingHold, value);
  if (value[15:0] != 16'd4) tb_fail($sformatf("RING_HOLD reads %h after reset", value));
  reg_read(RegStatus, value);
  if (value[4]) tb_fail($sformatf("STATUS %h: commit_refused set after reset", value));

  step("PRP entries before a mode change");
  first_seq = next_seq.exists(Dan) ? next_seq[Dan] : 16'd0;
  for (int i = 0; i < 4; i++) void'(push_pair(Dan, 200, 0, 1, 0));
  push_interlink(Dan, 200);
  drain();
  hsr_table_state(dan_mac(Dan), first_seq, san_mac(Dan), node_found, drop_found, proxy_found);
  if (!node_found || !drop_found || !proxy_found) begin
    tb_fail($sformatf(
            "entries missing before the mode change (node %0d drop %0d proxy %0d), %s",
            node_found,
            drop_found,
            proxy_found,
            "so the clearing cannot be checked"
            ));
  end

  step("mode change refused while the ports are enabled");
  reg_write(RegIrqEnable, 32'(1 << int'(IRQ_COMMIT_REFUSED)));
  hsr_write(RegBoxMode, 32'h11);
  hsr_write(RegPortEnable, 32'h7);
  hsr_commit_checked(1, "HSR-SAN with ports enabled");
  port_cycles(4);
  if (irq !== 1'b1) tb_fail("irq low with IRQ_COMMIT_REFUSED set and enabled");
  hsr_expect_box_mode(7'h11, "shadow after a refusal");

  // Nothing of the refused shadow may act: the host port stays enabled and
  // the LANs stay PRP LANs.
  push_host(new_frame(BoxMac, 100), 4'b0000);
  void'(push_pair(Dan + 1, 300));
  drain();
  hsr_table_state(dan_mac(Dan), first_seq, san_mac(Dan), node_found, drop_found, proxy_found);
  if (!node_found || !drop_found) tb_fail("a refused commit cleared the tables");
  reg_read(RegStatus, value);
  if (!value[4]) tb_fail($sformatf("STATUS %h: commit_refused cleared without a commit", value));

  step("the refusal stays until a commit is carried out");
  hsr_write(RegSeqWindow, 32'd16384);
  hsr_commit_checked(1, "second commit with the mode still changed");
  hsr_write(RegBoxMode, 32'h10);
  hsr_write(RegPortEnable, 32'hF);
  hsr_commit_checked(0, "shadow restored");
  reg_write(RegIrqEnable, 32'h0);

  step("PRP_NET_ID alone refused while the ports are enabled");
  hsr_write(RegBoxMode, 32'h20);
  hsr_commit_checked(1, "net identifier with ports enabled");
  hsr_write(RegBoxMode, 32'h10);
  hsr_commit_checked(0, "net identifier restored");

  step("modes with ports 0 to 2 disabled");
  hsr_write(RegPortEnable, 32'h8);
  hsr_commit_checked(0, "ports off");
  hsr_write(RegBoxMode, 32'h02);
  hsr_commit_checked(1, "HSR-PRP-A with PRP_NET_ID 0");
  hsr_write(RegBoxMode, 32'h03);
  hsr_commit_checked(1, "HSR-PRP-B with PRP_NET_ID 0");
  hsr_write(RegBoxMode, 32'h01);
  hsr_commit_checked(0, "HSR-SAN with PRP_NET_ID 0");
  hsr_expect_box_mode(7'h01, "HSR-SAN");

  hsr_table_state(dan_mac(Dan), first_seq, san_mac(Dan), node_found, drop_found, proxy_found);
  if (node_found) tb_fail("node entry kept over a mode change");
  if (drop_found) tb_fail("drop entry kept over a mode change");
  if (!proxy_found) tb_fail("proxy entry lost at a mode change");

  hsr_write(RegBoxMode, 32'h72);
  hsr_commit_checked(0, "HSR-PRP-A with PRP_NET_ID 7");
  hsr_write(RegBoxMode, 32'h10);
  hsr_commit_checked(0, "PRP with ports off");
  hsr_write(RegPortEnable, 32'hF);
  hsr_commit_checked(0, "ports on");
  wait_usable(4'hF);

  step("PRP traffic");
  for (int i = 0; i < 30; i++) begin
    void'(push_pair(Dan + 2, random_length(64, 1528), i % 3));
    push_interlink(Dan + 2, random_length(64, 1522), i % 3);
  end
  drain();

  step("HSR-SAN traffic");
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_learn_sans(3);
  hsr_mixed_traffic(30);
  drain();

  step("HSR-PRP-A traffic");
  hsr_mode(MODE_HSR_PRP_A, 1, 3, 1);
  for (int i = 0; i < 30; i++) begin
    void'(ring.prp_send(
        new_frame(
            ring.prp_mac(
                i % 2
            ),
            random_length(
                60, 1518
            ),
            i % 3,
            3'd0,
            i % 2 ? Broadcast : ring.node_mac(
                0))
    ));
    void'(ring.node_send(0, hsr_node_frame(0, random_length(64, 1522), 0, Broadcast)));
    if (i % 5 == 0) push_host(new_frame(BoxMac, random_length(60, 1000)), 4'b0000);
    #(300.0);
  end
  drain();

  hsr_back_to_prp();
  step("PRP traffic again");
  for (int i = 0; i < 30; i++) begin
    void'(push_pair(Dan + 3, random_length(64, 1528), i % 3));
    push_interlink(Dan + 3, random_length(64, 1522), i % 3);
    if (i % 5 == 0) push_host(new_frame(BoxMac, random_length(60, 1000)), 4'b0000);
  end
endtask

// MODE CHANGE WITH FRAMES INSIDE
// PRP frames for the host are held inside the box by a stalled host while
// ports 0 to 2 are stopped and HSR-SAN is committed. The commit must wait
// until the host has taken them, each under the PRP rules that the model
// applied at its ingress, and the host stream is held between packets for
// as long as the commit waits.
task automatic test_hsr_mode_in_flight();
  localparam int Dan = 220;
  localparam int HeldFrames = 6;
  logic [31:0] status;
  int host_before;
  int taken_beats;

  step("PRP frames for the host held inside the box");
  host_out.ready_percent = 0;
  host_before = model.frames_out[3];
  for (int i = 0; i < HeldFrames; i++) begin
    void'(push_pair(Dan, random_length(64, 600), i % 3, 1, 1, 0, BoxMac));
  end
  while (!(lan_a_in.idle() && lan_b_in.idle())) port_cycles(16);
  port_cycles(200);

  step("ports stopped and HSR-SAN committed with the frames inside");
  hsr_write(RegPortEnable, 32'h8);
  hsr_commit_expect(0);
  hsr_write(RegBoxMode, 32'h11);
  commit();
  if (model.cfg_commit()) tb_fail("the model refused the mode commit");
  port_cycles(8);
  reg_read(RegStatus, status);
  if (!status[5] || !status[3] || status[4]) begin
    tb_fail($sformatf("STATUS %h: mode commit not held with frames inside", status));
  end
  port_cycles(2000);
  reg_read(RegStatus, status);
  if (!status[5]) begin
    tb_fail($sformatf("STATUS %h: mode commit ended while frames were inside", status));
  end
  if (model.frames_out[3] != host_before) tb_fail("the stalled host received a frame");

  // The model cannot tell when the held packet enters, so it may be lost.
  step("host stream held between packets during the wait");
  push_host(new_frame(BoxMac, 100), 4'b0001, 1);
  taken_beats = 0;
  repeat (400) begin
    @(posedge clk_core);
    if (s_axis_tvalid && s_axis_tready) taken_beats++;
  end
  if (taken_beats != 0 || !s_axis_tvalid) begin
    tb_fail($sformatf("host stream took %0d beats during the wait (tvalid %b)", taken_beats,
                      s_axis_tvalid));
  end

  step("the host takes its frames and the commit follows");
  host_out.ready_percent = 70;
  commit_settle(status);
  if (status[3] || status[4]) tb_fail($sformatf("STATUS %h after the held commit", status));
  drain();
  if (model.frames_out[3] != host_before + HeldFrames) begin
    tb_fail($sformatf("%0d of %0d held frames reached the host", model.frames_out[3] - host_before,
                      HeldFrames));
  end
  hsr_expect_box_mode(7'h11, "after the held commit");

  step("HSR-SAN traffic after the ports are enabled again");
  hsr_write(RegPortEnable, 32'hF);
  hsr_commit_expect(0);
  wait_usable(4'hF);
  ring = new(3, -1, 3'd1, 1);
  ring.box_mac = BoxMac;
  hsr_learn_sans(3);
  hsr_mixed_traffic(20);
  drain();
endtask

// HSR-SAN BOTH WAYS WITH THE DISSECTOR
task automatic test_hsr_san_pcap();
  int rounds;
  rounds = 120;
  void'($value$plusargs("frames=%d", rounds));
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_learn_sans(3);

  // Tagged frames built by the case generator, not by the testbench, so
  // that the tag format is checked against a second writer.
  step("captured ring frames into ring port A");
  begin
    byte_q_t frames[$];
    int count;
    count = pcap_read($sformatf("%s/hsr_ring_a.pcap", case_dir), frames);
    if (count <= 0) tb_fail($sformatf("cannot read %s/hsr_ring_a.pcap (%0d)", case_dir, count));
    foreach (frames[i]) begin
      if (!hsr_valid(strip_fcs(frames[i]))) begin
        tb_fail($sformatf("case frame %0d has no valid HSR tag for the testbench", i));
      end
      ring.node_send_raw(2, strip_fcs(frames[i]), TowardA);
      #(500.0);
    end
  end
  drain();

  step("SANs and host to the ring");
  for (int tags = 0; tags <= 2; tags++) begin
    push_port(2, new_item(frame_builder::on_wire(san_frame(0, 60, Broadcast, tags))));
    push_port(2, new_item(frame_builder::on_wire(san_frame(1, 1518, ring.node_mac(1), tags))));
    push_host(new_frame(BoxMac, 60, tags, 3'd0, Broadcast), 4'b0000);
    push_host(new_frame(BoxMac, 1518, tags, 3'd0, ring.node_mac(2)), 4'b0000);
  end
  drain();

  step("ring to the SANs and the host");
  for (int tags = 0; tags <= 2; tags++) begin
    void'(ring.node_send(0, hsr_node_frame(0, 64, tags, Broadcast)));
    void'(ring.node_send(1, hsr_node_frame(1, 1522, tags, san_mac(2))));
    void'(ring.node_send(2, hsr_node_frame(2, 1522, tags, BoxMac)));
    #(2000.0);
  end
  drain();

  step("mixed traffic both ways");
  hsr_mixed_traffic(rounds);
  drain();
  hsr_pcap_check("--own-src 02:00:00:00:00:01 --own-src 02:00:00:00:20 --min-ring 100");
endtask

// HR-1: THROUGH UNICASTS BESIDE SAN TRAFFIC
// Nodes 0 and 2 exchange 200-byte unicasts at 6 Gb/s each way. Each passes
// the box from one side only, so every frame is forwarded, none is given to
// port 2, and each is counted once. SAN traffic both ways runs beside it,
// and port 2 refuses nothing.
task automatic test_hsr_through_unicast();
  int frames;
  longint unsigned through_before;
  longint unsigned refused[NumClasses];
  longint unsigned refused_before[NumClasses];
  frames = 1000;
  void'($value$plusargs("frames=%d", frames));
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_learn_sans(3);

  // both nodes known to the node table before the counted part
  void'(ring.node_send(0, hsr_node_frame(0, 64, 0, Broadcast)));
  void'(ring.node_send(2, hsr_node_frame(2, 64, 0, Broadcast)));
  drain();
  read_box(MIB_THROUGH_UNICAST, through_before);
  for (int c = 0; c < NumClasses; c++) begin
    read_port_mib(2, mib_port_e'(int'(MIB_ADMIT_DROP_CLASS0) + c), refused_before[c]);
  end

  step("unicasts between nodes 0 and 2 at 6 Gb/s each way");
  for (int i = 0; i < frames; i++) begin
    void'(ring.node_send(0, hsr_node_frame(0, 200, i % 2, ring.node_mac(2))));
    void'(ring.node_send(2, hsr_node_frame(2, 200, 0, ring.node_mac(0))));
    if (i % 8 == 0) begin
      void'(ring.node_send(1, hsr_node_frame(1, random_length(64, 600), 0, san_mac(i % 3))));
      push_port(2, new_item(
                frame_builder::on_wire(san_frame(i % 3, random_length(60, 600), ring.node_mac(1)))
                ));
    end
    #(290.0);
  end
  drain();

  hsr_expect_mib(box_counter(MIB_THROUGH_UNICAST), through_before, 2 * frames, 2 * frames,
                 "through unicasts");
  for (int c = 0; c < NumClasses; c++) begin
    read_port_mib(2, mib_port_e'(int'(MIB_ADMIT_DROP_CLASS0) + c), refused[c]);
    if (refused[c] != refused_before[c]) begin
      tb_fail($sformatf(
              "port 2 refused %0d frames of class %0d", refused[c] - refused_before[c], c));
    end
  end
endtask

// HR-1 IN THE COUPLING MODES
// Ring nodes 0 and 2 exchange 200-byte unicasts, one each way every
// period_ns (290 ns, or 6 Gb/s, by default), with PRP and SAN traffic on
// port 2 beside them. PRP node 0 is known to the box
// from port 2 alone, PRP node 1 from the partner's ring copies alone and PRP
// node 2 from both. The through unicasts are forwarded, counted and never
// given to port 2. Port 2 refuses nothing, and each ring unicast to a PRP
// node or a SAN leaves on it exactly once.
task automatic test_coupling_through_unicast();
  int frames;
  realtime period;
  frames = 1000;
  period = 290.0;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("period_ns=%f", period));
  for (int lan = 0; lan < 2; lan++) begin
    box_mode_e mode;
    int net;
    logic [63:0] through_keys[$];
    logic [63:0] prp_keys[$];
    logic [63:0] san_keys[$];
    longint unsigned through_before;
    longint unsigned refused[NumClasses];
    longint unsigned refused_before[NumClasses];
    int leaked;
    mode = lan == 0 ? MODE_HSR_PRP_A : MODE_HSR_PRP_B;
    net  = lan == 0 ? 3 : 6;
    hsr_mode(mode, net, 3, 1);
    hsr_learn_sans(3);

    step($sformatf("%s: ring nodes and PRP nodes learned", mode.name()));
    void'(ring.node_send(0, hsr_node_frame(0, 64, 0, Broadcast)));
    void'(ring.node_send(2, hsr_node_frame(2, 64, 0, Broadcast)));
    void'(ring.prp_send(new_frame(ring.prp_mac(0), 60, 0, 3'd0, Broadcast), 1, 0));
    void'(ring.prp_send(new_frame(ring.prp_mac(1), 60, 0, 3'd0, Broadcast), 0, 1));
    void'(ring.prp_send(new_frame(ring.prp_mac(2), 60, 0, 3'd0, Broadcast)));
    drain();

    // A net 0 ring frame from PRP node 2 leaves its entry PRP-side. No ring
    // node removes it, so each copy comes back to the box once as a repeat.
    begin
      byte_q_t stored;
      byte_q_t copies [2];
      stored = new_frame(ring.prp_mac(2), 60, 0, 3'd0, Broadcast);
      for (int direction = 0; direction < 2; direction++) begin
        copies[direction] = add_hsr_tag(stored, 4'(direction), ring.prp_seq);
        ring.allowed[ring.copy_key(copies[direction])] = 2;
      end
      ring.prp_seq++;
      ring.node_send_raw(ring.partner_at, copies[0], TowardA);
      ring.node_send_raw(ring.partner_at, copies[1], TowardB);
    end
    drain();

    read_box(MIB_THROUGH_UNICAST, through_before);
    for (int c = 0; c < NumClasses; c++) begin
      read_port_mib(2, mib_port_e'(int'(MIB_ADMIT_DROP_CLASS0) + c), refused_before[c]);
    end

    step($sformatf(
         "%s: unicasts between ring nodes 0 and 2 at %.1f Gb/s each way",
         mode.name(),
         1760.0 / period
         ));
    for (int i = 0; i < frames; i++) begin
      byte_q_t stored;
      stored = hsr_node_frame(0, 200, i % 2, ring.node_mac(2));
      through_keys.push_back(model.key(pad60(stored)));
      void'(ring.node_send(0, stored));
      stored = hsr_node_frame(2, 200, 0, ring.node_mac(0));
      through_keys.push_back(model.key(pad60(stored)));
      void'(ring.node_send(2, stored));

      if (i % 4 == 0) begin
        int   prp;
        int   node;
        bit   unicast;
        mac_t destination;
        prp = (i / 4) % 3;
        node = i % 8 == 0 ? 0 : 2;
        unicast = (i / 4) % 2 == 0;

        // ring unicasts to a PRP node and to a SAN
        stored = hsr_node_frame(node, random_length(64, 600), i % 3, ring.prp_mac(prp));
        prp_keys.push_back(model.key(pad60(stored)));
        void'(ring.node_send(node, stored));
        stored = hsr_node_frame(2 - node, random_length(64, 600), 0, san_mac(prp));
        san_keys.push_back(model.key(pad60(stored)));
        void'(ring.node_send(2 - node, stored));

        // PRP and SAN frames from the PRP LAN
        destination = unicast ? ring.node_mac(node) : Broadcast;
        stored = new_frame(ring.prp_mac(prp), random_length(60, 600), 0, 3'd0, destination);
        void'(ring.prp_send(stored, prp != 1, prp != 0));
        stored = san_frame(prp, random_length(60, 600), ring.node_mac(2 - node));
        push_port(2, new_item(frame_builder::on_wire(stored)));
      end
      #(period);
    end
    drain();

    // The partner's ring copy of a PRP unicast to a ring node carries this
    // network's identifier, so it is held back from port 2 without being
    // counted as a through unicast.
    hsr_expect_mib(box_counter(MIB_THROUGH_UNICAST), through_before, 2 * frames, 2 * frames,
                   {mode.name(), ": through unicasts"});
    for (int c = 0; c < NumClasses; c++) begin
      read_port_mib(2, mib_port_e'(int'(MIB_ADMIT_DROP_CLASS0) + c), refused[c]);
      if (refused[c] != refused_before[c]) begin
        tb_fail($sformatf(
                "%s: port 2 refused %0d frames of class %0d",
                mode.name(),
                refused[c] - refused_before[c],
                c
                ));
      end
    end
    leaked = 0;
    foreach (through_keys[i]) if (model.interlink_sent.exists(through_keys[i])) leaked++;
    if (leaked != 0) begin
      tb_fail($sformatf(
              "%s: port 2 received %0d of %0d through unicasts",
              mode.name(),
              leaked,
              through_keys.size()
              ));
    end
    hsr_once_at_interlink(prp_keys, {mode.name(), ": ring unicasts to PRP nodes"});
    hsr_once_at_interlink(san_keys, {mode.name(), ": ring unicasts to SANs"});
    hsr_back_to_prp();
  end
endtask

// HR-2: A SOURCE THAT STOPS REMOVING ITS FRAMES
// RING_HOLD is one tick (65.5 us), still far above the 2 us round trip of
// the modelled ring, so that a full table at line rate replaces entries
// older than it. The healthy part inserts more entries than the table holds,
// which fills every set, and must count no eviction. Then node 1 stops
// removing its own frames with the table full. Every such frame must stop
// at the box within one lap, which the ring model checks per copy, and
// reach port 2 once.
task automatic test_hsr_circulation();
  int frames;
  longint unsigned evictions_before;
  logic [63:0] keys[$];
  logic [15:0] first_seq;
  frames = DropEntries / 3 + 300;
  void'($value$plusargs("frames=%d", frames));
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_write(RegRingHold, 32'd1);
  hsr_commit_expect(0);
  hsr_learn_sans(3);
  read_box(MIB_DROP_EVICTIONS, evictions_before);
  first_seq = ring.node_seq[0];

  step($sformatf("healthy ring at full load, %0d inserts", 3 * frames));
  for (int i = 0; i < frames; i++) begin
    void'(ring.node_send(0, hsr_node_frame(0, 64, 0, ring.node_mac(2))));
    void'(ring.node_send(2, hsr_node_frame(2, 64, 0, ring.node_mac(0))));
    void'(ring.node_send(1, hsr_node_frame(1, 64, 0, i % 2 ? Broadcast : HsrMulticast)));
  end
  drain();
  hsr_expect_mib(box_counter(MIB_DROP_EVICTIONS), evictions_before, 0, 0, "healthy ring");

  // The first entries of the run are the oldest, so a table that has turned
  // over no longer holds the first one, while it still holds the last.
  // Otherwise the count above was not put to the test.
  begin
    logic [127:0] entry;
    bit first_found;
    bit last_found;
    table_search(TABLE_DROP, {56'd0, 8'd0, first_seq, ring.node_mac(0)}, first_found, entry);
    table_search(TABLE_DROP, {56'd0, 8'd0, ring.node_seq[0] - 16'd1, ring.node_mac(0)},
                 last_found, entry);
    if (!last_found)
      tb_fail("the last drop entry of the run is not found, so the search is void");
    if (first_found) tb_fail("the first drop entry of the run is still there: no turnover");
  end

  step("node 1 stops removing its frames");
  ring.removes_own[1] = 0;
  for (int i = 0; i < frames / 3; i++) begin
    byte_q_t stored;
    stored = hsr_node_frame(1, 64, 0, i % 2 ? Broadcast : HsrMulticast);
    keys.push_back(model.key(pad60(stored)));
    void'(ring.node_send(1, stored));
    void'(ring.node_send(0, hsr_node_frame(0, 64, 0, ring.node_mac(2))));
    void'(ring.node_send(2, hsr_node_frame(2, 64, 0, ring.node_mac(0))));
  end
  drain();
  hsr_once_at_interlink(keys, "frames of the node that stopped removing");

  // Port 2 refuses class 0 while node 1 still keeps its frames on the ring.
  // The other ring port takes each frame, so its entry must be inserted and
  // the next lap stopped. The refused frames may not reach port 2 at all.
  step("port 2 refuses the frames of the node that stopped removing");
  begin
    logic [31:0] threshold;
    longint unsigned refused_before;
    int reached;
    reg_read(RegThresholdBase + 16'(2 * 32), threshold);
    read_port_mib(2, MIB_ADMIT_DROP_CLASS0, refused_before);
    reg_write(RegThresholdBase + 16'(2 * 32), 32'd0);
    commit();
    port_cycles(20);
    keys.delete();
    for (int i = 0; i < 200; i++) begin
      byte_q_t stored;
      stored = hsr_node_frame(1, 64, 0, i % 2 ? Broadcast : HsrMulticast);
      keys.push_back(model.key(pad60(stored)));
      void'(ring.node_send(1, stored));
      hsr_ring_tolerant();
    end
    drain();
    reg_write(RegThresholdBase + 16'(2 * 32), threshold);
    commit();
    hsr_expect_mib(port_counter(2, int'(MIB_ADMIT_DROP_CLASS0)), refused_before, 200, 200,
                   "port 2 refusals");
    reached = 0;
    foreach (keys[i]) begin
      if (model.expected[PortInterlink].exists(
              keys[i]
          ) && model.expected[PortInterlink][keys[i]].got != 0) begin
        reached++;
      end
    end
    if (reached != 0)
      tb_fail($sformatf("%0d frames reached port 2 while it refused class 0", reached));
  end
endtask

// HR-3: COUPLING FRAMES AT THE LAN MAXIMUM, BOTH DIRECTIONS
task automatic test_coupling_lengths();
  logic [63:0] keys[$];
  hsr_mode(MODE_HSR_PRP_A, 1, 3, 1);

  step("PRP side to the ring");
  for (int tags = 0; tags <= 2; tags++) begin
    for (int wire_len = 1517; wire_len <= 1522; wire_len++) begin
      byte_q_t stored;
      stored = new_frame(ring.prp_mac(0), wire_len - FcsBytes, tags, 3'd0, Broadcast);
      keys.push_back(model.key(pad60(stored)));
      void'(ring.prp_send(stored));
      #(1000.0);
    end
  end
  drain();

  step("ring to the PRP side");
  for (int tags = 0; tags <= 2; tags++) begin
    for (int wire_len = 1517; wire_len <= 1522; wire_len++) begin
      void'(ring.node_send(0, hsr_node_frame(0, wire_len, tags, ring.prp_mac(1))));
      void'(ring.node_send(2, hsr_node_frame(2, wire_len, tags, Broadcast)));
      #(1000.0);
    end
  end

  step("host to both sides");
  for (int wire_len = 1517; wire_len <= 1522; wire_len++) begin
    push_host(new_frame(BoxMac, wire_len - FcsBytes, 0, 3'd0, Broadcast), 4'b0000);
  end
  drain();

  // the PRP frames reach the ring as well: node 0 takes each group frame
  foreach (keys[i]) begin
    if (ring.got_by_node[0].exists(keys[i]) == 0 || ring.got_by_node[0][keys[i]] < 1) begin
      tb_fail($sformatf("PRP frame %0d of 18 at the LAN maximum never reached the ring", i));
    end
  end
endtask

// HR-4: PARTNER REDBOX OR LAN B DOWN
task automatic test_coupling_partner_down();
  logic [63:0] host_keys[$];
  logic [63:0] prp_keys[$];
  int wrong;
  hsr_mode(MODE_HSR_PRP_A, 1, 3, 1);

  step("PRP broadcasts with both LANs up");
  for (int i = 0; i < 40; i++) begin
    byte_q_t stored;
    stored = new_frame(ring.prp_mac(i % 2), random_length(60, 800), 0, 3'd0, Broadcast);
    prp_keys.push_back(model.key(pad60(stored)));
    void'(ring.prp_send(stored));
    #(400.0);
  end
  drain();

  step("LAN B down");
  for (int i = 0; i < 40; i++) begin
    byte_q_t stored;
    stored = new_frame(ring.prp_mac(i % 2), random_length(60, 800), 0, 3'd0, Broadcast);
    prp_keys.push_back(model.key(pad60(stored)));
    void'(ring.prp_send(stored, 1, 0));
    #(400.0);
  end
  drain();

  step("partner RedBox down");
  ring.break_link(ring.partner_at);
  ring.break_link(ring.partner_at + 1);
  for (int i = 0; i < 40; i++) begin
    byte_q_t stored;
    stored = new_frame(BoxMac, random_length(60, 1000), i % 2, 3'd0,
                       i % 2 ? Broadcast : ring.prp_mac(0));
    host_keys.push_back(model.key(pad60(stored)));
    push_host(stored, 4'b0000);
    stored = new_frame(ring.prp_mac(1), random_length(60, 800), 0, 3'd0, Broadcast);
    prp_keys.push_back(model.key(pad60(stored)));
    void'(ring.prp_send(stored, 1, 0));
    #(400.0);
  end
  drain();
  ring.repair_link(ring.partner_at);
  ring.repair_link(ring.partner_at + 1);

  // host frames reach the PRP side through port 2 alone
  hsr_once_at_interlink(host_keys, "host frames with the partner down");

  // the host takes each PRP broadcast once
  wrong = 0;
  foreach (prp_keys[i]) begin
    if (!model.expected[PortHost].exists(
            prp_keys[i]
        ) || model.expected[PortHost][prp_keys[i]].got != 1) begin
      wrong++;
    end
  end
  if (wrong != 0) begin
    tb_fail($sformatf(
            "%0d of %0d PRP broadcasts reached the host other than once", wrong, prp_keys.size()
            ));
  end
endtask

// HR-5: CORE RESET ALONE UNDER RING TRAFFIC
task automatic test_hsr_reset_core(box_mode_e mode);
  logic [31:0] value;
  logic [1:0] resp;
  logic [6:0] written;
  int partner;
  partner = mode_is_coupling(mode) ? 1 : -1;
  written = {3'd3, 2'd0, 2'(mode)};
  hsr_mode(mode, 3, 3, partner);
  hsr_learn_sans(2);

  step("strict ring traffic before the reset");
  hsr_mixed_traffic(30);
  drain();

  // Frames on the ring or in the box across the reset may be lost or come
  // again, and a core reset clears the counters.
  step("traffic into the reset window");
  model.seq_gaps_ok = 1;
  model.check_counters = 0;
  for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 1;
  hsr_mixed_traffic(30, 100, 1);
  port_cycles(50);

  step("core reset alone");
  pulse_reset("core", 20);
  axil.zero_delay = 1;
  axil.write(RegIrqEnable, 32'(1 << int'(IRQ_COMMIT_REFUSED)), resp);
  axil.zero_delay = 0;
  if (resp != 2'b00) tb_fail($sformatf("first write after the core reset: resp %0d", resp));
  wait (!axil.read_busy);
  reg_read(RegIrqEnable, value);
  if (value != 32'(1 << int'(IRQ_COMMIT_REFUSED))) begin
    tb_fail($sformatf("IRQ_ENABLE reads %h after the first write", value));
  end
  model.core_reset();
  hsr_expect_box_mode(written, "after a core reset alone");
  wait_mib_ready();
  wait_usable(4'hF);
  hsr_ring_tolerant();
  drain();
  for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 0;

  step("strict ring traffic after the reset");
  hsr_learn_sans(2);
  hsr_mixed_traffic(40);
  drain();

  step("both resets");
  reg_write(RegIrqEnable, 32'h0);
  fork
    pulse_reset("core", 20);
    pulse_reset("bus", 20);
  join
  model.full_reset();
  ring = null;
  wait_mib_ready();
  hsr_expect_box_mode(7'h10, "after both resets");
  wait_usable(4'hF);
  step("PRP traffic after both resets");
  for (int i = 0; i < 20; i++) begin
    void'(push_pair(210, random_length(64, 1528)));
    push_interlink(210, random_length(64, 1522));
  end
endtask

// A SINGLE RING BREAK ON EITHER SIDE AND ITS REPAIR
task automatic test_hsr_ring_break();
  int frames;
  logic [63:0] keys[$];
  int links[3];
  frames = 400;
  void'($value$plusargs("frames=%d", frames));
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_learn_sans(3);
  // next to port A, between nodes, next to port B
  links = '{3, 1, 0};

  foreach (links[l]) begin
    for (int phase = 0; phase < 3; phase++) begin
      step($sformatf(
           "link %0d %s", links[l], phase == 0 ? "whole" : phase == 1 ? "broken" : "repaired"));
      if (phase == 1) ring.break_link(links[l]);
      if (phase == 2) ring.repair_link(links[l]);
      for (int i = 0; i < frames / 3; i++) begin
        int node;
        byte_q_t stored;
        node = i % 3;
        stored =
            hsr_node_frame(node, random_length(64, 400), 0, i % 2 ? Broadcast : san_mac(i % 3));
        keys.push_back(model.key(pad60(stored)));
        void'(ring.node_send(node, stored));
        if (i % 4 == 0) begin
          push_port(2, new_item(
                    frame_builder::on_wire(san_frame(i % 3, random_length(60, 400), Broadcast))));
        end
      end
      drain();
    end
  end
  hsr_once_at_interlink(keys, "ring frames through breaks");
endtask

// BOTH COUPLING MODES WITH BOTH REDBOXES
task automatic test_coupling();
  string base;
  logic [63:0] prp_unicast_keys[$];
  base = pcap_name;
  for (int lan = 0; lan < 2; lan++) begin
    box_mode_e mode;
    int net;
    mode = lan == 0 ? MODE_HSR_PRP_A : MODE_HSR_PRP_B;
    net  = lan == 0 ? 2 : 5;
    hsr_pcap_restart($sformatf("%s_%s", base, lan == 0 ? "a" : "b"));
    hsr_mode(mode, net, 3, 1);
    hsr_learn_sans(2);

    step($sformatf("%s: PRP nodes, ring nodes, host", mode.name()));
    prp_unicast_keys = {};
    for (int i = 0; i < 60; i++) begin
      int node;
      byte_q_t ring_stored;
      node = i % 2 == 0 ? 0 : 2;
      void'(ring.prp_send(
          new_frame(
              ring.prp_mac(
                  i % 3
              ),
              random_length(
                  60, 1518
              ),
              i % 3,
              3'd0,
              i % 2 ? Broadcast : ring.node_mac(
                  node))
      ));
      ring_stored = hsr_node_frame(node, random_length(64, 1522), i % 3,
                                   i % 3 == 0 ? Broadcast : ring.prp_mac(i % 3));
      if (i % 3 != 0) prp_unicast_keys.push_back(model.key(pad60(ring_stored)));
      void'(ring.node_send(node, ring_stored));
      if (i % 3 == 0)
        push_host(
            new_frame(
            BoxMac, random_length(60, 1518), i % 3, 3'd0, i % 2 ? Broadcast : ring.prp_mac(0)),
            4'b0000);
      if (i % 4 == 0)
        push_port(2, new_item(
                  frame_builder::on_wire(san_frame(i % 2, random_length(60, 1000), Broadcast))));
      #(300.0);
    end
    drain();

    // Every PRP node has sent by now, so the node table holds it marked
    // PRP-side. Its ring unicasts must still leave on port 2, as the partner
    // RedBox holds them back from its own LAN.
    hsr_once_at_interlink(prp_unicast_keys, {mode.name(), ": ring unicasts to PRP nodes"});

    // The port 2 copy of a PRP unicast to ring node 0 comes well before the
    // partner's ring copies. The host does not take it, so it inserts no
    // entry. The partner's copy toward port A then misses at the box, which
    // passes it on and holds it back from port 2. It carries this network's
    // identifier, so it is not counted as a through unicast. The copy toward
    // port B is taken by node 0 before it reaches the box.
    step($sformatf("%s: port 2 copy of a PRP unicast ahead of the partner's copies", mode.name()
         ));
    begin
      longint unsigned through_before;
      longint unsigned discard_before [2];
      longint unsigned discard_after  [2];
      read_box(MIB_THROUGH_UNICAST, through_before);
      read_box(MIB_DUP_DISCARD_A, discard_before[0]);
      read_box(MIB_DUP_DISCARD_B, discard_before[1]);
      for (int i = 0; i < 10; i++) begin
        byte_q_t stored;
        byte_q_t partner_copy;
        logic [15:0] seq;
        stored = new_frame(ring.prp_mac(0), random_length(60, 600), 0, 3'd0, ring.node_mac(0));
        seq = ring.prp_send(stored, 1, 0);
        drain(1000.0);
        partner_copy = add_hsr_tag(stored, {ring.net_id, ring.partner_lan}, seq);
        ring.node_send_raw(ring.partner_at, partner_copy, TowardA);
        ring.node_send_raw(ring.partner_at, partner_copy, TowardB);
        drain(1000.0);
      end
      hsr_expect_mib(box_counter(MIB_THROUGH_UNICAST), through_before, 0, 0,
                     "partner copies of PRP unicasts after their port 2 copies");
      read_box(MIB_DUP_DISCARD_A, discard_after[0]);
      read_box(MIB_DUP_DISCARD_B, discard_after[1]);
      if (discard_after[0] != discard_before[0] || discard_after[1] != discard_before[1]) begin
        tb_fail($sformatf(
                "partner copies of PRP unicasts: %0d + %0d duplicates discarded, expected none",
                discard_after[0] - discard_before[0],
                discard_after[1] - discard_before[1]
                ));
      end
    end

    hsr_pcap_check($sformatf(
                   "--lan %s --net-id %0d --own-src 02:00:00:00:00:01 --prp-src 02:00:00:00:50",
                   lan == 0 ? "A" : "B",
                   net
                   ));
    hsr_back_to_prp();
  end
  hsr_pcap_restart($sformatf("%s_prp", base));
endtask

// RING PASS-THROUGH LATENCY
// A 64-byte frame from ring port A to ring port B, last word in to first
// word out, with nothing else on the ring. The tap samples the last word one
// port A period after the driver's edge that puts it on the pins, and the
// count starts at that edge, as top_latency counts from the driver.
task automatic test_hsr_latency();
  int worst;
  int samples;
  hsr_mode(MODE_HSR_SAN, 1, 3);
  #(20_000.0);
  hsr_tapping = 1;
  worst = -1;
  samples = 0;
  for (int i = 0; i < 16; i++) begin
    byte_q_t stored;
    byte_q_t ring_copy;
    logic [15:0] seq;
    logic [63:0] frame_key;
    stored = hsr_node_frame(2, 64 - HsrTag, 0, i % 2 ? Broadcast : HsrMulticast);
    seq = 16'(1000 + i);
    ring_copy = add_hsr_tag(stored, 4'h0, seq);
    if (ring_copy.size() != 60)
      tb_fail($sformatf("latency frame of %0d bytes", ring_copy.size() + 4));
    frame_key = digest(ring_copy);
    ring.node_send_copy(2, stored, seq, TowardA);
    drain(1000.0);
    if (!hsr_rx_end[0].exists(frame_key)) begin
      tb_fail($sformatf("latency frame %0d never entered ring port A", i));
    end else if (!hsr_tx_start[1].exists(frame_key)) begin
      tb_fail($sformatf("latency frame %0d never left ring port B unchanged", i));
    end else begin
      int cycles;
      cycles = int'((hsr_tx_start[1][frame_key] - (hsr_rx_end[0][frame_key] - LanAPeriod)) /
    PortPeriod + 0.999);
      if (cycles > worst) worst = cycles;
      samples++;
    end
  end
  hsr_tapping = 0;
  if (samples > 0) $display("BNL_MEASURE hsr_ring_latency_port_cycles=%0d", worst);
  if (samples != 16) tb_fail($sformatf("%0d ring latency samples of 16", samples));
  if (worst > 96) tb_fail($sformatf("ring pass-through latency %0d port cycles over 96", worst));
endtask

// PTP EVENT FRAMES ON THE RING
// Each Sync goes round from one node, so the box forwards both copies and
// gives both to port 2. The forwarded copy must carry the residence time
// taken at the pins, start edge in to start edge out.
task automatic test_hsr_ptp();
  logic [63:0] sync_keys[$];
  int wrong;
  int measured;
  real max_error;
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_learn_sans(1);
  #(20_000.0);
  hsr_tapping = 1;
  for (int i = 0; i < 24; i++) begin
    byte_q_t stored;
    int node;
    node   = i % 3;
    stored = new_ptp_sync(ring.node_mac(node), 16'(i), {$urandom_range(255, 0), $urandom()});
    sync_keys.push_back(model.key(pad60(stored)));
    void'(ring.node_send(node, stored));
    if (i % 2 == 0) begin
      void'(ring.node_send(
          (node + 1) % 3, hsr_node_frame((node + 1) % 3, random_length(64, 1522), 0, Broadcast)
      ));
      push_port(2, new_item(
                frame_builder::on_wire(san_frame(0, random_length(60, 1518), Broadcast))));
    end
    #(1500.0);
  end
  drain();
  hsr_tapping = 0;

  step("residence of each forwarded copy");
  measured  = 0;
  max_error = 0.0;
  for (int id = 0; id < 24; id++) begin
    for (int in_port = 0; in_port < 2; in_port++) begin
      real residence;
      real added;
      real error;
      if (!hsr_ptp_in[in_port].exists(id) || !hsr_ptp_out[1-in_port].exists(id)) begin
        tb_fail($sformatf(
                "Sync %0d in on ring port %0d never left the other ring port", id, in_port));
        continue;
      end
      residence = hsr_ptp_out[1-in_port][id].reference - hsr_ptp_in[in_port][id].reference;
      added = real'(longint'(hsr_ptp_out[1-in_port][id].correction -
         hsr_ptp_in[in_port][id].correction)) / 65536.0;
      error = added - residence;
      if (error < 0.0) error = -error;
      if (error > max_error) max_error = error;
      measured++;
      if (error > 6.4) begin
        tb_fail($sformatf(
                "Sync %0d ring port %0d to %0d: added %.3f ns, residence %.3f ns",
                id,
                in_port,
                1 - in_port,
                added,
                residence
                ));
      end
    end
  end
  $display("BNL_INFO %0d forwarded Sync copies measured", measured);
  if (measured > 0) $display("BNL_MEASURE hsr_ptp_max_error_ns=%.3f", max_error);
  if (hsr_ptp_repeats != 0)
    tb_fail($sformatf("%0d Sync copies left a ring port twice", hsr_ptp_repeats));

  // each direction's copy reaches port 2
  wrong = 0;
  foreach (sync_keys[i]) begin
    if (!model.expected[PortInterlink].exists(
            sync_keys[i]
        ) || model.expected[PortInterlink][sync_keys[i]].got != 2) begin
      wrong++;
    end
  end
  if (wrong != 0)
    tb_fail($sformatf("%0d of 24 Sync frames not given to port 2 from each side", wrong));
endtask

// ERRORS ON THE RING
task automatic test_hsr_errors();
  longint unsigned start_value;
  longint unsigned truncated_before;
  byte_q_t stored;
  byte_q_t ring_copy;
  logic [63:0] frame_key;
  xgmii_item item;
  hsr_mode(MODE_HSR_SAN, 1, 3);
  hsr_learn_sans(2);

  step("untagged ring frames");
  read_box(MIB_RING_UNTAGGED_A, start_value);
  for (int i = 0; i < 6; i++) begin
    stored = hsr_node_frame(2, random_length(64, 600), 0, i % 2 ? BoxMac : Broadcast);
    ring.node_send_raw(2, pad60(stored), TowardA);
  end
  drain();
  hsr_expect_mib(box_counter(MIB_RING_UNTAGGED_A), start_value, 6, 6,
                 "untagged frames on port A");
  read_box(MIB_RING_UNTAGGED_B, start_value);
  for (int i = 0; i < 4; i++) begin
    stored = hsr_node_frame(0, random_length(64, 600), i % 2, Broadcast);
    ring.node_send_raw(0, pad60(stored), TowardB);
  end
  drain();
  hsr_expect_mib(box_counter(MIB_RING_UNTAGGED_B), start_value, 4, 4,
                 "untagged frames on port B");

  step("tag size mismatch");
  read_box(MIB_TAG_SIZE_MISMATCH, start_value);
  for (int i = 0; i < 6; i++) begin
    stored = hsr_node_frame(1, random_length(70, 600), i % 3, i % 2 ? BoxMac : Broadcast);
    ring_copy = add_hsr_tag(stored, 4'h0, 16'(500 + i));
    ring_copy[hsr_offset(ring_copy)+3] = ring_copy[hsr_offset(ring_copy)+3] +
        (i % 2 ? 8'd1 : 8'hFF);
    ring.node_send_raw(1, ring_copy, i % 2 ? TowardA : TowardB);
  end
  drain();
  hsr_expect_mib(box_counter(MIB_TAG_SIZE_MISMATCH), start_value, 6, 6, "tag size mismatches");

  step("uncorrectable drop entry");
  reg_write(RegScrubControl, 32'h0);
  commit();
  clear_irqs();
  read_box(MIB_DROP_UNCORRECTABLE, start_value);
  drain();
  arm_injection(MEM_DROP_TABLE, 3, 9, 1);
  model.poison_next_insert = 1;
  stored = hsr_node_frame(0, 200, 0, HsrMulticast);
  frame_key = model.key(pad60(stored));
  void'(ring.node_send(0, stored));
  drain();
  hsr_expect_mib(box_counter(MIB_DROP_UNCORRECTABLE), start_value, 1, 1,
                 "uncorrectable drop entry");
  expect_irq(IRQ_TABLE_UNCORRECTABLE, 1, "uncorrectable drop entry");
  if (!model.expected[PortInterlink].exists(
          frame_key
      ) || model.expected[PortInterlink][frame_key].got < 1 ||
          model.expected[PortInterlink][frame_key].got > 2) begin
    tb_fail("frame of the uncorrectable entry not delivered once or twice");
  end
  reg_write(RegScrubControl, 32'h1);
  commit();

  step("link drop in mid-frame on ring port A");
  read_port_mib(0, MIB_RX_TRUNCATED, truncated_before);
  for (int i = 0; i < 4; i++) begin
    logic [15:0] seq;
    stored = hsr_node_frame(2, 1000, 0, i % 2 ? Broadcast : san_mac(0));
    seq = 16'(700 + i);
    ring.node_send_copy(2, stored, seq, TowardB);
    item = new_item(with_fcs(add_hsr_tag(stored, 4'h0, seq)));
    item.unmodelled = 1;
    item.truncate_at = 400;
    item.fault_words = 4;
    item.idle_words_after = 100;
    push_port(0, item);
    model.count(model.port_mib(0, MIB_RX_TRUNCATED));
    drain();
    wait_usable(4'hF);
  end
  hsr_expect_mib(port_counter(0, int'(MIB_RX_TRUNCATED)), truncated_before, 4, 4,
                 "frames cut on ring port A");

  // The link of ring port A drops while the box sends a long frame on it.
  // That frame ends with a stomped FCS, the frames queued behind it may be
  // flushed, and the ring nodes still get every frame through port B.
  step("link drop in mid-frame while ring port A sends");
  begin
    logic [63:0] keys[$];
    longint unsigned stomped_before;
    longint seen_before;
    int missing;
    read_port_mib(0, MIB_TX_STOMPED, stomped_before);
    model.tolerant_port[0] = 1;
    model.bad_frames_ok[0] = 1;
    seen_before = lan_a_out.frames_seen;
    for (int i = 0; i < 6; i++) begin
      stored = new_frame(BoxMac, 1500 - FcsBytes, 0, 3'd0, Broadcast);
      keys.push_back(model.key(pad60(stored)));
      push_host(stored, 4'b0000);
    end
    while (!(lan_a_out.frames_seen > seen_before && lan_a_out.bytes_in_frame() >= 400)) begin
      @(posedge lan_a_clk);
    end
    lan_a_in.link_fault = 1;
    port_cycles(200);

    // Frames the ring brings meanwhile wait until the port's link is back,
    // because the MAC drops what arrives before it has cleared the fault.
    lan_a_in.paused = 1;
    lan_a_in.link_fault = 0;
    port_cycles(200);
    wait_usable(4'hF);
    lan_a_in.paused = 0;
    drain();
    model.tolerant_port[0] = 0;
    model.bad_frames_ok[0] = 0;
    hsr_expect_mib(port_counter(0, int'(MIB_TX_STOMPED)), stomped_before, 1, 1,
                   "frame cut while ring port A sent it");
    missing = 0;
    foreach (keys[k]) begin
      for (int node = 0; node < ring.nodes; node++) begin
        if (!ring.got_by_node[node].exists(keys[k]) || ring.got_by_node[node][keys[k]] < 1) begin
          missing++;
        end
      end
    end
    if (missing != 0) begin
      tb_fail($sformatf(
              "%0d host frames missed by a ring node after the link drop on port A", missing));
    end
  end
endtask

// SUPERVISION ON THE RING
task automatic test_hsr_supervision();
  logic [127:0] entry;
  bit found;
  logic [31:0] value;
  mac_t named;
  int sup_frames;
  string base;
  base = pcap_name;
  hsr_mode(MODE_HSR_SAN, 1, 4);
  hsr_learn_sans(2);
  hsr_tapping = 1;
  reg_write(RegSupInterval, 32'd1);
  commit();

  step("box and proxied SANs on both ring ports");
  for (int i = 0; i < 40; i++) begin
    void'(ring.node_send(i % 3, hsr_node_frame(i % 3, random_length(64, 300), 0, Broadcast)));
    push_port(2, new_item(
              frame_builder::on_wire(san_frame(i % 2, random_length(60, 300), Broadcast))));
    #(5000.0);
  end
  drain();
  #(150_000.0);
  drain();
  for (int port = 0; port < 2; port++) begin
    mac_t wanted[3];
    wanted = '{BoxMac, san_mac(0), san_mac(1)};
    foreach (wanted[w]) begin
      if (!hsr_sup_sources[port].exists(wanted[w]) || hsr_sup_sources[port][wanted[w]] < 2) begin
        tb_fail($sformatf(
                "ring port %0d: fewer than two supervision frames for %h", port, wanted[w]));
      end
    end
    if (hsr_sup_bad[port] != 0) begin
      tb_fail(
          $sformatf(
          "ring port %0d: %0d supervision frames without TLV1 type 23", port, hsr_sup_bad[port]));
    end
  end
  // at least two rounds of three senders on two ports for the dissector
  sup_frames = 0;
  for (int port = 0; port < 2; port++) begin
    mac_t source;
    if (hsr_sup_sources[port].first(source)) begin
      do sup_frames += hsr_sup_sources[port][source]; while (hsr_sup_sources[port].next(source));
    end
  end
  if (sup_frames < 12) sup_frames = 12;

  step("learning a ring node from its supervision frames");
  named = ring.node_mac(3);
  for (int i = 0; i < 3; i++) begin
    void'(ring.node_send(3, new_supervision(named, named, 8'd23, 16'(i))));
    drain(1000.0);
  end
  node_entry(named, found, entry);
  if (!found) tb_fail("ring node not learned from its supervision frames");
  else if (!entry[95]) tb_fail($sformatf("ring node learned without the DAN bit: %h", entry));

  // A break next to one ring port leaves that port with nothing to receive.
  reg_write(RegSupControl, 32'h0);
  reg_write(RegLifeCheck, 32'd2);
  commit();
  for (int port = 1; port >= 0; port--) begin
    int   link;
    irq_e silent;
    irq_e other;
    irq_e restored;
    link = port == 1 ? 0 : ring.nodes;
    silent = port == 1 ? IRQ_LAN_B_SILENT : IRQ_LAN_A_SILENT;
    other = port == 1 ? IRQ_LAN_A_SILENT : IRQ_LAN_B_SILENT;
    restored = port == 1 ? IRQ_LAN_B_RESTORED : IRQ_LAN_A_RESTORED;
    step($sformatf("silence on ring port %0d", port));
    clear_irqs();
    ring.break_link(link);
    for (int i = 0; i < 30; i++) begin
      void'(ring.node_send(1, hsr_node_frame(1, 200, 0, Broadcast)));
      #(10_000.0);
    end
    drain();
    reg_read(RegLanStatus, value);
    if (value[port] != 1'b1 || value[1-port] != 1'b0) begin
      tb_fail($sformatf("LAN_STATUS %h with only ring port %0d silent", value, port));
    end
    expect_irq(silent, 1, $sformatf("ring port %0d silent", port));
    expect_irq(other, 0, "the other ring port carries traffic");
    ring.repair_link(link);
    for (int i = 0; i < 5; i++) begin
      void'(ring.node_send(1, hsr_node_frame(1, 200, 0, Broadcast)));
      #(2000.0);
    end
    drain();
    expect_irq(restored, 1, $sformatf("ring port %0d back", port));
  end
  reg_write(RegLifeCheck, 32'd30518);
  reg_write(RegSupControl, 32'h1);
  commit();
  hsr_tapping = 0;
  hsr_pcap_check(
      $sformatf(
      "--own-src 02:00:00:00:00:01 --own-src 02:00:00:00:20 --min-supervision %0d", sup_frames));

  // In a coupling mode the box alone also sends a PRP supervision frame on
  // port 2, which carries a trailer.
  step("PRP supervision on port 2 in HSR-PRP-B");
  hsr_pcap_restart({base, "_coupling"});
  hsr_mode(MODE_HSR_PRP_B, 4, 3, 1);
  hsr_learn_sans(1);
  reg_write(RegSupInterval, 32'd1);
  commit();
  for (int i = 0; i < 20; i++) begin
    void'(ring.prp_send(new_frame(ring.prp_mac(0), 100, 0, 3'd0, Broadcast)));
    #(10_000.0);
  end
  drain();
  hsr_pcap_check({
                 "--lan B --net-id 4 --own-src 02:00:00:00:00:01 --prp-src 02:00:00:00:50 ",
                 "--min-port2-supervision 2 --port2-sup-src 02:00:00:00:00:01"
                 });
endtask

// MODE OF A TEST RUN IN EVERY HSR MODE
function automatic box_mode_e hsr_mode_plusarg();
  string name;
  if (!$value$plusargs("box_mode=%s", name)) name = "hsr_san";
  case (name)
    "hsr_san": return MODE_HSR_SAN;
    "hsr_prp_a": return MODE_HSR_PRP_A;
    "hsr_prp_b": return MODE_HSR_PRP_B;
    default: tb_fail($sformatf("+box_mode=%s is none of hsr_san, hsr_prp_a, hsr_prp_b", name));
  endcase
  return MODE_HSR_SAN;
endfunction

// Each frame reached the host exactly once.
function automatic void hsr_once_at_host(logic [63:0] keys[$], string what);
  int wrong;
  wrong = 0;
  foreach (keys[i]) begin
    if (!model.expected[PortHost].exists(keys[i]) || model.expected[PortHost][keys[i]].got != 1)
      wrong++;
  end
  if (wrong != 0) begin
    tb_fail($sformatf(
            "%s: %0d of %0d frames reached the host other than once", what, wrong, keys.size()));
  end
endfunction

// No frame left on a ring port or port 2 since the counts were taken.
function automatic void hsr_nothing_out(int sent[3], string what);
  for (int p = 0; p < 3; p++) begin
    if (model.frames_out[p] != sent[p]) begin
      tb_fail($sformatf("%s: port %0d sent %0d frames", what, p, model.frames_out[p] - sent[p]));
    end
  end
endfunction

// RING FAULTS IN EVERY HSR MODE
// Untagged frames and tags of the wrong size on each ring port reach the
// host as they arrived when they are sent to BOX_MAC, and go nowhere else. A node that stops
// removing its own group frames brings each copy back to the port it first
// arrived on, where it is stopped as a repeat.
task automatic test_hsr_ring_faults(box_mode_e mode);
  longint unsigned start_a;
  longint unsigned start_b;
  longint unsigned start_value;
  logic [63:0] host_keys[$];
  logic [63:0] group_keys[$];
  int out_before[3];
  hsr_mode(mode, 1, 3);

  step("untagged ring frames");
  read_box(MIB_RING_UNTAGGED_A, start_a);
  read_box(MIB_RING_UNTAGGED_B, start_b);
  for (int p = 0; p < 3; p++) out_before[p] = model.frames_out[p];
  for (int i = 0; i < 12; i++) begin
    byte_q_t stored;
    mac_t dst;
    case (i % 4)
      0: dst = BoxMac;
      1: dst = Broadcast;
      2: dst = ring.node_mac((i + 1) % 3);
      default: dst = san_mac(0);
    endcase
    stored = hsr_node_frame(i % 3, random_length(64, 600), i % 3, dst);
    if (dst == BoxMac) host_keys.push_back(model.key(pad60(stored)));
    ring.node_send_raw(i % 3, pad60(stored), i < 8 ? TowardA : TowardB);
    #(200.0);
  end
  drain();
  hsr_expect_mib(box_counter(MIB_RING_UNTAGGED_A), start_a, 8, 8, "untagged frames on port A");
  hsr_expect_mib(box_counter(MIB_RING_UNTAGGED_B), start_b, 4, 4, "untagged frames on port B");
  hsr_once_at_host(host_keys, "untagged frames to BOX_MAC");
  hsr_nothing_out(out_before, "untagged ring frames");

  step("tag size mismatch");
  read_box(MIB_TAG_SIZE_MISMATCH, start_value);
  read_box(MIB_RING_UNTAGGED_A, start_a);
  read_box(MIB_RING_UNTAGGED_B, start_b);
  host_keys.delete();
  for (int p = 0; p < 3; p++) out_before[p] = model.frames_out[p];
  for (int i = 0; i < 8; i++) begin
    byte_q_t stored;
    byte_q_t ring_copy;
    int offset;
    stored = hsr_node_frame(i % 3, random_length(70, 600), i % 3, i % 2 ? BoxMac : Broadcast);
    ring_copy = add_hsr_tag(stored, 4'h0, 16'(900 + i));
    offset = hsr_offset(ring_copy);
    ring_copy[offset+3] = ring_copy[offset+3] + (i % 4 < 2 ? 8'd1 : 8'hFF);
    if (i % 2) host_keys.push_back(model.key(pad60(ring_copy)));
    ring.node_send_raw(i % 3, ring_copy, i < 4 ? TowardA : TowardB);
    #(200.0);
  end
  drain();
  hsr_expect_mib(box_counter(MIB_TAG_SIZE_MISMATCH), start_value, 8, 8, "tag size mismatches");
  hsr_expect_mib(box_counter(MIB_RING_UNTAGGED_A), start_a, 0, 0, "mismatches on port A");
  hsr_expect_mib(box_counter(MIB_RING_UNTAGGED_B), start_b, 0, 0, "mismatches on port B");
  hsr_once_at_host(host_keys, "mismatched frames to BOX_MAC");
  hsr_nothing_out(out_before, "frames with a tag size mismatch");

  // Node 0 passes its own frames on, so every copy makes a second lap and
  // meets the entry that its first arrival on the same port inserted.
  step("node 0 stops removing its group frames");
  read_box(MIB_RING_REPEAT_A, start_a);
  read_box(MIB_RING_REPEAT_B, start_b);
  ring.removes_own[0] = 0;
  for (int i = 0; i < 10; i++) begin
    byte_q_t stored;
    stored = hsr_node_frame(0, random_length(64, 400), i % 3, i % 2 ? Broadcast : HsrMulticast);
    group_keys.push_back(model.key(pad60(stored)));
    void'(ring.node_send(0, stored));
    #(300.0);
  end
  drain();
  ring.removes_own[0] = 1;
  hsr_expect_mib(box_counter(MIB_RING_REPEAT_A), start_a, 10, 10, "repeats on port A");
  hsr_expect_mib(box_counter(MIB_RING_REPEAT_B), start_b, 10, 10, "repeats on port B");
  hsr_once_at_interlink(group_keys, "group frames of the node that stopped removing");
endtask

// FULL DROP TABLE IN EVERY HSR MODE
// Through unicasts between nodes 0 and 2 pass the box once each, so each
// inserts one entry. With RING_HOLD at its maximum every replacement is
// younger than it and counted. No entry expires or is removed during the
// run, so at least the inserts beyond the table size replace an entry, and
// exactly those that left no new valid entry.
// After a pause longer than one tick, RING_HOLD at one tick counts none of
// the entries then replaced.
task automatic hsr_through_inserts(int count);
  logic [63:0] keys[2][$];
  int missed;
  int repeated;
  for (int i = 0; i < count; i++) begin
    byte_q_t stored;
    int node;
    node   = i % 2 == 0 ? 0 : 2;
    stored = hsr_node_frame(node, 64, 0, ring.node_mac(2 - node));
    keys[node/2].push_back(model.key(pad60(stored)));
    void'(ring.node_send(node, stored));
    #(100.0);
  end
  drain();

  // Each unicast reached its node, and port 2 at most once, since it passed
  // the box once. Whether port 2 takes it at all is left to the model.
  missed   = 0;
  repeated = 0;
  for (int side = 0; side < 2; side++) begin
    for (int i = 0; i < keys[side].size(); i++) begin
      if (!ring.got_by_node[2-2*side].exists(keys[side][i])) missed++;
      if (model.expected[PortInterlink].exists(
              keys[side][i]
          ) && model.expected[PortInterlink][keys[side][i]].got > 1)
        repeated++;
    end
  end
  if (missed != 0)
    tb_fail($sformatf("%0d of %0d through unicasts never reached their node", missed, count));
  if (repeated != 0)
    tb_fail($sformatf("%0d of %0d through unicasts reached port 2 twice", repeated, count));
endtask

// Valid drop entries, read by index.
task automatic hsr_live_drop_entries(output int live);
  logic [31:0] value;
  int tries;
  live = 0;
  for (int index = 0; index < DropEntries; index++) begin
    reg_write(RegTableIndex, 32'(index));
    reg_write(RegTableControl, 32'h100 | 32'(TABLE_DROP << 2) | 32'(TABLE_OP_READ));
    tries = 0;
    do begin
      reg_read(RegTableControl, value);
      tries++;
    end while (value[8] && tries < 400);
    if (value[8] || !value[9]) tb_fail($sformatf("drop entry %0d: read never finished", index));
    if (value[11]) tb_fail($sformatf("drop entry %0d read as uncorrectable", index));
    live += int'(value[10]);
  end
endtask

task automatic test_hsr_drop_full(box_mode_e mode);
  int beyond;
  int inserts;
  int live;
  longint unsigned start_value;
  logic [15:0] first_seq;
  logic [127:0] entry;
  bit found;
  beyond  = 256;
  inserts = DropEntries + beyond;
  hsr_mode(mode, 1, 3);
  hsr_write(RegRingHold, 32'hFFFF);
  hsr_commit_expect(0);
  clear_irqs();
  first_seq = ring.node_seq[0];
  read_box(MIB_DROP_EVICTIONS, start_value);

  step($sformatf("%0d inserts with RING_HOLD at its maximum", inserts));
  hsr_through_inserts(inserts);
  hsr_expect_mib(box_counter(MIB_DROP_EVICTIONS), start_value, beyond, inserts,
                 "replacements younger than RING_HOLD");

  // an insert that found no free way replaced an entry, which was counted
  hsr_live_drop_entries(live);
  $display("BNL_INFO %0d inserts left %0d valid drop entries of %0d", inserts, live, DropEntries);
  hsr_expect_mib(box_counter(MIB_DROP_EVICTIONS), start_value, inserts - live, inserts - live,
                 "replacements younger than RING_HOLD, against the valid entries");
  expect_irq(IRQ_DROP_EVICTION, 1, "replacements younger than RING_HOLD");
  table_search(TABLE_DROP, {56'd0, 8'd0, ring.node_seq[0] - 16'd1, ring.node_mac(0)}, found, entry);
  if (!found) tb_fail("the last drop entry of the run is not found");

  step("pause over one tick, then RING_HOLD at one tick");
  #(70000.0);
  hsr_write(RegRingHold, 32'd1);
  hsr_commit_expect(0);
  clear_irqs();
  read_box(MIB_DROP_EVICTIONS, start_value);
  hsr_through_inserts(beyond);
  hsr_expect_mib(box_counter(MIB_DROP_EVICTIONS), start_value, 0, 0,
                 "replacements older than RING_HOLD");
  expect_irq(IRQ_DROP_EVICTION, 0, "replacements older than RING_HOLD");

  // The table was full, so these inserts replaced entries. The first entry
  // of the run is the oldest, which makes it the likeliest victim.
  table_search(TABLE_DROP, {56'd0, 8'd0, first_seq, ring.node_mac(0)}, found, entry);
  if (found) tb_fail("the first drop entry of the run is still there: no replacement seen");
endtask

// PRP SUPERVISION ON PORT 2 WITH BOTH RING LINKS DOWN
// Frames leaving port 2 are taken from its pins while a test taps them, with
// the time of their start character.
bit port2_tapping = 0;
bit port2_tap_busy = 0;
int port2_tap_skip = 0;
byte_q_t port2_tap_data;
realtime port2_tap_start;
byte_q_t port2_sup_frames[$];
realtime port2_sup_starts[$];

always @(posedge interlink_clk) begin
  for (int lane = 0; lane < 8; lane++) begin
    logic [7:0] value;
    value = interlink_txd[8*lane+:8];
    if (!port2_tapping) begin
      port2_tap_busy = 0;
    end else if (!port2_tap_busy) begin
      if (interlink_txc[lane] && value == 8'hFB && (lane == 0 || lane == 4)) begin
        port2_tap_busy  = 1;
        port2_tap_skip  = 7;
        port2_tap_data  = {};
        port2_tap_start = $realtime;
      end
    end else if (port2_tap_skip > 0) begin
      port2_tap_skip--;
    end else if (!interlink_txc[lane]) begin
      port2_tap_data.push_back(value);
    end else begin
      port2_tap_busy = 0;
      if (value == 8'hFD && fcs_good(port2_tap_data)) begin
        byte_q_t stored;
        stored = strip_fcs(port2_tap_data);
        if (is_supervision(stored)) begin
          port2_sup_frames.push_back(stored);
          port2_sup_starts.push_back(port2_tap_start);
        end
      end
    end
  end
end

task automatic test_coupling_sup_ring_down();
  localparam int Interval = 2;  // SUP_INTERVAL, in ticks of 65.536 us
  localparam int Rounds = 4;
  localparam realtime Period = 65_536.0 * Interval;
  localparam realtime Jitter = 500.0;
  longint unsigned sup_tx[2];
  longint unsigned refused[2][2][NumClasses];
  longint ring_seen[2][2];
  logic [31:0] value;
  int tries;
  int count;

  hsr_mode(MODE_HSR_PRP_A, 2, 3, 1);
  reg_write(RegSupControl, 32'h0000_4201);
  reg_write(RegSupInterval, 32'(Interval));
  commit();
  for (int i = 0; i < 4; i++) begin
    void'(ring.prp_send(new_frame(ring.prp_mac(0), 100, 0, 3'd0, Broadcast)));
    #(5000.0);
  end
  drain();

  step("both ring links down, port 2 up");
  lan_a_in.link_fault = 1;
  lan_b_in.link_fault = 1;
  tries = 0;
  do begin
    port_cycles(20);
    reg_read(RegLanStatus, value);
    tries++;
  end while (value[9:8] != 2'b00 && tries < 200);
  if (value[10:8] != 3'b100) begin
    tb_fail($sformatf("LAN status %h with both ring links faulted", value));
  end
  drain();

  ring_seen[0] = '{lan_a_out.frames_seen, lan_b_out.frames_seen};
  read_box(MIB_SUP_TX, sup_tx[0]);
  for (int p = 0; p < 2; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      read_mib(port_counter(p, int'(MIB_ADMIT_DROP_CLASS0) + c), refused[0][p][c]);
    end
  end
  port2_sup_frames.delete();
  port2_sup_starts.delete();
  port2_tapping = 1;
  #(Period * Rounds);
  port2_tapping = 0;
  drain();
  read_box(MIB_SUP_TX, sup_tx[1]);
  for (int p = 0; p < 2; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      read_mib(port_counter(p, int'(MIB_ADMIT_DROP_CLASS0) + c), refused[1][p][c]);
    end
  end
  ring_seen[1] = '{lan_a_out.frames_seen, lan_b_out.frames_seen};

  // one PRP frame of the box per interval, numbered on from the last
  count = port2_sup_frames.size();
  $display("BNL_INFO %0d supervision frames on port 2 in %0d intervals, MIB_SUP_TX rose by %0d",
           count, Rounds, sup_tx[1] - sup_tx[0]);
  if (count < Rounds - 1 || count > Rounds + 1) begin
    tb_fail($sformatf("%0d supervision frames on port 2 in %0d intervals", count, Rounds));
  end
  foreach (port2_sup_frames[i]) begin
    byte_q_t stored;
    byte_q_t body;
    byte_q_t previous;
    stored = port2_sup_frames[i];
    if (i > 0) previous = port2_sup_frames[i-1];
    if (!trailer_valid(stored) || trailer_lan(stored) != 4'hA) begin
      tb_fail($sformatf(
              "port 2 supervision frame %0d without a trailer of LAN A: %s", i, hex(stored)));
      continue;
    end
    body = drop_tail(stored, Trailer);
    if (body.size() != 60 || get_mac(
            body, 0
        ) != {SupPrefix, 8'h42} || get_mac(
            body, 6
        ) != BoxMac || get16(
            body, 12
        ) != Suffix || get16(
            body, 14
        ) != 16'h0001 || body[18] != 8'd20 || body[19] != 8'd6 || get_mac(
            body, 20
        ) != BoxMac || body[26] != 8'd0 || body[27] != 8'd0) begin
      tb_fail($sformatf("port 2 supervision frame %0d malformed: %s", i, hex(stored)));
    end
    if (i == 0) continue;
    if (trailer_seq(stored) != trailer_seq(previous) + 16'd1) begin
      tb_fail($sformatf(
              "port 2 supervision frame %0d: trailer number %0d after %0d",
              i,
              trailer_seq(
                  stored
              ),
              trailer_seq(
                  previous
              )
              ));
    end
    if (get16(body, 16) != get16(previous, 16) + 16'd1) begin
      tb_fail($sformatf(
              "port 2 supervision frame %0d: SupSequenceNumber %0d after %0d",
              i,
              get16(
                  body, 16
              ),
              get16(
                  previous, 16
              )
              ));
    end
    if (port2_sup_starts[i] - port2_sup_starts[i-1] < Period - Jitter
        || port2_sup_starts[i] - port2_sup_starts[i-1] > Period + Jitter) begin
      tb_fail($sformatf(
              "port 2 supervision frames %0d and %0d %0.1f ns apart, %0.1f wanted",
              i - 1,
              i,
              port2_sup_starts[i] - port2_sup_starts[i-1],
              Period
              ));
    end
  end

  // nothing built for the ring, so nothing sent or refused there
  if (sup_tx[1] - sup_tx[0] < longint'(count) || sup_tx[1] - sup_tx[0] > longint'(count) + 1) begin
    tb_fail($sformatf(
            "MIB_SUP_TX rose by %0d for %0d frames on port 2", sup_tx[1] - sup_tx[0], count));
  end
  for (int p = 0; p < 2; p++) begin
    if (ring_seen[1][p] != ring_seen[0][p]) begin
      tb_fail(
          $sformatf(
          "%0d frames left ring port %0d with its link down", ring_seen[1][p] - ring_seen[0][p], p
          ));
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (refused[1][p][c] != refused[0][p][c]) begin
        tb_fail($sformatf(
                "ring port %0d refused %0d frames of class %0d with its link down",
                p,
                refused[1][p][c] - refused[0][p][c],
                c
                ));
      end
    end
  end
  hsr_pcap_check({
                 "--lan A --net-id 2 --own-src 02:00:00:00:00:01 --prp-src 02:00:00:00:50 ",
                 $sformatf(
                     "--min-port2-supervision %0d --port2-sup-src 02:00:00:00:00:01", Rounds - 1
                 )
                 });

  step("ring links back");
  lan_a_in.link_fault = 0;
  lan_b_in.link_fault = 0;
  wait_usable(4'hF);
  reg_write(RegSupControl, 32'h1);
  reg_write(RegSupInterval, 32'd30518);
  commit();
  drain();
endtask

// RING PORTS AND PORT 2 AT LINE RATE
// Ring nodes send 64-byte tagged frames to the SANs behind port 2, and port 2
// sends 64-byte frames to the ring nodes, each a little faster than the line
// rate, so that all three receive ports run back to back at once. A ring
// frame to a proxied SAN is not passed on, so the ring transmit ports carry
// the port 2 frames alone, and port 2 takes one copy of each ring frame. No
// frame may be lost to an ingress FIFO or refused, so the model accounts for
// every frame.
//
// The frames are sent as the test runs and not queued beforehand. With all
// frames queued, each ring port would first send the frames of the node next
// to it, so port 2 would take two first copies per frame time for a third of
// the run and the stimulus, not the box, would fill its queue.
task automatic test_hsr_port_load(box_mode_e mode);
  int frames;
  longint unsigned overflow_before[3];
  longint unsigned overflow[3];
  longint unsigned refused_before[4];
  longint unsigned refused[4];
  longint sent_before[3];
  realtime first_in[3];
  realtime last_in[3];
  int ring_bytes;
  int port2_bytes;
  realtime pace;
  frames = 1500;
  ring_bytes = 64;
  port2_bytes = 64;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("ring_bytes=%d", ring_bytes));
  pace = 0.98 * realtime'(port2_bytes + WireOverhead) * ByteTime;
  if (mode == MODE_HSR_SAN) hsr_mode(mode, 1, 3);
  else hsr_mode(mode, 1, 3, 1);
  hsr_learn_sans(3);
  for (int p = 0; p < 3; p++) read_port_mib(p, MIB_RX_OVERFLOW, overflow_before[p]);
  for (int p = 0; p < 4; p++) read_admit_drops(p, refused_before[p]);

  step($sformatf("%s: %0d shortest frames on each ring port and port 2", mode.name(), frames));
  sent_before[0] = lan_a_in.frames_sent;
  sent_before[1] = lan_b_in.frames_sent;
  sent_before[2] = interlink_in.frames_sent;
  fork
    for (int i = 0; i < frames; i++) begin
      int node;
      node = i % ring.nodes;
      void'(ring.node_send(node, hsr_node_frame(node, ring_bytes - 6, 0, san_mac(i % 3))));
      if (mode == MODE_HSR_SAN) begin
        push_port(2, new_item(frame_builder::on_wire(san_frame(i % 3, 60, ring.node_mac(node)))));
      end else begin
        void'(ring.prp_send(new_frame(ring.prp_mac(0), 60 - Trailer, 0, 3'd0, ring.node_mac(node)),
                            1, 0));
      end
      #(pace);
    end
    begin
      wait (lan_a_in.frames_sent > sent_before[0]);
      first_in[0] = $realtime;
      wait (lan_a_in.frames_sent >= sent_before[0] + longint'(frames));
      last_in[0] = $realtime;
    end
    begin
      wait (lan_b_in.frames_sent > sent_before[1]);
      first_in[1] = $realtime;
      wait (lan_b_in.frames_sent >= sent_before[1] + longint'(frames));
      last_in[1] = $realtime;
    end
    begin
      wait (interlink_in.frames_sent > sent_before[2]);
      first_in[2] = $realtime;
      wait (interlink_in.frames_sent >= sent_before[2] + longint'(frames));
      last_in[2] = $realtime;
    end
  join
  drain();

  step("overflow, refusals and receive rates");
  begin
    longint sent[3];
    real load[3];
    sent[0] = lan_a_in.frames_sent - sent_before[0];
    sent[1] = lan_b_in.frames_sent - sent_before[1];
    sent[2] = interlink_in.frames_sent - sent_before[2];
    for (int p = 0; p < 3; p++) begin
      load[p] = real'(frames - 1) * real'((p < 2 ? ring_bytes : port2_bytes) + WireOverhead) *
          ByteTime / (last_in[p] - first_in[p]);
      if (sent[p] < longint'(frames)) begin
        tb_fail($sformatf("port %0d sent %0d frames into the box, %0d expected", p, sent[p], frames
                ));
      end
    end
    $display("BNL_MEASURE hsr_port_load_%s_receive_load=%0.3f,%0.3f,%0.3f", mode.name(), load[0],
             load[1], load[2]);
    if (load[0] < 0.95 || load[1] < 0.95 || load[2] < 0.95) begin
      tb_fail($sformatf(
              "receive load %0.3f, %0.3f, %0.3f of line rate, not back to back",
              load[0],
              load[1],
              load[2]
              ));
    end
  end
  for (int p = 0; p < 3; p++) read_port_mib(p, MIB_RX_OVERFLOW, overflow[p]);
  for (int p = 0; p < 4; p++) read_admit_drops(p, refused[p]);
  $display("BNL_MEASURE hsr_port_load_%s_rx_overflow=%0d,%0d,%0d", mode.name(),
           overflow[0] - overflow_before[0], overflow[1] - overflow_before[1],
           overflow[2] - overflow_before[2]);
  for (int p = 0; p < 3; p++) begin
    if (overflow[p] != overflow_before[p]) begin
      tb_fail($sformatf(
              "port %0d lost %0d frames to ingress overflow", p, overflow[p] - overflow_before[p]));
    end
  end
  for (int p = 0; p < 4; p++) begin
    if (refused[p] != refused_before[p]) begin
      tb_fail($sformatf("port %0d refused %0d frames", p, refused[p] - refused_before[p]));
    end
  end
endtask

// HOST REFUSES THE PORT 2 COPY OF A PRP FRAME
// With every host class at threshold 0 the host refuses the port 2 copies
// of PRP broadcasts, so no drop entry is inserted and the partner's ring
// copy of each, sent once the thresholds are back, must reach the host.
// Then the host holds its stream instead: the port 2 copy is admitted and
// queued, so the ring copy meets its entry and the host takes the port 2
// copy alone once it reads again.
task automatic test_coupling_host_refusal();
  logic [31:0] thresholds[NumClasses];
  byte_q_t frames[$];
  logic [15:0] seqs[$];
  logic [63:0] keys[$];
  longint unsigned refused_before;
  longint unsigned refused;
  int taken_before;
  int count;
  count = 12;
  void'($value$plusargs("frames=%d", count));
  hsr_mode(MODE_HSR_PRP_A, 1, 3, 1);

  step("host thresholds at 0");
  for (int c = 0; c < NumClasses; c++) begin
    reg_read(RegThresholdBase + 16'(32 * PortHost + 4 * c), thresholds[c]);
    reg_write(RegThresholdBase + 16'(32 * PortHost + 4 * c), 32'd0);
  end
  commit();
  port_cycles(20);
  model.host_refuses = 1;
  read_admit_drops(PortHost, refused_before);

  step("port 2 copies of PRP broadcasts, refused by the host");
  for (int i = 0; i < count; i++) begin
    byte_q_t stored;
    stored = new_frame(ring.prp_mac(i % 2), random_length(60, 600), i % 3, 3'd0, Broadcast);
    frames.push_back(stored);
    keys.push_back(model.key(pad60(stored)));
    seqs.push_back(ring.prp_send(stored, 1, 0));
    #(400.0);
  end
  drain();
  read_admit_drops(PortHost, refused);
  if (refused - refused_before != longint'(count)) begin
    tb_fail($sformatf(
            "the host refused %0d port 2 copies, %0d expected", refused - refused_before, count));
  end

  step("thresholds back, then the partner's ring copies");
  for (int c = 0; c < NumClasses; c++) begin
    reg_write(RegThresholdBase + 16'(32 * PortHost + 4 * c), thresholds[c]);
  end
  commit();
  port_cycles(20);
  model.host_refuses = 0;
  foreach (frames[i]) begin
    byte_q_t partner_copy;
    partner_copy = add_hsr_tag(frames[i], {ring.net_id, ring.partner_lan}, seqs[i]);
    ring.node_send_raw(ring.partner_at, partner_copy, TowardA);
    ring.node_send_raw(ring.partner_at, partner_copy, TowardB);
    #(400.0);
  end
  drain();
  foreach (keys[i]) begin
    if (!model.expected[PortHost].exists(keys[i])) begin
      tb_fail($sformatf("PRP broadcast %0d: the model expects no ring copy at the host", i));
    end else if (model.expected[PortHost][keys[i]].got != 1) begin
      tb_fail($sformatf(
              "PRP broadcast %0d reached the host %0d times, once expected",
              i,
              model.expected[PortHost][keys[i]].got
              ));
    end
  end

  step("host holds its stream while both copies arrive");
  frames.delete();
  keys.delete();
  host_out.ready_percent = 0;
  read_admit_drops(PortHost, refused_before);
  taken_before = model.frames_out[PortHost] + host_out.packets.size();
  for (int i = 0; i < count; i++) begin
    byte_q_t stored;
    logic [15:0] seq;
    stored = new_frame(ring.prp_mac(i % 2), random_length(60, 600), i % 3, 3'd0, Broadcast);
    keys.push_back(model.key(pad60(stored)));
    seq = ring.prp_send(stored, 1, 0);
    drain(1000.0);
    ring.node_send_raw(ring.partner_at, add_hsr_tag(stored, {ring.net_id, ring.partner_lan}, seq),
                       TowardA);
    ring.node_send_raw(ring.partner_at, add_hsr_tag(stored, {ring.net_id, ring.partner_lan}, seq),
                       TowardB);
    #(400.0);
  end
  #(4000.0);
  if (model.frames_out[PortHost] + host_out.packets.size() != taken_before) begin
    tb_fail("the host took frames while it held its stream");
  end
  host_out.ready_percent = 70;
  drain();
  read_admit_drops(PortHost, refused);
  if (refused != refused_before) begin
    tb_fail($sformatf("the host refused %0d frames while it held", refused - refused_before));
  end
  foreach (keys[i]) begin
    if (!model.expected[PortHost].exists(
            keys[i]
        ) || model.expected[PortHost][keys[i]].got != 1) begin
      tb_fail($sformatf("PRP broadcast %0d held at the host did not reach it exactly once", i));
    end
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
