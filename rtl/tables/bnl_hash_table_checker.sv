// Invariants of the hashed-table engine, bound into bnl_hash_table for simulation.
module bnl_hash_table_checker
  import bnl_tables_pkg::*;
#(
    parameter int SetW = 6,
    parameter int WriteDelay = 9,
    parameter int LineW = 1,
    parameter int WayW = 1
) (
    input logic                                              clk,
    input logic                                              rst,
    input logic                                              clear_start,
    input logic                                              op_valid,
    input logic                                              op_lookup,
    input logic        [          TableBanks-1:0][ SetW-1:0] op_sets,
    input table_bank_t                                       op_bank,
    input logic        [          TableBanks-1:0]            write_enable,
    input logic        [                SetW-1:0]            write_set,
    input logic        [          TableBanks-1:0][LineW-1:0] write_line,
    input logic        [          TableBanks-1:0]            forward,
    input logic                                              line_valid,
    input logic        [          TableBanks-1:0][LineW-1:0] line,
    input logic        [          TableBanks-1:0]            late_forward,
    input logic                                              late_valid,
    input logic        [TableBanks*TableWays-1:0][ WayW-1:0] late_ways,
    input logic        [TableBanks*TableWays-1:0]            late_single,
    input logic        [TableBanks*TableWays-1:0]            late_double,
    input logic                                              compare_valid,
    input logic                                              compare_lookup,
    input logic        [TableBanks*TableWays-1:0]            match
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  typedef struct packed {
    logic valid;
    logic [TableBanks-1:0] banks;
    logic [TableBanks-1:0][SetW-1:0] sets;
  } read_t;

  // READS OF THE LAST WriteDelay CYCLES
  read_t [WriteDelay-1:0] reads;
  read_t issued;
  logic passed_write;

  always_comb begin
    issued.valid = op_valid;
    issued.banks = op_lookup ? '1 : TableBanks'(1) << op_bank;
    issued.sets  = op_sets;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reads <= '0;
    end else begin
      reads[0] <= issued;
      for (int r = 1; r < WriteDelay; r++) reads[r] <= reads[r-1];
    end
  end

  // A write lands WriteDelay cycles after its own read. A read in the cycle
  // before the write takes the written line through the bypass. Any other
  // younger read of the same bank and set has seen the old entry.
  always_comb begin
    passed_write = 1'b0;
    for (int r = 2 * ForwardSlots - 1; r < WriteDelay - 1; r++) begin
      for (int b = 0; b < TableBanks; b++) begin
        if (write_enable[b] && reads[r].valid && reads[r].banks[b] && reads[r].sets[b] == write_set) begin
          passed_write = 1'b1;
        end
      end
    end
  end

  a_interlock :
  assert property (@(posedge clk) disable iff (rst || !checks_on) !passed_write)
  else $error("a read passed an older write to the same bank and set");

  // WRITE-BACK BYPASS
  logic [TableBanks-1:0] read_before_write;
  logic [TableBanks-1:0][LineW-1:0] last_write_line;
  logic [TableBanks-1:0] line_differs;

  always_ff @(posedge clk) last_write_line <= write_line;

  always_comb begin
    for (int b = 0; b < TableBanks; b++) line_differs[b] = line[b] != last_write_line[b];
  end

  always_comb begin
    for (int b = 0; b < TableBanks; b++) begin
      read_before_write[b] = write_enable[b] && reads[0].valid && reads[0].banks[b]
          && reads[0].sets[b] == write_set;
    end
  end

  a_forward_taken :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      (read_before_write & ~forward) == '0)
  else $error("a read in the cycle before a write to its set missed the bypass");

  a_forward_line :
  assert property (@(posedge clk) disable iff (rst || !checks_on) forward != '0 |=> line_valid
      && (line_differs & $past(
      forward
  )) == '0)
  else $error("the bypass did not take the written line");

  c_forward :
  cover property (@(posedge clk) disable iff (rst || !checks_on) read_before_write != '0);

  // The late bypass serves a read three cycles before the write, and the
  // compare stage must see the ways decoded from the written line.
  localparam int CodeW = LineW / TableWays;

  logic [TableBanks-1:0] read_late_before_write;
  logic [TableWays-1:0][WayW-1:0] written_ways;
  logic [TableWays-1:0] written_single;
  logic [TableWays-1:0] written_double;
  logic [TableWays-1:0][WayW-1:0] last_written_ways;
  logic [TableWays-1:0] last_written_single;
  logic [TableWays-1:0] last_written_double;
  logic [TableBanks-1:0] late_differs;

  always_comb begin
    for (int b = 0; b < TableBanks; b++) begin
      read_late_before_write[b] = write_enable[b] && reads[2].valid && reads[2].banks[b]
          && reads[2].sets[b] == write_set;
    end
  end

  for (genvar w = 0; w < TableWays; w++) begin : g_written
    bnl_secded_dec #(
        .DataW(WayW)
    ) u_dec (
        .code        (write_line[0][w*CodeW+:CodeW]),
        .data        (written_ways[w]),
        .single_error(written_single[w]),
        .double_error(written_double[w])
    );
  end

  always_ff @(posedge clk) begin
    last_written_ways   <= written_ways;
    last_written_single <= written_single;
    last_written_double <= written_double;
  end

  always_comb begin
    for (int b = 0; b < TableBanks; b++) begin
      late_differs[b] = 1'b0;
      for (int w = 0; w < TableWays; w++) begin
        if (late_ways[b*TableWays+w] != last_written_ways[w]
            || late_single[b*TableWays+w] != last_written_single[w]
            || late_double[b*TableWays+w] != last_written_double[w]) begin
          late_differs[b] = 1'b1;
        end
      end
    end
  end

  a_late_taken :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      (read_late_before_write & ~late_forward) == '0)
  else $error("a read three cycles before a write to its set missed the late bypass");

  a_late_ways :
  assert property (@(posedge clk) disable iff (rst || !checks_on) late_forward != '0 |=> late_valid
      && (late_differs & $past(
      late_forward
  )) == '0)
  else $error("the late bypass did not take the written ways");

  c_late_forward :
  cover property (@(posedge clk) disable iff (rst || !checks_on) read_late_before_write != '0);

  a_op_spacing :
  assert property (@(posedge clk) disable iff (rst || !checks_on) op_valid |=> !op_valid)
  else $error("operations closer than two cycles");

  a_read_not_on_write :
  assert property (@(posedge clk) disable iff (rst || !checks_on) !(op_valid && write_enable != '0))
  else $error("read issued on a write cycle");

  a_idle_while_clearing :
  assert property (@(posedge clk) disable iff (rst || !checks_on) !(op_valid && clear_start))
  else $error("operation issued while the table clears");

  a_unique_key :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      compare_valid && compare_lookup |-> $countones(
      match
  ) <= 1)
  else $error("a key is held twice among its candidate sets");

endmodule
