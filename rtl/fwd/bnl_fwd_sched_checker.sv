// Round start of the class scheduler, bound into bnl_fwd_sched for simulation.
module bnl_fwd_sched_checker
  import bnl_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic   [NumClasses-1:0] weighted_ready,
    input logic                    take,
    input logic                    choice_strict,
    input class_t                  chosen
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // FIRST WEIGHTED PICK AFTER A RESET
  // The lowest ready class is registered beside the choice, so both come from
  // the same cycle's queues.
  class_t lowest;
  class_t lowest_at_choice;
  logic   round_fresh;  // no weighted pop since the reset

  always_comb begin
    lowest = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (weighted_ready[c]) lowest = class_t'(c);
    end
  end

  always_ff @(posedge clk) begin
    lowest_at_choice <= lowest;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      round_fresh <= 1'b1;
    end else if (take && !choice_strict) begin
      round_fresh <= 1'b0;
    end
  end

  a_first_round_start :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      take && !choice_strict && round_fresh |-> chosen == lowest_at_choice)
  else
    $error(
        "first weighted pick after reset is class %0d, the lowest ready class is %0d",
        chosen,
        lowest_at_choice
    );

endmodule
