// Binds the egress editor checkers for simulation.
bind bnl_editor_port bnl_editor_checker #(
    .PortIndex(PortIndex)
) u_checker (
    .clk      (clk),
    .rst      (rst),
    .link_up  (usable),
    .box_mode (mode),
    .rd_valid (rd_valid),
    .rd_ready (rd_ready),
    .tx_valid (tx_valid),
    .tx_ready (tx_ready),
    .tx_word  (tx_word),
    .last_in  (last_in),
    .held_full(frames_held == '1)
);

bind bnl_editor_fifo bnl_editor_fifo_checker #(
    .Depth (Depth),
    .CountW(CountW)
) u_checker (
    .clk      (clk),
    .rst      (rst),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
