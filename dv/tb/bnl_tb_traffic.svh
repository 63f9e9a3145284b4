// Decision-rate and live link-failure tests of the top-level testbench.
// Register reads return whole words, of which a test checks some fields.
/* verilator lint_off UNUSEDSIGNAL */

// A static flag, so that forked feeders and readers see the test clear it.
bit traffic_running = 0;
bit table_watch_done = 1;
int table_reads = 0;
int node_found_reads = 0;
bit from_host[logic [63:0]];  // digests of the host frames of a shared source

// TABLE ACCESS
task automatic table_access(int table_id, table_op_e op, int index, logic [127:0] data,
                            output bit found, output bit error, output logic [127:0] entry);
  logic [31:0] value;
  int tries;
  reg_write(RegTableIndex, 32'(index));
  if (op == TABLE_OP_SEARCH || op == TABLE_OP_WRITE) begin
    for (int w = 0; w < 4; w++) reg_write(RegTableDataBase + 16'(4 * w), data[32*w+:32]);
  end
  reg_write(RegTableControl, 32'h100 | 32'(table_id << 2) | 32'(op));
  tries = 0;
  do begin
    reg_read(RegTableControl, value);
    tries++;
  end while (value[8] && tries < 400);
  if (value[8] || !value[9]) tb_fail($sformatf("table access never finished, control %h", value));
  found = value[10];
  error = value[11];
  for (int w = 0; w < 4; w++) begin
    logic [31:0] word;
    reg_read(RegTableDataBase + 16'(4 * w), word);
    entry[32*w+:32] = word;
  end
endtask

// Searches the node table for one DAN and reads drop entries in turn while
// traffic runs. The node's highest number may only move forward and never
// past the last number given to it.
task automatic watch_tables(int node);
  logic [23:0] last_highest;
  bit have_highest;
  int index;
  have_highest = 0;
  index = 0;
  table_watch_done = 0;
  while (traffic_running) begin
    bit found;
    bit error;
    logic [127:0] entry;
    logic [23:0] highest;

    table_access(TABLE_NODE, TABLE_OP_SEARCH, 0, {80'd0, dan_mac(node)}, found, error, entry);
    if (error) tb_fail("node table search met an uncorrectable entry");
    if (found) begin
      node_found_reads++;
      highest = {entry[71:64], entry[63:48]};
      if (entry[47:0] != dan_mac(node) || !entry[95]) begin
        tb_fail($sformatf("node search returned %h", entry));
      end
      if (have_highest && highest < last_highest) begin
        tb_fail($sformatf("node highest moved back from %h to %h", last_highest, highest));
      end
      if (int'(highest) >= int'(next_seq[node])) begin
        tb_fail($sformatf("node highest %h beyond the last number sent", highest));
      end
      last_highest = highest;
      have_highest = 1;
    end

    table_access(TABLE_DROP, TABLE_OP_READ, index, '0, found, error, entry);
    if (error) tb_fail($sformatf("drop entry %0d read as uncorrectable", index));
    index = (index + 37) % DropEntries;
    table_reads += 2;
  end
  table_watch_done = 1;
endtask

// EGRESS ACCOUNTING
// Frames the model expected on a port that never left it.
function automatic int port_missing(int port);
  logic [63:0] digest_value;
  int missing;
  missing = 0;
  if (!model.expected[port].first(digest_value)) return 0;
  do begin
    if (model.expected[port][digest_value].got < model.expected[port][digest_value].min_count) begin
      missing += model.expected[port][digest_value].min_count -
          model.expected[port][digest_value].got;
    end
  end while (model.expected[port].next(
      digest_value
  ));
  return missing;
endfunction

task automatic read_admit_drops(int port, output longint unsigned total);
  longint unsigned value;
  total = 0;
  for (int c = 0; c < NumClasses; c++) begin
    read_mib(port_counter(port, int'(MIB_ADMIT_DROP_CLASS0) + c), value);
    total += value;
  end
endtask

// LAN DRIVERS BY PORT
function automatic void lan_drop_link(int port);
  if (port == 0) lan_a_in.drop_link();
  else lan_b_in.drop_link();
endfunction

function automatic void lan_restore_link(int port);
  if (port == 0) lan_a_in.restore_link();
  else lan_b_in.restore_link();
endfunction

function automatic longint lan_offered(int port);
  if (port == 0) return lan_a_in.frames_sent + lan_a_in.frames_lost;
  return lan_b_in.frames_sent + lan_b_in.frames_lost;
endfunction

function automatic longint lan_lost(int port);
  return port == 0 ? lan_a_in.frames_lost : lan_b_in.frames_lost;
endfunction

function automatic longint remote_faults_sent(int port);
  return port == 0 ? lan_a_out.remote_fault_words : lan_b_out.remote_fault_words;
endfunction

task automatic wait_unusable(int port);
  logic [31:0] value;
  int tries;
  tries = 0;
  do begin
    port_cycles(20);
    reg_read(RegLanStatus, value);
    tries++;
  end while (value[8+port] && tries < 200);
  if (value[8+port]) tb_fail($sformatf("port %0d still usable after its link dropped", port));
endtask

// Frames of one source that enter from the interlink and from the host take
// numbers from one counter in the order they meet in the decision pipeline,
// which the model does not know. Each port's frames must still be numbered
// in order, and no number may be given twice.
function automatic void check_shared_numbers(mac_t source);
  bit used[logic [15:0]];
  logic [15:0] previous[2];
  bit have_previous[2];
  have_previous = '{0, 0};
  for (int i = 0; i < model.source_order[source].size(); i++) begin
    logic [63:0] digest_value;
    logic [15:0] seq;
    logic [15:0] step_size;
    int part;
    digest_value = model.source_order[source][i];
    if (model.lan_seq[0].exists(digest_value)) seq = model.lan_seq[0][digest_value];
    else if (model.lan_seq[1].exists(digest_value)) seq = model.lan_seq[1][digest_value];
    else continue;
    if (used.exists(seq)) tb_fail($sformatf("number %0d given twice to source %h", seq, source));
    used[seq] = 1;
    part = from_host.exists(digest_value);
    step_size = seq - previous[part];
    if (have_previous[part] && (step_size == 16'd0 || step_size > 16'd32767)) begin
      tb_fail($sformatf("source %h numbered %0d after %0d", source, seq, previous[part]));
    end
    previous[part] = seq;
    have_previous[part] = 1;
  end
  $display("BNL_INFO %0d numbers of source %h checked, %0d host frames given", used.size(), source,
           from_host.size());
  model.source_order.delete(source);
endfunction

// WORST-CASE RATE THROUGH THE DECISION PIPELINE
// One DAN on both LANs, one SAN on the interlink, all 64-byte frames at line
// rate, and the host sending 64-byte frames as fast as the arbiter lets it.
// Every DAN record meets the same node entry and every SAN and host record
// the same proxy entry, while the scrubber and software table reads take
// their slots. The LANs are oversubscribed by the interlink and host frames
// with their trailers, so their class 0 threshold is lowered to leave the
// buffer room for the LAN frames, and each frame missing on a LAN must be
// an admission refusal. The LAN clocks differ by 70 ppm, so over 15,000
// frames the copies of the two LANs slide through a whole frame period
// against each other and meet in consecutive cycles at some point. With
// +shared_source=1 the host sends as the interlink's SAN, so that one proxy
// entry takes both streams.
task automatic test_worst_rate();
  int frames;
  int skew;
  int dan;
  int san;
  int host_node;
  longint start_cycle;
  longint window;
  longint host_start;
  longint host_frames;
  longint records;
  longint unsigned overflow[3];
  longint closest;
  int shared_source;
  mac_t host_source;

  frames = 15000;
  skew = 3;
  shared_source = 0;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("skew=%d", skew));
  void'($value$plusargs("shared_source=%d", shared_source));
  dan = 160;
  san = 161;
  host_node = 162;
  host_source = shared_source != 0 ? san_mac(san) : san_mac(host_node);

  step("scrub on, LAN class 0 thresholds at 256 cells");
  reg_write(RegScrubControl, 32'h1);
  for (int port = 0; port < 2; port++) reg_write(RegThresholdBase + 16'(port * 32), 32'd256);
  commit();
  model.lossy[0] = 1;
  model.lossy[1] = 1;
  model.seq_gaps_ok = 1;
  model.count(model.port_mib(PortHost, MIB_NO_BUFFER), 0);
  required_evictions_zero = 1;
  host_in.gap_percent = 0;

  step("line-rate streams with host frames and table reads");
  lan_a_in.paused = 1;
  lan_b_in.paused = 1;
  interlink_in.paused = 1;
  for (int i = 0; i < frames; i++) begin
    void'(push_pair(dan, 64));
    push_interlink(san, 64);
  end
  traffic_running  = 1;
  table_watch_done = 0;
  fork
    watch_tables(dan);
    // closest pair of LAN A and LAN B frame ends, in core cycles
    begin
      longint end_a;
      longint end_b;
      longint count_a;
      longint count_b;
      end_a   = -1000;
      end_b   = -1000;
      count_a = lan_a_in.frames_sent;
      count_b = lan_b_in.frames_sent;
      closest = 1000;
      while (traffic_running) begin
        @(posedge clk_core);
        if (lan_a_in.frames_sent != count_a) end_a = core_cycles;
        if (lan_b_in.frames_sent != count_b) end_b = core_cycles;
        if (lan_a_in.frames_sent != count_a || lan_b_in.frames_sent != count_b) begin
          if (end_a >= 0 && end_b >= 0 && (end_a > end_b ? end_a - end_b : end_b - end_a) < closest)
            closest = end_a > end_b ? end_a - end_b : end_b - end_a;
        end
        count_a = lan_a_in.frames_sent;
        count_b = lan_b_in.frames_sent;
      end
    end
    while (traffic_running) begin
      while (host_in.pending.size() < 8) begin
        byte_q_t stored;
        stored = new_frame(host_source, 64 - FcsBytes);
        from_host[model.key(pad60(stored))] = 1;
        push_host(stored, 4'b0000);
      end
      @(posedge clk_core);
    end
  join_none
  start_cycle = core_cycles;
  host_start = host_in.packets_sent;
  lan_a_in.paused = 0;
  interlink_in.paused = 0;
  wait_sent(0, skew);
  lan_b_in.paused = 0;
  while (!(lan_a_in.idle() && lan_b_in.idle() && interlink_in.idle())) @(posedge clk_core);
  window = core_cycles - start_cycle;
  host_frames = host_in.packets_sent - host_start;
  traffic_running = 0;
  wait (table_watch_done);
  drain();

  step("rate and accounting");
  if (shared_source != 0) check_shared_numbers(host_source);
  records = 3 * longint'(frames) + host_frames;
  $display("BNL_MEASURE worst_rate_records_per_100_core_cycles=%0.2f",
           100.0 * real'(records) / real'(window));
  $display("BNL_MEASURE worst_rate_same_node_records_per_100_core_cycles=%0.2f",
           100.0 * real'(2 * frames) / real'(window));
  $display("BNL_MEASURE worst_rate_host_frames_per_100_core_cycles=%0.2f",
           100.0 * real'(host_frames) / real'(window));
  $display("BNL_INFO %0d records in %0d core cycles: %0d per LAN, %0d interlink, %0d host",
           records, window, frames, frames, host_frames);
  $display("BNL_INFO closest LAN A and LAN B frame ends %0d core cycles apart", closest);
  $display("BNL_INFO %0d table accesses, node entry found %0d times", table_reads,
           node_found_reads);
  if (node_found_reads == 0) tb_fail("the DAN's node entry was never found by a search");
  for (int port = 0; port < 3; port++) read_port_mib(port, MIB_RX_OVERFLOW, overflow[port]);
  $display("BNL_MEASURE worst_rate_rx_overflow=%0d,%0d,%0d", overflow[0], overflow[1], overflow[2]);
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

// A LAN FAILS AND RETURNS UNDER TRAFFIC
// Both LANs run the same random frames at line rate, LAN A ahead by a few
// frames. The link of one LAN drops in mid-frame, stays down while the
// stream goes on and comes back in mid-stream. Frames due on it while it is
// down are lost on the wire. Interlink frames at about half the line rate,
// and a burst of host frames that builds a queue on both LANs just before
// the drop, give the failing LAN frames to flush.
task automatic test_lan_fail_live(int port);
  string name;
  int frames_before;
  int frames_down;
  int frames_after;
  int skew;
  int burst;
  int total;
  int baseline;
  int missing;
  int interlink_missing;
  int duplicates;
  longint host_start;
  longint drop_offered;
  longint unsigned truncated;
  longint unsigned code_errors;
  longint unsigned flushed;
  longint unsigned refused;
  longint unsigned stomped;
  longint unsigned evictions;
  longint unsigned counted;

  name = port == 0 ? "lan_a_fail_live" : "lan_b_fail_live";
  frames_before = 1000;
  frames_down = 3000;
  frames_after = 1500;
  skew = 20;
  burst = 40;
  void'($value$plusargs("before=%d", frames_before));
  void'($value$plusargs("down=%d", frames_down));
  void'($value$plusargs("after=%d", frames_after));
  void'($value$plusargs("skew=%d", skew));
  total = frames_before + frames_down + frames_after;
  read_cells(baseline);
  model.lossy[port] = 1;
  model.bad_frames_ok[port] = 1;

  step("both LANs at line rate, interlink traffic");
  lan_b_in.paused = 1;
  for (int i = 0; i < total; i++) void'(push_pair(170 + i % 4, random_length(64, 1522)));
  interlink_in.min_ipg = 500;
  traffic_running = 1;
  fork
    while (traffic_running) begin
      if (interlink_in.pending.size() < 4) push_interlink(175, random_length(64, 1522));
      @(posedge interlink_clk);
    end
  join_none
  wait_sent(0, skew);
  lan_b_in.paused = 0;

  wait_sent(port, frames_before);
  step("host burst for both LANs");
  host_start = host_in.packets_sent;
  host_in.gap_percent = 0;
  for (int i = 0; i < burst; i++) push_host(new_frame(san_mac(176), 1500), 4'b0000);
  while (host_in.packets_sent < host_start + 3 * burst / 4) @(posedge clk_core);
  clear_irqs();

  step("link drops in mid-frame");
  lan_drop_link(port);
  drop_offered = lan_offered(port);
  wait_unusable(port);
  expect_irq(IRQ_LINK_CHANGE, 1, name);
  while (lan_offered(port) < drop_offered + longint'(frames_down)) @(posedge interlink_clk);
  if (remote_faults_sent(port) == 0) tb_fail("no remote fault sent back while the link was down");

  step("link returns in mid-stream");
  lan_restore_link(port);
  wait_usable(4'hF);
  while (!(lan_a_in.idle() && lan_b_in.idle())) @(posedge interlink_clk);
  traffic_running = 0;
  drain();

  step("losses, duplicates and cells");
  read_port_mib(port, MIB_RX_TRUNCATED, truncated);
  read_port_mib(port, MIB_RX_CODE_ERRORS, code_errors);
  read_port_mib(port, MIB_FLUSHED, flushed);
  read_port_mib(port, MIB_TX_STOMPED, stomped);
  read_admit_drops(port, refused);
  read_box(MIB_DROP_EVICTIONS, evictions);
  if (truncated != 1 || code_errors != 0) begin
    tb_fail($sformatf("cut frame counted %0d truncated, %0d code errors", truncated, code_errors));
  end

  // A frame cut on the wire by the drop may be counted both as flushed and
  // as stomped.
  missing = port_missing(port);
  counted = flushed + refused + stomped;
  $display("BNL_INFO port %0d: %0d frames not sent, %0d flushed, %0d refused, %0d stomped", port,
           missing, flushed, refused, stomped);
  if (longint'(counted) < longint'(missing) || longint'(counted) > longint'(missing) + 1 ||
      stomped > 1) begin
    tb_fail($sformatf("port %0d lost %0d frames, counted %0d", port, missing, counted));
  end
  if (flushed == 0) tb_fail("nothing was queued for the failing LAN when it dropped");
  wait_cells_back(baseline, name);

  interlink_missing = port_missing(PortInterlink);
  duplicates = interlink_excess();
  $display("BNL_MEASURE %s_unique_frames=%0d", name, total);
  $display("BNL_MEASURE %s_lost_on_failed_lan=%0d", name, lan_lost(port) + 1);
  $display("BNL_MEASURE %s_interlink_losses=%0d", name, interlink_missing);
  $display("BNL_MEASURE %s_interlink_duplicates=%0d", name, duplicates);
  $display("BNL_MEASURE %s_evictions=%0d", name, evictions);
  $display("BNL_MEASURE %s_egress_flushed_refused_stomped=%0d,%0d,%0d", name, flushed, refused,
           stomped);
endtask
/* verilator lint_on UNUSEDSIGNAL */
