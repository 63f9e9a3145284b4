// Four-bank, four-way hashed table with SECDED entries and a fixed-latency write-back.
module bnl_hash_table
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
#(
    parameter int KeyW = 48,
    parameter int PayloadW = 16,
    parameter int Entries = 512,
    parameter int WriteDelay = 9,  // read cycle to write cycle, odd
    parameter int StaleKeyW = KeyW,  // low key bits that find entries older than op_since, 0 for none
    parameter bit ReportDamaged = 1'b1,  // else res_damaged is 0
    localparam int Sets = Entries / (TableBanks * TableWays),
    localparam int SetW = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int WayW = 1 + KeyW + PayloadW + CoarseW,  // {stamp, data, key, valid}
    localparam int CodeW = secded_code_w(WayW),
    localparam int SetLineW = TableWays * CodeW
) (
    input logic clk,
    input logic rst,

    // CLEAR
    input logic clear_start,

    // AGING
    input coarse_t now,
    input coarse_t forget,

    // OPERATION, READ ON THE ISSUE CYCLE
    input logic op_valid,
    input logic op_lookup,  // all banks by key, else one way
    input logic [KeyW-1:0] op_key,
    input logic [TableBanks-1:0][SetW-1:0] op_sets,
    input table_bank_t op_bank,
    input table_way_t op_way,
    input logic op_since_on,  // a hit needs a stamp from op_since on, unused at StaleKeyW 0
    input coarse_t op_since,

    // RESULT, ResultDelay CYCLES AFTER THE READ
    output logic                       res_valid,
    output logic                       res_hit,
    output table_bank_t                res_bank,
    output table_way_t                 res_way,
    output logic        [    SetW-1:0] res_set,
    output logic                       res_live,         // target way holds a live entry
    output logic                       res_entry_valid,
    output logic                       res_error,        // target way uncorrectable
    output logic        [    KeyW-1:0] res_key,
    output logic        [PayloadW-1:0] res_data,
    output coarse_t                    res_stamp,
    output logic                       res_stale,        // target is older than op_since
    output logic                       res_damaged,      // an uncorrectable way was read

    // REPAIR REQUEST FOR ANOTHER BANK WITH AN ERROR
    output logic                   fix_valid,
    output table_bank_t            fix_bank,
    output logic        [SetW-1:0] fix_set,

    // WRITE-BACK, ONE CYCLE BEFORE THE WRITE
    input wb_action_e                wb_action,
    input logic       [    KeyW-1:0] wb_key,
    input logic       [PayloadW-1:0] wb_data,
    input coarse_t                   wb_stamp,

    // ERRORS AND INJECTION
    input  logic                  inject_armed,
    input  logic [InjectBitW-1:0] inject_bit_a,
    input  logic [InjectBitW-1:0] inject_bit_b,
    input  logic                  inject_double,
    output logic                  inject_consumed,
    output logic                  corrected,
    output logic                  uncorrectable
);

  localparam int WbStage = WriteDelay - 1;
  localparam int HoldStages = WbStage - ResultDelay;
  localparam int NumEntries = TableBanks * TableWays;
  localparam int FreeCountW = $clog2(TableWays + 1);

  typedef struct packed {
    coarse_t stamp;
    logic [PayloadW-1:0] data;
    logic [KeyW-1:0] key;
    logic valid;
  } way_t;

  typedef struct packed {
    logic lookup;
    logic [KeyW-1:0] key;
    logic [TableBanks-1:0][SetW-1:0] sets;
    table_bank_t bank;
    table_way_t way;
  } op_t;

  // Context of the target bank, held from the result to the write-back.
  typedef struct packed {
    logic [SetW-1:0] set;
    table_bank_t bank;
    table_way_t way;
    way_t [TableWays-1:0] ways;
    logic [TableWays-1:0] single_error;
    logic [TableWays-1:0] double_error;
    logic [TableWays-1:0] expired;
  } context_t;

  // STAGE VALIDS AND OPERATIONS
  localparam int Stages = ResultDelay - 1;

  logic [Stages-1:0] stage_valid;
  op_t  [Stages-1:0] stage_op;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], op_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= '{
        lookup: op_lookup,
        key: op_key,
        sets: op_sets,
        bank: op_bank,
        way: op_way
    };
    for (int s = 1; s < Stages; s++) stage_op[s] <= stage_op[s-1];
  end

  // BANK RAMS
  logic [TableBanks-1:0] write_enable;
  logic [SetW-1:0] write_set;
  logic [TableBanks-1:0][SetLineW-1:0] write_line;
  logic [TableBanks-1:0][SetLineW-1:0] read_line;

  // SET FLAGS
  // A set that has not been written since the clear reads as all ways empty,
  // so the table is usable in the cycle after the clear and no sweep of the
  // RAMs holds up the pipeline. A write-back always writes the whole set. The
  // decision pipeline holds clear_start through every reset.
  logic [TableBanks-1:0][Sets-1:0] set_written;
  logic [TableBanks-1:0] read_written;

  always_ff @(posedge clk) begin
    if (clear_start) begin
      set_written <= '0;
    end else begin
      for (int b = 0; b < TableBanks; b++) begin
        if (write_enable[b]) set_written[b][write_set] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < TableBanks; b++) read_written[b] <= set_written[b][op_sets[b]];
  end

  for (genvar b = 0; b < TableBanks; b++) begin : g_bank
    logic ram_en;
    logic ram_we;
    logic [SetW-1:0] ram_addr;
    logic [SetLineW-1:0] ram_wdata;

    always_comb begin
      ram_we = write_enable[b];
      ram_en = ram_we || (op_valid && (op_lookup || op_bank == table_bank_t'(b)));
      if (write_enable[b]) begin
        ram_addr  = write_set;
        ram_wdata = write_line[b];
      end else begin
        ram_addr  = op_sets[b];
        ram_wdata = write_line[b];
      end
    end

    bnl_ram_sp #(
        .Width(SetLineW),
        .Depth(Sets)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(read_line[b])
    );
  end

  // S1: REGISTER THE RAM OUTPUT
  // A write in the cycle after the read lands too late for the RAM output, so
  // its line is taken in place of the read line. This and the late bypass at
  // the compare let an operation issue two slots earlier than the write of an
  // older operation on its set would otherwise allow (ForwardSlots).
  logic [TableBanks-1:0][SetLineW-1:0] line_q;
  logic [TableBanks-1:0] forward;

  always_comb begin
    for (int b = 0; b < TableBanks; b++) begin
      forward[b] = write_enable[b] && write_set == stage_op[0].sets[b];
    end
  end

  // An all-zero line is the code of empty ways.
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int b = 0; b < TableBanks; b++) begin
        if (forward[b]) line_q[b] <= write_line[b];
        else line_q[b] <= read_written[b] ? read_line[b] : '0;
      end
    end
  end

  // S2: DECODE EVERY WAY
  way_t [NumEntries-1:0] decoded;
  logic [NumEntries-1:0] decoded_single;
  logic [NumEntries-1:0] decoded_double;
  way_t [NumEntries-1:0] read_way_q;
  logic [NumEntries-1:0] read_single_q;
  logic [NumEntries-1:0] read_double_q;

  for (genvar e = 0; e < NumEntries; e++) begin : g_decode
    bnl_secded_dec #(
        .DataW(WayW)
    ) u_dec (
        .code        (line_q[e/TableWays][(e%TableWays)*CodeW+:CodeW]),
        .data        (decoded[e]),
        .single_error(decoded_single[e]),
        .double_error(decoded_double[e])
    );
  end

  // A way of a bank that was not read is masked off.
  logic [NumEntries-1:0] read_mask;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      read_mask[e] = stage_op[1].lookup || stage_op[1].bank == table_bank_t'(e / TableWays);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      read_way_q    <= decoded;
      read_single_q <= decoded_single & read_mask;
      read_double_q <= decoded_double & read_mask;
    end
  end

  // S3: LATE BYPASS
  // A write in the compare cycle of a younger read of its bank and set
  // replaces that bank's decoded ways, so the operation two slots behind the
  // last bypassed one may issue too. Every bank is written with the same line.
  // The ways come from registers loaded with the line, unencoded and with the
  // decoder's view of any injected flips, to keep a decoder off the compare
  // path.
  way_t [ TableWays-1:0] late_ways;
  logic [ TableWays-1:0] late_single;
  logic [ TableWays-1:0] late_double;
  logic [TableBanks-1:0] late_forward;

  // The compare stage's view of every way: the registered decode, or the
  // late bypass.
  way_t [NumEntries-1:0] way_q;
  logic [NumEntries-1:0] single_q;
  logic [NumEntries-1:0] double_q;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      if (late_forward[e/TableWays]) begin
        way_q[e]    = late_ways[e%TableWays];
        single_q[e] = late_single[e%TableWays];
        double_q[e] = late_double[e%TableWays];
      end else begin
        way_q[e]    = read_way_q[e];
        single_q[e] = read_single_q[e];
        double_q[e] = read_double_q[e];
      end
    end
  end

  // S3: KEY COMPARE AND AGE
  // The read ways and the late ways are compared and aged apart, and the late
  // bypass select picks among the results, so that its fan-out comes after
  // the adders rather than before them.
  logic [NumEntries-1:0] read_usable;
  logic [NumEntries-1:0] read_match;
  coarse_t [NumEntries-1:0] read_age;
  logic [TableWays-1:0] late_usable;
  logic [TableWays-1:0] late_match;
  coarse_t [TableWays-1:0] late_age;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      read_usable[e] = read_way_q[e].valid && !read_double_q[e];
      read_match[e] = read_usable[e] && read_way_q[e].key == stage_op[2].key;
      read_age[e] = now - read_way_q[e].stamp;
    end
    for (int w = 0; w < TableWays; w++) begin
      late_usable[w] = late_ways[w].valid && !late_double[w];
      late_match[w] = late_usable[w] && late_ways[w].key == stage_op[2].key;
      late_age[w] = now - late_ways[w].stamp;
    end
  end

  logic [NumEntries-1:0] usable_q;
  logic [NumEntries-1:0] match_q;
  coarse_t [NumEntries-1:0] age_q;
  way_t [NumEntries-1:0] way_s4;
  logic [NumEntries-1:0] single_s4;
  logic [NumEntries-1:0] double_s4;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      for (int e = 0; e < NumEntries; e++) begin
        if (late_forward[e/TableWays]) begin
          usable_q[e] <= late_usable[e%TableWays];
          match_q[e]  <= late_match[e%TableWays];
          age_q[e]    <= late_age[e%TableWays];
        end else begin
          usable_q[e] <= read_usable[e];
          match_q[e]  <= read_match[e];
          age_q[e]    <= read_age[e];
        end
      end
      way_s4    <= way_q;
      single_s4 <= single_q;
      double_s4 <= double_q;
    end
  end

  // S4: LIVENESS, FREE COUNTS AND OLDEST PER BANK
  logic [NumEntries-1:0] live_q;
  logic [NumEntries-1:0] expired_q;
  logic [NumEntries-1:0] hit_q;
  logic [NumEntries-1:0] stale_match_q;
  logic [TableBanks-1:0][FreeCountW-1:0] free_count_q;
  table_way_t [TableBanks-1:0] oldest_way_q;
  coarse_t [TableBanks-1:0] oldest_age_q;
  way_t [NumEntries-1:0] way_s5;
  logic [NumEntries-1:0] single_s5;
  logic [NumEntries-1:0] double_s5;

  logic [NumEntries-1:0] expired_now;
  logic [NumEntries-1:0] live_now;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      expired_now[e] = usable_q[e] && age_q[e] >= forget;
      live_now[e] = usable_q[e] && !expired_now[e];
    end
  end

  // STALE-KEY MATCH
  // An entry stamped before op_since takes no part in the lookup. A since in
  // the future (age with the top bit set) leaves nothing to hit. Such an entry
  // that is live and has the same low key bits (older_q) is the target when
  // no entry of the key is found.
  logic [NumEntries-1:0] recent_now;
  logic [NumEntries-1:0] older_q;

  if (StaleKeyW > 0) begin : g_stale
    logic [3:0] since_on_q;
    coarse_t [2:0] since_q;
    logic [NumEntries-1:0] read_near;
    logic [TableWays-1:0] late_near;
    logic [NumEntries-1:0] near_q;
    coarse_t since_age_q;
    logic [NumEntries-1:0] older_now;

    always_ff @(posedge clk) begin
      since_on_q <= {since_on_q[2:0], op_since_on};
      since_q    <= {since_q[1:0], op_since};
    end

    always_comb begin
      for (int e = 0; e < NumEntries; e++) begin
        read_near[e] = read_usable[e]
            && read_way_q[e].key[StaleKeyW-1:0] == stage_op[2].key[StaleKeyW-1:0];
      end
      for (int w = 0; w < TableWays; w++) begin
        late_near[w] = late_usable[w]
            && late_ways[w].key[StaleKeyW-1:0] == stage_op[2].key[StaleKeyW-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[2]) begin
        for (int e = 0; e < NumEntries; e++) begin
          near_q[e] <= late_forward[e/TableWays] ? late_near[e%TableWays] : read_near[e];
        end
        since_age_q <= now - since_q[2];
      end
    end

    always_comb begin
      for (int e = 0; e < NumEntries; e++) begin
        recent_now[e] = !since_on_q[3] || (!since_age_q[CoarseW-1] && age_q[e] <= since_age_q);
        older_now[e]  = near_q[e] && live_now[e] && !recent_now[e];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[3]) older_q <= older_now;
    end
  end else begin : g_no_stale
    logic unused_since;

    assign unused_since = ^{op_since_on, op_since};
    assign recent_now = '1;
    assign older_q = '0;
  end

  // Oldest live way of a bank in two compare levels.
  table_way_t [TableBanks-1:0] oldest_way;
  coarse_t [TableBanks-1:0] oldest_age;

  always_comb begin
    for (int b = 0; b < TableBanks; b++) begin
      table_way_t pair_way[2];
      coarse_t pair_age[2];
      for (int p = 0; p < 2; p++) begin
        int low;
        low = b * TableWays + 2 * p;
        if (age_q[low+1] > age_q[low]) begin
          pair_way[p] = table_way_t'(2 * p + 1);
          pair_age[p] = age_q[low+1];
        end else begin
          pair_way[p] = table_way_t'(2 * p);
          pair_age[p] = age_q[low];
        end
      end
      if (pair_age[1] > pair_age[0]) begin
        oldest_way[b] = pair_way[1];
        oldest_age[b] = pair_age[1];
      end else begin
        oldest_way[b] = pair_way[0];
        oldest_age[b] = pair_age[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      live_q        <= live_now;
      expired_q     <= expired_now;
      hit_q         <= match_q & live_now & recent_now;
      stale_match_q <= match_q & ~(live_now & recent_now);
      for (int b = 0; b < TableBanks; b++) begin
        free_count_q[b] <= FreeCountW'($countones(~live_now[b*TableWays+:TableWays]));
      end
      oldest_way_q <= oldest_way;
      oldest_age_q <= oldest_age;
      way_s5       <= way_s4;
      single_s5    <= single_s4;
      double_s5    <= double_s4;
    end
  end

  // S5: TARGET WAY
  // A hit wins, then an expired or older entry of the same key, then a live
  // entry older than op_since with the same low key bits, then the bank with
  // most free ways, then the oldest entry of all 16. The same key goes first
  // so that a key is never held twice.
  table_bank_t target_bank;
  table_way_t target_way;
  logic target_hit;
  logic target_older;

  always_comb begin
    table_bank_t free_bank;
    table_bank_t old_bank_pair[2];
    table_bank_t old_bank;
    logic [TableWays-1:0] free_ways;

    free_bank = '0;
    for (int b = 1; b < TableBanks; b++) begin
      if (free_count_q[b] > free_count_q[free_bank]) free_bank = table_bank_t'(b);
    end
    free_ways = ~live_q[free_bank*TableWays+:TableWays];

    old_bank_pair[0] = (oldest_age_q[1] > oldest_age_q[0]) ? table_bank_t'(1) : table_bank_t'(0);
    old_bank_pair[1] = (oldest_age_q[3] > oldest_age_q[2]) ? table_bank_t'(3) : table_bank_t'(2);
    old_bank = (oldest_age_q[old_bank_pair[1]] > oldest_age_q[old_bank_pair[0]]) ?
        old_bank_pair[1] : old_bank_pair[0];

    target_hit = 1'b0;
    target_older = 1'b0;
    target_bank = free_bank;
    target_way = '0;
    for (int w = TableWays - 1; w >= 0; w--) begin
      if (free_ways[w]) target_way = table_way_t'(w);
    end
    if (free_count_q[free_bank] == '0) begin
      target_bank = old_bank;
      target_way  = oldest_way_q[old_bank];
    end
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (older_q[e]) begin
        target_older = 1'b1;
        target_bank  = table_bank_t'(e / TableWays);
        target_way   = table_way_t'(e % TableWays);
      end
    end
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (stale_match_q[e]) begin
        target_older = older_q[e];
        target_bank  = table_bank_t'(e / TableWays);
        target_way   = table_way_t'(e % TableWays);
      end
    end
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (hit_q[e]) begin
        target_hit  = 1'b1;
        target_bank = table_bank_t'(e / TableWays);
        target_way  = table_way_t'(e % TableWays);
      end
    end
    if (target_hit) target_older = 1'b0;
    if (!stage_op[4].lookup) begin
      target_hit   = 1'b0;
      target_older = 1'b0;
      target_bank  = stage_op[4].bank;
      target_way   = stage_op[4].way;
    end
  end

  // Only the target bank's ways go on, since only they are written back.
  logic target_hit_q;
  table_bank_t target_bank_q;
  table_way_t target_way_q;
  logic [TableBanks-1:0] error_banks_q;
  logic [TableWays-1:0] live_s6;
  logic [TableWays-1:0] expired_s6;
  way_t [TableWays-1:0] way_s6;
  logic [TableWays-1:0] single_s6;
  logic [TableWays-1:0] double_s6;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      target_hit_q  <= target_hit;
      target_bank_q <= target_bank;
      target_way_q  <= target_way;
      for (int b = 0; b < TableBanks; b++) begin
        error_banks_q[b] <= |(single_s5[b*TableWays+:TableWays] | double_s5[b*TableWays+:TableWays]);
      end
      live_s6    <= live_q[target_bank*TableWays+:TableWays];
      expired_s6 <= expired_q[target_bank*TableWays+:TableWays];
      way_s6     <= way_s5[target_bank*TableWays+:TableWays];
      single_s6  <= single_s5[target_bank*TableWays+:TableWays];
      double_s6  <= double_s5[target_bank*TableWays+:TableWays];
    end
  end

  // S6: CONTEXT OF THE TARGET BANK
  context_t result_context;
  logic [TableBanks-1:0] other_errors;

  always_comb begin
    result_context.set = stage_op[5].sets[target_bank_q];
    result_context.bank = target_bank_q;
    result_context.way = target_way_q;
    result_context.ways = way_s6;
    result_context.single_error = single_s6;
    result_context.double_error = double_s6;
    result_context.expired = expired_s6;
    other_errors = error_banks_q;
    other_errors[target_bank_q] = 1'b0;
  end

  context_t context_q;
  logic res_live_next;
  way_t target_entry;

  assign target_entry  = way_s6[target_way_q];
  assign res_live_next = live_s6[target_way_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      res_valid <= 1'b0;
      fix_valid <= 1'b0;
    end else begin
      res_valid <= stage_valid[5];
      fix_valid <= stage_valid[5] && |other_errors;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      context_q       <= result_context;
      res_hit         <= target_hit_q;
      res_bank        <= target_bank_q;
      res_way         <= target_way_q;
      res_set         <= stage_op[5].sets[target_bank_q];
      res_live        <= res_live_next;
      res_entry_valid <= target_entry.valid && !double_s6[target_way_q];
      res_error       <= double_s6[target_way_q];
      res_key         <= target_entry.key;
      res_data        <= target_entry.data;
      res_stamp       <= target_entry.stamp;
      fix_bank        <= '0;
      fix_set         <= '0;
      for (int b = TableBanks - 1; b >= 0; b--) begin
        if (other_errors[b]) begin
          fix_bank <= table_bank_t'(b);
          fix_set  <= stage_op[5].sets[b];
        end
      end
    end
  end

  // RESULT FLAGS
  // The stale flag goes with the target way. The damaged flag reports an
  // uncorrectable way anywhere in the read.
  if (StaleKeyW > 0) begin : g_stale_result
    logic target_older_q;

    always_ff @(posedge clk) begin
      if (stage_valid[4]) target_older_q <= target_older;
      if (stage_valid[5]) res_stale <= target_older_q;
    end
  end else begin : g_no_stale_result
    logic unused_older;

    assign unused_older = target_older;
    assign res_stale = 1'b0;
  end

  if (ReportDamaged) begin : g_damaged
    logic damaged_s4;
    logic damaged_s5;
    logic damaged_s6;

    always_ff @(posedge clk) begin
      if (stage_valid[2]) damaged_s4 <= |double_q;
      if (stage_valid[3]) damaged_s5 <= damaged_s4;
      if (stage_valid[4]) damaged_s6 <= damaged_s5;
      if (stage_valid[5]) res_damaged <= damaged_s6;
    end
  end else begin : g_no_damaged
    assign res_damaged = 1'b0;
  end

  // HOLD UNTIL THE WRITE-BACK
  logic wb_valid;
  context_t wb_context;

  if (HoldStages > 0) begin : g_hold
    logic [HoldStages-1:0] hold_valid;
    context_t [HoldStages-1:0] hold;

    always_ff @(posedge clk) begin
      if (rst) begin
        hold_valid <= '0;
      end else begin
        hold_valid[0] <= res_valid;
        for (int s = 1; s < HoldStages; s++) hold_valid[s] <= hold_valid[s-1];
      end
    end

    always_ff @(posedge clk) begin
      hold[0] <= context_q;
      for (int s = 1; s < HoldStages; s++) hold[s] <= hold[s-1];
    end

    assign wb_valid   = hold_valid[HoldStages-1];
    assign wb_context = hold[HoldStages-1];
  end else begin : g_no_hold
    assign wb_valid   = res_valid;
    assign wb_context = context_q;
  end

  // WRITE-BACK: NEW WAYS, ENCODE AND INJECT
  way_t [TableWays-1:0] new_ways;
  logic change;
  logic [TableWays-1:0][CodeW-1:0] new_codes;
  logic inject_here;
  logic [CodeW-1:0] flip_mask;

  // A bit position past the code word flips nothing.
  assign flip_mask = (CodeW'(1) << inject_bit_a) ^ (inject_double ? CodeW'(1) << inject_bit_b : '0);

  always_comb begin
    change = 1'b0;
    for (int w = 0; w < TableWays; w++) begin
      new_ways[w] = wb_context.ways[w];
      if (wb_context.double_error[w]) new_ways[w] = '0;
      if (wb_action == WB_SCRUB && wb_context.expired[w] && wb_context.ways[w].valid) begin
        new_ways[w] = '0;
        change = 1'b1;
      end
    end
    if (wb_action == WB_WRITE) begin
      new_ways[wb_context.way] = '{stamp: wb_stamp, data: wb_data, key: wb_key, valid: 1'b1};
      change = 1'b1;
    end
    if (wb_action == WB_REMOVE) begin
      new_ways[wb_context.way] = '0;
      change = 1'b1;
    end
  end

  for (genvar w = 0; w < TableWays; w++) begin : g_encode
    logic [CodeW-1:0] code;

    bnl_secded_enc #(
        .DataW(WayW)
    ) u_enc (
        .data(new_ways[w]),
        .code(code)
    );

    // Injection flips bits of the way that the write-back targets.
    always_comb begin
      new_codes[w] = code;
      if (inject_here && wb_context.way == table_way_t'(w)) new_codes[w] = code ^ flip_mask;
    end
  end

  logic wb_write;
  logic wb_corrected;
  logic wb_uncorrectable;

  assign wb_corrected = |wb_context.single_error;
  assign wb_uncorrectable = |wb_context.double_error;
  assign wb_write = wb_valid && (change || wb_corrected || wb_uncorrectable);
  assign inject_here = inject_armed && wb_write;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_enable    <= '0;
      corrected       <= 1'b0;
      uncorrectable   <= 1'b0;
      inject_consumed <= 1'b0;
    end else begin
      write_enable                  <= '0;
      write_enable[wb_context.bank] <= wb_write;
      corrected                     <= wb_write && wb_corrected;
      uncorrectable                 <= wb_write && wb_uncorrectable;
      inject_consumed               <= inject_here;
    end
  end

  // DECODER VIEW OF THE WRITTEN WAYS
  // One flipped bit is corrected and two pass through to the data, as the
  // decoder of a younger read would see them.
  logic flip_a;
  logic flip_b;
  way_t [TableWays-1:0] view_ways;
  logic [TableWays-1:0] view_single;
  logic [TableWays-1:0] view_double;

  assign flip_a = inject_bit_a < InjectBitW'(CodeW);
  assign flip_b = inject_double && inject_bit_b < InjectBitW'(CodeW) && inject_bit_b != inject_bit_a;

  always_comb begin
    for (int w = 0; w < TableWays; w++) begin
      logic flipped;
      flipped = inject_here && wb_context.way == table_way_t'(w);
      view_single[w] = flipped && (flip_a ^ flip_b);
      view_double[w] = flipped && flip_a && flip_b;
      view_ways[w] = new_ways[w];
      if (view_double[w]) view_ways[w] = new_ways[w] ^ flip_mask[WayW-1:0];
    end
  end

  // The late bypass select is registered with the write, from the set of the
  // operation one stage before the compare, to keep the set compare off the
  // compare stage.
  always_ff @(posedge clk) begin
    if (rst) begin
      late_forward <= '0;
    end else begin
      for (int b = 0; b < TableBanks; b++) begin
        late_forward[b] <= wb_write && wb_context.bank == table_bank_t'(b)
            && wb_context.set == stage_op[1].sets[b]
            && (stage_op[1].lookup || stage_op[1].bank == table_bank_t'(b));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_write) begin
      write_set <= wb_context.set;
      for (int b = 0; b < TableBanks; b++) write_line[b] <= new_codes;
      late_ways   <= view_ways;
      late_single <= view_single;
      late_double <= view_double;
    end
  end

endmodule
