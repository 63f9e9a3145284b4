// Counter engine assertions: the sweep visits each counter and no count is lost.
module bnl_mgmt_mib_checker
  import bnl_pkg::*;
#(
    parameter int PendW = 20,
    parameter int EventPendW = 10,
    parameter int OctetPendW = 20,
    parameter int CounterW = 64
) (
    input logic                            clk,
    input logic                            rst,
    input logic [MibIndexW-1:0]            sweep_index,
    input logic [ MibCount-1:0]            sweep_select,
    input logic [ MibCount-1:0]            take,
    input logic [ MibCount-1:0][PendW-1:0] pending,
    input logic [ MibCount-1:0][PendW-1:0] delta,
    input logic                            ram_wr_en,
    input logic [MibIndexW-1:0]            ram_wr_addr,
    input logic [ CounterW-1:0]            ram_wr_data
);

  logic checks_on;

  bnl_reset_seen u_reset_seen (
      .clk      (clk),
      .rst      (rst),
      .checks_on(checks_on)
  );

  localparam int BoxBase = NumPorts * MibPerPort;

  function automatic int pend_width(input int index);
    if (index < BoxBase && (index % MibPerPort == int'(MIB_RX_OCTETS)
        || index % MibPerPort == int'(MIB_TX_OCTETS))) begin
      return OctetPendW;
    end
    return EventPendW;
  endfunction

  // SWEEP POINTER
  select_matches_index :
  assert property (@(posedge clk) disable iff (rst || !checks_on) $onehot(
      sweep_select
  ) && sweep_select[sweep_index]);

  // ACCUMULATOR RANGE
  for (genvar i = 0; i < MibCount; i++) begin : g_counter
    localparam longint Limit = longint'(1) << pend_width(i);

    pending_no_overflow :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        !take[i] |-> longint'(pending[i]) + longint'(delta[i]) < Limit);

    delta_fits_on_take :
    assert property (@(posedge clk) disable iff (rst || !checks_on)
        take[i] |-> longint'(delta[i]) < Limit);
  end

  // END TO END COUNT
  // Every count that enters an accumulator must be in the value written for
  // that counter at its next sweep.
  logic [CounterW-1:0] total[MibCount];
  logic [CounterW-1:0] expected[MibCount];
  logic [MibCount-1:0] expected_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      total <= '{default: '0};
      expected_valid <= '0;
    end else begin
      for (int i = 0; i < MibCount; i++) begin
        total[i] <= total[i] + CounterW'(delta[i]);
        if (take[i]) begin
          expected[i] <= total[i];
          expected_valid[i] <= 1'b1;
        end
      end

      if (ram_wr_en) begin
        written_counts_match :
        assert (expected_valid[ram_wr_addr] && ram_wr_data == expected[ram_wr_addr])
        else
          $error(
              "counter %0d written as %0d, expected %0d",
              ram_wr_addr,
              ram_wr_data,
              expected[ram_wr_addr]
          );
      end
    end
  end

endmodule
