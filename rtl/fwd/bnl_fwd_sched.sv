// Strict priority over weighted round robin for the class queues of one port.
module bnl_fwd_sched
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input class_t strict_boundary,
    input logic [7:0][7:0] wrr_weight,  // frames per round, 0 counts as 1

    input  logic   [NumClasses-1:0] eligible,
    input  logic                    take,          // the choice is popped this cycle
    output logic                    chosen_valid,
    output class_t                  chosen
);

  localparam int ClassIndexW = (NumClasses > 1) ? $clog2(NumClasses) : 1;

  // CLASS GROUPS
  // The configuration is registered here, so a change takes effect one cycle
  // later and the choice does not start at the register block.
  logic [NumClasses-1:0] strict_mask;
  logic [NumClasses-1:0] strict_ready;
  logic [NumClasses-1:0] weighted_ready;
  logic [7:0][7:0] weight;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      strict_mask[c] <= int'(strict_boundary) <= c;
    end
    weight <= wrr_weight;
  end

  assign strict_ready   = eligible & strict_mask;
  assign weighted_ready = eligible & ~strict_mask;

  // STRICT: HIGHEST CLASS FIRST
  class_t strict_pick;

  always_comb begin
    strict_pick = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (strict_ready[c]) strict_pick = class_t'(c);
    end
  end

  // WEIGHTED ROUND ROBIN
  // The current class keeps the frames it may still send in this round, so
  // the choice needs no compare against its weight.
  class_t                  rr_class;
  logic   [           7:0] rr_left;
  logic   [NumClasses-1:0] above_current;
  logic   [NumClasses-1:0] later_ready;
  class_t                  next_pick;
  logic   [           7:0] next_weight;
  logic                    stay;

  assign stay = weighted_ready[rr_class[ClassIndexW-1:0]] && (rr_left != 8'd0);
  assign next_weight = (weight[next_pick] == 8'd0) ? 8'd1 : weight[next_pick];

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      above_current[c] = c > int'(rr_class);
    end
  end

  assign later_ready = weighted_ready & above_current;

  // Lowest ready class above the current one, else the lowest ready class.
  always_comb begin
    next_pick = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (weighted_ready[c]) next_pick = class_t'(c);
    end
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (later_ready[c]) next_pick = class_t'(c);
    end
  end

  // CHOICE
  // The choice is registered, so a pop starts at a register. It is taken
  // for stale in the cycle after a pop, because that pop changed both the
  // queues and the round-robin state it was made from.
  class_t best;
  logic choice_strict;
  logic choice_stay;
  logic [7:0] choice_weight;

  always_comb begin
    if (|strict_ready) begin
      best = strict_pick;
    end else if (stay) begin
      best = rr_class;
    end else begin
      best = next_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      chosen_valid <= 1'b0;
    end else begin
      chosen_valid <= |eligible && !take;
    end
  end

  always_ff @(posedge clk) begin
    chosen <= best;
    choice_strict <= |strict_ready;
    choice_stay <= stay;
    choice_weight <= next_weight;
  end

  // The pointer resets to the top class with nothing left, as if the last
  // round had just ended there. A round then starts at the lowest ready class,
  // so class 0 is not taken for having had its turn.
  always_ff @(posedge clk) begin
    if (rst) begin
      rr_class <= class_t'(NumClasses - 1);
      rr_left  <= '0;
    end else if (take && !choice_strict) begin
      if (choice_stay) begin
        rr_left <= rr_left - 8'd1;
      end else begin
        rr_class <= chosen;
        rr_left  <= choice_weight - 8'd1;
      end
    end
  end

endmodule
