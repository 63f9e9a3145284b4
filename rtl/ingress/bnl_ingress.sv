// Ingress arbiter and parser: one word per core cycle from four sources to the line writers.
module bnl_ingress
  import bnl_pkg::*;
(
    input logic             clk,
    input logic             rst,
          bnl_cfg_if.unit   cfg,
          bnl_link_if.dst   link,
          bnl_time_if.user  time_bus,
          bnl_rx_if.dst     port_rx [NumXgmii],
          bnl_rx_if.dst     host_rx,
          bnl_rx_if.dst     sup_rx,
          bnl_wr_if.src     wr,
          bnl_sup_if.parser activity,
          bnl_event_if.unit events
);

  // Throughput. A port delivers at most one word per 6.4 ns port cycle, 156.25 M
  // words/s, and far less on average (190 words in 192.25 cycles for 1,518-byte
  // frames, 8 words in 10.6 cycles for 64-byte frames). The host channel takes at
  // least one core cycle in eight only while it waits, so the three ports share at
  // least 7/8 of 575 M cycles, 167.7 M words/s each under round robin. That is above
  // the port peak, so a port FIFO never grows while the line writer keeps room set.
  // The ports together need at most 3 x 154.5 M = 463.6 M words/s at 1,518 bytes,
  // which leaves the host channel about 111 M words/s.

  // Records. The host channel is held while the record queue is at its hold
  // level, so the records of short host frames cannot take the places that a
  // port's last line needs. The port FIFO bound rests on this rule.

  // A word taken from a source in cycle c can be granted in cycle c + 1 at the
  // earliest, and a word granted in cycle c appears on wr in cycle c + 3. The
  // arbiter counts the words it has granted into each gather line, so room[s] only
  // has to tell whether the line that the next word of s enters is free, as seen
  // with the word on wr.

  // SOURCE SIGNALS
  logic     [NumXgmii-1:0] port_valid;
  rx_word_t [NumXgmii-1:0] port_word;
  logic     [NumXgmii-1:0] port_ready;

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    assign port_valid[p] = port_rx[p].valid;
    assign port_word[p] = port_rx[p].word;
    assign port_rx[p].ready = port_ready[p];
  end

  // INPUT SLOTS
  // Every source enters through a slot, so no ready depends on an input of the
  // unit. A port's slot is emptied while its link is down, where the arbiter
  // would discard the words anyway. Words of a frame cut by the link loss then
  // cannot join that frame when the link returns before its abort is granted.
  logic     [NumXgmii-1:0] head_valid;
  rx_word_t [NumXgmii-1:0] head_word;
  logic     [NumXgmii-1:0] head_pop;
  logic                    host_head_valid;
  rx_word_t                host_head_word;
  logic                    host_head_pop;
  logic                    sup_head_valid;
  rx_word_t                sup_head_word;
  logic                    sup_head_pop;

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port_slot
    bnl_ingress_slot u_slot (
        .clk      (clk),
        .rst      (rst),
        .flush    (!link.good[p]),
        .in_valid (port_valid[p]),
        .in_word  (port_word[p]),
        .in_ready (port_ready[p]),
        .out_valid(head_valid[p]),
        .out_word (head_word[p]),
        .out_ready(head_pop[p])
    );
  end

  bnl_ingress_slot u_host_slot (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (host_rx.valid),
      .in_word  (host_rx.word),
      .in_ready (host_rx.ready),
      .out_valid(host_head_valid),
      .out_word (host_head_word),
      .out_ready(host_head_pop)
  );

  bnl_ingress_slot u_sup_slot (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .in_valid (sup_rx.valid),
      .in_word  (sup_rx.word),
      .in_ready (sup_rx.ready),
      .out_valid(sup_head_valid),
      .out_word (sup_head_word),
      .out_ready(sup_head_pop)
  );

  // ARBITER
  logic                    time_start;
  logic     [NumXgmii-1:0] time_busy;
  logic                    grant_valid;
  port_e                   grant_source;
  rx_word_t                grant_word;

  bnl_ingress_arb u_arb (
      .clk         (clk),
      .rst         (rst),
      .port_valid  (head_valid),
      .port_word   (head_word),
      .port_ready  (head_pop),
      .host_valid  (host_head_valid),
      .host_word   (host_head_word),
      .host_ready  (host_head_pop),
      .sup_valid   (sup_head_valid),
      .sup_word    (sup_head_word),
      .sup_ready   (sup_head_pop),
      .link_good   (link.good),
      .room        (wr.room),
      .records_high(wr.records_high),
      .time_busy   (time_busy),
      .grant_valid (grant_valid),
      .grant_source(grant_source),
      .grant_word  (grant_word)
  );

  // INGRESS TIME OF PORT FRAMES
  logic             time_done;
  logic [PortW-1:0] time_done_port;
  ts_t              time_done_value;

  bnl_ingress_time u_time (
      .clk          (clk),
      .rst          (rst),
      .start        (time_start),
      .start_port   (grant_source),
      .sof_cycle    (grant_word.sof_cycle),
      .sof_lane4    (grant_word.sof_lane4),
      .ref_cycle    (time_bus.ref_cycle),
      .ref_time     (time_bus.ref_time),
      .rx_latency_ns(cfg.cfg.rx_latency_ns),
      .busy_port    (time_busy),
      .done         (time_done),
      .done_port    (time_done_port),
      .done_time    (time_done_value)
  );

  // PARSER
  logic [NumXgmii-1:0] oversize;
  logic                no_trailer;
  logic                ptp_event;
  logic                sup_received;

  bnl_ingress_parse u_parse (
      .clk              (clk),
      .rst              (rst),
      .grant_valid      (grant_valid),
      .grant_source     (grant_source),
      .grant_word       (grant_word),
      .now              (time_bus.now[TsW-1:0]),
      .time_done        (time_done),
      .time_done_port   (time_done_port),
      .time_done_value  (time_done_value),
      .time_start       (time_start),
      .box_mode         (cfg.cfg.box_mode),
      .interlink_max_len(cfg.cfg.max_len[PORT_INTERLINK]),
      .wr_valid         (wr.valid),
      .wr_source        (wr.source),
      .wr_data          (wr.data),
      .wr_bytes         (wr.bytes),
      .wr_first         (wr.first),
      .wr_last          (wr.last),
      .wr_drop          (wr.drop),
      .wr_parse         (wr.parse),
      .wr_ingress_time  (wr.ingress_time),
      .wr_dest_mask     (wr.dest_mask),
      .lan_good         (activity.lan_good),
      .sup_valid        (activity.sup_valid),
      .sup_port         (activity.sup_port),
      .sup_tlv_type     (activity.sup_tlv_type),
      .sup_mac          (activity.sup_mac),
      .sup_seq          (activity.sup_seq),
      .oversize         (oversize),
      .no_trailer       (no_trailer),
      .ptp_event        (ptp_event),
      .sup_received     (sup_received)
  );

  // EVENTS
  localparam int BoxBase = NumPorts * MibPerPort;

  always_comb begin
    events.inc = '0;
    for (int p = 0; p < NumXgmii; p++) begin
      events.inc[p*MibPerPort+int'(MIB_RX_OVERSIZE)] = oversize[p];
    end
    events.inc[BoxBase+int'(MIB_NO_TRAILER)] = no_trailer;
    events.inc[BoxBase+int'(MIB_PTP_EVENTS)] = ptp_event;
    events.inc[BoxBase+int'(MIB_SUP_RX)] = sup_received;
    events.irq = '0;
  end

endmodule
