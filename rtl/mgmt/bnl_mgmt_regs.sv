// Register request engine with the control, status and interrupt registers.
module bnl_mgmt_regs
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_bus,

    // REQUESTS FROM THE BUS SIDE
    input  logic                   wr_valid,
    output logic                   wr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes within a word are chosen by the strobes
    input  logic [  AxilAddrW-1:0] wr_addr,
    input  logic [  AxilDataW-1:0] wr_data,
    input  logic [AxilDataW/8-1:0] wr_strb,
    output logic                   wr_resp_valid,
    output logic                   wr_resp_error,
    input  logic                   rd_valid,
    output logic                   rd_ready,
    input  logic [  AxilAddrW-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   rd_resp_valid,
    output logic [  AxilDataW-1:0] rd_resp_data,
    output logic                   rd_resp_error,
    output logic                   cancelling,

    // CONFIGURATION REGISTERS
    output logic [AxilAddrW-1:2] cfg_word,
    input  logic [AxilDataW-1:0] cfg_read_data,
    input  logic                 cfg_read_hit,
    output logic                 cfg_write,
    output logic [AxilDataW-1:0] cfg_write_data,
    output logic                 cfg_commit,
    input  logic                 cfg_pending,
    input  logic                 cfg_refused,     // pulse
    input  logic                 commit_refused,
    input  logic                 commit_waiting,
    input  logic [    TimeW-1:0] time_offset,

    // COUNTERS
    output logic                 mib_read_request,
    output logic [MibIndexW-1:0] mib_read_index,
    input  logic                 mib_read_grant,
    input  logic                 mib_read_valid,
    input  logic [         63:0] mib_read_data,
    input  logic                 mib_ready,

    // STATUS AND EVENTS
    input logic        [   TimeW-1:0] time_now,
    input port_mask_t                 link_up,
    input cell_count_t                free_cells,
    input cell_count_t                alloc_cells,
    input logic                       buf_error_valid,
    input line_addr_t                 buf_error_addr,
    input logic        [ NumLans-1:0] lan_silent,
    input logic        [ NumIrqs-1:0] events_irq,
    input logic        [MibCount-1:0] events_inc,

    bnl_table_if.requester table_op,
    bnl_inject_if.mgmt     inject,

    output logic irq
);

  localparam int BoxBase = NumPorts * MibPerPort;
  localparam int MibOffsetW = AxilAddrW - 4;  // byte offset inside the counter page
  localparam int TableWords = TableEntryW / AxilDataW;

  function automatic logic [AxilDataW-1:0] strobe_mask(input logic [AxilDataW/8-1:0] strb);
    logic [AxilDataW-1:0] mask;
    for (int b = 0; b < AxilDataW / 8; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // REQUEST ENGINE
  typedef enum logic [2:0] {
    REG_IDLE,
    REG_LOOKUP,
    REG_APPLY,
    REG_SELECT,
    REG_MIB_GRANT,
    REG_MIB_DATA,
    REG_SNAPSHOT,
    REG_RESPOND
  } reg_state_e;

  reg_state_e state;
  logic request_write;
  logic [AxilAddrW-1:2] word;  // byte lanes are chosen by the strobes
  logic [AxilDataW-1:0] request_data;
  logic [AxilDataW-1:0] request_mask;
  logic prefer_read;
  logic cancel;  // bus reset seen, drop this response
  logic [AxilDataW-1:0] response_data;
  logic response_error;
  logic take_write;
  logic take_read;

  assign take_write = state == REG_IDLE && !rst_bus && wr_valid && !(rd_valid && prefer_read);
  assign take_read  = state == REG_IDLE && !rst_bus && rd_valid && !take_write;
  assign wr_ready   = !rst && take_write;
  assign rd_ready   = !rst && take_read;
  assign cfg_word   = word;
  assign cancelling = cancel;

  // Local register lookup, registered in the lookup state
  logic [AxilDataW-1:0] local_value;
  logic local_hit;
  logic [AxilDataW-1:0] local_data;
  logic local_read_hit;
  logic is_counter;
  logic counter_low;
  logic counter_low_q;
  logic [AxilDataW-1:0] counter_high_latch;

  assign is_counter = word[AxilAddrW-1:MibOffsetW] == RegMibBase[AxilAddrW-1:MibOffsetW]
      && 32'(word[MibOffsetW-1:3]) < MibCount;
  assign counter_low = is_counter && !word[2];

  // Register merge for read-write fields
  logic [AxilDataW-1:0] merged;
  logic [AxilDataW-1:0] action;  // written ones whose byte strobe is set

  assign merged = ((cfg_read_hit ? cfg_read_data : local_data) & ~request_mask)
      | (request_data & request_mask);
  assign action = request_data & request_mask;

  logic apply;
  logic misaligned;  // low address bits set: no register, SLVERR
  logic apply_refused;
  logic snapshot_start;

  assign apply = state == REG_APPLY && !misaligned;
  assign cfg_write = apply;
  assign cfg_write_data = merged;
  assign cfg_commit = apply && word == RegCommit[AxilAddrW-1:2] && action[0];
  assign snapshot_start = apply && word == RegTimeSnapshot[AxilAddrW-1:2];

  logic [1:0] snapshot_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= REG_IDLE;
      request_write <= 1'b0;
      prefer_read <= 1'b0;
      misaligned <= 1'b0;
      cancel <= 1'b0;
      response_error <= 1'b0;
      counter_low_q <= 1'b0;
      snapshot_count <= '0;
      counter_high_latch <= '0;
    end else begin
      if (rst_bus && state != REG_IDLE) cancel <= 1'b1;

      unique case (state)
        REG_IDLE: begin
          if (take_write) begin
            state <= REG_LOOKUP;
            request_write <= 1'b1;
            word <= wr_addr[AxilAddrW-1:2];
            misaligned <= wr_addr[1:0] != 2'd0;
            request_data <= wr_data;
            request_mask <= strobe_mask(wr_strb);
            prefer_read <= 1'b1;
          end else if (take_read) begin
            state <= REG_LOOKUP;
            request_write <= 1'b0;
            word <= rd_addr[AxilAddrW-1:2];
            misaligned <= rd_addr[1:0] != 2'd0;
            prefer_read <= 1'b0;
          end
        end
        REG_LOOKUP: begin
          counter_low_q <= counter_low && !misaligned;
          state <= request_write ? REG_APPLY : REG_SELECT;
        end
        REG_APPLY: begin
          response_error <= misaligned || !(cfg_read_hit || local_read_hit) || apply_refused;
          if (snapshot_start) begin
            state <= REG_SNAPSHOT;
            snapshot_count <= 2'd2;
          end else begin
            state <= REG_RESPOND;
          end
        end
        REG_SELECT: begin
          if (counter_low_q) begin
            state <= REG_MIB_GRANT;
          end else begin
            state <= REG_RESPOND;
            response_data <= misaligned ? '0 : cfg_read_hit ? cfg_read_data : local_data;
            response_error <= misaligned || !(cfg_read_hit || local_read_hit);
          end
        end
        REG_MIB_GRANT: begin
          // A cancelled read that has not reached the RAM is dropped at once,
          // because the counters may not be ready for a long time after reset.
          if (mib_read_grant) begin
            state <= REG_MIB_DATA;
          end else if (rst_bus || cancel) begin
            state  <= REG_IDLE;
            cancel <= 1'b0;
          end
        end
        REG_MIB_DATA: begin
          if (mib_read_valid) begin
            state <= REG_RESPOND;
            response_data <= mib_read_data[31:0];
            response_error <= 1'b0;
            counter_high_latch <= mib_read_data[63:32];
          end
        end
        REG_SNAPSHOT: begin
          snapshot_count <= snapshot_count - 1'b1;
          if (snapshot_count == 2'd1) state <= REG_RESPOND;
        end
        REG_RESPOND: begin
          state  <= REG_IDLE;
          cancel <= 1'b0;
        end
        default: state <= REG_IDLE;
      endcase
    end
  end

  assign wr_resp_valid = state == REG_RESPOND && request_write && !cancel && !rst_bus;
  assign rd_resp_valid = state == REG_RESPOND && !request_write && !cancel && !rst_bus;
  assign wr_resp_error = response_error;
  assign rd_resp_error = response_error;
  assign rd_resp_data = response_data;
  assign mib_read_request = state == REG_MIB_GRANT;
  assign mib_read_index = MibIndexW'(word[MibOffsetW-1:3]);

  // STATUS INPUTS
  port_mask_t link_q;
  port_mask_t link_previous;
  cell_count_t free_cells_q;
  cell_count_t alloc_cells_q;
  logic [NumLans-1:0] lan_silent_q;
  logic buf_error_seen;
  line_addr_t buf_error_line;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_q <= '0;
      link_previous <= '0;
      free_cells_q <= '0;
      alloc_cells_q <= '0;
      lan_silent_q <= '0;
      buf_error_seen <= 1'b0;
      buf_error_line <= '0;
    end else begin
      link_q <= link_up;
      link_previous <= link_q;
      free_cells_q <= free_cells;
      alloc_cells_q <= alloc_cells;
      lan_silent_q <= lan_silent;
      if (buf_error_valid) begin
        buf_error_seen <= 1'b1;
        buf_error_line <= buf_error_addr;
      end else if (apply && word == RegBufErrorAddr[AxilAddrW-1:2] && action[31]) begin
        buf_error_seen <= 1'b0;
      end
    end
  end

  // TIME SNAPSHOT
  // T plus the offset in two 32-bit halves.
  logic [31:0] snap_low_sum;
  logic snap_carry;
  logic [31:0] snap_now_high;
  logic [31:0] snap_offset_high;
  logic [TimeW-1:0] snapshot;

  always_ff @(posedge clk) begin
    if (rst) begin
      snap_low_sum <= '0;
      snap_carry <= 1'b0;
      snap_now_high <= '0;
      snap_offset_high <= '0;
      snapshot <= '0;
    end else begin
      if (snapshot_start) begin
        {snap_carry, snap_low_sum} <= {1'b0, time_now[31:0]} + {1'b0, time_offset[31:0]};
        snap_now_high <= time_now[TimeW-1:32];
        snap_offset_high <= time_offset[TimeW-1:32];
      end
      if (state == REG_SNAPSHOT && snapshot_count == 2'd1) begin
        snapshot <= {snap_now_high + snap_offset_high + 32'(snap_carry), snap_low_sum};
      end
    end
  end

  // INTERRUPTS
  localparam logic [MibCount-1:0] CorrectedMask = MibCount'(1) << (BoxBase + int'(MIB_BUF_CORRECTED))
      | MibCount'(1) << (BoxBase + int'(MIB_DESC_CORRECTED))
      | MibCount'(1) << (BoxBase + int'(MIB_NEXT_CORRECTED))
      | MibCount'(1) << (BoxBase + int'(MIB_DROP_CORRECTED))
      | MibCount'(1) << (BoxBase + int'(MIB_NODE_CORRECTED))
      | MibCount'(1) << (BoxBase + int'(MIB_PROXY_CORRECTED));

  logic [NumIrqs-1:0] irq_status;
  logic [NumIrqs-1:0] irq_enable;
  logic [NumIrqs-1:0] irq_cause;
  logic table_done_pulse;

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_cause <= '0;
    end else begin
      irq_cause <= events_irq;
      irq_cause[IRQ_LINK_CHANGE] <= events_irq[IRQ_LINK_CHANGE] || link_q != link_previous;
      irq_cause[IRQ_CORRECTED] <= events_irq[IRQ_CORRECTED] || |(events_inc & CorrectedMask);
      irq_cause[IRQ_TABLE_ACCESS_DONE] <= events_irq[IRQ_TABLE_ACCESS_DONE] || table_done_pulse;
      irq_cause[IRQ_COMMIT_REFUSED] <= events_irq[IRQ_COMMIT_REFUSED] || cfg_refused;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status
          & ~((apply && word == RegIrqStatus[AxilAddrW-1:2]) ? action[NumIrqs-1:0] : '0))
          | irq_cause
          | ((apply && word == RegIrqRaw[AxilAddrW-1:2]) ? action[NumIrqs-1:0] : '0);
      if (apply && word == RegIrqEnable[AxilAddrW-1:2]) irq_enable <= merged[NumIrqs-1:0];
      irq <= |(irq_status & irq_enable);
    end
  end

  // ECC ERROR INJECTION
  localparam int InjectMemShift = 4;
  localparam int InjectBitAShift = 8;
  localparam int InjectBitBShift = 17;

  logic inject_write;
  logic inject_refused;
  mem_e inject_mem_field;

  assign inject_write = apply && word == RegInjectControl[AxilAddrW-1:2];
  assign inject_mem_field = mem_e'(merged[InjectMemShift+:4]);
  assign inject_refused = merged[0] && 32'(inject_mem_field) >= NumMems;

  always_ff @(posedge clk) begin
    if (rst) begin
      inject.armed <= 1'b0;
      inject.mem <= MEM_BUFFER;
      inject.bit_a <= '0;
      inject.bit_b <= '0;
      inject.double_bit <= 1'b0;
    end else if (inject_write && !inject_refused) begin
      inject.armed <= merged[0];
      inject.double_bit <= merged[1];
      inject.mem <= inject_mem_field;
      inject.bit_a <= merged[InjectBitAShift+:InjectBitW];
      inject.bit_b <= merged[InjectBitBShift+:InjectBitW];
    end else if (inject.armed && |(inject.consumed & (NumMems'(1) << inject.mem))) begin
      inject.armed <= 1'b0;
    end
  end

  // TABLE ACCESS
  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_REQUEST,
    TABLE_WAIT
  } table_state_e;

  localparam int TableBusyBit = 8;
  localparam int TableDoneBit = 9;
  localparam int TableFoundBit = 10;
  localparam int TableErrorBit = 11;

  table_state_e table_state;
  table_op_e table_operation;
  logic [1:0] table_select;
  logic [TableIndexW-1:0] table_index;
  logic [TableEntryW-1:0] table_data;
  logic table_done;
  logic table_found;
  logic table_error;
  logic table_busy;
  logic table_start;
  logic table_write;
  logic table_refused;
  logic is_table_data;
  logic [$clog2(TableWords)-1:0] table_word;

  localparam int TableDataLsb = $clog2(TableWords) + 2;

  assign table_busy = table_state != TABLE_IDLE;
  assign is_table_data = word[AxilAddrW-1:TableDataLsb]
      == RegTableDataBase[AxilAddrW-1:TableDataLsb];
  assign table_word = word[TableDataLsb-1:2];
  assign table_start = apply && word == RegTableControl[AxilAddrW-1:2] && action[TableBusyBit];
  assign table_write = apply && (word == RegTableControl[AxilAddrW-1:2]
      || word == RegTableIndex[AxilAddrW-1:2] || is_table_data);
  assign table_refused = table_write
      && (table_busy || (table_start && merged[3:2] > 2'(TABLE_PROXY)));
  assign apply_refused = table_refused || (inject_write && inject_refused);

  always_ff @(posedge clk) begin
    if (rst) begin
      table_state <= TABLE_IDLE;
      table_operation <= TABLE_OP_READ;
      table_select <= '0;
      table_index <= '0;
      table_data <= '0;
      table_done <= 1'b0;
      table_found <= 1'b0;
      table_error <= 1'b0;
      table_done_pulse <= 1'b0;
    end else begin
      table_done_pulse <= 1'b0;
      unique case (table_state)
        TABLE_IDLE: begin
          if (table_write && !table_refused) begin
            if (word == RegTableControl[AxilAddrW-1:2]) begin
              table_operation <= table_op_e'(merged[1:0]);
              table_select <= merged[3:2];
              if (table_start) begin
                table_state <= TABLE_REQUEST;
                table_done  <= 1'b0;
              end
            end else if (word == RegTableIndex[AxilAddrW-1:2]) begin
              table_index <= merged[TableIndexW-1:0];
            end else begin
              table_data[AxilDataW*table_word+:AxilDataW] <= merged;
            end
          end
        end
        TABLE_REQUEST: begin
          if (table_op.req_ready) table_state <= TABLE_WAIT;
        end
        TABLE_WAIT: begin
          if (table_op.resp_valid) begin
            table_state <= TABLE_IDLE;
            table_index <= table_op.resp.index;
            table_data <= table_op.resp.entry;
            table_found <= table_op.resp.found;
            table_error <= table_op.resp.error;
            table_done <= 1'b1;
            table_done_pulse <= 1'b1;
          end
        end
        default: table_state <= TABLE_IDLE;
      endcase
    end
  end

  // Held off in reset for the same reason as the host word, because the table
  // access grants nothing while rst is asserted.
  assign table_op.req_valid = table_state == TABLE_REQUEST && !rst;
  assign table_op.req = '{
          tbl: table_e'(table_select),
          op: table_operation,
          index: table_index,
          entry: table_data
      };

  // LOCAL READ
  always_comb begin
    local_value = '0;
    local_hit   = 1'b1;
    if (is_table_data) begin
      local_value = table_data[AxilDataW*table_word+:AxilDataW];
    end else if (is_counter) begin
      local_value = counter_high_latch;
    end else begin
      unique case (word)
        RegId[AxilAddrW-1:2]: local_value = BlockId;
        RegVersion[AxilAddrW-1:2]: local_value = BlockVersion;
        RegCommit[AxilAddrW-1:2]: local_value = '0;
        RegStatus[AxilAddrW-1:2]:
        local_value[5:0] = {
          commit_waiting, commit_refused, cfg_pending, inject.armed, table_busy, mib_ready
        };
        RegIrqStatus[AxilAddrW-1:2]: local_value[NumIrqs-1:0] = irq_status;
        RegIrqEnable[AxilAddrW-1:2]: local_value[NumIrqs-1:0] = irq_enable;
        RegIrqRaw[AxilAddrW-1:2]: local_value[NumIrqs-1:0] = irq_status & irq_enable;
        RegTimeSnapshot[AxilAddrW-1:2]: local_value = '0;
        RegTimeSnapLow[AxilAddrW-1:2]: local_value = snapshot[31:0];
        RegTimeSnapHigh[AxilAddrW-1:2]: local_value = snapshot[TimeW-1:32];
        RegFreeCells[AxilAddrW-1:2]: begin
          local_value[15:0]  = 16'(free_cells_q);
          local_value[31:16] = 16'(alloc_cells_q);
        end
        RegLanStatus[AxilAddrW-1:2]: begin
          local_value[NumLans-1:0] = lan_silent_q;
          local_value[8+:NumPorts] = link_q;
        end
        RegBufErrorAddr[AxilAddrW-1:2]: begin
          local_value[15:0] = 16'(buf_error_line);
          local_value[31]   = buf_error_seen;
        end
        RegInjectControl[AxilAddrW-1:2]: begin
          local_value[0] = inject.armed;
          local_value[1] = inject.double_bit;
          local_value[InjectMemShift+:4] = inject.mem;
          local_value[InjectBitAShift+:InjectBitW] = inject.bit_a;
          local_value[InjectBitBShift+:InjectBitW] = inject.bit_b;
        end
        RegTableControl[AxilAddrW-1:2]: begin
          local_value[1:0] = table_operation;
          local_value[3:2] = table_select;
          local_value[TableBusyBit] = table_busy;
          local_value[TableDoneBit] = table_done;
          local_value[TableFoundBit] = table_found;
          local_value[TableErrorBit] = table_error;
        end
        RegTableIndex[AxilAddrW-1:2]: local_value[TableIndexW-1:0] = table_index;
        default: local_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      local_data <= '0;
      local_read_hit <= 1'b0;
    end else if (state == REG_LOOKUP) begin
      local_data <= local_value;
      local_read_hit <= local_hit;
    end
  end

endmodule
