// Top-level testbench of the redundancy box.
// Models keep their own state in variables updated in order within one edge.
/* verilator lint_off BLKSEQ */
// Model counters start at their declared values and are updated in place.
/* verilator lint_off PROCASSINIT */
// Waits use delays chosen by each test.
/* verilator lint_off ZERODLY */
// Associative array iterators return int by definition.
/* verilator lint_off WIDTHTRUNC */
// Counts are widened to the 64-bit counter width on purpose.
/* verilator lint_off WIDTHEXPAND */
module bnl_tb;
  timeunit 1ns; timeprecision 1fs;

  import bnl_pkg::*;
  import bnl_tb_pkg::*;
  import bnl_ref_model::*;
  import bnl_ring_model::*;

  // CLOCKS
  // Each port runs a few ppm off nominal and at its own phase.
  localparam realtime CorePeriod = 1.7391304;
  localparam realtime LanAPeriod = 6.4 * (1.0 + 40.0e-6);
  localparam realtime LanBPeriod = 6.4 * (1.0 - 30.0e-6);
  localparam realtime InterlinkPeriod = 6.4 * (1.0 + 10.0e-6);
  localparam realtime PortPeriod = 6.4;

  logic clk_core = 1'b0;
  logic lan_a_clk = 1'b0;
  logic lan_b_clk = 1'b0;
  logic interlink_clk = 1'b0;

  // A test may run the core below its specified rate (+core_period_ns).
  realtime core_period = CorePeriod;

  initial begin
    void'($value$plusargs("core_period_ns=%f", core_period));
    forever #(core_period / 2) clk_core = ~clk_core;
  end

  initial begin
    #0.37;
    forever #(LanAPeriod / 2) lan_a_clk = ~lan_a_clk;
  end

  // A test may set LAN B's offset in ppm, positive for a faster clock (+lan_b_ppm).
  realtime lan_b_period = LanBPeriod;

  initial begin
    real lan_b_ppm;
    if ($value$plusargs("lan_b_ppm=%f", lan_b_ppm))
      lan_b_period = PortPeriod * (1.0 - lan_b_ppm * 1.0e-6);
    #1.91;
    forever #(lan_b_period / 2) lan_b_clk = ~lan_b_clk;
  end

  initial begin
    #4.13;
    forever #(InterlinkPeriod / 2) interlink_clk = ~interlink_clk;
  end

  // RESETS
  logic rst_core = 1'b1;
  logic rst_bus = 1'b1;
  logic lan_a_rst = 1'b1;
  logic lan_b_rst = 1'b1;
  logic interlink_rst = 1'b1;

  // DEVICE PORTS
  logic irq;
  logic [DataW-1:0] lan_a_rxd;
  logic [XgmiiCtlW-1:0] lan_a_rxc;
  logic [DataW-1:0] lan_a_txd;
  logic [XgmiiCtlW-1:0] lan_a_txc;
  logic [DataW-1:0] lan_b_rxd;
  logic [XgmiiCtlW-1:0] lan_b_rxc;
  logic [DataW-1:0] lan_b_txd;
  logic [XgmiiCtlW-1:0] lan_b_txc;
  logic [DataW-1:0] interlink_rxd;
  logic [XgmiiCtlW-1:0] interlink_rxc;
  logic [DataW-1:0] interlink_txd;
  logic [XgmiiCtlW-1:0] interlink_txc;
  logic [AxilAddrW-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AxilDataW-1:0] s_axil_wdata;
  logic [AxilDataW/8-1:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AxilAddrW-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [DataW-1:0] s_axis_tdata;
  logic [DataBytes-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic [HostInUserW-1:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [DataW-1:0] m_axis_tdata;
  logic [DataBytes-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [HostOutUserW-1:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;

  bnl_top dut (
      .clk_core(clk_core),
      .rst_core(rst_core),
      .rst_bus(rst_bus),
      .irq(irq),
      .lan_a_clk(lan_a_clk),
      .lan_a_rst(lan_a_rst),
      .lan_a_rxd(lan_a_rxd),
      .lan_a_rxc(lan_a_rxc),
      .lan_a_txd(lan_a_txd),
      .lan_a_txc(lan_a_txc),
      .lan_b_clk(lan_b_clk),
      .lan_b_rst(lan_b_rst),
      .lan_b_rxd(lan_b_rxd),
      .lan_b_rxc(lan_b_rxc),
      .lan_b_txd(lan_b_txd),
      .lan_b_txc(lan_b_txc),
      .interlink_clk(interlink_clk),
      .interlink_rst(interlink_rst),
      .interlink_rxd(interlink_rxd),
      .interlink_rxc(interlink_rxc),
      .interlink_txd(interlink_txd),
      .interlink_txc(interlink_txc),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  // BUS-FUNCTIONAL MODELS
  bnl_xgmii_driver lan_a_in (
      .clk(lan_a_clk),
      .xgmii_d(lan_a_rxd),
      .xgmii_c(lan_a_rxc)
  );

  bnl_xgmii_driver lan_b_in (
      .clk(lan_b_clk),
      .xgmii_d(lan_b_rxd),
      .xgmii_c(lan_b_rxc)
  );

  bnl_xgmii_driver interlink_in (
      .clk(interlink_clk),
      .xgmii_d(interlink_rxd),
      .xgmii_c(interlink_rxc)
  );

  bnl_xgmii_monitor lan_a_out (
      .clk(lan_a_clk),
      .xgmii_d(lan_a_txd),
      .xgmii_c(lan_a_txc)
  );

  bnl_xgmii_monitor lan_b_out (
      .clk(lan_b_clk),
      .xgmii_d(lan_b_txd),
      .xgmii_c(lan_b_txc)
  );

  bnl_xgmii_monitor interlink_out (
      .clk(interlink_clk),
      .xgmii_d(interlink_txd),
      .xgmii_c(interlink_txc)
  );

  bnl_axil_master #(
      .AddrW(AxilAddrW),
      .DataW(AxilDataW)
  ) axil (
      .clk(clk_core),
      .rst(rst_bus),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  bnl_axis_source #(
      .UserW(HostInUserW)
  ) host_in (
      .clk(clk_core),
      .rst(rst_bus),
      .tdata(s_axis_tdata),
      .tkeep(s_axis_tkeep),
      .tlast(s_axis_tlast),
      .tuser(s_axis_tuser),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready)
  );

  bnl_axis_sink #(
      .UserW(HostOutUserW)
  ) host_out (
      .clk(clk_core),
      .rst(rst_bus),
      .tdata(m_axis_tdata),
      .tkeep(m_axis_tkeep),
      .tlast(m_axis_tlast),
      .tuser(m_axis_tuser),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready)
  );

  // SCOREBOARD STATE
  prp_model model;
  ring_model ring;  // closes the ring ports in the HSR modes
  string test_name = "top_lan_to_interlink";
  string pcap_dir = "";
  string pcap_name;  // file prefix of the egress pcaps
  string case_dir = "dv/tests/cases";
  pcap_writer egress_pcap[4];
  longint core_cycles = 0;
  longint max_cycles = 4_000_000;
  int tb_errors = 0;
  string last_step = "power-up";
  // A static flag, so that a forked reader sees the test clear it.
  bit background_reads = 0;
  int tag_counter = 1;
  logic [15:0] next_seq[int];
  realtime latency_start[logic [63:0]];
  int latency_max = -1;
  int latency_samples = 0;
  bit measure_latency = 0;
  bit track_pairs = 0;
  realtime copy_end[2][logic [63:0]];  // last word of each LAN copy
  bit order_checks = 0;
  realtime kept_copy_end[2][logic [63:0]];  // last word of each LAN copy its MAC keeps
  realtime watched[logic [63:0]];  // interlink arrival of frames a test follows
  int required_evictions_zero = 0;
  bit record_lan_a = 0;
  byte_q_t lan_a_order[$];  // LAN A egress frames in order, while recorded

  localparam mac_t DstUnicast = 48'h02_00_00_00_30_01;
  localparam mac_t BoxMac = 48'h02_00_00_00_00_01;
  localparam mac_t Broadcast = 48'hFF_FF_FF_FF_FF_FF;

  function automatic void tb_fail(string text);
    tb_errors++;
    $error("%s", text);
  endfunction

  function automatic void step(string text);
    $display("BNL_STEP %0t %s", $realtime, text);
    last_step = text;
  endfunction

  // WATCHDOG
  always @(posedge clk_core) begin
    core_cycles++;
    if (core_cycles > max_cycles) begin
      $fatal(
          1, "watchdog: %s after %0d core cycles in step %s, idle A=%0d B=%0d IL=%0d host=%0d%s",
          test_name, core_cycles, last_step, lan_a_in.idle(), lan_b_in.idle(), interlink_in.idle(),
          host_in.idle(), $sformatf(" tvalid=%b tready=%b", s_axis_tvalid, s_axis_tready));
    end
  end

  // The interrupt line must be known once resets have been applied.
  bit irq_unknown_seen = 0;
  always @(posedge clk_core) begin
    if (lan_a_out.armed && $isunknown(irq) && !irq_unknown_seen) begin
      irq_unknown_seen = 1;
      tb_fail("irq output unknown");
    end
  end

  // MODEL FEED
  // The model sees each ingress frame when its last word is on the pins,
  // so copies from the two LANs reach it in the order the box sees them.
  always @(posedge lan_a_clk) begin
    while (lan_a_in.done.size() > 0) begin
      automatic xgmii_item item = lan_a_in.done.pop_front();
      if (!item.unmodelled) begin
        model.lan_in(0, item.data, item.code_error_at >= 0, item.tolerant, item.truncate_at >= 0);
      end
      if (measure_latency) latency_start[key_of_lan(item.data)] = item.end_time;
      if (track_pairs) copy_end[0][key_of_lan(item.data)] = item.end_time;
      if (order_checks && kept_by_mac(item)) begin
        kept_copy_end[0][key_of_lan(item.data)] = item.end_time;
      end
    end
  end

  always @(posedge lan_b_clk) begin
    while (lan_b_in.done.size() > 0) begin
      automatic xgmii_item item = lan_b_in.done.pop_front();
      if (!item.unmodelled) begin
        model.lan_in(1, item.data, item.code_error_at >= 0, item.tolerant, item.truncate_at >= 0);
      end
      if (track_pairs) copy_end[1][key_of_lan(item.data)] = item.end_time;
      if (order_checks && kept_by_mac(item)) begin
        kept_copy_end[1][key_of_lan(item.data)] = item.end_time;
      end
    end
  end

  always @(posedge interlink_clk) begin
    while (interlink_in.done.size() > 0) begin
      automatic xgmii_item item = interlink_in.done.pop_front();
      if (!item.unmodelled) begin
        model.interlink_in(item.data, item.code_error_at >= 0, item.tolerant,
                           item.truncate_at >= 0);
      end
    end
  end

  // EGRESS CHECKS
  always @(posedge lan_a_clk) begin
    while (lan_a_out.frames.size() > 0) begin
      automatic xgmii_item item = lan_a_out.frames.pop_front();
      if (egress_pcap[0] != null && good_on_wire(item)) begin
        egress_pcap[0].write(strip_fcs(item.data), longint'($realtime));
      end
      if (record_lan_a) lan_a_order.push_back(item.data);
      model.lan_out(0, item);
      if (ring != null) ring.from_box(0, item);
    end
  end

  always @(posedge lan_b_clk) begin
    while (lan_b_out.frames.size() > 0) begin
      automatic xgmii_item item = lan_b_out.frames.pop_front();
      if (egress_pcap[1] != null && good_on_wire(item)) begin
        egress_pcap[1].write(strip_fcs(item.data), longint'($realtime));
      end
      model.lan_out(1, item);
      if (ring != null) ring.from_box(1, item);
    end
  end

  // RING
  // Frames the ring brings back are due at their own time on each port.
  always @(posedge lan_a_clk) begin
    if (ring != null) while (ring.due(0)) lan_a_in.push(ring.take(0));
  end

  always @(posedge lan_b_clk) begin
    if (ring != null) while (ring.due(1)) lan_b_in.push(ring.take(1));
  end

  always @(posedge interlink_clk) begin
    if (ring != null) while (ring.interlink_due()) interlink_in.push(ring.take_interlink());
  end

  always @(posedge interlink_clk) begin
    while (interlink_out.frames.size() > 0) begin
      automatic xgmii_item item = interlink_out.frames.pop_front();
      automatic logic [63:0] digest_value = model.key(strip_fcs(item.data));
      if (egress_pcap[2] != null && good_on_wire(item)) begin
        egress_pcap[2].write(strip_fcs(item.data), longint'($realtime));
      end
      if (watched.exists(digest_value)) watched[digest_value] = $realtime;
      if (latency_start.exists(digest_value)) begin
        automatic int cycles;
        cycles = int'((item.start_time - latency_start[digest_value]) / PortPeriod + 0.999);
        if (cycles > latency_max) latency_max = cycles;
        latency_samples++;
        latency_start.delete(digest_value);
      end
      model.interlink_out(item);
    end
  end

  always @(posedge clk_core) begin
    while (host_out.packets.size() > 0) begin
      automatic byte_q_t data = host_out.packets[0].data;
      if (host_out.packets[0].keep_error) tb_fail("host stream out broke the tkeep rule");
      if (egress_pcap[3] != null && !host_out.packets[0].last_user[2]) begin
        egress_pcap[3].write(data, longint'($realtime));
      end
      model.host_out(data, host_out.packets[0].first_user, host_out.packets[0].last_user);
      void'(host_out.packets.pop_front());
    end
  end

  // Egress pcaps hold what a receiver would keep.
  function automatic bit good_on_wire(xgmii_item item);
    return item.fcs_ok && item.preamble_ok && !item.code_error;
  endfunction

  // A copy that the MAC passes on: neither cut, nor broken by a control character, nor
  // started while the receiver still signalled a fault.
  function automatic bit kept_by_mac(xgmii_item item);
    return item.truncate_at < 0 && item.code_error_at < 0 && !item.unmodelled;
  endfunction

  function automatic logic [63:0] key_of_lan(byte_q_t framed);
    byte_q_t stored;
    stored = strip_fcs(framed);
    if (trailer_valid(stored)) stored = drop_tail(stored, Trailer);
    return model.key(pad60(stored));
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(logic [AxilAddrW-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != 2'b00) tb_fail($sformatf("register write %h answered %0d", addr, resp));
  endtask

  task automatic reg_read(logic [AxilAddrW-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != 2'b00) tb_fail($sformatf("register read %h answered %0d", addr, resp));
  endtask

  task automatic commit();
    reg_write(RegCommit, 32'h1);
  endtask

  task automatic read_mib(int index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(RegMibBase + 16'(index * 8), low);
    reg_read(RegMibBase + 16'(index * 8 + 4), high);
    value = {high, low};
  endtask

  function automatic int box_counter(mib_box_e id);
    return NumPorts * MibPerPort + int'(id);
  endfunction

  function automatic int port_counter(int port, int id);
    return port * MibPerPort + id;
  endfunction

  // FRAME SOURCES
  function automatic mac_t dan_mac(int node);
    return 48'h02_00_00_00_10_00 + 48'(node);
  endfunction

  function automatic mac_t san_mac(int node);
    return 48'h02_00_00_00_20_00 + 48'(node);
  endfunction

  // Frames are built in static class functions, which Verilator keeps as
  // functions of their own. A module function is copied into every caller
  // of the test sequence, which made that code very large.
  class frame_builder;
    // IPv4 and UDP headers are used where the frame has room for them
    static function byte_q_t stored(mac_t src, int stored_len, int tags, logic [2:0] pcp, mac_t dst,
                                    logic [31:0] tag);
      logic [15:0] ethertype;
      ethertype = stored_len >= EthHeader + VlanTag * tags + 32 ? 16'h0800 : 16'h88B5;
      return build_frame(dst, src, tags, 12'd100, pcp, ethertype, stored_len, tag);
    endfunction

    static function byte_q_t on_lan(byte_q_t stored, logic [15:0] seq, logic [3:0] lan_id);
      return with_fcs(add_trailer(stored, seq, lan_id));
    endfunction

    static function byte_q_t on_wire(byte_q_t stored);
      return with_fcs(stored);
    endfunction
  endclass

  // A stored frame without trailer
  function automatic byte_q_t new_frame(mac_t src, int stored_len, int tags = 0,
                                        logic [2:0] pcp = 3'd0, mac_t dst = DstUnicast);
    tag_counter++;
    return frame_builder::stored(src, stored_len, tags, pcp, dst, 32'(tag_counter));
  endfunction

  function automatic xgmii_item new_item(byte_q_t framed, bit tolerant = 0);
    xgmii_item item;
    item = new(framed);
    item.tolerant = tolerant;
    return item;
  endfunction

  function automatic void push_port(int port, xgmii_item item);
    case (port)
      0: lan_a_in.push(item);
      1: lan_b_in.push(item);
      default: interlink_in.push(item);
    endcase
  endfunction

  // One frame of a DAN on both LANs, with wire length including trailer
  // and FCS. Returns the sequence number used.
  function automatic logic [15:0] push_pair(int node, int wire_len, int tags = 0, bit on_a = 1,
                                            bit on_b = 1, bit tolerant = 0, mac_t dst = DstUnicast);
    byte_q_t stored;
    logic [15:0] seq;
    if (!next_seq.exists(node)) next_seq[node] = 16'd0;
    seq = next_seq[node];
    next_seq[node] = seq + 16'd1;
    stored = new_frame(dan_mac(node), wire_len - FcsBytes - Trailer, tags, 3'd0, dst);
    if (on_a) push_port(0, new_item(frame_builder::on_lan(stored, seq, 4'hA), tolerant));
    if (on_b) push_port(1, new_item(frame_builder::on_lan(stored, seq, 4'hB), tolerant));
    return seq;
  endfunction

  function automatic void push_interlink(int node, int wire_len, int tags = 0, bit tolerant = 0,
                                         mac_t dst = DstUnicast);
    byte_q_t stored;
    stored = new_frame(san_mac(node), wire_len - FcsBytes, tags, 3'd0, dst);
    push_port(2, new_item(frame_builder::on_wire(stored), tolerant));
  endfunction

  function automatic void push_host(byte_q_t stored, logic [3:0] mask, bit tolerant = 0);
    model.host_in(stored, mask, tolerant);
    host_in.push(stored, mask);
  endfunction

  function automatic int random_length(int low, int high);
    int pick;
    pick = $urandom_range(9, 0);
    if (pick == 0) return low;
    if (pick == 1) return high;
    if (pick < 5) return $urandom_range(low + 64 < high ? low + 64 : high, low);
    return $urandom_range(high, low);
  endfunction

  // FLOW CONTROL
  task automatic wait_sent(int port, longint count);
    case (port)
      0: while (lan_a_in.frames_sent < count) @(posedge lan_a_clk);
      1: while (lan_b_in.frames_sent < count) @(posedge lan_b_clk);
      default: while (interlink_in.frames_sent < count) @(posedge interlink_clk);
    endcase
  endtask

  function automatic bit inputs_idle();
    return lan_a_in.idle() && lan_b_in.idle() && interlink_in.idle() && host_in.idle() &&
        (ring == null || ring.idle());
  endfunction

  function automatic longint outputs_seen();
    return lan_a_out.frames_seen + lan_b_out.frames_seen + interlink_out.frames_seen +
        longint'(model.frames_out[3]) + longint'(host_out.packets.size());
  endfunction

  // Waits for every input to go out and the outputs to stay quiet.
  task automatic drain(realtime quiet = 4000.0);
    longint seen;
    step("drain");
    while (!inputs_idle()) #(100.0);
    forever begin
      seen = outputs_seen();
      #(quiet);
      if (outputs_seen() == seen && lan_a_out.quiet() && lan_b_out.quiet() && interlink_out.quiet()
          && (ring == null || inputs_idle()))
        break;
    end
  endtask

  task automatic port_cycles(int count);
    repeat (count) @(posedge interlink_clk);
  endtask

  // POWER-UP
  task automatic power_up();
    logic [31:0] value;
    // The block samples its core resets one edge after the pins, so the bound
    // checkers see no reset at the first edge of a random start. They are held
    // off until the registered reset has been taken.
    $assertoff(0, dut);
    fork
      begin
        repeat (2) @(posedge clk_core);
        $asserton(0, dut);
        repeat (14) @(posedge clk_core);
        rst_core <= 1'b0;
        rst_bus  <= 1'b0;
      end
      begin
        repeat (8) @(posedge lan_a_clk);
        lan_a_rst <= 1'b0;
      end
      begin
        repeat (8) @(posedge lan_b_clk);
        lan_b_rst <= 1'b0;
      end
      begin
        repeat (8) @(posedge interlink_clk);
        interlink_rst <= 1'b0;
      end
    join
    lan_a_out.armed = 1;
    lan_b_out.armed = 1;
    interlink_out.armed = 1;
    wait_usable(4'hF);
    wait_mib_ready();
    reg_read(RegId, value);
    if (value != BlockId) tb_fail($sformatf("ID register reads %h", value));
  endtask

  // Counters start from zero once the block says they are cleared.
  task automatic wait_mib_ready();
    logic [31:0] value;
    int tries;
    tries = 0;
    do begin
      reg_read(RegStatus, value);
      tries++;
    end while (!value[0] && tries < 2000);
    if (!value[0]) tb_fail($sformatf("counters never ready, status %h", value));
  endtask

  // Waits until the usable-port field of the LAN status shows the mask.
  task automatic wait_usable(logic [3:0] mask);
    logic [31:0] value;
    int tries;
    tries = 0;
    do begin
      port_cycles(20);
      reg_read(RegLanStatus, value);
      tries++;
    end while ((value[11:8] & mask) != mask && tries < 200);
    if ((value[11:8] & mask) != mask) begin
      tb_fail($sformatf("ports %b not usable, LAN status %h", mask, value));
    end
  endtask

  function automatic string mib_name(int index);
    string ports[4];
    mib_box_e box_id;
    mib_port_e port_id;
    ports = '{"LAN A", "LAN B", "interlink", "host"};
    if (index >= NumPorts * MibPerPort) begin
      box_id = mib_box_e'(index - NumPorts * MibPerPort);
      return box_id.name();
    end
    port_id = mib_port_e'(index % MibPerPort);
    if (index % MibPerPort >= int'(MIB_ADMIT_DROP_CLASS0)) begin
      return $sformatf(
          "%s MIB_ADMIT_DROP_CLASS%0d",
          ports[index/MibPerPort],
          index % MibPerPort - int'(MIB_ADMIT_DROP_CLASS0)
      );
    end
    return {ports[index/MibPerPort], " ", port_id.name()};
  endfunction

  // Compares every counter the model predicted with the box. Each copy the
  // model discards is either discarded by the box or one of the excess
  // interlink deliveries.
  task automatic check_counters(int excess);
    int index;
    longint unsigned value;
    int checked;
    checked = 0;
    model.add_standard_counters();
    if (!model.mib_low.first(index)) return;
    model.reading_counters = 1;
    do begin
      read_mib(index, value);
      checked++;
      if (longint'(value) < model.mib_low[index] || longint'(value) > model.mib_high[index]) begin
        if (model.mib_low[index] == model.mib_high[index]) begin
          tb_fail($sformatf("%s reads %0d, model %0d", mib_name(index), value, model.mib_low[index]
                  ));
        end else begin
          tb_fail($sformatf(
                  "%s reads %0d, model %0d to %0d",
                  mib_name(
                      index
                  ),
                  value,
                  model.mib_low[index],
                  model.mib_high[index]
                  ));
        end
      end
    end while (model.mib_low.next(
        index
    ));
    begin
      longint unsigned discard_a;
      longint unsigned discard_b;
      read_mib(NumPorts * MibPerPort + int'(MIB_DUP_DISCARD_A), discard_a);
      read_mib(NumPorts * MibPerPort + int'(MIB_DUP_DISCARD_B), discard_b);
      if (longint'(discard_a + discard_b) + longint'(excess) < model.other_lan_discards ||
          longint'(discard_a + discard_b) + longint'(excess) >
          model.other_lan_discards + model.other_lan_discards_open) begin
        tb_fail($sformatf(
                "duplicates discarded %0d + %0d with %0d excess deliveries, model %0d (%0d open)",
                discard_a,
                discard_b,
                excess,
                model.other_lan_discards,
                model.other_lan_discards_open
                ));
      end
    end
    model.reading_counters = 0;
    $display("BNL_INFO %0d MIB counters compared with the model", checked);
    if (model.supervision_while_reading[0] + model.supervision_while_reading[1] != 0) begin
      $display("BNL_INFO supervision frames sent while the counters were read: A=%0d B=%0d",
               model.supervision_while_reading[0], model.supervision_while_reading[1]);
    end
  endtask

  // END OF TEST
  task automatic finish_test();
    int missing;
    int excess;
    longint unsigned evictions;
    longint unsigned invalidated;
    longint unsigned out_of_window;
    logic [31:0] cells;
    int total_errors;
    drain();
    // frames the box sends from here on stay off the ring
    if (ring != null) ring.finish();
    read_mib(box_counter(MIB_DROP_EVICTIONS), evictions);
    read_mib(box_counter(MIB_DROP_UNCORRECTABLE), invalidated);
    read_mib(box_counter(MIB_OUT_OF_WINDOW), out_of_window);
    excess = model.finish(missing);
    $display("BNL_INFO %s in A=%0d B=%0d IL=%0d host=%0d out A=%0d B=%0d IL=%0d host=%0d",
             test_name, model.frames_in[0], model.frames_in[1], model.frames_in[2],
             model.frames_in[3], model.frames_out[0], model.frames_out[1], model.frames_out[2],
             model.frames_out[3]);
    $display(
        "BNL_INFO evictions=%0d out_of_window=%0d (model %0d) extra_deliveries=%0d missing=%0d",
        evictions, out_of_window, model.out_of_window, excess, missing);
    if (longint'(excess) > longint'(evictions + invalidated)) begin
      tb_fail($sformatf(
              "%0d interlink deliveries beyond the model, %0d evictions counted",
              excess,
              evictions + invalidated
              ));
    end
    if (required_evictions_zero != 0 && evictions != 0) begin
      tb_fail($sformatf("%0d drop-table evictions counted", evictions));
    end

    // the rules alone must never number the two copies of a frame apart
    if (model.rule_duplicates != 0) begin
      tb_fail($sformatf(
              "%0d frames numbered apart on the two LANs and delivered twice, uncounted",
              model.rule_duplicates
              ));
    end

    if (model.check_counters) check_counters(excess);

    // every cell must come back once the box is empty
    reg_read(RegFreeCells, cells);
    $display("BNL_INFO free_cells=%0d allocated_cells=%0d total=%0d", cells[15:0], cells[31:16],
             NumCells);
    if (int'(cells[15:0]) + int'(cells[31:16]) != NumCells) begin
      tb_fail($sformatf(
              "free %0d plus allocated %0d cells is not %0d", cells[15:0], cells[31:16], NumCells));
    end
    if (int'(cells[31:16]) > 32) begin
      tb_fail($sformatf("%0d cells still allocated with the box empty", cells[31:16]));
    end

    if (lan_a_out.unknown_words + lan_b_out.unknown_words + interlink_out.unknown_words != 0) begin
      tb_fail("unknown values on an XGMII transmit port");
    end
    if (lan_a_out.min_gap < 9 || lan_b_out.min_gap < 9 || interlink_out.min_gap < 9) begin
      tb_fail($sformatf(
              "inter-frame gap below 9 bytes: %0d %0d %0d",
              lan_a_out.min_gap,
              lan_b_out.min_gap,
              interlink_out.min_gap
              ));
    end
    if (latency_samples > 0) begin
      $display("BNL_MEASURE lan_to_interlink_latency_port_cycles=%0d", latency_max);
    end
    for (int port = 0; port < 4; port++) begin
      if (egress_pcap[port] != null) egress_pcap[port].close();
    end
    total_errors = tb_errors + model.errors + int'(axil.protocol_errors) +
        int'(host_out.protocol_errors) + (ring != null ? ring.errors : 0);
    if (total_errors == 0) $display("BNL_TEST_PASS");
    else $error("%s failed with %0d errors", test_name, total_errors);
    $finish;
  endtask

  // TESTS
  // LAN TO INTERLINK
  task automatic test_lan_to_interlink();
    for (int i = 0; i < 200; i++) begin
      int tags;
      tags = $urandom_range(2, 0);
      void'(push_pair(i % 4, random_length(64, 1528), tags));
      if (i % 10 == 5) begin
        byte_q_t stored;
        stored = new_frame(dan_mac(9), random_length(64, 1522) - FcsBytes);
        push_port(0, new_item(with_fcs(stored)));
        push_port(1, new_item(with_fcs(stored)));
      end
    end
    lan_b_in.paused = 1;
    wait_sent(0, 5);
    lan_b_in.paused = 0;
  endtask

  // INTERLINK TO LANS
  task automatic test_interlink_to_lans();
    for (int i = 0; i < 200; i++) begin
      int tags;
      tags = $urandom_range(2, 0);
      push_interlink(i % 4, random_length(64, 1522), tags);
    end
  endtask

  // COPIES LINED UP IN CONSECUTIVE CORE CYCLES
  // Each pair is released from idle on both LANs together, at a moment
  // chosen so that the two LAN clock edges that start the copies lie less
  // than a core period apart. Both copies then end at such edges, and their
  // records reach the decision pipeline in the same or consecutive core
  // cycles. The LAN clocks differ by 70 ppm, so their phase slides through a
  // port period in about 90 us, and while it leaves the edges too far apart
  // the test waits. A pair counts as lined up when the measured ends lie
  // within a core period, and each such pair must reach the interlink once.
  function automatic bit close_copies(logic [63:0] digest_value);
    realtime apart;
    if (!copy_end[0].exists(digest_value) || !copy_end[1].exists(digest_value)) return 0;
    apart = copy_end[0][digest_value] - copy_end[1][digest_value];
    return apart < CorePeriod && apart > -CorePeriod;
  endfunction

  task automatic line_up_pairs(int wanted);
    localparam realtime Retry = 2000.0;
    int lined;
    int released;
    int resolved;
    int waits;
    logic [63:0] released_keys[$];
    realtime closest;
    closest = 1.0e9;
    lined = 0;
    released = 0;
    waits = 0;
    track_pairs = 1;
    while (lined < wanted && released < 20 * wanted && waits < 200) begin
      realtime edge_a;
      realtime phase;
      realtime offset;
      byte_q_t stored;
      logic [63:0] digest_value;
      logic [15:0] seq;

      // phase of the LAN B clock against LAN A, and the release point
      @(posedge lan_a_clk);
      edge_a = $realtime;
      @(posedge lan_b_clk);
      phase  = $realtime - edge_a;
      offset = phase <= PortPeriod / 2 ? phase : phase - PortPeriod;
      if (offset > 0.75 * CorePeriod || offset < -0.75 * CorePeriod) begin
        waits++;
        #(Retry);
        continue;
      end
      if (phase > PortPeriod / 2) @(posedge lan_a_clk);
      #(0.1);

      seq = next_seq.exists(3) ? next_seq[3] : 16'd0;
      next_seq[3] = seq + 16'd1;
      stored = new_frame(dan_mac(3), 64 + 8 * (released % 4) - FcsBytes - Trailer);
      digest_value = model.key(pad60(stored));
      push_port(0, new_item(with_fcs(add_trailer(stored, seq, 4'hA))));
      push_port(1, new_item(with_fcs(add_trailer(stored, seq, 4'hB))));
      released++;
      released_keys.push_back(digest_value);
      while (!(lan_a_in.idle() && lan_b_in.idle())) @(posedge clk_core);

      // the model feed takes each copy at the next edge of its LAN clock
      repeat (2) @(posedge lan_a_clk);
      repeat (2) @(posedge lan_b_clk);
      if (close_copies(digest_value)) lined++;
      if (copy_end[0].exists(digest_value) && copy_end[1].exists(digest_value)) begin
        realtime apart;
        apart = copy_end[1][digest_value] - copy_end[0][digest_value];
        if (apart < closest && apart > -closest) closest = apart < 0 ? -apart : apart;
      end
    end
    track_pairs = 0;
    drain();

    resolved = 0;
    foreach (released_keys[i]) begin
      if (close_copies(
              released_keys[i]
          ) && model.expected[PortInterlink].exists(
              released_keys[i]
          ) && model.expected[PortInterlink][released_keys[i]].got == 1) begin
        resolved++;
      end
    end
    $display("BNL_INFO %0d pairs released, %0d lined up within a core period, %0d resolved once",
             released, lined, resolved);
    $display("BNL_INFO closest copy ends %.2f ns apart", closest);
    if (lined < wanted) tb_fail($sformatf("only %0d of %0d pairs lined up", lined, wanted));
    if (resolved != lined) begin
      tb_fail(
          $sformatf(
          "%0d of %0d lined-up pairs reached the interlink other than once", lined - resolved, lined
          ));
    end
  endtask

  // SKEW, BOTH DIRECTIONS, CONSECUTIVE CYCLES AND A LOSSY LAN
  task automatic test_skew();
    longint start;

    // LAN A leads
    lan_b_in.paused = 1;
    for (int i = 0; i < 150; i++) void'(push_pair(1, random_length(64, 600)));
    wait_sent(0, 100);
    lan_b_in.paused = 0;
    drain();

    // LAN B leads
    lan_a_in.paused = 1;
    start = lan_b_in.frames_sent;
    for (int i = 0; i < 150; i++) void'(push_pair(2, random_length(64, 600)));
    wait_sent(1, start + 100);
    lan_a_in.paused = 0;
    drain();

    // copies lined up one pair at a time
    line_up_pairs(40);

    // LAN B loses frames, LAN A corrupts some
    for (int i = 0; i < 300; i++) begin
      byte_q_t stored;
      logic [15:0] seq;
      int loss;
      int flip;
      loss = $urandom_range(99, 0);
      seq = next_seq.exists(4) ? next_seq[4] : 16'd0;
      next_seq[4] = seq + 16'd1;
      stored = new_frame(dan_mac(4), random_length(54, 400));
      if (loss < 10) begin
        xgmii_item item;
        item = new_item(with_fcs(add_trailer(stored, seq, 4'hA)));
        flip = $urandom_range(item.data.size() - 1, 14);
        item.data[flip] = item.data[flip] ^ 8'h10;
        push_port(0, item);
      end else if (loss < 13) begin
        xgmii_item item;
        item = new_item(with_fcs(add_trailer(stored, seq, 4'hA)));
        item.code_error_at = $urandom_range(item.data.size() - 1, 0);
        push_port(0, item);
      end else if (loss < 15) begin
        // link lost in mid-frame: local fault, then the link returns
        xgmii_item item;
        item = new_item(with_fcs(add_trailer(stored, seq, 4'hA)));
        item.truncate_at = $urandom_range(item.data.size() - 1, 20);
        item.fault_words = 4;
        // idle past the 128 columns the link needs to clear its fault
        item.idle_words_after = 100;
        push_port(0, item);
      end else begin
        push_port(0, new_item(with_fcs(add_trailer(stored, seq, 4'hA))));
      end
      if (loss < 15 || loss >= 30) begin
        push_port(1, new_item(with_fcs(add_trailer(stored, seq, 4'hB))));
      end
    end
  endtask

  // FRAMES WITHOUT A VALID TRAILER
  task automatic test_no_trailer();
    for (int i = 0; i < 40; i++) begin
      byte_q_t stored;
      byte_q_t framed;
      int wire_len;
      int variant;
      wire_len = random_length(64, 1522);
      stored   = new_frame(dan_mac(5), wire_len - FcsBytes - Trailer);
      framed   = add_trailer(stored, 16'(100 + i), 4'hA);
      variant  = i % 4;
      case (variant)
        0: framed[framed.size()-3] = framed[framed.size()-3] + 8'd1;  // size one too large
        1: framed[framed.size()-3] = framed[framed.size()-3] - 8'd1;  // size one too small
        2: framed[framed.size()-1] = 8'hFC;  // not the PRP suffix
        default: framed = new_frame(dan_mac(5), wire_len - FcsBytes);
      endcase
      push_port(0, new_item(with_fcs(framed)));
      if (i % 8 < 6) push_port(1, new_item(with_fcs(framed)));
    end

    // wrong LanId is counted and otherwise handled normally
    for (int i = 0; i < 20; i++) begin
      byte_q_t stored;
      logic [15:0] seq;
      seq = next_seq.exists(6) ? next_seq[6] : 16'd0;
      next_seq[6] = seq + 16'd1;
      stored = new_frame(dan_mac(6), random_length(54, 300));
      push_port(0, new_item(with_fcs(add_trailer(stored, seq, 4'hB))));
      push_port(1, new_item(with_fcs(add_trailer(stored, seq, 4'hA))));
    end
  endtask

  // SEQUENCE WRAPAROUND
  // A copy lost on LAN B keeps its time on the wire as idle. LAN B then
  // stays in step with LAN A, and the interlink is offered one LAN's rate
  // rather than that rate plus the late LAN A copies of the lost frames.
  task automatic test_seq_wrap();
    int frames;
    int losses;
    frames = 1200;
    losses = 0;
    void'($value$plusargs("frames=%d", frames));
    next_seq[7] = 16'd65000;
    for (int i = 0; i < frames; i++) begin
      bit lose_b;
      lose_b = $urandom_range(99, 0) < 5;
      void'(push_pair(7, random_length(64, 128)));
      if (lose_b) begin
        lan_b_in.pending[$].lost = 1;
        losses++;
      end
    end

    // Each loss leaves its LAN A entry for the forget time, which is far
    // longer than the run. While they fill at most half the table no live
    // entry may be evicted.
    if (2 * losses <= DropEntries) required_evictions_zero = 1;
    else model.count(box_counter(MIB_DROP_EVICTIONS), longint'(losses), 1);
    $display("BNL_INFO %0d frames, %0d lost on LAN B", frames, losses);
  endtask

  // NODE RESTARTS ITS SEQUENCE
  // LAN B trails by a few frames, so the resynchronization order is
  // the same in the box and the model.
  task automatic test_seq_restart();
    next_seq[8] = 16'd30000;
    lan_b_in.paused = 1;
    for (int i = 0; i < 200; i++) void'(push_pair(8, 64));
    next_seq[8] = 16'd0;
    for (int i = 0; i < 200; i++) void'(push_pair(8, 64));
    next_seq[8] = 16'd40000;
    for (int i = 0; i < 200; i++) void'(push_pair(8, 64));
    wait_sent(0, 3);
    repeat (5) @(posedge lan_b_clk);
    lan_b_in.paused = 0;
  endtask

  // ONE LATE COPY WHILE LAN A LEADS BY THOUSANDS
  task automatic test_late_copy();
    int lead;
    byte_q_t stored;
    lead = 4000;
    void'($value$plusargs("lead=%d", lead));
    reg_write(RegSeqWindow, 32'd8192);
    commit();
    model.seq_window = 8192;

    next_seq[10] = 16'd25901;
    for (int i = 0; i < 100; i++) void'(push_pair(10, 64));
    drain();

    lan_b_in.paused = 1;
    for (int i = 0; i < lead; i++) void'(push_pair(10, 64));
    wait_sent(0, lan_a_in.frames_sent + longint'(lan_a_in.pending.size()));

    // copy 20000 only ever reaches LAN B, late and out of window
    stored = new_frame(dan_mac(10), 64 - FcsBytes - Trailer);
    lan_b_in.pending.push_front(new_item(with_fcs(add_trailer(stored, 16'd20000, 4'hB))));
    for (int i = 0; i < 100; i++) void'(push_pair(10, 64));
    lan_b_in.paused = 0;
  endtask

  // MAXIMUM VLAN FRAMES
  task automatic test_max_vlan();
    for (int tags = 0; tags <= 2; tags++) begin
      for (int i = 0; i < 4; i++) push_interlink(20 + tags, 1522 - i, tags);
      for (int i = 0; i < 4; i++) void'(push_pair(20 + tags, 1528 - i, tags));
    end
    push_interlink(24, 1523);
    push_interlink(24, 1600);
  endtask

  // SHORT TRAILERED FRAMES REACH THE INTERLINK AT 64 BYTES
  task automatic test_small_trailered();
    for (int round = 0; round < 4; round++) begin
      for (int wire_len = 64; wire_len <= 71; wire_len++) begin
        void'(push_pair(11, wire_len, round == 3 ? 1 : 0));
      end
    end
  endtask

  // LAN LENGTH RULE AT THE INTERLINK MAXIMUM
  task automatic test_lan_length();
    for (int wire_len = 1520; wire_len <= 1529; wire_len++) begin
      byte_q_t stored;
      void'(push_pair(12, wire_len));
      stored = new_frame(dan_mac(13), wire_len - FcsBytes);
      push_port(0, new_item(with_fcs(stored)));
      push_port(1, new_item(with_fcs(stored)));
      stored = add_trailer(new_frame(dan_mac(13), wire_len - FcsBytes - Trailer), 16'd7, 4'hA);
      stored[stored.size()-3] = stored[stored.size()-3] + 8'd2;
      push_port(0, new_item(with_fcs(stored)));
    end
  endtask

  // HOST FRAMES BOTH WAYS
  task automatic test_host();
    host_out.ready_percent = 40;
    host_in.gap_percent = 30;
    model.host_broadcast = 1;
    for (int i = 0; i < 30; i++) begin
      push_host(new_frame(BoxMac, random_length(20, 1518)), 4'b0000);
      push_host(new_frame(san_mac(40), random_length(20, 1518)), 4'b0001);
      push_host(new_frame(san_mac(41), random_length(20, 1518)), 4'b0100);
      push_host(new_frame(san_mac(42), random_length(20, 1518)), 4'b1011);
      push_host(new_frame(san_mac(43), random_length(18, 80)), 4'b0110);
    end
    for (int i = 0; i < 30; i++) begin
      void'(push_pair(14, random_length(64, 1528), 0, 1, 1, 0, BoxMac));
      void'(push_pair(15, random_length(64, 1528), 0, 1, 1, 0, Broadcast));
      push_interlink(16, random_length(64, 1522), 0, 0, BoxMac);
      push_interlink(17, random_length(64, 1522), 0, 0, Broadcast);
      void'(push_pair(18, random_length(64, 600)));
    end
  endtask

  // BACK-TO-BACK MINIMUM FRAMES ON ALL THREE PORTS
  task automatic test_line_rate();
    int frames;
    frames = 1000;
    void'($value$plusargs("frames=%d", frames));
    lan_a_in.paused = 1;
    lan_b_in.paused = 1;
    interlink_in.paused = 1;
    for (int i = 0; i < frames; i++) begin
      void'(push_pair(19 + i % 3, 64));
      push_interlink(25 + i % 3, 64);
    end
    lan_a_in.paused = 0;
    lan_b_in.paused = 0;
    interlink_in.paused = 0;
    drain();
    if (lan_a_out.min_gap > 12 || interlink_out.min_gap > 12) begin
      tb_fail($sformatf(
              "egress never reached line rate, smallest gaps %0d and %0d",
              lan_a_out.min_gap,
              interlink_out.min_gap
              ));
    end
  endtask

  // UNLOADED LATENCY
  task automatic test_latency();
    // The tables clear their RAMs after a reset and the first frames may
    // wait for that, so the unloaded figure is taken once it is over.
    #(20_000.0);
    measure_latency = 1;
    for (int i = 0; i < 16; i++) begin
      void'(push_pair(30 + i, 64, 0, 1, 0));
      drain(1000.0);
    end
    if (latency_samples != 16) tb_fail($sformatf("%0d latency samples of 16", latency_samples));
    if (latency_max > 96) tb_fail($sformatf("latency %0d port cycles over 96", latency_max));
  endtask

  // SKEW AT LINE RATE
  task automatic test_skew_line_rate();
    int skew;
    int frames;
    int low;
    int high;
    skew = 4000;
    frames = 5000;
    low = 64;
    high = 64;
    void'($value$plusargs("skew=%d", skew));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("min_len=%d", low));
    void'($value$plusargs("max_len=%d", high));
    required_evictions_zero = 1;
    lan_b_in.paused = 1;
    for (int i = 0; i < frames; i++) void'(push_pair(32 + i % 8, $urandom_range(high, low)));
    wait_sent(0, skew);
    lan_b_in.paused = 0;
  endtask

  // LAN B DEAD UNDER LINE-RATE TRAFFIC
  task automatic test_lan_b_dead();
    for (int i = 0; i < 300; i++) begin
      void'(push_pair(50 + i % 4, random_length(64, 256)));
      if (i % 3 == 0) push_interlink(50, random_length(64, 512));
    end
    drain();

    // LAN B fails: its copies never arrive
    lan_b_in.link_fault = 1;
    model.tolerant_port[1] = 1;
    model.bad_frames_ok[1] = 1;
    for (int i = 0; i < 600; i++) begin
      void'(push_pair(50 + i % 4, random_length(64, 256), 0, 1, 0));
      if (i % 3 == 0) push_interlink(51, random_length(64, 512));
    end
    drain();

    // the box answers a local fault with remote fault
    if (lan_b_out.remote_fault_words == 0) tb_fail("no remote fault sent while LAN B was down");

    // LAN B returns, and its copies must all be discarded
    lan_b_in.link_fault = 0;
    wait_usable(4'hF);
    port_cycles(100);
    drain();
    model.tolerant_port[1] = 0;
    model.bad_frames_ok[1] = 0;
    for (int i = 0; i < 300; i++) begin
      void'(push_pair(50 + i % 4, random_length(64, 256)));
      if (i % 3 == 0) push_interlink(52, random_length(64, 512));
    end
  endtask

  // RESETS IN MID-TRAFFIC
  task automatic traffic_burst(int count, bit tolerant);
    for (int i = 0; i < count; i++) begin
      void'(push_pair(60 + i % 4, random_length(64, 400), 0, 1, 1, tolerant));
      if (i % 2 == 0) push_interlink(60 + i % 3, random_length(64, 400), 0, tolerant);
      if (i % 4 == 0) push_host(new_frame(san_mac(64), random_length(40, 300)), 4'b0000, tolerant);
      if (i % 4 == 2) begin
        void'(push_pair(65, random_length(64, 300), 0, 1, 1, tolerant, BoxMac));
      end
    end
  endtask

  task automatic pulse_reset(string domain, int cycles);
    case (domain)
      "core": begin
        @(posedge clk_core);
        rst_core <= 1'b1;
        repeat (cycles) @(posedge clk_core);
        rst_core <= 1'b0;
      end
      "bus": begin
        @(posedge clk_core);
        rst_bus <= 1'b1;
        repeat (cycles) @(posedge clk_core);
        rst_bus <= 1'b0;
      end
      "lan_a": begin
        @(posedge lan_a_clk);
        lan_a_rst <= 1'b1;
        repeat (cycles) @(posedge lan_a_clk);
        lan_a_rst <= 1'b0;
      end
      "lan_b": begin
        @(posedge lan_b_clk);
        lan_b_rst <= 1'b1;
        repeat (cycles) @(posedge lan_b_clk);
        lan_b_rst <= 1'b0;
      end
      default: begin
        @(posedge interlink_clk);
        interlink_rst <= 1'b1;
        repeat (cycles) @(posedge interlink_clk);
        interlink_rst <= 1'b0;
      end
    endcase
  endtask

  task automatic test_reset(string domain, int cycles);
    logic [31:0] value;
    logic [1:0] resp;
    int port;

    step("strict traffic before the reset");
    traffic_burst(60, 0);
    drain();

    // the model tolerates loss and repeats of frames caught by the reset,
    // and a core reset clears the counters
    model.seq_gaps_ok = 1;
    model.check_counters = 0;
    for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 1;
    traffic_burst(200, 1);
    wait_sent(0, lan_a_in.frames_sent + 60);

    // register reads keep running across the reset
    background_reads = 1;
    fork
      while (background_reads) begin
        axil.read(RegId, value, resp);
        if (resp == 2'b00 && value != BlockId) tb_fail($sformatf("ID reads %h", value));
      end
    join_none
    port_cycles(7);
    step($sformatf("%s reset for %0d cycles", domain, cycles));
    pulse_reset(domain, cycles);

    // an access in the first cycle after the reset
    port = domain == "lan_a" ? 0 : domain == "lan_b" ? 1 : domain == "interlink" ? 2 : -1;
    if (port < 0) begin
      axil.zero_delay = 1;
      axil.write(RegIrqEnable, 32'h0000_0100, resp);
      axil.zero_delay = 0;
      if (resp != 2'b00)
        tb_fail($sformatf("first write after the %s reset: resp %0d", domain, resp));
    end
    background_reads = 0;
    step("first access answered");
    wait (!axil.read_busy);
    reg_read(RegIrqEnable, value);
    if (port < 0 && value != 32'h0000_0100) begin
      tb_fail($sformatf("IRQ enable reads %h after the first write", value));
    end
    drain();

    // a frame whose start comes within the crossing bound may be dropped,
    // one that starts after it must be received
    for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 0;
    if (port >= 0) begin
      xgmii_item early;
      byte_q_t   stored;
      stored = new_frame(port == 2 ? san_mac(66) : dan_mac(66), 60);
      early = new_item(
          with_fcs(
              port == 2 ? stored : add_trailer(
                  drop_tail(stored, Trailer), 16'd1, port == 0 ? 4'hA : 4'hB)
          ),
          1
      );
      case (port)
        0: lan_a_in.paused = 1;
        1: lan_b_in.paused = 1;
        default: interlink_in.paused = 1;
      endcase
      push_port(port, early);
      pulse_reset(domain, cycles);
      case (port)
        0: lan_a_in.paused = 0;
        1: lan_b_in.paused = 0;
        default: interlink_in.paused = 0;
      endcase
      drain();
    end
    step("strict traffic after the reset");
    traffic_burst(100, 0);
  endtask

  // A HOST FRAME OPEN ACROSS A CORE OR BUS RESET
  task automatic test_reset_host(string domain);
    host_in.gap_percent = 60;
    host_out.ready_percent = 30;
    model.seq_gaps_ok = 1;
    model.check_counters = 0;
    for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 1;
    for (int i = 0; i < 6; i++) begin
      push_host(new_frame(san_mac(67), 1400), 4'b0000, 1);
      push_interlink(77, 1400, 0, 1, BoxMac);
    end
    while (host_in.packets_sent < 2) @(posedge clk_core);
    for (int i = 0; i < 20000 && !(host_in.running && host_out.in_packet); i++) begin
      @(posedge clk_core);
    end
    step($sformatf("%s reset with host frames open", domain));
    pulse_reset(domain, 3);
    drain();
    for (int p = 0; p < 4; p++) model.bad_frames_ok[p] = 0;
    for (int i = 0; i < 10; i++) begin
      push_host(new_frame(san_mac(68), random_length(60, 1518)), 4'b0000);
      push_interlink(78, random_length(64, 1522), 0, 0, BoxMac);
    end
  endtask

  // STIMULUS FROM PCAP FILES
  task automatic test_pcap_cases();
    byte_q_t frames[$];
    string names[3];
    int count;
    names = '{"lan_a", "lan_b", "interlink"};
    lan_b_in.paused = 1;
    foreach (names[port]) begin
      count = pcap_read($sformatf("%s/%s.pcap", case_dir, names[port]), frames);
      if (count <= 0) begin
        tb_fail($sformatf("cannot read %s/%s.pcap (%0d)", case_dir, names[port], count));
      end
      foreach (frames[i]) push_port(port, new_item(frames[i]));
    end
    wait_sent(0, 2);
    lan_b_in.paused = 0;
  endtask

  // FIRST COPY REFUSED BY ADMISSION
  // The interlink refuses class 0 while copy A of a frame arrives and
  // takes it again when copy B arrives. A refused first copy must not
  // insert its drop entry, so copy B is delivered, once.
  task automatic test_admission_first_copy();
    longint unsigned refused;
    logic [31:0] threshold;
    int pairs;
    int by_copy_b;
    pairs = 10;
    by_copy_b = 0;
    model.check_counters = 0;
    reg_read(RegThresholdBase + 16'(2 * 32), threshold);
    for (int round = 0; round < pairs; round++) begin
      byte_q_t frame;
      xgmii_item item;
      logic [15:0] seq;
      logic [63:0] digest_value;

      reg_write(RegThresholdBase + 16'(2 * 32), 32'd0);
      commit();
      port_cycles(20);
      seq = next_seq.exists(82) ? next_seq[82] : 16'd0;
      next_seq[82] = seq + 16'd1;
      frame = new_frame(dan_mac(82), random_length(64, 400) - FcsBytes - Trailer);
      digest_value = model.key(pad60(frame));
      model.expect_frame(2, digest_value, 0);
      watched[digest_value] = 0.0;
      item = new_item(with_fcs(add_trailer(frame, seq, 4'hA)));
      item.unmodelled = 1;
      push_port(0, item);
      drain();

      reg_write(RegThresholdBase + 16'(2 * 32), threshold);
      commit();
      port_cycles(20);
      if (watched[digest_value] == 0.0) by_copy_b++;
      item = new_item(with_fcs(add_trailer(frame, seq, 4'hB)));
      item.unmodelled = 1;
      push_port(1, item);
      drain();
    end
    read_mib(2 * MibPerPort + int'(MIB_ADMIT_DROP_CLASS0), refused);
    $display(
        "BNL_INFO interlink class 0 refused %0d frames, %0d of %0d pairs went through on copy B",
        refused, by_copy_b, pairs);
    if (by_copy_b != pairs || refused != longint'(pairs)) begin
      tb_fail("every copy A should have been refused by the interlink");
    end
  endtask

  // SUPERVISION FRAMES OF THE BOX AND A PROXIED NODE
  task automatic test_supervision();
    reg_write(RegSupInterval, 32'd1);
    commit();
    for (int i = 0; i < 300; i++) begin
      push_interlink(70, random_length(64, 300));
      if (i % 50 == 0) drain();
    end
    drain();
    #(150_000.0);
    if (model.supervision_out[0] < 3 || model.supervision_out[1] < 3) begin
      tb_fail($sformatf(
              "supervision frames sent: %0d on LAN A, %0d on LAN B",
              model.supervision_out[0],
              model.supervision_out[1]
              ));
    end
  endtask

  // RECOVERY, TIME AND SUPERVISION TESTS
  `include "bnl_tb_recovery.svh"
  `include "bnl_tb_control.svh"
  `include "bnl_tb_egress.svh"
  `include "bnl_tb_traffic.svh"
  `include "bnl_tb_gaps.svh"
  `include "bnl_tb_regs.svh"
  `include "bnl_tb_regs_more.svh"
  `include "bnl_tb_counter_latch.svh"
  `include "bnl_tb_tags.svh"
  `include "bnl_tb_losses.svh"
  `include "bnl_tb_relearn.svh"
  `include "bnl_tb_ring.svh"
  `include "bnl_tb_hsr.svh"
  `include "bnl_tb_port2_join.svh"
  `include "bnl_tb_ring_load.svh"
  `include "bnl_tb_remote_sup.svh"
  `include "bnl_tb_after_reset.svh"
  `include "bnl_tb_ingress.svh"

  // TEST DISPATCH
  // A task is copied into the process that calls it, at every call, and the
  // C++ model cannot split a process into several functions. The tests are
  // therefore called from one initial block per group, so that no process
  // holds them all and the coverage model compiles in parallel with
  // optimization. A task that serves several tests is called once, with
  // arguments set by the test name.
  bit dispatch = 0;
  string test_randstate;  // random state of the set-up, taken over by the test
  int test_groups = 0;  // groups started
  int groups_done = 0;  // groups that have run or passed over the test
  int groups_passed = 0;  // groups that do not hold the test

  // Each process draws its own random numbers, so the group that holds the
  // test takes over the random state of the set-up and hands it back at the
  // end. A test then draws the numbers it drew when it ran in one process.
  task automatic start_group();
    wait (dispatch);
    process::self().set_randstate(test_randstate);
  endtask

  task automatic end_group();
    string state;
    state = process::self().get_randstate();
    if (state != test_randstate) test_randstate = state;
    groups_done++;
  endtask

  initial begin
    string names[4];
    int audit_interval;
    model = new();
    void'($value$plusargs("test=%s", test_name));
    pcap_name = test_name;
    void'($value$plusargs("pcap_name=%s", pcap_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("case_dir=%s", case_dir));
    if (!$value$plusargs("pcap_dir=%s", pcap_dir))
      void'($value$plusargs("bnl_out_dir=%s", pcap_dir));
    if (pcap_dir != "") begin
      names = '{"lan_a", "lan_b", "interlink", "host"};
      foreach (names[port]) begin
        egress_pcap[port] = new($sformatf("%s/%s_%s.pcap", pcap_dir, pcap_name, names[port]));
      end
    end
    power_up();
    if ($value$plusargs("audit_interval=%d", audit_interval)) set_audit_interval(audit_interval);
    test_randstate = process::self().get_randstate();
    dispatch = 1;
    wait (groups_done == test_groups);
    if (test_groups - groups_passed != 1) begin
      $fatal(1, "test %s is held by %0d test groups", test_name, test_groups - groups_passed);
    end
    process::self().set_randstate(test_randstate);
    finish_test();
  end

  // PATHS AND RATES
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_lan_to_interlink": test_lan_to_interlink();
      "top_interlink_to_lans": test_interlink_to_lans();
      "top_skew": test_skew();
      "top_no_trailer": test_no_trailer();
      "top_seq_wrap": test_seq_wrap();
      "top_seq_restart": test_seq_restart();
      "top_late_copy": test_late_copy();
      "top_max_vlan": test_max_vlan();
      "top_small_trailered": test_small_trailered();
      "top_lan_length": test_lan_length();
      "top_host": test_host();
      "top_line_rate": test_line_rate();
      "top_latency": test_latency();
      "top_skew_line_rate": test_skew_line_rate();
      "top_lan_b_dead": test_lan_b_dead();
      "top_relearn": test_relearn();
      default: groups_passed++;
    endcase
    end_group();
  end

  // RESETS, CAPTURED CASES AND SUPERVISION
  initial begin
    string domain;
    string host_domain;
    int cycles;
    test_groups++;
    start_group();
    case (test_name)
      "top_reset_core": begin
        domain = "core";
        cycles = 20;
      end
      "top_reset_core_short": begin
        domain = "core";
        cycles = 1;
      end
      "top_reset_bus": begin
        domain = "bus";
        cycles = 20;
      end
      "top_reset_lan_a": begin
        domain = "lan_a";
        cycles = 200;
      end
      "top_reset_lan_b_short": begin
        domain = "lan_b";
        cycles = 1;
      end
      "top_reset_interlink": begin
        domain = "interlink";
        cycles = 50;
      end
      "top_reset_interlink_short": begin
        domain = "interlink";
        cycles = 1;
      end
      "top_reset_core_host": host_domain = "core";
      "top_reset_bus_host": host_domain = "bus";
      "top_reset_bus_one_cycle": test_reset_bus_one_cycle();
      "top_pcap_cases": test_pcap_cases();
      "top_supervision": test_supervision();
      "top_admission_first_copy": test_admission_first_copy();
      default: groups_passed++;
    endcase
    if (domain != "") test_reset(domain, cycles);
    if (host_domain != "") test_reset_host(host_domain);
    end_group();
  end

  // MEMORY ERRORS
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_ecc_buffer_double": test_ecc_buffer_double();
      "top_ecc_buffer_single": test_ecc_buffer_single();
      "top_ecc_descriptor": test_ecc_descriptor();
      "top_ecc_descriptor_single": test_ecc_descriptor_single();
      "top_ecc_next_pointer": test_ecc_next_pointer();
      "top_ecc_table": test_ecc_table();
      default: groups_passed++;
    endcase
    end_group();
  end

  // TIME, SILENCE AND RESTORE
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_ptp_residence": test_ptp_residence();
      "top_lan_silent": test_lan_silent();
      "top_restore_table_full": test_restore_table_full();
      "top_fast_wrap": test_fast_wrap();
      "top_supervision_tshark": test_supervision_tshark();
      default: groups_passed++;
    endcase
    end_group();
  end

  // CONTROL AND SCHEDULING
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_commit_pending": test_commit_pending();
      "top_bus_reset_counter_read": test_bus_reset_counter_read();
      "top_ecc_next_pointer_single": test_ecc_next_pointer_single();
      "top_round_robin": test_round_robin();
      "top_table_done_irq": test_table_done_irq();
      "top_bus_reset_idle_host": test_bus_reset_idle_host();
      "top_wrr_first_round": test_wrr_first_round();
      default: groups_passed++;
    endcase
    end_group();
  end

  // EGRESS AND LOAD
  initial begin
    int remote_fault;
    int failed_port;
    test_groups++;
    remote_fault = -1;
    failed_port  = -1;
    start_group();
    case (test_name)
      "top_egress_link_drop": remote_fault = 0;
      "top_egress_remote_fault": remote_fault = 1;
      "top_egress_drop_past_queues": test_egress_drop_past_queues();
      "top_oversubscribed": test_oversubscribed();
      "top_skew_evict": test_skew_evict();
      "top_worst_rate": test_worst_rate();
      "top_lan_b_fail_live": failed_port = 1;
      "top_lan_a_fail_live": failed_port = 0;
      default: groups_passed++;
    endcase
    if (remote_fault >= 0) test_egress_link_drop(remote_fault[0]);
    if (failed_port >= 0) test_lan_fail_live(failed_port);
    end_group();
  end

  // PORT DISABLE
  initial begin
    int port;
    bit shared;
    test_groups++;
    port   = -1;
    shared = 0;
    start_group();
    case (test_name)
      "top_port_disable_lan": port = 0;
      "top_port_disable_lan_shared": begin
        port   = 0;
        shared = 1;
      end
      "top_port_disable_lan_b": port = 1;
      "top_port_disable_interlink": port = 2;
      "top_port_disable_brief": test_port_disable_brief();
      "top_port_disable_receive": test_port_disable_receive();
      "top_port_disable_host": test_port_disable_host();
      default: groups_passed++;
    endcase
    if (port >= 0) test_port_disable(port, shared);
    end_group();
  end

  // TABLE AGEING AND LIMITS
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_both_out_of_window": test_both_out_of_window();
      "top_supervision_learning": test_supervision_learning();
      "top_node_forget": test_node_forget();
      "top_drop_forget": test_drop_forget();
      "top_drop_forget_limit": test_drop_forget_limit();
      "top_node_counts": test_node_counts();
      "top_tables_full": test_tables_full();
      "top_proxy_forget": test_proxy_forget();
      "top_sup_lans_down": test_sup_lans_down();
      default: groups_passed++;
    endcase
    end_group();
  end

  // SEQUENCE, COMMIT AND AUDIT
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_seq_core_reset": test_seq_core_reset();
      "top_seq_refused_gap": test_seq_refused_gap();
      "top_commit_traffic": test_commit_traffic();
      "top_commit_threshold": test_commit_threshold();
      "top_commit_max_len": test_commit_max_len();
      "top_audit_traffic": test_audit_traffic();
      default: groups_passed++;
    endcase
    end_group();
  end

  // REGISTERS
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_regs_access": test_regs_access();
      "top_regs_unaligned": test_regs_unaligned();
      "top_regs_shadow": test_regs_shadow();
      "top_regs_same_cycle": test_regs_same_cycle();
      "top_regs_rx_overflow": test_regs_rx_overflow();
      "top_regs_flush_held_host": test_regs_flush_held_host();
      "top_regs_table_busy": test_regs_table_busy();
      "top_regs_counter_words": test_regs_counter_words();
      "top_regs_host_latency": test_regs_host_latency();
      "top_regs_no_buffer": test_regs_no_buffer();
      "top_regs_classes": test_regs_classes();
      "top_regs_counter_latch": test_regs_counter_latch();
      default: groups_passed++;
    endcase
    end_group();
  end

  // COUNTERS
  initial begin
    test_groups++;
    start_group();
    if (test_name == "top_regs_counters") test_regs_counters();
    else groups_passed++;
    end_group();
  end

  // TABLE ACCESS, TAGS, LOSSES AND INGRESS CONTENTION
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_table_ops": test_table_ops();
      "top_trailer_tags": test_trailer_tags();
      "top_both_lose": test_both_lose();
      "top_host_phase": test_host_phase();
      "top_ingress_all_sources": test_ingress_all_sources();
      "top_ingress_link_drops": test_ingress_link_drops();
      "top_ingress_host_stream": test_ingress_host_stream();
      "top_ingress_egress_stall": test_ingress_egress_stall();
      default: groups_passed++;
    endcase
    end_group();
  end

  // RING MODEL
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_ring_san": test_ring_san();
      "top_ring_prp_a": test_ring_coupling(MODE_HSR_PRP_A);
      "top_ring_prp_b": test_ring_coupling(MODE_HSR_PRP_B);
      "top_ring_faults": test_ring_faults();
      "top_sup_remote_redbox_prp": test_sup_remote_redbox_prp();
      "top_sup_remote_redbox_hsr": test_sup_remote_redbox_hsr();
      default: groups_passed++;
    endcase
    end_group();
  end

  // HSR RING AND COUPLING
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_hsr_mode_change": test_hsr_mode_change();
      "top_hsr_mode_in_flight": test_hsr_mode_in_flight();
      "top_hsr_san": test_hsr_san_pcap();
      "top_hsr_through_unicast": test_hsr_through_unicast();
      "top_coupling_through_unicast": test_coupling_through_unicast();
      "top_hsr_circulation": test_hsr_circulation();
      "top_hsr_ring_break": test_hsr_ring_break();
      "top_hsr_latency": test_hsr_latency();
      "top_hsr_ptp": test_hsr_ptp();
      "top_hsr_errors": test_hsr_errors();
      "top_hsr_supervision": test_hsr_supervision();
      "top_coupling_sup_ring_down": test_coupling_sup_ring_down();
      "top_hsr_reset_core": test_hsr_reset_core(MODE_HSR_SAN);
      "top_coupling_reset_core": test_hsr_reset_core(MODE_HSR_PRP_A);
      "top_coupling": test_coupling();
      "top_coupling_lengths": test_coupling_lengths();
      "top_coupling_partner_down": test_coupling_partner_down();
      "top_hsr_ring_faults": test_hsr_ring_faults(hsr_mode_plusarg());
      "top_hsr_drop_full": test_hsr_drop_full(hsr_mode_plusarg());
      default: groups_passed++;
    endcase
    end_group();
  end

  // HSR LOAD AND HOST REFUSAL
  initial begin
    test_groups++;
    start_group();
    case (test_name)
      "top_hsr_port_load": test_hsr_port_load(MODE_HSR_SAN);
      "top_coupling_port_load": test_hsr_port_load(MODE_HSR_PRP_A);
      "top_coupling_host_refusal": test_coupling_host_refusal();
      "top_coupling_port2_join": test_coupling_port2_join(hsr_mode_plusarg());
      "top_hsr_oversubscribed": test_ring_oversubscribed(MODE_HSR_SAN);
      "top_coupling_oversubscribed": test_ring_oversubscribed(MODE_HSR_PRP_A);
      default: groups_passed++;
    endcase
    end_group();
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on ZERODLY */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
