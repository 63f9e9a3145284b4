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
    input logic    [4:0] in_flight,

    // HSR MODES
    input logic        slot_frame,
    input slot_frame_t slot_fields,
    input logic        node_use,
    input op_kind_e    node_kind,
    input logic        proxy_use,
    input op_kind_e    proxy_kind,
    input logic        drop_use,
    input op_kind_e    drop_kind,
    input wb_action_e  drop_wb_action,
    input op_kind_e    drop_wb_kind,
    input logic        drop_wb_hsr,
    input logic        node_frame,
    input logic        node_hit,
    input logic        node_was_prp,
    input logic        node_evidence,
    input node_data_t  node_next,
    input logic        coupling,
    input logic        mode_clear,
    input logic        pipe_busy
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

  // PROBE AND FRAME SLOTS
  // A probe reads the node and proxy tables together and nothing else, and
  // the ring frame it belongs to is the next frame slot, ProbeGap slots or
  // more after it.
  a_probe_ops :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      node_use && node_kind == OP_PROBE |->
      proxy_use && proxy_kind == OP_PROBE && !(drop_use && drop_kind != OP_SCRUB) && !slot_frame)
  else $error("probe slot with another operation");

  a_probe_alone :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      (proxy_use && proxy_kind == OP_PROBE) |-> node_use && node_kind == OP_PROBE)
  else $error("proxy probe without a node probe");

  logic probe_pending;
  int   probe_age;

  always @(posedge clk) begin
    if (rst) begin
      probe_pending <= 1'b0;
      probe_age <= 0;
    end else begin
      probe_age <= probe_age + 1;
      if (node_use && node_kind == OP_PROBE) begin
        a_probe_paired :
        assert (!probe_pending || !checks_on)
        else $error("probe issued before the frame of the previous probe");
        probe_pending <= 1'b1;
        probe_age <= 1;
      end
      if (slot_frame) begin
        if (slot_fields.ring_tagged && !slot_fields.own_early) begin
          a_frame_after_probe :
          assert (!checks_on || (probe_pending && probe_age >= 2 * ProbeGap))
          else $error("ring frame slot %0d cycles after its probe, or without one", probe_age);
        end else begin
          a_frame_without_probe :
          assert (!checks_on || !probe_pending)
          else $error("frame slot of another record between a probe and its frame");
        end
        probe_pending <= 1'b0;
      end
    end
  end

  // DROP ENTRIES IN THE HSR MODES
  a_hsr_keeps_entry :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      drop_wb_kind == OP_FRAME && drop_wb_hsr |-> drop_wb_action != WB_REMOVE)
  else $error("an HSR frame removed its drop entry");

  // PRP-SIDE MARK OF A NODE
  a_prp_side_sticky :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      node_frame && node_hit && node_was_prp |-> node_next.prp_side)
  else $error("PRP-side mark of a node cleared by a frame");

  a_prp_side_coupling :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      node_frame && !coupling |-> !node_evidence)
  else $error("PRP-side evidence outside the coupling modes");

  a_node_spare_zero :
  assert property (@(posedge clk) disable iff (rst || !checks_on) node_frame |-> !node_next.spare)
  else $error("spare bit of a node entry written as one");

  // MODE CHANGE
  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (rst || !checks_on) mode_clear |-> !pipe_busy)
  else $error("node and drop tables cleared with operations in flight");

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
