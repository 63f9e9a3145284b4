// Queue invariants of one egress port, bound into bnl_fwd_port for simulation.
module bnl_fwd_queue_checker
  import bnl_pkg::*;
(
    input logic                         clk,
    input logic                         rst,
    input cell_t       [NumClasses-1:0] head,
    input cell_t       [NumClasses-1:0] tail,
    input logic        [NumClasses-1:0] head_ready,
    input logic        [NumClasses-1:0] nonempty,
    input cell_count_t [NumClasses-1:0] count,
    input cell_count_t [NumClasses-1:0] queued_cells,
    input cell_count_t [NumClasses-1:0] occupancy,
    input cell_count_t                  port_frames,
    input logic                         offer_valid,
    input cell_t                        offer_handle,
    input logic                         enq_link,
    input cell_t                        enq_handle,
    input logic                         pop,
    input cell_t                        pop_handle,
    input logic                         recover_now
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // SHADOW OF THE HANDLES IN THE LISTS
  logic [NumCells-1:0] listed;

  always_ff @(posedge clk) begin
    if (rst || recover_now) begin
      listed <= '0;
    end else begin
      if (pop) listed[pop_handle] <= 1'b0;
      if (enq_link) listed[enq_handle] <= 1'b1;
    end
  end

  a_link_once :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      enq_link |-> !listed[enq_handle] && !(offer_valid && offer_handle == enq_handle))
  else $error("handle %0d linked twice into one port", enq_handle);

  a_pop_listed :
  assert property (@(posedge clk) disable iff (rst || !checks_on) pop |-> listed[pop_handle])
  else $error("popped handle %0d is not in the lists", pop_handle);

  // FRAME COUNTS
  logic [CellCountW+3:0] total_frames;

  always_comb begin
    total_frames = (CellCountW + 4)'(offer_valid);
    for (int c = 0; c < NumClasses; c++) total_frames += (CellCountW + 4)'(count[c]);
  end

  a_port_frames :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      total_frames == (CellCountW + 4)'(port_frames))
  else
    $error(
        "port frame count %0d differs from the lists and offer (%0d)", port_frames, total_frames
    );

  a_listed_count :
  assert property (@(posedge clk) disable iff (rst || !checks_on) $countones(
      listed
  ) == int'(total_frames) - int'(offer_valid))
  else
    $error(
        "lists hold %0d handles, counts say %0d",
        $countones(
            listed
        ),
        int'(total_frames) - int'(offer_valid)
    );

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    a_nonempty :
    assert property (@(posedge clk) disable iff (rst || !checks_on) nonempty[c] == (count[c] != '0))
    else $error("class %0d: empty flag disagrees with count %0d", c, count[c]);

    a_head_counted :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        head_ready[c] |-> count[c] != '0)
    else $error("class %0d: head shown with an empty list", c);

    a_single_frame :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        head_ready[c] && count[c] == cell_count_t'(1) |-> head[c] == tail[c])
    else $error("class %0d: one frame but head and tail differ", c);

    // A next pointer comes back from the RAM four cycles after the pop.
    a_head_progress :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        nonempty[c] && !head_ready[c] |-> ##[1:4] (head_ready[c] || !nonempty[c]))
    else $error("class %0d: head not known four cycles after a pop", c);

    a_head_listed :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        head_ready[c] |-> listed[head[c]])
    else $error("class %0d: head %0d is not in the lists", c, head[c]);

    a_cells_bound :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        queued_cells[c] <= occupancy[c] && count[c] <= queued_cells[c])
    else
      $error(
          "class %0d: %0d frames, %0d queued cells, %0d admitted cells",
          c,
          count[c],
          queued_cells[c],
          occupancy[c]
      );

    a_occupancy_range :
    assert property (@(posedge clk) disable iff (rst || !checks_on) int'(occupancy[c]) <= NumCells)
    else $error("class %0d: admitted cells %0d exceed the buffer", c, occupancy[c]);
  end

endmodule
