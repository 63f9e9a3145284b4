// Handshake and framing assertions on the register and host stream ports.
module bnl_mgmt_checker
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_bus,

    // AXI4-LITE
    input logic [  AxilAddrW-1:0] s_axil_awaddr,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [  AxilDataW-1:0] s_axil_wdata,
    input logic [AxilDataW/8-1:0] s_axil_wstrb,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [  AxilAddrW-1:0] s_axil_araddr,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [  AxilDataW-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,

    // HOST STREAMS
    input logic [       DataW-1:0] s_axis_tdata,
    input logic [   DataBytes-1:0] s_axis_tkeep,
    input logic                    s_axis_tlast,
    input logic [ HostInUserW-1:0] s_axis_tuser,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [       DataW-1:0] m_axis_tdata,
    input logic [   DataBytes-1:0] m_axis_tkeep,
    input logic                    m_axis_tlast,
    input logic [HostOutUserW-1:0] m_axis_tuser,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,

    // CORE SIDE
    input logic     host_rx_valid,
    input logic     host_rx_ready,
    input rx_word_t host_rx_word,
    input logic     host_tx_valid,
    input logic     host_tx_ready,
    input tx_word_t host_tx_word,

    // TABLE REQUESTS
    input logic       table_req_valid,
    input logic       table_req_ready,
    input table_req_t table_req,

    // CONFIGURATION
    input logic    cfg_write,
    input logic    cfg_commit,
    input coarse_t drop_forget_held,
    input coarse_t drop_forget_active
);

  logic checks_on;
  logic bus_checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  bnl_reset_seen u_bus_reset_seen (
      .clk      (clk),
      .rst      (rst_bus),
      .checks_on(bus_checks_on)
  );

  function automatic logic keep_contiguous(input logic [DataBytes-1:0] keep);
    return keep != '0 && (keep & (keep + 1'b1)) == '0;
  endfunction

  // READY LOW IN RESET
  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on || !bus_checks_on) (rst || rst_bus)
      |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axis_tready);

  // VALID LOW IN BUS RESET
  // The bus side clears at the edge that samples rst_bus, so a valid held
  // over from before the reset must still be gated off in that cycle.
  valid_low_in_bus_reset :
  assert property (@(posedge clk) disable iff (!bus_checks_on)
      rst_bus |-> !m_axis_tvalid && !s_axil_bvalid && !s_axil_rvalid);

  // AXI4-LITE RESPONSES
  b_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_rvalid && !s_axil_rready
      |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // One response for every request, never one without a request.
  logic [1:0] aw_open;
  logic [1:0] w_open;
  logic [1:0] ar_open;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      aw_open <= '0;
      w_open  <= '0;
      ar_open <= '0;
    end else begin
      aw_open <= aw_open + 2'(s_axil_awvalid && s_axil_awready)
          - 2'(s_axil_bvalid && s_axil_bready);
      w_open <= w_open + 2'(s_axil_wvalid && s_axil_wready) - 2'(s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + 2'(s_axil_arvalid && s_axil_arready)
          - 2'(s_axil_rvalid && s_axil_rready);
    end
  end

  b_has_request :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_bvalid |-> aw_open != '0 && w_open != '0);

  r_has_request :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_rvalid |-> ar_open != '0);

  one_write_open :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      aw_open <= 2'd1 && w_open <= 2'd1);

  one_read_open :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on) ar_open <= 2'd1);

  // AXI4-LITE MASTER RULES
  aw_master_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  w_master_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_wvalid && !s_axil_wready
      |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  ar_master_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // HOST STREAM IN
  s_axis_master_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      s_axis_tvalid && !s_axis_tready
      |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  host_rx_held :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      host_rx_valid && !host_rx_ready |=> host_rx_valid && $stable(
      host_rx_word
  ));

  logic rx_open;

  always_ff @(posedge clk) begin
    if (rst) rx_open <= 1'b0;
    else if (host_rx_valid && host_rx_ready) rx_open <= !host_rx_word.last;
  end

  host_rx_framing :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      host_rx_valid |-> host_rx_word.first == !rx_open);

  host_rx_bytes :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      host_rx_valid |-> host_rx_word.bytes >= 4'd1 && host_rx_word.bytes <= 4'(DataBytes)
          && (host_rx_word.last || host_rx_word.bytes == 4'(DataBytes)));

  // HOST STREAM OUT
  m_axis_held :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      m_axis_tvalid && !m_axis_tready
      |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  m_axis_keep :
  assert property (@(posedge clk) disable iff (rst_bus || !bus_checks_on)
      m_axis_tvalid |-> keep_contiguous(
      m_axis_tkeep
  ) && (m_axis_tlast || &m_axis_tkeep));

  host_tx_held :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      host_tx_valid && !host_tx_ready |=> host_tx_valid && $stable(
      host_tx_word
  ));

  // TABLE REQUESTS
  table_req_held :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      table_req_valid && !table_req_ready |=> table_req_valid && $stable(
      table_req
  ));

  // CONFIGURATION
  drop_forget_held_limit :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      drop_forget_held <= DropForgetMax);

  drop_forget_active_limit :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      drop_forget_active <= DropForgetMax);

  // A DROP_FORGET write reaches the shadow a cycle late.
  commit_apart_from_write :
  assert property (@(posedge clk) disable iff (rst || !checks_on) cfg_write |=> !cfg_commit);

endmodule
