// Supervision rounds in every box mode against a model of the proxy table.
module bnl_sup_tb;
  import bnl_pkg::*;

  localparam int Watchdog = 400_000;
  localparam int BoxBase = NumPorts * MibPerPort;
  localparam logic [MacW-1:0] BoxMac = 48'h02_00_00_00_00_01;
  localparam logic [MacW-1:0] SanMacBase = 48'h02_20_00_00_00_00;
  localparam logic [7:0] DstLast = 8'h42;
  localparam coarse_t ProxyForget = 16'd10;
  localparam port_mask_t MaskInterlink = 4'b0100;
  localparam int FrameBytes = MinStoredBytes;

  logic clk;
  logic rst;

  bnl_cfg_if cfg ();
  bnl_link_if link ();
  bnl_time_if time_bus ();
  bnl_sup_if activity ();
  bnl_rx_if sup_rx ();
  bnl_table_if table_op ();
  bnl_status_if status ();
  bnl_event_if events ();

  bnl_sup dut (
      .clk     (clk),
      .rst     (rst),
      .cfg     (cfg),
      .link    (link),
      .time_bus(time_bus),
      .activity(activity),
      .sup_rx  (sup_rx),
      .table_op(table_op),
      .status  (status),
      .events  (events)
  );

  // CLOCK, TIME AND WATCHDOG
  // Time runs fast, one 65.536 us tick every tick_cycles cycles, so rounds come
  // quickly while proxy ages (T bit 40 up) still move only every 256 ticks.
  int cycle;
  int tick_cycles;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_bus.now <= time_bus.now + (64'd1 << 32) / 64'(tick_cycles);
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic coarse_t now_age();
    return time_bus.now[NodeAgeShift+:CoarseW];
  endfunction

  // PROXY TABLE MODEL
  typedef struct {
    bit valid;
    bit error;
    logic [MacW-1:0] mac;
    coarse_t seen;
  } proxy_t;

  proxy_t proxy[ProxyEntries];
  int ready_percent;
  int out_ready_percent;

  typedef struct {
    int due;
    int index;
  } pending_t;

  pending_t pending[$];
  int last_due;

  function automatic bit proxy_live(input int index);
    return proxy[index].valid && !proxy[index].error
        && coarse_t'(now_age() - proxy[index].seen) <= ProxyForget;
  endfunction

  always @(posedge clk) begin
    table_op.resp_valid <= 1'b0;
    if (rst) begin
      pending.delete();
      table_op.req_ready <= 1'b0;
      last_due = 0;
    end else begin
      if (table_op.req_valid && table_op.req_ready) begin
        last_due = (last_due > cycle + 2) ? last_due + 1 : cycle + 2 + $urandom_range(0, 3);
        pending.push_back('{due: last_due, index: int'(table_op.req.index)});
      end
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        pending_t head;
        table_resp_t resp;
        head = pending.pop_front();
        resp = '0;
        resp.index = TableIndexW'(head.index);
        resp.found = proxy[head.index].valid;
        resp.error = proxy[head.index].error;
        resp.entry[0+:MacW] = proxy[head.index].mac;
        resp.entry[64+:CoarseW] = proxy[head.index].seen;
        table_op.resp <= resp;
        table_op.resp_valid <= 1'b1;
      end
      table_op.req_ready <= ($urandom_range(1, 100) <= ready_percent);
    end
  end

  // EXPECTED FRAMES
  // A round's frames are fixed when it starts, from the mode and the table of
  // that moment. The table is changed only while no round runs.
  typedef struct {
    port_mask_t mask;
    logic [7:0] bytes[FrameBytes];
  } frame_t;

  frame_t expected[$];
  logic [SeqW-1:0] expected_sup_seq;
  int rounds;
  int rounds_by_mode[4];
  int interlink_frames;

  function automatic frame_t build_frame(input logic [MacW-1:0] mac, input logic [7:0] tlv1,
                                         input bit proxied, input port_mask_t mask);
    frame_t frame;
    frame.mask = mask;
    foreach (frame.bytes[i]) frame.bytes[i] = 8'h00;
    for (int i = 0; i < 5; i++) frame.bytes[i] = SupervisionDstPrefix[39-8*i-:8];
    frame.bytes[5] = DstLast;
    for (int i = 0; i < 6; i++) begin
      frame.bytes[6+i]  = mac[MacW-1-8*i-:8];
      frame.bytes[20+i] = mac[MacW-1-8*i-:8];
      if (proxied) frame.bytes[28+i] = BoxMac[MacW-1-8*i-:8];
    end
    frame.bytes[12] = 8'h88;
    frame.bytes[13] = 8'hFB;
    frame.bytes[14] = 8'h00;
    frame.bytes[15] = 8'h01;
    frame.bytes[16] = expected_sup_seq[15:8];
    frame.bytes[17] = expected_sup_seq[7:0];
    frame.bytes[18] = tlv1;
    frame.bytes[19] = 8'd6;
    if (proxied) begin
      frame.bytes[26] = 8'd30;
      frame.bytes[27] = 8'd6;
    end
    expected_sup_seq = expected_sup_seq + SeqW'(1);
    return frame;
  endfunction

  // With both ring links down a coupling round builds the PRP frame for port 2
  // alone, and reads nothing from the table.
  int round_cycles [$];
  int port2_rounds;
  int port2_reads;

  always @(posedge clk) begin
    if (!rst && dut.round_start) begin
      box_mode_e mode;
      logic [7:0] ring_tlv;
      bit coupling;
      bit ring_up;
      mode = cfg.cfg.box_mode;
      ring_tlv = (mode == MODE_PRP) ? 8'd20 : 8'd23;
      coupling = mode == MODE_HSR_PRP_A || mode == MODE_HSR_PRP_B;
      ring_up = link.up[0] || link.up[1];
      check(ring_up || (coupling && link.up[2]), $sformatf(
            "round started in mode %0d with links %b", mode, link.up));
      rounds++;
      rounds_by_mode[int'(mode)]++;
      round_cycles.push_back(cycle);
      if (ring_up) expected.push_back(build_frame(BoxMac, ring_tlv, 1'b0, MaskLans));
      else port2_rounds++;
      if (coupling) expected.push_back(build_frame(BoxMac, 8'd20, 1'b0, MaskInterlink));
      for (int i = 0; i < ProxyEntries; i++) begin
        if (ring_up && proxy_live(i)) begin
          expected.push_back(build_frame(proxy[i].mac, ring_tlv, 1'b1, MaskLans));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && table_op.req_valid && table_op.req_ready && !(link.up[0] || link.up[1])) begin
      port2_reads++;
    end
  end

  // FRAME MONITOR
  logic [7:0] received[FrameBytes];
  port_mask_t received_mask;
  int byte_count;
  int frames;
  int sup_tx_count;

  always @(posedge clk) begin
    if (rst) begin
      sup_rx.ready <= 1'b0;
      byte_count = 0;
      expected.delete();
      expected_sup_seq = '0;
    end else begin
      if (sup_rx.valid && sup_rx.ready) begin
        rx_word_t word;
        word = sup_rx.word;
        check(word.first == (byte_count == 0), "first flag out of place");
        if (word.first) received_mask = word.dest_mask;
        for (int b = 0; b < int'(word.bytes); b++) begin
          if (byte_count < FrameBytes) received[byte_count] = word.data[8*b+:8];
          byte_count++;
        end
        check(!word.error, "error flag on a built frame");
        if (word.last) begin
          frame_t want;
          frames++;
          check(byte_count == FrameBytes, $sformatf("frame of %0d bytes", byte_count));
          if (expected.size() == 0) begin
            check(1'b0, "frame sent that no round called for");
          end else begin
            want = expected.pop_front();
            check(received_mask == want.mask, $sformatf(
                  "frame %0d: mask %b, expected %b", frames, received_mask, want.mask));
            if (received_mask == MaskInterlink) interlink_frames++;
            for (int i = 0; i < FrameBytes; i++) begin
              check(received[i] == want.bytes[i], $sformatf(
                    "frame %0d byte %0d: %02x, expected %02x", frames, i, received[i], want.bytes[i]
                    ));
            end
          end
          byte_count = 0;
        end
      end
      sup_rx.ready <= ($urandom_range(1, 100) <= out_ready_percent);
    end
  end

  // The count of a frame whose last word was taken just before a reset comes
  // in the reset cycle, so it is counted whatever the reset.
  always @(posedge clk) begin
    if (events.inc[BoxBase+int'(MIB_SUP_TX)] === 1'b1) sup_tx_count++;
  end

  // Events other than the supervision and silence counts are never raised.
  always @(posedge clk) begin
    if (!rst) begin
      logic [MibCount-1:0] others;
      others = events.inc;
      others[BoxBase+int'(MIB_SUP_TX)] = 1'b0;
      others[BoxBase+int'(MIB_LAN_A_SILENT)] = 1'b0;
      others[BoxBase+int'(MIB_LAN_B_SILENT)] = 1'b0;
      check(others == '0, "unexpected counter increment");
    end
  end

  // SILENCE EVENTS
  int silent_count [NumLans];
  int silent_irqs  [NumLans];
  int restored_irqs[NumLans];

  always @(posedge clk) begin
    if (!rst) begin
      if (events.inc[BoxBase+int'(MIB_LAN_A_SILENT)]) silent_count[0]++;
      if (events.inc[BoxBase+int'(MIB_LAN_B_SILENT)]) silent_count[1]++;
      if (events.irq[IRQ_LAN_A_SILENT]) silent_irqs[0]++;
      if (events.irq[IRQ_LAN_B_SILENT]) silent_irqs[1]++;
      if (events.irq[IRQ_LAN_A_RESTORED]) restored_irqs[0]++;
      if (events.irq[IRQ_LAN_B_RESTORED]) restored_irqs[1]++;
    end
  end

  // STEPS
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_rounds(input int count);
    int target;
    target = rounds + count;
    while (rounds < target) @(posedge clk);
  endtask

  // Stops the rounds and waits until the last one has been sent in full.
  task automatic drain();
    cfg.cfg.sup_enable <= 1'b0;
    wait_cycles(2);
    while (dut.round_busy || sup_rx.valid || expected.size() != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  task automatic set_mode(input box_mode_e mode, input bit while_running);
    if (while_running) begin
      wait_cycles($urandom_range(1, 4 * tick_cycles));
      cfg.cfg.box_mode <= mode;
    end else begin
      drain();
      cfg.cfg.box_mode   <= mode;
      cfg.cfg.sup_enable <= 1'b1;
    end
  endtask

  task automatic fill_table(input int live, input int dead, input int broken);
    int index;
    foreach (proxy[i]) proxy[i] = '{valid: 1'b0, error: 1'b0, mac: '0, seen: '0};
    for (int n = 0; n < live + dead + broken; n++) begin
      do
      index = (n == 0) ? 0 : (n == 1) ? ProxyEntries - 1 : $urandom_range(0, ProxyEntries - 1);
      while (proxy[index].valid);
      proxy[index].valid = 1'b1;
      proxy[index].mac   = SanMacBase + MacW'(index);
      proxy[index].seen  = (n < live || n >= live + dead) ? now_age() : now_age() - 16'd100;
      proxy[index].error = (n >= live + dead);
    end
  endtask

  int round_count;
  int live_proxies;
  bit port2_only;  // the steps with both ring-port links down alone
  bit reset_offers;  // the core resets with an offer waiting alone
  int reset_cycles;
  int offer_resets;

  // RESET WITH AN OFFER WAITING
  // The sink of one side holds its ready low until the offer has waited a few
  // cycles, and the core is then reset for reset_cycles cycles. No offer may
  // be shown while the reset is asserted, because it would vanish untaken at
  // the edge that ends the reset.
  task automatic reset_with_offer(input bit frame_side);
    int waited;
    int saved_ready;
    int saved_out_ready;

    saved_ready = ready_percent;
    saved_out_ready = out_ready_percent;
    if (frame_side) out_ready_percent = 0;
    else ready_percent = 0;
    cfg.cfg.sup_enable <= 1'b1;

    waited = 0;
    while (waited < 4) begin
      @(posedge clk);
      if (frame_side ? sup_rx.valid && !sup_rx.ready : table_op.req_valid && !table_op.req_ready)
        waited++;
      else waited = 0;
    end

    rst <= 1'b1;
    repeat (reset_cycles) begin
      @(posedge clk);
      check(!sup_rx.valid && !table_op.req_valid, $sformatf(
            "offer shown during a core reset (frame %b, table %b)", sup_rx.valid, table_op.req_valid
            ));
    end
    rst <= 1'b0;
    offer_resets++;

    ready_percent = saved_ready;
    out_ready_percent = saved_out_ready;
    wait_cycles(2);
    check(!sup_rx.valid && !table_op.req_valid, "offer shown after a core reset");
  endtask

  localparam coarse_t Port2Interval = 16'd3;

  initial begin
    box_mode_e modes[$];
    box_mode_e coupling_modes[2];
    int rounds_before;
    int frames_before;

    coupling_modes = '{MODE_HSR_PRP_A, MODE_HSR_PRP_B};
    if (!$value$plusargs("tick_cycles=%d", tick_cycles)) tick_cycles = 128;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("out_ready=%d", out_ready_percent)) out_ready_percent = 80;
    if (!$value$plusargs("rounds=%d", round_count)) round_count = 4;
    if (!$value$plusargs("proxies=%d", live_proxies)) live_proxies = 5;
    port2_only   = $test$plusargs("port2_only");
    reset_offers = $test$plusargs("reset_offers");
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    rst = 1'b1;
    cycle = 0;
    errors = 0;
    expected_sup_seq = '0;
    time_bus.now = 64'h0000_0123_0000_0000;
    time_bus.ref_cycle = '0;
    time_bus.ref_time = '0;
    cfg.cfg = '0;
    cfg.cfg.box_mac = BoxMac;
    cfg.cfg.box_mode = MODE_PRP;
    cfg.cfg.prp_net_id = 3'd1;
    cfg.cfg.proxy_forget = ProxyForget;
    cfg.cfg.sup_interval = 16'd2;
    cfg.cfg.sup_dst_last = DstLast;
    cfg.cfg.sup_enable = 1'b0;
    cfg.cfg.life_check = '0;
    link.up = 4'b1111;
    link.good = 4'b1111;
    activity.lan_good = '0;
    activity.sup_valid = 1'b0;
    activity.sup_port = PORT_LAN_A;
    activity.sup_tlv_type = '0;
    activity.sup_mac = '0;
    activity.sup_seq = '0;
    table_op.resp = '0;
    fill_table(live_proxies, 3, 2);
    wait_cycles(10);
    rst <= 1'b0;
    wait_cycles(10);

    if (reset_offers) begin
      // One-cycle core resets with a table read, then a frame word, left waiting
      for (int r = 0; r < 3; r++) begin
        box_mode_e mode;
        mode = (r == 1) ? MODE_HSR_PRP_A : MODE_PRP;
        $display("BNL_STEP %0d reset with a table read waiting, mode %s", cycle, mode.name());
        cfg.cfg.box_mode <= mode;
        reset_with_offer(1'b0);
        wait_rounds(round_count);
        $display("BNL_STEP %0d reset with a frame word waiting, mode %s", cycle, mode.name());
        reset_with_offer(1'b1);
        wait_rounds(round_count);
      end
      drain();
      check(offer_resets == 6, $sformatf("%0d of 6 resets with an offer waiting", offer_resets));
    end

    if (!port2_only && !reset_offers) begin
      // Every mode in turn, once switched while idle and once in mid-round
      $display("BNL_STEP %0d modes", cycle);
      cfg.cfg.sup_enable <= 1'b1;
      modes = '{
          MODE_PRP,
          MODE_HSR_SAN,
          MODE_HSR_PRP_A,
          MODE_HSR_PRP_B,
          MODE_PRP,
          MODE_HSR_PRP_B,
          MODE_HSR_SAN,
          MODE_HSR_PRP_A,
          MODE_PRP
      };
      foreach (modes[m]) begin
        set_mode(modes[m], m >= 5);
        wait_rounds(round_count);
      end

      // A smaller table, and an empty one
      $display("BNL_STEP %0d table changes", cycle);
      drain();
      fill_table(1, 6, 1);
      cfg.cfg.box_mode   <= MODE_HSR_PRP_A;
      cfg.cfg.sup_enable <= 1'b1;
      wait_rounds(round_count);
      drain();
      fill_table(0, 0, 0);
      cfg.cfg.sup_enable <= 1'b1;
      wait_rounds(round_count);
      drain();
      fill_table(live_proxies, 3, 2);
      cfg.cfg.sup_enable <= 1'b1;
    end

    // No round in HSR-SAN mode while both ring-port links are down
    if (!reset_offers) begin
      $display("BNL_STEP %0d ring links down", cycle);
      cfg.cfg.box_mode   <= MODE_HSR_SAN;
      cfg.cfg.sup_enable <= 1'b1;
      wait_rounds(1);
      link.up <= 4'b1100;
      wait_cycles(1);
      while (dut.round_busy || sup_rx.valid || expected.size() != 0) @(posedge clk);
      rounds_before = rounds;
      frames_before = frames;
      wait_cycles(20 * tick_cycles);
      check(rounds == rounds_before, "HSR-SAN round started with both ring-port links down");
      check(frames == frames_before, "HSR-SAN frame sent with both ring-port links down");
      link.up <= 4'b1101;
      wait_rounds(round_count);
      link.up <= 4'b0010;
      wait_rounds(round_count);
      link.up <= 4'b1111;

      // Coupling modes with both ring-port links down and port 2 up
      foreach (coupling_modes[m]) begin
        $display("BNL_STEP %0d %s, ring links down, port 2 up", cycle, coupling_modes[m].name());
        drain();
        link.up <= 4'b1100;
        cfg.cfg.box_mode <= coupling_modes[m];
        cfg.cfg.sup_interval <= Port2Interval;
        cfg.cfg.sup_enable <= 1'b1;
        wait_cycles(1);
        round_cycles.delete();
        rounds_before = port2_rounds;
        frames_before = interlink_frames;
        port2_reads   = 0;
        wait_rounds(round_count + 1);
        drain();
        check(port2_rounds - rounds_before == round_count + 1, $sformatf(
              "%0d of %0d rounds built for port 2 alone",
              port2_rounds - rounds_before,
              round_count + 1
              ));
        check(interlink_frames - frames_before == round_count + 1, $sformatf(
              "%0d port 2 frames in %0d rounds", interlink_frames - frames_before, round_count + 1
              ));
        check(port2_reads == 0, $sformatf("%0d proxy reads with the ring down", port2_reads));
        for (int r = 1; r < round_cycles.size(); r++) begin
          check(round_cycles[r] - round_cycles[r-1] == int'(Port2Interval) * tick_cycles, $sformatf(
                "rounds %0d cycles apart, %0d expected",
                round_cycles[r] - round_cycles[r-1],
                int'(Port2Interval) * tick_cycles
                ));
        end

        // and none once port 2 is down as well
        link.up <= 4'b1000;
        cfg.cfg.sup_enable <= 1'b1;
        wait_cycles(1);
        rounds_before = rounds;
        frames_before = frames;
        wait_cycles(4 * int'(Port2Interval) * tick_cycles);
        check(rounds == rounds_before, "round started with ring-port and port 2 links down");
        check(frames == frames_before, "frame sent with ring-port and port 2 links down");
        drain();
        link.up <= 4'b1111;
        cfg.cfg.sup_interval <= 16'd2;
        cfg.cfg.sup_enable <= 1'b1;
        wait_rounds(1);
      end
    end

    if (!port2_only && !reset_offers) begin
      // Silence timers of ring ports A and B in an HSR mode
      $display("BNL_STEP %0d silence", cycle);
      cfg.cfg.box_mode   <= MODE_HSR_SAN;
      cfg.cfg.life_check <= 16'd3;
      for (int t = 0; t < 12; t++) begin
        activity.lan_good <= 2'b01;
        wait_cycles(1);
        activity.lan_good <= 2'b00;
        wait_cycles(tick_cycles - 1);
      end
      check(status.lan_silent == 2'b10, $sformatf(
            "silent %b after port B went quiet", status.lan_silent));
      activity.lan_good <= 2'b10;
      wait_cycles(1);
      activity.lan_good <= 2'b00;
      wait_cycles(4);
      check(status.lan_silent == 2'b00, "port B still silent after a good frame");
      check(silent_count[0] == 0 && silent_irqs[0] == 0, "port A reported silent");
      check(silent_count[1] == 1 && silent_irqs[1] == 1, $sformatf(
            "port B silent %0d times, %0d interrupts", silent_count[1], silent_irqs[1]));
      check(restored_irqs[1] == 1 && restored_irqs[0] == 0, "restored interrupts");
      cfg.cfg.life_check <= '0;
    end

    // Totals
    drain();
    check(expected.size() == 0, $sformatf("%0d frames never sent", expected.size()));
    check(sup_tx_count == frames, $sformatf(
          "MIB_SUP_TX counted %0d of %0d frames", sup_tx_count, frames));
    for (int m = 0; m < 4; m++) begin
      if (port2_only && m != int'(MODE_HSR_PRP_A) && m != int'(MODE_HSR_PRP_B)) continue;
      if (reset_offers && m != int'(MODE_PRP) && m != int'(MODE_HSR_PRP_A)) continue;
      check(rounds_by_mode[m] >= round_count, $sformatf(
            "%0d rounds in mode %0d", rounds_by_mode[m], m));
    end

    // A round cut short by a reset sends fewer frames than it called for, and
    // the frames after each reset are compared one by one above.
    if (!reset_offers) begin
      check(interlink_frames == rounds_by_mode[MODE_HSR_PRP_A] + rounds_by_mode[MODE_HSR_PRP_B],
            "interlink frames differ from coupling rounds");
    end
    $display("BNL_INFO rounds=%0d frames=%0d interlink=%0d by_mode=%p", rounds, frames,
             interlink_frames, rounds_by_mode);
    if (errors == 0) $display("BNL_TEST_PASS");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
