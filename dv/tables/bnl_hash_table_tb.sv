// Random operations on a small hashed table against a behavioural model.
module bnl_hash_table_tb;
  import bnl_pkg::*;
  import bnl_tables_pkg::*;

  localparam int KeyW = 16;
  localparam int PayloadW = 8;
  localparam int Entries = 64;
  localparam int WriteDelay = 9;
  localparam int Sets = Entries / (TableBanks * TableWays);
  localparam int SetW = $clog2(Sets);
  localparam int WayW = 1 + KeyW + PayloadW + CoarseW;
  localparam int CodeW = secded_code_w(WayW);
  localparam int Watchdog = 2_000_000;

  typedef enum int {
    ERR_NONE   = 0,
    ERR_SINGLE = 1,
    ERR_DOUBLE = 2
  } err_e;

  typedef struct {
    bit valid;
    bit [KeyW-1:0] key;
    bit [PayloadW-1:0] data;
    bit [CoarseW-1:0] stamp;
    err_e err;
    int written;  // cycle of the write-back that put the entry in place
  } model_way_t;

  localparam model_way_t EmptyWay = '{
      valid: 0,
      key: 0,
      data: 0,
      stamp: 0,
      err: ERR_NONE,
      written: -100
  };

  typedef struct {
    int issue_cycle;
    bit [CoarseW-1:0] compare_now;  // time of the key compare
    bit lookup;
    bit [KeyW-1:0] key;
    bit [TableBanks-1:0][SetW-1:0] sets;
    int bank;
    int way;
    // expected result
    bit hit;
    bit live;
    bit entry_valid;
    bit error;
    int target_bank;
    int target_way;
    bit fix;
    int fix_bank;
  } pending_t;

  logic clk;
  logic rst;
  logic clear_start;
  coarse_t now;
  coarse_t forget;
  logic op_valid;
  logic op_lookup;
  logic [KeyW-1:0] op_key;
  logic [TableBanks-1:0][SetW-1:0] op_sets;
  table_bank_t op_bank;
  table_way_t op_way;
  logic res_valid;
  logic res_hit;
  table_bank_t res_bank;
  table_way_t res_way;
  logic [SetW-1:0] res_set;
  logic res_live;
  logic res_entry_valid;
  logic res_error;
  logic [KeyW-1:0] res_key;
  logic [PayloadW-1:0] res_data;
  coarse_t res_stamp;
  logic fix_valid;
  table_bank_t fix_bank;
  logic [SetW-1:0] fix_set;
  wb_action_e wb_action;
  logic [KeyW-1:0] wb_key;
  logic [PayloadW-1:0] wb_data;
  coarse_t wb_stamp;
  coarse_t wb_stamp_in;
  logic inject_armed;
  logic [InjectBitW-1:0] inject_bit_a;
  logic [InjectBitW-1:0] inject_bit_b;
  logic inject_double;
  logic inject_consumed;
  logic corrected;
  logic uncorrectable;

  bnl_hash_table #(
      .KeyW      (KeyW),
      .PayloadW  (PayloadW),
      .Entries   (Entries),
      .WriteDelay(WriteDelay)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .clear_start    (clear_start),
      .now            (now),
      .forget         (forget),
      .op_valid       (op_valid),
      .op_lookup      (op_lookup),
      .op_key         (op_key),
      .op_sets        (op_sets),
      .op_bank        (op_bank),
      .op_way         (op_way),
      .op_since_on    (1'b0),
      .op_since       ('0),
      .res_valid      (res_valid),
      .res_hit        (res_hit),
      .res_bank       (res_bank),
      .res_way        (res_way),
      .res_set        (res_set),
      .res_live       (res_live),
      .res_entry_valid(res_entry_valid),
      .res_error      (res_error),
      .res_key        (res_key),
      .res_data       (res_data),
      .res_stamp      (res_stamp),
      .res_stale      (),
      .res_damaged    (),
      .fix_valid      (fix_valid),
      .fix_bank       (fix_bank),
      .fix_set        (fix_set),
      .wb_action      (wb_action),
      .wb_key         (wb_key),
      .wb_data        (wb_data),
      .wb_stamp       (wb_stamp_in),
      .inject_armed   (inject_armed),
      .inject_bit_a   (inject_bit_a),
      .inject_bit_b   (inject_bit_b),
      .inject_double  (inject_double),
      .inject_consumed(inject_consumed),
      .corrected      (corrected),
      .uncorrectable  (uncorrectable)
  );

  // CLOCK AND WATCHDOG
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // MODEL
  model_way_t table_model[TableBanks][Sets][TableWays];
  int errors;
  int expect_corrected;
  int expect_uncorrectable;
  int seen_corrected;
  int seen_uncorrectable;
  int evictions;
  int hits;
  int key_pool;

  function automatic bit [TableBanks-1:0][SetW-1:0] hash_key(input bit [KeyW-1:0] key);
    bit [TableBanks-1:0][SetW-1:0] sets;
    for (int b = 0; b < TableBanks; b++) begin
      sets[b] = SetW'((key * (2 * b + 3) + (key >> (b + 1))) % Sets);
    end
    return sets;
  endfunction

  // Ages are taken against the time of the operation's key compare.
  bit [CoarseW-1:0] reference_now;
  int future_stamps;  // entries stamped after the compare that reads them

  function automatic bit [CoarseW-1:0] age_of(input bit [CoarseW-1:0] stamp);
    return reference_now - stamp;
  endfunction

  function automatic bit usable(input model_way_t way);
    return way.valid && way.err != ERR_DOUBLE;
  endfunction

  function automatic bit live(input model_way_t way);
    return usable(way) && age_of(way.stamp) < forget;
  endfunction

  // Expected result of an operation read against the model.
  function automatic void predict(ref pending_t p);
    model_way_t way;
    int free_count[TableBanks];
    int best_bank;
    int oldest_way[TableBanks];
    int pair_bank[2];
    int old_bank;
    int found;
    p.hit = 0;
    p.fix = 0;
    reference_now = p.compare_now;
    for (int b = 0; b < TableBanks; b++) begin
      for (int w = 0; w < TableWays; w++) begin
        way = table_model[b][p.sets[b]][w];
        if ((p.lookup || p.bank == b) && usable(
                way
            ) && age_of(
                way.stamp
            ) >= 2 ** (CoarseW - 1)) begin
          future_stamps++;
        end
      end
    end
    if (!p.lookup) begin
      p.target_bank = p.bank;
      p.target_way  = p.way;
    end else begin
      found = 0;
      for (int e = 0; e < TableBanks * TableWays && !found; e++) begin
        way = table_model[e/TableWays][p.sets[e/TableWays]][e%TableWays];
        if (usable(way) && way.key == p.key && live(way)) begin
          p.hit = 1;
          p.target_bank = e / TableWays;
          p.target_way = e % TableWays;
          found = 1;
        end
      end
      for (int e = 0; e < TableBanks * TableWays && !found; e++) begin
        way = table_model[e/TableWays][p.sets[e/TableWays]][e%TableWays];
        if (usable(way) && way.key == p.key) begin
          p.target_bank = e / TableWays;
          p.target_way = e % TableWays;
          found = 1;
        end
      end
      if (!found) begin
        for (int b = 0; b < TableBanks; b++) begin
          free_count[b] = 0;
          for (int w = 0; w < TableWays; w++) begin
            if (!live(table_model[b][p.sets[b]][w])) free_count[b]++;
          end
        end
        best_bank = 0;
        for (int b = 1; b < TableBanks; b++)
        if (free_count[b] > free_count[best_bank]) best_bank = b;
        if (free_count[best_bank] > 0) begin
          p.target_bank = best_bank;
          for (int w = TableWays - 1; w >= 0; w--) begin
            if (!live(table_model[best_bank][p.sets[best_bank]][w])) p.target_way = w;
          end
        end else begin
          for (int b = 0; b < TableBanks; b++) begin
            int pair_way[2];
            for (int q = 0; q < 2; q++) begin
              pair_way[q] = (age_of(table_model[b][p.sets[b]][2*q+1].stamp) >
                             age_of(table_model[b][p.sets[b]][2*q].stamp)) ? 2 * q + 1 : 2 * q;
            end
            oldest_way[b] = (age_of(table_model[b][p.sets[b]][pair_way[1]].stamp) >
                             age_of(table_model[b][p.sets[b]][pair_way[0]].stamp)) ? pair_way[1] :
                pair_way[0];
          end
          for (int q = 0; q < 2; q++) begin
            pair_bank[q] = (age_of(table_model[2*q+1][p.sets[2*q+1]][oldest_way[2*q+1]].stamp) >
                            age_of(table_model[2*q][p.sets[2*q]][oldest_way[2*q]].stamp)) ?
                2 * q + 1 : 2 * q;
          end
          old_bank = (age_of(table_model[pair_bank[1]][p.sets[pair_bank[1]]][
                             oldest_way[pair_bank[1]]].stamp) >
                      age_of(table_model[pair_bank[0]][p.sets[pair_bank[0]]][
                             oldest_way[pair_bank[0]]].stamp)) ? pair_bank[1] : pair_bank[0];
          p.target_bank = old_bank;
          p.target_way = oldest_way[old_bank];
        end
      end
      for (int b = TableBanks - 1; b >= 0; b--) begin
        if (b != p.target_bank) begin
          for (int w = 0; w < TableWays; w++) begin
            if (table_model[b][p.sets[b]][w].err != ERR_NONE) begin
              p.fix = 1;
              p.fix_bank = b;
            end
          end
        end
      end
    end
    way = table_model[p.target_bank][p.sets[p.target_bank]][p.target_way];
    p.live = live(way);
    p.entry_valid = usable(way);
    p.error = way.err == ERR_DOUBLE;
  endfunction

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // STIMULUS
  pending_t in_flight[$];
  pending_t results[$];
  int num_ops;
  int same_key_rate;
  int bypassed;  // issued on a set whose older write went through the bypass
  int scrub_rate;
  int inject_rate;
  bit [KeyW-1:0] last_key;
  int tick_rate;  // percent of cycles on which time steps during operations
  bit clear_rounds;  // clear the table before every round
  int tick_bypassed;  // bypassed hits on an entry stamped before a time step
  int fresh_bypassed;  // bypassed hits on a set's first write since the clear

  // With time stepping, the write-back takes its stamp from the current time,
  // in the cycle before the write, as the decision pipeline does.
  assign wb_stamp_in = (tick_rate > 0) ? now : wb_stamp;

  // TIME OF EVERY CYCLE
  localparam int History = 64;

  coarse_t now_at[History];

  always @(posedge clk) now_at[cycle%History] = now;

  // An older write that lands in the cycle after the read goes through the
  // engine's bypass, so only the slots before that one conflict.
  function automatic bit conflicts(input pending_t p, input int window);
    foreach (in_flight[i]) begin
      if (cycle - in_flight[i].issue_cycle <= window) begin
        for (int b = 0; b < TableBanks; b++) begin
          bit mine;
          bit theirs;
          mine   = p.lookup || p.bank == b;
          theirs = in_flight[i].lookup || in_flight[i].bank == b;
          if (mine && theirs && p.sets[b] == in_flight[i].sets[b]) return 1;
        end
      end
    end
    return 0;
  endfunction

  task automatic drain();
    repeat (2 * WriteDelay + 4) @(posedge clk);
  endtask

  // Operation issue on even cycles, one every two.
  task automatic run_ops(input int count);
    pending_t p;
    int issued;
    issued = 0;
    while (issued < count) begin
      @(posedge clk);
      if (tick_rate > 0 && $urandom_range(0, 99) < tick_rate) now <= now + CoarseW'(1);
      while (in_flight.size() > 0 && cycle - in_flight[0].issue_cycle > WriteDelay + 1) begin
        void'(in_flight.pop_front());
      end
      if (cycle % 2 == 0) begin
        p = '{default: 0};
        p.lookup = ($urandom_range(0, 99) >= scrub_rate);
        if ($urandom_range(0, 99) < same_key_rate) p.key = last_key;
        else p.key = KeyW'($urandom_range(0, key_pool - 1));
        p.sets = hash_key(p.key);
        p.bank = $urandom_range(0, TableBanks - 1);
        p.way  = $urandom_range(0, TableWays - 1);
        if (!p.lookup) begin
          for (int b = 0; b < TableBanks; b++) p.sets[b] = SetW'($urandom_range(0, Sets - 1));
        end
        if (!conflicts(p, WriteDelay - 2 * ForwardSlots - 1)) begin
          if (conflicts(p, WriteDelay - 1)) bypassed++;
          p.issue_cycle = cycle + 1;
          in_flight.push_back(p);
          results.push_back(p);
          last_key = p.key;
          op_valid  <= 1'b1;
          op_lookup <= p.lookup;
          op_key    <= p.key;
          op_sets   <= p.sets;
          op_bank   <= table_bank_t'(p.bank);
          op_way    <= table_way_t'(p.way);
          issued++;
          @(posedge clk);
          op_valid <= 1'b0;
        end
      end
    end
    drain();
  endtask

  // RESULTS AND WRITE-BACKS
  int last_target_bank;
  int last_target_set;
  int last_target_way;
  int inject_bank;
  int inject_set;
  int inject_way;
  bit inject_was_double;
  bit stamp_pending;
  int stamp_bank;
  int stamp_set;
  int stamp_way;
  bit set_clean[TableBanks][Sets];  // no write-back since the clear
  int first_write[TableBanks][Sets];

  always @(posedge clk) begin
    wb_action <= WB_KEEP;
    inject_armed <= 1'b0;
    // the engine takes the stamp of a write in this cycle
    if (stamp_pending) table_model[stamp_bank][stamp_set][stamp_way].stamp = now;
    stamp_pending = 1'b0;
    if (res_valid) begin
      pending_t p;
      model_way_t way;
      bit [TableBanks-1:0][SetW-1:0] sets;
      int b;
      int set;
      bit write;
      bit any_single;
      bit any_double;
      wb_action_e action;
      int pick;
      // Predicted from the model with every older write-back applied, which
      // is what the operation must see, whether it waited or was bypassed.
      p = results.pop_front();
      p.compare_now = now_at[(p.issue_cycle+3)%History];
      predict(p);
      b   = p.target_bank;
      set = p.sets[b];
      way = table_model[b][set][p.target_way];
      if (p.hit && p.issue_cycle <= way.written + 1) begin
        if (tick_rate > 0 && way.stamp != p.compare_now) tick_bypassed++;
        if (p.issue_cycle <= first_write[b][set] + 1) fresh_bypassed++;
      end
      check(res_hit == p.hit, $sformatf("hit %0d, expected %0d", res_hit, p.hit));
      check(res_bank == table_bank_t'(p.target_bank) && res_way == table_way_t'(p.target_way),
            $sformatf(
            "target %0d.%0d, expected %0d.%0d", res_bank, res_way, p.target_bank, p.target_way));
      check(res_set == SetW'(set), "target set");
      check(res_live == p.live, "target liveness");
      check(res_entry_valid == p.entry_valid, "target valid");
      check(res_error == p.error, "target uncorrectable");
      check(fix_valid == p.fix, $sformatf("repair request %0d, expected %0d", fix_valid, p.fix));
      if (p.fix && fix_valid) check(fix_bank == table_bank_t'(p.fix_bank), "repair bank");
      way = table_model[b][set][p.target_way];
      if (p.entry_valid) begin
        check(res_key == way.key && res_data == way.data && res_stamp == way.stamp,
              "target contents");
      end
      if (p.hit) hits++;

      // choose the write-back
      pick = $urandom_range(0, 99);
      if (p.lookup) begin
        if (p.hit) action = (pick < 50) ? WB_WRITE : ((pick < 70) ? WB_REMOVE : WB_KEEP);
        else action = (pick < 80) ? WB_WRITE : WB_KEEP;
      end else begin
        action = (pick < 40) ? WB_SCRUB : ((pick < 60) ? WB_REMOVE : ((pick < 75) ? WB_WRITE : WB_KEEP));
      end
      // an indexed write only refreshes the entry it finds, so keys stay unique
      if (!p.lookup && action == WB_WRITE && !p.entry_valid) action = WB_KEEP;
      if (action == WB_WRITE && p.lookup && !p.hit && p.live) evictions++;

      // apply it to the model
      any_single = 0;
      any_double = 0;
      write = (action == WB_WRITE || action == WB_REMOVE);
      for (int w = 0; w < TableWays; w++) begin
        if (table_model[b][set][w].err == ERR_SINGLE) any_single = 1;
        if (table_model[b][set][w].err == ERR_DOUBLE) any_double = 1;
        if (action == WB_SCRUB && usable(
                table_model[b][set][w]
            ) && !live(
                table_model[b][set][w]
            )) begin
          write = 1;
        end
      end
      write = write || any_single || any_double;
      for (int w = 0; w < TableWays; w++) begin
        if (table_model[b][set][w].err == ERR_DOUBLE) table_model[b][set][w] = EmptyWay;
        table_model[b][set][w].err = ERR_NONE;
        if (action == WB_SCRUB && table_model[b][set][w].valid && !live(
                table_model[b][set][w]
            )) begin
          table_model[b][set][w] = EmptyWay;
        end
      end
      if (action == WB_WRITE) begin
        table_model[b][set][p.target_way] = '{
            valid: 1,
            key: p.lookup ? p.key : way.key,
            data: PayloadW'($urandom),
            stamp: now - CoarseW'($urandom_range(0, 3)),
            err: ERR_NONE,
            written: cycle
        };
        if (tick_rate > 0) begin
          stamp_pending = 1'b1;
          stamp_bank = b;
          stamp_set = set;
          stamp_way = p.target_way;
        end
      end
      if (action == WB_REMOVE) table_model[b][set][p.target_way] = EmptyWay;
      if (write && set_clean[b][set]) begin
        set_clean[b][set]   = 0;
        first_write[b][set] = cycle;
      end
      if (write) begin
        if (any_single) expect_corrected++;
        if (any_double) expect_uncorrectable++;
      end

      // error injection into the target way
      if (write && $urandom_range(0, 99) < inject_rate) begin
        int bit_a;
        int bit_b;
        bit_a = $urandom_range(0, CodeW - 1);
        bit_b = (bit_a + 1 + $urandom_range(0, CodeW - 2)) % CodeW;
        inject_armed  <= 1'b1;
        inject_bit_a  <= InjectBitW'(bit_a);
        inject_bit_b  <= InjectBitW'(bit_b);
        inject_double <= $urandom_range(0, 2) == 0;
        // the model's error state is set when the flip is reported
      end
      wb_action <= action;
      wb_key    <= table_model[b][set][p.target_way].key;
      wb_data   <= table_model[b][set][p.target_way].data;
      wb_stamp  <= table_model[b][set][p.target_way].stamp;
      last_target_bank <= b;
      last_target_set  <= set;
      last_target_way  <= p.target_way;
    end
    if (inject_consumed) begin
      table_model[inject_bank][inject_set][inject_way].err = inject_was_double ? ERR_DOUBLE : ERR_SINGLE;
    end
    if (corrected) seen_corrected++;
    if (uncorrectable) seen_uncorrectable++;
  end

  // The injection lands one cycle after the write-back it was armed with.
  always @(posedge clk) begin
    inject_bank <= last_target_bank;
    inject_set <= last_target_set;
    inject_way <= last_target_way;
    inject_was_double <= inject_double;
  end

  // MAIN
  initial begin
    int rounds;
    int min_bypassed;
    int min_tick_bypassed;
    int min_fresh_bypassed;
    errors = 0;
    bypassed = 0;
    cycle = 0;
    expect_corrected = 0;
    expect_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    evictions = 0;
    hits = 0;
    future_stamps = 0;
    tick_bypassed = 0;
    fresh_bypassed = 0;
    stamp_pending = 1'b0;
    rst = 1'b1;
    clear_start = 1'b0;
    op_valid = 1'b0;
    op_lookup = 1'b0;
    op_key = '0;
    op_sets = '0;
    op_bank = '0;
    op_way = '0;
    wb_action = WB_KEEP;
    wb_key = '0;
    wb_data = '0;
    wb_stamp = '0;
    inject_armed = 1'b0;
    inject_bit_a = '0;
    inject_bit_b = '0;
    inject_double = 1'b0;
    now = 16'd1000;
    forget = 16'd50;
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 4000;
    if (!$value$plusargs("same_key=%d", same_key_rate)) same_key_rate = 20;
    if (!$value$plusargs("scrub=%d", scrub_rate)) scrub_rate = 15;
    if (!$value$plusargs("inject=%d", inject_rate)) inject_rate = 0;
    if (!$value$plusargs("keys=%d", key_pool)) key_pool = 48;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    if (!$value$plusargs("tick=%d", tick_rate)) tick_rate = 0;
    clear_rounds = $test$plusargs("clear_rounds");
    for (int b = 0; b < TableBanks; b++)
    for (int s = 0; s < Sets; s++)
    for (int w = 0; w < TableWays; w++) table_model[b][s][w] = EmptyWay;
    foreach (set_clean[b, s]) set_clean[b][s] = 1;
    foreach (first_write[b, s]) first_write[b][s] = -100;

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    clear_start <= 1'b1;
    @(posedge clk);
    clear_start <= 1'b0;
    @(posedge clk);

    // rounds of operations, time moves between them so that entries age
    for (int r = 0; r < rounds; r++) begin
      if (clear_rounds && r > 0) begin
        clear_start <= 1'b1;
        @(posedge clk);
        clear_start <= 1'b0;
        @(posedge clk);
        foreach (table_model[b, s, w]) table_model[b][s][w] = EmptyWay;
        foreach (set_clean[b, s]) set_clean[b][s] = 1;
        foreach (first_write[b, s]) first_write[b][s] = -100;
      end
      run_ops(num_ops / rounds);
      now <= now + CoarseW'($urandom_range(0, 30));
      if (r == rounds / 2) forget <= CoarseW'($urandom_range(5, 60));
      drain();
    end

    check(seen_corrected == expect_corrected, $sformatf(
          "corrected %0d, expected %0d", seen_corrected, expect_corrected));
    check(seen_uncorrectable == expect_uncorrectable, $sformatf(
          "uncorrectable %0d, expected %0d", seen_uncorrectable, expect_uncorrectable));
    check(results.size() == 0, "results left over");
    check(future_stamps == 0, $sformatf(
          "%0d entries stamped after the compare that read them", future_stamps));
    if ($value$plusargs("min_tick_bypassed=%d", min_tick_bypassed)) begin
      check(tick_bypassed >= min_tick_bypassed, $sformatf(
            "%0d bypassed hits across a time step, expected at least %0d",
            tick_bypassed,
            min_tick_bypassed
            ));
    end
    if ($value$plusargs("min_fresh_bypassed=%d", min_fresh_bypassed)) begin
      check(fresh_bypassed >= min_fresh_bypassed, $sformatf(
            "%0d bypassed hits on a set's first write, expected at least %0d",
            fresh_bypassed,
            min_fresh_bypassed
            ));
    end
    check(hits > 0, "no lookup ever hit");
    if ($value$plusargs("min_bypassed=%d", min_bypassed)) begin
      check(bypassed >= min_bypassed, $sformatf(
            "%0d operations through the bypass, expected at least %0d", bypassed, min_bypassed));
    end
    $display("operations %0d hits %0d evictions %0d corrected %0d uncorrectable %0d bypassed %0d",
             num_ops, hits, evictions, seen_corrected, seen_uncorrectable, bypassed);
    $display("bypassed hits across a time step %0d, on a set's first write %0d", tick_bypassed,
             fresh_bypassed);
    if (errors == 0) $display("BNL_TEST_PASS");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
