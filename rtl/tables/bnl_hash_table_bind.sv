// Binds the hashed-table checker for simulation.
bind bnl_hash_table bnl_hash_table_checker #(
    .SetW      (SetW),
    .WriteDelay(WriteDelay),
    .LineW     (SetLineW),
    .WayW      (WayW)
) u_checker (
    .clk           (clk),
    .rst           (rst),
    .clear_start   (clear_start),
    .op_valid      (op_valid),
    .op_lookup     (op_lookup),
    .op_sets       (op_sets),
    .op_bank       (op_bank),
    .write_enable  (write_enable),
    .write_set     (write_set),
    .write_line    (write_line),
    .forward       (forward & {TableBanks{stage_valid[0]}}),
    .line_valid    (stage_valid[1]),
    .line          (line_q),
    .late_forward  (late_forward & {TableBanks{stage_valid[2]}}),
    .late_valid    (stage_valid[3]),
    .late_ways     (way_s4),
    .late_single   (single_s4),
    .late_double   (double_s4),
    .compare_valid (stage_valid[3]),
    .compare_lookup(stage_op[3].lookup),
    .match         (match_q)
);
