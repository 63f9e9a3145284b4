// BUS RESET WITH OUTPUTS PENDING
function automatic bit same_bytes(byte_q_t left, byte_q_t right);
  if (left.size() != right.size()) return 0;
  foreach (left[i]) if (left[i] != right[i]) return 0;
  return 1;
endfunction

function automatic void expect_packet(string what, byte_q_t packet, logic [3:0] first_user,
                                      logic [3:0] last_user, byte_q_t wanted);
  if (same_bytes(packet, wanted) && !last_user[2] && first_user[1:0] == 2'(PortInterlink)) return;
  tb_fail($sformatf("%s: host took %0d bytes, error flag %0d, source %0d: %s", what, packet.size(),
                    last_user[2], first_user[1:0], hex(packet)));
  tb_fail($sformatf("%s: expected %0d bytes from port 2, error flag 0: %s", what, wanted.size(),
                    hex(wanted)));
endfunction

// One bus reset of the given length. Three broadcast frames wait for the
// host, which has taken two beats of the first and holds the third. A read
// and a write wait with their responses refused. With host_open set, a host
// frame is also open on s_axis.
task automatic bus_reset_case(int index, int cycles, bit host_open);
  localparam int FrameBytes = 300;
  localparam int Watch = 16;  // cycles with bready and rready high and no request
  byte_q_t frames[3];
  byte_q_t open_frame;
  byte_q_t packets[2];
  logic [3:0] first_user[2];
  logic [3:0] last_user[2];
  logic [31:0] enable_value;
  logic [31:0] value;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  logic [31:0] read_value;
  bit read_done;
  bit write_done;
  byte_q_t packet;
  int got;
  int stale_reads;
  int stale_writes;
  int open_beats;
  longint unsigned aborted_before;
  longint unsigned aborted_after;
  longint unsigned dropped_before;
  longint unsigned dropped_after;
  irq_e causes[4];

  causes = '{IRQ_TABLE_ACCESS_DONE, IRQ_LINK_CHANGE, IRQ_DROP_EVICTION, IRQ_CORRECTED};
  enable_value = 32'(1) << int'(causes[index % 4]);
  read_box(MIB_HOST_OUT_ABORTED, aborted_before);
  read_box(MIB_HOST_IN_DROPPED, dropped_before);

  // host output stalled on the third beat
  step($sformatf("case %0d: three frames for the host, two beats taken", index));
  host_out.ready_percent = 100;
  host_out.beats_left = 2;
  for (int i = 0; i < 3; i++) begin
    frames[i] = new_frame(san_mac(120), FrameBytes, 0, 3'd0, Broadcast);
    push_port(2, new_item(with_fcs(frames[i])));
  end
  while (!(host_out.beats_left == 0 && m_axis_tvalid === 1'b1)) @(posedge clk_core);
  while (!interlink_in.idle()) @(posedge interlink_clk);
  repeat (4) @(posedge interlink_clk);

  // The model saw the first frame arrive, so its host copy can now be
  // forbidden. The bus reset must discard what is left of it.
  forbid_frame(model.key(pad60(frames[0])), 2'(PortHost));

  // register responses waiting
  axil.hold_responses = 1;
  read_done  = 0;
  write_done = 0;
  fork
    begin
      axil.read(RegSeqWindow, read_value, read_resp);
      read_done = 1;
    end
    begin
      axil.write(RegIrqEnable, enable_value, write_resp);
      write_done = 1;
    end
  join_none
  do @(posedge clk_core); while (!(s_axil_rvalid === 1'b1 && s_axil_bvalid === 1'b1));
  if (m_axis_tvalid !== 1'b1) tb_fail("the third beat left m_axis before the reset");

  // host frame open on s_axis
  if (host_open) begin
    host_in.gap_percent = 90;
    open_frame = new_frame(san_mac(121 + index), 1000);
    push_host(open_frame, 4'b0000, 1);
    forbid_frame(model.key(pad60(open_frame)), 2'(PortLanA));
    forbid_frame(model.key(pad60(open_frame)), 2'(PortLanB));
    open_beats = 0;
    while (open_beats < 3) begin
      @(posedge clk_core);
      if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) begin
        open_beats++;
        if (s_axis_tlast === 1'b1) tb_fail("the open host frame ended before the reset");
      end
    end
  end

  // The host raises its readies in the cycle after the pin is first sampled
  // high, the first cycle in which the block is in reset, and keeps them up.
  // No valid from before the reset may show from then on.
  step($sformatf("case %0d: bus reset for %0d cycles", index, cycles));
  axil.ready_idle = 1;
  host_out.ready_in_reset = 1;
  @(posedge clk_core);
  rst_bus <= 1'b1;
  got = 0;
  stale_reads = 0;
  stale_writes = 0;
  packet.delete();
  for (int edge_index = 0; got < 2 || edge_index <= cycles + Watch; edge_index++) begin
    @(posedge clk_core);
    if (edge_index == cycles - 1) rst_bus <= 1'b0;
    if (edge_index == 0) begin
      axil.hold_responses = 0;
      host_out.beats_left = -1;
      continue;
    end
    if (s_axil_rvalid === 1'b1) stale_reads++;
    if (s_axil_bvalid === 1'b1) stale_writes++;
    if (got < 2 && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (packet.size() == 0) first_user[got] = m_axis_tuser;
      for (int i = 0; i < 8; i++) if (m_axis_tkeep[i]) packet.push_back(m_axis_tdata[8*i+:8]);
      if (m_axis_tlast) begin
        last_user[got] = m_axis_tuser;
        packets[got] = packet;
        packet.delete();
        got++;
      end
    end
    if (edge_index == cycles + Watch) axil.ready_idle = 0;
    if (edge_index > cycles + 20_000) break;
  end
  axil.ready_idle = 0;
  host_out.ready_in_reset = 0;
  if (!read_done || !write_done) tb_fail("a held register access outlived the bus reset");
  if (got < 2) begin
    tb_fail($sformatf("case %0d: the host got %0d packets after the bus reset", index, got));
  end
  if (stale_reads != 0) begin
    tb_fail($sformatf("case %0d: rvalid high in %0d cycles after the bus reset, no read in flight",
                      index, stale_reads));
  end
  if (stale_writes != 0) begin
    tb_fail($sformatf("case %0d: bvalid high in %0d cycles after the bus reset, no write in flight",
                      index, stale_writes));
  end
  expect_packet($sformatf("case %0d, first packet after the reset", index), packets[0],
                first_user[0], last_user[0], frames[1]);
  expect_packet($sformatf("case %0d, second packet after the reset", index), packets[1],
                first_user[1], last_user[1], frames[2]);

  // first access after the reset, and the write that lost its response
  repeat (2) @(posedge clk_core);
  reg_read(RegIrqEnable, value);
  if (value != enable_value) begin
    tb_fail($sformatf("case %0d: IRQ_ENABLE reads %h after the bus reset, written %h", index,
                      value, enable_value));
  end

  // the host starts a new packet
  if (host_open) begin
    host_in.gap_percent = 20;
    push_host(new_frame(san_mac(130), 700), 4'b0000);
  end
  drain();

  read_box(MIB_HOST_OUT_ABORTED, aborted_after);
  read_box(MIB_HOST_IN_DROPPED, dropped_after);
  if (aborted_after - aborted_before != 1) begin
    tb_fail($sformatf("case %0d: HOST_OUT_ABORTED rose by %0d, expected 1", index,
                      aborted_after - aborted_before));
  end
  if (dropped_after - dropped_before != longint'(host_open)) begin
    tb_fail($sformatf("case %0d: HOST_IN_DROPPED rose by %0d, expected %0d", index,
                      dropped_after - dropped_before, host_open));
  end
  $display("BNL_INFO case %0d: %0d-cycle bus reset, next packets %0d and %0d bytes", index,
           cycles, packets[0].size(), packets[1].size());
endtask

task automatic test_reset_bus_one_cycle();
  step("supervision off, broadcast to the host");
  reg_write(RegSupControl, 32'h0);
  reg_write(RegHostFilter, 32'h1);
  commit();
  model.host_broadcast = 1;

  // The model does not count packets cut by a bus reset, so the test checks
  // HOST_OUT_ABORTED and HOST_IN_DROPPED itself.
  model.check_counters = 0;
  port_cycles(20);

  bus_reset_case(0, 1, 0);
  bus_reset_case(1, 1, 1);
  bus_reset_case(2, 2, 1);
  bus_reset_case(3, 4, 1);
endtask

// FIRST WEIGHTED ROUND AFTER A RESET
// LAN A serves classes 2 and up strictly, and classes 0 and 1 with
// weights 2 and 1.
task automatic wrr_configure();
  reg_write(RegStrictBoundary, 32'(2) | 32'((NumClasses - 1) << 4) |
            32'((NumClasses - 1) << 8) | 32'((NumClasses - 1) << 12));
  reg_write(RegWeightBase, 32'h0101_0102);
  commit();
  port_cycles(20);
endtask

task automatic core_reset_again(int cycles);
  pulse_reset("core", cycles);
  model.core_reset();
  wait_mib_ready();
  wait_usable(4'hF);
  wrr_configure();
endtask

// The index of a LAN A frame among the short frames, or -1.
function automatic int short_index(byte_q_t framed, byte_q_t short_frames[6]);
  for (int i = 0; i < 6; i++) begin
    bit same;
    same = framed.size() >= short_frames[i].size();
    for (int b = 0; same && b < short_frames[i].size(); b++) begin
      same = framed[b] == short_frames[i][b];
    end
    if (same) return i;
  end
  return -1;
endfunction

// Twenty class 7 frames back up LAN A, and six 60-byte frames queue
// behind them, three of class 1 and then three of class 0.
task automatic wrr_case(string what);
  localparam realtime MinQueued = 3000.0;
  byte_q_t short_frames[6];
  int order[$];
  int classes[6];
  string seen;
  string wanted;
  longint start;
  realtime queued;
  realtime first_out;

  step({"six short frames behind a class 7 backlog, ", what});
  lan_a_order.delete();
  record_lan_a = 1;
  start = host_in.packets_sent;
  for (int i = 0; i < 10; i++) begin
    push_port(2, new_item(with_fcs(new_frame(san_mac(131), 1500 - FcsBytes, 1, 3'd7))));
    push_host(new_frame(san_mac(132), 1500, 1, 3'd7), 4'b0001);
  end
  for (int i = 0; i < 6; i++) begin
    classes[i] = i < 3 ? 1 : 0;
    short_frames[i] = new_frame(san_mac(133), 60, 1, 3'(classes[i]));
    push_host(short_frames[i], 4'b0001);
  end

  // the six are in once the host has sent its sixteen packets
  while (host_in.packets_sent < start + 16) @(posedge clk_core);
  queued = $realtime;
  first_out = 0;
  while (first_out == 0) begin
    @(posedge lan_a_clk);
    foreach (lan_a_order[i]) begin
      if (short_index(lan_a_order[i], short_frames) >= 0) first_out = $realtime;
    end
  end
  drain();
  record_lan_a = 0;

  foreach (lan_a_order[i]) begin
    int index;
    index = short_index(lan_a_order[i], short_frames);
    if (index >= 0) order.push_back(index);
  end
  seen = "";
  foreach (order[i]) seen = {seen, $sformatf(" %0d", classes[order[i]])};
  wanted = " 0 0 1 0 1 1";
  $display("BNL_INFO %s: six frames in %.0f ns before the first was seen on LAN A, classes%s",
           what, first_out - queued, seen);
  if (first_out - queued < MinQueued) begin
    tb_fail($sformatf("%s: the six frames were in only %.0f ns before the first left", what,
                      first_out - queued));
  end
  if (order.size() != 6) begin
    tb_fail($sformatf("%s: %0d of the six frames left on LAN A", what, order.size()));
  end else if (seen != wanted) begin
    tb_fail($sformatf("%s: LAN A sent classes%s, expected%s", what, seen, wanted));
  end else begin
    // frames of one class keep their order
    int expected_order[6];
    expected_order = '{3, 4, 0, 5, 1, 2};
    foreach (order[i]) begin
      if (order[i] != expected_order[i]) begin
        tb_fail($sformatf("%s: frames of one class left out of order", what));
        break;
      end
    end
  end
endtask

task automatic test_wrr_first_round();
  // the core reset clears the counters that the model has followed
  model.check_counters = 0;

  step("core reset");
  core_reset_again(20);
  wrr_case("first round after a core reset");

  // Classes 0 and 1 are served before the second reset, so the scheduler
  // has left its reset state when the one-cycle reset comes.
  step("classes 0 and 1 served");
  for (int i = 0; i < 4; i++) begin
    push_port(2, new_item(with_fcs(new_frame(san_mac(134), 1500 - FcsBytes, 1, 3'd7))));
  end
  push_host(new_frame(san_mac(135), 60, 1, 3'd0), 4'b0001);
  push_host(new_frame(san_mac(135), 60, 1, 3'd1), 4'b0001);
  push_host(new_frame(san_mac(135), 60, 1, 3'd1), 4'b0001);
  drain();
  step("one-cycle core reset");
  core_reset_again(1);
  wrr_case("first round after a one-cycle core reset");
endtask
