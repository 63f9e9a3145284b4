// Formal harness: drop-table write-back of the decision pipeline's late stages in the HSR modes.
module bnl_decide_drop_formal
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic power_up,
    input coarse_t now_node,
    input coarse_t now_drop,
    input coarse_t ring_hold,
    input logic coupling,
    input logic store_write,
    input logic [RecordTagW-1:0] store_tag,
    input frame_rec_t rec,
    input logic [PipeDepth-1:0] frame_at,
    input slot_frame_t [PipeDepth-1:0] fields_at,
    input table_req_t treq,
    input op_kind_e drop_kind,
    input logic drop_active,
    input logic [DropKeyW-1:0] drop_key,
    input coarse_t drop_stamp,
    input logic drop_res_valid,
    input logic drop_res_hit,
    input table_bank_t drop_res_bank,
    input table_way_t drop_res_way,
    input logic [DropSetW-1:0] drop_res_set,
    input logic drop_res_live,
    input logic drop_res_entry_valid,
    input logic drop_res_error,
    input logic [DropKeyW-1:0] drop_res_key,
    input logic [DropDataW-1:0] drop_res_data,
    input coarse_t drop_res_stamp,
    input logic drop_res_stale,
    input op_kind_e proxy_kind,
    input logic proxy_active,
    input logic [ProxyKeyW-1:0] proxy_key,
    input logic proxy_res_valid,
    input logic proxy_res_hit,
    input table_bank_t proxy_res_bank,
    input table_way_t proxy_res_way,
    input logic [ProxySetW-1:0] proxy_res_set,
    input logic proxy_res_live,
    input logic proxy_res_entry_valid,
    input logic proxy_res_error,
    input logic [ProxyKeyW-1:0] proxy_res_key,
    input logic [ProxyDataW-1:0] proxy_res_data,
    input coarse_t proxy_res_stamp,
    input op_kind_e node_kind,
    input logic node_res_valid,
    input logic node_res_hit,
    input table_bank_t node_res_bank,
    input table_way_t node_res_way,
    input logic [NodeSetW-1:0] node_res_set,
    input logic node_res_entry_valid,
    input logic node_res_error,
    input logic [NodeKeyW-1:0] node_res_key,
    input logic [NodeViewDataW-1:0] node_res_view,
    input logic node_res_prp_side,
    input logic admit_resp_valid,
    input port_mask_t admit_accept,
    input class_t admit_class,
    input logic commit_ready
);

  // DESIGN UNDER PROOF
  /* verilator lint_off UNUSEDSIGNAL */  // outputs that no property here reads
  logic credit;
  logic [DropKeyW-1:0] drop_wb_key;
  wb_action_e proxy_wb_action;
  logic [ProxyKeyW-1:0] proxy_wb_key;
  logic [ProxyDataW-1:0] proxy_wb_data;
  coarse_t proxy_wb_stamp;
  logic own_squash;
  logic done_valid;
  table_resp_t done;
  logic admit_req_valid;
  admit_req_t admit_req;
  logic commit_valid;
  commit_t commit_data;
  logic dup_discard_a;
  logic dup_discard_b;
  logic same_lan_repeat;
  logic own_removed_a;
  logic own_removed_b;
  logic ring_repeat_a;
  logic ring_repeat_b;
  logic through_unicast;
  logic ring_untagged_a;
  logic ring_untagged_b;
  logic tag_size_mismatch;
  logic drop_eviction;
  logic proxy_eviction;
  logic box_corrected;
  logic box_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */
  wb_action_e drop_wb_action;
  logic [DropDataW-1:0] drop_wb_data;
  coarse_t drop_wb_stamp;

  bnl_decide_late u_late (
      .clk(clk),
      .rst(rst),
      .power_up(power_up),
      .now_node(now_node),
      .now_drop(now_drop),
      .ring_hold(ring_hold),
      .coupling(coupling),
      .credit(credit),
      .store_write(store_write),
      .store_tag(store_tag),
      .rec(rec),
      .frame_at(frame_at),
      .fields_at(fields_at),
      .treq(treq),
      .drop_kind(drop_kind),
      .drop_active(drop_active),
      .drop_key(drop_key),
      .drop_stamp(drop_stamp),
      .drop_res_valid(drop_res_valid),
      .drop_res_hit(drop_res_hit),
      .drop_res_bank(drop_res_bank),
      .drop_res_way(drop_res_way),
      .drop_res_set(drop_res_set),
      .drop_res_live(drop_res_live),
      .drop_res_entry_valid(drop_res_entry_valid),
      .drop_res_error(drop_res_error),
      .drop_res_key(drop_res_key),
      .drop_res_data(drop_res_data),
      .drop_res_stamp(drop_res_stamp),
      .drop_res_stale(drop_res_stale),
      .drop_wb_action(drop_wb_action),
      .drop_wb_key(drop_wb_key),
      .drop_wb_data(drop_wb_data),
      .drop_wb_stamp(drop_wb_stamp),
      .proxy_kind(proxy_kind),
      .proxy_active(proxy_active),
      .proxy_key(proxy_key),
      .proxy_res_valid(proxy_res_valid),
      .proxy_res_hit(proxy_res_hit),
      .proxy_res_bank(proxy_res_bank),
      .proxy_res_way(proxy_res_way),
      .proxy_res_set(proxy_res_set),
      .proxy_res_live(proxy_res_live),
      .proxy_res_entry_valid(proxy_res_entry_valid),
      .proxy_res_error(proxy_res_error),
      .proxy_res_key(proxy_res_key),
      .proxy_res_data(proxy_res_data),
      .proxy_res_stamp(proxy_res_stamp),
      .proxy_wb_action(proxy_wb_action),
      .proxy_wb_key(proxy_wb_key),
      .proxy_wb_data(proxy_wb_data),
      .proxy_wb_stamp(proxy_wb_stamp),
      .node_kind(node_kind),
      .node_res_valid(node_res_valid),
      .node_res_hit(node_res_hit),
      .node_res_bank(node_res_bank),
      .node_res_way(node_res_way),
      .node_res_set(node_res_set),
      .node_res_entry_valid(node_res_entry_valid),
      .node_res_error(node_res_error),
      .node_res_key(node_res_key),
      .node_res_view(node_res_view),
      .node_res_prp_side(node_res_prp_side),
      .own_squash(own_squash),
      .done_valid(done_valid),
      .done(done),
      .admit_req_valid(admit_req_valid),
      .admit_req(admit_req),
      .admit_resp_valid(admit_resp_valid),
      .admit_accept(admit_accept),
      .admit_class(admit_class),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_data(commit_data),
      .dup_discard_a(dup_discard_a),
      .dup_discard_b(dup_discard_b),
      .same_lan_repeat(same_lan_repeat),
      .own_removed_a(own_removed_a),
      .own_removed_b(own_removed_b),
      .ring_repeat_a(ring_repeat_a),
      .ring_repeat_b(ring_repeat_b),
      .through_unicast(through_unicast),
      .ring_untagged_a(ring_untagged_a),
      .ring_untagged_b(ring_untagged_b),
      .tag_size_mismatch(tag_size_mismatch),
      .drop_eviction(drop_eviction),
      .proxy_eviction(proxy_eviction),
      .box_corrected(box_corrected),
      .box_uncorrectable(box_uncorrectable)
  );

  // RESET FIRST
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    if (first_cycle) assume (rst);
  end

  // DROP RESULT OF A FRAME
  // The result is taken where the late stages take it, and its outcome is
  // carried to the write-back of the same operation.
  localparam int LateResult = LateRead + ResultDelay;
  localparam int DropHold = DropWrite - 1 - LateRead;  // read cycle to write-back cycle
  localparam int WbDelay = DropHold - ResultDelay;  // result cycle to write-back cycle

  op_kind_e [ResultDelay-1:0] kind_at_read;
  logic                       frame_result;
  logic                       hsr;
  logic     [  DropDataW-1:0] port_bit;
  logic                       port_known;
  logic                       own_frame;

  always_ff @(posedge clk) kind_at_read <= {kind_at_read[ResultDelay-2:0], drop_kind};

  assign frame_result = drop_res_valid && kind_at_read[ResultDelay-1] == OP_FRAME;
  assign hsr = fields_at[LateResult].hsr;
  assign port_bit = DropDataW'(1) << fields_at[LateResult].src;
  assign port_known = (drop_res_data & port_bit) != '0;
  assign own_frame = u_late.own_frame;

  logic [WbDelay-1:0] hsr_frame_at;
  logic [WbDelay-1:0] join_at;
  logic [WbDelay-1:0] repeat_at;
  logic [WbDelay-1:0] own_at;
  logic [WbDelay-1:0][DropDataW-1:0] mask_at;
  coarse_t [WbDelay-1:0] stamp_at;

  always_ff @(posedge clk) begin
    if (rst) begin
      hsr_frame_at <= '0;
      join_at <= '0;
      repeat_at <= '0;
      own_at <= '0;
    end else begin
      hsr_frame_at <= {hsr_frame_at[WbDelay-2:0], frame_result && hsr};
      join_at <= {
        join_at[WbDelay-2:0], frame_result && hsr && drop_res_hit && !own_frame && !port_known
      };
      repeat_at <= {
        repeat_at[WbDelay-2:0], frame_result && hsr && drop_res_hit && !own_frame && port_known
      };
      own_at <= {own_at[WbDelay-2:0], frame_result && hsr && own_frame};
    end
  end

  always_ff @(posedge clk) begin
    mask_at  <= {mask_at[WbDelay-2:0], drop_res_data | port_bit};
    stamp_at <= {stamp_at[WbDelay-2:0], drop_res_stamp};
  end

  logic written;

  assign written = u_late.drop_active_at[DropHold-1];

  // PROPERTIES
  // a_hsr_keeps_entry is stated for simulation by the decision pipeline's bound
  // checker, the others by bnl_decide_drop_checker beside this file.
  always_ff @(posedge clk) begin
    if (!first_cycle && !rst) begin
      a_hsr_keeps_entry : assert (!hsr_frame_at[WbDelay-1] || drop_wb_action != WB_REMOVE);

      a_hsr_hit_joins :
      assert (!(join_at[WbDelay-1] && written) || (drop_wb_action == WB_WRITE
          && drop_wb_data == mask_at[WbDelay-1] && drop_wb_stamp == stamp_at[WbDelay-1]));

      a_ring_repeat_keeps : assert (!repeat_at[WbDelay-1] || drop_wb_action == WB_KEEP);

      a_own_frame_keeps : assert (!own_at[WbDelay-1] || drop_wb_action == WB_KEEP);
    end
  end

  // COVER
  always_ff @(posedge clk) begin
    if (!first_cycle && !rst) begin
      c_join_written : cover (join_at[WbDelay-1] && written && drop_wb_data == 3'b011);
      c_coupling_join : cover (join_at[WbDelay-1] && written && drop_wb_data == 3'b111);
      c_repeat : cover (repeat_at[WbDelay-1] && written);
      c_hsr_insert :
      cover (hsr_frame_at[WbDelay-1] && written && drop_wb_action == WB_WRITE
          && !join_at[WbDelay-1]);
    end
  end

endmodule
