// Checker binding of the top level, for simulation only.
bind bnl_top bnl_top_checker u_checker (
    .clk_core(clk_core),
    .rst_core(rst_core_q),
    .port_clk(port_clk),
    .port_rst(port_rst),
    .rxd(port_rxd),
    .rxc(port_rxc),
    .txd(port_txd),
    .txc(port_txc),
    .usable(port_usable[NumXgmii-1:0]),
    .deq_valid({deq[2].valid, deq[1].valid, deq[0].valid}),
    .deq_ready({deq[2].ready, deq[1].ready, deq[0].ready}),
    .wr_valid(wr.valid),
    .wr_source(wr.source),
    .wr_bytes(wr.bytes),
    .wr_last(wr.last),
    .wr_drop(wr.drop),
    .admit_valid(admit.req_valid),
    .admit_source(admit.req.src),
    .stat_valid({port_stat[2].valid, port_stat[1].valid, port_stat[0].valid}),
    .stat_tx({port_stat[2].stat.tx, port_stat[1].stat.tx, port_stat[0].stat.tx}),
    .stat_status({port_stat[2].stat.status, port_stat[1].stat.status, port_stat[0].stat.status}),
    .no_buffer({
      bufmgr_events.inc[2*bnl_pkg::MibPerPort+int'(bnl_pkg::MIB_NO_BUFFER)],
      bufmgr_events.inc[1*bnl_pkg::MibPerPort+int'(bnl_pkg::MIB_NO_BUFFER)],
      bufmgr_events.inc[0*bnl_pkg::MibPerPort+int'(bnl_pkg::MIB_NO_BUFFER)]
    }),
    .uncorrectable({
      u_bufmgr.g_reader[2].u_reader.uncorrectable,
      u_bufmgr.g_reader[1].u_reader.uncorrectable,
      u_bufmgr.g_reader[0].u_reader.uncorrectable
    } | {
      u_bufmgr.g_reader[2].u_reader.resp_valid && u_bufmgr.g_reader[2].u_reader.resp_bad,
      u_bufmgr.g_reader[1].u_reader.resp_valid && u_bufmgr.g_reader[1].u_reader.resp_bad,
      u_bufmgr.g_reader[0].u_reader.resp_valid && u_bufmgr.g_reader[0].u_reader.resp_bad
    })
);
