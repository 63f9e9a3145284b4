// Time counter assertions: steady advance and matched port references.
module bnl_tsu_checker
  import bnl_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic [ AddendW-1:0]                 time_addend,
    input logic [   TimeW-1:0]                 now,
    input logic [NumXgmii-1:0][PortCycleW-1:0] ref_cycle,
    input ts_t  [NumXgmii-1:0]                 ref_time
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  localparam int DropBits = AddendFracW - TimeFracW;

  logic [  TimeW-1:0] previous;
  logic [  TimeW-1:0] step;
  logic [AddendW-1:0] step_floor;

  always_ff @(posedge clk) previous <= now;

  assign step = now - previous;
  assign step_floor = time_addend >> DropBits;

  // The published time moves by the addend, rounded either way, once the
  // addend has been steady through the counter's carry delay.
  time_advances :
  assert property (@(posedge clk) disable iff (rst || !checks_on) !$past(
      rst, 1
  ) && !$past(
      rst, 2
  ) && !$past(
      rst, 3
  ) && $stable(
      time_addend
  ) && $past(
      $stable(time_addend)
  ) && $past(
      $stable(time_addend), 2
  ) |-> step == TimeW'(step_floor) || step == TimeW'(step_floor) + 1'b1);

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    reference_pair_moves_together :
    assert property (@(posedge clk) disable iff (rst || !checks_on) $changed(
        ref_cycle[p]
    ) |-> $changed(
        ref_time[p]
    ));
  end

endmodule
