// Register rules of the table access, counter and class notes.
/* verilator lint_off UNUSEDSIGNAL */

// TABLE ACCESS WHILE BUSY
localparam int TableDrop = 0;
localparam int TableNode = 1;
localparam int TableProxy = 2;
localparam int OpRead = 0;
localparam int OpWrite = 1;
localparam int OpInvalidate = 2;
localparam int OpSearch = 3;
localparam logic [127:0] DropEntryLayout = {
  32'd0, 16'hFFFF, 5'd0, 3'b111, 8'hFF, 64'hFFFF_FFFF_FFFF_FFFF
};

function automatic logic [31:0] table_start(int table_id, int op);
  return 32'h100 | 32'(table_id << 2) | 32'(op);
endfunction

task automatic table_wait_done(string what, output logic [31:0] control);
  int tries;
  tries = 0;
  do begin
    reg_read(OffTableControl, control);
    tries++;
  end while (control[8] && tries < 400);
  if (control[8] || !control[9]) tb_fail($sformatf("%s: control %h, never done", what, control));
endtask

task automatic table_result(output int index, output logic [127:0] entry);
  logic [31:0] value;
  reg_read(OffTableIndex, value);
  index = int'(value[15:0]);
  for (int w = 0; w < 4; w++) begin
    reg_read(OffTableData + 16'(4 * w), value);
    entry[32*w+:32] = value;
  end
endtask

// One operation with nothing else in flight.
task automatic table_alone(string what, int table_id, int op, int index, logic [127:0] data,
                           output bit found, output int result_index, output logic [127:0] entry);
  logic [31:0] control;
  reg_write(OffTableIndex, 32'(index));
  if (op == OpWrite || op == OpSearch) begin
    for (int w = 0; w < 4; w++) reg_write(OffTableData + 16'(4 * w), data[32*w+:32]);
  end
  reg_write(OffTableControl, table_start(table_id, op));
  table_wait_done(what, control);
  found = control[10];
  if (control[11]) tb_fail($sformatf("%s: error bit set", what));
  table_result(result_index, entry);
endtask

// Starts an operation and offers a second write a number of core cycles
// after the start was answered. Returns the answer to the second write.
task automatic start_then_write(logic [31:0] command, logic [15:0] addr, logic [31:0] data, int gap,
                                output logic [1:0] resp);
  logic [1:0] start_resp;
  axil.zero_delay = 1;
  access_write(OffTableControl, command, start_resp);
  repeat (gap) @(posedge clk_core);
  access_write(addr, data, resp);
  axil.zero_delay = 0;
  if (start_resp != RespOkay) tb_fail($sformatf("start %h answered %0d", command, start_resp));
endtask

int busy_refused[3];
int busy_taken[3];

// A refused write must leave the register and the running operation as
// they were. An accepted one must have come after the operation finished,
// so its value stays and the operation's result is whole.
task automatic test_regs_table_busy();
  localparam int Trials = 24;
  logic [127:0] node_key;
  logic [127:0] proxy_key;
  logic [127:0] learned_node;
  logic [127:0] learned_proxy;
  logic [127:0] entry;
  logic [127:0] written;
  logic [31:0] control;
  logic [31:0] value;
  logic [1:0] resp;
  int node_index;
  int proxy_index;
  int drop_index;
  int index;
  bit found;

  model.check_counters = 0;
  busy_refused = '{0, 0, 0};
  busy_taken = '{0, 0, 0};

  step("entries learned by traffic");
  for (int i = 0; i < 4; i++) void'(push_pair(240, random_length(64, 300)));
  push_interlink(241, 200);
  drain();
  node_key  = {80'd0, dan_mac(240)};
  proxy_key = {80'd0, san_mac(241)};
  table_alone("node search", TableNode, OpSearch, 0, node_key, found, node_index, learned_node);
  if (!found) tb_fail("learned node not found");
  table_alone("proxy search", TableProxy, OpSearch, 0, proxy_key, found, proxy_index,
              learned_proxy);
  if (!found) tb_fail("learned proxy entry not found");
  drop_index = 0;
  do begin
    drop_index += 5;
    table_alone("free drop entry", TableDrop, OpRead, drop_index, '0, found, index, entry);
  end while (found && drop_index < 200);
  if (found) tb_fail("no free drop entry among the first indices");
  $display("BNL_INFO node entry %0d, proxy entry %0d, free drop entry %0d", node_index,
           proxy_index, drop_index);

  step("index written during a node read");
  for (int trial = 0; trial < Trials; trial++) begin
    int other;
    other = (node_index + 1 + trial) % NodeEntries;
    reg_write(OffTableIndex, 32'(node_index));
    start_then_write(table_start(TableNode, OpRead), OffTableIndex, 32'(other), 2 * trial, resp);
    table_wait_done("node read", control);
    table_result(index, entry);
    if (resp == RespSlverr) begin
      busy_refused[0]++;
      if (index != node_index || entry != learned_node || !control[10]) begin
        tb_fail($sformatf(
                "refused index write: index %0d entry %h, read of %0d gives %h",
                index,
                entry,
                node_index,
                learned_node
                ));
      end
    end else if (resp == RespOkay) begin
      busy_taken[0]++;
      if (index != other || entry != learned_node) begin
        tb_fail($sformatf("accepted index write of %0d: index %0d entry %h", other, index, entry));
      end
    end else tb_fail($sformatf("index write answered %0d", resp));
  end

  step("data written during a drop-table write");
  for (int trial = 0; trial < Trials; trial++) begin
    int word;
    logic [31:0] other;
    bit result_found;
    int result_index;
    logic [127:0] result;
    word = trial % 4;
    written = {$urandom(), $urandom(), $urandom(), $urandom()};
    written[47:0] = {32'h0200_0000, 16'h5000 + 16'(trial)};
    written[95:80] = 16'd0;  // stamped at time 0, far within the forget time
    written &= DropEntryLayout;
    other = ~written[32*word+:32];
    reg_write(OffTableIndex, 32'(drop_index));
    for (int w = 0; w < 4; w++) reg_write(OffTableData + 16'(4 * w), written[32*w+:32]);
    start_then_write(table_start(TableDrop, OpWrite), OffTableData + 16'(4 * word), other,
                     2 * trial, resp);
    table_wait_done("drop write", control);
    reg_read(OffTableData + 16'(4 * word), value);
    if (resp == RespSlverr) begin
      busy_refused[1]++;
      if (value == other) tb_fail($sformatf("refused data write to word %0d was stored", word));
    end else if (resp == RespOkay) begin
      busy_taken[1]++;
      if (value != other) begin
        tb_fail($sformatf("accepted data write %h to word %0d reads %h", other, word, value));
      end
    end else tb_fail($sformatf("data write answered %0d", resp));
    table_alone("drop read back", TableDrop, OpRead, drop_index, '0, result_found, result_index,
                result);
    if (!result_found || result != written) begin
      tb_fail($sformatf(
              "drop entry %0d reads %0d %h, %h written", drop_index, result_found, result, written
              ));
    end
    table_alone("drop invalidate", TableDrop, OpInvalidate, drop_index, '0, result_found,
                result_index, result);
  end

  // An accepted start runs on the result of the proxy read, so it writes
  // the proxy entry into the drop table at the same index.
  step("second start during a proxy read");
  table_alone("drop entry before", TableDrop, OpRead, proxy_index, '0, found, index, entry);
  if (found) begin
    table_alone("drop entry cleared", TableDrop, OpInvalidate, proxy_index, '0, found, index,
                entry);
  end
  for (int trial = 0; trial < Trials; trial++) begin
    bit result_found;
    int result_index;
    logic [127:0] result;
    reg_write(OffTableIndex, 32'(proxy_index));
    start_then_write(table_start(TableProxy, OpRead), OffTableControl, table_start(
                     TableDrop, OpWrite), 2 * trial, resp);
    table_wait_done("proxy read", control);
    table_alone("drop read", TableDrop, OpRead, proxy_index, '0, result_found, result_index,
                result);
    if (resp == RespSlverr) begin
      busy_refused[2]++;
      if (control[3:0] != 4'(table_start(TableProxy, OpRead))) begin
        tb_fail($sformatf("refused start changed the control fields to %h", control));
      end
      if (result_found) tb_fail($sformatf("refused start wrote drop entry %h", result));
    end else if (resp == RespOkay) begin
      busy_taken[2]++;
      if (!result_found || result != (learned_proxy & DropEntryLayout)) begin
        tb_fail($sformatf(
                "accepted start left drop entry %0d %h, proxy entry %h",
                result_found,
                result,
                learned_proxy
                ));
      end
    end else tb_fail($sformatf("second start answered %0d", resp));
    table_alone("drop invalidate", TableDrop, OpInvalidate, proxy_index, '0, result_found,
                result_index, result);
  end

  $display("BNL_INFO writes refused while busy: index %0d, data %0d, start %0d of %0d each",
           busy_refused[0], busy_refused[1], busy_refused[2], Trials);
  for (int kind = 0; kind < 3; kind++) begin
    if (busy_refused[kind] == 0) tb_fail($sformatf("write kind %0d never met a busy access", kind));
    if (busy_taken[kind] == 0)
      tb_fail($sformatf("write kind %0d never came after the access", kind));
  end
  reg_write(OffTableControl, 32'h0);
  reg_write(OffIrqStatus, 32'hFFFF_FFFF);
  for (int i = 0; i < 10; i++) void'(push_pair(242, random_length(64, 1528)));
endtask

// COUNTER WORDS WHILE COUNTING
// No counter reaches 2^32 in simulated time, so every high word, live or
// latched, reads 0. The latch is therefore not seen here. What is checked
// is that a high word read after the low word of another counter is 0, that
// low words never fall, and that a counter read while the core leaves
// reset waits for the cleared value.
task automatic test_regs_counter_words();
  int read_counters[6];
  longint unsigned last_low[6];
  logic [31:0] low;
  logic [31:0] high;
  logic [1:0] resp;
  int pairs;

  read_counters = '{
      port_index(0, CntRxOctets),
      port_index(1, CntRxFrames),
      port_index(2, CntTxOctets),
      port_index(2, CntRxOctets),
      box_index(BoxDupDiscardB),
      box_index(BoxNoTrailer)
  };
  foreach (last_low[i]) last_low[i] = 0;

  step("low and high words read under traffic");
  for (int i = 0; i < 200; i++) begin
    void'(push_pair(243 + i % 3, random_length(64, 1528)));
    if (i % 2 == 0) push_interlink(246, random_length(64, 1522));
    if (i % 10 == 0) push_port(0, new_item(with_fcs(new_frame(dan_mac(247), 100))));
  end
  pairs = 0;
  while (!inputs_idle()) begin
    int first;
    int second;
    first  = $urandom_range(5, 0);
    second = $urandom_range(5, 0);
    access_read(OffMib + 16'(8 * read_counters[first]), low, resp);
    if (resp != RespOkay)
      tb_fail($sformatf("low word of %0d answered %0d", read_counters[first], resp));
    access_read(OffMib + 16'(8 * read_counters[second] + 4), high, resp);
    if (resp != RespOkay)
      tb_fail($sformatf("high word of %0d answered %0d", read_counters[second], resp));
    if (high != 0) begin
      tb_fail($sformatf(
              "high word of %s after the low word of %s reads %h",
              counter_label(
                  read_counters[second]
              ),
              counter_label(
                  read_counters[first]
              ),
              high
              ));
    end
    if (longint'(low) < longint'(last_low[first])) begin
      tb_fail($sformatf(
              "%s fell from %0d to %0d", counter_label(read_counters[first]), last_low[first], low
              ));
    end
    last_low[first] = low;
    pairs++;
  end
  drain();
  $display("BNL_INFO %0d low and high pairs read under traffic", pairs);
  if (pairs < 50) tb_fail($sformatf("only %0d pairs read under traffic", pairs));
  foreach (read_counters[i]) begin
    if (last_low[i] == 0)
      tb_fail($sformatf("%s never seen moving", counter_label(read_counters[i])));
  end

  // The counters are compared with the model here, because the reset below
  // clears them.
  wait_core(700);
  check_counters(interlink_excess());
  model.check_counters = 0;

  step("counter read in the first cycles after a core reset");
  pulse_reset("core", 5);
  axil.zero_delay = 1;
  access_read(OffMib + 16'(8 * read_counters[0]), low, resp);
  axil.zero_delay = 0;
  if (resp != RespOkay) tb_fail($sformatf("counter read after the reset answered %0d", resp));
  if (low != 0) tb_fail($sformatf("counter read after the reset returned %0d", low));
  model.core_reset();
  wait_mib_ready();
  wait_usable(4'hF);
  for (int i = 0; i < 10; i++) push_interlink(248, random_length(64, 1522));
endtask

// HOST LATENCY OFFSETS
// The host port has no PHY, so the latency slots of port 3 hold no register.
task automatic test_regs_host_latency();
  logic [15:0] offsets[2];
  logic [31:0] value;
  logic [1:0] resp[2];
  logic [15:0] absent[$];

  build_reg_map();
  model.check_counters = 0;
  offsets = '{OffRxLatency + 16'hC, OffTxLatency + 16'hC};
  reg_write(OffIrqStatus, 32'hFFFF_FFFF);
  commit();

  step("offsets 0x08C and 0x09C");
  foreach (offsets[i]) begin
    access_read(offsets[i], value, resp[i]);
    if (value != 0) tb_fail($sformatf("%h reads %h after reset", offsets[i], value));
    if (resp[i] != RespSlverr) tb_fail($sformatf("%h answers %0d, not SLVERR", offsets[i], resp[i]));
  end
  absent = '{offsets[0], offsets[1]};
  probe_no_register(absent, "host latency");
  for (int i = 0; i < 10; i++) void'(push_pair(249, random_length(64, 1528)));
endtask

// NO FREE CELL
// The host output is held and its thresholds take every cell, so broadcast
// frames from the interlink fill the buffer. Once nothing moves, every frame
// of six cells finds no free cell, on whichever port it arrives.
task automatic test_regs_no_buffer();
  byte_q_t stored;
  byte_q_t framed;
  logic [31:0] value;
  int free_before;
  int ports[3];

  model.check_counters = 0;
  model.seq_gaps_ok = 1;
  build_reg_map();
  reg_write(OffSupControl, 32'h0);
  commit();
  drain();

  step("buffer filled behind the held host port");
  set_thresholds(3, (1 << MapCellCountW) - 1);
  host_out.ready_percent = 0;
  for (int i = 0; i < MapCells / 6 + 20; i++) push_interlink(250, 1504, 0, 1, Broadcast);
  drain();
  reg_read(OffFreeCells, value);
  free_before = int'(value[15:0]);
  $display("BNL_INFO %0d cells free, %0d allocated with the host held", value[15:0], value[31:16]);
  if (free_before >= 6) tb_fail($sformatf("%0d cells still free after the fill", free_before));
  counters_mark();

  step("frames of six cells on every port");
  ports = '{0, 1, 2};
  for (int i = 0; i < 4; i++) begin
    foreach (ports[k]) begin
      int port;
      port = ports[k];
      if (port < 2) begin
        stored = new_frame(dan_mac(251 + port), 1528 - FcsBytes - Trailer);
        framed = with_fcs(add_trailer(stored, 16'(i), port == 0 ? 4'hA : 4'hB));
      end else begin
        stored = new_frame(san_mac(252), 1504 - FcsBytes);
        framed = with_fcs(stored);
      end
      expect_received(port, framed);
      expect_rise(port_index(port, CntNoBuffer));
      push_port(port, lan_item(framed, 0));
    end
    stored = new_frame(san_mac(253), 1500);
    host_in.push(stored, 4'b0000);
    expect_rise(port_index(3, CntRxFrames));
    expect_rise(port_index(3, CntRxOctets), stored.size());
    // the register note states only frames and bytes for the host port
    allow_rise(port_index(3, CntRxUnicast), 0, 1);
    expect_rise(port_index(3, CntNoBuffer));
    drain();
  end
  counters_check("frames with no free cell");
  reg_read(OffFreeCells, value);
  if (int'(value[15:0]) != free_before) begin
    tb_fail($sformatf(
            "%0d cells free after the refused frames, %0d before", value[15:0], free_before));
  end

  step("host released");
  host_out.ready_percent = 70;
  drain();
  set_thresholds(3, -1);
  model.seq_gaps_ok = 0;
  for (int i = 0; i < 20; i++) begin
    void'(push_pair(254, random_length(64, 1528)));
    push_interlink(255, random_length(64, 1522), 0, 0, Broadcast);
  end
endtask

// CLASS FIELDS ABOVE THE BUILD'S CLASSES
// Every class field is written with 7 and must read and act as the top
// class. Frames from LAN A of each kind (tagged with each PCP, untagged and
// PTP) then meet an interlink threshold of 0 in the top class alone, and in
// every other class alone. The reset mapping is run last, so that a class
// below the top is seen to act as well.
logic [15:0] ptp_sequence = 16'd0;

task automatic class_round(string what, int refused_class, bit reset_map);
  byte_q_t stored;
  byte_q_t framed;
  int frame_class;

  for (int c = 0; c < 8; c++) begin
    reg_write(OffThreshold + 16'(32 * 2 + 4 * c),
              c == refused_class ? 32'h0 : (1 << MapCellCountW) - 1);
  end
  commit();
  port_cycles(20);
  counters_mark();
  for (int kind = 0; kind < 10; kind++) begin
    if (kind < 8) begin
      stored = new_frame(dan_mac(256), 200, 1, 3'(kind));
      frame_class = reset_map ? kind * MapClasses / 8 : MapClasses - 1;
    end else if (kind == 8) begin
      stored = new_frame(dan_mac(256), 200);
      frame_class = reset_map ? 0 : MapClasses - 1;
    end else begin
      ptp_sequence++;
      stored = new_ptp_sync(dan_mac(256), ptp_sequence, 64'd0);
      frame_class = reset_map ? 0 : MapClasses - 1;
      expect_rise(box_index(BoxPtpEvents));
    end
    framed = with_fcs(stored);
    expect_received(0, framed);
    if (frame_class == refused_class) begin
      expect_rise(port_index(2, CntAdmitDrop + frame_class));
      push_port(0, lan_item(framed, 0));
    end else begin
      expect_lan_frame_out(2, framed);
      push_lan_expected(0, framed);
    end
  end
  counters_check(what);
endtask

function automatic logic [31:0] build_pcp_reset();
  logic [31:0] value;
  value = '0;
  for (int k = 0; k < 8; k++) value[3*k+:3] = 3'(k * MapClasses / 8);
  return value;
endfunction
task automatic test_regs_classes();
  logic [31:0] top_fields;
  logic [31:0] pcp_fields;
  logic [ 2:0] top_class;

  model.check_counters = 0;
  build_reg_map();
  top_class  = 3'(MapClasses - 1);
  pcp_fields = '0;
  top_fields = '0;
  for (int k = 0; k < 8; k++) pcp_fields[3*k+:3] = top_class;
  for (int p = 0; p < 4; p++) top_fields[4*p+:3] = top_class;
  $display("BNL_INFO %0d classes", MapClasses);
  reg_write(OffSupControl, 32'h0);
  commit();
  drain();

  step("class fields written above the top class");
  reg_write(OffStrictBoundary, 32'h0);
  reg_write(OffPcpClass, 32'hFFFF_FFFF);
  reg_write(OffDefaultClass, 32'hFFFF_FFFF);
  reg_write(OffPtpClass, 32'hFFFF_FFFF);
  reg_write(OffStrictBoundary, 32'hFFFF_FFFF);
  expect_read(OffPcpClass, pcp_fields, '1, "PCP_CLASS");
  expect_read(OffDefaultClass, top_fields, '1, "DEFAULT_CLASS");
  expect_read(OffPtpClass, 32'(top_class), '1, "PTP_CLASS");
  expect_read(OffStrictBoundary, top_fields, '1, "STRICT_BOUNDARY");
  for (int p = 0; p < 4; p++) begin
    for (int c = 0; c < 8; c++) begin
      expect_read(OffThreshold + 16'(32 * p + 4 * c), threshold_reset(c), '1, "THRESHOLD reset");
    end
  end
  commit();

  step("every frame in the top class");
  for (int c = 0; c < 8; c++) class_round($sformatf("class %0d refused, fields at 7", c), c, 0);

  step("reset class mapping");
  reg_write(OffPcpClass, 32'(build_pcp_reset()));
  reg_write(OffDefaultClass, 32'h0);
  reg_write(OffPtpClass, 32'h0);
  commit();
  for (int c = 0; c < MapClasses; c++) begin
    class_round($sformatf("class %0d refused, reset mapping", c), c, 1);
  end

  step("reset thresholds");
  for (int c = 0; c < 8; c++) begin
    reg_write(OffThreshold + 16'(32 * 2 + 4 * c), 32'(threshold_reset(c)));
  end
  reg_write(OffPtpClass, 32'(top_class));
  reg_write(OffStrictBoundary, top_fields);
  commit();
  for (int i = 0; i < 10; i++) void'(push_pair(257, random_length(64, 1528), 1));
endtask

/* verilator lint_on UNUSEDSIGNAL */
