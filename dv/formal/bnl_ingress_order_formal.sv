// Formal harness: service order of the ingress arbiter with every input free.
module bnl_ingress_order_formal
  import bnl_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic       [NumXgmii-1:0] port_valid,
    input rx_word_t   [NumXgmii-1:0] port_word,
    input logic                      host_valid,
    input rx_word_t                  host_word,
    input logic                      sup_valid,
    input rx_word_t                  sup_word,
    input port_mask_t                link_good,
    input port_mask_t                room,
    input logic                      records_high,
    input logic       [NumXgmii-1:0] time_busy
);

  localparam int HostTurn = 8;
  localparam int TurnW = $clog2(HostTurn);

  // RESET FIRST
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    if (first_cycle) assume (rst);
  end

  // DESIGN UNDER PROOF
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [NumXgmii-1:0] port_ready;
  logic                    host_ready;
  logic                    sup_ready;
  logic                    grant_valid;
  port_e                   grant_source;
  rx_word_t                grant_word;
  /* verilator lint_on UNUSEDSIGNAL */

  bnl_ingress_arb u_arb (
      .clk         (clk),
      .rst         (rst),
      .port_valid  (port_valid),
      .port_word   (port_word),
      .port_ready  (port_ready),
      .host_valid  (host_valid),
      .host_word   (host_word),
      .host_ready  (host_ready),
      .sup_valid   (sup_valid),
      .sup_word    (sup_word),
      .sup_ready   (sup_ready),
      .link_good   (link_good),
      .room        (room),
      .records_high(records_high),
      .time_busy   (time_busy),
      .grant_valid (grant_valid),
      .grant_source(grant_source),
      .grant_word  (grant_word)
  );

  logic [NumXgmii-1:0] port_request;
  logic [NumXgmii-1:0] port_grant;
  logic                channel_request;
  logic                host_grant;

  assign port_request = u_arb.port_request;
  assign port_grant = u_arb.port_grant;
  assign channel_request = u_arb.channel_request;
  assign host_grant = u_arb.host_grant;

  // REFERENCE ORDER
  logic [PortW-1:0] served_last;
  logic [NumXgmii-1:0] expected;
  logic [TurnW-1:0] host_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      served_last <= '0;
      host_wait   <= '0;
    end else begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (port_grant[p]) served_last <= PortW'(p);
      end
      if (host_grant) host_wait <= '0;
      else if (host_wait != TurnW'(HostTurn - 1)) host_wait <= host_wait + 1'b1;
    end
  end

  always_comb begin
    expected = '0;
    for (int step = NumXgmii; step >= 1; step--) begin
      if (port_request[(int'(served_last)+step)%NumXgmii]) begin
        expected = '0;
        expected[(int'(served_last)+step)%NumXgmii] = 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!rst) begin
      a_port_order : assert ((port_grant == '0) || (port_grant == expected));
      a_port_served : assert ((port_request == '0) || host_grant || (port_grant != '0));
      a_one_grant :
      assert ((port_grant & (port_grant - 1'b1)) == '0 && !(host_grant && port_grant != '0));
      a_host_held : assert (!(records_high && host_grant));
      a_host_turn : assert (!(channel_request && host_wait == TurnW'(HostTurn - 1)) || host_grant);
    end
  end

  // HELPER INVARIANTS
  always_comb begin
    if (!rst) begin
      h_last_port : assert (u_arb.last_port == served_last);
      h_served_range : assert (served_last < PortW'(NumXgmii));
      h_host_wait : assert (u_arb.host_starve == host_wait);
    end
  end

endmodule
