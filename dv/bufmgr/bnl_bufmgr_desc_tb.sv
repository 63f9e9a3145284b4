// Directed testbench of the descriptor table's write-back of corrected words.
module bnl_bufmgr_desc_tb;
  import bnl_pkg::*;

  localparam int NumRequesters = 6;
  localparam int TagW = $clog2(NumRequesters);
  localparam int CodeW = secded_code_w(DescW);
  localparam int NumHandles = 64;  // handles the test uses

  // SETTINGS
  int unsigned soak_cycles;
  int unsigned watchdog_cycles;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  // DUT
  logic                      write_valid;
  cell_t                     write_handle;
  desc_t                     write_desc;
  logic  [NumRequesters-1:0] read_valid;
  cell_t [NumRequesters-1:0] read_handle;
  logic  [NumRequesters-1:0] read_ready;
  logic                      resp_valid;
  logic  [         TagW-1:0] resp_tag;
  cell_t                     resp_handle;
  logic                      resp_bad;
  desc_t                     resp_desc;
  logic                      inject_consumed;
  logic                      corrected;
  logic                      uncorrectable;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     NumCells-1:0] poison_map;
  /* verilator lint_on UNUSEDSIGNAL */

  bnl_bufmgr_desc #(
      .NumRequesters(NumRequesters)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .write_valid    (write_valid),
      .write_handle   (write_handle),
      .write_desc     (write_desc),
      .read_valid     (read_valid),
      .read_handle    (read_handle),
      .read_ready     (read_ready),
      .resp_valid     (resp_valid),
      .resp_tag       (resp_tag),
      .resp_handle    (resp_handle),
      .resp_bad       (resp_bad),
      .resp_desc      (resp_desc),
      .inject_armed   (1'b0),
      .inject_mem     (MEM_DESCRIPTOR),
      .inject_bit_a   ('0),
      .inject_bit_b   ('0),
      .inject_double  (1'b0),
      .inject_consumed(inject_consumed),
      .corrected      (corrected),
      .uncorrectable  (uncorrectable),
      .poison_map     (poison_map)
  );

  // CHECKS
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // REFERENCE
  // The descriptor last written to each handle, and the word that a read granted
  // now will return.
  desc_t       stored              [NumHandles];
  bit          dirty               [NumHandles];  // one bit flipped since the last write
  int unsigned count_corrected = 0;
  int unsigned count_flips = 0;

  typedef struct {
    logic [TagW-1:0] tag;
    cell_t handle;
    desc_t desc;
  } expected_t;

  expected_t in_flight[$];

  function automatic desc_t random_desc();
    logic [DescW-1:0] bits;
    for (int i = 0; i < DescW; i += 32) bits[i+:32] = $urandom();
    return desc_t'(bits);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) begin
      for (int r = 0; r < NumRequesters; r++) begin
        if (read_valid[r] && read_ready[r]) begin
          in_flight.push_back('{tag: TagW'(r), handle: read_handle[r],
                              desc: stored[read_handle[r]]});
        end
      end
      if (write_valid) begin
        stored[write_handle] <= write_desc;
      end
      if (resp_valid) begin
        expected_t expected;
        if (in_flight.size() == 0) begin
          fail("response without a read");
        end else begin
          expected = in_flight.pop_front();
          if (resp_tag != expected.tag || resp_handle != expected.handle) begin
            fail($sformatf(
                 "response for tag %0d handle %0d, expected tag %0d handle %0d",
                 resp_tag,
                 resp_handle,
                 expected.tag,
                 expected.handle
                 ));
          end
          if (resp_bad) fail($sformatf("handle %0d reported unreadable", resp_handle));
          if (resp_desc != expected.desc) begin
            fail($sformatf("handle %0d returned a wrong descriptor", resp_handle));
          end
        end
      end
      if (corrected) count_corrected++;
      if (uncorrectable) fail("uncorrectable error counted");
    end
  end

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  // DRIVERS
  // Inputs change at the falling edge. A requester drops its request after the
  // rising edge that granted it.
  logic [NumRequesters-1:0] granted;

  always @(posedge clk) granted <= read_valid & read_ready;

  always @(negedge clk) begin
    for (int r = 0; r < NumRequesters; r++) begin
      if (granted[r]) read_valid[r] = 1'b0;
    end
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives a commit write for one cycle from the current falling edge.
  task automatic write(cell_t handle, desc_t desc);
    write_valid = 1'b1;
    write_handle = handle;
    write_desc = desc;
    dirty[handle] = 1'b0;
    @(negedge clk);
    write_valid = 1'b0;
  endtask

  task automatic request(int r, cell_t handle);
    if (read_valid[r]) fail($sformatf("requester %0d is still busy", r));
    read_valid[r]  = 1'b1;
    read_handle[r] = handle;
  endtask

  task automatic flip(cell_t handle);
    int unsigned position;
    position = $urandom_range(0, CodeW - 1);
    dut.u_ram.memory[handle][position] = !dut.u_ram.memory[handle][position];
    dirty[handle] = 1'b1;
    count_flips++;
  endtask

  task automatic drain();
    while (read_valid != '0 || in_flight.size() != 0 || dut.fix_valid) @(negedge clk);
    idle(4);
  endtask

  task automatic expect_count(string step, int unsigned expected);
    if (count_corrected != expected) begin
      fail($sformatf("%s: %0d corrections counted, %0d expected", step, count_corrected, expected));
    end
  endtask

  // Reads every handle of the list once more, which must find each word clean
  // where a read has already corrected it.
  task automatic reread(string step, cell_t handles[$], bit clean = 1'b1);
    int unsigned earlier;
    earlier = count_corrected;
    foreach (handles[i]) begin
      request(i % NumRequesters, handles[i]);
      while (read_valid[i%NumRequesters]) @(negedge clk);
    end
    drain();
    if (clean && count_corrected != earlier) begin
      fail($sformatf(
           "%s: %0d corrections counted again on the second read", step, count_corrected - earlier
           ));
    end
  endtask

  // SCENARIOS
  int unsigned hit_waits = 0;
  int unsigned hit_second = 0;
  int unsigned hit_stale = 0;
  int unsigned hit_full = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.fix_valid && write_valid) hit_waits++;
      if (dut.fix_load && dut.fix_valid && !dut.fix_issue) hit_second++;
      if (dut.corrected && dut.stale_now) hit_stale++;
      if (dut.fix_full) hit_full++;
    end
  end

  // A correction arrives while commit writes fill every cycle, so its write-back
  // waits for them.
  task automatic scenario_waits();
    flip(1);
    request(2, 1);
    idle(4);
    for (int i = 0; i < 6; i++) write(cell_t'(40 + i), random_desc());
    drain();
    expect_count("write-back behind commit writes", 1);
    reread("write-back behind commit writes", '{cell_t'(1)});
  endtask

  // Six corrupted handles are requested at once while commit writes hold the
  // write-backs, so corrections queue behind one another and fill the queue.
  task automatic scenario_queue();
    int unsigned base;
    base = count_corrected;
    for (int i = 0; i < NumRequesters; i++) flip(cell_t'(2 + i));
    for (int i = 0; i < NumRequesters; i++) request(i, cell_t'(2 + i));
    idle(4);
    for (int i = 0; i < 9; i++) write(cell_t'(48 + i), random_desc());
    drain();
    expect_count("queued write-backs", base + NumRequesters);
    reread("queued write-backs", '{2, 3, 4, 5, 6, 7});
  endtask

  // The commit rewrites a handle two cycles after its corrected read was granted.
  // The correction counts, and the old word must not be written back over the new.
  task automatic scenario_stale();
    int unsigned base;
    base = count_corrected;
    flip(8);
    request(0, 8);
    idle(2);
    write(8, random_desc());
    drain();
    expect_count("stale correction", base + 1);
    reread("stale correction", '{cell_t'(8)});
  endtask

  // Two reads of one corrupted handle in flight together count it once.
  task automatic scenario_same_handle();
    int unsigned base;
    base = count_corrected;
    flip(9);
    request(1, 9);
    request(3, 9);
    drain();
    expect_count("two reads of one handle", base + 1);
    reread("two reads of one handle", '{cell_t'(9)});
  endtask

  // A queued write-back whose handle the commit rewrites is cancelled.
  task automatic scenario_cancel();
    int unsigned base;
    base = count_corrected;
    flip(10);
    flip(11);
    request(0, 10);
    request(1, 11);
    idle(4);
    for (int i = 0; i < 3; i++) write(cell_t'(60 + i), random_desc());
    write(10, random_desc());
    for (int i = 0; i < 3; i++) write(cell_t'(60 + i), random_desc());
    drain();
    expect_count("cancelled write-back", base + 2);
    reread("cancelled write-back", '{10, 11});
  endtask

  // Random reads, commit writes and flips of clean words.
  task automatic soak();
    cell_t handle;
    for (int unsigned c = 0; c < soak_cycles; c++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        if (!read_valid[r] && $urandom_range(0, 99) < 20)
          request(r, cell_t'($urandom_range(0, 31)));
      end
      handle = cell_t'($urandom_range(0, 31));
      if ($urandom_range(0, 99) < 2 && !dirty[handle] && !write_valid) flip(handle);
      if ($urandom_range(0, 99) < 40) begin
        write(cell_t'($urandom_range(0, 31)), random_desc());
      end else begin
        @(negedge clk);
      end
    end
    drain();
  endtask

  // SEQUENCE
  function automatic int unsigned arg(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  initial begin
    cell_t every[$];
    soak_cycles = arg("soak", 20000);
    watchdog_cycles = arg("watchdog", 200000);
    write_valid = 1'b0;
    write_handle = '0;
    write_desc = '0;
    read_valid = '0;
    read_handle = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    idle(2);

    for (int h = 0; h < NumHandles; h++) write(cell_t'(h), random_desc());
    idle(4);

    scenario_waits();
    scenario_queue();
    scenario_stale();
    scenario_same_handle();
    scenario_cancel();
    if (count_corrected != count_flips) begin
      fail($sformatf(
           "directed: %0d corrections counted, %0d bits flipped", count_corrected, count_flips));
    end

    soak();
    for (int h = 0; h < 32; h++) every.push_back(cell_t'(h));
    reread("first read after the random phase", every, 1'b0);
    reread("second read after the random phase", every, 1'b1);
    if (count_corrected > count_flips) begin
      fail($sformatf("%0d corrections counted, only %0d bits flipped", count_corrected, count_flips
           ));
    end

    if (hit_waits == 0) fail("no write-back waited behind a commit write");
    if (hit_second == 0) fail("no correction queued behind another");
    if (hit_stale == 0) fail("no stale correction");
    if (hit_full == 0) fail("the write-back queue was never full");
    $display("corrections %0d, flips %0d, waits %0d, second %0d, stale %0d, full %0d",
             count_corrected, count_flips, hit_waits, hit_second, hit_stale, hit_full);
    if (errors == 0) $display("BNL_TEST_PASS");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
