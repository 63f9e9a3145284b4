// AXI4-Stream sink model for host frames out of the box, with random backpressure.
// Models keep their own state in variables updated in order within one edge.
/* verilator lint_off BLKSEQ */
// Model counters start at their declared values and are updated in place.
/* verilator lint_off PROCASSINIT */
module bnl_axis_sink #(
    parameter int UserW = 4
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [     63:0] tdata,
    input  logic [      7:0] tkeep,
    input  logic             tlast,
    input  logic [UserW-1:0] tuser,
    input  logic             tvalid,
    output logic             tready
);
  import bnl_tb_pkg::*;

  typedef struct {
    byte_q_t data;
    logic [UserW-1:0] first_user;
    logic [UserW-1:0] last_user;
    realtime end_time;
    bit keep_error;
  } packet_t;

  packet_t packets[$];
  packet_t log[$];  // every packet while keep_log is set
  bit keep_log = 0;
  packet_t current;
  int ready_percent = 70;
  int beats_left = -1;  // beats to take before tready stays low, -1 for no limit
  bit ready_in_reset = 0;  // tready high from the first edge of a reset
  longint protocol_errors = 0;
  logic held_valid = 1'b0;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic [UserW-1:0] held_user;
  bit in_packet = 0;

  initial tready = 1'b0;

  function automatic bit keep_contiguous(logic [7:0] keep, bit last);
    if (!last) return keep == 8'hFF;
    for (int i = 1; i < 8; i++) if (keep[i] && !keep[i-1]) return 0;
    return keep[0];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      // the host's own bus logic forgets a partial packet
      in_packet  = 0;
      held_valid = 1'b0;
      tready <= ready_in_reset;
    end else begin
      // payload must hold while valid waits for ready
      if (held_valid && (tvalid !== 1'b1 || tdata !== held_data || tkeep !== held_keep ||
                       tlast !== held_last || tuser !== held_user)) begin
        protocol_errors++;
        $error("host stream out changed a beat before it was taken");
      end
      if (tvalid === 1'b1 && tready) begin
        if (beats_left > 0) beats_left--;
        if (!in_packet) begin
          current.data.delete();
          current.first_user = tuser;
          current.last_user = '0;
          current.end_time = 0;
          current.keep_error = 0;
          in_packet = 1;
        end
        if (!keep_contiguous(tkeep, tlast)) current.keep_error = 1;
        for (int i = 0; i < 8; i++) if (tkeep[i]) current.data.push_back(tdata[8*i+:8]);
        if (tlast) begin
          current.last_user = tuser;
          current.end_time  = $realtime;
          packets.push_back(current);
          if (keep_log) log.push_back(current);
          in_packet = 0;
        end
      end
      held_valid = tvalid === 1'b1 && !tready;
      held_data  = tdata;
      held_keep  = tkeep;
      held_last  = tlast;
      held_user  = tuser;
      tready <= $urandom_range(99, 0) < ready_percent && beats_left != 0;
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
