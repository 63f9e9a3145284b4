// Destination rules of the admission stage in the ring and coupling modes.
module bnl_fwd_admit_checker
  import bnl_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input box_mode_e             box_mode,
    input logic       [MacW-1:0] box_mac,
    input admit_req_t            req,
    input logic                  resp_valid,
    input port_mask_t            dest
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // The request, mode and box address are taken as stage one saw them.
  localparam port_mask_t MaskHost = port_mask_t'(1 << PORT_HOST);

  admit_req_t            asked_pipe        [AdmitLatency];
  box_mode_e             asked_mode_pipe   [AdmitLatency];
  logic       [MacW-1:0] asked_mac_pipe    [AdmitLatency];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields of the forwarding rules are read
  admit_req_t            asked;
  /* verilator lint_on UNUSEDSIGNAL */
  box_mode_e             asked_mode;
  logic       [MacW-1:0] asked_mac;
  logic                  asked_ring;
  logic                  asked_hsr;
  logic                  asked_tagged_ring;

  always_ff @(posedge clk) begin
    asked_pipe[0] <= req;
    asked_mode_pipe[0] <= box_mode;
    asked_mac_pipe[0] <= box_mac;
    for (int i = 1; i < AdmitLatency; i++) begin
      asked_pipe[i] <= asked_pipe[i-1];
      asked_mode_pipe[i] <= asked_mode_pipe[i-1];
      asked_mac_pipe[i] <= asked_mac_pipe[i-1];
    end
  end

  assign asked = asked_pipe[AdmitLatency-1];
  assign asked_mode = asked_mode_pipe[AdmitLatency-1];
  assign asked_mac = asked_mac_pipe[AdmitLatency-1];
  assign asked_ring = asked.src == PORT_LAN_A || asked.src == PORT_LAN_B;
  assign asked_hsr = mode_is_hsr(asked_mode);
  assign asked_tagged_ring = asked_hsr && asked_ring && asked.hsr_tagged;

  a_dest_not_source :
  assert property (@(posedge clk) disable iff (rst || !checks_on) resp_valid |-> !dest[asked.src])
  else $error("frame from port %0d sent back to its own port", $sampled(asked.src));

  a_own_frame_removed :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && asked.own_frame |-> dest == '0)
  else $error("own ring frame from port %0d sent to %b", $sampled(asked.src), $sampled(dest));

  a_ring_repeat_stopped :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && asked.ring_repeat |-> dest == '0)
  else $error("repeated ring frame from port %0d sent to %b", $sampled(asked.src), $sampled(dest));

  a_untagged_ring_host_only :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_hsr && asked_ring && !asked.hsr_tagged |->
      dest == ((asked.dst_mac == asked_mac) ? MaskHost : '0))
  else $error("untagged ring frame from port %0d sent to %b", $sampled(asked.src), $sampled(dest));

  a_ring_supervision_not_interlink :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && asked.supervision |-> !dest[PORT_INTERLINK])
  else $error("ring supervision frame given to port 2");

  a_own_net_not_interlink :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && mode_is_coupling(
      asked_mode
  ) && asked.own_net |-> !dest[PORT_INTERLINK])
  else $error("ring frame of this PRP network given to port 2");

  a_coupling_unicast_interlink :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && mode_is_coupling(
      asked_mode
  ) && !asked.own_frame && !asked.ring_repeat && !asked.supervision &&
      (!asked.discard || asked.ptp_event) && !asked.own_net && !asked.dst_ring_node &&
      asked.dst_mac != asked_mac |-> dest[PORT_INTERLINK])
  else $error("first copy of a coupling ring frame withheld from port 2");

  a_through_unicast_not_interlink :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && asked.dst_ring_node && !asked.dst_proxied
      && !asked.dst_mac[MacW-8] |-> !dest[PORT_INTERLINK])
  else $error("through unicast given to port 2");

  a_ring_through_one_way :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_tagged_ring && asked.discard && !asked.ptp_event
      |-> (dest & ~MaskLans) == '0)
  else
    $error("second ring copy from port %0d delivered to %b", $sampled(asked.src), $sampled(dest));

  a_host_supervision_mask :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      resp_valid && asked_hsr && asked.src == PORT_HOST && asked.supervision && !asked.discard
      |-> dest == (asked.host_dest_mask & ~MaskHost))
  else $error("supervision frame of the host channel sent outside its mask");

  a_coupling_host_interlink :
  assert property (@(posedge clk) disable iff (rst || !checks_on) resp_valid && mode_is_coupling(
      asked_mode
  ) && asked.src == PORT_HOST && !asked.supervision && !asked.discard &&
      (asked.host_dest_mask & MaskLans) != '0 |-> dest[PORT_INTERLINK])
  else $error("coupling host frame for the ring not given to port 2");

endmodule
