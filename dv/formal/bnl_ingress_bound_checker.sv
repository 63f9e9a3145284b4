// Port FIFO bound of the ingress proof harness, as concurrent assertions for simulation.
module bnl_ingress_bound_checker
  import bnl_pkg::*;
#(
    parameter int FillBound = 8,
    parameter int FillW = 5,
    parameter int TakeLimit = 20,
    parameter int RecordCountW = 3,
    parameter int TakeW = 5,
    parameter int RecordDepth = 4
) (
    input logic                               clk,
    input logic                               rst,
    input logic [    NumXgmii-1:0]            port_write,
    input logic [    NumXgmii-1:0]            port_pop,
    input logic [    NumXgmii-1:0][FillW-1:0] fill,
    input logic                               records_high,
    input logic                               host_grant,
    input logic [RecordCountW-1:0]            record_count,
    input logic [       TakeW-1:0]            record_late,
    input logic                               record_take,
    input logic [RecordCountW-1:0]            host_queued,
    input logic [RecordCountW-1:0]            host_pending
);

  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    a_fill_bound :
    assert property (@(posedge clk) disable iff (rst) fill[p] <= FillW'(FillBound));

    // A word written at the bound leaves with a pop in the same cycle.
    a_write_at_bound :
    assert property (@(posedge clk) disable iff (rst)
        port_write[p] && fill[p] == FillW'(FillBound) |-> port_pop[p]);
  end

  // The bound holds only while the decision pipeline keeps its take rate, so a
  // run that breaks the premise fails here rather than passing on its own.
  a_take_due :
  assert property (@(posedge clk) disable iff (rst)
      record_count != '0 && record_late >= TakeW'(TakeLimit - 1) |-> record_take);

  // queued host records and host last lines on the way
  a_host_places :
  assert property (@(posedge clk) disable iff (rst)
      host_queued + host_pending <= RecordCountW'(RecordDepth - 1));

  a_host_held :
  assert property (@(posedge clk) disable iff (rst) records_high |-> !host_grant);

endmodule
