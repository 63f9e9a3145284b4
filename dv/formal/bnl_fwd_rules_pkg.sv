// Destination rules of every box mode as the interface note states them.
package bnl_fwd_rules_pkg;
  import bnl_pkg::*;

  localparam port_mask_t MaskHost = port_mask_t'(1 << PORT_HOST);
  localparam logic [MacW-1:0] BroadcastMac = '1;

  // HOST_FILTER bits
  localparam int FilterBroadcast = 0;
  localparam int FilterMulticast = 1;
  localparam int FilterSupervision = 2;
  localparam int FilterPromiscuous = 3;

  function automatic logic host_accepts(input logic [MacW-1:0] dst_mac,
                                        input logic [MacW-1:0] box_mac,
                                        input logic [3:0] host_filter);
    logic broadcast;
    logic group;
    broadcast = dst_mac == BroadcastMac;
    group = dst_mac[MacW-8];
    return dst_mac == box_mac || (broadcast && host_filter[FilterBroadcast])
        || (group && !broadcast && host_filter[FilterMulticast])
        || host_filter[FilterPromiscuous];
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the rules read some request fields only

  // A copy that the drop table discards goes nowhere, except a LAN copy of a
  // PTP event frame, which is exempt from duplicate discard.
  function automatic port_mask_t prp_dest(input admit_req_t req, input logic [MacW-1:0] box_mac,
                                          input logic [3:0] host_filter);
    port_mask_t dest;
    logic from_lan;
    logic host;
    from_lan = req.src == PORT_LAN_A || req.src == PORT_LAN_B;
    host = host_accepts(req.dst_mac, box_mac, host_filter);
    dest = '0;
    if (from_lan && req.supervision) begin
      dest[PORT_HOST] = host_filter[FilterSupervision];
    end else if (from_lan) begin
      dest[PORT_INTERLINK] = 1'b1;
      dest[PORT_HOST] = host;
    end else if (req.src == PORT_INTERLINK) begin
      dest = MaskLans;
      dest[PORT_HOST] = host;
    end else begin
      dest = req.host_dest_mask & ~MaskHost;
    end
    if (req.discard && !(from_lan && req.ptp_event)) dest = '0;
    return dest;
  endfunction

  // HSR MODES
  // A PTP event copy is exempt from the delivery discard on every port that
  // has one, as a LAN copy is in PRP mode.
  function automatic port_mask_t hsr_dest(input admit_req_t req, input logic coupling,
                                          input logic [MacW-1:0] box_mac,
                                          input logic [3:0] host_filter);
    port_mask_t dest;
    logic to_box;
    logic group;
    logic first_copy;
    logic host;
    to_box = req.dst_mac == box_mac;
    group = req.dst_mac[MacW-8];
    first_copy = !req.discard || req.ptp_event;
    host = host_accepts(req.dst_mac, box_mac, host_filter);
    dest = '0;
    if (req.src == PORT_LAN_A || req.src == PORT_LAN_B) begin
      if (!req.hsr_tagged) begin
        dest[PORT_HOST] = to_box;
      end else if (!req.own_frame && !req.ring_repeat) begin
        if (!to_box && !req.dst_proxied) begin
          dest[(req.src==PORT_LAN_A)?PORT_LAN_B : PORT_LAN_A] = 1'b1;
        end
        if (first_copy && req.supervision) begin
          dest[PORT_HOST] = host_filter[FilterSupervision];
        end else if (first_copy) begin
          dest[PORT_HOST] = host;
          // a unicast to a ring node stays off port 2, and in the coupling
          // modes so does every frame of this PRP network
          dest[PORT_INTERLINK] = (group || req.dst_proxied || !(req.dst_ring_node || to_box))
              && !(coupling && req.own_net);
        end
      end
    end else if (req.src == PORT_INTERLINK) begin
      dest = MaskLans;
      dest[PORT_HOST] = host && first_copy;
    end else if (!req.discard) begin
      dest = req.host_dest_mask & ~MaskHost;
      if (coupling && !req.supervision && (req.host_dest_mask & MaskLans) != '0) begin
        dest[PORT_INTERLINK] = 1'b1;
      end
    end
    return dest;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
