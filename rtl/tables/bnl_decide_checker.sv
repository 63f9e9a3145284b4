// Interface rules of the decision pipeline, bound into bnl_decide for simulation.
module bnl_decide_checker
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
(
    input logic          clk,
    input logic          rst,
    input logic          rec_valid,
    input logic          rec_ready,
    input cell_t         rec_handle,
    input logic          commit_valid,
    input logic          commit_ready,
    input commit_t       commit_data,
    input logic          admit_req_valid,
    input logic          admit_resp_valid,
    input logic    [4:0] in_flight
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // RECORDS
  a_record_spacing :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      rec_valid && rec_ready |=> !rec_ready)
  else $error("records taken closer than two cycles");

  a_credit :
  assert property (@(posedge clk) disable iff (rst || !checks_on) in_flight <= RecordSlots)
  else $error("more records in flight than the store holds");

  // COMMIT HANDSHAKE
  a_commit_hold :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_data
  ))
  else $error("commit withdrawn or changed before it was taken");

  // ADMISSION
  a_admit_answered :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      admit_req_valid |-> ##AdmitLatency admit_resp_valid)
  else $error("admission answer missing");

  a_admit_spacing :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      admit_req_valid |=> !admit_req_valid)
  else $error("admission requests closer than two cycles");

  // ORDER
  // Commits leave in the order the records came in.
  cell_t handles[$];

  always @(posedge clk) begin
    if (rst) begin
      handles.delete();
    end else begin
      if (rec_valid && rec_ready) handles.push_back(rec_handle);
      if (commit_valid && commit_ready) begin
        a_in_order :
        assert (handles.size() > 0 && handles[0] == commit_data.handle)
        else $error("commit of handle %0d out of order", commit_data.handle);
        if (handles.size() > 0) void'(handles.pop_front());
      end
    end
  end

endmodule
