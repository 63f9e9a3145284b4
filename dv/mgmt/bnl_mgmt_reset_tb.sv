// Core resets of the management block while a host word or a table request waits untaken.
module bnl_mgmt_reset_tb;
  import bnl_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int FrameBeats = 8;
  localparam int TableBusyBit = 8;
  localparam int TableDoneBit = 9;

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
  logic [AxilAddrW-1:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic [DataW-1:0] s_axis_tdata = '0;
  logic [DataBytes-1:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic [HostInUserW-1:0] s_axis_tuser = '0;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [DataW-1:0] m_axis_tdata;
  logic [DataBytes-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [HostOutUserW-1:0] m_axis_tuser;
  logic m_axis_tvalid;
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
  assign host_tx.valid = 1'b0;
  assign host_tx.word = '0;
  assign status.free_cells = '0;
  assign status.alloc_cells = '0;
  assign status.buf_error_valid = 1'b0;
  assign status.buf_error_addr = '0;
  assign status.lan_silent = '0;
  assign inject.consumed = '0;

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
      .s_axil_bready (1'b1),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b1),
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

  // SINKS
  // Ingress and the table access grant nothing while the core reset is asserted.
  logic host_ready_on = 1'b1;
  logic table_ready_on = 1'b1;

  assign host_rx.ready = !rst && host_ready_on;
  assign table_op.req_ready = !rst && table_ready_on;

  int frames_good = 0;
  int frames_bad = 0;
  int words_in_frame = 0;

  always @(posedge clk) begin
    if (!rst && host_rx.valid && host_rx.ready) begin
      check(host_rx.word.first == (words_in_frame == 0), "host word out of frame order");
      words_in_frame++;
      if (host_rx.word.last) begin
        if (host_rx.word.error || words_in_frame != FrameBeats) frames_bad++;
        else frames_good++;
        words_in_frame = 0;
      end
    end
    if (rst) words_in_frame = 0;
  end

  // Table responder answering every request three cycles after it is taken
  int table_requests = 0;
  logic [TableIndexW-1:0] taken_index;
  int respond_in = 0;

  always @(posedge clk) begin
    table_op.resp_valid <= 1'b0;
    if (rst) begin
      respond_in = 0;
    end else begin
      if (table_op.req_valid && table_op.req_ready) begin
        table_requests++;
        taken_index = table_op.req.index;
        respond_in  = 3;
      end else if (respond_in > 0) begin
        respond_in--;
        if (respond_in == 0) begin
          table_op.resp_valid <= 1'b1;
          table_op.resp <= '{
              found: 1'b1,
              error: 1'b0,
              index: taken_index ^ 16'h0001,
              entry: '0
          };
        end
      end
    end
  end

  initial begin
    table_op.resp_valid = 1'b0;
    table_op.resp = '0;
  end

  // REGISTER ACCESS
  task automatic write_reg(logic [AxilAddrW-1:0] address, logic [31:0] value);
    logic aw_done;
    logic w_done;
    @(negedge clk);
    s_axil_awaddr = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = value;
    s_axil_wvalid = 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!aw_done || !w_done) begin
      @(posedge clk);
      if (s_axil_awready) aw_done = 1'b1;
      if (s_axil_wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    while (!s_axil_bvalid) @(negedge clk);
    check(s_axil_bresp == 2'b00, $sformatf("write of %h answered %0d", address, s_axil_bresp));
    @(negedge clk);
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

  // HOST STREAM
  task automatic send_frame(int tag);
    for (int beat = 0; beat < FrameBeats; beat++) begin
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = {8'(tag), 8'(beat), 48'h0200_0000_0001};
      s_axis_tkeep  = '1;
      s_axis_tlast  = beat == FrameBeats - 1;
      s_axis_tuser  = HostInUserW'(1 << PORT_LAN_A);
      do @(posedge clk); while (!s_axis_tready);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  // RESET WITH AN OFFER WAITING
  // The core is reset once the offer has waited four cycles with its ready
  // low. Any offer shown while rst is asserted would vanish untaken at the
  // edge that releases it.
  int reset_cycles;
  int offer_resets = 0;

  task automatic core_reset(string what);
    rst <= 1'b1;
    repeat (reset_cycles) begin
      @(posedge clk);
      check(!host_rx.valid && !table_op.req_valid, $sformatf(
            "%s: offer shown during a core reset (host %b, table %b)",
            what,
            host_rx.valid,
            table_op.req_valid
            ));
    end
    rst <= 1'b0;
    offer_resets++;
  endtask

  task automatic wait_offer(bit table_side);
    int waited = 0;
    while (waited < 4) begin
      @(posedge clk);
      if (table_side ? table_op.req_valid && !table_op.req_ready : host_rx.valid && !host_rx.ready)
        waited++;
      else waited = 0;
    end
  endtask

  task automatic host_offer_reset();
    int good_before;
    good_before   = frames_good;
    host_ready_on = 1'b0;
    fork
      send_frame(1);
      begin
        wait_offer(1'b0);
        core_reset("host word");
      end
    join
    wait_cycles(2);
    host_ready_on = 1'b1;
    wait_cycles(20);
    check(frames_good == good_before && words_in_frame == 0,
          "words of the frame cut by the core reset reached the core");

    send_frame(2);
    wait_cycles(20);
    check(frames_good == good_before + 1, "no frame passed after the core reset");
  endtask

  task automatic table_offer_reset();
    logic [31:0] value;
    int requests_before;
    requests_before = table_requests;
    table_ready_on  = 1'b0;
    write_reg(RegTableIndex, 32'h0000_0024);
    write_reg(RegTableControl, 32'(1 << TableBusyBit) | 32'(TABLE_NODE) << 2 | 32'(TABLE_OP_READ));
    wait_offer(1'b1);
    core_reset("table request");
    wait_cycles(4);
    check(!table_op.req_valid && table_requests == requests_before,
          "table request still offered or taken after the core reset");
    read_reg(RegTableControl, value);
    check(!value[TableBusyBit], $sformatf("TABLE_CONTROL reads %h after the core reset", value));

    table_ready_on = 1'b1;
    write_reg(RegTableIndex, 32'h0000_0042);
    write_reg(RegTableControl, 32'(1 << TableBusyBit) | 32'(TABLE_NODE) << 2 | 32'(TABLE_OP_READ));
    do read_reg(RegTableControl, value); while (value[TableBusyBit]);
    check(value[TableDoneBit], $sformatf("TABLE_CONTROL reads %h after a read", value));
    check(table_requests == requests_before + 1, "table read after the core reset not taken");
    read_reg(RegTableIndex, value);
    check(value == 32'h0000_0043, $sformatf("TABLE_INDEX reads %h after the read", value));
  endtask

  // SEQUENCE
  initial begin
    string offer;
    if (!$value$plusargs("offer=%s", offer)) offer = "both";
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    wait_cycles(8);
    rst <= 1'b0;
    rst_bus <= 1'b0;
    wait_cycles(4);

    send_frame(0);
    wait_cycles(20);
    check(frames_good == 1, $sformatf("%0d frames passed before the resets", frames_good));

    for (int round = 0; round < 3; round++) begin
      if (offer == "host" || offer == "both") begin
        $display("BNL_STEP %0d core reset with a host word waiting", cycles);
        host_offer_reset();
      end
      if (offer == "table" || offer == "both") begin
        $display("BNL_STEP %0d core reset with a table request waiting", cycles);
        table_offer_reset();
      end
    end

    check(frames_bad == 0, $sformatf("%0d host frames closed with an error", frames_bad));
    check(offer_resets == (offer == "both" ? 6 : 3), $sformatf(
          "%0d resets with an offer waiting", offer_resets));
    if (errors != 0) $fatal(1, "core reset check found %0d errors", errors);
    $display("BNL_TEST_PASS");
    $finish;
  end

endmodule
