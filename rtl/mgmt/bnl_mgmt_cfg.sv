// Shadow and active copies of the configuration registers.
module bnl_mgmt_cfg
  import bnl_pkg::*;
#(
    // A frame that a port started before its disable reached the MAC shows its
    // first word in the core well within this many cycles, and every later word
    // follows within a few cycles, so a box idle this long holds no such frame.
    parameter int QuietCycles = 512
) (
    input logic clk,
    input logic rst,
    input logic rst_bus, // with rst: power-up, clears the box mode

    // REGISTER ACCESS
    input  logic [AxilAddrW-1:2] word,        // held by the request engine
    output logic [AxilDataW-1:0] read_data,   // one cycle after addr
    output logic                 read_hit,
    input  logic                 write,       // pulse, write_data already merged
    input  logic [AxilDataW-1:0] write_data,
    input  logic                 commit,
    input  logic                 box_busy,    // a frame of ports 0 to 2 or the host is inside

    // ACTIVE CONFIGURATION
    output cfg_t             active,
    output logic [TimeW-1:0] time_offset,
    output logic             pending,
    output logic             refused,         // pulse, the commit copied nothing
    output logic             commit_refused,  // until the next commit carried out
    output logic             mode_wait        // a mode commit waits for the box to drain
);

  // RESET VALUES
  localparam logic [AddendW-1:0] AddendReset = 32'h01BD_37A7;  // 1.7391304 ns
  localparam logic [SeqW-1:0] SeqWindowReset = 16'd16384;
  localparam coarse_t DropForgetReset = 16'd6104;  // 400 ms
  localparam coarse_t NodeForgetReset = 16'd3576;  // 60 s
  localparam coarse_t LifeCheckReset = 16'd30518;  // 2,000 ms
  localparam logic [31:0] AuditIntervalReset = 32'd1_000_000;
  localparam logic [NetIdW-1:0] PrpNetIdReset = 3'd1;
  localparam coarse_t RingHoldReset = 16'd4;

  function automatic class_t pcp_class_reset(input int pcp);
    return class_t'(pcp * NumClasses / 8);
  endfunction

  function automatic cell_count_t threshold_reset(input int tclass);
    if (tclass >= NumClasses - 1) return cell_count_t'(NumCells);
    return cell_count_t'(NumCells / 2 + NumCells * tclass / (2 * (NumClasses - 1)));
  endfunction

  function automatic cfg_t cfg_reset();
    cfg_t value;
    value = '0;
    value.box_mac = 48'h02_00_00_00_00_01;
    value.port_enable = '1;
    value.max_len[PORT_LAN_A] = LenW'(MaxLanFrameBytes);
    value.max_len[PORT_LAN_B] = LenW'(MaxLanFrameBytes);
    value.max_len[PORT_INTERLINK] = LenW'(MaxVlanFrameBytes);
    for (int pcp = 0; pcp < 8; pcp++) value.pcp_class[pcp] = pcp_class_reset(pcp);
    value.ptp_class = class_t'(NumClasses - 1);
    for (int p = 0; p < NumPorts; p++) begin
      value.strict_boundary[p] = class_t'(NumClasses - 1);
      for (int c = 0; c < 8; c++) begin
        value.admit_threshold[p][c] = threshold_reset(c);
        value.wrr_weight[p][c] = 8'd1;
      end
    end
    value.host_broadcast = 1'b1;
    value.seq_window = SeqWindowReset;
    value.drop_forget = DropForgetReset;
    value.node_forget = NodeForgetReset;
    value.proxy_forget = NodeForgetReset;
    value.life_check = LifeCheckReset;
    value.sup_interval = LifeCheckReset;
    value.sup_enable = 1'b1;
    value.audit_interval = AuditIntervalReset;
    value.scrub_enable = 1'b1;
    value.time_addend = AddendReset;
    value.box_mode = MODE_PRP;
    value.prp_net_id = PrpNetIdReset;
    value.ring_hold = RingHoldReset;
    return value;
  endfunction

  // The box mode and the PRP net identifier survive a core reset alone, so
  // that a ring box does not come back as a PRP box and open the ring.
  function automatic cfg_t core_reset(input box_mode_e box_mode,
                                      input logic [NetIdW-1:0] prp_net_id, input logic power_up);
    cfg_t value;
    value = cfg_reset();
    if (!power_up) begin
      value.box_mode   = box_mode;
      value.prp_net_id = prp_net_id;
    end
    return value;
  endfunction

  function automatic class_t clamp_class(input logic [ClassW-1:0] value);
    return (32'(value) >= NumClasses) ? class_t'(NumClasses - 1) : value;
  endfunction

  // ADDRESS DECODE
  localparam int PortSlotLsb = 4;  // four words per port array
  localparam int ThresholdLsb = 7;  // 32 words, port * 8 + class
  localparam int WeightLsb = 5;  // 8 words, port * 2 + half

  logic is_max_len;
  logic is_rx_latency;
  logic is_tx_latency;
  logic is_threshold;
  logic is_weight;
  logic [1:0] port_index;  // max length and latencies
  logic [1:0] threshold_port;
  logic [2:0] threshold_class;
  logic [1:0] weight_port;
  logic weight_half;

  assign port_index = word[PortSlotLsb-1:2];
  assign is_max_len = word[AxilAddrW-1:PortSlotLsb] == RegMaxLenBase[AxilAddrW-1:PortSlotLsb]
      && 32'(port_index) < NumXgmii;
  assign is_rx_latency = word[AxilAddrW-1:PortSlotLsb]
      == RegRxLatencyBase[AxilAddrW-1:PortSlotLsb] && 32'(port_index) < NumXgmii;
  assign is_tx_latency = word[AxilAddrW-1:PortSlotLsb]
      == RegTxLatencyBase[AxilAddrW-1:PortSlotLsb] && 32'(port_index) < NumXgmii;
  assign is_threshold = word[AxilAddrW-1:ThresholdLsb]
      == RegThresholdBase[AxilAddrW-1:ThresholdLsb];
  assign is_weight = word[AxilAddrW-1:WeightLsb] == RegWeightBase[AxilAddrW-1:WeightLsb];
  assign {threshold_port, threshold_class} = word[ThresholdLsb-1:2];
  assign {weight_port, weight_half} = word[WeightLsb-1:2];

  // SHADOW READ
  cfg_t shadow;
  logic [TimeW-1:0] shadow_offset;
  logic [AxilDataW-1:0] word_value;
  logic word_hit;

  always_comb begin
    word_value = '0;
    word_hit   = 1'b1;
    if (is_max_len) begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (port_index == 2'(p)) word_value[LenW-1:0] = shadow.max_len[p];
      end
    end else if (is_rx_latency) begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (port_index == 2'(p)) word_value[15:0] = shadow.rx_latency_ns[p];
      end
    end else if (is_tx_latency) begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (port_index == 2'(p)) word_value[15:0] = shadow.tx_latency_ns[p];
      end
    end else if (is_threshold) begin
      word_value[CellCountW-1:0] = shadow.admit_threshold[threshold_port][threshold_class];
    end else if (is_weight) begin
      word_value = weight_half ? shadow.wrr_weight[weight_port][7:4]
                               : shadow.wrr_weight[weight_port][3:0];
    end else begin
      unique case (word)
        RegBoxMacLow[AxilAddrW-1:2]: word_value = shadow.box_mac[31:0];
        RegBoxMacHigh[AxilAddrW-1:2]: word_value[15:0] = shadow.box_mac[MacW-1:32];
        RegPortEnable[AxilAddrW-1:2]: word_value[NumPorts-1:0] = shadow.port_enable;
        RegPcpClass[AxilAddrW-1:2]: word_value[8*ClassW-1:0] = shadow.pcp_class;
        RegDefaultClass[AxilAddrW-1:2]: begin
          for (int p = 0; p < NumPorts; p++) word_value[4*p+:ClassW] = shadow.default_class[p];
        end
        RegPtpClass[AxilAddrW-1:2]: word_value[ClassW-1:0] = shadow.ptp_class;
        RegStrictBoundary[AxilAddrW-1:2]: begin
          for (int p = 0; p < NumPorts; p++) word_value[4*p+:ClassW] = shadow.strict_boundary[p];
        end
        RegHostFilter[AxilAddrW-1:2]: begin
          word_value[3:0] = {
            shadow.host_promiscuous,
            shadow.host_supervision,
            shadow.host_multicast,
            shadow.host_broadcast
          };
        end
        RegSeqWindow[AxilAddrW-1:2]: word_value[SeqW-1:0] = shadow.seq_window;
        RegDropForget[AxilAddrW-1:2]: word_value[CoarseW-1:0] = shadow.drop_forget;
        RegNodeForget[AxilAddrW-1:2]: word_value[CoarseW-1:0] = shadow.node_forget;
        RegProxyForget[AxilAddrW-1:2]: word_value[CoarseW-1:0] = shadow.proxy_forget;
        RegLifeCheck[AxilAddrW-1:2]: word_value[CoarseW-1:0] = shadow.life_check;
        RegSupInterval[AxilAddrW-1:2]: word_value[CoarseW-1:0] = shadow.sup_interval;
        RegSupControl[AxilAddrW-1:2]: begin
          word_value[0] = shadow.sup_enable;
          word_value[15:8] = shadow.sup_dst_last;
        end
        RegAuditInterval[AxilAddrW-1:2]: word_value = shadow.audit_interval;
        RegScrubControl[AxilAddrW-1:2]: word_value[0] = shadow.scrub_enable;
        RegTimeAddend[AxilAddrW-1:2]: word_value = shadow.time_addend;
        RegTimeOffsetLow[AxilAddrW-1:2]: word_value = shadow_offset[31:0];
        RegTimeOffsetHigh[AxilAddrW-1:2]: word_value = shadow_offset[TimeW-1:32];
        RegBoxMode[AxilAddrW-1:2]: begin
          word_value[1:0] = shadow.box_mode;
          word_value[4+:NetIdW] = shadow.prp_net_id;
        end
        RegRingHold[AxilAddrW-1:2]: word_value[CoarseW-1:0] = shadow.ring_hold;
        default: word_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_data <= '0;
      read_hit  <= 1'b0;
    end else begin
      read_data <= word_value;
      read_hit  <= word_hit;
    end
  end

  // DROP_FORGET LIMIT
  // The write is staged for one cycle so that the compare against the limit
  // sits between two registers, not behind the byte merge. The shadow then
  // lags the write by a cycle, which the request engine never shows, because
  // its next access looks up the register three cycles after the write at the
  // earliest and a commit comes a cycle later still.
  logic drop_forget_write;
  coarse_t drop_forget_written;
  coarse_t drop_forget_limited;

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_forget_write   <= 1'b0;
      drop_forget_written <= '0;
    end else begin
      drop_forget_write <= write && word == RegDropForget[AxilAddrW-1:2];
      if (write) drop_forget_written <= write_data[CoarseW-1:0];
    end
  end

  assign drop_forget_limited = (drop_forget_written > DropForgetMax) ? DropForgetMax
                                                                     : drop_forget_written;

  // COMMIT RULE
  // The mode and the net identifier change only while ports 0 to 2 are
  // disabled in the active configuration, and a coupling mode needs a net
  // identifier. A refused commit copies nothing.
  logic mode_change;
  logic ports_stopped;
  logic net_id_missing;
  logic commit_refuse;

  assign mode_change = shadow.box_mode != active.box_mode || shadow.prp_net_id != active.prp_net_id;
  assign ports_stopped = active.port_enable[PORT_INTERLINK:PORT_LAN_A] == '0;
  assign net_id_missing = mode_is_coupling(shadow.box_mode) && shadow.prp_net_id == '0;
  assign commit_refuse = (mode_change && !ports_stopped) || net_id_missing;

  // BOX DRAIN
  // A mode commit that passes the rule waits until the box has been idle for
  // QuietCycles with ports 0 to 2 stopped. While it waits, the rule is applied
  // again in every cycle to the shadow as it stands, so a later commit or a
  // shadow write is taken along, and a commit without a mode change ends the
  // wait at once.
  localparam int QuietW = $clog2(QuietCycles + 1);

  logic [QuietW-1:0] quiet_count;
  logic quiet;
  logic attempt;
  logic held;
  logic carry;

  always_ff @(posedge clk) begin
    if (rst || box_busy || !ports_stopped) begin
      quiet_count <= '0;
    end else if (!quiet) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  assign quiet = quiet_count == QuietW'(QuietCycles);
  assign attempt = commit || mode_wait;
  assign held = mode_change && !quiet;
  assign carry = attempt && !commit_refuse && !held;

  // SHADOW WRITE AND COMMIT
  always_ff @(posedge clk) begin
    if (rst) begin
      shadow <= core_reset(shadow.box_mode, shadow.prp_net_id, rst_bus);
      shadow_offset <= '0;
      active <= core_reset(active.box_mode, active.prp_net_id, rst_bus);
      time_offset <= '0;
      pending <= 1'b0;
      refused <= 1'b0;
      commit_refused <= 1'b0;
      mode_wait <= 1'b0;
    end else begin
      refused   <= attempt && commit_refuse;
      mode_wait <= attempt && !commit_refuse && held;

      if (attempt && !commit_refuse && held) begin
        pending <= 1'b1;
      end else if (carry) begin
        active <= shadow;
        time_offset <= shadow_offset;
        pending <= 1'b0;
        commit_refused <= 1'b0;
      end else if (attempt && commit_refuse) begin
        commit_refused <= 1'b1;
      end

      if (write && word_hit) begin
        pending <= 1'b1;
        if (is_max_len) begin
          for (int p = 0; p < NumXgmii; p++) begin
            if (port_index == 2'(p)) shadow.max_len[p] <= write_data[LenW-1:0];
          end
        end else if (is_rx_latency) begin
          for (int p = 0; p < NumXgmii; p++) begin
            if (port_index == 2'(p)) shadow.rx_latency_ns[p] <= write_data[15:0];
          end
        end else if (is_tx_latency) begin
          for (int p = 0; p < NumXgmii; p++) begin
            if (port_index == 2'(p)) shadow.tx_latency_ns[p] <= write_data[15:0];
          end
        end else if (is_threshold) begin
          shadow.admit_threshold[threshold_port][threshold_class] <= write_data[CellCountW-1:0];
        end else if (is_weight) begin
          for (int c = 0; c < 4; c++) begin
            shadow.wrr_weight[weight_port][4*weight_half+c] <=
                (write_data[8*c+:8] == '0) ? 8'd1 : write_data[8*c+:8];
          end
        end else begin
          unique case (word)
            RegBoxMacLow[AxilAddrW-1:2]: shadow.box_mac[31:0] <= write_data;
            RegBoxMacHigh[AxilAddrW-1:2]: shadow.box_mac[MacW-1:32] <= write_data[15:0];
            RegPortEnable[AxilAddrW-1:2]: shadow.port_enable <= write_data[NumPorts-1:0];
            RegPcpClass[AxilAddrW-1:2]: begin
              for (int pcp = 0; pcp < 8; pcp++) begin
                shadow.pcp_class[pcp] <= clamp_class(write_data[ClassW*pcp+:ClassW]);
              end
            end
            RegDefaultClass[AxilAddrW-1:2]: begin
              for (int p = 0; p < NumPorts; p++) begin
                shadow.default_class[p] <= clamp_class(write_data[4*p+:ClassW]);
              end
            end
            RegPtpClass[AxilAddrW-1:2]: shadow.ptp_class <= clamp_class(write_data[ClassW-1:0]);
            RegStrictBoundary[AxilAddrW-1:2]: begin
              for (int p = 0; p < NumPorts; p++) begin
                shadow.strict_boundary[p] <= clamp_class(write_data[4*p+:ClassW]);
              end
            end
            RegHostFilter[AxilAddrW-1:2]: begin
              shadow.host_broadcast   <= write_data[0];
              shadow.host_multicast   <= write_data[1];
              shadow.host_supervision <= write_data[2];
              shadow.host_promiscuous <= write_data[3];
            end
            RegSeqWindow[AxilAddrW-1:2]: shadow.seq_window <= write_data[SeqW-1:0];
            RegNodeForget[AxilAddrW-1:2]: shadow.node_forget <= write_data[CoarseW-1:0];
            RegProxyForget[AxilAddrW-1:2]: shadow.proxy_forget <= write_data[CoarseW-1:0];
            RegLifeCheck[AxilAddrW-1:2]: shadow.life_check <= write_data[CoarseW-1:0];
            RegSupInterval[AxilAddrW-1:2]: shadow.sup_interval <= write_data[CoarseW-1:0];
            RegSupControl[AxilAddrW-1:2]: begin
              shadow.sup_enable   <= write_data[0];
              shadow.sup_dst_last <= write_data[15:8];
            end
            RegAuditInterval[AxilAddrW-1:2]: shadow.audit_interval <= write_data;
            RegScrubControl[AxilAddrW-1:2]: shadow.scrub_enable <= write_data[0];
            RegTimeAddend[AxilAddrW-1:2]: shadow.time_addend <= write_data;
            RegTimeOffsetLow[AxilAddrW-1:2]: shadow_offset[31:0] <= write_data;
            RegTimeOffsetHigh[AxilAddrW-1:2]: shadow_offset[TimeW-1:32] <= write_data;
            RegBoxMode[AxilAddrW-1:2]: begin
              shadow.box_mode   <= box_mode_e'(write_data[1:0]);
              shadow.prp_net_id <= write_data[4+:NetIdW];
            end
            RegRingHold[AxilAddrW-1:2]: shadow.ring_hold <= write_data[CoarseW-1:0];
            default: ;
          endcase
        end
      end

      if (drop_forget_write) shadow.drop_forget <= drop_forget_limited;
    end
  end

endmodule
