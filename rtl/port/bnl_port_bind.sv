// Checker binding of the XGMII port, for simulation only.
bind bnl_port bnl_port_checker u_checker (
    .clk_core  (clk_core),
    .rst_core  (rst_core),
    .port_ready(ctl.port_ready),
    .rx_valid  (rx.valid),
    .rx_ready  (rx.ready),
    .rx_word   (rx.word),
    .tx_valid  (tx.valid),
    .tx_ready  (tx.ready),
    .handed    (handed),
    .recorded  (recorded),
    .owed_empty(owed == '0),
    .owed_full (owed == '1)
);
