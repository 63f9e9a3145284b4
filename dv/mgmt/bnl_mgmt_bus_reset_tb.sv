// Bus and core resets of the management block while a host beat and two register responses wait untaken.
module bnl_mgmt_bus_reset_tb;
  import bnl_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int FrameCount = 3;
  localparam int FrameBytes = 300;
  localparam int FrameBeats = (FrameBytes + DataBytes - 1) / DataBytes;
  localparam int BeatsBeforeStall = 2;
  localparam int QuietCycles = 60;
  localparam int UserErrorBit = 2;
  localparam logic [31:0] IrqEnableValue = 32'h0000_0001;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_bus = 1'b1;
  int   cycles = 0;
  int   errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "cycle watchdog expired after %0d cycles", cycles);
  end

  // PINS
  logic [AxilAddrW-1:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [AxilDataW-1:0] s_axil_wdata = '0;
  logic [AxilDataW/8-1:0] s_axil_wstrb = '1;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [AxilAddrW-1:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [DataW-1:0] m_axis_tdata;
  logic [DataBytes-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [HostOutUserW-1:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic s_axis_tready;
  logic irq;

  // UNIT INTERFACES
  bnl_cfg_if cfg ();
  bnl_link_if link ();
  bnl_time_if time_bus ();
  bnl_rx_if host_rx ();
  bnl_tx_if host_tx ();
  bnl_stat_if port_stat[NumXgmii] ();
  bnl_status_if status ();
  bnl_event_if events[6] ();
  bnl_table_if table_op ();
  bnl_inject_if inject ();

  assign link.up = '1;
  assign link.good = '1;
  assign time_bus.now = '0;
  assign time_bus.ref_cycle = '0;
  assign time_bus.ref_time = '0;
  assign host_rx.ready = !rst;
  assign status.free_cells = '0;
  assign status.alloc_cells = '0;
  assign status.buf_error_valid = 1'b0;
  assign status.buf_error_addr = '0;
  assign status.lan_silent = '0;
  assign inject.consumed = '0;
  assign table_op.req_ready = !rst;
  assign table_op.resp_valid = 1'b0;
  assign table_op.resp = '0;

  for (genvar i = 0; i < NumXgmii; i++) begin : g_stat
    assign port_stat[i].valid = 1'b0;
    assign port_stat[i].stat  = '0;
  end

  for (genvar i = 0; i < 6; i++) begin : g_events
    assign events[i].inc = '0;
    assign events[i].irq = '0;
  end

  bnl_mgmt u_dut (
      .clk           (clk),
      .rst           (rst),
      .rst_bus       (rst_bus),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axis_tdata  ('0),
      .s_axis_tkeep  ('0),
      .s_axis_tlast  (1'b0),
      .s_axis_tuser  ('0),
      .s_axis_tvalid (1'b0),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .irq           (irq),
      .datapath_busy (1'b0),
      .cfg           (cfg),
      .link          (link),
      .time_bus      (time_bus),
      .host_rx       (host_rx),
      .host_tx       (host_tx),
      .port_stat     (port_stat),
      .status        (status),
      .events        (events),
      .table_op      (table_op),
      .inject        (inject)
  );

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check(logic condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // FRAME CONTENTS
  // Broadcast frames from the interlink. Byte 0 of every later beat holds the
  // frame number and byte 1 the beat number, so a beat can be told apart by
  // its first two bytes even when it is the short last beat.
  function automatic logic [DataW-1:0] beat_data(int frame, int beat);
    if (beat == 0) return {8'h00, 8'(frame), 48'hFFFF_FFFF_FFFF};
    return {4{8'(beat), 8'(frame)}};
  endfunction

  function automatic int beat_bytes(int beat);
    if (beat < FrameBeats - 1) return DataBytes;
    return FrameBytes - DataBytes * (FrameBeats - 1);
  endfunction

  // EDITOR HOST CONTEXT
  // The words come from core state, so a core reset loses those not yet taken.
  int   source_frame = 0;
  int   source_beat = 0;
  logic source_on = 1'b0;

  assign host_tx.valid = source_on && !rst && source_frame < FrameCount;

  always_comb begin
    host_tx.word = '0;
    host_tx.word.data = beat_data(source_frame, source_beat);
    host_tx.word.bytes = BytesW'(beat_bytes(source_beat));
    host_tx.word.first = source_beat == 0;
    host_tx.word.last = source_beat == FrameBeats - 1;
    host_tx.word.src = PORT_INTERLINK;
  end

  always @(posedge clk) begin
    if (rst) begin
      if (source_on) source_frame <= FrameCount;
    end else if (host_tx.valid && host_tx.ready) begin
      if (source_beat == FrameBeats - 1) begin
        source_beat  <= 0;
        source_frame <= source_frame + 1;
      end else begin
        source_beat <= source_beat + 1;
      end
    end
  end

  // HOST STREAM SINK
  // The sink shares rst_bus with the register master, so it forgets a packet
  // that it has part of when the bus is reset.
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [DataBytes-1:0] keep;
    logic last;
    logic [HostOutUserW-1:0] user;
  } beat_t;

  logic sink_hold = 1'b1;  // stall once the first beats are in
  logic sink_release = 1'b0;
  int beats_taken = 0;
  beat_t open_packet[$];
  beat_t packets[$][$];

  assign m_axis_tready = sink_release || (!sink_hold && beats_taken < BeatsBeforeStall);

  always @(posedge clk) begin
    if (rst_bus) open_packet.delete();
    if (m_axis_tvalid && m_axis_tready) begin
      beats_taken <= beats_taken + 1;
      open_packet.push_back('{data: m_axis_tdata, keep: m_axis_tkeep, last: m_axis_tlast,
                            user: m_axis_tuser});
      if (m_axis_tlast) begin
        packets.push_back(open_packet);
        open_packet.delete();
      end
    end
  end

  function automatic string describe(beat_t packet[$]);
    int bytes = 0;
    foreach (packet[i]) bytes += $countones(packet[i].keep);
    if (packet.size() == 0) return "no packet";
    return $sformatf(
        "%0d bytes in %0d beats, first beat %h, error flag %b",
        bytes,
        packet.size(),
        packet[0].data,
        packet[packet.size()-1].user[UserErrorBit]
    );
  endfunction

  function automatic logic is_frame(beat_t packet[$], int frame);
    if (packet.size() != FrameBeats) return 1'b0;
    foreach (packet[i]) begin
      logic [DataBytes-1:0] keep;
      logic [DataW-1:0] mask;
      keep = DataBytes'((1 << beat_bytes(i)) - 1);
      for (int lane = 0; lane < DataBytes; lane++) mask[lane*8+:8] = {8{keep[lane]}};
      if (packet[i].keep != keep || packet[i].last != (i == FrameBeats - 1)) return 1'b0;
      if ((packet[i].data & mask) != (beat_data(frame, i) & mask)) return 1'b0;
      if (packet[i].user != {1'b0, 1'b0, PORT_INTERLINK}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // REGISTER MASTER
  int b_taken = 0;
  int r_taken = 0;

  always @(posedge clk) begin
    if (s_axil_bvalid && s_axil_bready) b_taken <= b_taken + 1;
    if (s_axil_rvalid && s_axil_rready) r_taken <= r_taken + 1;
  end

  task automatic post_requests();
    logic aw_done = 1'b0;
    logic w_done = 1'b0;
    logic ar_done = 1'b0;
    @(negedge clk);
    s_axil_awaddr  = RegIrqEnable;
    s_axil_wdata   = IrqEnableValue;
    s_axil_araddr  = RegSeqWindow;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_arvalid = 1'b1;
    while (!aw_done || !w_done || !ar_done) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      if (s_axil_arvalid && s_axil_arready) ar_done = 1'b1;
      @(negedge clk);
      s_axil_awvalid = !aw_done;
      s_axil_wvalid  = !w_done;
      s_axil_arvalid = !ar_done;
    end
    while (!s_axil_bvalid || !s_axil_rvalid) @(negedge clk);
  endtask

  task automatic read_reg(logic [AxilAddrW-1:0] address, output logic [31:0] value);
    @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    value = s_axil_rdata;
    @(negedge clk);
  endtask

  // RESET CHECKS
  // Every ready output is low in each cycle of either reset, and every valid
  // output of the bus side is low in each cycle of a bus reset.
  logic bus_reset_seen = 1'b0;
  int   reset_cycles_seen = 0;

  always @(posedge clk) begin
    if (bus_reset_seen && (rst || rst_bus)) begin
      reset_cycles_seen <= reset_cycles_seen + 1;
      check(!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axis_tready, $sformatf(
            {
              "cycle %0d, rst %b rst_bus %b: expected every ready low, seen ",
              "awready %b wready %b arready %b s_axis_tready %b"
            },
            cycles,
            rst,
            rst_bus,
            s_axil_awready,
            s_axil_wready,
            s_axil_arready,
            s_axis_tready
            ));
    end
    if (bus_reset_seen && rst_bus) begin
      check(!m_axis_tvalid && !s_axil_bvalid && !s_axil_rvalid, $sformatf(
            {
              "cycle %0d, rst_bus %b, readies high: expected every valid low, seen ",
              "m_axis_tvalid %b s_axil_bvalid %b s_axil_rvalid %b"
            },
            cycles,
            rst_bus,
            m_axis_tvalid,
            s_axil_bvalid,
            s_axil_rvalid
            ));
    end
  end

  // SEQUENCE
  initial begin
    string reset;
    int reset_cycles;
    int responses_before;
    logic [31:0] value;
    if (!$value$plusargs("reset=%s", reset)) reset = "bus";
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    wait_cycles(8);
    rst <= 1'b0;
    rst_bus <= 1'b0;
    bus_reset_seen <= 1'b1;
    wait_cycles(4);

    // Stall the host with the third beat of the first frame on the bus
    @(negedge clk);
    source_on = 1'b1;
    sink_hold = 1'b0;
    while (beats_taken < BeatsBeforeStall) @(negedge clk);
    post_requests();
    wait_cycles(8);
    check(m_axis_tvalid && m_axis_tdata == beat_data(0, BeatsBeforeStall), $sformatf(
          "expected beat %0d of frame 0 waiting, seen tvalid %b data %h",
          BeatsBeforeStall,
          m_axis_tvalid,
          m_axis_tdata
          ));

    $display("BNL_STEP %0d %s reset of %0d cycles with beat %0d and two responses waiting", cycles,
             reset, reset_cycles, BeatsBeforeStall);
    @(negedge clk);
    if (reset == "core") rst = 1'b1;
    else rst_bus = 1'b1;
    sink_release  = 1'b1;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    wait_cycles(reset_cycles);
    @(negedge clk);
    rst = 1'b0;
    rst_bus = 1'b0;
    wait_cycles(QuietCycles);
    while (source_frame < FrameCount && reset != "core") @(negedge clk);
    wait_cycles(QuietCycles);
    check(reset_cycles_seen == reset_cycles, $sformatf(
          "%0d reset cycles checked, expected %0d", reset_cycles_seen, reset_cycles));

    if (reset == "core") begin
      // The bus side keeps its state, so the waiting beats and responses are
      // delivered and the open packet is closed with the error flag.
      check(b_taken == 1 && r_taken == 1, $sformatf(
            "expected one write and one read response, seen %0d and %0d", b_taken, r_taken));
      check(packets.size() == 1, $sformatf(
            "expected one packet after the core reset, seen %0d", packets.size()));
      if (packets.size() > 0) begin
        beat_t packet  [$];
        beat_t closing;
        string seen;
        packet = packets[0];
        closing = packet[packet.size()-1];
        seen = describe(packet);
        check(
            packet.size() == BeatsBeforeStall + 3 && closing.user[UserErrorBit]
              && closing.keep == DataBytes'(1),
            $sformatf("expected frame 0 closed by an error beat after beat 4, seen %s", seen));
      end
    end else begin
      // Nothing asked before the reset may be answered after it, and the
      // next packet starts a frame.
      check(b_taken == 0 && r_taken == 0, $sformatf(
            {
              "expected no response to requests made before the bus reset, ",
              "seen %0d write and %0d read responses"
            },
            b_taken,
            r_taken
            ));
      check(packets.size() == FrameCount - 1, $sformatf(
            "expected %0d packets after the bus reset, seen %0d", FrameCount - 1, packets.size()));
      for (int frame = 1; frame < FrameCount && frame <= packets.size(); frame++) begin
        string seen;
        seen = describe(packets[frame-1]);
        check(is_frame(packets[frame-1], frame), $sformatf(
              {
                "packet %0d after the bus reset: expected frame %0d alone, %0d bytes with the ",
                "error flag clear, seen %s"
              },
              frame,
              frame,
              FrameBytes,
              seen
              ));
      end

      // The register port answers a new request once
      responses_before = r_taken + b_taken;
      read_reg(RegIrqEnable, value);
      wait_cycles(8);
      check(r_taken + b_taken == responses_before + 1, $sformatf(
            "a read after the reset: expected one response, seen %0d",
            r_taken + b_taken - responses_before
            ));
    end

    if (errors != 0) $fatal(1, "%s reset check found %0d errors", reset, errors);
    $display("BNL_TEST_PASS");
    $finish;
  end

endmodule
