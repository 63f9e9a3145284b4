// Set interlock and scrub source of one table: recent slots' sets, repair queue and walker.
module bnl_table_interlock
  import bnl_tables_pkg::*;
#(
    parameter int SetW   = 6,
    parameter int Window = 6   // older slots whose write can still be pending
) (
    input logic clk,
    input logic rst,
    input logic slot,         // a slot issues after this cycle
    input logic scrub_enable,

    // OPERATION OF THE WAITING TOKEN
    input  logic                                   cand_use,
    input  logic                                   cand_lookup,
    input  logic        [TableBanks-1:0][SetW-1:0] cand_sets,
    input  table_bank_t                            cand_bank,
    output logic                                   cand_clear,
    input  logic                                   token_go,

    // REPAIR REQUESTS FROM THE ENGINE
    input logic                   fix_valid,
    input table_bank_t            fix_bank,
    input logic        [SetW-1:0] fix_set,

    // SCRUB OPERATION OF THIS SLOT
    output logic                   scrub_go,
    output table_bank_t            scrub_bank,
    output logic        [SetW-1:0] scrub_set
);

  localparam int FixDepth = 2;

  typedef struct packed {
    logic valid;
    logic [TableBanks-1:0] banks;
    logic [TableBanks-1:0][SetW-1:0] sets;
  } recent_t;

  recent_t [Window-1:0] recent;

  // The window is an argument, so that a write leaving it wakes every caller.
  function automatic logic conflicts(input recent_t [Window-1:0] window,
                                     input logic [TableBanks-1:0] banks,
                                     input logic [TableBanks-1:0][SetW-1:0] sets);
    logic hit;
    hit = 1'b0;
    for (int r = 0; r < Window; r++) begin
      for (int b = 0; b < TableBanks; b++) begin
        if (window[r].valid && window[r].banks[b] && banks[b] && window[r].sets[b] == sets[b]) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  function automatic logic [TableBanks-1:0] bank_mask(input logic lookup, input table_bank_t bank);
    logic [TableBanks-1:0] mask;
    mask = '0;
    if (lookup) mask = '1;
    else mask[bank] = 1'b1;
    return mask;
  endfunction

  // WAITING TOKEN
  logic [TableBanks-1:0] cand_banks;

  assign cand_banks = bank_mask(cand_lookup, cand_bank);
  assign cand_clear = !cand_use || !conflicts(recent, cand_banks, cand_sets);

  // REPAIR QUEUE
  localparam int FixCountW = $clog2(FixDepth + 1);
  localparam int FixIndexW = $clog2(FixDepth);

  logic [FixCountW-1:0] fix_count;
  logic [FixCountW-1:0] fix_kept;
  table_bank_t [FixDepth-1:0] fix_banks;
  logic [FixDepth-1:0][SetW-1:0] fix_sets;
  logic fix_pop;
  logic fix_push;

  // A request that finds the queue full is left to the walker.
  assign fix_kept = fix_count - FixCountW'(fix_pop);
  assign fix_push = fix_valid && fix_kept != FixCountW'(FixDepth);

  always_ff @(posedge clk) begin
    if (rst) begin
      fix_count <= '0;
    end else begin
      fix_count <= fix_kept + FixCountW'(fix_push);
    end
  end

  always_ff @(posedge clk) begin
    if (fix_pop) begin
      for (int f = 0; f < FixDepth - 1; f++) begin
        fix_banks[f] <= fix_banks[f+1];
        fix_sets[f]  <= fix_sets[f+1];
      end
    end
    // A push finds a free place, so the count fits the narrower index.
    if (fix_push) begin
      fix_banks[FixIndexW'(fix_kept)] <= fix_bank;
      fix_sets[FixIndexW'(fix_kept)]  <= fix_set;
    end
  end

  logic fix_ready;

  assign fix_ready = fix_count != '0;

  // WALKER
  logic [SetW-1:0] walk_set;
  table_bank_t walk_bank;
  logic walk_step;

  always_ff @(posedge clk) begin
    if (rst) begin
      walk_set  <= '0;
      walk_bank <= '0;
    end else if (walk_step) begin
      walk_bank <= walk_bank + table_bank_t'(1);
      if (walk_bank == table_bank_t'(TableBanks - 1)) walk_set <= walk_set + SetW'(1);
    end
  end

  // SCRUB CHOICE
  logic scrub_want;
  logic [TableBanks-1:0][SetW-1:0] scrub_sets;

  always_comb begin
    scrub_bank = fix_ready ? fix_banks[0] : walk_bank;
    scrub_set  = fix_ready ? fix_sets[0] : walk_set;
    scrub_want = fix_ready || scrub_enable;
    for (int b = 0; b < TableBanks; b++) scrub_sets[b] = scrub_set;
  end

  assign scrub_go = slot && !token_go && scrub_want && !conflicts(
      recent, bank_mask(1'b0, scrub_bank), scrub_sets
  );
  assign fix_pop = scrub_go && fix_ready;
  assign walk_step = scrub_go && !fix_ready;

  // RECENT SLOTS
  always_ff @(posedge clk) begin
    if (rst) begin
      recent <= '0;
    end else if (slot) begin
      for (int r = Window - 1; r > 0; r--) recent[r] <= recent[r-1];
      recent[0].valid <= token_go || scrub_go;
      recent[0].banks <= token_go ? cand_banks : bank_mask(1'b0, scrub_bank);
      recent[0].sets  <= token_go ? cand_sets : scrub_sets;
    end
  end

endmodule
