// Checker binding of the ingress arbiter and parser, for simulation only.
bind bnl_ingress bnl_ingress_checker u_checker (
    .clk               (clk),
    .rst               (rst),
    .port_valid        (port_valid),
    .port_ready        (port_ready),
    .port_word         (port_word),
    .link_good         (link.good[NumXgmii-1:0]),
    .host_valid        (host_rx.valid),
    .host_ready        (host_rx.ready),
    .host_word         (host_rx.word),
    .sup_valid         (sup_rx.valid),
    .sup_ready         (sup_rx.ready),
    .sup_word          (sup_rx.word),
    .wr_valid          (wr.valid),
    .wr_source         (wr.source),
    .wr_first          (wr.first),
    .wr_last           (wr.last),
    .wr_drop           (wr.drop),
    .wr_bytes          (wr.bytes),
    .wr_room           (wr.room),
    .wr_parse          (wr.parse),
    .box_mode          (cfg.cfg.box_mode),
    .lan_good          (activity.lan_good),
    .activity_sup_valid(activity.sup_valid),
    .activity_sup_port (activity.sup_port)
);

bind bnl_ingress_arb bnl_ingress_arb_checker u_arb_checker (
    .clk            (clk),
    .rst            (rst),
    .port_request   (port_request),
    .port_grant     (port_grant),
    .channel_request(channel_request),
    .host_grant     (host_grant),
    .records_high   (records_high)
);

bind bnl_ingress_slot bnl_ingress_slot_checker u_slot_checker (
    .clk      (clk),
    .rst      (rst),
    .flush    (flush),
    .in_valid (in_valid),
    .in_word  (in_word),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_word (out_word),
    .out_ready(out_ready)
);
