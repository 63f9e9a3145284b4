// Class order of one egress port's queues against a model of the scheduling rule.
module bnl_fwd_port_tb;
  import bnl_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int BigCells = 6;  // a 1,500-byte frame
  localparam int MaxBoundary = (NumClasses < 2 ** ClassW) ? NumClasses : 2 ** ClassW - 1;

  logic clk = 1'b0;
  logic rst = 1'b1;
  class_t strict_boundary = '0;
  logic [7:0][7:0] wrr_weight = '0;
  logic enq_valid = 1'b0;
  cell_t enq_handle = '0;
  class_t enq_class = '0;
  logic [CellsInFrameW-1:0] enq_cells = '0;
  logic admit_valid = 1'b0;
  class_t admit_class = '0;
  logic [CellsInFrameW-1:0] admit_cells = '0;
  logic deq_ready = 1'b0;
  logic accepting;
  logic recovering;
  cell_count_t [NumClasses-1:0] occupancy;
  logic deq_valid;
  cell_t deq_handle;
  class_t deq_class;
  logic clear_valid;
  cell_t clear_handle;
  logic recover_req;
  logic inject_consumed;
  logic flushed;
  logic corrected;
  logic uncorrectable;

  int cycles = 0;
  int errors = 0;
  int deq_rate = 100;  // percent of cycles the reader takes an offer
  cell_t next_handle = '0;
  class_t taken[$];  // classes in the order they left

  always #1 clk = !clk;

  bnl_fwd_port u_dut (
      .clk            (clk),
      .rst            (rst),
      .link_up        (1'b1),
      .strict_boundary(strict_boundary),
      .wrr_weight     (wrr_weight),
      .enq_valid      (enq_valid),
      .enq_handle     (enq_handle),
      .enq_class      (enq_class),
      .enq_cells      (enq_cells),
      .admit_valid    (admit_valid),
      .admit_class    (admit_class),
      .admit_cells    (admit_cells),
      .accepting      (accepting),
      .recovering     (recovering),
      .occupancy      (occupancy),
      .deq_valid      (deq_valid),
      .deq_handle     (deq_handle),
      .deq_class      (deq_class),
      .deq_ready      (deq_ready),
      .clear_valid    (clear_valid),
      .clear_handle   (clear_handle),
      .recover_req    (recover_req),
      .recover_ack    (1'b0),
      .inject_armed   (1'b0),
      .inject_bit_a   ('0),
      .inject_bit_b   ('0),
      .inject_double  (1'b0),
      .inject_consumed(inject_consumed),
      .flushed        (flushed),
      .corrected      (corrected),
      .uncorrectable  (uncorrectable)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "cycle watchdog expired after %0d cycles", cycles);
  end

  // READER
  always @(negedge clk) begin
    if (!rst) deq_ready <= $urandom_range(99) < deq_rate;
  end

  always @(posedge clk) begin
    if (!rst && deq_valid && deq_ready) taken.push_back(deq_class);
    if (!rst && (clear_valid || recover_req)) begin
      errors++;
      $error("handle given up with the link up and no fault");
    end
  end

  // MODEL OF THE RULE
  // Classes at or above the boundary go by strict priority. Below it, each
  // round visits the classes in ascending order from class 0, and a class
  // sends up to its weight. A round in progress carries over idle time.
  int round_class;  // -1 before the first class of a round
  int round_left;

  function automatic void model_reset();
    round_class = -1;
    round_left  = 0;
  endfunction

  function automatic int model_pick(ref int counts[NumClasses]);
    int weighted_top;
    int pick;
    weighted_top = (int'(strict_boundary) < NumClasses) ? int'(strict_boundary) : NumClasses;

    for (int c = NumClasses - 1; c >= weighted_top; c--) begin
      if (counts[c] != 0) begin
        counts[c]--;
        return c;
      end
    end

    if (round_class >= 0 && round_class < weighted_top && counts[round_class] != 0
        && round_left != 0) begin
      round_left--;
      counts[round_class]--;
      return round_class;
    end

    pick = -1;
    for (int c = weighted_top - 1; c > round_class; c--) begin
      if (counts[c] != 0) pick = c;
    end
    if (pick < 0) begin
      for (int c = weighted_top - 1; c >= 0; c--) begin
        if (counts[c] != 0) pick = c;
      end
    end
    if (pick < 0) return -1;
    round_class = pick;
    round_left  = int'(wrr_weight[pick]) - 1;
    counts[pick]--;
    return pick;
  endfunction

  // STIMULUS
  // Admission is answered a cycle before the hand-over, as in the box.
  task automatic enqueue(int c, int cells);
    @(negedge clk);
    admit_valid = 1'b1;
    admit_class = class_t'(c);
    admit_cells = CellsInFrameW'(cells);
    @(negedge clk);
    admit_valid = 1'b0;
    enq_valid   = 1'b1;
    enq_handle  = next_handle;
    enq_class   = class_t'(c);
    enq_cells   = CellsInFrameW'(cells);
    next_handle = next_handle + cell_t'(1);
    @(negedge clk);
    enq_valid = 1'b0;
  endtask

  task automatic core_reset();
    @(negedge clk);
    rst = 1'b1;
    deq_ready = 1'b0;
    repeat (2) @(negedge clk);
    rst = 1'b0;
    taken.delete();
    model_reset();
  endtask

  task automatic wait_taken(int frames);
    int waited;
    waited = 0;
    while (taken.size() < frames) begin
      @(posedge clk);
      waited++;
      if (waited > 20_000) begin
        errors++;
        $error("%0d of %0d frames left the port", taken.size(), frames);
        return;
      end
    end
  endtask

  function automatic string class_list(int classes[$]);
    string text;
    text = "";
    foreach (classes[i]) text = {text, $sformatf(" %0d", classes[i])};
    return text;
  endfunction

  // Checks the frames that left against the model, given the class chosen
  // first and what was queued behind it.
  task automatic check_order(string what, int first, int counts[NumClasses], int frames);
    int expected[$];
    int seen[$];
    expected.push_back(first);
    for (int i = 1; i < frames; i++) expected.push_back(model_pick(counts));
    wait_taken(frames);
    for (int i = 0; i < frames && taken.size() != 0; i++) seen.push_back(int'(taken.pop_front()));
    if (seen != expected) begin
      errors++;
      $error("%s: boundary %0d weights %h\n  expected%s\n  seen    %s", what, strict_boundary,
             wrr_weight, class_list(expected), class_list(seen));
    end
  endtask

  // TESTS
  // The weighted classes queue behind strict traffic of the top class after
  // a core reset, three frames of class 1 before three of class 0.
  task automatic first_round();
    int expected[$];
    int seen[$];
    int backlog;
    backlog = 20;
    deq_rate = 0;
    strict_boundary = class_t'(2);
    wrr_weight = {8{8'd1}};
    wrr_weight[0] = 8'd2;
    core_reset();

    for (int i = 0; i < backlog; i++) enqueue(NumClasses - 1, BigCells);
    for (int i = 0; i < 3; i++) enqueue(1, 1);
    for (int i = 0; i < 3; i++) enqueue(0, 1);
    deq_rate = 100;

    wait_taken(backlog + 6);
    for (int i = 0; i < backlog && taken.size() != 0; i++) begin
      if (taken.pop_front() != class_t'(NumClasses - 1)) begin
        errors++;
        $error("a weighted frame left ahead of the strict backlog");
      end
    end
    foreach (taken[i]) seen.push_back(int'(taken[i]));
    expected = '{0, 0, 1, 0, 1, 1};
    $display("BNL_INFO first weighted round after reset: expected%s, seen%s", class_list(expected),
             class_list(seen));
    if (seen != expected) begin
      errors++;
      $error("first weighted round after reset: expected%s, seen%s", class_list(expected),
             class_list(seen));
    end
    taken.delete();
  endtask

  // Every strict boundary, random weights and batches, with core resets
  // before a batch and in the middle of one. Batches without a reset between
  // them check that a round in progress carries over idle time.
  task automatic reset_sweep(int batches);
    int resets;
    int carried;
    int boundary_changes;
    resets = 0;
    carried = 0;
    boundary_changes = 0;
    for (int batch = 0; batch < batches; batch++) begin
      int counts[NumClasses];
      int order[$];
      int frames;
      int cut;
      int first;
      int alone[NumClasses];
      logic fresh;

      fresh = (batch % 3 == 0);
      if (fresh) begin
        strict_boundary = class_t'((batch / 3) % (MaxBoundary + 1));
        for (int c = 0; c < 8; c++) wrr_weight[c] = 8'($urandom_range(1, 4));
        core_reset();
        resets++;
      end else begin
        carried++;
      end

      deq_rate = 0;
      @(negedge clk);
      deq_ready = 1'b0;
      frames = 0;
      for (int c = 0; c < NumClasses; c++) begin
        counts[c] = $urandom_range(0, 5);
        for (int i = 0; i < counts[c]; i++) order.push_back(c);
        frames += counts[c];
      end
      if (frames == 0) begin
        order.push_back(0);
        counts[0] = 1;
        frames = 1;
      end
      order.shuffle();

      // Strict frames ahead of the batch hold the weighted classes back, so
      // the first weighted choice sees every class of the batch.
      if (int'(strict_boundary) < NumClasses && $urandom_range(3) != 0) begin
        int strict_class;
        strict_class = $urandom_range(int'(strict_boundary), NumClasses - 1);
        for (int i = $urandom_range(1, 3); i > 0; i--) begin
          order.push_front(strict_class);
          counts[strict_class]++;
          frames++;
        end
      end
      foreach (order[i]) enqueue(order[i], $urandom_range(1, BigCells));

      // The first frame is taken into the offer before the next one is
      // linked, so it is chosen alone and under the boundary of that time.
      alone = '{default: 0};
      alone[order[0]] = 1;
      counts[order[0]]--;
      first = model_pick(alone);

      // A new boundary while the reader waits, so the classes behind the
      // offer are chosen under it.
      if ($urandom_range(3) == 0) begin
        strict_boundary = class_t'($urandom_range(MaxBoundary));
        boundary_changes++;
        repeat (3) @(negedge clk);
      end
      deq_rate = $urandom_range(20, 100);

      // Some batches end in a core reset with frames still queued.
      cut = ($urandom_range(3) == 0 && frames > 1) ? $urandom_range(1, frames - 1) : frames;
      check_order($sformatf("batch %0d", batch), first, counts, cut);
      if (cut != frames) begin
        core_reset();
        resets++;
      end else begin
        repeat (4) @(negedge clk);
        if (taken.size() != 0 || deq_valid) begin
          errors++;
          $error("batch %0d: more frames left than were queued", batch);
        end
      end
    end
    $display("BNL_INFO %0d batches, %0d core resets, %0d batches after idle, %0d new boundaries",
             batches, resets, carried, boundary_changes);
  endtask

  initial begin
    string test;
    int batches;
    if (!$value$plusargs("test=%s", test)) test = "reset_sweep";
    if (!$value$plusargs("batches=%d", batches)) batches = 300;
    model_reset();
    repeat (4) @(negedge clk);
    rst = 1'b0;

    unique case (test)
      "first_round": first_round();
      "reset_sweep": reset_sweep(batches);
      default: $fatal(1, "unknown test %s", test);
    endcase

    if (errors != 0) $fatal(1, "class order check found %0d errors", errors);
    $display("BNL_TEST_PASS");
    $finish;
  end

endmodule

bind bnl_fwd_port bnl_fwd_queue_checker u_checker (
    .clk         (clk),
    .rst         (rst),
    .head        (head),
    .tail        (tail),
    .head_ready  (head_ready),
    .nonempty    (nonempty),
    .count       (count),
    .queued_cells(queued_cells),
    .occupancy   (occupancy),
    .port_frames (port_frames),
    .offer_valid (offer_valid),
    .offer_handle(offer_handle),
    .enq_link    (enq_link),
    .enq_handle  (enq_handle),
    .pop         (pop),
    .pop_handle  (head[pick_index]),
    .recover_now (recover_now)
);

bind bnl_fwd_sched bnl_fwd_sched_checker u_checker (
    .clk           (clk),
    .rst           (rst),
    .weighted_ready(weighted_ready),
    .take          (take),
    .choice_strict (choice_strict),
    .chosen        (chosen)
);
