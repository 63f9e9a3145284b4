// Port FIFO bound of the ingress proof harness, as concurrent assertions for simulation.
module bnl_ingress_bound_checker
  import bnl_pkg::*;
#(
    parameter int FillBound = 8,
    parameter int FillW = 5
) (
    input logic                           clk,
    input logic                           rst,
    input logic [NumXgmii-1:0]            port_write,
    input logic [NumXgmii-1:0]            port_pop,
    input logic [NumXgmii-1:0][FillW-1:0] fill,
    input logic                           records_high,
    input logic                           host_grant
);

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    a_fill_bound :
    assert property (@(posedge clk) disable iff (rst) fill[p] <= FillW'(FillBound));

    // A word written at the bound leaves with a pop in the same cycle.
    a_write_at_bound :
    assert property (@(posedge clk) disable iff (rst)
        port_write[p] && fill[p] == FillW'(FillBound) |-> port_pop[p]);
  end

  a_host_held :
  assert property (@(posedge clk) disable iff (rst) records_high |-> !host_grant);

endmodule
