// Egress and table-size tests of the top-level testbench.

// LINK FAULT AT THE LAN A RECEIVE PINS
// Monitor cycle of the word that holds the fourth fault sequence of a run,
// the point from which the link counts as failed. The watch is forked by
// the test, because a static process here would move the random seeds of
// every other test.
localparam logic [31:0] LocalFaultColumn = 32'h0100_009C;
localparam logic [31:0] RemoteFaultColumn = 32'h0200_009C;
longint lan_a_fault_cycle = -1;

task automatic watch_lan_a_fault(logic [31:0] fault_column);
  int run;
  run = 0;
  lan_a_fault_cycle = -1;
  while (lan_a_fault_cycle < 0) begin
    @(posedge lan_a_clk);
    for (int column = 0; column < 2; column++) begin
      if (lan_a_rxc[4*column] && lan_a_rxd[32*column+:32] == fault_column) begin
        run++;
        if (run == 4 && lan_a_fault_cycle < 0) lan_a_fault_cycle = lan_a_out.cycle;
      end else if (lan_a_rxc[4*column]) begin
        run = 0;
      end
    end
  end
endtask

// EGRESS FRAME CUT BY A LINK FAULT
// Long host frames for LAN A alone build a queue there, and LAN A receives
// local or remote fault in the middle of one of them. That frame must end
// with a stomped FCS and a terminate, followed by remote fault or idle, and
// the rest of the queue must be flushed. Interlink frames given during the
// fault must be refused by LAN A alone, and LAN B and the interlink must
// carry on as if nothing happened. A remote fault is forced onto the pins,
// because the driver sends local fault only.
task automatic test_egress_link_drop(bit remote_fault);
  localparam int Queued = 12;
  localparam int QueuedWireLen = 1500;  // with FCS, before the trailer
  localparam int CutBytes = 400;  // bytes of the cut frame at least on the wire at the fault
  localparam int CutBound = 16;  // port cycles from the fault to the terminate
  localparam int GivenInFault = 20;
  byte_q_t candidates[$];
  longint unsigned stomped_before[2];
  longint unsigned stomped_after[2];
  longint unsigned flushed_before[2];
  longint unsigned flushed_mid;
  longint unsigned flushed_after[2];
  longint unsigned refused_before;
  longint unsigned refused_mid;
  longint unsigned refused_after;
  longint seen_before;
  longint remote_before;
  longint sequences_before;
  string fault_name;
  int bad_before[2];
  int sent_before;
  int sent_a;
  int sent_whole;  // frames ahead of the cut one
  int bytes_at_fault;
  int baseline;
  xgmii_item cut;
  logic [31:0] status;

  step("traffic before the fault");
  for (int i = 0; i < 20; i++) begin
    push_interlink(160, random_length(64, 1522));
    void'(push_pair(160, random_length(64, 1528)));
  end
  drain();
  read_cells(baseline);
  clear_irqs();
  for (int p = 0; p < 2; p++) begin
    read_port_mib(p, MIB_TX_STOMPED, stomped_before[p]);
    read_port_mib(p, MIB_FLUSHED, flushed_before[p]);
    bad_before[p] = model.bad_out[p];
  end
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_before);
  sent_before = model.frames_out[0];
  seen_before = lan_a_out.frames_seen;
  lan_a_out.bad_items.delete();

  step("LAN A backlog of long frames");
  model.tolerant_port[0] = 1;
  model.bad_frames_ok[0] = 1;
  host_in.gap_percent = 0;
  for (int i = 0; i < Queued; i++) begin
    byte_q_t stored;
    stored = new_frame(san_mac(161), QueuedWireLen - FcsBytes);
    candidates.push_back(stored);
    push_host(stored, 4'b0001);
  end
  for (int i = 0; i < 60; i++) void'(push_pair(162, random_length(64, 400), 0, 0, 1));

  // every host frame admitted, then the fault in the middle of the next frame
  while (!host_in.idle()) @(posedge clk_core);
  #(1000.0);
  sent_whole = int'(lan_a_out.frames_seen - seen_before) + 1;
  while (!(lan_a_out.frames_seen == seen_before + sent_whole &&
           lan_a_out.bytes_in_frame() >= CutBytes)) begin
    @(posedge lan_a_clk);
  end
  host_in.gap_percent = 20;
  if (sent_whole + 2 > Queued)
    tb_fail($sformatf("LAN A sent %0d frames before the fault", sent_whole));

  fault_name = remote_fault ? "remote fault" : "local fault";
  step({fault_name, " on LAN A"});
  bytes_at_fault = lan_a_out.bytes_in_frame();
  fork
    watch_lan_a_fault(remote_fault ? RemoteFaultColumn : LocalFaultColumn);
  join_none
  remote_before = lan_a_out.remote_fault_words;
  sequences_before = lan_a_out.fault_words;
  if (remote_fault) begin
    force lan_a_rxd = {2{RemoteFaultColumn}};
    force lan_a_rxc = 8'h11;
  end else begin
    lan_a_in.link_fault = 1;
  end
  port_cycles(100);
  reg_read(RegLanStatus, status);
  if (status[8]) tb_fail($sformatf("LAN A usable during its link fault, LAN status %h", status));
  port_cycles(100);
  read_port_mib(0, MIB_FLUSHED, flushed_mid);
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_mid);
  $display("BNL_INFO LAN A flushed %0d and refused %0d at the fault",
           flushed_mid - flushed_before[0], refused_mid - refused_before);

  // the cut frame itself may or may not be counted as flushed
  if (flushed_mid - flushed_before[0] != longint'(Queued - sent_whole - 1) &&
      flushed_mid - flushed_before[0] != longint'(Queued - sent_whole)) begin
    tb_fail($sformatf(
            "LAN A flushed %0d frames at the fault, %0d queued behind the cut one",
            flushed_mid - flushed_before[0],
            Queued - sent_whole - 1
            ));
  end
  if (refused_mid != refused_before) tb_fail("LAN A refused frames it had queued");

  step("interlink frames during the fault");
  for (int i = 0; i < GivenInFault; i++) push_interlink(163, random_length(64, 1522));
  drain();

  step("cut frame");
  if (model.bad_out[0] - bad_before[0] != 1) begin
    tb_fail($sformatf(
            "LAN A sent %0d bad frames, the cut one expected", model.bad_out[0] - bad_before[0]));
  end
  if (model.bad_out[1] != bad_before[1]) tb_fail("LAN B sent a bad frame");
  if (lan_a_out.bad_items.size() > 0) begin
    int body;
    int mismatch;
    cut  = lan_a_out.bad_items[0];
    body = cut.data.size() - FcsBytes;
    if (!cut.preamble_ok) tb_fail("cut frame has a bad preamble");
    if (cut.code_error) tb_fail("cut frame ends in a control character other than terminate");
    if (!cut.fcs_stomped) tb_fail("cut frame does not end with the inverse of its FCS");
    if (body >= QueuedWireLen - FcsBytes + Trailer) tb_fail("the frame was sent whole");

    // the bytes before the stomped FCS begin one of the frames given
    mismatch = body;
    foreach (candidates[k]) begin
      int first_difference;
      first_difference = body;
      for (int i = 0; i < body && i < candidates[k].size(); i++) begin
        if (cut.data[i] !== candidates[k][i]) begin
          first_difference = i;
          break;
        end
      end
      if (first_difference == body) mismatch = -1;
    end
    if (mismatch >= 0) tb_fail("cut frame is not the beginning of any frame given");
    $display("BNL_INFO cut frame of %0d bytes on the wire, %0d sent when the fault was set",
             cut.data.size(), bytes_at_fault);
    if (lan_a_fault_cycle < 0) tb_fail({"no ", fault_name, " seen at the LAN A receive pins"});
    else if (cut.start_cycle > lan_a_fault_cycle) tb_fail("the fault came before the frame");
    else begin
      $display("BNL_MEASURE egress_link_drop_cut_port_cycles=%0d",
               cut.end_cycle - lan_a_fault_cycle);
      if (cut.end_cycle - lan_a_fault_cycle > CutBound) begin
        tb_fail($sformatf(
                "terminate %0d port cycles after the fault, at most %0d",
                cut.end_cycle - lan_a_fault_cycle,
                CutBound
                ));
      end
    end
    if (!remote_fault && lan_a_out.first_remote_fault_cycle >= 0 &&
        lan_a_out.first_remote_fault_cycle < cut.end_cycle) begin
      tb_fail("remote fault sent before the cut frame ended");
    end
  end

  // local fault is answered with remote fault, remote fault with idle
  if (!remote_fault && lan_a_out.remote_fault_words == remote_before) begin
    tb_fail("no remote fault answered on LAN A");
  end
  if (remote_fault && lan_a_out.fault_words != sequences_before) begin
    tb_fail("LAN A answered remote fault with sequence ordered sets");
  end

  step("counters and cells");
  for (int p = 0; p < 2; p++) begin
    read_port_mib(p, MIB_TX_STOMPED, stomped_after[p]);
    read_port_mib(p, MIB_FLUSHED, flushed_after[p]);
  end
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_after);
  sent_a = model.frames_out[0] - sent_before;
  $display("BNL_INFO LAN A sent %0d whole, flushed %0d, refused %0d of %0d", sent_a,
           flushed_after[0] - flushed_before[0], refused_after - refused_before,
           Queued + GivenInFault);
  if (stomped_after[0] - stomped_before[0] != 1) begin
    tb_fail($sformatf(
            "LAN A TX_STOMPED rose by %0d, 1 expected", stomped_after[0] - stomped_before[0]));
  end
  if (stomped_after[1] != stomped_before[1]) tb_fail("LAN B TX_STOMPED rose");
  if (flushed_after[1] != flushed_before[1]) tb_fail("LAN B FLUSHED rose");
  if (sent_a != sent_whole) tb_fail($sformatf("LAN A sent %0d frames whole", sent_a));
  if (flushed_after[0] != flushed_mid) tb_fail("LAN A flushed frames given during the fault");
  if (refused_after - refused_mid != longint'(GivenInFault)) begin
    tb_fail($sformatf(
            "LAN A refused %0d of the %0d frames given during the fault",
            refused_after - refused_mid,
            GivenInFault
            ));
  end
  expect_irq(IRQ_LINK_CHANGE, 1, "link drop");
  wait_cells_back(baseline, "link drop");

  step("link returns");
  if (remote_fault) begin
    release lan_a_rxd;
    release lan_a_rxc;
  end else begin
    lan_a_in.link_fault = 0;
  end
  wait_usable(4'hF);
  port_cycles(100);
  drain();
  model.tolerant_port[0] = 0;
  model.bad_frames_ok[0] = 0;
  sequences_before = lan_a_out.fault_words;
  for (int i = 0; i < 20; i++) begin
    push_interlink(164, random_length(64, 1522));
    void'(push_pair(165, random_length(64, 1528)));
  end
  drain();
  if (lan_a_out.fault_words != sequences_before) begin
    tb_fail("LAN A still sends fault sequences after the link returned");
  end
endtask

// FRAMES PAST THE QUEUES AT A LINK DROP, PORT RESET OR DISABLE
// LAN A's queue holds host frames for it alone, each 1,500-byte frame followed by six
// 60-byte ones. LAN A then loses its link, is reset or is disabled when the second long
// frame is cut_bytes out, so the short frames behind it have left the queue for the reader,
// the editor and the transmit path. Every frame given must be sent whole or be counted in
// MIB_FLUSHED or MIB_TX_STOMPED. Only a frame cut on the wire by a link fault before its
// last word reached the editor is counted in both, so a port reset or a disable counts
// each frame not sent exactly once.
typedef enum int {
  DROP_LOCAL_FAULT,
  DROP_REMOTE_FAULT,
  DROP_PORT_RESET,
  DROP_DISABLE
} drop_cause_e;

task automatic egress_drop_case(string what, drop_cause_e cause, int cut_bytes);
  localparam int Groups = 4;
  localparam int ShortFrames = 6;
  int given;
  int missing_before;
  int missing;
  longint seen_before;
  longint unsigned flushed[2];
  longint unsigned stomped[2];
  longint unsigned refused[2];
  longint counted;
  longint twice;

  read_port_mib(0, MIB_FLUSHED, flushed[0]);
  read_port_mib(0, MIB_TX_STOMPED, stomped[0]);
  read_admit_drops(0, refused[0]);
  missing_before = port_missing(0);

  step({what, ": long and short frames queued for LAN A"});
  host_in.gap_percent = 0;
  given = 0;
  seen_before = lan_a_out.frames_seen;
  for (int g = 0; g < Groups; g++) begin
    push_host(new_frame(san_mac(190), 1500), 4'b0001);
    for (int k = 0; k < ShortFrames; k++) push_host(new_frame(san_mac(190), 60), 4'b0001);
    given += 1 + ShortFrames;
  end
  while (!host_in.idle()) @(posedge clk_core);
  while (!(lan_a_out.frames_seen >= seen_before + longint'(ShortFrames + 1) &&
           lan_a_out.bytes_in_frame() >= cut_bytes)) begin
    @(posedge lan_a_clk);
  end

  step({what, " on LAN A in a long frame"});
  unique case (cause)
    DROP_LOCAL_FAULT: begin
      lan_a_in.link_fault = 1;
      port_cycles(300);
      lan_a_in.link_fault = 0;
    end
    DROP_REMOTE_FAULT: begin
      force lan_a_rxd = {2{RemoteFaultColumn}};
      force lan_a_rxc = 8'h11;
      port_cycles(300);
      release lan_a_rxd;
      release lan_a_rxc;
    end
    DROP_PORT_RESET: pulse_reset("lan_a", 20);
    DROP_DISABLE: begin
      set_port_enable(4'b1110);
      port_cycles(300);
      set_port_enable(4'b1111);
    end
    default: ;
  endcase
  wait_usable(4'hF);
  port_cycles(100);
  drain();

  read_port_mib(0, MIB_FLUSHED, flushed[1]);
  read_port_mib(0, MIB_TX_STOMPED, stomped[1]);
  read_admit_drops(0, refused[1]);
  missing = port_missing(0) - missing_before;
  counted = longint'(flushed[1] - flushed[0] + stomped[1] - stomped[0] + refused[1] - refused[0]);
  twice = counted - longint'(missing);
  $display("BNL_INFO %s: %0d frames given, %0d not sent, %0d flushed, %0d stomped, %0d refused",
           what, given, missing, flushed[1] - flushed[0], stomped[1] - stomped[0],
           refused[1] - refused[0]);
  if (missing == 0) tb_fail({what, ": every frame was sent, so nothing was cut"});
  if (stomped[1] - stomped[0] > 1) tb_fail({what, ": more than one frame stomped"});
  if (twice < 0 || twice > 1 || (twice == 1 && stomped[1] == stomped[0])) begin
    tb_fail($sformatf("%s: LAN A did not send %0d frames and counted %0d", what, missing, counted));
  end
  if ((cause == DROP_PORT_RESET || cause == DROP_DISABLE) && twice != 0) begin
    tb_fail($sformatf("%s: a frame not sent was counted twice", what));
  end
  if (cause == DROP_DISABLE && stomped[1] != stomped[0]) tb_fail({what, ": a frame was stomped"});
endtask

task automatic test_egress_drop_past_queues();
  model.lossy[0] = 1;
  model.bad_frames_ok[0] = 1;
  egress_drop_case("link fault", DROP_LOCAL_FAULT, 1440);
  egress_drop_case("port reset", DROP_PORT_RESET, 1440);
  egress_drop_case("remote fault", DROP_REMOTE_FAULT, 1000);
  egress_drop_case("port disable", DROP_DISABLE, 1440);

  step("LAN A after the cases");
  for (int i = 0; i < 20; i++) push_host(new_frame(san_mac(191), random_length(60, 1500)), 4'b0001);
  drain();
endtask

// LANS OVERSUBSCRIBED BY THE TRAILER
// The interlink runs at its line rate in 64-byte frames tagged with PCP 0,
// 3 and 6, and the host adds a 60-byte frame for both LANs after every
// eighth of them. Every frame leaves the LANs as 70 bytes, so each LAN is
// offered about 120% of its line rate. Every LAN class is strict, and the
// lowest class holds the PCP 0 and host frames.
function automatic int pcp_to_class(logic [2:0] pcp);
  return int'(pcp) * NumClasses / 8;
endfunction

task automatic test_oversubscribed();
  localparam int LowestThreshold = 64;  // cells, one 64-byte frame each
  localparam int ThresholdStep = 16;
  localparam int LanWireBytes = 70;
  localparam int HostEvery = 8;
  logic [2:0] pcps[3];
  int frames;
  int hosts;
  int offered[int];  // frames per class, the same for both LANs
  int offered_total;
  int frame_class[logic [63:0]];
  xgmii_item ingress[logic [63:0]];
  xgmii_item last_item;
  int higher_classes;
  realtime last_in;
  realtime frame_time;
  realtime class_interval;
  int per_higher_class;
  int wait_bound;
  int smallest;
  int past_queues;
  longint start;
  logic [31:0] boundary;

  frames = 3000;
  void'($value$plusargs("frames=%d", frames));
  smallest = MaxStoredBytes;
  pcps = '{3'd0, 3'd3, 3'd6};
  frame_time = realtime'(LanWireBytes + WireOverhead) * ByteTime;
  for (int c = 0; c < NumClasses; c++) offered[c] = 0;

  step("strict priority and low thresholds on the LANs");
  boundary = 32'((NumClasses - 1) << 8) | 32'((NumClasses - 1) << 12);
  reg_write(RegStrictBoundary, boundary);
  for (int p = 0; p < 2; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      reg_write(RegThresholdBase + 16'(32 * p + 4 * c), 32'(LowestThreshold + ThresholdStep * c));
    end
  end
  commit();
  port_cycles(20);
  model.seq_gaps_ok = 1;

  step("interlink at line rate with host frames");
  lan_a_out.log.delete();
  lan_b_out.log.delete();
  lan_a_out.keep_log  = 1;
  lan_b_out.keep_log  = 1;
  interlink_in.paused = 1;
  for (int i = 0; i < frames; i++) begin
    byte_q_t stored;
    int tclass;
    tclass = pcp_to_class(pcps[i%3]);
    stored = new_frame(san_mac(170 + i % 3), 64 - FcsBytes, 1, pcps[i%3]);
    if (stored.size() < smallest) smallest = stored.size();
    last_item = new_item(with_fcs(stored), tclass == 0);
    push_port(2, last_item);
    frame_class[model.key(pad60(stored))] = tclass;
    ingress[model.key(pad60(stored))] = last_item;
    offered[tclass]++;
  end
  start = interlink_in.frames_sent;
  interlink_in.paused = 0;
  hosts = frames / HostEvery;
  for (int h = 0; h < hosts; h++) begin
    byte_q_t stored;
    wait_sent(2, start + longint'(HostEvery * (h + 1)));
    stored = new_frame(san_mac(175), 60);
    if (stored.size() < smallest) smallest = stored.size();
    push_host(stored, 4'b0000, 1);
    frame_class[model.key(pad60(stored))] = 0;
    offered[0]++;
  end
  while (!host_in.idle()) @(posedge clk_core);
  last_in = $realtime;
  while (!last_item.sent) @(posedge interlink_clk);
  if (last_item.end_time > last_in) last_in = last_item.end_time;
  drain();
  lan_a_out.keep_log = 0;
  lan_b_out.keep_log = 0;

  offered_total = 0;
  higher_classes = 0;
  foreach (offered[c]) begin
    offered_total += offered[c];
    if (c > 0 && offered[c] > 0) higher_classes++;
  end

  // Under strict priority a frame of a higher class is taken by the reader
  // once the frames past the queues have room, so it waits at most
  // past_queues + 1 frame times after its admission. Each higher class is
  // offered one interlink frame in three, so its queue holds no more than
  // the frames that arrive in that wait. A frame above the lowest class then
  // waits at most for the admission, that wait and the classes above it.
  // Both LANs have the same bound.
  past_queues = frames_past_queues(PortLanA, smallest);
  class_interval = real'($size(pcps)) * realtime'(64 + WireOverhead) * ByteTime;
  per_higher_class = int'($ceil(real'(past_queues + 1) * frame_time / class_interval));
  wait_bound = int'($ceil(LateAdmission / frame_time)) + 1 + past_queues +
      per_higher_class * higher_classes;
  $display("BNL_MEASURE lan_frames_past_queues_bound=%0d smallest_stored=%0d", past_queues,
           smallest);

  for (int p = 0; p < 2; p++) begin
    xgmii_item log[$];
    int delivered[int];
    int low;
    int high;
    realtime first_out;
    real worst[2];  // waits in frame times, lowest class and the others
    string name;
    name = p == 0 ? "LAN A" : "LAN B";
    log  = p == 0 ? lan_a_out.log : lan_b_out.log;
    for (int c = 0; c < NumClasses; c++) delivered[c] = 0;
    worst = '{0.0, 0.0};
    first_out = log.size() > 0 ? log[0].start_time : 0.0;

    // frames delivered per class, and how long each waited
    foreach (log[i]) begin
      byte_q_t stored;
      logic [63:0] digest_value;
      int tclass;
      if (!log[i].fcs_ok) continue;
      stored = strip_fcs(log[i].data);
      if (!trailer_valid(stored)) continue;
      digest_value = model.key(drop_tail(stored, Trailer));
      if (!frame_class.exists(digest_value)) continue;
      tclass = frame_class[digest_value];
      delivered[tclass]++;
      if (ingress.exists(digest_value)) begin
        real waited;
        waited = (log[i].start_time - ingress[digest_value].end_time) / frame_time;
        if (waited > worst[tclass>0]) worst[tclass>0] = waited;
      end
    end

    // refusals in the lowest class only, each counted
    for (int c = 0; c < NumClasses; c++) begin
      longint unsigned refused;
      int lost;
      read_mib(port_counter(p, int'(MIB_ADMIT_DROP_CLASS0) + c), refused);
      lost = offered[c] - delivered[c];
      if (refused != longint'(lost)) begin
        tb_fail(
            $sformatf(
            "%s class %0d lost %0d frames, ADMIT_DROP_CLASS%0d reads %0d", name, c, lost, c, refused
            ));
      end
      if (c > 0 && lost != 0) tb_fail($sformatf("%s lost %0d class %0d frames", name, lost, c));
    end

    // refusals against the line rate
    model.oversubscribed_drops(offered_total, first_out, last_in, LanWireBytes, LowestThreshold, 1,
                               higher_classes, per_higher_class, past_queues, low, high);
    $display("BNL_MEASURE %s_lowest_class_drops=%0d range=%0d..%0d offered=%0d",
             p == 0 ? "lan_a" : "lan_b", offered[0] - delivered[0], low, high, offered_total);
    if (offered[0] - delivered[0] < low || offered[0] - delivered[0] > high) begin
      tb_fail($sformatf(
              "%s refused %0d frames, %0d to %0d expected at line rate",
              name,
              offered[0] - delivered[0],
              low,
              high
              ));
    end

    // strict priority: the higher classes pass the backlog of the lowest
    $display("BNL_MEASURE %s_longest_wait_frames lowest=%.1f higher=%.1f bound=%0d",
             p == 0 ? "lan_a" : "lan_b", worst[0], worst[1], wait_bound);
    if (worst[1] > real'(wait_bound)) begin
      tb_fail($sformatf("%s: a higher-class frame waited %.1f frame times", name, worst[1]));
    end
    if (worst[0] < real'(2 * wait_bound)) begin
      tb_fail($sformatf(
              "%s: the lowest class never built a backlog, longest wait %.1f", name, worst[0]));
    end
  end
endtask

// SKEW BEYOND THE DROP TABLE
// LAN A sends twice as many frames as the drop table holds before LAN B
// sends its copies, both at line rate, so live entries must be evicted. A
// copy whose entry was evicted may reach the interlink a second time but
// never a third, and every second delivery must be matched by a counted
// eviction (checked at the end of the test). LAN A stops before LAN B
// starts, because the second deliveries would otherwise take the interlink
// past its line rate.
task automatic test_skew_evict();
  int skew;
  int frames;
  int forced;
  longint unsigned evictions;

  skew   = 2 * DropEntries;
  frames = skew;
  void'($value$plusargs("skew=%d", skew));
  void'($value$plusargs("frames=%d", frames));
  forced = model.forced_evictions(skew);
  if (forced == 0) tb_fail($sformatf("a skew of %0d fits the drop table", skew));

  step("LAN A leads beyond the drop table");
  model.evictions_possible = 1;
  lan_b_in.paused = 1;
  for (int i = 0; i < frames; i++) void'(push_pair(180 + i % 8, 64));
  wait_sent(0, skew);
  lan_b_in.paused = 0;
  drain();

  // at least the forced evictions, and at most one per insert
  model.count(box_counter(MIB_DROP_EVICTIONS), longint'(forced));
  model.count(box_counter(MIB_DROP_EVICTIONS), longint'(2 * frames - forced), 1);
  read_box(MIB_DROP_EVICTIONS, evictions);
  $display("BNL_INFO skew %0d, %0d drop entries, %0d evictions (%0d forced), %0d second deliveries",
           skew, DropEntries, evictions, forced, interlink_excess());
endtask
