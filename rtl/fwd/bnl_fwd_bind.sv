// Binds the forwarding checkers for simulation.
bind bnl_fwd bnl_fwd_checker u_checker (
    .clk         (clk),
    .rst         (rst),
    .link_up     (link_up),
    .req_valid   (admit.req_valid),
    .resp_valid  (admit.resp_valid),
    .resp        (admit.resp),
    .enq_valid   (enq.valid),
    .enq_ready   (enq.ready),
    .enq_entry   (enq.enq),
    .deq_valid   ({deq[3].valid, deq[2].valid, deq[1].valid, deq[0].valid}),
    .deq_ready   ({deq[3].ready, deq[2].ready, deq[1].ready, deq[0].ready}),
    .deq_handle  ({deq[3].handle, deq[2].handle, deq[1].handle, deq[0].handle}),
    .deq_class   ({deq[3].tclass, deq[2].tclass, deq[1].tclass, deq[0].tclass}),
    .clear_valid (flush.clear_valid),
    .clear_handle(flush.clear_handle),
    .recover_req (flush.recover_req),
    .recover_ack (flush.recover_ack)
);

bind bnl_fwd_port bnl_fwd_queue_checker u_checker (
    .clk         (clk),
    .rst         (rst),
    .head        (head),
    .tail        (tail),
    .head_ready  (head_ready),
    .nonempty    (nonempty),
    .count       (count),
    .queued_cells(queued_cells),
    .occupancy   (occupancy),
    .port_frames (port_frames),
    .offer_valid (offer_valid),
    .offer_handle(offer_handle),
    .enq_link    (enq_link),
    .enq_handle  (enq_handle),
    .pop         (pop),
    .pop_handle  (head[pick_index]),
    .recover_now (recover_now)
);

bind bnl_fwd_sched bnl_fwd_sched_checker u_checker (
    .clk           (clk),
    .rst           (rst),
    .weighted_ready(weighted_ready),
    .take          (take),
    .choice_strict (choice_strict),
    .chosen        (chosen)
);

bind bnl_fwd_admit bnl_fwd_admit_checker u_checker (
    .clk       (clk),
    .rst       (rst),
    .box_mode  (box_mode),
    .box_mac   (box_mac),
    .req       (req),
    .resp_valid(resp_valid),
    .dest      (resp.dest)
);
