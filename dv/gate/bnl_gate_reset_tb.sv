// Netlist power-up check: from unknown state, every control output is known after reset.
module bnl_gate_reset_tb
  import bnl_pkg::*;
;

  localparam realtime CorePeriod = 1.739ns;
  localparam realtime PortPeriod = 6.4ns;
  localparam int ResetCoreCycles = 16;
  localparam int ResetPortCycles = 8;
  localparam int SettleCoreCycles = 400;  // port handshakes end within 10 port cycles
  localparam int WatchCoreCycles = 4000;
  localparam logic [DataW-1:0] XgmiiIdle = {DataBytes{8'h07}};

  logic clk_core = 1'b0;
  logic lan_a_clk = 1'b0;
  logic lan_b_clk = 1'b0;
  logic interlink_clk = 1'b0;
  logic rst_core = 1'b1;
  logic rst_bus = 1'b1;
  logic lan_a_rst = 1'b1;
  logic lan_b_rst = 1'b1;
  logic interlink_rst = 1'b1;

  always #(CorePeriod / 2) clk_core = !clk_core;
  always #(PortPeriod / 2) lan_a_clk = !lan_a_clk;
  initial #(PortPeriod / 3) forever #(PortPeriod / 2) lan_b_clk = !lan_b_clk;
  initial #(PortPeriod / 5) forever #(PortPeriod / 2) interlink_clk = !interlink_clk;

  // OUTPUTS
  logic                    irq;
  logic [       DataW-1:0] lan_a_txd;
  logic [   XgmiiCtlW-1:0] lan_a_txc;
  logic [       DataW-1:0] lan_b_txd;
  logic [   XgmiiCtlW-1:0] lan_b_txc;
  logic [       DataW-1:0] interlink_txd;
  logic [   XgmiiCtlW-1:0] interlink_txc;
  logic                    s_axil_awready;
  logic                    s_axil_wready;
  logic [             1:0] s_axil_bresp;
  logic                    s_axil_bvalid;
  logic                    s_axil_arready;
  logic [   AxilDataW-1:0] s_axil_rdata;
  logic [             1:0] s_axil_rresp;
  logic                    s_axil_rvalid;
  logic                    s_axis_tready;
  logic [       DataW-1:0] m_axis_tdata;
  logic [   DataBytes-1:0] m_axis_tkeep;
  logic                    m_axis_tlast;
  logic [HostOutUserW-1:0] m_axis_tuser;
  logic                    m_axis_tvalid;

  bnl_top dut (
      .clk_core      (clk_core),
      .rst_core      (rst_core),
      .rst_bus       (rst_bus),
      .irq           (irq),
      .lan_a_clk     (lan_a_clk),
      .lan_a_rst     (lan_a_rst),
      .lan_a_rxd     (XgmiiIdle),
      .lan_a_rxc     ('1),
      .lan_a_txd     (lan_a_txd),
      .lan_a_txc     (lan_a_txc),
      .lan_b_clk     (lan_b_clk),
      .lan_b_rst     (lan_b_rst),
      .lan_b_rxd     (XgmiiIdle),
      .lan_b_rxc     ('1),
      .lan_b_txd     (lan_b_txd),
      .lan_b_txc     (lan_b_txc),
      .interlink_clk (interlink_clk),
      .interlink_rst (interlink_rst),
      .interlink_rxd (XgmiiIdle),
      .interlink_rxc ('1),
      .interlink_txd (interlink_txd),
      .interlink_txc (interlink_txc),
      .s_axil_awaddr ('0),
      .s_axil_awprot ('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_araddr ('0),
      .s_axil_arprot ('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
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
      .m_axis_tready (1'b1)
  );

  // CONTROL OUTPUTS
  // Handshakes, interrupt and the XGMII control lanes. Data outputs are
  // qualified by these and are reported, not checked.
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(irq)) names = {names, " irq"};
    if ($isunknown(lan_a_txc)) names = {names, " lan_a_txc"};
    if ($isunknown(lan_b_txc)) names = {names, " lan_b_txc"};
    if ($isunknown(interlink_txc)) names = {names, " interlink_txc"};
    if ($isunknown(s_axil_awready)) names = {names, " s_axil_awready"};
    if ($isunknown(s_axil_wready)) names = {names, " s_axil_wready"};
    if ($isunknown(s_axil_bvalid)) names = {names, " s_axil_bvalid"};
    if ($isunknown(s_axil_arready)) names = {names, " s_axil_arready"};
    if ($isunknown(s_axil_rvalid)) names = {names, " s_axil_rvalid"};
    if ($isunknown(s_axis_tready)) names = {names, " s_axis_tready"};
    if ($isunknown(m_axis_tvalid)) names = {names, " m_axis_tvalid"};
    return names;
  endfunction

  function automatic string unknown_data();
    string names;
    names = "";
    if ($isunknown(lan_a_txd)) names = {names, " lan_a_txd"};
    if ($isunknown(lan_b_txd)) names = {names, " lan_b_txd"};
    if ($isunknown(interlink_txd)) names = {names, " interlink_txd"};
    if ($isunknown(s_axil_bresp)) names = {names, " s_axil_bresp"};
    if ($isunknown(s_axil_rdata)) names = {names, " s_axil_rdata"};
    if ($isunknown(s_axil_rresp)) names = {names, " s_axil_rresp"};
    if ($isunknown({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}))
      names = {names, " m_axis"};
    return names;
  endfunction

  // SEQUENCE
  initial begin
    int errors;
    string seen;
    errors = 0;

    fork
      begin
        repeat (ResetCoreCycles) @(posedge clk_core);
        rst_core <= 1'b0;
        rst_bus  <= 1'b0;
      end
      begin
        repeat (ResetPortCycles) @(posedge lan_a_clk);
        lan_a_rst <= 1'b0;
      end
      begin
        repeat (ResetPortCycles) @(posedge lan_b_clk);
        lan_b_rst <= 1'b0;
      end
      begin
        repeat (ResetPortCycles) @(posedge interlink_clk);
        interlink_rst <= 1'b0;
      end
    join

    repeat (SettleCoreCycles) @(posedge clk_core);
    $display("BNL_INFO unknown data outputs after reset:%s", unknown_data());

    for (int cycle = 0; cycle < WatchCoreCycles; cycle++) begin
      @(negedge clk_core);
      seen = unknown_controls();
      if (seen != "") begin
        errors++;
        if (errors <= 10)
          $error("cycle %0d after settling, unknown control outputs:%s", cycle, seen);
      end
    end

    // Idle on every XGMII transmit lane
    if (lan_a_txc !== '1 || lan_b_txc !== '1 || interlink_txc !== '1) begin
      errors++;
      $error("XGMII transmit not idle: txc %h %h %h", lan_a_txc, lan_b_txc, interlink_txc);
    end

    if (errors == 0) begin
      $display("BNL_MEASURE gate_reset: every control output known for %0d core cycles",
               WatchCoreCycles);
      $display("BNL_TEST_PASS");
    end else begin
      $error("gate_reset failed with %0d errors", errors);
    end
    $finish;
  end

endmodule
