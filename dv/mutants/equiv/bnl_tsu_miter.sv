// Miter of the timestamp unit and a mutant copy, with equal outputs from the first reset on.
module bnl_tsu_miter
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input cfg_t cfg_in,
    input logic [NumXgmii-1:0][PortCycleW-1:0] port_cycle
);
  bnl_cfg_if cfg_bus ();
  bnl_time_if gold_time ();
  bnl_time_if mutant_time ();
  assign cfg_bus.cfg = cfg_in;

  bnl_tsu gold (
      .clk(clk),
      .rst(rst),
      .cfg(cfg_bus),
      .port_cycle(port_cycle),
      .time_bus(gold_time)
  );

  bnl_tsu_mutant mutant (
      .clk(clk),
      .rst(rst),
      .cfg(cfg_bus),
      .port_cycle(port_cycle),
      .time_bus(mutant_time)
  );

  // The harness starts in reset, so both copies leave it together.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
    if (started) begin
      assert (gold_time.now == mutant_time.now);
      assert (gold_time.ref_cycle == mutant_time.ref_cycle);
      assert (gold_time.ref_time == mutant_time.ref_time);
    end
  end
endmodule
