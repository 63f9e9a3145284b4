// Formal harness: a key is never held twice among its candidate sets.
module bnl_hash_table_formal
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
#(
    parameter int KeyW       = 3,
    parameter int PayloadW   = 1,
    parameter int Entries    = 32,
    parameter int WriteDelay = 9
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       op_valid,
    input logic                       op_lookup,
    input logic        [    KeyW-1:0] op_key,
    input table_bank_t                op_bank,
    input table_way_t                 op_way,
    input logic        [         0:0] op_set,
    input coarse_t                    now,
    input coarse_t                    forget,
    input wb_action_e                 wb_action,
    input logic        [PayloadW-1:0] wb_data,
    input coarse_t                    wb_stamp
);

  localparam int Sets = Entries / (TableBanks * TableWays);
  localparam int SetW = 1;
  localparam int WayW = 1 + KeyW + PayloadW + CoarseW;
  localparam int CodeW = secded_code_w(WayW);

  // CANDIDATE SETS
  function automatic logic [TableBanks-1:0][SetW-1:0] hash_key(input logic [KeyW-1:0] key);
    logic [TableBanks-1:0][SetW-1:0] sets;
    for (int b = 0; b < TableBanks; b++) sets[b] = key[b%KeyW] ^ key[(b+1)%KeyW];
    return sets;
  endfunction

  logic [TableBanks-1:0][SetW-1:0] op_sets;

  always_comb begin
    op_sets = hash_key(op_key);
    if (!op_lookup) op_sets = {TableBanks{op_set}};
  end

  // RESET
  // The proof starts from any table contents that hold each key once, with no
  // write under way, so that the short depth still reaches a second
  // write-back of one key.
  logic first_cycle;
  logic duplicate;  // a key held twice among its candidate sets
  logic [TableBanks-1:0][Sets-1:0][TableWays-1:0] clean_way;
  logic clear_start;
  logic ready;

  initial first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) begin
      assume (rst && !duplicate && clean_way == '1 && dut.write_enable == '0);
    end
  end

  assign clear_start = 1'b0;
  assign ready = !rst && !first_cycle;

  // OPERATIONS ON EVEN CYCLES THROUGH THE INTERLOCK
  logic phase;
  logic [WriteDelay-1:0] issued_at;
  logic [WriteDelay-1:0] lookup_at;
  logic [WriteDelay-1:0][KeyW-1:0] key_at;
  logic [WriteDelay-1:0][TableBanks-1:0][SetW-1:0] sets_at;
  logic [WriteDelay-1:0][TableBankW-1:0] bank_at;
  logic blocked;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= 1'b0;
      issued_at <= '0;
    end else begin
      phase <= !phase;
      issued_at <= {issued_at[WriteDelay-2:0], op_valid};
    end
    lookup_at <= {lookup_at[WriteDelay-2:0], op_lookup};
    key_at <= {key_at[WriteDelay-2:0], op_key};
    sets_at <= {sets_at[WriteDelay-2:0], op_sets};
    bank_at <= {bank_at[WriteDelay-2:0], op_bank};
  end

  // The write of an operation issued WriteDelay - 1 cycles before goes
  // through the engine's bypass, so that operation does not block.
  always_comb begin
    blocked = 1'b0;
    for (int r = 0; r < WriteDelay - 2 * ForwardSlots; r++) begin
      for (int b = 0; b < TableBanks; b++) begin
        if (issued_at[r] && (lookup_at[r] || bank_at[r] == TableBankW'(b))
            && (op_lookup || op_bank == table_bank_t'(b)) && sets_at[r][b] == op_sets[b]) begin
          blocked = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (op_valid) assume (ready && !phase && !blocked);
  end

  // Times are kept to a few ticks so that the solver works on short ages,
  // which still expire and wrap around.
  always_comb begin
    assume (now < 16'd4 && forget < 16'd4 && wb_stamp < 16'd4);
  end

  // WRITE-BACK RULES OF THE TABLE USERS
  // A lookup writes its own key into the way it was given, and an indexed
  // write only refreshes the entry it found.
  localparam int WbAge = WriteDelay - 2;

  logic [KeyW-1:0] wb_key;
  logic wb_lookup;
  logic wb_own;

  assign wb_lookup = lookup_at[WbAge];
  assign wb_key = wb_lookup ? key_at[WbAge] : dut.wb_context.ways[dut.wb_context.way].key;
  assign wb_own = !wb_lookup && !dut.wb_context.ways[dut.wb_context.way].valid;

  always_comb begin
    if (wb_action == WB_WRITE && wb_own) assume (1'b0);
  end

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
      .fix_valid      (),
      .fix_bank       (),
      .fix_set        (),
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

  // PROPERTY
  // The RAM words hold plain data bits in the low part of each code word.
  logic [TableBanks-1:0][Sets-1:0][TableWays-1:0] valid_way;
  logic [TableBanks-1:0][Sets-1:0][TableWays-1:0][KeyW-1:0] key_of;

  for (genvar b = 0; b < TableBanks; b++) begin : g_view
    for (genvar s = 0; s < Sets; s++) begin : g_set
      for (genvar w = 0; w < TableWays; w++) begin : g_way
        logic [CodeW-1:0] stored;
        logic [CodeW-1:0] expected;

        assign stored = dut.g_bank[b].u_ram.memory[s][w*CodeW+:CodeW];
        // a set not written since the clear reads as empty
        assign valid_way[b][s][w] = stored[0] && dut.set_written[b][s];
        assign key_of[b][s][w] = stored[1+:KeyW];

        // the starting table holds code words without errors
        bnl_secded_enc #(
            .DataW(WayW)
        ) u_enc (
            .data(stored[WayW-1:0]),
            .code(expected)
        );

        assign clean_way[b][s][w] = stored == expected;
      end
    end
  end

  always_comb begin
    duplicate = 1'b0;
    for (int k = 0; k < (1 << KeyW); k++) begin
      logic [TableBanks-1:0][SetW-1:0] sets;
      int held;
      sets = hash_key(KeyW'(k));
      held = 0;
      for (int b = 0; b < TableBanks; b++) begin
        for (int w = 0; w < TableWays; w++) begin
          if (valid_way[b][sets[b]][w] && key_of[b][sets[b]][w] == KeyW'(k)) held++;
        end
      end
      if (held > 1) duplicate = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && ready) a_unique_key : assert (!duplicate);
  end

  // Reachability of a second write-back of the key the first one wrote.
  logic [KeyW-1:0] first_key;
  logic first_written;
  logic second_written;

  always_ff @(posedge clk) begin
    if (rst) begin
      first_written  <= 1'b0;
      second_written <= 1'b0;
    end else if (wb_action == WB_WRITE && dut.wb_valid && wb_lookup) begin
      if (!first_written) begin
        first_written <= 1'b1;
        first_key <= wb_key;
      end else if (wb_key == first_key) begin
        second_written <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) c_same_key_twice : cover (second_written);
  end

endmodule
