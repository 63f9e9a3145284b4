// Commit rule of BOX_MODE and PRP_NET_ID, the held mode commit, and the mode's survival of a core reset alone.
module bnl_mgmt_cfg_tb;
  import bnl_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int QuietCycles = 512;
  localparam logic [31:0] ModePrp = 32'h10;  // PRP, net identifier 1
  localparam logic [31:0] ModeSan = 32'h11;  // HSR-SAN, net identifier 1
  localparam logic [31:0] ModeCouplingNoId = 32'h02;  // HSR-PRP-A, net identifier 0
  localparam logic [31:0] ModeCouplingA3 = 32'h32;  // HSR-PRP-A, net identifier 3

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b1;
  logic [AxilAddrW-1:2] word = '0;
  logic [AxilDataW-1:0] read_data;
  logic read_hit;
  logic write = 1'b0;
  logic [AxilDataW-1:0] write_data = '0;
  logic commit = 1'b0;
  logic box_busy = 1'b0;
  cfg_t active;
  logic [TimeW-1:0] time_offset;
  logic pending;
  logic refused;
  logic commit_refused;
  logic mode_wait;
  int errors = 0;
  int refusals = 0;
  int cycles = 0;

  always #1 clk = !clk;

  bnl_mgmt_cfg #(
      .QuietCycles(QuietCycles)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .rst_bus       (rst_bus),
      .word          (word),
      .read_data     (read_data),
      .read_hit      (read_hit),
      .write         (write),
      .write_data    (write_data),
      .commit        (commit),
      .box_busy      (box_busy),
      .active        (active),
      .time_offset   (time_offset),
      .pending       (pending),
      .refused       (refused),
      .commit_refused(commit_refused),
      .mode_wait     (mode_wait)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (refused) refusals <= refusals + 1;
    if (cycles > WatchdogCycles) $fatal(1, "cycle watchdog expired after %0d cycles", cycles);
  end

  // ACCESS TASKS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write_reg(logic [AxilAddrW-1:0] address, logic [31:0] value);
    @(negedge clk);
    word = address[AxilAddrW-1:2];
    write = 1'b1;
    write_data = value;
    @(negedge clk);
    write = 1'b0;
    wait_cycles(3);
  endtask

  task automatic read_reg(logic [AxilAddrW-1:0] address, output logic [31:0] value);
    @(negedge clk);
    word = address[AxilAddrW-1:2];
    @(negedge clk);
    @(negedge clk);
    value = read_data;
  endtask

  // A commit is answered by the refused pulse in the next cycle or not at all.
  task automatic do_commit(output logic was_refused);
    @(negedge clk);
    word   = RegCommit[AxilAddrW-1:2];
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    was_refused = refused;
    wait_cycles(2);
  endtask

  task automatic pulse_reset(logic core, logic bus);
    @(negedge clk);
    rst = core;
    rst_bus = bus;
    wait_cycles(4);
    @(negedge clk);
    rst = 1'b0;
    rst_bus = 1'b0;
    wait_cycles(2);
  endtask

  task automatic check(logic condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic check_active(box_mode_e mode, logic [NetIdW-1:0] net_id, string what);
    check(active.box_mode == mode && active.prp_net_id == net_id, $sformatf(
          "%s: active mode %0d net %0d, expected %0d net %0d",
          what,
          active.box_mode,
          active.prp_net_id,
          mode,
          net_id
          ));
  endtask

  task automatic expect_commit(logic refuse, string what);
    logic was_refused;
    do_commit(was_refused);
    check(was_refused == refuse, $sformatf("%s: refused %b, expected %b", what, was_refused, refuse
          ));
    check(commit_refused == refuse, $sformatf("%s: commit_refused %b", what, commit_refused));
    if (refuse) check(pending, $sformatf("%s: commit_pending cleared by a refusal", what));
    else check(!pending, $sformatf("%s: commit_pending left set", what));
  endtask

  // A held commit: nothing refused, nothing copied, STATUS.commit_pending set.
  task automatic expect_held(string what);
    logic was_refused;
    do_commit(was_refused);
    check(!was_refused && !commit_refused, $sformatf("%s: a held commit was refused", what));
    check(mode_wait && pending, $sformatf(
          "%s: commit not held (wait %b, pending %b)", what, mode_wait, pending));
  endtask

  // Cycles until the held commit is carried out, or -1 after limit cycles.
  task automatic wait_carried(int limit, output int waited);
    waited = 0;
    while (mode_wait && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (mode_wait) waited = -1;
    @(negedge clk);
  endtask

  task automatic set_busy(logic value);
    @(negedge clk);
    box_busy = value;
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] value;
    int waited;

    wait_cycles(4);
    @(negedge clk);
    rst = 1'b0;
    rst_bus = 1'b0;
    wait_cycles(2);

    check_active(MODE_PRP, 3'd1, "power-up");
    check(active.ring_hold == 16'd4, "RING_HOLD reset value");
    read_reg(RegBoxMode, value);
    check(value == ModePrp && read_hit, $sformatf("BOX_MODE reads %h after power-up", value));
    read_reg(RegRingHold, value);
    check(value == 32'd4 && read_hit, $sformatf("RING_HOLD reads %h after power-up", value));

    // Mode change with the ports enabled, and another field in the same commit
    write_reg(RegBoxMode, ModeSan);
    write_reg(RegSeqWindow, 32'd100);
    expect_commit(1'b1, "mode change with ports enabled");
    check_active(MODE_PRP, 3'd1, "after the refused commit");
    check(active.seq_window == 16'd16384, "a refused commit copied SEQ_WINDOW");

    // Ports stopped while the shadow still holds the new mode: refused too
    write_reg(RegPortEnable, 32'h8);
    expect_commit(1'b1, "port disable together with a mode change");
    check(active.port_enable == 4'hF, "a refused commit copied PORT_ENABLE");

    write_reg(RegBoxMode, ModePrp);
    expect_commit(1'b0, "port disable alone");
    check(active.port_enable == 4'h8 && active.seq_window == 16'd100, "port disable commit");

    // Mode commit right after the ports stopped: held until the box has been
    // idle for the quiet time, counted from the port disable commit
    write_reg(RegBoxMode, ModeSan);
    expect_held("mode change right after the port disable");
    check_active(MODE_PRP, 3'd1, "while the mode commit is held");
    wait_carried(2 * QuietCycles, waited);
    check(waited > 0 && waited < QuietCycles, $sformatf(
          "held commit carried out after %0d more cycles", waited));
    check(!pending && !commit_refused && !mode_wait, "status after the held commit");
    check_active(MODE_HSR_SAN, 3'd1, "HSR-SAN");

    // A busy box holds the commit, and every busy cycle starts the count again
    write_reg(RegBoxMode, ModePrp);
    set_busy(1'b1);
    expect_held("mode change with the box busy");
    wait_cycles(3 * QuietCycles);
    check(mode_wait && pending, "held commit lost while the box stayed busy");
    set_busy(1'b0);
    wait_cycles(QuietCycles - 20);
    set_busy(1'b1);
    set_busy(1'b0);
    wait_cycles(QuietCycles - 20);
    check(mode_wait, "a busy cycle did not restart the quiet time");
    check_active(MODE_HSR_SAN, 3'd1, "mode moved while the box was busy");
    wait_carried(QuietCycles, waited);
    check(waited > 0, "held commit not carried out once the box was quiet");
    check_active(MODE_PRP, 3'd1, "PRP after the busy wait");

    // A field written during the wait is taken along by the held commit
    write_reg(RegBoxMode, ModeSan);
    set_busy(1'b1);
    expect_held("mode change before a shadow write");
    write_reg(RegSeqWindow, 32'd200);
    check(active.seq_window == 16'd100, "a shadow write during the wait reached the active copy");
    set_busy(1'b0);
    wait_carried(2 * QuietCycles, waited);
    check(waited > 0, "held commit with a later write not carried out");
    check_active(MODE_HSR_SAN, 3'd1, "HSR-SAN after the write during the wait");
    check(active.seq_window == 16'd200, "the write during the wait was not carried out");

    // A commit without a mode change ends the wait at once
    write_reg(RegBoxMode, ModePrp);
    set_busy(1'b1);
    expect_held("mode change to be withdrawn");
    write_reg(RegBoxMode, ModeSan);
    write_reg(RegSeqWindow, 32'd100);
    expect_commit(1'b0, "commit of the active mode during the wait");
    check(!mode_wait, "the wait went on after a commit of the active mode");
    check_active(MODE_HSR_SAN, 3'd1, "after the withdrawn mode change");
    check(active.seq_window == 16'd100, "the withdrawing commit did not copy the shadow");

    // A net identifier of 0 written during the wait is refused
    write_reg(RegBoxMode, ModeCouplingA3);
    expect_held("coupling mode before its net identifier is cleared");
    write_reg(RegBoxMode, ModeCouplingNoId);
    check(!mode_wait && commit_refused && pending, "wait with net identifier 0 not refused");
    check_active(MODE_HSR_SAN, 3'd1, "after the refused wait");
    set_busy(1'b0);
    wait_cycles(QuietCycles + 4);
    check_active(MODE_HSR_SAN, 3'd1, "a refused wait came back");

    // Coupling needs a net identifier
    write_reg(RegBoxMode, ModeCouplingNoId);
    expect_commit(1'b1, "coupling mode with net identifier 0");
    check_active(MODE_HSR_SAN, 3'd1, "after the refused coupling commit");

    write_reg(RegBoxMode, ModeCouplingA3);
    write_reg(RegRingHold, 32'h0001_1234);
    expect_commit(1'b0, "coupling mode with net identifier 3");
    check_active(MODE_HSR_PRP_A, 3'd3, "HSR-PRP-A");
    check(active.ring_hold == 16'h1234, "RING_HOLD committed");

    write_reg(RegPortEnable, 32'hF);
    expect_commit(1'b0, "ports enabled in the same mode");

    // Net identifier alone, ports enabled
    write_reg(RegBoxMode, 32'h42);
    expect_commit(1'b1, "net identifier change with ports enabled");
    check_active(MODE_HSR_PRP_A, 3'd3, "after the refused net identifier change");
    write_reg(RegBoxMode, ModeCouplingA3);
    expect_commit(1'b0, "commit of the active mode with ports enabled");

    // Bus reset alone changes nothing
    pulse_reset(1'b0, 1'b1);
    check_active(MODE_HSR_PRP_A, 3'd3, "bus reset alone");

    // Core reset alone keeps the mode, shadow and active, and nothing else
    pulse_reset(1'b1, 1'b0);
    check_active(MODE_HSR_PRP_A, 3'd3, "core reset alone");
    check(active.port_enable == 4'hF && active.ring_hold == 16'd4,
          "core reset alone left PORT_ENABLE or RING_HOLD");
    check(!commit_refused && !pending, "status after a core reset");
    read_reg(RegBoxMode, value);
    check(value == ModeCouplingA3, $sformatf("BOX_MODE reads %h after a core reset", value));
    expect_commit(1'b0, "commit after the core reset");
    check_active(MODE_HSR_PRP_A, 3'd3, "commit after the core reset");

    // A core reset ends a held commit and keeps the active mode
    write_reg(RegPortEnable, 32'h8);
    expect_commit(1'b0, "port disable before a held commit and a core reset");
    write_reg(RegBoxMode, ModeSan);
    set_busy(1'b1);
    expect_held("mode change before a core reset");
    pulse_reset(1'b1, 1'b0);
    check(!mode_wait && !pending && !commit_refused, "status after a core reset during the wait");
    check_active(MODE_HSR_PRP_A, 3'd3, "core reset during the wait");
    set_busy(1'b0);
    wait_cycles(QuietCycles + 4);
    check_active(MODE_HSR_PRP_A, 3'd3, "the wait came back after the core reset");

    // Both resets together return the reset values
    pulse_reset(1'b1, 1'b1);
    check_active(MODE_PRP, 3'd1, "both resets");
    read_reg(RegBoxMode, value);
    check(value == ModePrp, $sformatf("BOX_MODE reads %h after both resets", value));

    check(refusals == 5, $sformatf("%0d refused pulses, expected 5", refusals));
    if (errors != 0) $fatal(1, "commit rule check found %0d errors", errors);
    $display("BNL_TEST_PASS");
    $finish;
  end

endmodule

bind bnl_mgmt_cfg bnl_mgmt_cfg_checker u_checker (
    .clk           (clk),
    .rst           (rst),
    .rst_bus       (rst_bus),
    .commit        (commit),
    .box_busy      (box_busy),
    .quiet         (quiet),
    .mode_wait     (mode_wait),
    .pending       (pending),
    .shadow        (shadow),
    .active        (active),
    .refused       (refused),
    .commit_refused(commit_refused)
);
