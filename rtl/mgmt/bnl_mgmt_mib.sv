// MIB counters in a RAM, updated from pending accumulators by a sweep.
module bnl_mgmt_mib
  import bnl_pkg::*;
#(
    parameter int NumEventSources = 6
) (
    input logic clk,
    input logic rst,

    // UNIT EVENTS
    input logic [NumEventSources-1:0][MibCount-1:0] events_inc,

    // PORT AND HOST COUNTS
    input logic      [NumXgmii-1:0] stat_valid,
    input mac_stat_t [NumXgmii-1:0] stat,
    input logic                     host_rx_frame,
    input logic      [    LenW-1:0] host_rx_octets,
    input cast_e                    host_rx_cast,
    input logic                     host_rx_disabled,
    input logic                     host_tx_frame,
    input logic      [    LenW-1:0] host_tx_octets,
    input logic                     host_tx_error,
    input logic      [         1:0] host_in_dropped,   // two sources, both counted
    input logic      [         1:0] host_out_aborted,

    // SOFTWARE READ
    input  logic                 read_request,  // held until granted
    input  logic [MibIndexW-1:0] read_index,
    output logic                 read_grant,
    output logic                 read_valid,    // two cycles after the grant
    output logic [         63:0] read_data,
    output logic                 ready          // first clearing sweep done
);

  localparam int CounterW = 64;
  localparam int HalfW = 32;
  localparam int BoxBase = NumPorts * MibPerPort;

  // A counter is swept once every 2 * MibCount cycles. Between sweeps it takes
  // per cycle at most one count from each unit, two local counts and, for an
  // octet counter, one length, which sets the accumulator widths.
  localparam int SweepPeriod = 2 * MibCount;
  localparam int SourceCountW = $clog2(NumEventSources + 1);
  localparam int MaxCounts = NumEventSources + 2;
  localparam int EventPendW = $clog2(MaxCounts * SweepPeriod + 1);
  localparam int OctetPendW = $clog2((2 ** LenW - 1 + MaxCounts) * SweepPeriod + 1);
  localparam int PendW = OctetPendW;

  function automatic bit is_octet(input int index);
    return index < BoxBase && (index % MibPerPort == int'(MIB_RX_OCTETS)
        || index % MibPerPort == int'(MIB_TX_OCTETS));
  endfunction

  function automatic int port_counter(input int port, input mib_port_e counter);
    return port * MibPerPort + int'(counter);
  endfunction

  // INPUT REGISTERS
  logic [MibCount-1:0][NumEventSources-1:0] events_q;  // by counter, then by unit
  logic [NumXgmii-1:0] stat_valid_q;
  mac_stat_t [NumXgmii-1:0] stat_q;
  logic host_rx_frame_q;
  logic [LenW-1:0] host_rx_octets_q;
  cast_e host_rx_cast_q;
  logic host_rx_disabled_q;
  logic host_tx_frame_q;
  logic [LenW-1:0] host_tx_octets_q;
  logic host_tx_error_q;
  logic [1:0] host_in_dropped_q;
  logic [1:0] host_out_aborted_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      events_q <= '0;
      stat_valid_q <= '0;
      host_rx_frame_q <= 1'b0;
      host_rx_disabled_q <= 1'b0;
      host_tx_frame_q <= 1'b0;
      host_tx_error_q <= 1'b0;
      host_in_dropped_q <= '0;
      host_out_aborted_q <= '0;
    end else begin
      for (int s = 0; s < NumEventSources; s++) begin
        for (int i = 0; i < MibCount; i++) events_q[i][s] <= events_inc[s][i];
      end
      stat_valid_q <= stat_valid;
      host_rx_frame_q <= host_rx_frame;
      host_rx_disabled_q <= host_rx_disabled;
      host_tx_frame_q <= host_tx_frame;
      host_tx_error_q <= host_tx_error;
      host_in_dropped_q <= host_in_dropped;
      host_out_aborted_q <= host_out_aborted;
    end
  end

  always_ff @(posedge clk) begin
    stat_q <= stat;
    host_rx_octets_q <= host_rx_octets;
    host_rx_cast_q <= host_rx_cast;
    host_tx_octets_q <= host_tx_octets;
  end

  // LOCAL DECODE
  // Each port's records and the host adapters touch disjoint counters, and
  // the two host drop sources get separate vectors so that both count.
  logic [MibCount-1:0] local_inc;
  logic [MibCount-1:0] local_inc_second;
  logic [NumPorts-1:0][LenW-1:0] rx_octets;
  logic [NumPorts-1:0][LenW-1:0] tx_octets;

  always_comb begin
    local_inc = '0;
    local_inc_second = '0;
    rx_octets = '0;
    tx_octets = '0;

    for (int p = 0; p < NumXgmii; p++) begin
      if (stat_valid_q[p] && !stat_q[p].tx) begin
        unique case (stat_q[p].status)
          FRAME_GOOD: begin
            local_inc[port_counter(p, MIB_RX_FRAMES)] = 1'b1;
            rx_octets[p] = stat_q[p].length;
            unique case (stat_q[p].cast)
              CAST_MULTICAST: local_inc[port_counter(p, MIB_RX_MULTICAST)] = 1'b1;
              CAST_BROADCAST: local_inc[port_counter(p, MIB_RX_BROADCAST)] = 1'b1;
              default: local_inc[port_counter(p, MIB_RX_UNICAST)] = 1'b1;
            endcase
          end
          FRAME_FCS: local_inc[port_counter(p, MIB_RX_FCS_ERRORS)] = 1'b1;
          FRAME_RUNT: local_inc[port_counter(p, MIB_RX_RUNTS)] = 1'b1;
          FRAME_OVERSIZE: local_inc[port_counter(p, MIB_RX_OVERSIZE)] = 1'b1;
          FRAME_CODE, FRAME_PREAMBLE: local_inc[port_counter(p, MIB_RX_CODE_ERRORS)] = 1'b1;
          FRAME_TRUNCATED: local_inc[port_counter(p, MIB_RX_TRUNCATED)] = 1'b1;
          FRAME_OVERFLOW: local_inc[port_counter(p, MIB_RX_OVERFLOW)] = 1'b1;
          FRAME_DISABLED: local_inc[port_counter(p, MIB_RX_DISABLED)] = 1'b1;
          default: ;
        endcase
      end

      if (stat_valid_q[p] && stat_q[p].tx) begin
        unique case (stat_q[p].status)
          FRAME_GOOD: begin
            local_inc[port_counter(p, MIB_TX_FRAMES)] = 1'b1;
            tx_octets[p] = stat_q[p].length;
          end
          FRAME_STOMPED, FRAME_TRUNCATED: local_inc[port_counter(p, MIB_TX_STOMPED)] = 1'b1;
          FRAME_DISABLED: local_inc[port_counter(p, MIB_FLUSHED)] = 1'b1;
          default: ;
        endcase
      end
    end

    if (host_rx_frame_q) begin
      local_inc[port_counter(int'(PORT_HOST), MIB_RX_FRAMES)] = 1'b1;
      rx_octets[PORT_HOST] = host_rx_octets_q;
      unique case (host_rx_cast_q)
        CAST_MULTICAST: local_inc[port_counter(int'(PORT_HOST), MIB_RX_MULTICAST)] = 1'b1;
        CAST_BROADCAST: local_inc[port_counter(int'(PORT_HOST), MIB_RX_BROADCAST)] = 1'b1;
        default: local_inc[port_counter(int'(PORT_HOST), MIB_RX_UNICAST)] = 1'b1;
      endcase
    end

    if (host_rx_disabled_q) local_inc[port_counter(int'(PORT_HOST), MIB_RX_DISABLED)] = 1'b1;

    if (host_tx_frame_q) begin
      local_inc[port_counter(int'(PORT_HOST), MIB_TX_FRAMES)] = 1'b1;
      tx_octets[PORT_HOST] = host_tx_octets_q;
    end
    if (host_tx_error_q) local_inc[port_counter(int'(PORT_HOST), MIB_TX_STOMPED)] = 1'b1;

    local_inc[BoxBase+int'(MIB_HOST_IN_DROPPED)] = host_in_dropped_q[0];
    local_inc_second[BoxBase+int'(MIB_HOST_IN_DROPPED)] = host_in_dropped_q[1];
    local_inc[BoxBase+int'(MIB_HOST_OUT_ABORTED)] = host_out_aborted_q[0];
    local_inc_second[BoxBase+int'(MIB_HOST_OUT_ABORTED)] = host_out_aborted_q[1];
  end

  // DELTAS
  // The units may pulse one counter in the same cycle, so their pulses are
  // counted rather than merged.
  logic [MibCount-1:0][SourceCountW-1:0] events_d;
  logic [MibCount-1:0] local_d;
  logic [MibCount-1:0] local_second_d;
  logic [NumPorts-1:0][LenW-1:0] rx_octets_d;
  logic [NumPorts-1:0][LenW-1:0] tx_octets_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      events_d <= '0;
      local_d <= '0;
      local_second_d <= '0;
      rx_octets_d <= '0;
      tx_octets_d <= '0;
    end else begin
      for (int i = 0; i < MibCount; i++) begin
        events_d[i] <= SourceCountW'($countones(events_q[i]));
      end
      local_d <= local_inc;
      local_second_d <= local_inc_second;
      rx_octets_d <= rx_octets;
      tx_octets_d <= tx_octets;
    end
  end

  // SWEEP
  typedef enum logic {
    SLOT_SWEEP,
    SLOT_SOFTWARE
  } slot_e;

  slot_e slot;
  logic [MibIndexW-1:0] sweep_index;
  logic [MibCount-1:0] sweep_select;  // one-hot copy of sweep_index
  logic first_pass;  // counters read as zero until each has been written once
  logic [MibCount-1:0] take;

  assign take = (slot == SLOT_SWEEP) ? sweep_select : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot <= SLOT_SWEEP;
      sweep_index <= '0;
      sweep_select <= MibCount'(1);
      first_pass <= 1'b1;
    end else begin
      slot <= (slot == SLOT_SWEEP) ? SLOT_SOFTWARE : SLOT_SWEEP;
      if (slot == SLOT_SWEEP) begin
        if (32'(sweep_index) == MibCount - 1) begin
          sweep_index <= '0;
          first_pass  <= 1'b0;
        end else begin
          sweep_index <= sweep_index + 1'b1;
        end
        sweep_select <= {sweep_select[MibCount-2:0], sweep_select[MibCount-1]};
      end
    end
  end

  // PENDING ACCUMULATORS
  logic [MibCount-1:0][PendW-1:0] pending;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic [MibCount-1:0][PendW-1:0] delta;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < MibCount; i++) begin : g_counter
    localparam int Width = is_octet(i) ? OctetPendW : EventPendW;
    logic [Width-1:0] value;
    logic [Width-1:0] increment;

    if (is_octet(i)) begin : g_octet
      localparam int Port = i / MibPerPort;
      localparam bit IsRx = (i % MibPerPort) == int'(MIB_RX_OCTETS);
      logic [LenW-1:0] octets;

      assign octets = IsRx ? rx_octets_d[Port] : tx_octets_d[Port];
      assign increment = Width'(events_d[i]) + Width'(local_d[i]) + Width'(local_second_d[i])
          + Width'(octets);
    end else begin : g_event
      assign increment = Width'(events_d[i]) + Width'(local_d[i]) + Width'(local_second_d[i]);
    end

    always_ff @(posedge clk) begin
      if (rst) value <= '0;
      else if (take[i]) value <= increment;
      else value <= value + increment;
    end

    assign pending[i] = PendW'(value);
    assign delta[i]   = PendW'(increment);
  end

  // SNAPSHOT OF THE SWEPT ACCUMULATOR
  logic [PendW-1:0] swept;

  always_comb begin
    swept = '0;
    for (int i = 0; i < MibCount; i++) swept |= pending[i] & {PendW{sweep_select[i]}};
  end

  // READ-ADD-WRITE PIPELINE
  // Stage 1 waits for the RAM, stage 2 registers its output, stage 3 adds
  // the low half, stage 4 the high half, and the write follows.
  logic ram_rd_en;
  logic [MibIndexW-1:0] ram_rd_addr;
  logic [CounterW-1:0] ram_rd_data;
  logic ram_wr_en;
  logic [MibIndexW-1:0] ram_wr_addr;
  logic [CounterW-1:0] ram_wr_data;

  logic [4:1] stage_valid;
  logic [4:1] stage_zero;
  logic [MibIndexW-1:0] stage_index[4:1];
  logic [PendW-1:0] stage_add[2:1];
  logic [CounterW-1:0] old_value;
  logic [HalfW-1:0] sum_low;
  logic sum_carry;
  logic [HalfW-1:0] old_high;
  logic [CounterW-1:0] new_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
      stage_zero  <= '0;
    end else begin
      stage_valid <= {stage_valid[3:1], slot == SLOT_SWEEP};
      stage_zero  <= {stage_zero[3:1], first_pass};
    end
  end

  always_ff @(posedge clk) begin
    stage_index[1] <= sweep_index;
    stage_add[1] <= swept;
    stage_index[2] <= stage_index[1];
    stage_add[2] <= stage_add[1];
    old_value <= stage_zero[1] ? '0 : ram_rd_data;
    stage_index[3] <= stage_index[2];
    {sum_carry, sum_low} <= {1'b0, old_value[HalfW-1:0]} + (HalfW + 1)'(stage_add[2]);
    old_high <= old_value[CounterW-1:HalfW];
    stage_index[4] <= stage_index[3];
    new_value <= {old_high + HalfW'(sum_carry), sum_low};
  end

  assign ram_wr_en   = stage_valid[4];
  assign ram_wr_addr = stage_index[4];
  assign ram_wr_data = new_value;

  always_ff @(posedge clk) begin
    if (rst) ready <= 1'b0;
    else if (stage_valid[4] && stage_zero[4] && 32'(stage_index[4]) == MibCount - 1) ready <= 1'b1;
  end

  // SOFTWARE READ PORT
  logic read_wait;

  assign read_grant  = read_request && ready && slot == SLOT_SOFTWARE;
  assign ram_rd_en   = (slot == SLOT_SWEEP) || read_grant;
  assign ram_rd_addr = (slot == SLOT_SWEEP) ? sweep_index : read_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_wait  <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      read_wait  <= read_grant;
      read_valid <= read_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (read_wait) read_data <= ram_rd_data;
  end

  bnl_ram_1r1w #(
      .Width(CounterW),
      .Depth(MibCount)
  ) u_counters (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

endmodule
