// XGMII transmitter model that feeds frames, idle and faults into a port.
// Models keep their own state in variables updated in order within one edge.
/* verilator lint_off BLKSEQ */
// Model counters start at their declared values and are updated in place.
/* verilator lint_off PROCASSINIT */
module bnl_xgmii_driver (
    input  logic        clk,
    output logic [63:0] xgmii_d,
    output logic [ 7:0] xgmii_c
);
  import bnl_tb_pkg::*;

  localparam logic [7:0] CharIdle = 8'h07;
  localparam logic [7:0] CharStart = 8'hFB;
  localparam logic [7:0] CharTerminate = 8'hFD;
  localparam logic [7:0] CharError = 8'hFE;
  localparam logic [7:0] CharSequence = 8'h9C;

  // A lane symbol is {frame start, frame end, control, byte}.
  typedef logic [10:0] symbol_t;

  xgmii_item pending[$];
  xgmii_item done[$];
  xgmii_item on_wire[$];
  symbol_t lanes[$];

  bit paused = 0;
  bit link_fault = 0;  // send local fault ordered sets instead of idle
  bit lose_while_down = 0;  // frames due while the link is down are lost, not held
  int min_ipg = 12;
  int deficit = 0;
  longint cycle = 0;
  longint frames_sent = 0;
  longint frames_lost = 0;
  longint position = 0;

  // Link drop and return in mid-stream
  localparam int ClearColumns = 136;  // fault-free columns sent before the next start
  bit drop_request = 0;
  bit in_frame = 0;
  int frame_symbols_out = 0;
  int quiet_columns = 0;
  int silent_bytes = 0;

  // QUEUE ACCESS
  function automatic void push(xgmii_item item);
    pending.push_back(item);
  endfunction

  function automatic void push_frame(byte_q_t framed, bit lane4 = 0);
    xgmii_item item;
    item = new(framed);
    item.lane4 = lane4;
    pending.push_back(item);
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && on_wire.size() == 0;
  endfunction

  // The link drops in the next frame once its preamble is out, at the next
  // word boundary, and stays down until restore_link().
  function automatic void drop_link();
    drop_request = 1;
    lose_while_down = 1;
  endfunction

  function automatic void restore_link();
    link_fault = 0;
    quiet_columns = ClearColumns;
  endfunction

  // SYMBOL STREAM
  function automatic void put(logic ctl, logic [7:0] value, bit first = 0, bit last = 0);
    lanes.push_back({first, last, ctl, value});
    position++;
  endfunction

  function automatic void put_idle(int count);
    for (int i = 0; i < count; i++) put(1'b1, CharIdle);
  endfunction

  function automatic void put_fault_word();
    put(1'b1, CharSequence);
    put(1'b0, 8'h00);
    put(1'b0, 8'h00);
    put(1'b0, 8'h01);
  endfunction

  // Gap after a terminate, with the deficit idle count keeping the next
  // start on lane 0 or 4 and the average gap at min_ipg bytes.
  function automatic void put_gap();
    int start;
    int rest;
    start = int'(position) + min_ipg - 1;
    rest  = start % 4;
    if (rest != 0) begin
      if (deficit + rest <= 3) begin
        start -= rest;
        deficit += rest;
      end else begin
        start += 4 - rest;
        deficit -= 4 - rest;
        if (deficit < 0) deficit = 0;
      end
    end
    put_idle(start - int'(position));
  endfunction

  function automatic void put_frame(xgmii_item item);
    int count;
    if (item.lane4 && position % 8 == 0) put_idle(4);
    count = item.data.size();
    if (item.truncate_at >= 0 && item.truncate_at < count) count = item.truncate_at;
    put(1'b1, CharStart, 1'b1);
    for (int i = 0; i < 6; i++) put(1'b0, 8'h55);
    put(1'b0, 8'hD5);
    for (int i = 0; i < count; i++) begin
      if (i == item.code_error_at) put(1'b1, CharError, 1'b0, i == count - 1);
      else put(1'b0, item.data[i], 1'b0, i == count - 1);
    end
    on_wire.push_back(item);
    if (count < item.data.size()) begin
      while (position % 4 != 0) put(1'b1, CharError);
      for (int i = 0; i < item.fault_words; i++) put_fault_word();
      put_idle(8 * item.idle_words_after);
      return;
    end
    put(1'b1, CharTerminate);
    put_gap();
  endfunction

  // A frame that never reaches the wire still takes its time there, on
  // average, so the other LAN keeps the same skew.
  function automatic void put_silent(xgmii_item item);
    silent_bytes += 8 + item.data.size() + min_ipg;
    while (silent_bytes >= 4) begin
      if (link_fault) put_fault_word();
      else put_idle(4);
      if (quiet_columns > 0) quiet_columns--;
      silent_bytes -= 4;
    end
    frames_lost++;
  endfunction

  function automatic void refill();
    bit due;
    due = !paused && pending.size() > 0;
    if (due && (pending[0].lost || ((link_fault || quiet_columns > 0) && lose_while_down))) begin
      put_silent(pending.pop_front());
    end else if (link_fault) begin
      put_fault_word();
    end else if (quiet_columns > 0) begin
      put_idle(4);
      quiet_columns--;
    end else if (due) begin
      put_frame(pending.pop_front());
    end else begin
      put_idle(4);
    end
  endfunction

  // MID-FRAME LINK DROP
  // Cuts the frame on the wire at the start of this word. Frames already
  // queued as symbols behind it go back to the head of the queue.
  function automatic void cut_frame();
    xgmii_item item;
    longint removed;
    item = on_wire.pop_front();
    item.truncate_at = frame_symbols_out - 8;
    item.end_time = $realtime;
    item.end_cycle = cycle;
    item.sent = 1;
    done.push_back(item);
    frames_sent++;
    while (on_wire.size() > 0) pending.push_front(on_wire.pop_back());
    removed = longint'(lanes.size());
    lanes.delete();
    position -= removed;
    deficit = 0;
    silent_bytes = 0;
    in_frame = 0;
    drop_request = 0;
    link_fault = 1;
  endfunction

  // LANE OUTPUT
  always @(posedge clk) begin
    logic [63:0] word;
    logic [7:0] ctl;
    symbol_t symbol;
    if (drop_request && in_frame && frame_symbols_out > 8) cut_frame();
    while (lanes.size() < 8) refill();
    for (int lane = 0; lane < 8; lane++) begin
      symbol = lanes.pop_front();
      word[8*lane+:8] = symbol[7:0];
      ctl[lane] = symbol[8];
      if (in_frame) frame_symbols_out++;
      if (symbol[10]) begin
        on_wire[0].start_time = $realtime;
        on_wire[0].start_cycle = cycle;
        on_wire[0].start_lane4 = lane == 4;
        in_frame = 1;
        frame_symbols_out = 1;
      end
      if (symbol[9]) begin
        in_frame = 0;
        on_wire[0].end_time = $realtime;
        on_wire[0].end_cycle = cycle;
        on_wire[0].sent = 1;
        done.push_back(on_wire.pop_front());
        frames_sent++;
      end
    end
    xgmii_d <= word;
    xgmii_c <= ctl;
    cycle++;
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
