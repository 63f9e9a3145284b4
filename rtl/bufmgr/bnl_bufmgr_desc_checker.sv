// Write-back hazards of the descriptor table, bound into bnl_bufmgr_desc for simulation.
module bnl_bufmgr_desc_checker
  import bnl_pkg::*;
(
    input logic  clk,
    input logic  rst,
    input logic  write_valid,
    input cell_t write_handle,
    input desc_t write_desc,
    input logic  grant_valid,
    input logic  resp_valid,
    input cell_t resp_handle,
    input logic  corrected,
    input logic  stale_now,
    input logic  fix_valid,
    input cell_t fix_handle,
    input desc_t fix_desc,
    input logic  fix_issue,
    input logic  fix_load,
    input logic  fix_full
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // LAST DESCRIPTOR WRITTEN PER HANDLE
  desc_t                committed[NumCells];
  logic  [NumCells-1:0] written;
  logic  [NumCells-1:0] counted;

  // A random start leaves words in the RAM that no commit wrote, and a corrected
  // one of those is written back as read, so only written handles are compared.
  always_ff @(posedge clk) begin
    if (rst) begin
      written <= '0;
    end else if (write_valid) begin
      written[write_handle] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) committed[write_handle] <= write_desc;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      counted <= '0;
    end else begin
      if (corrected && !stale_now) counted[resp_handle] <= 1'b1;
      if (write_valid) counted[write_handle] <= 1'b0;
    end
  end

  // WRITE-BACK
  // A write-back carries the descriptor that the commit last wrote for its handle,
  // so it never brings back an older frame's descriptor over a newer one.
  a_fix_is_current :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      fix_issue && written[fix_handle] |-> fix_desc == committed[fix_handle]);

  a_fix_after_commit_write :
  assert property (@(posedge clk) disable iff (rst || !checks_on) fix_issue |-> !write_valid);

  a_fix_room :
  assert property (@(posedge clk) disable iff (rst || !checks_on) fix_load |-> !fix_full);

  a_reads_wait_for_fix :
  assert property (@(posedge clk) disable iff (rst || !checks_on) fix_valid |-> !grant_valid);

  // A counted correction stays queued until it is written back, so its handle is
  // not counted again until the commit writes it anew.
  a_corrected_once :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      corrected |-> !counted[resp_handle]);

  // COVER POINTS
  c_fix_written :
  cover property (@(posedge clk) disable iff (rst || !checks_on) fix_issue);

  c_fix_waits :
  cover property (@(posedge clk) disable iff (rst || !checks_on) fix_valid && write_valid);

  c_stale_correction :
  cover property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && corrected && stale_now);

  c_fix_second :
  cover property (@(posedge clk) disable iff (rst || !checks_on)
      fix_load && fix_valid && !fix_issue);

endmodule
