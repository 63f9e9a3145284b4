// Prefetch, start-lane and terminate assertions of the MAC transmitter.
module bnl_mac_tx_checker
  import bnl_pkg::*;
  import bnl_mac_pkg::*;
#(
    parameter int PrefetchDepth  = 4,
    parameter int PrefetchCountW = 3
) (
    input logic                      clk,
    input logic                      rst,
    input logic [PrefetchCountW-1:0] prefetch_count,
    input logic [PrefetchCountW-1:0] prefetch_lasts,
    input logic                      push,
    input logic                      pop,
    input logic                      fifo_ready,
    input logic [         DataW-1:0] xgmii_txd,
    input logic [     XgmiiCtlW-1:0] xgmii_txc
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  // PREFETCH
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      prefetch_count <= PrefetchCountW'(PrefetchDepth) && prefetch_lasts <= prefetch_count);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (rst || !checks_on) pop |-> prefetch_count != '0);

  a_push_ready :
  assert property (@(posedge clk) disable iff (rst || !checks_on) push |-> fifo_ready);

  // WIRE
  for (genvar lane = 0; lane < DataBytes; lane++) begin : g_lane
    if (lane != 0 && lane != 4) begin : g_no_start
      a_start_lane :
      assert property (@(posedge clk) disable iff (rst || !checks_on)
          !(xgmii_txc[lane] && xgmii_txd[8*lane+:8] == XgmiiStart));
    end
  end

  // A frame on the wire runs from its start to a terminate without other control lanes.
  logic in_frame;

  always_ff @(posedge clk) begin
    logic open;
    if (rst) begin
      in_frame <= 1'b0;
    end else begin
      open = in_frame;
      for (int lane = 0; lane < DataBytes; lane++) begin
        if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == XgmiiStart) open = 1'b1;
        else if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == XgmiiTerminate) open = 1'b0;
      end
      in_frame <= open;
    end
  end

  a_no_idle_in_frame :
  assert property (@(posedge clk) disable iff (rst || !checks_on)
      in_frame && xgmii_txc[0] |-> xgmii_txd[7:0] == XgmiiTerminate);

endmodule
