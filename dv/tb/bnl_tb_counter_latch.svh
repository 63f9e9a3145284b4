// COUNTER PRELOAD
// No counter reaches 2^32 in simulated time, so the value is written straight
// into the behavioural model of the counter RAM. The sweep reads a counter and
// writes it back with its pending count four cycles later, which would undo a
// value written in between. The value is therefore written in the cycle after
// the sweep has written that counter, and read back after a whole sweep.
// The running total of the bound counter checker moves by the same amount, so
// that its end-to-end check stays exact. A netlist build leaves the
// backdoor out, as it keeps neither the RAM model nor the checker.
task automatic counter_preload(int index, longint unsigned value);
  longint unsigned previous;
  longint unsigned readback;

  read_mib(index, previous);
  model.count(index, 0);
  if (model.mib_low[index] != longint'(previous) || model.mib_high[index] != longint'(previous))
    tb_fail($sformatf(
            "%s reads %0d before the preload, model %0d to %0d",
            counter_label(
                index
            ),
            previous,
            model.mib_low[index],
            model.mib_high[index]
            ));

`ifdef BNL_TB_BACKDOOR
  @(negedge clk_core);
  while (!(dut.u_mgmt.u_mib.ram_wr_en && 32'(dut.u_mgmt.u_mib.ram_wr_addr) == index))
    @(negedge clk_core);
  @(negedge clk_core);
  dut.u_mgmt.u_mib.u_counters.memory[index] = value;
  dut.u_mgmt.u_mib.u_checker.total[index] += value - previous;
`else
  tb_fail("the counter preload needs the RTL hierarchy, which this build leaves out");
`endif

  wait_core(2 * MibCount + 8);
  read_mib(index, readback);
  if (readback != value) begin
    tb_fail($sformatf("%s reads %h after the preload of %h", counter_label(index), readback, value
            ));
  end

  model.mib_low[index]  = longint'(value);
  model.mib_high[index] = longint'(value);
  $display("BNL_INFO %s preloaded from %0d to %h", counter_label(index), previous, value);
endtask

task automatic expect_mib_word(int index, int half, logic [31:0] expected, string what);
  logic [31:0] value;
  reg_read(OffMib + 16'(8 * index + 4 * half), value);
  if (value != expected) begin
    tb_fail($sformatf(
            "%s: %s word of %s reads %h, expected %h",
            what,
            half ? "high" : "low",
            counter_label(
                index
            ),
            value,
            expected
            ));
  end
endtask

function automatic longint unsigned model_value(int index);
  if (model.mib_low[index] != model.mib_high[index]) begin
    tb_fail($sformatf(
            "model of %s is open, %0d to %0d",
            counter_label(
                index
            ),
            model.mib_low[index],
            model.mib_high[index]
            ));
  end
  return longint'(model.mib_low[index]);
endfunction

// LATCHED HIGH WORD
task automatic test_regs_counter_latch();
  localparam longint unsigned FramesPreload = 64'h0000_0000_FFFF_FFFD;
  localparam longint unsigned OctetsPreload = 64'h0000_0005_FFFF_FF00;
  localparam longint unsigned WrapPreload = 64'hFFFF_FFFF_FFFF_FFFE;
  localparam int Pairs = 6;
  localparam int WireLength = 100;
  int frames_a;
  int octets_a;
  int frames_b;
  longint unsigned frames_now;
  longint unsigned octets_now;
  longint unsigned wrap_now;

  frames_a = port_index(0, CntRxFrames);
  octets_a = port_index(0, CntRxOctets);
  frames_b = port_index(1, CntRxFrames);

  step("traffic before the preload");
  for (int i = 0; i < 4; i++) void'(push_pair(250, random_length(64, 1522)));
  drain();
  wait_core(700);

  step("counters preloaded below a carry");
  counter_preload(frames_a, FramesPreload);
  counter_preload(octets_a, OctetsPreload);
  counter_preload(frames_b, WrapPreload);

  step("words before the carry");
  expect_mib_word(frames_b, 0, WrapPreload[31:0], "before the wrap");
  expect_mib_word(frames_b, 1, WrapPreload[63:32], "before the wrap");
  expect_mib_word(octets_a, 0, OctetsPreload[31:0], "before the carry");
  expect_mib_word(octets_a, 1, OctetsPreload[63:32], "before the carry");
  expect_mib_word(frames_a, 0, FramesPreload[31:0], "low word latched before the carry");

  step("traffic across the carry");
  for (int i = 0; i < Pairs; i++) void'(push_pair(251, WireLength));
  drain();
  wait_core(700);

  frames_now = model_value(frames_a);
  octets_now = model_value(octets_a);
  wrap_now   = model_value(frames_b);
  if (frames_now != FramesPreload + Pairs || octets_now != OctetsPreload + Pairs * WireLength
      || wrap_now != WrapPreload + Pairs) begin
    tb_fail($sformatf(
            "model counts %h %h %h after %0d pairs", frames_now, octets_now, wrap_now, Pairs));
  end

  step("high words return the latch of the low read before the carry");
  expect_mib_word(frames_a, 1, FramesPreload[63:32], "same counter after the carry");
  expect_mib_word(octets_a, 1, FramesPreload[63:32], "other counter after the carry");
  expect_mib_word(frames_a, 1, FramesPreload[63:32], "second high read");

  step("fresh low reads latch the new high words");
  expect_mib_word(frames_a, 0, frames_now[31:0], "fresh low read");
  expect_mib_word(frames_a, 1, frames_now[63:32], "fresh low read");
  expect_mib_word(frames_a, 0, frames_now[31:0], "low read before another high word");
  expect_mib_word(octets_a, 1, frames_now[63:32], "high word of another counter");
  expect_mib_word(octets_a, 0, octets_now[31:0], "fresh low read");
  expect_mib_word(frames_b, 1, octets_now[63:32], "high word of another counter");
  expect_mib_word(octets_a, 1, octets_now[63:32], "fresh low read");

  step("counter wrapped past 2^64");
  expect_mib_word(frames_b, 0, wrap_now[31:0], "after the wrap");
  expect_mib_word(frames_b, 1, wrap_now[63:32], "after the wrap");

  step("traffic after the carry, compared with the model at the end");
  for (int i = 0; i < 4; i++) void'(push_pair(252, random_length(64, 1522)));
endtask
