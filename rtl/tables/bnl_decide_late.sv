// Late decision stages: drop outcome, send sequence, admission, commit and table responses.
module bnl_decide_late
  import bnl_pkg::*;
  import bnl_tables_pkg::*;
(
    input logic    clk,
    input logic    rst,
    input logic    power_up,  // clears the box counter
    input coarse_t now_node,
    input coarse_t now_drop,
    input coarse_t ring_hold,
    input logic coupling,  // HSR-PRP-A or HSR-PRP-B

    // RECORD STORE
    output logic                        credit,
    input  logic                        store_write,
    input  logic       [RecordTagW-1:0] store_tag,
    input  frame_rec_t                  rec,

    // SLOT PIPELINE
    input logic        [PipeDepth-1:0] frame_at,
    input slot_frame_t [PipeDepth-1:0] fields_at,
    /* verilator lint_off UNUSEDSIGNAL */  // node entries and indexes are used elsewhere
    input table_req_t                  treq,
    /* verilator lint_on UNUSEDSIGNAL */

    // DROP TABLE
    input  op_kind_e                    drop_kind,             // on the read cycle
    input  logic                        drop_active,
    input  logic        [ DropKeyW-1:0] drop_key,
    input  coarse_t                     drop_stamp,            // on the read cycle
    input  logic                        drop_res_valid,
    input  logic                        drop_res_hit,
    input  table_bank_t                 drop_res_bank,
    input  table_way_t                  drop_res_way,
    input  logic        [ DropSetW-1:0] drop_res_set,
    input  logic                        drop_res_live,
    input  logic                        drop_res_entry_valid,
    input  logic                        drop_res_error,
    input  logic        [ DropKeyW-1:0] drop_res_key,
    input  logic        [DropDataW-1:0] drop_res_data,
    input  coarse_t                     drop_res_stamp,
    input  logic                        drop_res_stale,
    output wb_action_e                  drop_wb_action,
    output logic        [ DropKeyW-1:0] drop_wb_key,
    output logic        [DropDataW-1:0] drop_wb_data,
    output coarse_t                     drop_wb_stamp,

    // PROXY TABLE
    input  op_kind_e                     proxy_kind,             // on the read cycle
    input  logic                         proxy_active,
    input  logic        [ ProxyKeyW-1:0] proxy_key,
    input  logic                         proxy_res_valid,
    input  logic                         proxy_res_hit,
    input  table_bank_t                  proxy_res_bank,
    input  table_way_t                   proxy_res_way,
    input  logic        [ ProxySetW-1:0] proxy_res_set,
    input  logic                         proxy_res_live,
    input  logic                         proxy_res_entry_valid,
    input  logic                         proxy_res_error,
    input  logic        [ ProxyKeyW-1:0] proxy_res_key,
    input  logic        [ProxyDataW-1:0] proxy_res_data,
    input  coarse_t                      proxy_res_stamp,
    output wb_action_e                   proxy_wb_action,
    output logic        [ ProxyKeyW-1:0] proxy_wb_key,
    output logic        [ProxyDataW-1:0] proxy_wb_data,
    output coarse_t                      proxy_wb_stamp,

    // NODE TABLE RESULT FOR TABLE REQUESTS
    input op_kind_e                        node_kind,             // on the result cycle
    input logic                            node_res_valid,
    input logic                            node_res_hit,
    input table_bank_t                     node_res_bank,
    input table_way_t                      node_res_way,
    input logic        [     NodeSetW-1:0] node_res_set,
    input logic                            node_res_entry_valid,
    input logic                            node_res_error,
    input logic        [     NodeKeyW-1:0] node_res_key,
    input logic        [NodeViewDataW-1:0] node_res_view,
    input logic                            node_res_prp_side,

    // PROBE RESULT: THE FRAME IS THE BOX'S OWN, AT THE NODE WRITE-BACK STAGE
    output logic own_squash,

    // TABLE RESPONSE
    output logic        done_valid,
    output table_resp_t done,

    // ADMISSION
    output logic       admit_req_valid,
    output admit_req_t admit_req,
    input  logic       admit_resp_valid,
    input  port_mask_t admit_accept,
    input  class_t     admit_class,

    // COMMIT
    output logic    commit_valid,
    input  logic    commit_ready,
    output commit_t commit_data,

    // EVENTS
    output logic dup_discard_a,
    output logic dup_discard_b,
    output logic same_lan_repeat,
    output logic own_removed_a,
    output logic own_removed_b,
    output logic ring_repeat_a,
    output logic ring_repeat_b,
    output logic through_unicast,
    output logic ring_untagged_a,
    output logic ring_untagged_b,
    output logic tag_size_mismatch,
    output logic drop_eviction,
    output logic proxy_eviction,
    output logic box_corrected,
    output logic box_uncorrectable
);

  localparam int LateResult = LateRead + ResultDelay;
  localparam int StoreReadAdmit = AdmitRequest - 2;
  localparam int StoreReadCommit = CommitStage - 2;
  localparam int DropWbStage = DropWrite - 1;
  localparam int ProxyWbStage = ProxyWrite - 1;
  localparam int DropHold = DropWbStage - LateRead;  // read cycle to write-back cycle
  localparam int ProxyHold = ProxyWbStage - LateRead;
  localparam int BoxCodeW = secded_code_w(SeqW);
  localparam int DropTimeLsb = 80;
  localparam int DropMaskLsb = 72;
  localparam int NodeResult = NodeRead + ResultDelay;
  localparam int NodeWbStage = NodeWrite - 1;
  localparam int ProbeNodeStage = NodeResult + 1;
  localparam int ProxySeenLsb = 64;

  // OPERATION CONTEXT TO THE WRITE-BACK
  op_kind_e [DropHold-1:0] drop_kind_at;
  logic [DropHold-1:0][DropKeyW-1:0] drop_key_at;
  coarse_t [DropHold-1:0] drop_stamp_at;
  logic [DropHold-1:0] drop_active_at;
  op_kind_e [ProxyHold-1:0] proxy_kind_at;
  logic [ResultDelay-1:0][ProxyKeyW-1:0] proxy_key_at;
  logic [ProxyHold-1:0] proxy_active_at;

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_active_at  <= '0;
      proxy_active_at <= '0;
    end else begin
      drop_active_at  <= {drop_active_at[DropHold-2:0], drop_active};
      proxy_active_at <= {proxy_active_at[ProxyHold-2:0], proxy_active};
    end
  end

  always_ff @(posedge clk) begin
    drop_kind_at  <= {drop_kind_at[DropHold-2:0], drop_kind};
    drop_key_at   <= {drop_key_at[DropHold-2:0], drop_key};
    drop_stamp_at <= {drop_stamp_at[DropHold-2:0], drop_stamp};
    proxy_kind_at <= {proxy_kind_at[ProxyHold-2:0], proxy_kind};
    proxy_key_at  <= {proxy_key_at[ResultDelay-2:0], proxy_key};
  end

  // RECORD STORE
  // Admission and commit read it on cycles of opposite parity.
  frame_rec_t store_data;
  logic store_read;
  logic [RecordTagW-1:0] store_read_tag;

  assign store_read = frame_at[StoreReadAdmit] || frame_at[StoreReadCommit];
  assign store_read_tag = frame_at[StoreReadAdmit] ? fields_at[StoreReadAdmit].tag
                                                   : fields_at[StoreReadCommit].tag;

  bnl_ram_1r1w #(
      .Width($bits(frame_rec_t)),
      .Depth(RecordSlots)
  ) u_store (
      .clk    (clk),
      .rd_en  (store_read),
      .rd_addr(store_read_tag),
      .rd_data(store_data),
      .wr_en  (store_write),
      .wr_addr(store_tag),
      .wr_data(rec)
  );

  // PROBE RESULTS
  // A ring frame's slot issues ProbeGap slots after its probe, and the next
  // probe at least one slot after the frame, so each register holds the
  // probe's answer from before the frame's stage that takes it until after.
  logic probe_ring_node;  // destination in the node table, not PRP-side in a coupling mode
  logic probe_proxy_hit;  // source in the proxy table
  logic [LateResult-ProbeNodeStage-1:0] dst_node_q;
  logic [LateResult-NodeWbStage-1:0] own_proxy_q;

  always_ff @(posedge clk) begin
    if (node_res_valid && node_kind == OP_PROBE) begin
      probe_ring_node <= node_res_hit && !(coupling && node_res_prp_side);
    end
    if (proxy_res_valid && proxy_kind_at[ResultDelay-1] == OP_PROBE) begin
      probe_proxy_hit <= proxy_res_hit;
    end
    dst_node_q  <= {dst_node_q[LateResult-ProbeNodeStage-2:0], probe_ring_node};
    own_proxy_q <= {own_proxy_q[LateResult-NodeWbStage-2:0], own_squash};
  end

  assign own_squash = frame_at[NodeWbStage] && fields_at[NodeWbStage].ring_tagged
      && !fields_at[NodeWbStage].own_early && probe_proxy_hit;

  // DROP OUTCOME
  // PRP entries hold the first copy's LAN bit, HSR entries every port the
  // frame has arrived on.
  /* verilator lint_off UNUSEDSIGNAL */  // the node stage reads the rest
  slot_frame_t late_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  port_e drop_src;
  logic [DropDataW-1:0] port_bit;
  logic drop_frame;
  logic drop_table;
  logic discard;
  logic other_lan;
  logic own_frame;
  logic ring_repeat;
  logic dst_proxied;
  logic dst_ring_node;

  assign late_fields = fields_at[LateResult];
  assign drop_src = late_fields.src;
  assign port_bit = DropDataW'(1) << drop_src;
  assign drop_frame = drop_res_valid && drop_kind_at[ResultDelay-1] == OP_FRAME;
  assign drop_table = drop_res_valid && drop_kind_at[ResultDelay-1] == OP_TABLE;
  assign other_lan = (drop_res_data & port_bit) == '0;
  assign own_frame = late_fields.ring_tagged
      && (late_fields.own_early || own_proxy_q[LateResult-NodeWbStage-1]);
  assign discard = drop_frame && drop_res_hit && !own_frame;
  assign ring_repeat = discard && late_fields.ring_tagged && !other_lan;
  assign dst_proxied = late_fields.ring_tagged && !own_frame && late_fields.unicast_dst
      && proxy_res_hit;
  assign dst_ring_node = late_fields.ring_tagged && !own_frame && late_fields.unicast_dst
      && !proxy_res_hit && dst_node_q[LateResult-ProbeNodeStage-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      dup_discard_a     <= 1'b0;
      dup_discard_b     <= 1'b0;
      same_lan_repeat   <= 1'b0;
      own_removed_a     <= 1'b0;
      own_removed_b     <= 1'b0;
      ring_repeat_a     <= 1'b0;
      ring_repeat_b     <= 1'b0;
      through_unicast   <= 1'b0;
      ring_untagged_a   <= 1'b0;
      ring_untagged_b   <= 1'b0;
      tag_size_mismatch <= 1'b0;
    end else begin
      // PTP event copies are delivered, so only their repeats count.
      dup_discard_a <= discard && other_lan && drop_src == PORT_LAN_A
          && !(late_fields.hsr && late_fields.ptp_event);
      dup_discard_b <= discard && other_lan && drop_src == PORT_LAN_B
          && !(late_fields.hsr && late_fields.ptp_event);
      same_lan_repeat <= discard && !other_lan && !late_fields.hsr;
      own_removed_a <= frame_at[LateResult] && own_frame && drop_src == PORT_LAN_A;
      own_removed_b <= frame_at[LateResult] && own_frame && drop_src == PORT_LAN_B;
      ring_repeat_a <= ring_repeat && drop_src == PORT_LAN_A;
      ring_repeat_b <= ring_repeat && drop_src == PORT_LAN_B;
      through_unicast <= drop_frame && !drop_res_hit && !own_frame && dst_ring_node
          && !late_fields.own_net;
      ring_untagged_a <= frame_at[LateResult] && late_fields.ring_untagged
          && drop_src == PORT_LAN_A;
      ring_untagged_b <= frame_at[LateResult] && late_fields.ring_untagged
          && drop_src == PORT_LAN_B;
      tag_size_mismatch <= frame_at[LateResult] && late_fields.tag_mismatch;
    end
  end

  // Miss, join or remove decision waits for the admission answer.
  logic [AdmitLatency:0] miss_at;
  logic [AdmitLatency:0] remove_at;
  logic [AdmitLatency:0] join_at;  // HSR: a later copy adds its port to the mask
  logic [AdmitLatency:0] hsr_at;
  logic [AdmitLatency:0] host_gate_at;  // HSR port 2 frame: the host decides the insert
  logic [AdmitLatency:0] victim_live_at;
  logic [AdmitLatency:0] victim_quiet_at;  // an older entry of the node from this LAN
  logic [AdmitLatency:0][DropDataW-1:0] mask_at;
  coarse_t [AdmitLatency:0] first_stamp_at;
  coarse_t victim_age;
  logic victim_young;
  logic victim_young_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      miss_at   <= '0;
      remove_at <= '0;
      join_at   <= '0;
    end else begin
      miss_at   <= {miss_at[AdmitLatency-1:0], drop_frame && !drop_res_hit && !own_frame};
      remove_at <= {remove_at[AdmitLatency-1:0], discard && other_lan && !late_fields.hsr};
      join_at   <= {join_at[AdmitLatency-1:0], discard && other_lan && late_fields.hsr};
    end
  end

  always_ff @(posedge clk) begin
    victim_live_at <= {victim_live_at[AdmitLatency-1:0], drop_res_live};
    victim_quiet_at <= {victim_quiet_at[AdmitLatency-1:0], drop_res_stale && !other_lan};
    hsr_at <= {hsr_at[AdmitLatency-1:0], late_fields.hsr};
    host_gate_at <= {host_gate_at[AdmitLatency-1:0], late_fields.hsr && drop_src == PORT_INTERLINK};
    mask_at <= {mask_at[AdmitLatency-1:0], (drop_res_hit ? drop_res_data : '0) | port_bit};
    first_stamp_at <= {first_stamp_at[AdmitLatency-1:0], drop_res_stamp};
    victim_age <= now_drop - drop_res_stamp;
    victim_young <= victim_age < ring_hold;
    victim_young_q <= victim_young;
  end

  logic insert;
  logic hsr_eviction;
  logic prp_eviction;
  wb_action_e drop_decided;
  logic [DropDataW-1:0] drop_decided_mask;
  logic drop_decided_join;
  coarse_t drop_decided_stamp;
  wb_action_e drop_frame_action;
  logic [DropDataW-1:0] drop_frame_mask;
  logic drop_frame_join;
  coarse_t drop_frame_stamp;

  // A port 2 frame goes to the ring whatever the table says, so only the
  // host's answer may insert. Otherwise a refused port 2 copy would make the
  // partner's ring copy a duplicate and the host would never get the frame.
  assign insert = miss_at[AdmitLatency] && admit_resp_valid
      && (host_gate_at[AdmitLatency] ? admit_accept[PORT_HOST] : admit_accept != '0);
  assign hsr_eviction = victim_live_at[AdmitLatency] && victim_young_q;
  assign prp_eviction = victim_live_at[AdmitLatency] && !victim_quiet_at[AdmitLatency];

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_eviction <= 1'b0;
    end else begin
      drop_eviction <= insert && (hsr_at[AdmitLatency] ? hsr_eviction : prp_eviction);
    end
  end

  // Two registers from the decision to the write-back. A joining copy keeps
  // the entry's first time, so the entry ages from the first copy.
  always_ff @(posedge clk) begin
    if (insert || join_at[AdmitLatency]) drop_decided <= WB_WRITE;
    else if (remove_at[AdmitLatency]) drop_decided <= WB_REMOVE;
    else drop_decided <= WB_KEEP;
    drop_decided_mask  <= mask_at[AdmitLatency];
    drop_decided_join  <= join_at[AdmitLatency];
    drop_decided_stamp <= first_stamp_at[AdmitLatency];
    drop_frame_action  <= drop_decided;
    drop_frame_mask    <= drop_decided_mask;
    drop_frame_join    <= drop_decided_join;
    drop_frame_stamp   <= drop_decided_stamp;
  end

  drop_key_t request_key;

  assign request_key = '{
          wrap: treq.entry[MacW+SeqW+:WrapW],
          mac: treq.entry[MacW-1:0],
          seq: treq.entry[MacW+:SeqW]
      };

  always_comb begin
    drop_wb_key   = drop_key_at[DropHold-1];
    drop_wb_data  = drop_frame_mask;
    drop_wb_stamp = drop_frame_join ? drop_frame_stamp : drop_stamp_at[DropHold-1];
    unique case (drop_kind_at[DropHold-1])
      OP_FRAME: drop_wb_action = drop_frame_action;
      OP_TABLE: begin
        drop_wb_key   = request_key;
        drop_wb_data  = treq.entry[DropMaskLsb+:DropDataW];
        drop_wb_stamp = treq.entry[DropTimeLsb+:CoarseW];
        if (treq.op == TABLE_OP_WRITE) drop_wb_action = WB_WRITE;
        else if (treq.op == TABLE_OP_INVALIDATE) drop_wb_action = WB_REMOVE;
        else drop_wb_action = WB_KEEP;
      end
      default:  drop_wb_action = WB_SCRUB;
    endcase
    if (!drop_active_at[DropHold-1]) drop_wb_action = WB_KEEP;
  end

  // SEND SEQUENCE
  logic proxy_frame;
  logic proxy_table;
  logic in_place;  // a live or expired entry of the source is still in the table
  logic [SeqW-1:0] proxy_next;
  logic use_box;

  assign use_box = fields_at[LateResult].use_box;
  assign proxy_frame = proxy_res_valid && proxy_kind_at[ResultDelay-1] == OP_FRAME;
  assign proxy_table = proxy_res_valid && proxy_kind_at[ResultDelay-1] == OP_TABLE;
  assign in_place = proxy_res_entry_valid && proxy_res_key == proxy_key_at[ResultDelay-1];
  assign proxy_next = proxy_res_data + SeqW'(1);

  // Box counter, kept as a code word.
  logic [BoxCodeW-1:0] box_code;
  logic [BoxCodeW-1:0] box_code_next;
  logic [SeqW-1:0] box_value;
  logic [SeqW-1:0] box_value_q;
  logic box_take;
  logic box_single;
  logic box_double;

  assign box_take = frame_at[LateResult] && use_box;

  bnl_secded_dec #(
      .DataW(SeqW)
  ) u_box_dec (
      .code        (box_code),
      .data        (box_value),
      .single_error(box_single),
      .double_error(box_double)
  );

  bnl_secded_enc #(
      .DataW(SeqW)
  ) u_box_enc (
      .data(box_value_q + SeqW'(1)),
      .code(box_code_next)
  );

  always_ff @(posedge clk) begin
    if (power_up) begin
      box_code <= '0;
    end else if (box_take && !rst) begin
      box_code <= box_code_next;
    end
  end

  always_ff @(posedge clk) begin
    box_value_q <= box_value;
  end

  // The counter is rewritten corrected at its next use.
  always_ff @(posedge clk) begin
    if (rst) begin
      box_corrected     <= 1'b0;
      box_uncorrectable <= 1'b0;
    end else begin
      box_corrected     <= box_take && box_single;
      box_uncorrectable <= box_take && box_double;
    end
  end

  logic [2:0][SeqW-1:0] send_seq_at;
  logic proxy_in_place_q;
  logic [SeqW-1:0] proxy_next_q;
  logic [ProxyKeyW-1:0] proxy_key_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      proxy_eviction <= 1'b0;
    end else begin
      proxy_eviction <= proxy_frame && !in_place && proxy_res_live && late_fields.use_proxy;
    end
  end

  always_ff @(posedge clk) begin
    send_seq_at[0] <= use_box ? box_value_q : (in_place ? proxy_res_data : '0);
    send_seq_at[1] <= send_seq_at[0];
    send_seq_at[2] <= send_seq_at[1];
    proxy_in_place_q <= in_place;
    proxy_next_q <= proxy_next;
    proxy_key_q <= proxy_key_at[ResultDelay-1];
  end

  always_comb begin
    proxy_wb_key   = proxy_key_q;
    proxy_wb_data  = proxy_in_place_q ? proxy_next_q : SeqW'(1);
    proxy_wb_stamp = now_node;
    unique case (proxy_kind_at[ProxyHold-1])
      OP_FRAME: proxy_wb_action = fields_at[ProxyWbStage].use_proxy ? WB_WRITE : WB_KEEP;
      OP_PROBE: proxy_wb_action = WB_KEEP;
      OP_TABLE: begin
        proxy_wb_key   = treq.entry[MacW-1:0];
        proxy_wb_data  = treq.entry[MacW+:SeqW];
        proxy_wb_stamp = treq.entry[ProxySeenLsb+:CoarseW];
        if (treq.op == TABLE_OP_WRITE) proxy_wb_action = WB_WRITE;
        else if (treq.op == TABLE_OP_INVALIDATE) proxy_wb_action = WB_REMOVE;
        else proxy_wb_action = WB_KEEP;
      end
      default:  proxy_wb_action = WB_SCRUB;
    endcase
    if (!proxy_active_at[ProxyHold-1]) proxy_wb_action = WB_KEEP;
  end

  // ADMISSION
  always_ff @(posedge clk) begin
    if (rst) begin
      admit_req_valid <= 1'b0;
    end else begin
      admit_req_valid <= frame_at[LateResult];
    end
  end

  always_ff @(posedge clk) begin
    admit_req.src <= store_data.src;
    admit_req.dst_mac <= store_data.parse.dst_mac;
    admit_req.pcp <= store_data.parse.pcp;
    admit_req.vlan_tagged <= store_data.parse.vlan_tags != '0;
    admit_req.ptp_event <= store_data.parse.ptp_event;
    admit_req.supervision <= store_data.parse.supervision;
    admit_req.discard <= discard || own_frame;
    admit_req.host_dest_mask <= store_data.host_dest_mask;
    admit_req.num_cells <= store_data.num_cells;
    admit_req.hsr_tagged <= late_fields.ring_tagged;
    admit_req.own_frame <= own_frame;
    admit_req.ring_repeat <= ring_repeat;
    admit_req.dst_proxied <= dst_proxied;
    admit_req.dst_ring_node <= dst_ring_node;
    admit_req.own_net <= late_fields.own_net;
  end

  // COMMIT
  localparam int CountW = $clog2(RecordSlots + 1);

  commit_t built;
  logic push;
  logic pop;
  logic empty;
  logic [CountW-1:0] in_flight;

  assign push = frame_at[CommitStage-1];

  always_comb begin
    built.handle = store_data.handle;
    built.owed = admit_accept;
    built.desc.cells = store_data.cells;
    built.desc.num_cells = store_data.num_cells;
    built.desc.length = store_data.length;
    built.desc.src = store_data.src;
    built.desc.tclass = admit_class;
    built.desc.seq = fields_at[CommitStage-1].own_seq ? store_data.parse.seq : send_seq_at[2];
    built.desc.ingress_time = store_data.ingress_time;
    built.desc.vlan_tags = store_data.parse.vlan_tags;
    built.desc.trailer_valid = store_data.parse.trailer_valid;
    built.desc.ptp_event = store_data.parse.ptp_event;
    built.desc.corr_offset = store_data.parse.corr_offset;
    built.desc.supervision = store_data.parse.supervision;
    built.desc.hsr_tagged = fields_at[CommitStage-1].ring_tagged;
    built.desc.net_id = fields_at[CommitStage-1].net_id;
    built.desc.lan_bit = fields_at[CommitStage-1].lan_bit;
  end

  bnl_decide_fifo #(
      .Width($bits(commit_t)),
      .Depth(RecordSlots)
  ) u_commit_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (push),
      .push_data(built),
      .pop      (pop),
      .head     (commit_data),
      .empty    (empty)
  );

  // The queue empties only at the edge that samples the reset, so the offer is
  // held off while rst is asserted. A reset of one cycle would otherwise offer
  // a commit and withdraw it untaken.
  assign commit_valid = !empty && !rst;
  assign pop = commit_valid && commit_ready;

  // Records from the store write until their commit leaves the queue.
  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CountW'(store_write) - CountW'(pop);
    end
  end

  assign credit = in_flight < CountW'(RecordSlots);

  // TABLE RESPONSES
  logic node_table;

  assign node_table = node_res_valid && node_kind == OP_TABLE;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= node_table || drop_table || proxy_table;
    end
  end

  always_ff @(posedge clk) begin
    done <= '0;
    if (node_table) begin
      done.found <= (treq.op == TABLE_OP_SEARCH) ? node_res_hit : node_res_entry_valid;
      done.error <= node_res_error;
      done.index <= TableIndexW'({node_res_set, node_res_bank, node_res_way});
      done.entry <= {node_res_view, node_res_key};
    end else if (drop_table) begin
      done.found <= (treq.op == TABLE_OP_SEARCH) ? drop_res_hit : drop_res_entry_valid;
      done.error <= drop_res_error;
      done.index <= TableIndexW'({drop_res_set, drop_res_bank, drop_res_way});
      done.entry[MacW-1:0] <= drop_res_key[SeqW+:MacW];
      done.entry[MacW+:SeqW] <= drop_res_key[SeqW-1:0];
      done.entry[MacW+SeqW+:WrapW] <= drop_res_key[DropKeyW-1-:WrapW];
      done.entry[DropMaskLsb+:DropDataW] <= drop_res_data;
      done.entry[DropTimeLsb+:CoarseW] <= drop_res_stamp;
    end else if (proxy_table) begin
      done.found <= (treq.op == TABLE_OP_SEARCH) ? proxy_res_hit : proxy_res_entry_valid;
      done.error <= proxy_res_error;
      done.index <= TableIndexW'({proxy_res_set, proxy_res_bank, proxy_res_way});
      done.entry[MacW-1:0] <= proxy_res_key;
      done.entry[MacW+:SeqW] <= proxy_res_data;
      done.entry[ProxySeenLsb+:CoarseW] <= proxy_res_stamp;
    end
  end

endmodule
