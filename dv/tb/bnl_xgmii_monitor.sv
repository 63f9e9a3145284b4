// XGMII receiver model that decodes the frames a port transmits.
// Models keep their own state in variables updated in order within one edge.
/* verilator lint_off BLKSEQ */
// Model counters start at their declared values and are updated in place.
/* verilator lint_off PROCASSINIT */
module bnl_xgmii_monitor (
    input logic        clk,
    input logic [63:0] xgmii_d,
    input logic [ 7:0] xgmii_c
);
  import bnl_tb_pkg::*;

  localparam logic [7:0] CharIdle = 8'h07;
  localparam logic [7:0] CharStart = 8'hFB;
  localparam logic [7:0] CharTerminate = 8'hFD;
  localparam logic [7:0] CharSequence = 8'h9C;

  typedef enum int {
    RX_IDLE,
    RX_PREAMBLE,
    RX_DATA,
    RX_SKIP
  } rx_state_e;

  xgmii_item frames[$];
  xgmii_item bad_items[$];  // every frame with a bad FCS, preamble or character
  xgmii_item log[$];  // every frame while keep_log is set
  bit keep_log = 0;
  xgmii_item current;
  byte_q_t empty;
  rx_state_e state = RX_IDLE;
  int preamble_count = 0;
  longint cycle = 0;
  longint frames_seen = 0;
  longint bad_frames = 0;
  longint fault_words = 0;
  longint remote_fault_words = 0;
  longint first_remote_fault_cycle = -1;
  int gap = 1000;
  int min_gap = 1000;  // idle bytes between frames, terminate included
  bit check_gap = 1;
  bit armed = 0;  // count unknown values only once resets have been applied
  longint unknown_words = 0;

  function automatic bit quiet();
    return state == RX_IDLE;
  endfunction

  // Bytes of the frame on the wire so far, or -1 between frames.
  function automatic int bytes_in_frame();
    return state == RX_DATA ? current.data.size() : -1;
  endfunction

  function automatic void finish(bit code_error);
    current.end_time = $realtime;
    current.end_cycle = cycle;
    current.code_error = code_error;
    current.fcs_ok = fcs_good(current.data);
    current.fcs_stomped = fcs_stomped(current.data);
    if (!current.fcs_ok || code_error || !current.preamble_ok) begin
      bad_frames++;
      bad_items.push_back(current);
    end
    frames.push_back(current);
    if (keep_log) log.push_back(current);
    frames_seen++;
    current = null;
  endfunction

  always @(posedge clk) begin
    logic [7:0] value;
    logic ctl;
    if (armed && $isunknown({xgmii_d, xgmii_c})) unknown_words++;
    // sequence ordered sets in either column
    if ((xgmii_c[0] && xgmii_d[7:0] == CharSequence) ||
        (xgmii_c[4] && xgmii_d[39:32] == CharSequence)) begin
      fault_words++;
      if ((xgmii_c[0] && xgmii_d[31:0] == 32'h0200_009C) ||
          (xgmii_c[4] && xgmii_d[63:32] == 32'h0200_009C)) begin
        remote_fault_words++;
        if (first_remote_fault_cycle < 0) first_remote_fault_cycle = cycle;
      end
    end
    for (int lane = 0; lane < 8; lane++) begin
      value = xgmii_d[8*lane+:8];
      ctl   = xgmii_c[lane];
      case (state)
        RX_IDLE: begin
          if (ctl && value == CharStart && (lane == 0 || lane == 4)) begin
            if (check_gap && gap < min_gap) min_gap = gap;
            current = new(empty);
            current.start_time = $realtime;
            current.start_cycle = cycle;
            current.start_lane4 = lane == 4;
            current.preamble_ok = 1;
            preamble_count = 0;
            state = RX_PREAMBLE;
          end else begin
            gap++;
          end
        end
        RX_PREAMBLE: begin
          if (ctl || value != (preamble_count == 6 ? 8'hD5 : 8'h55)) current.preamble_ok = 0;
          preamble_count++;
          if (preamble_count == 7) state = RX_DATA;
        end
        RX_DATA: begin
          if (!ctl) begin
            current.data.push_back(value);
          end else if (value == CharTerminate) begin
            finish(1'b0);
            gap   = 1;
            state = RX_IDLE;
          end else begin
            finish(1'b1);
            state = RX_SKIP;
          end
        end
        default: begin
          if (ctl && (value == CharTerminate || value == CharIdle || value == CharSequence)) begin
            gap   = 1;
            state = RX_IDLE;
          end
        end
      endcase
    end
    cycle++;
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
