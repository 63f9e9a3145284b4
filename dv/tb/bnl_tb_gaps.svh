// Port enable, table, sequence-number, commit and audit tests of the
// top-level testbench.
// Register reads return whole words, of which a test checks some fields.
/* verilator lint_off UNUSEDSIGNAL */

// SHARED STEPS
task automatic set_port_enable(logic [3:0] mask);
  reg_write(RegPortEnable, 32'(mask));
  commit();
endtask

// Sequence numbers on the LANs of one source's frames, in the order given.
function automatic void lan_numbers(mac_t source, output logic [15:0] numbers[$]);
  numbers.delete();
  if (!model.source_order.exists(source)) return;
  for (int i = 0; i < model.source_order[source].size(); i++) begin
    logic [63:0] digest_value;
    digest_value = model.source_order[source][i];
    if (model.lan_seq[0].exists(digest_value)) numbers.push_back(model.lan_seq[0][digest_value]);
    else if (model.lan_seq[1].exists(digest_value))
      numbers.push_back(model.lan_seq[1][digest_value]);
  end
endfunction

// A supervision frame as a DAN sends it, without trailer or FCS.
function automatic byte_q_t new_supervision(mac_t source, mac_t named, logic [7:0] tlv_type,
                                            logic [15:0] sup_number);
  byte_q_t frame;
  mac_t destination;
  destination = {SupPrefix, 8'h00};
  for (int i = 5; i >= 0; i--) frame.push_back(destination[8*i+:8]);
  for (int i = 5; i >= 0; i--) frame.push_back(source[8*i+:8]);
  frame.push_back(Suffix[15:8]);
  frame.push_back(Suffix[7:0]);
  frame.push_back(8'h00);
  frame.push_back(8'h01);
  frame.push_back(sup_number[15:8]);
  frame.push_back(sup_number[7:0]);
  frame.push_back(tlv_type);
  frame.push_back(8'd6);
  for (int i = 5; i >= 0; i--) frame.push_back(named[8*i+:8]);
  frame.push_back(8'd0);
  frame.push_back(8'd0);
  return pad60(frame);
endfunction

task automatic node_entry(mac_t source, output bit found, output logic [127:0] entry);
  bit error;
  table_access(TABLE_NODE, TABLE_OP_SEARCH, 0, {80'd0, source}, found, error, entry);
  if (error) tb_fail($sformatf("node search for %h met an uncorrectable entry", source));
endtask

task automatic proxy_entry(mac_t source, output bit found, output int index,
                           output logic [127:0] entry);
  bit error;
  logic [31:0] value;
  table_access(TABLE_PROXY, TABLE_OP_SEARCH, 0, {80'd0, source}, found, error, entry);
  if (error) tb_fail($sformatf("proxy search for %h met an uncorrectable entry", source));
  reg_read(RegTableIndex, value);
  index = int'(value[15:0]);
endtask

// PORT DISABLED WHILE IT SENDS
// Long host frames build a queue at one XGMII port, and software disables
// the port in the middle of one of them. That frame must finish with a good
// FCS and the rest of the queue must be flushed. Frames that reach the port
// while it is disabled are dropped at its MAC, and frames given to it
// meanwhile are refused. The other ports must lose nothing, and the port
// must carry traffic both ways once enabled again. In the shared form the
// host frames go to both LANs, so LAN B must send every one of them while
// LAN A gives up its claims.

// Transmit monitor of an XGMII port, by number
function automatic longint out_seen(int port);
  case (port)
    0: return lan_a_out.frames_seen;
    1: return lan_b_out.frames_seen;
    default: return interlink_out.frames_seen;
  endcase
endfunction

function automatic int out_bytes(int port);
  case (port)
    0: return lan_a_out.bytes_in_frame();
    1: return lan_b_out.bytes_in_frame();
    default: return interlink_out.bytes_in_frame();
  endcase
endfunction

function automatic void out_keep_log(int port, bit keep);
  case (port)
    0: lan_a_out.keep_log = keep;
    1: lan_b_out.keep_log = keep;
    default: interlink_out.keep_log = keep;
  endcase
endfunction

function automatic void out_log(int port, output xgmii_item items[$], output int bad_count);
  case (port)
    0: begin
      items = lan_a_out.log;
      bad_count = lan_a_out.bad_items.size();
    end
    1: begin
      items = lan_b_out.log;
      bad_count = lan_b_out.bad_items.size();
    end
    default: begin
      items = interlink_out.log;
      bad_count = interlink_out.bad_items.size();
    end
  endcase
endfunction

// A frame arriving at a disabled port, which its MAC must drop. The other
// LAN's copy of a LAN frame is given as usual.
function automatic void push_to_disabled(int port, int node, int wire_len);
  byte_q_t stored;
  xgmii_item item;
  logic [15:0] seq;
  if (port == 2) begin
    stored = new_frame(san_mac(node), wire_len - FcsBytes);
    item = new_item(with_fcs(stored));
    item.unmodelled = 1;
    push_port(2, item);
    return;
  end
  seq = next_seq.exists(node) ? next_seq[node] : 16'd0;
  next_seq[node] = seq + 16'd1;
  stored = new_frame(dan_mac(node), wire_len - FcsBytes - Trailer);
  item = new_item(with_fcs(add_trailer(stored, seq, port == 0 ? 4'hA : 4'hB)));
  item.unmodelled = 1;
  push_port(port, item);
  push_port(1 - port, new_item(with_fcs(add_trailer(stored, seq, port == 0 ? 4'hB : 4'hA))));
endfunction

// Frames that the disabled port must refuse. The interlink gets LAN A
// frames alone, so that each is refused once.
function automatic void push_for_disabled(int port, int node, int wire_len);
  if (port == 2) void'(push_pair(node, wire_len, 0, 1, 0));
  else push_interlink(node, wire_len);
endfunction

task automatic test_port_disable(int port, bit shared);
  localparam int Queued = 12;
  localparam int QueuedWireLen = 1500;  // with FCS, before any trailer
  localparam int SentBytes = 400;  // bytes of the frame on the wire at the disable
  localparam int Arriving = 15;
  localparam int GivenWhileDisabled = 20;
  string names[3];
  logic [3:0] mask;
  logic [3:0] enabled;
  longint unsigned flushed_before[3];
  longint unsigned flushed_after[3];
  longint unsigned stomped_before[3];
  longint unsigned stomped_after[3];
  longint unsigned disabled_before;
  longint unsigned disabled_after;
  longint unsigned refused_before;
  longint unsigned refused_after;
  longint seen_before;
  int sent_before;
  int bad_before[3];
  int sent_whole;  // frames finished before the one on the wire
  int sent;
  int baseline;
  int log_start;
  int bad_count;
  xgmii_item items[$];
  logic [31:0] status;

  names = '{"LAN A", "LAN B", "interlink"};
  mask = port == 2 ? 4'b0100 : shared ? 4'b0011 : 4'(1 << port);
  enabled = 4'b1111;
  enabled[port] = 1'b0;

  step("traffic before the disable");
  for (int i = 0; i < 20; i++) begin
    push_interlink(200, random_length(64, 1522));
    void'(push_pair(200, random_length(64, 1528)));
  end
  drain();
  read_cells(baseline);
  clear_irqs();
  for (int p = 0; p < 3; p++) begin
    read_port_mib(p, MIB_FLUSHED, flushed_before[p]);
    read_port_mib(p, MIB_TX_STOMPED, stomped_before[p]);
    bad_before[p] = model.bad_out[p];
  end
  read_port_mib(port, MIB_RX_DISABLED, disabled_before);
  read_mib(port_counter(port, int'(MIB_ADMIT_DROP_CLASS0)), refused_before);
  sent_before = model.frames_out[port];
  seen_before = out_seen(port);
  out_log(port, items, bad_count);
  log_start = items.size();
  out_keep_log(port, 1);

  step({names[port], " backlog of long frames"});
  model.tolerant_port[port] = 1;
  host_in.gap_percent = 0;
  for (int i = 0; i < Queued; i++) begin
    push_host(new_frame(san_mac(201), QueuedWireLen - FcsBytes), mask);
  end
  if (port != 2) begin
    for (int i = 0; i < 60; i++) begin
      void'(push_pair(202, random_length(64, 400), 0, port == 1, port == 0));
    end
  end else begin
    for (int i = 0; i < 20; i++)
    push_host(new_frame(san_mac(209), random_length(60, 400)), 4'b0011);
  end
  while (!host_in.idle()) @(posedge clk_core);
  #(1000.0);
  sent_whole = int'(out_seen(port) - seen_before) + 1;
  while (!(out_seen(
      port
  ) == seen_before + sent_whole && out_bytes(
      port
  ) >= SentBytes)) begin
    @(posedge clk_core);
  end
  host_in.gap_percent = 20;
  if (sent_whole + 2 > Queued) begin
    tb_fail($sformatf("%s sent %0d frames before the disable", names[port], sent_whole));
  end

  step({names[port], " disabled"});
  set_port_enable(enabled);
  $display("BNL_INFO %s disabled with %0d bytes of frame %0d on the wire", names[port], out_bytes(
           port), sent_whole);
  port_cycles(30);
  reg_read(RegLanStatus, status);
  if (status[8+port]) begin
    tb_fail($sformatf("%s usable while disabled, LAN status %h", names[port], status));
  end

  step({"frames while ", names[port], " is disabled"});
  for (int i = 0; i < Arriving; i++) push_to_disabled(port, 203, random_length(64, 600));
  model.count(model.port_mib(port, MIB_RX_DISABLED), longint'(Arriving));
  for (int i = 0; i < GivenWhileDisabled; i++)
    push_for_disabled(port, 204, random_length(64, 1500));
  drain();
  out_keep_log(port, 0);

  step("frame on the wire and the flush");
  for (int p = 0; p < 3; p++) begin
    read_port_mib(p, MIB_FLUSHED, flushed_after[p]);
    read_port_mib(p, MIB_TX_STOMPED, stomped_after[p]);
  end
  read_port_mib(port, MIB_RX_DISABLED, disabled_after);
  read_mib(port_counter(port, int'(MIB_ADMIT_DROP_CLASS0)), refused_after);
  sent = model.frames_out[port] - sent_before;
  $display("BNL_INFO %s sent %0d of %0d whole, flushed %0d, refused %0d, dropped %0d at its MAC",
           names[port], sent, Queued, flushed_after[port] - flushed_before[port],
           refused_after - refused_before, disabled_after - disabled_before);
  out_log(port, items, bad_count);
  if (model.bad_out[port] != bad_before[port] || bad_count != 0) begin
    tb_fail($sformatf("%s sent a bad frame after it was disabled", names[port]));
  end
  if (items.size() < log_start + sent_whole + 1) begin
    tb_fail("the frame on the wire at the disable never ended");
  end else begin
    xgmii_item last;
    last = items[log_start+sent_whole];
    if (!last.fcs_ok || last.code_error ||
        last.data.size() != QueuedWireLen + (port == 2 ? 0 : Trailer)) begin
      tb_fail($sformatf(
              "frame on the wire at the disable ended with %0d bytes, fcs %0d, code error %0d",
              last.data.size(),
              last.fcs_ok,
              last.code_error
              ));
    end
  end
  if (sent != sent_whole + 1) begin
    tb_fail($sformatf(
            "%s sent %0d frames whole, %0d expected (the one on the wire at the disable)",
            names[port],
            sent,
            sent_whole + 1
            ));
  end
  if (flushed_after[port] - flushed_before[port] != longint'(Queued - sent_whole - 1)) begin
    tb_fail($sformatf(
            "%s MIB_FLUSHED rose by %0d, %0d frames were queued behind the one on the wire",
            names[port],
            flushed_after[port] - flushed_before[port],
            Queued - sent_whole - 1
            ));
  end
  for (int p = 0; p < 3; p++) begin
    if (stomped_after[p] != stomped_before[p]) tb_fail($sformatf("%s stomped a frame", names[p]));
    if (p != port && flushed_after[p] != flushed_before[p]) begin
      tb_fail($sformatf("%s flushed a frame", names[p]));
    end
  end
  if (disabled_after - disabled_before != longint'(Arriving)) begin
    tb_fail($sformatf(
            "%s MIB_RX_DISABLED rose by %0d, %0d frames arrived",
            names[port],
            disabled_after - disabled_before,
            Arriving
            ));
  end
  if (refused_after - refused_before != longint'(GivenWhileDisabled)) begin
    tb_fail($sformatf(
            "%s refused %0d of the %0d frames given while disabled",
            names[port],
            refused_after - refused_before,
            GivenWhileDisabled
            ));
  end
  expect_irq(IRQ_LINK_CHANGE, 1, "port disable");
  wait_cells_back(baseline, "port disable");

  step({names[port], " enabled again"});
  set_port_enable(4'b1111);
  wait_usable(4'hF);
  port_cycles(20);
  model.tolerant_port[port] = 0;
  for (int i = 0; i < 20; i++) begin
    push_interlink(205, random_length(64, 1522));
    push_host(new_frame(san_mac(206), random_length(60, 1400)), mask);
    void'(push_pair(207, random_length(64, 1528)));
  end
  for (int i = 0; i < 10; i++)
    void'(push_pair(208, random_length(64, 600), 0, port != 1, port != 0));
endtask

// PORT DISABLED FOR A MOMENT
// LAN A is disabled and enabled again by two commits back to back while it
// sends from a queue of frames shared with LAN B. Each queued frame must be
// either sent whole or counted as flushed, never both and never cut, and
// LAN B must send all of them. The frames given once LAN A is usable again
// must all be sent.
task automatic test_port_disable_brief();
  localparam int Queued = 12;
  localparam int QueuedWireLen = 1500;
  longint unsigned flushed_before;
  longint unsigned flushed_after;
  longint seen_before;
  int sent_before;
  int sent;
  int baseline;

  step("traffic before the disable");
  for (int i = 0; i < 10; i++) begin
    push_interlink(240, random_length(64, 1522));
    void'(push_pair(240, random_length(64, 1528)));
  end
  drain();
  read_cells(baseline);
  read_port_mib(0, MIB_FLUSHED, flushed_before);
  sent_before = model.frames_out[0];
  seen_before = lan_a_out.frames_seen;

  step("LAN A and LAN B backlog of long frames");
  model.tolerant_port[0] = 1;
  host_in.gap_percent = 0;
  for (int i = 0; i < Queued; i++) begin
    push_host(new_frame(san_mac(241), QueuedWireLen - FcsBytes), 4'b0011);
  end
  while (!host_in.idle()) @(posedge clk_core);
  while (!(lan_a_out.frames_seen >= seen_before + 2 && lan_a_out.bytes_in_frame() >= 700)) begin
    @(posedge lan_a_clk);
  end
  host_in.gap_percent = 20;

  step("LAN A disabled and enabled again");
  set_port_enable(4'b1110);
  set_port_enable(4'b1111);
  drain();
  read_port_mib(0, MIB_FLUSHED, flushed_after);
  sent = model.frames_out[0] - sent_before;
  $display("BNL_INFO LAN A sent %0d and flushed %0d of %0d queued", sent,
           flushed_after - flushed_before, Queued);
  if (longint'(sent) + flushed_after - flushed_before != longint'(Queued)) begin
    tb_fail($sformatf(
            "LAN A sent %0d and flushed %0d of %0d queued frames",
            sent,
            flushed_after - flushed_before,
            Queued
            ));
  end
  if (sent < 3) tb_fail("LAN A did not finish the frame on the wire");
  wait_cells_back(baseline, "brief disable");

  step("traffic after the enable");
  wait_usable(4'hF);
  model.tolerant_port[0] = 0;
  for (int i = 0; i < 30; i++) begin
    push_interlink(242, random_length(64, 1522));
    push_host(new_frame(san_mac(243), random_length(60, 1400)), 4'b0001);
    void'(push_pair(244, random_length(64, 1528)));
  end
endtask

// PORT DISABLED AND ENABLED WHILE IT RECEIVES
// LAN A receives long frames, LAN B their copies three frames later. In one
// round software disables LAN A in the middle of a frame, in the other it
// enables LAN A in the middle of one. The frame caught by the change may be
// received or dropped, but whole: each LAN A frame must be counted once, as
// received or as disabled, and never as an error, each one received must
// make its LAN B copy a discard, and every frame must reach the interlink
// once whichever copy carries it.
task automatic wait_lan_a_receiving(int bytes);
  while (!(lan_a_in.in_frame && lan_a_in.frame_symbols_out > bytes)) @(posedge lan_a_clk);
endtask

task automatic receive_round(string what, logic [3:0] mask_at_change);
  localparam int Frames = 12;
  localparam int Changed = 6;  // frame in mid-reception at the change
  mib_port_e errors[5];
  longint unsigned errors_before[5];
  longint unsigned errors_after[5];
  longint unsigned received[2];
  longint unsigned disabled[2];
  longint unsigned discarded[2];
  logic [63:0] digests[$];
  longint start;

  errors = '{
      MIB_RX_FCS_ERRORS,
      MIB_RX_RUNTS,
      MIB_RX_CODE_ERRORS,
      MIB_RX_TRUNCATED,
      MIB_RX_OVERSIZE
  };
  foreach (errors[i]) read_port_mib(0, errors[i], errors_before[i]);
  read_port_mib(0, MIB_RX_FRAMES, received[0]);
  read_port_mib(0, MIB_RX_DISABLED, disabled[0]);
  read_box(MIB_DUP_DISCARD_B, discarded[0]);

  step({"long frames on LAN A, ", what});
  lan_b_in.paused = 1;
  start = lan_a_in.frames_sent;
  for (int i = 0; i < Frames; i++) begin
    byte_q_t stored;
    logic [15:0] seq;
    seq = next_seq.exists(250) ? next_seq[250] : 16'd0;
    next_seq[250] = seq + 16'd1;
    stored = new_frame(dan_mac(250), random_length(1000, 1522) - FcsBytes - Trailer);
    push_port(0, new_item(with_fcs(add_trailer(stored, seq, 4'hA)), 1));
    push_port(1, new_item(with_fcs(add_trailer(stored, seq, 4'hB))));
    digests.push_back(model.key(pad60(stored)));
  end
  wait_sent(0, start + 3);
  lan_b_in.paused = 0;
  wait_sent(0, start + Changed);
  wait_lan_a_receiving(500);
  set_port_enable(mask_at_change);
  drain();

  foreach (errors[i]) begin
    read_port_mib(0, errors[i], errors_after[i]);
    if (errors_after[i] != errors_before[i]) begin
      tb_fail($sformatf(
              "%s: LAN A %s rose by %0d", what, errors[i].name(), errors_after[i] - errors_before[i]
              ));
    end
  end
  read_port_mib(0, MIB_RX_FRAMES, received[1]);
  read_port_mib(0, MIB_RX_DISABLED, disabled[1]);
  read_box(MIB_DUP_DISCARD_B, discarded[1]);
  $display("BNL_INFO %s: LAN A received %0d and dropped %0d of %0d, LAN B copies discarded %0d",
           what, received[1] - received[0], disabled[1] - disabled[0], Frames,
           discarded[1] - discarded[0]);
  if (received[1] - received[0] + disabled[1] - disabled[0] != longint'(Frames)) begin
    tb_fail($sformatf("%s: LAN A frames not counted once each as received or disabled", what));
  end
  if (discarded[1] - discarded[0] != received[1] - received[0]) begin
    tb_fail($sformatf(
            "%s: %0d LAN B copies discarded for %0d LAN A copies received",
            what,
            discarded[1] - discarded[0],
            received[1] - received[0]
            ));
  end
  foreach (digests[i]) begin
    int got;
    got = model.expected[2].exists(digests[i]) ? model.expected[2][digests[i]].got : 0;
    if (got != 1) begin
      tb_fail($sformatf("%s: frame %0d reached the interlink %0d times", what, i, got));
    end
  end
endtask

// The interlink form, with any register change: its frames go to both LANs,
// so a frame counted as received must be sent on LAN A.
task automatic wait_interlink_receiving(int bytes);
  while (!(interlink_in.in_frame && interlink_in.frame_symbols_out > bytes)) begin
    @(posedge interlink_clk);
  end
endtask

task automatic interlink_receive_round(string what, logic [AxilAddrW-1:0] register, int value,
                                       mib_port_e drop_counter = MIB_RX_DISABLED);
  localparam int Frames = 12;
  localparam int Changed = 6;
  longint unsigned received[2];
  longint unsigned disabled[2];
  longint unsigned refused[2];
  int sent_before;
  int sent;
  longint start;

  read_port_mib(2, MIB_RX_FRAMES, received[0]);
  read_port_mib(2, drop_counter, disabled[0]);
  read_admit_drops(0, refused[0]);
  sent_before = model.frames_out[0];

  step({"long frames on the interlink, ", what});
  start = interlink_in.frames_sent;
  for (int i = 0; i < Frames; i++) push_interlink(251, random_length(1000, 1522), 0, 1);
  wait_sent(2, start + Changed);
  wait_interlink_receiving(500);
  reg_write(register, 32'(value));
  commit();
  drain();

  read_port_mib(2, MIB_RX_FRAMES, received[1]);
  read_port_mib(2, drop_counter, disabled[1]);
  read_admit_drops(0, refused[1]);
  sent = model.frames_out[0] - sent_before;
  $display("BNL_INFO %s: interlink received %0d and dropped %0d of %0d, LAN A sent %0d%s", what,
           received[1] - received[0], disabled[1] - disabled[0], Frames, sent,
           $sformatf(" and refused %0d", refused[1] - refused[0]));
  if (received[1] - received[0] + disabled[1] - disabled[0] != longint'(Frames)) begin
    tb_fail($sformatf("%s: interlink frames not counted once each as received or dropped", what));
  end
  if (longint'(sent) + refused[1] - refused[0] != received[1] - received[0]) begin
    tb_fail($sformatf(
            "%s: LAN A sent %0d and refused %0d of %0d interlink frames received",
            what,
            sent,
            refused[1] - refused[0],
            received[1] - received[0]
            ));
  end
endtask

task automatic test_port_disable_receive();
  model.check_counters = 0;
  receive_round("disabled in mid-frame", 4'b1110);
  receive_round("enabled in mid-frame", 4'b1111);
  interlink_receive_round("interlink disabled in mid-frame", RegPortEnable, 4'b1011);
  interlink_receive_round("interlink enabled in mid-frame", RegPortEnable, 4'b1111);
endtask

// MAXIMUM LENGTH COMMITTED WHILE THE INTERLINK RECEIVES
// The same rounds with the interlink's MAX_LEN lowered to 900 bytes in the
// middle of a frame of 1,000 bytes or more, and raised again in the middle of
// a later one. A frame caught by the change may be received or dropped as
// oversize, and every frame must be counted once either way.
task automatic test_commit_max_len();
  longint unsigned oversize[2];
  model.check_counters = 0;
  interlink_receive_round("maximum length lowered in mid-frame", RegMaxLenBase + 8, 900,
                          MIB_RX_OVERSIZE);
  interlink_receive_round("maximum length raised in mid-frame", RegMaxLenBase + 8, 1522,
                          MIB_RX_OVERSIZE);

  // A value above the interlink default acts as the default in PRP mode.
  step("interlink maximum written above its default");
  read_port_mib(2, MIB_RX_OVERSIZE, oversize[0]);
  reg_write(RegMaxLenBase + 8, 32'd2000);
  commit();
  for (int i = 0; i < 4; i++) push_interlink(251, 1523 + i, 0, 1);
  push_interlink(251, 1522, 0, 1);
  drain();
  read_port_mib(2, MIB_RX_OVERSIZE, oversize[1]);
  if (oversize[1] - oversize[0] != 4) begin
    tb_fail($sformatf("MAX_LEN[2] of 2,000: %0d interlink frames over 1,522 bytes counted oversize, 4 expected",
                      oversize[1] - oversize[0]));
  end
  reg_write(RegMaxLenBase + 8, 32'd1522);
  commit();
endtask

// HOST PORT DISABLED WHILE THE HOST SENDS
// The host sends long frames for both LANs with gaps between beats, and
// software disables the host port in the middle of one packet and enables it
// in the middle of a later one. Every frame must either leave on both LANs
// or be counted in the host port's RX_DISABLED, and the stream must keep
// moving while the port is disabled.
task automatic test_port_disable_host();
  localparam int Frames = 12;
  longint unsigned received[2];
  longint unsigned disabled[2];
  int sent_before[2];
  int sent[2];
  logic [31:0] status;
  longint packets_at_disable;
  longint packets_at_enable;

  read_port_mib(3, MIB_RX_FRAMES, received[0]);
  read_port_mib(3, MIB_RX_DISABLED, disabled[0]);
  sent_before = '{model.frames_out[0], model.frames_out[1]};
  model.check_counters = 0;
  host_in.gap_percent = 50;
  for (int i = 0; i < Frames; i++) push_host(new_frame(san_mac(252), 1400), 4'b0011, 1);

  step("host port disabled in mid-packet");
  while (!(host_in.packets_sent >= 4 && host_in.running)) @(posedge clk_core);
  repeat (40) @(posedge clk_core);
  set_port_enable(4'b0111);
  packets_at_disable = host_in.packets_sent;
  reg_read(RegLanStatus, status);
  $display("BNL_INFO host port disabled after %0d packets, LAN status %h", host_in.packets_sent,
           status);
  if (status[11]) tb_fail($sformatf("host port usable while disabled, LAN status %h", status));

  step("host port enabled in mid-packet");
  while (!(host_in.packets_sent >= 8 && host_in.running)) @(posedge clk_core);
  repeat (40) @(posedge clk_core);
  packets_at_enable = host_in.packets_sent;
  $display("BNL_INFO host port enabled after %0d packets", packets_at_enable);
  set_port_enable(4'b1111);
  drain();

  read_port_mib(3, MIB_RX_FRAMES, received[1]);
  read_port_mib(3, MIB_RX_DISABLED, disabled[1]);
  for (int p = 0; p < 2; p++) sent[p] = model.frames_out[p] - sent_before[p];
  $display("BNL_INFO host RX_FRAMES +%0d, RX_DISABLED +%0d of %0d, LAN A sent %0d, LAN B sent %0d",
           received[1] - received[0], disabled[1] - disabled[0], Frames, sent[0], sent[1]);
  if (longint'(sent[0]) + disabled[1] - disabled[0] != longint'(Frames) || sent[1] != sent[0]) begin
    tb_fail("host frames neither sent on both LANs nor counted as disabled");
  end
  // packets that began and ended between the two commits
  if (disabled[1] - disabled[0] < longint'(packets_at_enable - packets_at_disable - 1)) begin
    tb_fail($sformatf(
            "%0d host frames dropped, %0d arrived whole while the port was disabled",
            disabled[1] - disabled[0],
            packets_at_enable - packets_at_disable - 1
            ));
  end
endtask

// BOTH LANS OUT OF WINDOW WITH A RUN OPEN
// One DAN restarts its numbering several times, far outside a window of
// 512, with one LAN a few frames ahead of the other. The leading LAN opens a
// resynchronization run, and the copies of the trailing LAN arrive out of
// window while that run is open and open their own. A stray frame on one
// LAN and a restart across the wrap are among the rounds. Every unique frame
// must reach the interlink once, and the model's out-of-window count must
// match.
// The count depends on the order in which the frames of the two LANs reach
// the node table. The box may take two frames whose last words are up to
// about eight core cycles (14 ns) apart in either order, because each line
// writer waits up to eight cycles for its calendar slot, and the interface
// note leaves that order free. All frames of a round therefore have one
// length, and the trailing LAN starts half a frame after a frame end of the
// leading LAN, so that each last word of one LAN falls between two of the
// other. The test fails when two of them come closer than MinEndGap.
localparam realtime MinEndGap = 20.0;

// The trailing LAN starts half a frame time after the leading LAN's last
// frame end, once that LAN has sent up to the count given.
task automatic start_trailing(int leading, longint count, int wire_len);
  int half;
  half = (wire_len + 20) / 16;  // preamble, frame and a 12-byte gap, in port cycles
  wait_sent(leading, count);
  repeat (half) begin
    if (leading == 0) @(posedge lan_a_clk);
    else @(posedge lan_b_clk);
  end
  lan_a_in.paused = 0;
  lan_b_in.paused = 0;
endtask

task automatic restart_round(int node, logic [15:0] first, int pairs, int leading, int lead,
                             int stray = -1);
  longint start;
  int wire_len;
  wire_len = random_length(64, 160);
  next_seq[node] = first;
  if (leading == 0) lan_b_in.paused = 1;
  else lan_a_in.paused = 1;
  start = leading == 0 ? lan_a_in.frames_sent : lan_b_in.frames_sent;
  for (int i = 0; i < pairs; i++) void'(push_pair(node, wire_len));
  if (stray >= 0) begin
    byte_q_t stored;
    stored = new_frame(dan_mac(node), wire_len - FcsBytes - Trailer);
    if (leading == 0) begin
      lan_b_in.pending.push_front(new_item(with_fcs(add_trailer(stored, 16'(stray), 4'hB))));
    end else begin
      lan_a_in.pending.push_front(new_item(with_fcs(add_trailer(stored, 16'(stray), 4'hA))));
    end
  end
  start_trailing(leading, start + longint'(lead), wire_len);
  drain();
endtask

// Closest pair of last words on the two LANs among the frames tracked so far
function automatic realtime closest_ends();
  realtime closest;
  realtime apart;
  logic [63:0] key_a;
  logic [63:0] key_b;
  closest = 1.0e9;
  if (copy_end[0].first(key_a) && copy_end[1].first(key_b)) begin
    do begin
      void'(copy_end[1].first(key_b));
      do begin
        apart = copy_end[0][key_a] - copy_end[1][key_b];
        if (apart < 0) apart = -apart;
        if (apart < closest) closest = apart;
      end while (copy_end[1].next(key_b));
    end while (copy_end[0].next(key_a));
  end
  return closest;
endfunction

task automatic test_both_out_of_window();
  localparam int Window = 512;
  localparam int Node = 210;
  longint unsigned out_of_window;

  reg_write(RegSeqWindow, 32'(Window));
  commit();
  model.seq_window = Window;
  track_pairs = 1;

  step("in window");
  restart_round(Node, 16'd1000, 30, 0, 2);

  step("restart ahead, LAN A leads");
  restart_round(Node, 16'd40000, 12, 0, 2);

  step("restart behind, LAN B leads");
  restart_round(Node, 16'd10000, 12, 1, 3);

  step("restart with a stray frame on the trailing LAN");
  restart_round(Node, 16'd60000, 12, 0, 2, 25000);

  step("restart across the wrap");
  restart_round(Node, 16'd65530, 20, 0, 3);

  step("restart with runs on both LANs, LAN B leads");
  restart_round(Node, 16'd2000, 3, 1, 2);
  restart_round(Node, 16'd30000, 12, 1, 2);

  step("restart with a loss on each LAN");
  begin
    int wire_len;
    wire_len = random_length(64, 160);
    next_seq[Node] = 16'd50000;
    lan_b_in.paused = 1;
    for (int i = 0; i < 12; i++) begin
      void'(push_pair(Node, wire_len));
      if (i == 1) lan_a_in.pending[$].lost = 1;
      if (i == 2) lan_b_in.pending[$].lost = 1;
    end
    start_trailing(0, lan_a_in.frames_sent + 3, wire_len);
    drain();
  end

  step("in window again");
  restart_round(Node, next_seq[Node], 20, 1, 2);

  // the node's highest number and wrap count as the model has them
  begin
    bit found;
    logic [127:0] entry;
    node_entry(dan_mac(Node), found, entry);
    if (!found || entry[71:48] != {model.nodes[dan_mac(
            Node
        )].wrap, model.nodes[dan_mac(
            Node
        )].highest}) begin
      tb_fail($sformatf(
              "node entry %h, model highest %0d wrap %0d",
              entry,
              model.nodes[dan_mac(
                  Node
              )].highest,
              model.nodes[dan_mac(
                  Node
              )].wrap
              ));
    end
  end

  read_box(MIB_OUT_OF_WINDOW, out_of_window);
  $display("BNL_INFO %0d frames out of window, model %0d", out_of_window, model.out_of_window);
  if (model.out_of_window < 20) tb_fail("too few out-of-window frames for the test to mean much");

  begin
    realtime closest;
    closest = closest_ends();
    track_pairs = 0;
    $display("BNL_MEASURE both_out_of_window_closest_ends_ns=%0.1f", closest);
    if (closest < MinEndGap) begin
      tb_fail($sformatf(
              "last words of the two LANs %0.1f ns apart, under %0.1f ns", closest, MinEndGap));
    end
  end
endtask

// NODE LEARNING FROM SUPERVISION FRAMES
// Supervision frames received on the LANs must make their TLV1 node a DAN in
// the node table, a new node and a node first learned as a SAN alike, and
// refresh the last-seen time of the LAN they came from. Last-seen times are
// counted in 16.777 ms ticks, far beyond a test's run, so older times are
// written through table access, and ages are taken modulo 2^16 ticks.
localparam mac_t NewDan = 48'h02_00_00_00_50_01;
localparam mac_t LearnedSan = 48'h02_00_00_00_50_02;
localparam mac_t RedBoxNode = 48'h02_00_00_00_50_03;

task automatic test_supervision_learning();
  longint unsigned received_before;
  longint unsigned received_after;
  bit found;
  bit error;
  int index;
  logic [127:0] entry;
  logic [15:0] now;
  logic [31:0] value;

  read_box(MIB_SUP_RX, received_before);

  step("supervision frame of a new DAN on LAN A");
  push_port(0, new_item(
            with_fcs(add_trailer(new_supervision(NewDan, NewDan, 8'd20, 16'd7), 16'd300, 4'hA))));
  drain();
  node_entry(NewDan, found, entry);
  if (!found || entry[47:0] != NewDan || !entry[95]) begin
    tb_fail($sformatf(
            "node %h after its supervision frame: found %0d, entry %h", NewDan, found, entry));
  end

  step("SAN learned, then named by a supervision frame on LAN B");
  begin
    byte_q_t stored;
    stored = new_frame(LearnedSan, 100);
    push_port(0, new_item(with_fcs(stored)));
    drain();
  end
  node_entry(LearnedSan, found, entry);
  if (!found || entry[95]) begin
    tb_fail($sformatf(
            "node %h after an untrailered frame: found %0d, entry %h", LearnedSan, found, entry));
  end
  push_port(1, new_item(with_fcs(new_supervision(LearnedSan, LearnedSan, 8'd20, 16'd8))));
  drain();
  node_entry(LearnedSan, found, entry);
  if (!found || !entry[95]) begin
    tb_fail($sformatf(
            "node %h after its supervision frame: found %0d, entry %h", LearnedSan, found, entry));
  end
  if (entry[94:72] != '0) tb_fail($sformatf("node %h has error counts: %h", LearnedSan, entry));

  step("TLV1 of type 21 on LAN B");
  push_port(
      1, new_item(
      with_fcs(add_trailer(new_supervision(RedBoxNode, RedBoxNode, 8'd21, 16'd9), 16'd40, 4'hB))));
  drain();
  node_entry(RedBoxNode, found, entry);
  if (!found || !entry[95]) begin
    tb_fail($sformatf("node %h after a type 21 TLV: found %0d, entry %h", RedBoxNode, found, entry
            ));
  end
  read_box(MIB_SUP_RX, received_after);
  if (received_after - received_before != 3) begin
    tb_fail($sformatf("MIB_SUP_RX rose by %0d for 3 frames", received_after - received_before));
  end
  model.count(model.box_mib(MIB_SUP_RX), 3);

  // Last-seen times are written five ticks back. A supervision frame on LAN B
  // must bring that LAN's time to the present and leave LAN A's alone.
  step("supervision frame refreshes last seen on its LAN");
  node_entry(NewDan, found, entry);
  reg_read(RegTableIndex, value);
  index = int'(value[15:0]);
  now = entry[111:96];
  entry[111:96] = now - 16'd5;
  entry[127:112] = now - 16'd5;
  table_access(TABLE_NODE, TABLE_OP_WRITE, index, entry, found, error, entry);
  push_port(1, new_item(
            with_fcs(add_trailer(new_supervision(NewDan, NewDan, 8'd20, 16'd10), 16'd301, 4'hB))));
  drain();
  model.count(model.box_mib(MIB_SUP_RX), 1);
  table_access(TABLE_NODE, TABLE_OP_READ, index, '0, found, error, entry);
  if (!found || entry[47:0] != NewDan || entry[111:96] != now - 16'd5 ||
      entry[127:112] != now) begin
    tb_fail($sformatf(
            "node %h after a LAN B supervision frame: found %0d, entry %h, now %0d",
            NewDan,
            found,
            entry,
            now
            ));
  end

endtask

// NODE FORGET
// A node whose last-seen times on both LANs are written five ticks back must
// be removed by the scrubber once NODE_FORGET is 1, and a node seen in the
// present tick must stay.
task automatic test_node_forget();
  bit found;
  bit error;
  int index;
  logic [127:0] entry;
  logic [15:0] now;
  logic [31:0] value;

  step("two nodes learned from supervision frames");
  push_port(0, new_item(
            with_fcs(add_trailer(new_supervision(NewDan, NewDan, 8'd20, 16'd7), 16'd300, 4'hA))));
  push_port(
      1, new_item(
      with_fcs(add_trailer(new_supervision(RedBoxNode, RedBoxNode, 8'd21, 16'd9), 16'd40, 4'hB))));
  drain();
  model.count(model.box_mib(MIB_SUP_RX), 2);
  node_entry(NewDan, found, entry);
  if (!found) tb_fail($sformatf("node %h not learned", NewDan));
  now = entry[111:96];

  step("node past its forget time removed by the scrubber");
  node_entry(RedBoxNode, found, entry);
  if (!found) tb_fail($sformatf("node %h not learned", RedBoxNode));
  reg_read(RegTableIndex, value);
  index = int'(value[15:0]);
  entry[111:96] = now - 16'd5;
  entry[127:112] = now - 16'd5;
  table_access(TABLE_NODE, TABLE_OP_WRITE, index, entry, found, error, entry);
  reg_write(RegNodeForget, 32'd1);
  commit();
  for (int pass = 0; pass < 10; pass++) begin
    #(20_000.0);
    table_access(TABLE_NODE, TABLE_OP_READ, index, '0, found, error, entry);
    if (!found) break;
  end
  if (found) begin
    tb_fail($sformatf("node entry %0d past NODE_FORGET still valid after 200 us: %h", index, entry
            ));
  end
  node_entry(NewDan, found, entry);
  if (!found) tb_fail($sformatf("node %h seen on LAN B within NODE_FORGET was removed", NewDan));
  reg_write(RegNodeForget, 32'd3576);
  commit();
endtask

// PROXY ENTRY AGEING
// A proxy entry whose last-seen time is written two ticks back, with
// PROXY_FORGET at 1, must get no more supervision frames, and a frame from
// its source must still take its counter. Scrubbing is turned off so that
// nothing removes the stale entry before that frame.
task automatic test_proxy_forget();
  localparam logic [15:0] StaleNext = 16'd500;
  bit found;
  bit error;
  int index;
  int live_count;
  int stale_count;
  logic [127:0] entry;
  logic [127:0] live_entry;
  logic [15:0] now;
  logic [15:0] stale_time;
  logic [15:0] numbers[$];
  mac_t live_san;
  mac_t stale_san;

  live_san  = san_mac(211);
  stale_san = san_mac(212);

  step("two proxied nodes learned");
  for (int i = 0; i < 4; i++) begin
    push_interlink(211, random_length(64, 300));
    push_interlink(212, random_length(64, 300));
  end
  drain();
  proxy_entry(live_san, found, index, live_entry);
  if (!found || live_entry[63:48] != 16'd4) begin
    tb_fail($sformatf("proxy entry of %h: found %0d, entry %h", live_san, found, live_entry));
  end
  now = live_entry[79:64];
  proxy_entry(stale_san, found, index, entry);
  if (!found || entry[63:48] != 16'd4) begin
    tb_fail($sformatf("proxy entry of %h: found %0d, entry %h", stale_san, found, entry));
  end

  step("one proxy entry two ticks old");
  reg_write(RegProxyForget, 32'd1);
  reg_write(RegScrubControl, 32'd0);
  commit();
  stale_time   = now - 16'd2;
  entry[63:48] = StaleNext;
  entry[79:64] = stale_time;
  table_access(TABLE_PROXY, TABLE_OP_WRITE, index, entry, found, error, entry);
  if (error) tb_fail("proxy write met an uncorrectable entry");
  table_access(TABLE_PROXY, TABLE_OP_READ, index, '0, found, error, entry);
  if (entry[47:0] != stale_san || entry[63:48] != StaleNext || entry[79:64] != stale_time) begin
    tb_fail($sformatf("proxy entry %0d reads %h after the write", index, entry));
  end
  $display("BNL_INFO stale proxy entry read back with found %0d", found);

  step("supervision rounds");
  live_count  = model.sup_seq.exists(live_san) ? model.sup_seq[live_san].size() : 0;
  stale_count = model.sup_seq.exists(stale_san) ? model.sup_seq[stale_san].size() : 0;
  reg_write(RegSupInterval, 32'd1);
  commit();
  #(350_000.0);
  drain();
  live_count = (model.sup_seq.exists(live_san) ? model.sup_seq[live_san].size() : 0) - live_count;
  stale_count = (model.sup_seq.exists(stale_san) ? model.sup_seq[stale_san].size() : 0) -
      stale_count;
  $display("BNL_INFO supervision frames in 5 ticks: %0d for the live entry, %0d for the stale one",
           live_count, stale_count);
  if (live_count < 3) tb_fail("too few supervision frames for the live proxy entry");
  if (stale_count != 0) tb_fail("supervision frames sent for a proxy entry past its forget time");

  step("frame from the stale entry's source");
  reg_write(RegSupInterval, 32'd30518);
  commit();
  drain();
  table_access(TABLE_PROXY, TABLE_OP_READ, index, '0, found, error, entry);
  if (entry[47:0] != stale_san || entry[63:48] != StaleNext) begin
    tb_fail($sformatf("stale proxy entry %0d no longer in place, reads %h", index, entry));
  end
  model.seq_gaps_ok = 1;
  push_interlink(212, 100);
  drain();
  lan_numbers(stale_san, numbers);
  if (numbers.size() != 5 || numbers[$] != StaleNext) begin
    tb_fail($sformatf(
            "frame from the stale entry's source numbered %0d, %0d expected",
            numbers.size() > 0 ? numbers[$] : -1,
            StaleNext
            ));
  end
  model.source_order.delete(stale_san);
  proxy_entry(stale_san, found, index, entry);
  if (!found || entry[63:48] != numbers[$] + 16'd1) begin
    tb_fail($sformatf("proxy entry of %h reads %h after its frame", stale_san, entry));
  end
  reg_write(RegScrubControl, 32'd1);
  commit();
endtask

// SUPERVISION ROUNDS WITH BOTH LANS DOWN
// SUP_INTERVAL 0 starts a round at every 65.536 us tick, and each round of
// the box alone builds one frame. With both LANs disabled their links are
// down and no round may start, and rounds must resume once they return.
task automatic count_sup_rounds(string what, int ticks, int low, int high);
  longint unsigned built[2];
  read_box(MIB_SUP_TX, built[0]);
  #(65_536.0 * ticks);
  read_box(MIB_SUP_TX, built[1]);
  $display("BNL_INFO %s: %0d supervision frames built in %0d ticks", what, built[1] - built[0],
           ticks);
  if (built[1] - built[0] < longint'(low) || built[1] - built[0] > longint'(high)) begin
    tb_fail($sformatf(
            "%s: %0d supervision frames built in %0d ticks, %0d to %0d expected",
            what,
            built[1] - built[0],
            ticks,
            low,
            high
            ));
  end
endtask

task automatic test_sup_lans_down();
  reg_write(RegSupInterval, 32'd0);
  commit();
  count_sup_rounds("both LANs up", 4, 3, 5);

  step("both LANs disabled");
  set_port_enable(4'b1100);
  port_cycles(30);
  drain();
  count_sup_rounds("both LANs down", 4, 0, 0);

  step("LAN B enabled again");
  set_port_enable(4'b1110);
  wait_usable(4'b0010);
  count_sup_rounds("LAN B up", 4, 3, 5);
  set_port_enable(4'b1111);
  wait_usable(4'hF);
  reg_write(RegSupInterval, 32'd30518);
  commit();
endtask

// DROP ENTRY PAST ITS FORGET TIME
// With DROP_FORGET at 2 ticks of 65.536 us, the entry of a copy that only
// LAN A sent must be gone after five ticks, so its late LAN B copy is
// delivered as a new frame. Copies that arrive together are still
// discarded.
task automatic drop_search(logic [15:0] seq, output bit found, output logic [127:0] entry);
  bit error;
  table_access(TABLE_DROP, TABLE_OP_SEARCH, 0, {56'd0, 8'd0, seq, dan_mac(254)}, found, error,
               entry);
  if (error) tb_fail("drop search met an uncorrectable entry");
endtask

task automatic test_drop_forget();
  byte_q_t stored;
  xgmii_item late;
  logic [127:0] entry;
  bit found;

  reg_write(RegDropForget, 32'd2);
  commit();
  void'(push_pair(254, 200));
  drain();

  step("copy on LAN A alone");
  next_seq[254] = 16'd2;
  stored = new_frame(dan_mac(254), 200 - FcsBytes - Trailer);
  push_port(0, new_item(with_fcs(add_trailer(stored, 16'd1, 4'hA))));
  drain();
  drop_search(16'd1, found, entry);
  if (!found || entry[74:72] != 3'b001) tb_fail($sformatf("drop entry of the LAN A copy: %h", entry));

  step("five ticks later");
  #(5 * 65_536.0);
  drop_search(16'd1, found, entry);
  if (found) tb_fail($sformatf("drop entry past DROP_FORGET still found: %h", entry));

  // the model keeps no forget time, so the late copy is modelled here
  step("late copy on LAN B");
  late = new_item(with_fcs(add_trailer(stored, 16'd1, 4'hB)));
  late.unmodelled = 1;
  count_received(1, late);
  model.expect_frame(2, model.key(pad60(stored)), 0);
  push_port(1, late);
  drain();

  step("copies together");
  for (int i = 0; i < 20; i++) void'(push_pair(254, random_length(64, 400)));
endtask

// NODE COUNTS SATURATE
// 300 pairs of one DAN carry the other LAN's identifier, and 140 frames of
// it on LAN A carry a trailer-like tail with a wrong size. The node entry
// must show both wrong-LAN counts at 255 and the size-mismatch count at 127,
// while the MIB counters count every frame.
task automatic test_node_counts();
  localparam int WrongPairs = 300;
  localparam int Mismatches = 140;
  bit found;
  logic [127:0] entry;

  for (int i = 0; i < WrongPairs; i++) begin
    byte_q_t stored;
    logic [15:0] seq;
    seq = next_seq.exists(255) ? next_seq[255] : 16'd0;
    next_seq[255] = seq + 16'd1;
    stored = new_frame(dan_mac(255), random_length(54, 120));
    push_port(0, new_item(with_fcs(add_trailer(stored, seq, 4'hB))));
    push_port(1, new_item(with_fcs(add_trailer(stored, seq, 4'hA))));
  end
  for (int i = 0; i < Mismatches; i++) begin
    byte_q_t framed;
    framed = add_trailer(new_frame(dan_mac(255), random_length(54, 120)), 16'(1000 + i), 4'hA);
    framed[framed.size()-3] = framed[framed.size()-3] + 8'd1;
    push_port(0, new_item(with_fcs(framed)));
  end
  drain();

  node_entry(dan_mac(255), found, entry);
  $display("BNL_INFO node counts: wrong LAN A %0d, wrong LAN B %0d, size mismatch %0d, DAN %0d",
           entry[79:72], entry[87:80], entry[94:88], entry[95]);
  if (!found || entry[79:72] != 8'd255 || entry[87:80] != 8'd255 || entry[94:88] != 7'd127 ||
      !entry[95]) begin
    tb_fail($sformatf(
            "node entry %h after %0d wrong-LAN pairs and %0d size mismatches",
            entry,
            WrongPairs,
            Mismatches
            ));
  end
endtask

// NODE AND PROXY TABLES OVERFILLED
// More SANs send on the interlink than the proxy table holds, and more DANs
// on both LANs than the node table holds, all within their forget times.
// Each table must count at least the surplus as evictions, every SAN's
// first frame must be numbered 0, and every frame must be delivered once, or
// twice with the second copy counted as a drop eviction.
task automatic test_tables_full();
  int sans;
  int dans;
  longint unsigned proxy_evictions;
  longint unsigned node_evictions;
  int misnumbered;

  sans = ProxyEntries + ProxyEntries / 8;
  dans = NodeEntries + NodeEntries / 8;
  mark_copies();
  lan_b_in.paused = 1;
  for (int i = 0; i < dans; i++) begin
    void'(push_pair(1000 + i, 64));
    if (i < sans) push_interlink(1000 + i, 64);
  end
  wait_sent(0, 3);
  lan_b_in.paused = 0;
  drain();

  // A DAN learned in the drop-table tick of a node eviction delivers both
  // copies of its frames of that tick and counts the second as a drop
  // eviction. The model cannot time ticks, so the count is tied to the
  // second copies seen.
  check_counted_copies("node table overrun");

  read_box(MIB_PROXY_EVICTIONS, proxy_evictions);
  read_box(MIB_NODE_EVICTIONS, node_evictions);
  misnumbered = 0;
  for (int i = 0; i < sans; i++) begin
    logic [15:0] numbers[$];
    lan_numbers(san_mac(1000 + i), numbers);
    if (numbers.size() != 1 || numbers[0] != 16'd0) misnumbered++;
  end
  $display("BNL_INFO %0d SANs, %0d proxy evictions; %0d DANs, %0d node evictions", sans,
           proxy_evictions, dans, node_evictions);
  if (proxy_evictions < longint'(sans - ProxyEntries) || proxy_evictions > longint'(sans)) begin
    tb_fail($sformatf(
            "%0d proxy evictions for %0d SANs in %0d entries", proxy_evictions, sans, ProxyEntries
            ));
  end
  if (node_evictions < longint'(dans - NodeEntries) || node_evictions > longint'(2 * dans)) begin
    tb_fail($sformatf(
            "%0d node evictions for %0d DANs in %0d entries", node_evictions, dans, NodeEntries));
  end
  if (misnumbered != 0) tb_fail($sformatf("%0d SANs not numbered from 0", misnumbered));
endtask

// SEND COUNTERS ACROSS A CORE RESET
// One interlink SAN and the box (host frames from the box MAC) send before,
// during and after core resets of 20 cycles and of one cycle. The numbers on
// the LANs must never repeat or go back, the first frame after each reset
// must continue from the last one before it, and the proxy entry must show
// the next number. Six resets start at random core cycles among the frames.
task automatic seq_reset_burst(int count, bit tolerant);
  for (int i = 0; i < count; i++) begin
    push_interlink(215, random_length(64, 400), 0, tolerant);
    if (i % 3 == 0) push_host(new_frame(BoxMac, random_length(60, 300)), 4'b0000, tolerant);
  end
endtask

task automatic check_numbers_rise(mac_t source, string what, output logic [15:0] last);
  logic [15:0] numbers[$];
  lan_numbers(source, numbers);
  for (int i = 1; i < numbers.size(); i++) begin
    if (numbers[i] <= numbers[i-1]) begin
      tb_fail($sformatf("%s: %h numbered %0d after %0d", what, source, numbers[i], numbers[i-1]));
    end
  end
  last = numbers.size() > 0 ? numbers[$] : 16'd0;
  $display("BNL_INFO %s: %0d frames of %h, last number %0d", what, numbers.size(), source, last);
endtask

task automatic test_seq_core_reset();
  localparam int ResetLengths[6] = '{20, 1, 3, 1, 7, 1};
  logic [15:0] last_before;
  logic [15:0] last_box_before;
  logic [15:0] last_after;
  logic [15:0] last_box_after;
  logic [15:0] numbers[$];
  int in_flight;
  int in_flight_box;
  int index;
  bit found;
  logic [127:0] entry;

  step("numbers before the resets");
  seq_reset_burst(30, 0);
  drain();
  check_numbers_rise(san_mac(215), "before", last_before);
  check_numbers_rise(BoxMac, "box before", last_box_before);

  model.seq_gaps_ok = 1;
  model.check_counters = 0;
  for (int round = 0; round < $size(ResetLengths); round++) begin
    int given;
    int given_box;
    step($sformatf("core reset of %0d cycles in mid-traffic", ResetLengths[round]));
    for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 1;
    given = model.source_order[san_mac(215)].size();
    given_box = model.source_order[BoxMac].size();
    seq_reset_burst(60, 1);
    wait_sent(2, interlink_in.frames_sent + 25);
    repeat ($urandom_range(40, 0)) @(posedge clk_core);
    pulse_reset("core", ResetLengths[round]);
    drain();
    wait_usable(4'hF);
    wait_mib_ready();
    port_cycles(20);
    for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 0;
    in_flight = model.source_order[san_mac(215)].size() - given;
    in_flight_box = model.source_order[BoxMac].size() - given_box;

    step("numbers after the reset");
    seq_reset_burst(30, 0);
    drain();
    check_numbers_rise(san_mac(215), "after", last_after);
    check_numbers_rise(BoxMac, "box after", last_box_after);

    // every frame given since the last check took at most one number
    lan_numbers(san_mac(215), numbers);
    if (16'(last_after - last_before) > 16'(in_flight + 30) || last_after == last_before) begin
      tb_fail($sformatf(
              "SAN numbers went from %0d to %0d over %0d frames",
              last_before,
              last_after,
              in_flight + 30
              ));
    end
    if (16'(last_box_after - last_box_before) > 16'(in_flight_box + 10) ||
        last_box_after == last_box_before) begin
      tb_fail($sformatf(
              "box numbers went from %0d to %0d over %0d frames",
              last_box_before,
              last_box_after,
              in_flight_box + 10
              ));
    end
    proxy_entry(san_mac(215), found, index, entry);
    if (!found || entry[63:48] != last_after + 16'd1) begin
      tb_fail($sformatf(
              "proxy entry of %h after the reset: found %0d, entry %h, last number %0d",
              san_mac(
                  215
              ),
              found,
              entry,
              last_after
              ));
    end
    last_before = last_after;
    last_box_before = last_box_after;
  end

  // Both resets together clear the counters and the proxy entries, as at
  // power-up, so both sources start again from 0.
  step("core and bus reset together");
  model.source_order.delete(san_mac(215));
  model.source_order.delete(BoxMac);
  @(posedge clk_core);
  rst_core <= 1'b1;
  rst_bus  <= 1'b1;
  repeat (5) @(posedge clk_core);
  rst_core <= 1'b0;
  rst_bus  <= 1'b0;
  wait_usable(4'hF);
  wait_mib_ready();
  port_cycles(20);
  seq_reset_burst(9, 0);
  drain();
  lan_numbers(san_mac(215), numbers);
  if (numbers.size() != 9 || numbers[0] != 16'd0 || numbers[$] != 16'd8) begin
    tb_fail($sformatf(
            "SAN numbered %0d to %0d in %0d frames after both resets, 0 to 8 expected",
            numbers.size() > 0 ? numbers[0] : -1,
            numbers.size() > 0 ? numbers[$] : -1,
            numbers.size()
            ));
  end
  lan_numbers(BoxMac, numbers);
  if (numbers.size() != 3 || numbers[0] != 16'd0 || numbers[$] != 16'd2) begin
    tb_fail($sformatf(
            "box numbered %0d to %0d in %0d frames after both resets, 0 to 2 expected",
            numbers.size() > 0 ? numbers[0] : -1,
            numbers.size() > 0 ? numbers[$] : -1,
            numbers.size()
            ));
  end
endtask

// THRESHOLD COMMITTED UNDER A BACKLOG
// Host frames for both LANs and interlink frames build a backlog in class 0
// of both LANs. The class 0 threshold of LAN A is then committed far below
// the cells it holds, and raised again later. Every frame LAN A does not
// send must be counted as a refusal, LAN B must send every frame, and the
// cells must return.
task automatic test_commit_threshold();
  localparam int HostFrames = 40;
  localparam int InterlinkFrames = 100;
  localparam int LowThreshold = 8;
  logic [31:0] threshold;
  longint unsigned refused_before;
  longint unsigned refused_after;
  longint unsigned refused_low;
  int sent_before[2];
  int sent[2];
  int baseline;

  drain();
  read_cells(baseline);
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_before);
  reg_read(RegThresholdBase, threshold);
  sent_before = '{model.frames_out[0], model.frames_out[1]};
  model.tolerant_port[0] = 1;
  model.seq_gaps_ok = 1;

  step("backlog in class 0 of both LANs");
  host_in.gap_percent = 0;
  for (int i = 0; i < HostFrames; i++) begin
    push_host(new_frame(san_mac(245), 1496), 4'b0011);
    if (i % 3 == 0) push_host(new_frame(BoxMac, random_length(60, 300)), 4'b0011);
  end
  for (int i = 0; i < InterlinkFrames; i++) push_interlink(246, random_length(64, 300));
  while (host_in.packets_sent < HostFrames / 2) @(posedge clk_core);

  step("LAN A class 0 threshold lowered");
  reg_write(RegThresholdBase, 32'(LowThreshold));
  commit();
  while (host_in.packets_sent < HostFrames) @(posedge clk_core);
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_low);

  step("LAN A class 0 threshold raised");
  reg_write(RegThresholdBase, threshold);
  commit();
  for (int i = 0; i < 20; i++) push_host(new_frame(san_mac(247), random_length(60, 1400)), 4'b0011);
  drain();

  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_after);
  for (int p = 0; p < 2; p++) sent[p] = model.frames_out[p] - sent_before[p];
  $display("BNL_INFO LAN A sent %0d and refused %0d (%0d while lowered), LAN B sent %0d", sent[0],
           refused_after - refused_before, refused_low - refused_before, sent[1]);
  if (longint'(sent[0]) + refused_after - refused_before != longint'(sent[1])) begin
    tb_fail($sformatf(
            "LAN A sent %0d and refused %0d, LAN B sent %0d",
            sent[0],
            refused_after - refused_before,
            sent[1]
            ));
  end
  if (refused_low == refused_before) tb_fail("the lowered threshold refused nothing");
  wait_cells_back(baseline, "threshold commit");
  model.tolerant_port[0] = 0;

  step("traffic after the commits");
  for (int i = 0; i < 20; i++) begin
    push_interlink(248, random_length(64, 1522));
    push_host(new_frame(san_mac(249), random_length(60, 1400)), 4'b0011);
  end
endtask

// NUMBERS TAKEN BY REFUSED FRAMES
// Frames refused by both LANs still take the next number of their counter,
// so the numbers on the wire skip exactly the refused frames. Both LANs are
// disabled while an interlink SAN and the box (host frames from the box MAC)
// send.
task automatic test_seq_refused_gap();
  localparam int Before = 5;
  localparam int Refused = 7;
  localparam int After = 5;
  logic [15:0] numbers[$];
  logic [127:0] entry;
  bit found;
  int index;

  model.seq_gaps_ok = 1;
  model.check_counters = 0;
  for (int i = 0; i < Before; i++) begin
    push_interlink(253, random_length(64, 600));
    push_host(new_frame(BoxMac, random_length(60, 600)), 4'b0000);
  end
  drain();

  step("both LANs disabled");
  set_port_enable(4'b1100);
  port_cycles(30);
  model.tolerant_port[0] = 1;
  model.tolerant_port[1] = 1;
  for (int i = 0; i < Refused; i++) begin
    push_interlink(253, random_length(64, 600));
    push_host(new_frame(BoxMac, random_length(60, 600)), 4'b0000);
  end
  drain();

  step("both LANs enabled again");
  set_port_enable(4'b1111);
  wait_usable(4'hF);
  model.tolerant_port[0] = 0;
  model.tolerant_port[1] = 0;
  for (int i = 0; i < After; i++) begin
    push_interlink(253, random_length(64, 600));
    push_host(new_frame(BoxMac, random_length(60, 600)), 4'b0000);
  end
  drain();

  for (int source = 0; source < 2; source++) begin
    mac_t mac;
    mac = source == 0 ? san_mac(253) : BoxMac;
    lan_numbers(mac, numbers);
    $display("BNL_INFO %h: %0d frames on the LANs, numbers %0d to %0d", mac, numbers.size(),
             numbers.size() > 0 ? numbers[0] : -1, numbers.size() > 0 ? numbers[$] : -1);
    if (numbers.size() != Before + After) begin
      tb_fail($sformatf(
              "%h: %0d frames on the LANs, %0d expected", mac, numbers.size(), Before + After));
      continue;
    end
    for (int i = 0; i < Before + After; i++) begin
      logic [15:0] expected;
      expected = 16'(i < Before ? i : i + Refused);
      if (numbers[i] != expected) begin
        tb_fail($sformatf("%h: frame %0d numbered %0d, %0d expected", mac, i, numbers[i], expected
                ));
      end
    end
  end
  proxy_entry(san_mac(253), found, index, entry);
  if (!found || entry[63:48] != 16'(Before + Refused + After)) begin
    tb_fail($sformatf("proxy entry of %h reads %h", san_mac(253), entry));
  end
endtask

// COMMIT DURING TRAFFIC
// Broadcast frames from all three ports run at line rate while software
// turns the broadcast bit of HOST_FILTER off and on again. Frames that end
// at the pins after a commit has been answered must follow the new value,
// and those that end around it may follow either. The model takes a frame
// that ends in that window as wanted under either value and as optional at
// the host, because it may be decided before or after the commit.
task automatic commit_host_broadcast(bit enable);
  model.tolerant_port[3] = 1;
  model.host_broadcast_open = 1;
  #(200.0);
  reg_write(RegHostFilter, 32'(enable));
  commit();
  port_cycles(4);
  model.host_broadcast = enable;
  model.host_broadcast_open = 0;
  model.tolerant_port[3] = 0;
endtask

task automatic test_commit_traffic();
  localparam int Frames = 240;
  longint start;

  host_out.ready_percent = 80;
  lan_b_in.paused = 1;
  interlink_in.paused = 1;
  lan_a_in.paused = 1;
  for (int i = 0; i < Frames; i++) begin
    push_interlink(220, random_length(64, 300), 0, 0, Broadcast);
    void'(push_pair(221, random_length(64, 300), 0, 1, 1, 0, Broadcast));
    if (i % 4 == 0) push_interlink(222, random_length(64, 300));
  end
  start = interlink_in.frames_sent;
  lan_a_in.paused = 0;
  interlink_in.paused = 0;
  wait_sent(0, 2);
  lan_b_in.paused = 0;

  step("broadcast off");
  wait_sent(2, start + Frames / 4);
  commit_host_broadcast(0);
  step("broadcast on");
  wait_sent(2, start + Frames / 2);
  commit_host_broadcast(1);
  step("broadcast off again");
  wait_sent(2, start + 3 * Frames / 4);
  commit_host_broadcast(0);
  drain();
  $display("BNL_INFO %0d frames reached the host", model.frames_out[3]);
  if (model.frames_out[3] < Frames / 4) tb_fail("too few broadcast frames reached the host");
endtask

// LEAK AUDIT UNDER TRAFFIC
// The audit sweeps every 2,000 core cycles while all four ports carry random
// traffic. No error is injected, so it must find nothing to reclaim, and
// free plus allocated cells, read throughout, must equal the total. The
// interlink and host frames are given in step with LAN A, so the LANs are
// never oversubscribed and every frame must arrive.
bit audit_reads_running = 0;  // static, so that the forked reader sees it cleared
int audit_reads = 0;
int audit_allocated_max = 0;

task automatic read_cells_while_running();
  int allocated;
  while (audit_reads_running) begin
    read_cells(allocated);
    if (allocated > audit_allocated_max) audit_allocated_max = allocated;
    audit_reads++;
    #(2000.0);
  end
endtask

task automatic test_audit_traffic();
  localparam int Interval = 2000;
  int frames;
  longint start;
  longint unsigned reclaimed;
  logic [31:0] value;

  frames = 1200;
  void'($value$plusargs("frames=%d", frames));
  set_audit_interval(Interval);
  host_out.ready_percent = 70;
  audit_reads_running = 1;
  fork
    read_cells_while_running();
  join_none

  start = lan_a_in.frames_sent;
  for (int i = 0; i < frames; i++) begin
    void'(push_pair(
        225 + i % 4,
        random_length(
            64, 1528
        ),
        $urandom_range(
            1, 0
        ),
        1,
        1,
        0,
        i % 5 == 0 ? BoxMac : DstUnicast
    ));
  end
  for (int i = 0; i < frames; i++) begin
    wait_sent(0, start + longint'(i));
    if (i % 2 == 0) begin
      push_interlink(230 + i % 3, random_length(64, 1522), 0, 0, i % 7 == 0 ? BoxMac : DstUnicast);
    end
    if (i % 6 == 0) push_host(new_frame(san_mac(235), random_length(60, 1500)), 4'b0000);
  end
  drain();
  audit_reads_running = 0;
  wait (!axil.read_busy);

  read_box(MIB_AUDIT_RECLAIMED, reclaimed);
  reg_read(RegIrqStatus, value);
  $display("BNL_INFO %0d cell reads under traffic, at most %0d allocated, %0d reclaimed",
           audit_reads, audit_allocated_max, reclaimed);
  if (reclaimed != 0 || value[IRQ_AUDIT_RECLAIMED]) begin
    tb_fail($sformatf("the audit reclaimed %0d cells with no error injected", reclaimed));
  end
  if (audit_allocated_max == 0) tb_fail("no cell seen allocated under traffic");
endtask
/* verilator lint_on UNUSEDSIGNAL */
