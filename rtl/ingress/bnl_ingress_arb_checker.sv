// Service order and host hold assertions of the ingress arbiter.
module bnl_ingress_arb_checker
  import bnl_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic [NumXgmii-1:0] port_request,
    input logic [NumXgmii-1:0] port_grant,
    input logic                channel_request,
    input logic                host_grant,
    input logic                records_high
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  localparam int HostTurn = 8;

  // ROUND ROBIN ORDER
  // The last port served is tracked from the grants alone, so a fault in the
  // arbiter's own pointer shows as a grant out of order.
  logic [PortW-1:0] served_last;
  logic [NumXgmii-1:0] expected;

  always_ff @(posedge clk) begin
    if (rst) begin
      served_last <= '0;
    end else begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (port_grant[p]) served_last <= PortW'(p);
      end
    end
  end

  always_comb begin
    int index;
    expected = '0;
    for (int step = NumXgmii; step >= 1; step--) begin
      index = int'(served_last) + step;
      if (index >= NumXgmii) index -= NumXgmii;
      if (port_request[index]) begin
        expected = '0;
        expected[index] = 1'b1;
      end
    end
  end

  a_port_one_hot :
  assert property (@(posedge clk) disable iff (rst || !checks_on) $onehot0(
      port_grant
  ) && !(host_grant && |port_grant));

  a_port_granted_requested :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      (port_grant & ~port_request) == '0);

  a_port_work_conserving :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      |port_request && !host_grant |-> |port_grant);

  a_port_order :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      |port_grant |-> port_grant == expected);

  // WAITING BOUND
  // A waiting port is served before any other port is served twice.
  for (genvar p = 0; p < NumXgmii; p++) begin : g_wait
    for (genvar q = 0; q < NumXgmii; q++) begin : g_other
      if (p != q) begin : g_pair
        a_port_wait :
        assert property (@(posedge clk) disable iff (rst || !checks_on)
            port_request[p] && port_grant[q]
            |=> !port_grant[q] until (port_grant[p] || !port_request[p]));
      end
    end
  end

  // HOST CHANNEL
  a_host_held :
  assert property (@(posedge clk) disable iff (rst || !checks_on) records_high |-> !host_grant);

  a_host_granted_requested :
  assert property (@(posedge clk) disable iff (rst || !checks_on) host_grant |-> channel_request);

  a_host_turn :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      !host_grant [* HostTurn - 1] ##1 channel_request |-> host_grant);

endmodule
