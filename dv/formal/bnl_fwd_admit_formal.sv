// Formal harness: destination masks of the admission stage in every box mode.
module bnl_fwd_admit_formal
  import bnl_pkg::*;
  import bnl_fwd_rules_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst,
    input box_mode_e                                                  box_mode,
    input logic        [    MacW-1:0]                                 box_mac,
    input logic        [         3:0]                                 host_filter,
    input logic        [         7:0][    ClassW-1:0]                 pcp_class,
    input logic        [NumPorts-1:0][    ClassW-1:0]                 default_class,
    input class_t                                                     ptp_class,
    input logic        [NumPorts-1:0][           7:0][CellCountW-1:0] admit_threshold,
    input port_mask_t                                                 accepting,
    input cell_count_t [NumPorts-1:0][NumClasses-1:0]                 occupancy,
    input logic                                                       req_valid,
    input admit_req_t                                                 req
);

  // DESIGN UNDER PROOF
  /* verilator lint_off UNUSEDSIGNAL */  // outputs that no property here reads
  logic                            answered;
  port_mask_t                      drop;
  logic        [CellsInFrameW-1:0] resp_cells;
  admit_resp_t                     resp;  // its mask alone
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            resp_valid;

  bnl_fwd_admit u_admit (
      .clk             (clk),
      .rst             (rst),
      .box_mode        (box_mode),
      .box_mac         (box_mac),
      .pcp_class       (pcp_class),
      .default_class   (default_class),
      .ptp_class       (ptp_class),
      .admit_threshold (admit_threshold),
      .host_broadcast  (host_filter[FilterBroadcast]),
      .host_multicast  (host_filter[FilterMulticast]),
      .host_supervision(host_filter[FilterSupervision]),
      .host_promiscuous(host_filter[FilterPromiscuous]),
      .accepting       (accepting),
      .occupancy       (occupancy),
      .req_valid       (req_valid),
      .req             (req),
      .resp_valid      (resp_valid),
      .resp            (resp),
      .answered        (answered),
      .drop            (drop),
      .resp_cells      (resp_cells)
  );

  // RESET FIRST
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    if (first_cycle) assume (rst);
  end

  // REQUEST AS STAGE ONE SAW IT
  admit_req_t [AdmitLatency-1:0]           asked_pipe;
  box_mode_e  [AdmitLatency-1:0]           mode_pipe;
  logic       [AdmitLatency-1:0][MacW-1:0] mac_pipe;
  logic       [AdmitLatency-1:0][     3:0] filter_pipe;

  always_ff @(posedge clk) begin
    asked_pipe  <= {asked_pipe[AdmitLatency-2:0], req};
    mode_pipe   <= {mode_pipe[AdmitLatency-2:0], box_mode};
    mac_pipe    <= {mac_pipe[AdmitLatency-2:0], box_mac};
    filter_pipe <= {filter_pipe[AdmitLatency-2:0], host_filter};
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the fields of the rules are read
  admit_req_t            asked;
  /* verilator lint_on UNUSEDSIGNAL */
  box_mode_e             asked_mode;
  logic       [MacW-1:0] asked_mac;
  logic       [     3:0] asked_filter;
  port_mask_t            dest;
  logic                  asked_ring;
  logic                  asked_hsr;
  logic                  asked_coupling;
  logic                  tagged_ring;

  assign asked = asked_pipe[AdmitLatency-1];
  assign asked_mode = mode_pipe[AdmitLatency-1];
  assign asked_mac = mac_pipe[AdmitLatency-1];
  assign asked_filter = filter_pipe[AdmitLatency-1];
  assign dest = resp.dest;
  assign asked_ring = asked.src == PORT_LAN_A || asked.src == PORT_LAN_B;
  assign asked_hsr = mode_is_hsr(asked_mode);
  assign asked_coupling = mode_is_coupling(asked_mode);
  assign tagged_ring = asked_hsr && asked_ring && asked.hsr_tagged;

  // PROPERTIES
  // The bound checker bnl_fwd_admit_checker states the first ten as concurrent
  // assertions of the same name. The whole rules of PRP mode and the HSR modes
  // are stated for simulation in bnl_fwd_admit_rules_checker beside this file.
  always_ff @(posedge clk) begin
    if (!first_cycle && resp_valid) begin
      a_dest_not_source : assert (!dest[asked.src]);

      a_own_frame_removed : assert (!(tagged_ring && asked.own_frame) || dest == '0);

      a_ring_repeat_stopped : assert (!(tagged_ring && asked.ring_repeat) || dest == '0);

      a_untagged_ring_host_only :
      assert (!(asked_hsr && asked_ring && !asked.hsr_tagged)
          || dest == ((asked.dst_mac == asked_mac) ? MaskHost : '0));

      a_ring_supervision_not_interlink :
      assert (!(tagged_ring && asked.supervision) || !dest[PORT_INTERLINK]);

      a_own_net_not_interlink :
      assert (!(tagged_ring && asked_coupling && asked.own_net) || !dest[PORT_INTERLINK]);

      a_ring_through_one_way :
      assert (!(tagged_ring && asked.discard && !asked.ptp_event) || (dest & ~MaskLans) == '0);

      a_through_unicast_not_interlink :
      assert (!(tagged_ring && asked.dst_ring_node && !asked.dst_proxied && !asked.dst_mac[MacW-8])
          || !dest[PORT_INTERLINK]);

      a_host_supervision_mask :
      assert (!(asked_hsr && asked.src == PORT_HOST && asked.supervision && !asked.discard)
          || dest == (asked.host_dest_mask & ~MaskHost));

      a_coupling_host_interlink :
      assert (!(asked_coupling && asked.src == PORT_HOST && !asked.supervision && !asked.discard
          && (asked.host_dest_mask & MaskLans) != '0) || dest[PORT_INTERLINK]);

      a_prp_rules : assert (asked_hsr || dest == prp_dest(asked, asked_mac, asked_filter));

      a_hsr_rules :
      assert (!asked_hsr || dest == hsr_dest(asked, asked_coupling, asked_mac, asked_filter));
    end
  end

  // COVER
  always_ff @(posedge clk) begin
    if (!first_cycle && resp_valid) begin
      c_prp_lan_to_interlink : cover (!asked_hsr && asked_ring && dest[PORT_INTERLINK]);
      c_ring_onward_and_interlink :
      cover (tagged_ring && dest[PORT_INTERLINK] && (dest & MaskLans) != '0);
      c_ring_other_direction : cover (tagged_ring && asked.discard && (dest & MaskLans) != '0);
      c_coupling_host_interlink :
      cover (asked_coupling && asked.src == PORT_HOST
          && !asked.host_dest_mask[PORT_INTERLINK] && dest[PORT_INTERLINK]);
      c_coupling_through :
      cover (tagged_ring && asked_coupling && asked.dst_ring_node && !asked.discard
          && !asked.own_net && !dest[PORT_INTERLINK] && (dest & MaskLans) != '0);
      c_san_to_ring :
      cover (asked_hsr && asked.src == PORT_INTERLINK && dest == (MaskLans | MaskHost));
    end
  end

endmodule
