// PRP redundancy box with two LAN ports, an interlink and a host port.
module bnl_top
  import bnl_pkg::*;
(
    // CORE
    input  logic clk_core,
    input  logic rst_core,
    input  logic rst_bus,
    output logic irq,

    // LAN A
    input  logic                 lan_a_clk,
    input  logic                 lan_a_rst,
    input  logic [    DataW-1:0] lan_a_rxd,
    input  logic [XgmiiCtlW-1:0] lan_a_rxc,
    output logic [    DataW-1:0] lan_a_txd,
    output logic [XgmiiCtlW-1:0] lan_a_txc,

    // LAN B
    input  logic                 lan_b_clk,
    input  logic                 lan_b_rst,
    input  logic [    DataW-1:0] lan_b_rxd,
    input  logic [XgmiiCtlW-1:0] lan_b_rxc,
    output logic [    DataW-1:0] lan_b_txd,
    output logic [XgmiiCtlW-1:0] lan_b_txc,

    // INTERLINK
    input  logic                 interlink_clk,
    input  logic                 interlink_rst,
    input  logic [    DataW-1:0] interlink_rxd,
    input  logic [XgmiiCtlW-1:0] interlink_rxc,
    output logic [    DataW-1:0] interlink_txd,
    output logic [XgmiiCtlW-1:0] interlink_txc,

    // AXI4-LITE REGISTERS
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // HOST STREAM INTO THE BOX
    input  logic [      DataW-1:0] s_axis_tdata,
    input  logic [  DataBytes-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [HostInUserW-1:0] s_axis_tuser,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    // HOST STREAM OUT OF THE BOX
    output logic [       DataW-1:0] m_axis_tdata,
    output logic [   DataBytes-1:0] m_axis_tkeep,
    output logic                    m_axis_tlast,
    output logic [HostOutUserW-1:0] m_axis_tuser,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready
);

  // RESET REGISTERS
  // Both core-domain resets pass one register before they reach any logic. The
  // ready outputs are gated by the registered resets, so no path runs from a
  // reset pin to an output pin.
  logic rst_core_q;
  logic rst_bus_q;

  always_ff @(posedge clk_core) begin
    rst_core_q <= rst_core;
    rst_bus_q  <= rst_bus;
  end

  // PORT SIGNAL GROUPS
  logic [NumXgmii-1:0] port_clk;
  logic [NumXgmii-1:0] port_rst;
  logic [NumXgmii-1:0][DataW-1:0] port_rxd;
  logic [NumXgmii-1:0][XgmiiCtlW-1:0] port_rxc;
  logic [NumXgmii-1:0][DataW-1:0] port_txd;
  logic [NumXgmii-1:0][XgmiiCtlW-1:0] port_txc;

  assign port_clk = {interlink_clk, lan_b_clk, lan_a_clk};
  assign port_rst = {interlink_rst, lan_b_rst, lan_a_rst};
  assign port_rxd = {interlink_rxd, lan_b_rxd, lan_a_rxd};
  assign port_rxc = {interlink_rxc, lan_b_rxc, lan_a_rxc};
  assign {interlink_txd, lan_b_txd, lan_a_txd} = port_txd;
  assign {interlink_txc, lan_b_txc, lan_a_txc} = port_txc;

  // UNIT CONNECTIONS
  bnl_rx_if port_rx[NumXgmii] ();
  bnl_tx_if port_tx[NumXgmii] ();
  bnl_stat_if port_stat[NumXgmii] ();
  bnl_port_ctl_if port_ctl[NumXgmii] ();
  bnl_rx_if host_rx ();
  bnl_rx_if sup_rx ();
  bnl_tx_if host_tx ();
  bnl_wr_if wr ();
  bnl_rec_if rec_bus ();
  bnl_admit_if admit ();
  bnl_commit_if commit_bus ();
  bnl_enq_if enq_bus ();
  bnl_deq_if deq[NumPorts] ();
  bnl_flush_if flush ();
  bnl_rd_if rd[NumPorts] ();
  bnl_time_if time_bus ();
  bnl_cfg_if cfg_bus ();
  bnl_link_if link ();
  bnl_status_if status ();
  bnl_sup_if sup_activity ();
  bnl_table_if mgmt_table ();
  bnl_table_if sup_table ();
  bnl_inject_if inject ();
  bnl_inject_if inject_bufmgr ();
  bnl_inject_if inject_decide ();
  bnl_inject_if inject_fwd ();
  localparam int NumEventSources = 6;
  bnl_event_if unit_events[NumEventSources] ();
  bnl_event_if ingress_events ();
  bnl_event_if bufmgr_events ();
  bnl_event_if decide_events ();
  bnl_event_if fwd_events ();
  bnl_event_if editor_events ();
  bnl_event_if sup_events ();

  // XGMII PORTS
  logic [NumXgmii-1:0][PortCycleW-1:0] port_cycle;
  port_mask_t port_usable;
  port_mask_t port_good;

  // In the coupling modes port 2 is a PRP LAN and takes the LAN maximum.
  // Otherwise a value above the interlink default acts as the default.
  logic [NumXgmii-1:0][LenW-1:0] mac_max_len;

  always_comb begin
    mac_max_len = cfg_bus.cfg.max_len;
    if (mode_is_coupling(cfg_bus.cfg.box_mode)) begin
      mac_max_len[PORT_INTERLINK] = cfg_bus.cfg.max_len[PORT_LAN_A];
    end else if (cfg_bus.cfg.max_len[PORT_INTERLINK] > LenW'(MaxVlanFrameBytes)) begin
      mac_max_len[PORT_INTERLINK] = LenW'(MaxVlanFrameBytes);
    end
  end

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    assign port_ctl[p].cfg = '{
            enable: cfg_bus.cfg.port_enable[p],
            max_len: mac_max_len[p]
        };
    assign port_cycle[p] = port_ctl[p].cycle;
    assign port_good[p] = port_ctl[p].port_ready & port_ctl[p].link_up;
    assign port_usable[p] = cfg_bus.cfg.port_enable[p] & port_good[p];

    bnl_port #(
        .PortIndex(p)
    ) u_port (
        .clk_core (clk_core),
        .rst_core (rst_core_q),
        .port_clk (port_clk[p]),
        .port_rst (port_rst[p]),
        .xgmii_rxd(port_rxd[p]),
        .xgmii_rxc(port_rxc[p]),
        .xgmii_txd(port_txd[p]),
        .xgmii_txc(port_txc[p]),
        .rx       (port_rx[p]),
        .tx       (port_tx[p]),
        .stat     (port_stat[p]),
        .ctl      (port_ctl[p])
    );
  end

  assign port_good[PORT_HOST] = 1'b1;
  assign port_usable[PORT_HOST] = cfg_bus.cfg.port_enable[PORT_HOST];
  assign link.up = port_usable;
  assign link.good = port_good;

  // TIME
  bnl_tsu u_tsu (
      .clk       (clk_core),
      .rst       (rst_core_q),
      .cfg       (cfg_bus),
      .port_cycle(port_cycle),
      .time_bus  (time_bus)
  );

  // INGRESS ARBITER AND PARSER
  bnl_ingress u_ingress (
      .clk     (clk_core),
      .rst     (rst_core_q),
      .cfg     (cfg_bus),
      .link    (link),
      .time_bus(time_bus),
      .port_rx (port_rx),
      .host_rx (host_rx),
      .sup_rx  (sup_rx),
      .wr      (wr),
      .activity(sup_activity),
      .events  (ingress_events)
  );

  // SHARED BUFFER
  bnl_bufmgr u_bufmgr (
      .clk   (clk_core),
      .rst   (rst_core_q),
      .cfg   (cfg_bus),
      .link  (link),
      .wr    (wr),
      .rec   (rec_bus),
      .commit(commit_bus),
      .enq   (enq_bus),
      .deq   (deq),
      .flush (flush),
      .rd    (rd),
      .inject(inject_bufmgr),
      .status(status),
      .events(bufmgr_events)
  );

  // DECISION PIPELINE AND TABLES
  bnl_decide u_decide (
      .clk       (clk_core),
      .rst       (rst_core_q),
      .rst_bus   (rst_bus_q),
      .cfg       (cfg_bus),
      .time_bus  (time_bus),
      .rec       (rec_bus),
      .admit     (admit),
      .commit    (commit_bus),
      .mgmt_table(mgmt_table),
      .sup_table (sup_table),
      .inject    (inject_decide),
      .events    (decide_events)
  );

  // FORWARDING AND EGRESS QUEUES
  bnl_fwd u_fwd (
      .clk   (clk_core),
      .rst   (rst_core_q),
      .cfg   (cfg_bus),
      .link  (link),
      .admit (admit),
      .enq   (enq_bus),
      .deq   (deq),
      .flush (flush),
      .inject(inject_fwd),
      .events(fwd_events)
  );

  // EGRESS EDITOR
  bnl_editor u_editor (
      .clk     (clk_core),
      .rst     (rst_core_q),
      .cfg     (cfg_bus),
      .link    (link),
      .time_bus(time_bus),
      .rd      (rd),
      .port_tx (port_tx),
      .host_tx (host_tx),
      .events  (editor_events)
  );

  // SUPERVISION
  bnl_sup u_sup (
      .clk     (clk_core),
      .rst     (rst_core_q),
      .cfg     (cfg_bus),
      .link    (link),
      .time_bus(time_bus),
      .activity(sup_activity),
      .sup_rx  (sup_rx),
      .table_op(sup_table),
      .status  (status),
      .events  (sup_events)
  );

  // DATAPATH ACTIVITY
  // Registered once, because it gathers valids from every unit. The mode
  // commit waits far longer than a cycle anyway.
  logic datapath_busy;
  logic [NumXgmii-1:0] port_words;
  logic [NumPorts-1:0] read_words;

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port_words
    assign port_words[p] = port_rx[p].valid || port_tx[p].valid;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_read_words
    assign read_words[p] = rd[p].valid;
  end

  always_ff @(posedge clk_core) begin
    if (rst_core_q) begin
      datapath_busy <= 1'b0;
    end else begin
      datapath_busy <= |{port_words, read_words, sup_rx.valid, host_tx.valid};
    end
  end

  // MANAGEMENT AND HOST PORT
  bnl_mgmt #(
      .NumEventSources(NumEventSources)
  ) u_mgmt (
      .clk           (clk_core),
      .rst           (rst_core_q),
      .rst_bus       (rst_bus_q),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .irq           (irq),
      .datapath_busy (datapath_busy),
      .cfg           (cfg_bus),
      .link          (link),
      .time_bus      (time_bus),
      .host_rx       (host_rx),
      .host_tx       (host_tx),
      .port_stat     (port_stat),
      .status        (status),
      .events        (unit_events),
      .table_op      (mgmt_table),
      .inject        (inject)
  );

  // EVENT SOURCES
  assign unit_events[0].inc = ingress_events.inc;
  assign unit_events[0].irq = ingress_events.irq;
  assign unit_events[1].inc = bufmgr_events.inc;
  assign unit_events[1].irq = bufmgr_events.irq;
  assign unit_events[2].inc = decide_events.inc;
  assign unit_events[2].irq = decide_events.irq;
  assign unit_events[3].inc = fwd_events.inc;
  assign unit_events[3].irq = fwd_events.irq;
  assign unit_events[4].inc = editor_events.inc;
  assign unit_events[4].irq = editor_events.irq;
  assign unit_events[5].inc = sup_events.inc;
  assign unit_events[5].irq = sup_events.irq;

  // ERROR INJECTION FAN-OUT
  assign inject_bufmgr.armed = inject.armed;
  assign inject_bufmgr.mem = inject.mem;
  assign inject_bufmgr.bit_a = inject.bit_a;
  assign inject_bufmgr.bit_b = inject.bit_b;
  assign inject_bufmgr.double_bit = inject.double_bit;
  assign inject_decide.armed = inject.armed;
  assign inject_decide.mem = inject.mem;
  assign inject_decide.bit_a = inject.bit_a;
  assign inject_decide.bit_b = inject.bit_b;
  assign inject_decide.double_bit = inject.double_bit;
  assign inject_fwd.armed = inject.armed;
  assign inject_fwd.mem = inject.mem;
  assign inject_fwd.bit_a = inject.bit_a;
  assign inject_fwd.bit_b = inject.bit_b;
  assign inject_fwd.double_bit = inject.double_bit;
  assign inject.consumed = inject_bufmgr.consumed | inject_decide.consumed | inject_fwd.consumed;

endmodule
