// Loss, skew and host-load tests of the top-level testbench.

// LOSSES ON BOTH LANS
// Three DANs send frames of one length round robin on both LANs. Each copy
// is lost on the wire with a chance of about 1 %, and a lost copy keeps its
// time on the wire as idle. One LAN leads by a few frames and the other
// starts half a frame period later, so the frame ends of the two LANs stay
// apart by far more than the ordering slack of the ingress paths, and the
// box and the model see the copies of one node in the same order. Node 0
// wraps its sequence. Node 1 loses nothing in the first run, so it holds no
// drop entry when it restarts, which keeps the restart within the limits of
// the drop table. It restarts half the sequence space on, so its first new
// number lies just ahead of the point half the space from its highest and
// the next ones just behind it. The LAN that leads changes with the restart
// and loses that first frame, so the leading LAN's next frames fall behind
// the highest while the trailing LAN's first one is ahead of it.
localparam int LossWireBytes = 128;
localparam int LossNodes = 3;

int loss_count[2] = '{0, 0};
int loss_permille = 10;

function automatic longint offered_on(int port);
  if (port == 0) return lan_a_in.frames_sent + lan_a_in.frames_lost;
  return lan_b_in.frames_sent + lan_b_in.frames_lost;
endfunction

// One run of pairs. The trailing LAN is released once the leading one has
// offered `skew` frames, half a frame period after the end of the last.
task automatic loss_segment(int pairs, int leading, int skew, int lossless_node,
                            int lost_on_leading = -1);
  longint start;
  int trailing;
  trailing = 1 - leading;
  if (trailing == 0) lan_a_in.paused = 1;
  else lan_b_in.paused = 1;
  start = offered_on(leading);
  for (int i = 0; i < pairs; i++) begin
    void'(push_pair(250 + i % LossNodes, LossWireBytes));
    if (i == lost_on_leading) begin
      if (leading == 0) lan_a_in.pending[$].lost = 1;
      else lan_b_in.pending[$].lost = 1;
      loss_count[leading]++;
    end
    // the copies that set the skew are never lost, so the release is timed
    // from a frame end
    if (i >= skew + 2 && i % LossNodes != lossless_node) begin
      if ($urandom_range(999, 0) < loss_permille) begin
        lan_a_in.pending[$].lost = 1;
        loss_count[0]++;
      end
      if ($urandom_range(999, 0) < loss_permille) begin
        lan_b_in.pending[$].lost = 1;
        loss_count[1]++;
      end
    end
  end
  while (offered_on(leading) < start + longint'(skew)) begin
    if (leading == 0) @(posedge lan_a_clk);
    else @(posedge lan_b_clk);
  end
  #(realtime'(LossWireBytes + WireOverhead) * ByteTime / 2.0);
  lan_a_in.paused = 0;
  lan_b_in.paused = 0;
  drain();
endtask

task automatic test_both_lose();
  int window;
  int pairs;
  int skew;
  int duplicates;
  int unique_frames;
  longint unsigned evictions;
  longint unsigned invalidated;
  longint unsigned out_of_window;
  logic [63:0] digest_value;

  window = 0;
  pairs = 600;
  skew = 7;
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("pairs=%d", pairs));
  void'($value$plusargs("skew=%d", skew));
  void'($value$plusargs("loss_permille=%d", loss_permille));
  if (window > 0) begin
    step("sequence window");
    reg_write(RegSeqWindow, 32'(window));
    commit();
    port_cycles(20);
    model.seq_window = window;
  end
  next_seq[250] = 16'(65536 - pairs / (2 * LossNodes));
  next_seq[251] = 16'd1000;
  next_seq[252] = 16'd32000;

  step("LAN A leads, node 0 wraps");
  loss_segment(pairs, 0, skew, 1);

  step("node 1 restarts half the sequence space on, LAN B leads");
  next_seq[251] = next_seq[251] + 16'd32766;
  loss_segment(pairs, 1, skew, -1, 1);

  // every unique frame at most once on the interlink, unless counted
  duplicates = 0;
  unique_frames = 0;
  if (model.expected[PortInterlink].first(digest_value)) begin
    do begin
      unique_frames++;
      if (model.expected[PortInterlink][digest_value].got > 1) begin
        duplicates += model.expected[PortInterlink][digest_value].got - 1;
        $display("BNL_INFO delivered %0d times: %s", model.expected[PortInterlink][digest_value].got,
                 model.description[digest_value]);
      end
    end while (model.expected[PortInterlink].next(
        digest_value
    ));
  end
  read_box(MIB_DROP_EVICTIONS, evictions);
  read_box(MIB_DROP_UNCORRECTABLE, invalidated);
  read_box(MIB_OUT_OF_WINDOW, out_of_window);
  required_evictions_zero = 1;
  $display("BNL_INFO window %0d, %0d pairs, lost %0d on LAN A and %0d on LAN B",
           window > 0 ? window : 16384, 2 * pairs, loss_count[0], loss_count[1]);
  $display("BNL_INFO %0d unique frames at the interlink, %0d delivered twice, %0d by the rules alone",
           unique_frames, duplicates, model.rule_duplicates);
  $display("BNL_INFO counters: evictions %0d, invalidated %0d, out of window %0d (model %0d)",
           evictions, invalidated, out_of_window, model.out_of_window);
  if (loss_count[0] == 0 || loss_count[1] == 0) tb_fail("no copy was lost on one of the LANs");
  if (longint'(duplicates) > longint'(evictions + invalidated)) begin
    tb_fail($sformatf("%0d duplicates delivered, %0d counted by evictions and invalidations",
                      duplicates, evictions + invalidated));
  end
  if (out_of_window == 0) tb_fail("no frame was out of window, so no resynchronization ran");
endtask

// HOST STREAM PHASE AGAINST THREE PORTS AT LINE RATE
// One DAN on both LANs and one SAN on the interlink send 64-byte frames at
// line rate, and the host sends one-line frames with the SAN's source
// address, back to back. In each step the host stream starts a given number
// of core cycles after a LAN A frame end and runs for a fixed number of LAN A
// frames, and the steps move that start by one core cycle at a time. No port
// may lose a frame to ingress overflow at any phase, the interlink must get
// every LAN frame, and each frame missing on a LAN must be an admission
// refusal. The first step measures the host frame period, and the steps
// spread their starts evenly over one period, one core cycle apart when the
// period is short.
bit host_feeding = 0;

task automatic host_phase_step(int phase, int step_frames, output longint sent,
                               output longint cycles);
  longint first_cycle;
  longint first_sent;
  longint frames_at_start;
  step($sformatf("host stream %0d core cycles after a LAN A frame end", phase));
  frames_at_start = lan_a_in.frames_sent;
  while (lan_a_in.frames_sent == frames_at_start) @(posedge lan_a_clk);
  frames_at_start = lan_a_in.frames_sent;
  repeat (phase) @(posedge clk_core);
  first_cycle = core_cycles;
  first_sent = host_in.packets_sent;
  host_feeding = 1;
  wait_sent(0, frames_at_start + longint'(step_frames));
  host_feeding = 0;
  while (!host_in.idle()) @(posedge clk_core);
  sent = host_in.packets_sent - first_sent;
  cycles = core_cycles - first_cycle;
endtask

task automatic test_host_phase();
  localparam int MaxSteps = 16;
  int steps;
  int step_frames;
  int host_bytes;
  int dan;
  int san;
  int frames;
  mac_t host_source;
  longint host_sent[$];
  longint host_cycles[$];
  longint total_sent;
  longint total_cycles;
  real slowest;
  int period;
  int stride;
  longint unsigned overflow[3];

  steps = 1;
  stride = 1;
  period = 0;
  step_frames = 150;
  host_bytes = 20;
  void'($value$plusargs("step_frames=%d", step_frames));
  void'($value$plusargs("host_bytes=%d", host_bytes));
  dan = 163;
  san = 164;
  host_source = san_mac(san);
  frames = step_frames + 20;

  step("LAN class 0 thresholds at 256 cells");
  for (int port = 0; port < 2; port++) reg_write(RegThresholdBase + 16'(port * 32), 32'd256);
  commit();
  model.lossy[0] = 1;
  model.lossy[1] = 1;
  model.seq_gaps_ok = 1;
  model.count(model.port_mib(PortHost, MIB_NO_BUFFER), 0);
  required_evictions_zero = 1;
  host_in.gap_percent = 0;

  step("ports at line rate");
  lan_a_in.paused = 1;
  lan_b_in.paused = 1;
  interlink_in.paused = 1;
  for (int i = 0; i < frames; i++) begin
    void'(push_pair(dan, 64));
    push_interlink(san, 64);
  end
  host_feeding = 0;
  fork
    forever begin
      while (host_feeding && host_in.pending.size() < 8) begin
        byte_q_t stored;
        stored = new_frame(host_source, host_bytes);
        from_host[model.key(pad60(stored))] = 1;
        push_host(stored, 4'b0000);
      end
      @(posedge clk_core);
    end
  join_none
  lan_a_in.paused = 0;
  interlink_in.paused = 0;
  wait_sent(0, 3);
  lan_b_in.paused = 0;
  wait_sent(0, longint'(step_frames));

  for (int index = 0; index < steps; index++) begin
    longint sent;
    longint cycles;
    for (int i = 0; i < step_frames + 10; i++) begin
      void'(push_pair(dan, 64));
      push_interlink(san, 64);
    end
    host_phase_step(index * stride, step_frames, sent, cycles);
    host_sent.push_back(sent);
    host_cycles.push_back(cycles);
    if (index == 0 && sent > 0) begin
      period = int'($ceil(real'(cycles) / real'(sent)));
      steps = period < MaxSteps ? period : MaxSteps;
      stride = (period + steps - 1) / steps;
    end
  end
  drain();

  step("rate and accounting");
  check_shared_numbers(host_source);
  total_sent = 0;
  total_cycles = 0;
  slowest = 1.0e9;
  foreach (host_sent[i]) begin
    real rate;
    total_sent += host_sent[i];
    total_cycles += host_cycles[i];
    rate = 100.0 * real'(host_sent[i]) / real'(host_cycles[i]);
    if (rate < slowest) slowest = rate;
    $display("BNL_INFO phase %0d: %0d host frames in %0d core cycles", i, host_sent[i],
             host_cycles[i]);
  end
  $display("BNL_MEASURE host_phase_host_frames_per_100_core_cycles=%0.2f",
           100.0 * real'(total_sent) / real'(total_cycles));
  $display("BNL_MEASURE host_phase_slowest_step_host_frames_per_100_core_cycles=%0.2f", slowest);
  $display("BNL_INFO %0d phase steps %0d core cycles apart, first host frame period %0d", steps,
           stride, period);
  if (total_sent == 0 || period == 0) tb_fail("the host sent no frame");
  for (int port = 0; port < 3; port++) read_port_mib(port, MIB_RX_OVERFLOW, overflow[port]);
  $display("BNL_MEASURE host_phase_rx_overflow=%0d,%0d,%0d", overflow[0], overflow[1], overflow[2]);
  if (overflow[0] + overflow[1] + overflow[2] != 0) tb_fail("port frames lost to ingress overflow");
  for (int port = 0; port < 2; port++) begin
    int missing;
    longint unsigned refused;
    longint unsigned flushed;
    missing = port_missing(port);
    read_admit_drops(port, refused);
    read_port_mib(port, MIB_FLUSHED, flushed);
    $display("BNL_INFO port %0d: %0d frames not sent, %0d refused by admission, %0d flushed", port,
             missing, refused, flushed);
    if (longint'(missing) != longint'(refused + flushed)) begin
      tb_fail($sformatf("port %0d lost %0d frames, counted %0d", port, missing, refused + flushed));
    end
  end
endtask
