// Egress editor with one context for every egress port.
module bnl_editor
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    bnl_cfg_if.unit cfg,
    bnl_link_if.dst link,
    bnl_time_if.user time_bus,
    bnl_rd_if.dst rd[NumPorts],
    bnl_tx_if.src port_tx[NumXgmii],
    bnl_tx_if.src host_tx,
    bnl_event_if.unit events
);

  logic [NumPorts-1:0] given_up;

  // XGMII PORTS
  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    bnl_editor_port #(
        .PortIndex(p)
    ) u_context (
        .clk          (clk),
        .rst          (rst),
        .link_up      (link.good[p]),
        .box_mode     (cfg.cfg.box_mode),
        .tx_latency_ns(cfg.cfg.tx_latency_ns[p]),
        .ref_cycle    (time_bus.ref_cycle[p]),
        .ref_time     (time_bus.ref_time[p]),
        .rd_valid     (rd[p].valid),
        .rd_ready     (rd[p].ready),
        .rd_data      (rd[p].data),
        .rd_bytes     (rd[p].bytes),
        .rd_first     (rd[p].first),
        .rd_last      (rd[p].last),
        .rd_error     (rd[p].error),
        .rd_desc      (rd[p].desc),
        .tx_valid     (port_tx[p].valid),
        .tx_ready     (port_tx[p].ready),
        .tx_word      (port_tx[p].word),
        .given_up     (given_up[p])
    );
  end

  // HOST PORT
  // The host context has no port clock, so its time inputs are tied off.
  bnl_editor_port #(
      .PortIndex(int'(PORT_HOST))
  ) u_host (
      .clk          (clk),
      .rst          (rst),
      .link_up      (link.good[PORT_HOST]),
      .box_mode     (cfg.cfg.box_mode),
      .tx_latency_ns('0),
      .ref_cycle    ('0),
      .ref_time     ('0),
      .rd_valid     (rd[PORT_HOST].valid),
      .rd_ready     (rd[PORT_HOST].ready),
      .rd_data      (rd[PORT_HOST].data),
      .rd_bytes     (rd[PORT_HOST].bytes),
      .rd_first     (rd[PORT_HOST].first),
      .rd_last      (rd[PORT_HOST].last),
      .rd_error     (rd[PORT_HOST].error),
      .rd_desc      (rd[PORT_HOST].desc),
      .tx_valid     (host_tx.valid),
      .tx_ready     (host_tx.ready),
      .tx_word      (host_tx.word),
      .given_up     (given_up[PORT_HOST])
  );

  // EVENTS
  always_comb begin
    events.inc = '0;
    for (int p = 0; p < NumPorts; p++) begin
      events.inc[p*MibPerPort+int'(MIB_FLUSHED)] = given_up[p];
    end
  end

  assign events.irq = '0;

endmodule
