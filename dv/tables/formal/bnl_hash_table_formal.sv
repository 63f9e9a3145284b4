// Formal harness: no key is held twice among its candidate sets, with the set interlock included.
module bnl_hash_table_formal
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
#(
    parameter int KeyW = 3,
    parameter int PayloadW = 1,
    parameter int Entries = 32,
    parameter bit NodeTiming = 1'b0,  // else the drop table's
    parameter bit ProxyTiming = 1'b0,
    parameter int TickW = 2,
    localparam int WriteDelay = NodeTiming ? NodeWrite - NodeRead
                              : ProxyTiming ? ProxyWrite - LateRead : DropWrite - LateRead,
    localparam int Window = NodeTiming ? NodeWindow : ProxyTiming ? ProxyWindow : DropWindow,
    localparam int Sets = Entries / (TableBanks * TableWays),
    localparam int SetW = (Sets > 1) ? $clog2(Sets) : 1
) (
    input logic clk,
    input logic rst,

    // WAITING TOKEN AND THE OTHER TABLES' INTERLOCKS
    input logic                   cand_use,
    input logic                   cand_lookup,
    input logic        [KeyW-1:0] cand_key,
    input logic        [SetW-1:0] cand_set,
    input table_bank_t            cand_bank,
    input table_way_t             cand_way,
    input logic                   others_clear,
    input logic                   scrub_enable,
    input logic                   clear_table,   // this table clears after a reset

    // AGING, IN A FEW TICKS
    input logic [TickW-1:0] now_ticks,
    input logic [TickW-1:0] forget_ticks,

    // WRITE-BACK CHOICES OF THE TABLE USER
    input wb_action_e                wb_action,
    input logic       [    KeyW-1:0] index_key,   // key of an indexed write
    input logic       [PayloadW-1:0] wb_data,
    input logic       [   TickW-1:0] stamp_ticks
);

  localparam int WayW = 1 + KeyW + PayloadW + CoarseW;
  localparam int CodeW = secded_code_w(WayW);
  localparam int SetLineW = TableWays * CodeW;
  localparam int NumEntries = TableBanks * TableWays;
  localparam int Stages = ResultDelay - 1;
  localparam int HoldStages = WriteDelay - 1 - ResultDelay;
  localparam int WbAge = WriteDelay - 1;  // age of an operation at its write-back
  localparam int Ages = WriteDelay + 2;  // ages 0 (reading now) to WriteDelay + 1

  typedef logic [TableBanks-1:0][SetW-1:0] sets_t;
  typedef logic [WayW-1:0] way_bits_t;

  // CANDIDATE SETS
  function automatic sets_t hash_key(input logic [KeyW-1:0] key);
    sets_t sets;
    for (int b = 0; b < TableBanks; b++) sets[b] = SetW'(key[b%KeyW] ^ key[(b+1)%KeyW]);
    return sets;
  endfunction

  // START
  // The proof starts in reset from any table of error-free code words that
  // holds each key once, with stamps of a few ticks and no RAM write pending.
  // A table may skip the clear after a reset, as the proxy table does, so the
  // table need not start empty.
  logic first_cycle;
  logic checking;
  logic duplicate;
  logic all_clean;

  initial first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  assign checking = !first_cycle;

  always_comb begin
    if (first_cycle) assume (rst && !duplicate && all_clean && dut.write_enable == '0);
  end

`ifdef TABLE_COVER_SCENARIO
  // The cover task takes lookups of one key through an empty table, with live
  // entries only, which keeps the witness search short. A witness here is
  // also one of the full harness.
  always_comb begin
    assume (!scrub_enable && others_clear && now_ticks == '0 && stamp_ticks == '0);
    assume (forget_ticks == '1 && wb_data == '0 && index_key == '0);
    if (first_cycle) begin
      assume (dut.set_written == '0);
    end else begin
      assume (!rst);
    end
    if (cand_use) assume (cand_lookup && cand_key == '0);
  end
`endif

  // Times stay within a few ticks, which still expire entries and wrap.
  coarse_t now;
  coarse_t forget;
  coarse_t wb_stamp;

  assign now = coarse_t'(now_ticks);
  assign forget = coarse_t'(forget_ticks);
  assign wb_stamp = coarse_t'(stamp_ticks);

  // SLOT ISSUE
  // Slots wait while the tables clear, in the cycle after every reset.
  logic phase;
  logic hold;
  logic clear_start;
  logic slot;
  sets_t cand_sets;
  logic cand_clear;
  logic token_go;
  logic scrub_go;
  table_bank_t scrub_bank;
  logic [SetW-1:0] scrub_set;
  logic fix_valid;
  table_bank_t fix_bank;
  logic [SetW-1:0] fix_set;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  always_ff @(posedge clk) hold <= rst;

  assign clear_start = hold && clear_table;
  assign slot = phase && !hold;
  assign cand_sets = cand_lookup ? hash_key(cand_key) : {TableBanks{cand_set}};
  assign token_go = slot && cand_use && cand_clear && others_clear;

  bnl_table_interlock #(
      .SetW  (SetW),
      .Window(Window)
  ) u_interlock (
      .clk         (clk),
      .rst         (rst),
      .slot        (slot),
      .scrub_enable(scrub_enable),
      .cand_use    (cand_use),
      .cand_lookup (cand_lookup),
      .cand_sets   (cand_sets),
      .cand_bank   (cand_bank),
      .cand_clear  (cand_clear),
      .token_go    (token_go),
      .fix_valid   (fix_valid),
      .fix_bank    (fix_bank),
      .fix_set     (fix_set),
      .scrub_go    (scrub_go),
      .scrub_bank  (scrub_bank),
      .scrub_set   (scrub_set)
  );

  // ISSUED OPERATION, READ ON THE ISSUE CYCLE
  logic op_valid;
  logic op_lookup;
  logic [KeyW-1:0] op_key;
  sets_t op_sets;
  table_bank_t op_bank;
  table_way_t op_way;

  always_ff @(posedge clk) begin
    if (rst) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= token_go || scrub_go;
    end
  end

  always_ff @(posedge clk) begin
    if (slot) begin
      if (token_go) begin
        op_lookup <= cand_lookup;
        op_key    <= cand_key;
        op_sets   <= cand_sets;
        op_bank   <= cand_bank;
        op_way    <= cand_way;
      end else begin
        op_lookup <= 1'b0;
        op_key    <= '0;
        op_sets   <= {TableBanks{scrub_set}};
        op_bank   <= scrub_bank;
        op_way    <= '0;
      end
    end
  end

  // OPERATIONS BY AGE
  // Age 0 is read in this cycle, age WriteDelay writes in this cycle.
  logic [Ages-1:0] age_valid;
  logic [Ages-1:0] age_lookup;
  logic [Ages-1:0][KeyW-1:0] age_key;
  sets_t [Ages-1:0] age_sets;
  table_bank_t [Ages-1:0] age_bank;
  table_way_t [Ages-1:0] age_way;
  logic [Ages-1:0][TableBanks-1:0] age_banks;
  logic [Ages-1:1] older_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      older_valid <= '0;
    end else begin
      older_valid <= age_valid[Ages-2:0];
    end
    age_lookup[Ages-1:1] <= age_lookup[Ages-2:0];
    age_key[Ages-1:1]    <= age_key[Ages-2:0];
    age_sets[Ages-1:1]   <= age_sets[Ages-2:0];
    age_bank[Ages-1:1]   <= age_bank[Ages-2:0];
    age_way[Ages-1:1]    <= age_way[Ages-2:0];
  end

  always_comb begin
    age_valid[0]  = op_valid;
    age_lookup[0] = op_lookup;
    age_key[0]    = op_key;
    age_sets[0]   = op_sets;
    age_bank[0]   = op_bank;
    age_way[0]    = op_way;
    age_valid[Ages-1:1] = older_valid;
    for (int a = 0; a < Ages; a++) begin
      age_banks[a] = age_lookup[a] ? '1 : TableBanks'(1) << age_bank[a];
    end
  end

  function automatic logic shares_set(input int a, input int b);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < TableBanks; k++) begin
      if (age_banks[a][k] && age_banks[b][k] && age_sets[a][k] == age_sets[b][k]) hit = 1'b1;
    end
    return hit;
  endfunction

  // WRITE-BACK RULES OF THE TABLE USER
  // A lookup writes only its own key. An indexed write (software or scrub) may
  // write any key that the table does not already hold in another of that
  // key's candidate places, because software that writes such a key makes the
  // duplicate itself.
  logic wb_lookup;
  logic [KeyW-1:0] wb_key;
  logic index_key_elsewhere;

  assign wb_lookup = age_lookup[WbAge];
  assign wb_key = wb_lookup ? age_key[WbAge] : index_key;

  always_comb begin
    if (!wb_lookup && wb_action == WB_WRITE) assume (!index_key_elsewhere);
  end

  bnl_hash_table #(
      .KeyW         (KeyW),
      .PayloadW     (PayloadW),
      .Entries      (Entries),
      .WriteDelay   (WriteDelay),
      .StaleKeyW    ((NodeTiming || ProxyTiming) ? 0 : KeyW),
      .ReportDamaged(NodeTiming)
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
      .res_valid      (),
      .res_hit        (),
      .res_bank       (),
      .res_way        (),
      .res_set        (),
      .res_live       (),
      .res_entry_valid(),
      .res_error      (),
      .res_key        (),
      .res_data       (),
      .res_stamp      (),
      .res_stale      (),
      .res_damaged    (),
      .fix_valid      (fix_valid),
      .fix_bank       (fix_bank),
      .fix_set        (fix_set),
      .wb_action      (wb_action),
      .wb_key         (wb_key),
      .wb_data        (wb_data),
      .wb_stamp       (wb_stamp),
      .inject_armed   (1'b0),
      .inject_bit_a   ('0),
      .inject_bit_b   ('0),
      .inject_double  (1'b0),
      .inject_consumed(),
      .corrected      (),
      .uncorrectable  ()
  );

  // TABLE CONTENTS
  // Code words keep the data bits in their low part, valid bit first. A set
  // not written since the clear reads as empty ways.
  logic [TableBanks-1:0][Sets-1:0][SetLineW-1:0] ram_line;
  way_bits_t [TableBanks-1:0][Sets-1:0][TableWays-1:0] ram_way;
  logic [TableBanks-1:0][Sets-1:0][TableWays-1:0] clean_way;
  logic [TableBanks-1:0][Sets-1:0][TableWays-1:0] short_stamp;

  for (genvar b = 0; b < TableBanks; b++) begin : g_view
    for (genvar s = 0; s < Sets; s++) begin : g_set
      assign ram_line[b][s] = dut.g_bank[b].u_ram.memory[s];

      for (genvar w = 0; w < TableWays; w++) begin : g_way
        logic [CodeW-1:0] stored;
        logic [CodeW-1:0] expected;

        assign stored = ram_line[b][s][w*CodeW+:CodeW];
        assign ram_way[b][s][w] = dut.set_written[b][s] ? stored[WayW-1:0] : '0;

        bnl_secded_enc #(
            .DataW(WayW)
        ) u_enc (
            .data(stored[WayW-1:0]),
            .code(expected)
        );

        assign clean_way[b][s][w]   = stored == expected;
        assign short_stamp[b][s][w] = stored[WayW-1-:CoarseW] < (CoarseW'(1) << TickW);
      end
    end
  end

  assign all_clean = clean_way == '1 && short_stamp == '1;

  // A key held in more than one place among its candidate sets.
  function automatic logic has_duplicate(
      input way_bits_t [TableBanks-1:0][Sets-1:0][TableWays-1:0] ways);
    logic found;
    found = 1'b0;
    for (int k = 0; k < (1 << KeyW); k++) begin
      sets_t sets;
      int held;
      sets = hash_key(KeyW'(k));
      held = 0;
      for (int b = 0; b < TableBanks; b++) begin
        for (int w = 0; w < TableWays; w++) begin
          if (ways[b][sets[b]][w][0] && ways[b][sets[b]][w][1+:KeyW] == KeyW'(k)) held++;
        end
      end
      if (held > 1) found = 1'b1;
    end
    return found;
  endfunction

  // A key held in one of its candidate places other than the given one.
  function automatic logic held_elsewhere(input logic [KeyW-1:0] key, input table_bank_t bank,
                                          input logic [SetW-1:0] set, input table_way_t way);
    sets_t sets;
    logic  found;
    sets  = hash_key(key);
    found = 1'b0;
    for (int b = 0; b < TableBanks; b++) begin
      for (int w = 0; w < TableWays; w++) begin
        if (ram_way[b][sets[b]][w][0] && ram_way[b][sets[b]][w][1+:KeyW] == key
            && !(table_bank_t'(b) == bank && sets[b] == set && table_way_t'(w) == way)) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  assign duplicate = has_duplicate(ram_way);
  assign index_key_elsewhere = held_elsewhere(
      index_key, dut.wb_context.bank, dut.wb_context.set, dut.wb_context.way
  );

  // TABLE AFTER THE PENDING WRITE
  table_bank_t write_bank;
  logic [SetLineW-1:0] pending_line;
  way_bits_t [TableBanks-1:0][Sets-1:0][TableWays-1:0] next_way;
  logic [TableWays-1:0] pending_clean;

  always_comb begin
    write_bank = '0;
    for (int b = 0; b < TableBanks; b++) begin
      if (dut.write_enable[b]) write_bank = table_bank_t'(b);
    end
    pending_line = dut.write_line[write_bank];
    next_way = ram_way;
    for (int w = 0; w < TableWays; w++) begin
      if (dut.write_enable != '0) begin
        next_way[write_bank][dut.write_set][w] = pending_line[w*CodeW+:WayW];
      end
    end
  end

  for (genvar w = 0; w < TableWays; w++) begin : g_pending
    logic [CodeW-1:0] expected;

    bnl_secded_enc #(
        .DataW(WayW)
    ) u_enc (
        .data(pending_line[w*CodeW+:WayW]),
        .code(expected)
    );

    assign pending_clean[w] = pending_line[w*CodeW+:CodeW] == expected
        && pending_line[w*CodeW+WayW-1-:CoarseW] < (CoarseW'(1) << TickW);
  end

  // READS AGAINST PENDING WRITES
  // The checker's form: a write lands on no set that a younger read has taken,
  // except the reads one and three cycles before it, which take the written
  // line through the bypass.
  logic passed_write;

  always_comb begin
    passed_write = 1'b0;
    for (int a = 2 * ForwardSlots; a < WriteDelay; a++) begin
      for (int b = 0; b < TableBanks; b++) begin
        if (dut.write_enable[b] && age_valid[a] && age_banks[a][b]
            && age_sets[a][b] == dut.write_set) begin
          passed_write = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (checking) begin
      a_unique_key : assert (!duplicate);
      a_unique_match :
      assert (!(dut.stage_valid[3] && dut.stage_op[3].lookup && $countones(dut.match_q) > 1));
      a_interlock : assert (!passed_write);
      a_read_not_on_write : assert (!(op_valid && dut.write_enable != '0));
    end
  end

  // HELPER INVARIANTS
  // Each operation in flight is tied to its age: the engine's stage, the
  // interlock's window entry, and the table contents it read. From the
  // registered line on, a stage holds them as the RAM holds them now, because
  // the writes that land after the read are those of the bypass.
  way_bits_t [ResultDelay-1:0][NumEntries-1:0] read_way;  // as the RAM holds it now
  logic [ResultDelay-1:0][NumEntries-1:0] read_entry;  // bank read by the operation
  logic [ResultDelay-1:0][NumEntries-1:0] key_found;

  always_comb begin
    for (int a = 0; a < ResultDelay; a++) begin
      for (int e = 0; e < NumEntries; e++) begin
        read_way[a][e]   = ram_way[e/TableWays][age_sets[a][e/TableWays]][e%TableWays];
        read_entry[a][e] = age_banks[a][e/TableWays];
        key_found[a][e]  = read_way[a][e][0] && read_way[a][e][1+:KeyW] == age_key[a];
      end
    end
  end

  always_comb begin
    if (checking) begin
      // clean table, one write at a time
      a_clean : assert (all_clean);
      a_write_one_bank : assert ($countones(dut.write_enable) <= 1);
      a_pending_clean : assert (dut.write_enable == '0 || pending_clean == '1);
      a_pending_lines :
      assert (dut.write_enable == '0 || dut.write_line == {TableBanks{pending_line}});
      a_pending_unique : assert (dut.write_enable == '0 || !has_duplicate(next_way));

      // slot phase and clear
      a_idle_while_clearing : assert (!hold || (age_valid == '0 && dut.write_enable == '0));
      a_read_phase : assert (!op_valid || !phase);
      a_write_phase : assert (dut.write_enable == '0 || phase);
      for (int a = 1; a < Ages; a++) begin
        assert (!age_valid[a] || phase == a[0]);
      end
      for (int a = 0; a < Ages; a++) begin
        assert (!age_valid[a] || !age_lookup[a] || age_sets[a] == hash_key(age_key[a]));
      end

      // interlock window
      for (int r = 0; r < Window; r++) begin
        assert (u_interlock.recent[r].valid == age_valid[2*r+phase]);
        assert (!age_valid[2*r+phase] || u_interlock.recent[r].banks == age_banks[2*r+phase]);
        assert (!age_valid[2*r+phase] || u_interlock.recent[r].sets == age_sets[2*r+phase]);
      end
      for (int a = 0; a < WriteDelay; a++) begin
        for (int b = a + 1; b <= WriteDelay; b++) begin
          if (b - a <= 2 * Window) begin
            assert (!(age_valid[a] && age_valid[b] && shares_set(a, b)));
          end
        end
      end

      // stage valids and operations
      for (int s = 0; s < Stages; s++) begin
        assert (dut.stage_valid[s] == age_valid[s+1]);
        assert (!age_valid[s+1] || (dut.stage_op[s].lookup == age_lookup[s+1]
                                    && dut.stage_op[s].key == age_key[s+1]
                                    && dut.stage_op[s].sets == age_sets[s+1]
                                    && dut.stage_op[s].bank == age_bank[s+1]
                                    && dut.stage_op[s].way == age_way[s+1]));
      end
      a_result_valid : assert (dut.res_valid == age_valid[ResultDelay]);
      for (int h = 0; h < HoldStages; h++) begin
        assert (dut.g_hold.hold_valid[h] == age_valid[ResultDelay+1+h]);
      end
      a_write_valid : assert (dut.write_enable == '0 || age_valid[WriteDelay]);
      for (int b = 0; b < TableBanks; b++) begin
        assert (!dut.write_enable[b] || (age_banks[WriteDelay][b]
                                         && dut.write_set == age_sets[WriteDelay][b]));
      end

      // RAM output and registered line
      for (int b = 0; b < TableBanks; b++) begin
        if (age_banks[1][b]) begin
          assert (!age_valid[1] || (dut.read_line[b] == ram_line[b][age_sets[1][b]]
                                    && dut.read_written[b] == dut.set_written[b][age_sets[1][b]]));
        end
        if (age_banks[2][b]) begin
          assert (!age_valid[2] || dut.line_q[b] == (dut.set_written[b][age_sets[2][b]] ?
                                                     ram_line[b][age_sets[2][b]] : '0));
        end
      end

      // decoded ways through the compare stages
      a_decode_clean :
      assert (!age_valid[3] || (dut.read_single_q == '0 && dut.read_double_q == '0));
      a_compare_clean : assert (!age_valid[4] || (dut.single_s4 == '0 && dut.double_s4 == '0));
      a_select_clean : assert (!age_valid[5] || (dut.single_s5 == '0 && dut.double_s5 == '0));
      a_target_clean : assert (!age_valid[6] || (dut.single_s6 == '0 && dut.double_s6 == '0));

      // late bypass, loaded with the write
      for (int b = 0; b < TableBanks; b++) begin
        assert (dut.late_forward[b] == (dut.write_enable[b]
                                        && dut.write_set == dut.stage_op[2].sets[b]
                                        && (dut.stage_op[2].lookup
                                            || dut.stage_op[2].bank == table_bank_t'(b))));
      end
      for (int w = 0; w < TableWays; w++) begin
        assert (dut.write_enable == '0 || (dut.late_ways[w] == pending_line[w*CodeW+:WayW]
                                           && !dut.late_single[w] && !dut.late_double[w]));
      end

      // read view, and the compare view after the pending write
      for (int e = 0; e < NumEntries; e++) begin
        if (read_entry[3][e]) begin
          assert (!age_valid[3] || dut.read_way_q[e] == read_way[3][e]);
          assert (!age_valid[3]
                  || dut.way_q[e] == next_way[e/TableWays][age_sets[3][e/TableWays]][e%TableWays]);
        end
        if (read_entry[4][e]) begin
          assert (!age_valid[4] || (dut.way_s4[e] == read_way[4][e]
                                    && dut.usable_q[e] == read_way[4][e][0]
                                    && dut.match_q[e] == key_found[4][e]));
        end
        if (read_entry[5][e]) begin
          assert (!age_valid[5] || (dut.way_s5[e] == read_way[5][e]
                                    && (dut.hit_q[e] || dut.stale_match_q[e]) == key_found[5][e]));
        end
        if (age_lookup[6] && key_found[6][e]) begin
          assert (!age_valid[6] || {dut.target_bank_q, dut.target_way_q} == 4'(e));
        end
      end
      for (int w = 0; w < TableWays; w++) begin
        assert (!age_valid[6]
                || dut.way_s6[w] == read_way[6][{dut.target_bank_q, table_way_t'(w)}]);
      end
      a_target_index :
      assert (!age_valid[6] || age_lookup[6]
              || (dut.target_bank_q == age_bank[6] && dut.target_way_q == age_way[6]));
    end
  end

  // Context of the target bank from the result to the write-back.
  logic [HoldStages:0] context_valid;
  logic [HoldStages:0][SetW-1:0] context_set;
  table_bank_t [HoldStages:0] context_bank;
  table_way_t [HoldStages:0] context_way;
  way_bits_t [HoldStages:0][TableWays-1:0] context_ways;
  logic [HoldStages:0] context_errors;

  always_comb begin
    context_valid[0] = dut.res_valid;
    context_set[0] = dut.context_q.set;
    context_bank[0] = dut.context_q.bank;
    context_way[0] = dut.context_q.way;
    context_errors[0] = dut.context_q.single_error != '0 || dut.context_q.double_error != '0;
    for (int w = 0; w < TableWays; w++) context_ways[0][w] = dut.context_q.ways[w];
    for (int h = 1; h <= HoldStages; h++) begin
      context_valid[h] = dut.g_hold.hold_valid[h-1];
      context_set[h] = dut.g_hold.hold[h-1].set;
      context_bank[h] = dut.g_hold.hold[h-1].bank;
      context_way[h] = dut.g_hold.hold[h-1].way;
      context_errors[h] = dut.g_hold.hold[h-1].single_error != '0
          || dut.g_hold.hold[h-1].double_error != '0;
      for (int w = 0; w < TableWays; w++) context_ways[h][w] = dut.g_hold.hold[h-1].ways[w];
    end
  end

  always_comb begin
    if (checking) begin
      for (int h = 0; h <= HoldStages; h++) begin
        int age;
        age = ResultDelay + h;
        assert (context_valid[h] == age_valid[age]);
        if (context_valid[h]) begin
          assert (age_banks[age][context_bank[h]] && !context_errors[h]
                  && context_set[h] == age_sets[age][context_bank[h]]);
          assert (age_lookup[age]
                  || (context_bank[h] == age_bank[age] && context_way[h] == age_way[age]));
          assert (!age_lookup[age] || !held_elsewhere(
              age_key[age], context_bank[h], context_set[h], context_way[h]
          ));
          for (int w = 0; w < TableWays; w++) begin
            assert (context_ways[h][w] == ram_way[context_bank[h]][context_set[h]][w]);
          end
        end
      end
    end
  end

  // REACHABILITY
  // A key written back twice by lookups, a key removed and written again, a
  // key inserted, removed and inserted again, and two operations on one set in
  // the closest slots that the interlock allows.
  logic wb_event;
  logic target_holds_key;
  logic [KeyW-1:0] first_key;
  logic first_written;
  logic inserted_first;
  logic written_twice;
  logic removed;
  logic rewritten;
  logic reinserted;
  logic same_set_next;

  assign wb_event = dut.wb_valid && wb_lookup && (wb_action == WB_WRITE || wb_action == WB_REMOVE);
  assign target_holds_key = dut.wb_context.ways[dut.wb_context.way].valid
      && dut.wb_context.ways[dut.wb_context.way].key == wb_key;

  always_ff @(posedge clk) begin
    if (rst) begin
      first_written <= 1'b0;
      written_twice <= 1'b0;
      removed       <= 1'b0;
      rewritten     <= 1'b0;
      reinserted    <= 1'b0;
    end else if (wb_event && !first_written) begin
      first_written  <= 1'b1;
      first_key      <= wb_key;
      inserted_first <= wb_action == WB_WRITE && !target_holds_key;
      removed        <= wb_action == WB_REMOVE && target_holds_key;
    end else if (wb_event && wb_key == first_key) begin
      if (wb_action == WB_WRITE) written_twice <= 1'b1;
      if (wb_action == WB_REMOVE && target_holds_key) removed <= 1'b1;
      if (wb_action == WB_WRITE && removed && !target_holds_key) begin
        rewritten  <= 1'b1;
        reinserted <= inserted_first;
      end
    end
  end

  // A set read again in the first slot that the interlock allows, which takes
  // the older write through the late bypass.
  localparam int NextAge = 2 * Window + 2;

  always_ff @(posedge clk) begin
    if (rst) begin
      same_set_next <= 1'b0;
    end else if (age_valid[0] && age_valid[NextAge] && shares_set(0, NextAge)) begin
      same_set_next <= 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      c_written_twice : cover (written_twice);
      c_removed_rewritten : cover (rewritten);
      c_insert_remove_insert : cover (reinserted);
      c_same_set_next : cover (same_set_next);
    end
  end

endmodule
