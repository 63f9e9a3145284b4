// AXI4-Lite slave front end, kept by the bus reset across core resets.
module bnl_mgmt_axil
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,     // core reset, seen here only as a condition
    input logic rst_bus,

    // AXI4-LITE
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // REQUESTS TO THE CORE SIDE
    output logic                   wr_valid,
    input  logic                   wr_ready,
    output logic [  AxilAddrW-1:0] wr_addr,
    output logic [  AxilDataW-1:0] wr_data,
    output logic [AxilDataW/8-1:0] wr_strb,
    input  logic                   wr_resp_valid,
    input  logic                   wr_resp_error,
    output logic                   rd_valid,
    input  logic                   rd_ready,
    output logic [  AxilAddrW-1:0] rd_addr,
    input  logic                   rd_resp_valid,
    input  logic [  AxilDataW-1:0] rd_resp_data,
    input  logic                   rd_resp_error,
    input  logic                   core_cancelling  // responses still being dropped
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic open;  // interface may accept a new transfer

  assign open = !rst && !rst_bus && !core_cancelling;

  // WRITE CHANNEL
  logic aw_held;
  logic w_held;
  logic wr_wait;  // request taken by the core side, response not yet
  logic wr_poison;  // part of this write was taken before a core reset
  logic b_valid;  // write response waiting for bready

  assign s_axil_awready = open && !aw_held && !wr_wait && !b_valid;
  assign s_axil_wready = open && !w_held && !wr_wait && !b_valid;
  assign wr_valid = !rst && aw_held && w_held && !wr_poison && !wr_wait && !b_valid;

  // The response registers clear only at the edge that samples rst_bus, so
  // both valids are held off while rst_bus is asserted. A response shown then
  // would answer a request made before the reset.
  assign s_axil_bvalid = b_valid && !rst_bus;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      wr_wait <= 1'b0;
      wr_poison <= 1'b0;
      b_valid <= 1'b0;
      s_axil_bresp <= RespOkay;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        wr_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held  <= 1'b1;
        wr_data <= s_axil_wdata;
        wr_strb <= s_axil_wstrb;
      end
      if (b_valid && s_axil_bready) b_valid <= 1'b0;

      if (rst && (aw_held || w_held)) wr_poison <= 1'b1;

      if (rst && wr_wait) begin
        wr_wait <= 1'b0;
        b_valid <= 1'b1;
        s_axil_bresp <= RespSlverr;
      end else if (wr_wait && wr_resp_valid) begin
        wr_wait <= 1'b0;
        b_valid <= 1'b1;
        s_axil_bresp <= wr_resp_error ? RespSlverr : RespOkay;
      end else if (wr_valid && wr_ready) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        wr_wait <= 1'b1;
      end else if (!rst && aw_held && w_held && wr_poison && !b_valid) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        wr_poison <= 1'b0;
        b_valid <= 1'b1;
        s_axil_bresp <= RespSlverr;
      end
    end
  end

  // READ CHANNEL
  logic ar_held;
  logic rd_wait;
  logic rd_poison;
  logic r_valid;  // read response waiting for rready

  assign s_axil_arready = open && !ar_held && !rd_wait && !r_valid;
  assign rd_valid = !rst && ar_held && !rd_poison && !rd_wait && !r_valid;
  assign s_axil_rvalid = r_valid && !rst_bus;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      ar_held <= 1'b0;
      rd_wait <= 1'b0;
      rd_poison <= 1'b0;
      r_valid <= 1'b0;
      s_axil_rresp <= RespOkay;
      s_axil_rdata <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
        rd_addr <= s_axil_araddr;
      end
      if (r_valid && s_axil_rready) r_valid <= 1'b0;

      if (rst && ar_held) rd_poison <= 1'b1;

      if (rst && rd_wait) begin
        rd_wait <= 1'b0;
        r_valid <= 1'b1;
        s_axil_rresp <= RespSlverr;
        s_axil_rdata <= '0;
      end else if (rd_wait && rd_resp_valid) begin
        rd_wait <= 1'b0;
        r_valid <= 1'b1;
        s_axil_rresp <= rd_resp_error ? RespSlverr : RespOkay;
        s_axil_rdata <= rd_resp_error ? '0 : rd_resp_data;
      end else if (rd_valid && rd_ready) begin
        ar_held <= 1'b0;
        rd_wait <= 1'b1;
      end else if (!rst && ar_held && rd_poison && !r_valid) begin
        ar_held <= 1'b0;
        rd_poison <= 1'b0;
        r_valid <= 1'b1;
        s_axil_rresp <= RespSlverr;
        s_axil_rdata <= '0;
      end
    end
  end

endmodule
