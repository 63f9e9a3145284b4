// Supervision engine: supervision transmit and the LAN silence monitors.
module bnl_sup
  import bnl_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
          bnl_cfg_if.unit        cfg,
          bnl_link_if.dst        link,
          bnl_time_if.user       time_bus,
          bnl_sup_if.sup         activity,
          bnl_rx_if.src          sup_rx,
          bnl_table_if.requester table_op,
          bnl_status_if.sup      status,
          bnl_event_if.unit      events
);

  localparam int BoxBase = NumPorts * MibPerPort;

  // TICKS
  // T bit 32 changes once every 65.536 us.
  logic tick_bit;
  logic tick;
  coarse_t now_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_bit <= 1'b0;
      tick <= 1'b0;
    end else begin
      tick_bit <= time_bus.now[CoarseShift];
      tick <= time_bus.now[CoarseShift] ^ tick_bit;
    end
  end

  always_ff @(posedge clk) begin
    now_age <= time_bus.now[NodeAgeShift+:CoarseW];
  end

  // TRANSMIT ROUNDS
  // A round that falls due while the previous one is still sending waits for it.
  coarse_t interval_count;
  logic    round_due;
  logic    round_busy;
  logic    round_start;
  logic    any_lan_up;
  logic    port2_up;

  // In the coupling modes port 2 is a PRP LAN, and its nodes still want the
  // box's PRP frame while the ring is cut off on both sides.
  assign any_lan_up  = link.up[PORT_LAN_A] || link.up[PORT_LAN_B];
  assign port2_up    = mode_is_coupling(cfg.cfg.box_mode) && link.up[PORT_INTERLINK];
  assign round_start = round_due && !round_busy && (any_lan_up || port2_up);

  always_ff @(posedge clk) begin
    if (rst) begin
      interval_count <= '0;
      round_due <= 1'b0;
    end else begin
      if (!cfg.cfg.sup_enable) begin
        interval_count <= '0;
      end else if (tick) begin
        if (interval_count + CoarseW'(1) >= cfg.cfg.sup_interval) begin
          interval_count <= '0;
        end else begin
          interval_count <= interval_count + CoarseW'(1);
        end
      end

      if (!cfg.cfg.sup_enable) begin
        round_due <= 1'b0;
      end else if (tick && (interval_count + CoarseW'(1) >= cfg.cfg.sup_interval)) begin
        round_due <= 1'b1;
      end else if (round_start) begin
        round_due <= 1'b0;
      end
    end
  end

  logic frame_sent;

  bnl_sup_tx u_tx (
      .clk         (clk),
      .rst         (rst),
      .round_start (round_start),
      .round_busy  (round_busy),
      .ring_up     (any_lan_up),
      .box_mode    (cfg.cfg.box_mode),
      .box_mac     (cfg.cfg.box_mac),
      .dst_last    (cfg.cfg.sup_dst_last),
      .proxy_forget(cfg.cfg.proxy_forget),
      .now_age     (now_age),
      .req_valid   (table_op.req_valid),
      .req         (table_op.req),
      .req_ready   (table_op.req_ready),
      .resp_valid  (table_op.resp_valid),
      .resp        (table_op.resp),
      .out_valid   (sup_rx.valid),
      .out_word    (sup_rx.word),
      .out_ready   (sup_rx.ready),
      .frame_sent  (frame_sent)
  );

  // LAN SILENCE
  // A life-check interval of zero turns the monitor off.
  coarse_t [NumLans-1:0] silence;
  logic    [NumLans-1:0] silent;
  logic    [NumLans-1:0] went_silent;
  logic    [NumLans-1:0] restored;

  always_ff @(posedge clk) begin
    if (rst) begin
      silence <= '0;
      silent <= '0;
      went_silent <= '0;
      restored <= '0;
    end else begin
      for (int l = 0; l < NumLans; l++) begin
        went_silent[l] <= 1'b0;
        restored[l] <= 1'b0;
        if (activity.lan_good[l]) begin
          silence[l]  <= '0;
          silent[l]   <= 1'b0;
          restored[l] <= silent[l];
        end else if (tick && !silent[l] && cfg.cfg.life_check != '0) begin
          if (silence[l] + CoarseW'(1) >= cfg.cfg.life_check) begin
            silent[l] <= 1'b1;
            went_silent[l] <= 1'b1;
          end
          silence[l] <= silence[l] + CoarseW'(1);
        end
      end
    end
  end

  assign status.lan_silent = silent;

  // EVENTS
  always_comb begin
    events.inc = '0;
    events.inc[BoxBase+int'(MIB_SUP_TX)] = frame_sent;
    events.inc[BoxBase+int'(MIB_LAN_A_SILENT)] = went_silent[0];
    events.inc[BoxBase+int'(MIB_LAN_B_SILENT)] = went_silent[1];
    events.irq = '0;
    events.irq[IRQ_LAN_A_SILENT] = went_silent[0];
    events.irq[IRQ_LAN_B_SILENT] = went_silent[1];
    events.irq[IRQ_LAN_A_RESTORED] = restored[0];
    events.irq[IRQ_LAN_B_RESTORED] = restored[1];
  end

endmodule
