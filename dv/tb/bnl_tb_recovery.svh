// Recovery, time and supervision tests of the top-level testbench.
// Register reads return whole words, of which a test checks some fields.
/* verilator lint_off UNUSEDSIGNAL */

// ERROR INJECTION AND STATUS
task automatic arm_injection(mem_e memory, logic [InjectBitW-1:0] bit_a,
                             logic [InjectBitW-1:0] bit_b = 0, bit double_bit = 0);
  logic [31:0] value;
  value = 32'h1;
  value[1] = double_bit;
  value[7:4] = memory;
  value[16:8] = bit_a;
  value[25:17] = bit_b;
  reg_write(RegInjectControl, value);
endtask

// Waits until the armed injection has been spent on a write.
task automatic wait_injection_spent(string what);
  logic [31:0] value;
  int tries;
  tries = 0;
  do begin
    reg_read(RegStatus, value);
    tries++;
    if (value[2]) port_cycles(20);
  end while (value[2] && tries < 500);
  if (value[2]) tb_fail($sformatf("%s: injection still armed, its memory was never written", what));
endtask

task automatic clear_irqs();
  reg_write(RegIrqStatus, 32'hFFFF_FFFF);
endtask

task automatic expect_irq(irq_e cause, bit wanted, string what);
  logic [31:0] value;
  reg_read(RegIrqStatus, value);
  if (value[cause] != wanted) begin
    tb_fail($sformatf("%s: %s reads %0d in IRQ_STATUS %h", what, cause.name(), value[cause], value
            ));
  end
endtask

task automatic read_box(mib_box_e id, output longint unsigned value);
  read_mib(box_counter(id), value);
endtask

task automatic read_port_mib(int port, mib_port_e id, output longint unsigned value);
  read_mib(port_counter(port, int'(id)), value);
endtask

task automatic read_cells(output int allocated);
  logic [31:0] value;
  reg_read(RegFreeCells, value);
  allocated = int'(value[31:16]);
  if (int'(value[15:0]) + allocated != NumCells) begin
    tb_fail($sformatf(
            "free %0d plus allocated %0d cells is not %0d", value[15:0], allocated, NumCells));
  end
endtask

// Waits for the allocated cells to fall back to a level seen with the box
// idle, giving the leak audit several sweeps.
task automatic wait_cells_back(int baseline, string what, int sweeps = 20);
  int allocated;
  for (int i = 0; i < sweeps; i++) begin
    read_cells(allocated);
    if (allocated <= baseline) break;
    #(20_000.0);
  end
  if (allocated > baseline) begin
    tb_fail($sformatf("%s: %0d cells allocated, %0d before", what, allocated, baseline));
  end
endtask

task automatic set_audit_interval(int cycles);
  reg_write(RegAuditInterval, 32'(cycles));
  commit();
endtask

// A frame the model must not see leave on the given ports.
function automatic void forbid_frame(logic [63:0] digest_value, logic [1:0] port);
  if (!model.expected[port].exists(digest_value)) begin
    model.expected[port][digest_value] = '{0, 0, 0, 4'b0000, 0};
  end
  model.expected[port][digest_value].min_count = 0;
  model.expected[port][digest_value].max_count = 0;
endfunction

// Waits until an interlink item is on the pins and the model has seen it.
task automatic wait_item_sent(xgmii_item item);
  while (!item.sent) @(posedge interlink_clk);
  repeat (4) @(posedge interlink_clk);
endtask

// Receive counters of a good frame that the model does not see.
function automatic void count_received(int port, xgmii_item item);
  model.count(model.port_mib(port, MIB_RX_FRAMES));
  model.count(model.port_mib(port, MIB_RX_OCTETS), longint'(item.data.size()));
endfunction

function automatic int interlink_excess();
  logic [63:0] digest_value;
  int excess;
  excess = 0;
  if (!model.expected[2].first(digest_value)) return 0;
  do begin
    if (model.expected[2][digest_value].got > model.expected[2][digest_value].max_count) begin
      excess += model.expected[2][digest_value].got - model.expected[2][digest_value].max_count;
    end
  end while (model.expected[2].next(
      digest_value
  ));
  return excess;
endfunction

// COUNTED SECOND COPIES
// Every frame the interlink sends a second time after a mark must raise
// MIB_DROP_EVICTIONS by exactly one, and no frame may go out a third time.
// The second copies the model did not expect are added to its count.
longint unsigned mark_evictions;
int mark_seconds;
int mark_thirds;
int mark_excess;

task automatic mark_copies();
  read_box(MIB_DROP_EVICTIONS, mark_evictions);
  model.interlink_repeats(mark_seconds, mark_thirds);
  mark_excess = interlink_excess();
endtask

task automatic check_counted_copies(string what);
  longint unsigned evictions;
  int seconds;
  int thirds;
  int unexpected;
  read_box(MIB_DROP_EVICTIONS, evictions);
  model.interlink_repeats(seconds, thirds);
  seconds -= mark_seconds;
  thirds -= mark_thirds;
  evictions -= mark_evictions;
  unexpected = interlink_excess() - mark_excess;
  $display("BNL_INFO %s: second copies %0d (%0d beyond the model), drop evictions %0d, third %0d",
           what, seconds, unexpected, evictions, thirds);
  if (evictions != longint'(seconds)) begin
    tb_fail(
        $sformatf(
        "%s: %0d second copies delivered, MIB_DROP_EVICTIONS rose by %0d", what, seconds, evictions
        ));
  end
  if (thirds != 0) tb_fail($sformatf("%s: %0d copies delivered a third time", what, thirds));
  model.count(box_counter(MIB_DROP_EVICTIONS), longint'(unexpected));
endtask

// Host frames for both LANs come in faster than the LANs send them, so the
// frame given next waits in both queues.
task automatic fill_lan_queues();
  for (int i = 0; i < 6; i++) push_host(new_frame(san_mac(89), 1500), 4'b0011);
  while (!host_in.idle()) @(posedge clk_core);
  #(500.0);
endtask

// TABLE ACCESS
task automatic table_search(int table_id, logic [127:0] key, output bit found,
                            output logic [127:0] entry);
  logic [31:0] value;
  int tries;
  for (int w = 0; w < 4; w++) reg_write(RegTableDataBase + 16'(4 * w), key[32*w+:32]);
  reg_write(RegTableControl, 32'h100 | 32'(table_id << 2) | 32'd3);
  tries = 0;
  do begin
    reg_read(RegTableControl, value);
    tries++;
  end while (value[8] && tries < 200);
  if (value[8] || !value[9]) tb_fail($sformatf("table search never finished, control %h", value));
  found = value[10];
  for (int w = 0; w < 4; w++) begin
    logic [31:0] word;
    reg_read(RegTableDataBase + 16'(4 * w), word);
    entry[32*w+:32] = word;
  end
endtask

// BUFFER WORD, DOUBLE-BIT ERROR
// The first line of an interlink frame queued for both LANs is stored with
// two flipped bits, so both LANs must cut it with a bad FCS.
task automatic test_ecc_buffer_double();
  byte_q_t stored;
  xgmii_item victim;
  logic [63:0] victim_digest;
  longint unsigned uncorrectable_before;
  longint unsigned uncorrectable_after;
  longint unsigned stomped_before[2];
  longint unsigned stomped_after[2];
  longint unsigned flushed_before[4];
  logic [31:0] address;
  int bad_before[2];
  int baseline;

  step("frames before the error");
  for (int i = 0; i < 20; i++) push_interlink(90, random_length(64, 1522));
  drain();
  read_cells(baseline);
  clear_irqs();
  read_box(MIB_BUF_UNCORRECTABLE, uncorrectable_before);
  for (int p = 0; p < 2; p++) read_port_mib(p, MIB_TX_STOMPED, stomped_before[p]);
  for (int p = 0; p < 4; p++) read_port_mib(p, MIB_FLUSHED, flushed_before[p]);
  reg_read(RegBufErrorAddr, address);
  if (address[31]) tb_fail("BUF_ERROR_ADDR holds an address before any error");

  step("double-bit error in the victim's first line");
  for (int p = 0; p < 2; p++) begin
    bad_before[p] = model.bad_out[p];
    model.bad_frames_ok[p] = 1;
  end
  fill_lan_queues();
  arm_injection(MEM_BUFFER, 5, 40, 1);
  stored = new_frame(san_mac(91), 1000 - FcsBytes);
  victim_digest = model.key(pad60(stored));
  victim = new_item(with_fcs(stored));
  push_port(2, victim);
  wait_item_sent(victim);
  forbid_frame(victim_digest, 0);
  forbid_frame(victim_digest, 1);
  wait_injection_spent("buffer");

  step("frames queued behind the victim");
  for (int i = 0; i < 20; i++) begin
    push_interlink(92, random_length(64, 1522));
    if (i % 2 == 0) void'(push_pair(90, random_length(64, 600)));
  end
  drain();
  for (int p = 0; p < 2; p++) model.bad_frames_ok[p] = 0;

  step("error outcome");
  for (int p = 0; p < 2; p++) begin
    if (model.bad_out[p] - bad_before[p] != 1) begin
      tb_fail(
          $sformatf(
          "LAN %0d sent %0d frames with a bad FCS, 1 expected", p, model.bad_out[p] - bad_before[p]
          ));
    end
    read_port_mib(p, MIB_TX_STOMPED, stomped_after[p]);
    if (stomped_after[p] - stomped_before[p] != 1) begin
      tb_fail($sformatf(
              "LAN %0d TX_STOMPED rose by %0d, 1 expected", p, stomped_after[p] - stomped_before[p]
              ));
    end
  end
  // a cut frame is stomped, not given up
  for (int p = 0; p < 4; p++) begin
    longint unsigned flushed;
    read_port_mib(p, MIB_FLUSHED, flushed);
    if (flushed != flushed_before[p])
      tb_fail($sformatf("port %0d FLUSHED rose by %0d", p, flushed - flushed_before[p]));
  end
  read_box(MIB_BUF_UNCORRECTABLE, uncorrectable_after);
  if (uncorrectable_after - uncorrectable_before != 2) begin
    tb_fail($sformatf(
            "BUF_UNCORRECTABLE rose by %0d, one per LAN expected",
            uncorrectable_after - uncorrectable_before
            ));
  end
  reg_read(RegBufErrorAddr, address);
  if (!address[31]) tb_fail("BUF_ERROR_ADDR captured no address");
  $display("BNL_INFO uncorrectable buffer line at %h", address[15:0]);
  reg_write(RegBufErrorAddr, 32'h8000_0000);
  reg_read(RegBufErrorAddr, address);
  if (address[31]) tb_fail("BUF_ERROR_ADDR bit 31 did not clear");
  expect_irq(IRQ_BUF_UNCORRECTABLE, 1, "buffer");
  expect_irq(IRQ_DESC_UNCORRECTABLE, 0, "buffer");
  wait_cells_back(baseline, "buffer");

  step("traffic after the error");
  for (int i = 0; i < 20; i++) push_interlink(93, random_length(64, 1522));
endtask

// BUFFER WORD, SINGLE-BIT ERROR
task automatic test_ecc_buffer_single();
  byte_q_t stored;
  xgmii_item victim;
  longint unsigned corrected_before;
  longint unsigned corrected_after;
  longint unsigned uncorrectable;
  int baseline;

  for (int i = 0; i < 10; i++) push_interlink(90, random_length(64, 1522));
  drain();
  read_cells(baseline);
  clear_irqs();
  read_box(MIB_BUF_CORRECTED, corrected_before);

  step("single-bit error in the victim's first line");
  arm_injection(MEM_BUFFER, 17);
  stored = new_frame(san_mac(91), 700 - FcsBytes);
  victim = new_item(with_fcs(stored));
  push_port(2, victim);
  wait_item_sent(victim);
  wait_injection_spent("buffer");
  for (int i = 0; i < 10; i++) push_interlink(92, random_length(64, 1522));
  drain();

  read_box(MIB_BUF_CORRECTED, corrected_after);
  if (corrected_after - corrected_before != 2) begin
    tb_fail($sformatf(
            "BUF_CORRECTED rose by %0d, one per LAN expected", corrected_after - corrected_before));
  end
  read_box(MIB_BUF_UNCORRECTABLE, uncorrectable);
  if (uncorrectable != 0) tb_fail($sformatf("BUF_UNCORRECTABLE reads %0d", uncorrectable));
  expect_irq(IRQ_CORRECTED, 1, "buffer single");
  expect_irq(IRQ_BUF_UNCORRECTABLE, 0, "buffer single");
  wait_cells_back(baseline, "buffer single");
endtask

// DESCRIPTOR, DOUBLE-BIT ERROR
task automatic test_ecc_descriptor();
  byte_q_t stored;
  xgmii_item victim;
  logic [63:0] victim_digest;
  longint unsigned uncorrectable_before;
  longint unsigned uncorrectable_after;
  longint unsigned reclaimed_before;
  longint unsigned reclaimed_after;
  longint unsigned flushed_before[4];
  longint unsigned flushed_after[4];
  int baseline;

  set_audit_interval(20_000);
  for (int i = 0; i < 10; i++) push_interlink(90, random_length(64, 1522));
  drain();
  read_cells(baseline);
  clear_irqs();
  read_box(MIB_DESC_UNCORRECTABLE, uncorrectable_before);
  read_box(MIB_AUDIT_RECLAIMED, reclaimed_before);
  for (int p = 0; p < 4; p++) read_port_mib(p, MIB_FLUSHED, flushed_before[p]);

  step("double-bit error in the victim's descriptor");
  fill_lan_queues();
  arm_injection(MEM_DESCRIPTOR, 3, 50, 1);
  stored = new_frame(san_mac(94), 1200 - FcsBytes);
  victim_digest = model.key(pad60(stored));
  victim = new_item(with_fcs(stored));
  push_port(2, victim);
  wait_item_sent(victim);
  forbid_frame(victim_digest, 0);
  forbid_frame(victim_digest, 1);
  wait_injection_spent("descriptor");
  for (int i = 0; i < 20; i++) begin
    push_interlink(92, random_length(64, 1522));
    if (i % 2 == 0) void'(push_pair(90, random_length(64, 600)));
  end
  drain();

  step("error outcome");
  read_box(MIB_DESC_UNCORRECTABLE, uncorrectable_after);
  $display("BNL_INFO DESC_UNCORRECTABLE rose by %0d", uncorrectable_after - uncorrectable_before);
  if (uncorrectable_after - uncorrectable_before != 1) begin
    tb_fail($sformatf("DESC_UNCORRECTABLE rose by %0d, expected 1 for one poisoned handle",
                      uncorrectable_after - uncorrectable_before));
  end
  for (int p = 0; p < 4; p++) read_port_mib(p, MIB_FLUSHED, flushed_after[p]);
  $display("BNL_INFO FLUSHED rose by %0d %0d %0d %0d", flushed_after[0] - flushed_before[0],
           flushed_after[1] - flushed_before[1], flushed_after[2] - flushed_before[2],
           flushed_after[3] - flushed_before[3]);
  for (int p = 0; p < 2; p++) begin
    if (flushed_after[p] - flushed_before[p] != 1) begin
      tb_fail($sformatf(
              "LAN %0d FLUSHED rose by %0d, the poisoned handle once expected",
              p,
              flushed_after[p] - flushed_before[p]
              ));
    end
  end
  for (int p = 2; p < 4; p++) begin
    if (flushed_after[p] != flushed_before[p]) tb_fail($sformatf("port %0d FLUSHED rose", p));
  end
  expect_irq(IRQ_DESC_UNCORRECTABLE, 1, "descriptor");

  // Only the victim's cells are orphaned, and its release may free some.
  step("leak audit");
  wait_cells_back(baseline, "descriptor");
  read_box(MIB_AUDIT_RECLAIMED, reclaimed_after);
  $display("BNL_INFO audit reclaimed %0d cells", reclaimed_after - reclaimed_before);
  if (reclaimed_after == reclaimed_before) tb_fail("the leak audit reclaimed nothing");
  if (reclaimed_after - reclaimed_before > longint'((stored.size() + 255) / 256)) begin
    tb_fail($sformatf(
            "the leak audit reclaimed %0d cells, the victim has %0d",
            reclaimed_after - reclaimed_before,
            (stored.size() + 255) / 256
            ));
  end
  expect_irq(IRQ_AUDIT_RECLAIMED, 1, "descriptor");

  step("traffic after the error");
  for (int i = 0; i < 20; i++) push_interlink(93, random_length(64, 1522));
endtask

// DESCRIPTOR, SINGLE-BIT ERROR, AUDIT RUNNING THROUGHOUT
// Sweeps run back to back from the first frame to the last, so a waiting
// descriptor is read by every sweep as well as by both LAN readers and its
// release. The flipped bit must count once, and no sweep may take a cell.
task automatic test_ecc_descriptor_single();
  byte_q_t stored;
  xgmii_item victim;
  longint unsigned corrected_before;
  longint unsigned corrected_after;
  longint unsigned uncorrectable_before;
  longint unsigned uncorrectable_after;
  longint unsigned reclaimed_before;
  longint unsigned reclaimed_after;
  int baseline;

  set_audit_interval(1);
  for (int i = 0; i < 10; i++) push_interlink(95, random_length(64, 1522));
  drain();
  read_cells(baseline);
  clear_irqs();
  read_box(MIB_DESC_CORRECTED, corrected_before);
  read_box(MIB_DESC_UNCORRECTABLE, uncorrectable_before);
  read_box(MIB_AUDIT_RECLAIMED, reclaimed_before);

  step("single-bit error in a queued descriptor");
  fill_lan_queues();
  arm_injection(MEM_DESCRIPTOR, 7);
  stored = new_frame(san_mac(96), 1200 - FcsBytes);
  victim = new_item(with_fcs(stored));
  push_port(2, victim);
  wait_item_sent(victim);
  wait_injection_spent("descriptor single");
  for (int i = 0; i < 20; i++) begin
    push_interlink(97, random_length(64, 1522));
    if (i % 2 == 0) void'(push_pair(98, random_length(64, 600)));
  end
  drain();

  step("error outcome");
  read_box(MIB_DESC_CORRECTED, corrected_after);
  read_box(MIB_DESC_UNCORRECTABLE, uncorrectable_after);
  read_box(MIB_AUDIT_RECLAIMED, reclaimed_after);
  if (corrected_after - corrected_before != 1) begin
    tb_fail($sformatf(
            "DESC_CORRECTED rose by %0d, once expected", corrected_after - corrected_before));
  end
  if (uncorrectable_after != uncorrectable_before) tb_fail("DESC_UNCORRECTABLE counted");
  if (reclaimed_after != reclaimed_before) begin
    tb_fail(
        $sformatf(
        "the leak audit reclaimed %0d cells with no frame lost", reclaimed_after - reclaimed_before
        ));
  end
  expect_irq(IRQ_CORRECTED, 1, "descriptor single");
  expect_irq(IRQ_DESC_UNCORRECTABLE, 0, "descriptor single");
  expect_irq(IRQ_AUDIT_RECLAIMED, 0, "descriptor single");
  wait_cells_back(baseline, "descriptor single");
  set_audit_interval(0);
endtask

// NEXT POINTER OF LAN A, DOUBLE-BIT ERROR
// Host frames for LAN A alone come on top of interlink frames for both
// LANs, so LAN A builds a queue, and the error is armed once it has one.
task automatic test_ecc_next_pointer();
  longint unsigned uncorrectable_before;
  longint unsigned uncorrectable_after;
  longint unsigned flushed_before;
  longint unsigned flushed_after;
  longint unsigned refused_before;
  longint unsigned refused_after;
  int delivered_before;
  int baseline;
  int burst;

  burst = 40;
  set_audit_interval(20_000);
  for (int i = 0; i < 10; i++) push_interlink(90, random_length(64, 1522));
  drain();
  read_cells(baseline);
  clear_irqs();
  read_box(MIB_NEXT_UNCORRECTABLE, uncorrectable_before);
  read_port_mib(0, MIB_FLUSHED, flushed_before);
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_before);
  delivered_before = model.frames_out[0];

  step("LAN A backlog");
  model.tolerant_port[0] = 1;
  for (int i = 0; i < burst; i++) begin
    push_interlink(95, 1400);
    push_host(new_frame(san_mac(96), 1400), 4'b0001);
  end
  while (lan_a_out.frames_seen < 8 + longint'(delivered_before)) @(posedge lan_a_clk);
  arm_injection(MEM_NEXT_LAN_A, 1, 6, 1);
  wait_injection_spent("next pointer");
  while (!interlink_in.idle() || !host_in.idle()) #(100.0);
  port_cycles(8);
  model.tolerant_port[0] = 0;
  drain();

  step("error outcome");
  read_box(MIB_NEXT_UNCORRECTABLE, uncorrectable_after);
  $display("BNL_INFO NEXT_UNCORRECTABLE rose by %0d", uncorrectable_after - uncorrectable_before);
  if (uncorrectable_after == uncorrectable_before) tb_fail("NEXT_UNCORRECTABLE did not count");
  read_port_mib(0, MIB_FLUSHED, flushed_after);
  read_mib(port_counter(0, int'(MIB_ADMIT_DROP_CLASS0)), refused_after);
  $display("BNL_INFO LAN A sent %0d of %0d, flushed %0d, refused %0d",
           model.frames_out[0] - delivered_before, 2 * burst, flushed_after - flushed_before,
           refused_after - refused_before);
  if (flushed_after == flushed_before) tb_fail("LAN A flushed nothing");
  if (longint'(model.frames_out[0] - delivered_before) + longint'(flushed_after - flushed_before) +
      longint'(refused_after - refused_before) != longint'(2 * burst)) begin
    tb_fail("LAN A frames sent, flushed and refused do not add up to those given");
  end
  expect_irq(IRQ_NEXT_UNCORRECTABLE, 1, "next pointer");
  wait_cells_back(baseline, "next pointer");

  step("traffic resumes");
  for (int i = 0; i < 20; i++) begin
    push_interlink(97, random_length(64, 1522));
    push_host(new_frame(san_mac(98), random_length(60, 1500)), 4'b0001);
  end
endtask

// TABLE ENTRIES, DOUBLE-BIT ERRORS
task automatic test_ecc_table();
  longint unsigned count_before;
  longint unsigned count_after;
  byte_q_t stored;
  xgmii_item copy;
  logic [63:0] digest_value;
  logic [15:0] seq;
  logic [127:0] key;
  logic [127:0] entry;
  bit found;
  logic [15:0] proxy_seq[$];
  logic [63:0] proxy_digest[$];

  for (int i = 0; i < 20; i++) begin
    void'(push_pair(100, random_length(64, 300)));
    push_interlink(100, random_length(64, 300));
  end
  drain();

  // drop table: the entry of copy A is stored with two flipped bits, so
  // copy B finds nothing to discard and is delivered as well
  step("drop-table entry");
  clear_irqs();
  read_box(MIB_DROP_UNCORRECTABLE, count_before);
  arm_injection(MEM_DROP_TABLE, 2, 60, 1);
  seq = next_seq[100];
  next_seq[100] = seq + 16'd1;
  stored = new_frame(dan_mac(100), 200 - FcsBytes - Trailer);
  digest_value = model.key(pad60(stored));
  model.expect_frame(2, digest_value, 0);
  model.expect_frame(2, digest_value, 1);
  copy = new_item(with_fcs(add_trailer(stored, seq, 4'hA)));
  copy.unmodelled = 1;
  count_received(0, copy);
  push_port(0, copy);
  drain();
  wait_injection_spent("drop table");
  copy = new_item(with_fcs(add_trailer(stored, seq, 4'hB)));
  copy.unmodelled = 1;
  count_received(1, copy);
  push_port(1, copy);
  drain();
  read_box(MIB_DROP_UNCORRECTABLE, count_after);
  $display("BNL_INFO drop entry: copies delivered %0d, uncorrectable %0d",
           model.expected[2][digest_value].got, count_after - count_before);
  // one injected error is counted once, by the write-back of its line
  if (count_after - count_before != 1) begin
    tb_fail($sformatf("DROP_UNCORRECTABLE rose by %0d, once expected", count_after - count_before));
  end
  expect_irq(IRQ_TABLE_UNCORRECTABLE, 1, "drop table");
  key = '0;
  key[47:0] = dan_mac(100);
  key[63:48] = seq;
  table_search(0, key, found, entry);
  if (!found || entry[74:72] != 3'b010) begin
    tb_fail($sformatf("copy B left no entry of its own: found %0d, entry %h", found, entry));
  end
  if (model.expected[2][digest_value].got != 2) begin
    tb_fail("copy B was not delivered after the invalidation");
  end
  for (int i = 0; i < 20; i++) void'(push_pair(100, random_length(64, 300)));
  drain();

  // node table: the first copy of a new node learns it with two flipped
  // bits, and the node is learned again
  step("node-table entry");
  mark_copies();
  clear_irqs();
  read_box(MIB_NODE_UNCORRECTABLE, count_before);
  arm_injection(MEM_NODE_TABLE, 11, 70, 1);
  next_seq[101] = 16'd500;
  void'(push_pair(101, 100, 0, 1, 0));
  drain();
  wait_injection_spent("node table");
  for (int i = 0; i < 20; i++) void'(push_pair(101, random_length(64, 300)));
  drain();
  read_box(MIB_NODE_UNCORRECTABLE, count_after);
  if (count_after - count_before != 1) begin
    tb_fail($sformatf("NODE_UNCORRECTABLE rose by %0d, once expected", count_after - count_before));
  end
  expect_irq(IRQ_TABLE_UNCORRECTABLE, 1, "node table");

  // The relearn after an uncorrectable node entry takes its learn time from the
  // next drop-table tick, so each of the node's pairs sent in that tick can
  // deliver both copies, the second counted as a drop eviction.
  check_counted_copies("node-table entry");
  key = '0;
  key[47:0] = dan_mac(101);
  table_search(1, key, found, entry);
  if (!found || !entry[95] || entry[63:48] != next_seq[101] - 16'd1) begin
    tb_fail($sformatf("node entry after relearning: found %0d entry %h", found, entry));
  end

  // proxy table: the relearned entry counts from 0 again
  step("proxy-table entry");
  clear_irqs();
  read_box(MIB_PROXY_UNCORRECTABLE, count_before);
  arm_injection(MEM_PROXY_TABLE, 4, 66, 1);
  for (int i = 0; i < 6; i++) begin
    stored = new_frame(san_mac(102), random_length(64, 300) - FcsBytes);
    proxy_digest.push_back(model.key(pad60(stored)));
    push_port(2, new_item(with_fcs(stored)));
    drain();
    if (i == 0) wait_injection_spent("proxy table");
  end
  read_box(MIB_PROXY_UNCORRECTABLE, count_after);
  if (count_after - count_before != 1) begin
    tb_fail($sformatf("PROXY_UNCORRECTABLE rose by %0d, once expected", count_after - count_before
            ));
  end
  expect_irq(IRQ_TABLE_UNCORRECTABLE, 1, "proxy table");
  foreach (proxy_digest[i]) begin
    logic [15:0] wanted;
    wanted = i == 0 ? 16'd0 : 16'(i - 1);
    if (!model.lan_seq[0].exists(proxy_digest[i])) begin
      tb_fail($sformatf("proxy frame %0d never reached LAN A", i));
    end else if (model.lan_seq[0][proxy_digest[i]] != wanted) begin
      tb_fail(
          $sformatf(
          "proxy frame %0d numbered %0d, %0d expected", i, model.lan_seq[0][proxy_digest[i]], wanted
          ));
    end
  end
  // the restart at 0 is checked above, so the model skips this source
  model.source_order.delete(san_mac(102));
endtask

// PTP RESIDENCE AT THE PINS
bit ptp_capture = 0;
bit capture_busy[3] = '{0, 0, 0};
int capture_skip[3] = '{0, 0, 0};
byte_q_t capture_data[3];
realtime capture_start[3];
bit capture_lane4[3] = '{0, 0, 0};
realtime ptp_out_time[int];  // egress reference by port and sequenceId
logic [63:0] ptp_out_correction[int];
int ptp_out_lane4 = 0;
int ptp_out_repeats = 0;

function automatic void ptp_record(int port, byte_q_t framed, realtime reference);
  byte_q_t stored;
  int index;
  logic [63:0] correction;
  if (!fcs_good(framed)) return;
  stored = strip_fcs(framed);
  if (!is_ptp_event(stored) || vlan_tags(stored) != 0 || stored.size() < 46) return;
  index = port * 65536 + int'(get16(stored, 44));
  if (ptp_out_time.exists(index)) ptp_out_repeats++;
  if (capture_lane4[port]) ptp_out_lane4++;
  ptp_out_time[index] = reference;
  for (int i = 0; i < 8; i++) correction[63-8*i-:8] = stored[22+i];
  ptp_out_correction[index] = correction;
endfunction

// The reference of a transmitted frame is the edge that samples its start
// word, and so is the one of a received frame.
function automatic void ptp_capture_word(int port, logic [63:0] word, logic [7:0] control);
  logic [7:0] value;
  for (int lane = 0; lane < 8; lane++) begin
    value = word[8*lane+:8];
    if (!capture_busy[port]) begin
      if (control[lane] && value == 8'hFB && (lane == 0 || lane == 4)) begin
        capture_busy[port]  = 1;
        capture_skip[port]  = 7;
        capture_data[port]  = {};
        capture_start[port] = $realtime + (lane == 4 ? 3.2 : 0.0);
        capture_lane4[port] = lane == 4;
      end
    end else if (capture_skip[port] > 0) begin
      capture_skip[port]--;
    end else if (!control[lane]) begin
      capture_data[port].push_back(value);
    end else begin
      capture_busy[port] = 0;
      if (value == 8'hFD) ptp_record(port, capture_data[port], capture_start[port]);
    end
  end
endfunction

always @(posedge lan_a_clk) if (ptp_capture) ptp_capture_word(0, lan_a_txd, lan_a_txc);
always @(posedge lan_b_clk) if (ptp_capture) ptp_capture_word(1, lan_b_txd, lan_b_txc);
always @(posedge interlink_clk) if (ptp_capture) ptp_capture_word(2, interlink_txd, interlink_txc);

function automatic byte_q_t new_ptp_sync(mac_t source, logic [15:0] sequence_id,
                                         logic [63:0] correction);
  byte_q_t data;
  mac_t destination;
  destination = 48'h01_1B_19_00_00_00;
  for (int i = 0; i < 6; i++) data.push_back(destination[47-8*i-:8]);
  for (int i = 0; i < 6; i++) data.push_back(source[47-8*i-:8]);
  data.push_back(8'h88);
  data.push_back(8'hF7);
  data.push_back(8'h00);  // Sync
  data.push_back(8'h02);  // version 2
  data.push_back(8'h00);
  data.push_back(8'd44);  // message length
  data.push_back(8'h00);
  data.push_back(8'h00);
  data.push_back(8'h00);  // flags, one-step
  data.push_back(8'h00);
  for (int i = 0; i < 8; i++) data.push_back(correction[63-8*i-:8]);
  for (int i = 0; i < 4; i++) data.push_back(8'h00);
  for (int i = 0; i < 6; i++) data.push_back(source[47-8*i-:8]);
  data.push_back(8'hFF);
  data.push_back(8'hFE);
  data.push_back(8'h00);
  data.push_back(8'h01);
  data.push_back(sequence_id[15:8]);
  data.push_back(sequence_id[7:0]);
  data.push_back(8'h00);
  data.push_back(8'h00);
  for (int i = 0; i < 10; i++) data.push_back(8'(sequence_id + 16'(i)));
  return pad60(data);
endfunction

function automatic realtime port_period(int port);
  case (port)
    0: return LanAPeriod;
    1: return LanBPeriod;
    default: return InterlinkPeriod;
  endcase
endfunction

task automatic test_ptp_residence();
  int rx_latency[3];
  int tx_latency[3];
  xgmii_item sent[int];
  int sent_port[int];
  logic [63:0] sent_correction[int];
  logic [15:0] sequence_id;
  int ptp_frames;
  real max_error;
  int measured;
  int lane4_in;
  longint unsigned events;
  realtime step_time;
  logic [15:0] stepped_id;
  logic [31:0] snap_low;
  logic [31:0] snap_high;
  logic [63:0] snap_before;
  logic [63:0] snap_after;
  realtime snap_time;
  realtime snap_after_time;
  logic [63:0] offset;

  rx_latency = '{113, 37, 250};
  tx_latency = '{61, 19, 4};
  for (int p = 0; p < 3; p++) begin
    reg_write(RegRxLatencyBase + 16'(4 * p), 32'(rx_latency[p]));
    reg_write(RegTxLatencyBase + 16'(4 * p), 32'(tx_latency[p]));
  end
  commit();
  port_cycles(20);
  ptp_capture = 1;
  sequence_id = 16'd1;
  lane4_in = 0;

  // Sync frames in both directions among background frames
  step("Sync frames under load");
  for (int i = 0; i < 48; i++) begin
    int port;
    byte_q_t stored;
    xgmii_item item;
    logic [63:0] correction;
    port = i % 3;
    correction = {$urandom_range(255, 0), $urandom()};
    stored = new_ptp_sync(port == 2 ? san_mac(110) : dan_mac(110 + port), sequence_id, correction);
    if (port < 2) begin
      logic [15:0] seq;
      seq = next_seq.exists(110 + port) ? next_seq[110+port] : 16'd0;
      next_seq[110+port] = seq + 16'd1;
      stored = add_trailer(stored, seq, port == 0 ? 4'hA : 4'hB);
    end
    item = new_item(with_fcs(stored));
    item.lane4 = (i / 3) % 2 == 1;
    push_port(port, item);
    sent[int'(sequence_id)] = item;
    sent_port[int'(sequence_id)] = port;
    sent_correction[int'(sequence_id)] = correction;
    sequence_id++;
    for (int j = 0; j < $urandom_range(3, 0); j++) begin
      void'(push_pair(113, random_length(64, 1528)));
      push_interlink(113, random_length(64, 1522));
    end
  end
  drain();

  // Software steps the time of day by 10 ms while a Sync waits behind
  // background frames of its own class
  step("time step during residence");
  reg_write(RegPtpClass, 32'd0);
  commit();
  reg_write(RegTimeSnapshot, 32'd1);
  snap_time = $realtime;
  reg_read(RegTimeSnapLow, snap_low);
  reg_read(RegTimeSnapHigh, snap_high);
  snap_before = {snap_high, snap_low};
  offset = 64'(10_000_000) << 16;
  reg_write(RegTimeOffsetLow, offset[31:0]);
  reg_write(RegTimeOffsetHigh, offset[63:32]);
  for (int i = 0; i < 4; i++) push_interlink(114, 1522);
  begin
    byte_q_t   stored;
    xgmii_item item;
    stored = new_ptp_sync(san_mac(110), sequence_id, 64'd0);
    item   = new_item(with_fcs(stored));
    push_port(2, item);
    sent[int'(sequence_id)] = item;
    sent_port[int'(sequence_id)] = 2;
    sent_correction[int'(sequence_id)] = 64'd0;
    stepped_id = sequence_id;
    sequence_id++;
    wait_item_sent(item);
  end
  commit();
  step_time = $realtime;
  reg_write(RegTimeSnapshot, 32'd1);
  snap_after_time = $realtime;
  reg_read(RegTimeSnapLow, snap_low);
  reg_read(RegTimeSnapHigh, snap_high);
  snap_after = {snap_high, snap_low};
  drain();
  begin
    real jump;
    jump = real'(snap_after - snap_before) / 65536.0 - (snap_after_time - snap_time);
    $display("BNL_INFO time of day moved %.1f ns beyond elapsed time", jump);
    if (jump < 9_999_000.0 || jump > 10_001_000.0) begin
      tb_fail($sformatf("time of day stepped by %.1f ns, 10 ms written", jump));
    end
  end
  for (int p = 0; p < 2; p++) begin
    int index;
    index = p * 65536 + int'(stepped_id);
    if (ptp_out_time.exists(index) && ptp_out_time[index] < step_time) begin
      tb_fail($sformatf("the stepped Sync left LAN %0d before the step", p));
    end
  end
  ptp_capture = 0;

  // residence of every copy against the start edges at the pins
  step("residence check");
  max_error  = 0.0;
  measured   = 0;
  ptp_frames = 0;
  foreach (sent[id]) begin
    realtime ingress;
    int in_port;
    in_port = sent_port[id];
    ptp_frames++;
    if (sent[id].start_lane4) lane4_in++;
    ingress = sent[id].start_time + port_period(in_port) + (sent[id].start_lane4 ? 3.2 : 0.0);
    for (int out_port = 0; out_port < 3; out_port++) begin
      int  index;
      real residence;
      real added;
      real error;
      if ((in_port == 2) == (out_port == 2)) continue;
      index = out_port * 65536 + id;
      if (!ptp_out_time.exists(index)) begin
        tb_fail($sformatf("Sync %0d from port %0d never left port %0d", id, in_port, out_port));
        continue;
      end
      residence = (ptp_out_time[index] + real'(tx_latency[out_port])) -
          (ingress - real'(rx_latency[in_port]));
      added = real'(longint'(ptp_out_correction[index] - sent_correction[id])) / 65536.0;
      error = added - residence;
      measured++;
      if (error < 0.0) error = -error;
      if (error > max_error) max_error = error;
      if (error > 6.4) begin
        tb_fail($sformatf(
                "Sync %0d port %0d to %0d: added %.3f ns, residence %.3f ns",
                id,
                in_port,
                out_port,
                added,
                residence
                ));
      end
    end
  end
  $display("BNL_INFO %0d Sync frames, %0d copies measured, lane-4 starts %0d in and %0d out",
           ptp_frames, measured, lane4_in, ptp_out_lane4);
  $display("BNL_MEASURE ptp_max_error_ns=%.3f", max_error);
  if (ptp_out_repeats != 0)
    tb_fail($sformatf("%0d Sync copies left a port twice", ptp_out_repeats));
  if (lane4_in == 0) tb_fail("no Sync started on lane 4");
  read_box(MIB_PTP_EVENTS, events);
  if (events != longint'(ptp_frames)) begin
    tb_fail($sformatf("PTP_EVENTS reads %0d, %0d sent", events, ptp_frames));
  end
endtask

// LAN B SILENT AND RESTORED
task automatic test_lan_silent();
  localparam int Ticks = 3;
  localparam realtime Tick = 65_536.0;
  xgmii_item last_b;
  realtime last_good;
  realtime poll_start;
  realtime seen_at;
  realtime clear_before;
  logic [31:0] status;
  longint unsigned silent_a;
  longint unsigned silent_b;
  bit seen;

  for (int i = 0; i < 30; i++) void'(push_pair(120, random_length(64, 400)));
  drain();
  reg_write(RegLifeCheck, 32'(Ticks));
  commit();
  for (int i = 0; i < 10; i++) void'(push_pair(120, random_length(64, 400)));

  // the last frame on LAN B, then LAN A alone
  step("LAN B falls silent");
  begin
    byte_q_t stored;
    logic [15:0] seq;
    seq = next_seq[120];
    next_seq[120] = seq + 16'd1;
    stored = new_frame(dan_mac(120), 100);
    push_port(0, new_item(with_fcs(add_trailer(stored, seq, 4'hA))));
    last_b = new_item(with_fcs(add_trailer(stored, seq, 4'hB)));
    push_port(1, last_b);
  end
  while (!last_b.sent) @(posedge lan_b_clk);
  last_good = last_b.end_time;
  clear_irqs();
  reg_read(RegLanStatus, status);
  if (status[1:0] != 2'b00) tb_fail($sformatf("LAN status %h with both LANs alive", status));

  seen = 0;
  seen_at = 0.0;
  clear_before = last_good;
  while (!seen && $realtime < last_good + Ticks * Tick + 20_000.0) begin
    void'(push_pair(120, random_length(64, 200), 0, 1, 0));
    poll_start = $realtime;
    reg_read(RegLanStatus, status);
    if (status[1]) begin
      seen = 1;
      seen_at = $realtime;
    end else begin
      clear_before = poll_start;
    end
    if (status[0]) tb_fail("LAN A reported silent while it carries traffic");
    #(2_000.0);
  end
  $display("BNL_INFO LAN B reported silent %.1f us after its last frame, interval %.1f us",
           (seen_at - last_good) / 1000.0, Ticks * Tick / 1000.0);
  if (!seen) tb_fail("LAN B never reported silent");
  else if (seen_at - last_good > Ticks * Tick + 2_500.0) tb_fail("LAN B reported silent late");
  if (clear_before - last_good > Ticks * Tick) tb_fail("LAN B silence not shown in time");
  if (seen && seen_at - last_good < (Ticks - 1) * Tick) begin
    tb_fail("LAN B reported silent before the interval");
  end
  drain();
  expect_irq(IRQ_LAN_B_SILENT, 1, "silence");
  expect_irq(IRQ_LAN_A_SILENT, 0, "silence");
  read_box(MIB_LAN_A_SILENT, silent_a);
  read_box(MIB_LAN_B_SILENT, silent_b);
  if (silent_a != 0 || silent_b != 1) begin
    tb_fail($sformatf("silence counters A=%0d B=%0d, 0 and 1 expected", silent_a, silent_b));
  end

  step("LAN B returns");
  clear_irqs();
  void'(push_pair(120, 100));
  drain();
  reg_read(RegLanStatus, status);
  if (status[1:0] != 2'b00) tb_fail($sformatf("LAN status %h after LAN B returned", status));
  expect_irq(IRQ_LAN_B_RESTORED, 1, "restore");
  expect_irq(IRQ_LAN_A_RESTORED, 0, "restore");
  expect_irq(IRQ_LAN_B_SILENT, 0, "restore");
  read_box(MIB_LAN_B_SILENT, silent_b);
  if (silent_b != 1) tb_fail($sformatf("LAN_B_SILENT reads %0d after the restore", silent_b));
  for (int i = 0; i < 20; i++) void'(push_pair(120, random_length(64, 400)));
endtask

// LAN B RETURNS TO A FULL DROP TABLE
task automatic test_restore_table_full();
  int frames;
  longint unsigned evictions;
  int excess;
  frames = DropEntries + DropEntries / 8;
  void'($value$plusargs("frames=%d", frames));

  step("LAN B dead, LAN A fills the drop table");
  lan_b_in.link_fault = 1;
  model.tolerant_port[1] = 1;
  model.bad_frames_ok[1] = 1;
  // evictions of entries whose other copy never comes are allowed
  model.count(box_counter(MIB_DROP_EVICTIONS), longint'(2 * frames), 1);
  for (int i = 0; i < frames; i++) void'(push_pair(130 + i % 8, 64, 0, 1, 0));
  drain();
  read_box(MIB_DROP_EVICTIONS, evictions);
  $display("BNL_INFO %0d LAN A frames left %0d evictions", frames, evictions);
  if (evictions == 0) tb_fail("the drop table never filled");

  step("LAN B returns, leading LAN A");
  lan_b_in.link_fault = 0;
  wait_usable(4'hF);
  port_cycles(100);
  drain();
  model.tolerant_port[1] = 0;
  model.bad_frames_ok[1] = 0;
  lan_a_in.paused = 1;
  for (int i = 0; i < 600; i++) void'(push_pair(130 + i % 8, random_length(64, 300)));
  wait_sent(1, lan_b_in.frames_sent + 50);
  lan_a_in.paused = 0;
  drain();
  excess = interlink_excess();
  if (excess != 0) tb_fail($sformatf("%0d duplicates reached the interlink", excess));
endtask

// ONE FAST SOURCE WRAPPING, LOSS ON LAN A
// Numbers advance by a stride, as if the rest were lost on both LANs, so
// the sequence wraps every 65,536 / stride frames. LAN B leads, so a
// stale entry from an older wrap would be hit first by copy B.
task automatic test_fast_wrap();
  int stride;
  int frames;
  int recurrences;
  int loss_percent;
  int losses;
  bit lost[int];
  stride = 1024;
  frames = 1280;
  loss_percent = 10;
  void'($value$plusargs("stride=%d", stride));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("loss_percent=%d", loss_percent));
  recurrences = 0;
  losses = 0;
  if (longint'(frames) * longint'(stride) < 2 * 65536 + 1) tb_fail("fewer than two wraps given");

  lan_a_in.paused = 1;
  for (int i = 0; i < frames; i++) begin
    byte_q_t stored;
    xgmii_item copy_a;
    int seq;
    int flip;
    seq = (i * stride) % 65536;
    stored = new_frame(dan_mac(140), 64 - FcsBytes - Trailer);
    copy_a = new_item(with_fcs(add_trailer(stored, 16'(seq), 4'hA)));
    if (lost.exists(seq)) recurrences++;
    // a lost copy A is corrupted on the wire, so LAN B keeps its lead
    if ($urandom_range(99, 0) < loss_percent) begin
      lost[seq] = 1;
      losses++;
      flip = $urandom_range(copy_a.data.size() - 1, 14);
      copy_a.data[flip] = copy_a.data[flip] ^ 8'h10;
    end
    push_port(0, copy_a);
    push_port(1, new_item(with_fcs(add_trailer(stored, 16'(seq), 4'hB))));
  end
  wait_sent(1, lan_b_in.frames_sent + 8);
  lan_a_in.paused = 0;

  // Every loss leaves an entry until the forget time. While they fill at
  // most half the table no live entry may be evicted.
  if (2 * losses <= DropEntries) required_evictions_zero = 1;
  else model.count(box_counter(MIB_DROP_EVICTIONS), longint'(losses), 1);
  $display("BNL_INFO %0d frames, %0d wraps, %0d lost on LAN A, %0d numbers met again after a loss",
           frames, longint'(frames) * longint'(stride) / 65536, losses, recurrences);
  if (recurrences == 0) tb_fail("no number lost on LAN A came round again");
endtask

// SUPERVISION FRAMES DECODED BY THE DISSECTOR
task automatic test_supervision_tshark();
  longint unsigned built;
  int status;
  string command;

  if (pcap_dir == "") begin
    tb_fail("no +bnl_out_dir given, egress pcaps cannot be checked");
    return;
  end
  reg_write(RegSupInterval, 32'd1);
  reg_write(RegSupControl, 32'h0000_2A01);
  commit();
  for (int i = 0; i < 200; i++) begin
    push_interlink(150 + i % 2, random_length(64, 600));
    if (i % 4 == 0) void'(push_pair(152, random_length(64, 600)));
    if (i % 40 == 0) drain();
  end
  drain();
  #(300_000.0);

  step("supervision stopped");
  reg_write(RegSupControl, 32'h0000_2A00);
  commit();
  drain();
  read_box(MIB_SUP_TX, built);
  $display("BNL_INFO supervision built %0d, sent A=%0d B=%0d", built, model.supervision_out[0],
           model.supervision_out[1]);
  if (model.supervision_out[0] < 9 || model.supervision_out[1] < 9) begin
    tb_fail("too few supervision frames for the interval");
  end
  if (built != longint'(model.supervision_out[0]) || built != longint'(model.supervision_out[1]))
  begin
    tb_fail("supervision frames built and sent differ");
  end
  if (!model.sup_seq.exists(
          BoxMac
      ) || !model.sup_seq.exists(
          san_mac(150)
      ) || !model.sup_seq.exists(
          san_mac(151)
      )) begin
    tb_fail("supervision frames missing for the box or a proxied node");
  end

  step("dissector check");
  for (int p = 0; p < 4; p++) begin
    if (egress_pcap[p] != null) egress_pcap[p].close();
    egress_pcap[p] = null;
  end
  command = $sformatf(
      "python3 dv/scripts/check_prp_pcap.py --dir %s --test %s --min-supervision %0d",
      pcap_dir,
      pcap_name,
      model.supervision_out[0] + model.supervision_out[1]
  );
  status = $system(command);
  if (status != 0) tb_fail($sformatf("%s exited with %0d", command, status));
endtask
/* verilator lint_on UNUSEDSIGNAL */
