// Step assertion of the counter crossing seen in the destination domain.
module bnl_cdc_count_checker #(
    parameter int Width = 16
) (
    input logic             dst_clk,
    input logic             dst_rst,
    input logic [Width-1:0] dst_count
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (dst_clk),
      .rst      (dst_rst),
      .checks_on(checks_on)
  );

  // The source clock is slower, so each destination cycle sees the count step by at most
  // one. A source reset brings it back to zero, and a destination reset lets the first
  // values through the synchronizer before the rule applies.
  localparam int SettleCycles = 10;

  logic [SettleCycles-1:0] settling;

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      settling <= '1;
    end else begin
      settling <= settling >> 1;
    end
  end

  a_count_step :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !checks_on || settling != '0)
      dst_count == $past(
      dst_count
  ) || dst_count == Width'($past(
      dst_count
  ) + 1'b1) || dst_count == '0);

endmodule
