// Management block: registers, counters, interrupts and the host stream port.
module bnl_mgmt
  import bnl_pkg::*;
#(
    parameter int NumEventSources = 6
) (
    input logic clk,
    input logic rst,
    input logic rst_bus,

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
    input  logic                    m_axis_tready,

    output logic irq,
    input  logic datapath_busy, // a word waits or moves between the ports and the buffer

    // UNITS
    bnl_cfg_if.mgmt        cfg,
    bnl_link_if.dst        link,
    bnl_time_if.user       time_bus,
    bnl_rx_if.src          host_rx,
    bnl_tx_if.dst          host_tx,
    bnl_stat_if.dst        port_stat[       NumXgmii],
    bnl_status_if.mgmt     status,
    bnl_event_if.mgmt      events   [NumEventSources],
    bnl_table_if.requester table_op,
    bnl_inject_if.mgmt     inject
);

  // Protection attributes carry no meaning here.
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // BUS SIDE OF THE REGISTER PORT
  logic wr_valid;
  logic wr_ready;
  logic [AxilAddrW-1:0] wr_addr;
  logic [AxilDataW-1:0] wr_data;
  logic [AxilDataW/8-1:0] wr_strb;
  logic wr_resp_valid;
  logic wr_resp_error;
  logic rd_valid;
  logic rd_ready;
  logic [AxilAddrW-1:0] rd_addr;
  logic rd_resp_valid;
  logic [AxilDataW-1:0] rd_resp_data;
  logic rd_resp_error;
  logic cancelling;

  bnl_mgmt_axil u_axil (
      .clk            (clk),
      .rst            (rst),
      .rst_bus        (rst_bus),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp_error  (wr_resp_error),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_addr        (rd_addr),
      .rd_resp_valid  (rd_resp_valid),
      .rd_resp_data   (rd_resp_data),
      .rd_resp_error  (rd_resp_error),
      .core_cancelling(cancelling)
  );

  // CONFIGURATION
  logic [AxilAddrW-1:2] cfg_word;
  logic [AxilDataW-1:0] cfg_read_data;
  logic cfg_read_hit;
  logic cfg_write;
  logic [AxilDataW-1:0] cfg_write_data;
  logic cfg_commit;
  logic cfg_pending;
  logic cfg_refused;
  logic cfg_commit_refused;
  logic cfg_mode_wait;
  logic host_in_idle;
  logic box_busy;
  logic [TimeW-1:0] time_offset;

  // Cells in the buffer stand for every frame past the line writer, up to the
  // last word read for egress.
  assign box_busy = datapath_busy || !host_in_idle || status.alloc_cells != '0;

  bnl_mgmt_cfg u_cfg (
      .clk           (clk),
      .rst           (rst),
      .rst_bus       (rst_bus),
      .word          (cfg_word),
      .read_data     (cfg_read_data),
      .read_hit      (cfg_read_hit),
      .write         (cfg_write),
      .write_data    (cfg_write_data),
      .commit        (cfg_commit),
      .box_busy      (box_busy),
      .active        (cfg.cfg),
      .time_offset   (time_offset),
      .pending       (cfg_pending),
      .refused       (cfg_refused),
      .commit_refused(cfg_commit_refused),
      .mode_wait     (cfg_mode_wait)
  );

  // UNIT EVENTS
  // Interrupt causes are sticky, so the units' pulses are merged. Counter
  // pulses are kept apart for the counter engine, which adds them.
  logic [NumEventSources-1:0][MibCount-1:0] events_inc;
  logic [NumEventSources-1:0][NumIrqs-1:0] events_irq;
  logic [MibCount-1:0] any_inc;
  logic [NumIrqs-1:0] any_irq;

  for (genvar s = 0; s < NumEventSources; s++) begin : g_event_source
    assign events_inc[s] = events[s].inc;
    assign events_irq[s] = events[s].irq;
  end

  always_comb begin
    any_inc = '0;
    any_irq = '0;
    for (int s = 0; s < NumEventSources; s++) begin
      any_inc |= events_inc[s];
      any_irq |= events_irq[s];
    end
  end

  // REGISTER ENGINE
  logic mib_read_request;
  logic [MibIndexW-1:0] mib_read_index;
  logic mib_read_grant;
  logic mib_read_valid;
  logic [63:0] mib_read_data;
  logic mib_ready;

  bnl_mgmt_regs u_regs (
      .clk             (clk),
      .rst             (rst),
      .rst_bus         (rst_bus),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_addr         (wr_addr),
      .wr_data         (wr_data),
      .wr_strb         (wr_strb),
      .wr_resp_valid   (wr_resp_valid),
      .wr_resp_error   (wr_resp_error),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_addr         (rd_addr),
      .rd_resp_valid   (rd_resp_valid),
      .rd_resp_data    (rd_resp_data),
      .rd_resp_error   (rd_resp_error),
      .cancelling      (cancelling),
      .cfg_word        (cfg_word),
      .cfg_read_data   (cfg_read_data),
      .cfg_read_hit    (cfg_read_hit),
      .cfg_write       (cfg_write),
      .cfg_write_data  (cfg_write_data),
      .cfg_commit      (cfg_commit),
      .cfg_pending     (cfg_pending),
      .cfg_refused     (cfg_refused),
      .commit_refused  (cfg_commit_refused),
      .commit_waiting  (cfg_mode_wait),
      .time_offset     (time_offset),
      .mib_read_request(mib_read_request),
      .mib_read_index  (mib_read_index),
      .mib_read_grant  (mib_read_grant),
      .mib_read_valid  (mib_read_valid),
      .mib_read_data   (mib_read_data),
      .mib_ready       (mib_ready),
      .time_now        (time_bus.now),
      .link_up         (link.up),
      .free_cells      (status.free_cells),
      .alloc_cells     (status.alloc_cells),
      .buf_error_valid (status.buf_error_valid),
      .buf_error_addr  (status.buf_error_addr),
      .lan_silent      (status.lan_silent),
      .events_irq      (any_irq),
      .events_inc      (any_inc),
      .table_op        (table_op),
      .inject          (inject),
      .irq             (irq)
  );

  // The port references are for the datapath units.
  logic unused_time;
  assign unused_time = ^{time_bus.ref_cycle, time_bus.ref_time};

  // HOST STREAM ADAPTERS
  logic host_rx_frame;
  logic [LenW-1:0] host_rx_octets;
  cast_e host_rx_cast;
  logic [1:0] host_in_dropped;
  logic host_rx_disabled;
  logic host_tx_frame;
  logic [LenW-1:0] host_tx_octets;
  logic host_tx_error;
  logic [1:0] host_out_aborted;

  bnl_mgmt_host_in u_host_in (
      .clk            (clk),
      .rst            (rst),
      .rst_bus        (rst_bus),
      .enable         (link.up[PORT_HOST]),
      .hold           (cfg_mode_wait),
      .idle           (host_in_idle),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .host_rx        (host_rx),
      .count_frame    (host_rx_frame),
      .count_octets   (host_rx_octets),
      .count_cast     (host_rx_cast),
      .count_drop_core(host_in_dropped[0]),
      .count_drop_bus (host_in_dropped[1]),
      .count_disabled (host_rx_disabled)
  );

  bnl_mgmt_host_out u_host_out (
      .clk             (clk),
      .rst             (rst),
      .rst_bus         (rst_bus),
      .host_tx         (host_tx),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .count_frame     (host_tx_frame),
      .count_octets    (host_tx_octets),
      .count_error     (host_tx_error),
      .count_abort_core(host_out_aborted[0]),
      .count_abort_bus (host_out_aborted[1])
  );

  // COUNTERS
  logic [NumXgmii-1:0] stat_valid;
  mac_stat_t [NumXgmii-1:0] stat;

  for (genvar p = 0; p < NumXgmii; p++) begin : g_stat
    assign stat_valid[p] = port_stat[p].valid;
    assign stat[p] = port_stat[p].stat;
  end

  bnl_mgmt_mib #(
      .NumEventSources(NumEventSources)
  ) u_mib (
      .clk             (clk),
      .rst             (rst),
      .events_inc      (events_inc),
      .stat_valid      (stat_valid),
      .stat            (stat),
      .host_rx_frame   (host_rx_frame),
      .host_rx_octets  (host_rx_octets),
      .host_rx_cast    (host_rx_cast),
      .host_rx_disabled(host_rx_disabled),
      .host_tx_frame   (host_tx_frame),
      .host_tx_octets  (host_tx_octets),
      .host_tx_error   (host_tx_error),
      .host_in_dropped (host_in_dropped),
      .host_out_aborted(host_out_aborted),
      .read_request    (mib_read_request),
      .read_index      (mib_read_index),
      .read_grant      (mib_read_grant),
      .read_valid      (mib_read_valid),
      .read_data       (mib_read_data),
      .ready           (mib_ready)
  );

endmodule
