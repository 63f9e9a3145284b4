// Destination rules, traffic class and per-port admission of one frame.
module bnl_fwd_admit
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input box_mode_e box_mode,
    input logic [MacW-1:0] box_mac,
    input logic [7:0][ClassW-1:0] pcp_class,
    input logic [NumPorts-1:0][ClassW-1:0] default_class,
    input class_t ptp_class,
    input logic [NumPorts-1:0][7:0][CellCountW-1:0] admit_threshold,
    input logic host_broadcast,
    input logic host_multicast,
    input logic host_supervision,
    input logic host_promiscuous,
    input port_mask_t accepting,
    input cell_count_t [NumPorts-1:0][NumClasses-1:0] occupancy,

    // REQUEST AND ANSWER
    input  logic        req_valid,
    input  admit_req_t  req,
    output logic        resp_valid,
    output admit_resp_t resp,

    // ADMITTED CELLS AND DROPS
    output logic                           answered,   // resp_valid without the reset mask
    output port_mask_t                     drop,
    output logic       [CellsInFrameW-1:0] resp_cells
);

  localparam logic [MacW-1:0] BroadcastMac = '1;
  localparam int GroupBit = MacW - 8;  // first octet, least significant bit
  localparam int SumW = CellCountW + 1;
  localparam int ClassIndexW = (NumClasses > 1) ? $clog2(NumClasses) : 1;

  // DESTINATION AND CLASS
  logic       lan_source;
  logic       box_address;
  logic       broadcast;
  logic       multicast;
  logic       host_wanted;
  port_mask_t rule_dest;
  class_t     raw_class;
  class_t     rule_class;

  assign lan_source = (req.src == PORT_LAN_A) || (req.src == PORT_LAN_B);
  assign box_address = req.dst_mac == box_mac;
  assign broadcast = req.dst_mac == BroadcastMac;
  assign multicast = req.dst_mac[GroupBit] && !broadcast;
  assign host_wanted = box_address || (broadcast && host_broadcast)
      || (multicast && host_multicast) || host_promiscuous;

  always_comb begin
    rule_dest = '0;
    unique case (req.src)
      PORT_LAN_A, PORT_LAN_B: begin
        if (req.supervision) begin
          rule_dest[PORT_HOST] = host_supervision;
        end else begin
          rule_dest[PORT_INTERLINK] = 1'b1;
          rule_dest[PORT_HOST] = host_wanted;
        end
      end
      PORT_INTERLINK: begin
        rule_dest = MaskLans;
        rule_dest[PORT_HOST] = host_wanted;
      end
      default: begin
        rule_dest = req.host_dest_mask;
        rule_dest[PORT_HOST] = 1'b0;
      end
    endcase
  end

  // RING MODES
  // A tagged ring frame that is neither the box's own nor a repeat goes on to
  // the other ring port, even when the drop table has seen it, because the
  // next node may not have. Only its first copy is delivered.
  logic       hsr_mode;
  logic       coupling;
  logic       group;
  logic       deliverable;
  logic       ring_onward;
  logic       interlink_wanted;
  port_mask_t other_ring;
  port_mask_t ring_dest;

  assign hsr_mode = mode_is_hsr(box_mode);
  assign coupling = mode_is_coupling(box_mode);
  assign group = req.dst_mac[GroupBit];
  assign deliverable = !req.discard || req.ptp_event;
  assign ring_onward = !(box_address || req.dst_proxied);
  assign interlink_wanted = (group || req.dst_proxied || !(req.dst_ring_node || box_address))
      && !(coupling && req.own_net);
  assign other_ring = (req.src == PORT_LAN_A) ? port_mask_t'(1 << PORT_LAN_B)
                                              : port_mask_t'(1 << PORT_LAN_A);

  always_comb begin
    ring_dest = '0;
    unique case (req.src)
      PORT_LAN_A, PORT_LAN_B: begin
        if (!req.hsr_tagged) begin
          ring_dest[PORT_HOST] = box_address;
        end else if (!req.own_frame && !req.ring_repeat) begin
          if (ring_onward) ring_dest = other_ring;
          if (deliverable && req.supervision) begin
            ring_dest[PORT_HOST] = host_supervision;
          end else if (deliverable) begin
            ring_dest[PORT_INTERLINK] = interlink_wanted;
            ring_dest[PORT_HOST] = host_wanted;
          end
        end
      end
      PORT_INTERLINK: begin
        ring_dest = MaskLans;
        ring_dest[PORT_HOST] = host_wanted && deliverable;
      end
      default: begin
        // In the coupling modes the box is a node of the PRP network as well,
        // so its own frames reach port 2 beside the ring.
        if (!req.discard) ring_dest = req.host_dest_mask;
        ring_dest[PORT_HOST] = 1'b0;
        if (coupling && !req.supervision && (req.host_dest_mask & MaskLans) != '0) begin
          ring_dest[PORT_INTERLINK] = !req.discard;
        end
      end
    endcase
  end

  // Supervision frames on the host channel come from the supervision engine
  // and take the highest class.
  always_comb begin
    if (req.ptp_event) begin
      raw_class = ptp_class;
    end else if (req.supervision && req.src == PORT_HOST) begin
      raw_class = class_t'(NumClasses - 1);
    end else if (req.vlan_tagged) begin
      raw_class = pcp_class[req.pcp];
    end else begin
      raw_class = default_class[req.src];
    end
  end

  if (NumClasses == 2 ** ClassW) begin : g_full_classes
    assign rule_class = raw_class;
  end else begin : g_clamp_class
    assign rule_class = (raw_class > class_t'(NumClasses - 1)) ? class_t'(NumClasses - 1) : raw_class;
  end

  // STAGE ONE
  logic                           decide_valid;
  port_mask_t                     decide_dest;
  class_t                         decide_class;
  logic       [CellsInFrameW-1:0] decide_cells;

  always_ff @(posedge clk) begin
    if (rst) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      // PTP event copies from the LANs are exempt from duplicate discard.
      if (hsr_mode) decide_dest <= ring_dest;
      else decide_dest <= (req.discard && !(lan_source && req.ptp_event)) ? '0 : rule_dest;
      decide_class <= rule_class;
      decide_cells <= req.num_cells;
    end
  end

  // THRESHOLD COMPARE
  port_mask_t fits;

  for (genvar p = 0; p < NumPorts; p++) begin : g_fit
    logic        [SumW-1:0] wanted_cells;
    cell_count_t            threshold;

    assign wanted_cells = SumW'(occupancy[p][decide_class[ClassIndexW-1:0]]) + SumW'(decide_cells);
    assign threshold = admit_threshold[p][decide_class];
    assign fits[p] = wanted_cells <= SumW'(threshold);
  end

  // ANSWER
  always_ff @(posedge clk) begin
    if (rst) begin
      answered <= 1'b0;
    end else begin
      answered <= decide_valid;
    end
  end

  assign resp_valid = answered && !rst;

  always_ff @(posedge clk) begin
    if (decide_valid) begin
      resp.dest   <= decide_dest;
      resp.accept <= decide_dest & accepting & fits;
      resp.tclass <= decide_class;
      resp_cells  <= decide_cells;
    end
  end

  assign drop = answered ? resp.dest & ~resp.accept : '0;

endmodule
