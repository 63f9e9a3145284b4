// Pointer, occupancy, handshake and reset-order assertions of the clock-crossing FIFO.
module bnl_cdc_fifo_checker #(
    parameter  int Width = 8,
    parameter  int Depth = 16,
    localparam int PtrW  = $clog2(Depth) + 1
) (
    // WRITE DOMAIN
    input logic            wr_clk,
    input logic            wr_rst,
    input logic            wr_valid,
    input logic            wr_ready,
    input logic            wr_active,
    input logic [PtrW-1:0] wr_binary,
    input logic [PtrW-1:0] wr_gray,
    input logic [PtrW-1:0] wr_rd_binary,
    input logic            wr_request,
    input logic            wr_ack,
    input logic            wr_far_request,
    input logic            wr_far_ack,

    // READ DOMAIN
    input logic             rd_clk,
    input logic             rd_rst,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [Width-1:0] rd_data,
    input logic             rd_active,
    input logic [ PtrW-1:0] rd_binary,
    input logic [ PtrW-1:0] rd_gray,
    input logic [ PtrW-1:0] rd_synced_wr_gray,
    input logic             rd_request,
    input logic             rd_ack,
    input logic             rd_far_request,
    input logic             rd_far_ack
);

  logic wr_checks_on;
  logic rd_checks_on;

  bnl_reset_seen u_wr_reset_seen (
      .clk      (wr_clk),
      .rst      (wr_rst),
      .checks_on(wr_checks_on)
  );

  bnl_reset_seen u_rd_reset_seen (
      .clk      (rd_clk),
      .rst      (rd_rst),
      .checks_on(rd_checks_on)
  );

  function automatic logic [PtrW-1:0] to_binary(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] binary;
    binary[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) binary[i] = binary[i+1] ^ gray[i];
    return binary;
  endfunction

  // GRAY POINTERS
  a_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      wr_active |-> wr_gray == (wr_binary ^ (wr_binary >> 1)));

  a_wr_gray_jump_unseen :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      !wr_active && wr_gray != $past(
      wr_gray
  ) |-> $past(
      wr_far_ack || wr_far_request
  ));

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on) wr_active && $past(
      wr_active
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);

  a_rd_gray_code :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on)
      rd_active |-> rd_gray == (rd_binary ^ (rd_binary >> 1)));

  a_rd_gray_jump_unseen :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on)
      !rd_active && rd_gray != $past(
      rd_gray
  ) |-> $past(
      rd_far_ack || rd_far_request
  ));

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on) rd_active && $past(
      rd_active
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

  // NO OVERFLOW OR UNDERFLOW
  a_wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      wr_active |-> PtrW'(wr_binary - wr_rd_binary) <= PtrW'(Depth));

  a_wr_push_not_full :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      wr_valid && wr_ready |-> PtrW'(wr_binary - wr_rd_binary) < PtrW'(Depth));

  a_rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on)
      rd_active |-> PtrW'(to_binary(
      rd_synced_wr_gray
  ) - rd_binary) <= PtrW'(Depth));

  // READ HANDSHAKE
  a_rd_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on || !rd_active)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));

  a_wr_ready_active :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on) wr_ready |-> wr_active);

  a_rd_valid_active :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on) rd_valid |-> rd_active);

  // RESET HANDSHAKE ORDER
  a_wr_request_held :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      wr_request && !wr_far_ack |=> wr_request);

  a_rd_request_held :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on)
      rd_request && !rd_far_ack |=> rd_request);

  a_wr_active_settled :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      wr_active |-> !wr_request && !wr_ack);

  a_rd_active_settled :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on)
      rd_active |-> !rd_request && !rd_ack);

  a_wr_active_after_far :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      !wr_active ##1 wr_active |-> $past(
      !wr_far_request && !wr_far_ack
  ));

  a_rd_active_after_far :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on)
      !rd_active ##1 rd_active |-> $past(
      !rd_far_request && !rd_far_ack
  ));

  a_wr_cleared :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on) $past(
      !wr_active
  ) |-> wr_binary == '0);

  a_rd_cleared :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on) $past(
      !rd_active
  ) |-> rd_binary == '0 && !rd_valid);

  // COVERAGE
  c_wr_full :
  cover property (@(posedge wr_clk) disable iff (wr_rst || !wr_checks_on)
      wr_valid && !wr_ready && wr_active);

  c_rd_stall :
  cover property (@(posedge rd_clk) disable iff (rd_rst || !rd_checks_on) rd_valid && !rd_ready);

endmodule
