// XGMII port: the MAC and every crossing between its clock and the core clock.
module bnl_port
  import bnl_pkg::*;
#(
    parameter int PortIndex = 0
) (
    input logic clk_core,
    input logic rst_core,
    input logic port_clk,
    input logic port_rst,

    // XGMII
    input  logic [    DataW-1:0] xgmii_rxd,
    input  logic [XgmiiCtlW-1:0] xgmii_rxc,
    output logic [    DataW-1:0] xgmii_txd,
    output logic [XgmiiCtlW-1:0] xgmii_txc,

    // CORE SIDE
    bnl_rx_if.src        rx,
    bnl_tx_if.dst        tx,
    bnl_stat_if.src      stat,
    bnl_port_ctl_if.port ctl
);

  // FIFO DEPTHS
  // A pointer takes two destination cycles to cross and the reply two more source cycles,
  // so a crossing at full rate needs about four port cycles of words in flight. Ingress
  // adds the core's worst service gap, eight core cycles of the host share and calendar
  // wait, under two port cycles, and one reserved entry for the overflow marker: 16.
  // Egress must hold the four words that start a frame plus the four-port-cycle round
  // trip at the core's refill rate of 2.3 words a port cycle, about 14: 16. Statistics
  // records come at most two in ten port cycles and leave every core cycle: 8.
  localparam int RxDepth = 16;
  localparam int TxDepth = 16;
  localparam int StatDepth = 8;
  localparam int RxSpaceW = $clog2(RxDepth) + 1;
  localparam int TxSpaceW = $clog2(TxDepth) + 1;
  localparam int StatSpaceW = $clog2(StatDepth) + 1;

  // RESET HOLDS
  // A side out of reset trusts an acknowledge it has not seen rise only after four far
  // cycles and three of its own: 4 x 1.74 + 3 x 6.4 ns is 5 port cycles, and
  // 4 x 6.4 + 3 x 1.74 ns is 18 core cycles.
  localparam int PortHold = 5;
  localparam int CoreHold = 18;
  // Port 2 is a PRP LAN in the coupling modes, so every MAC can take the LAN
  // maximum. The interlink's own limit is applied where the mode is known.
  localparam logic [LenW-1:0] DefaultMaxLen = LenW'(MaxLanFrameBytes);
  localparam logic [LenW-1:0] ResetMaxLen =
      PortIndex == int'(PORT_INTERLINK) ? LenW'(MaxVlanFrameBytes) : LenW'(MaxLanFrameBytes);
  localparam port_cfg_t ResetCfg = '{enable: 1'b0, max_len: ResetMaxLen};

  // PORT CYCLE COUNTER
  logic [PortCycleW-1:0] cycle;

  always_ff @(posedge port_clk) begin
    if (port_rst) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  bnl_cdc_count #(
      .Width(PortCycleW)
  ) u_cycle_crossing (
      .src_clk  (port_clk),
      .src_rst  (port_rst),
      .src_count(cycle),
      .dst_clk  (clk_core),
      .dst_rst  (rst_core),
      .dst_count(ctl.cycle)
  );

  // CONFIGURATION
  // The word goes again whenever the crossings are not ready, which covers a reset of
  // either side, because the port side keeps its defaults until a word arrives.
  port_cfg_t port_cfg;

  bnl_cdc_handshake #(
      .Width($bits(port_cfg_t)),
      .ResetValue(ResetCfg)
  ) u_cfg_crossing (
      .src_clk   (clk_core),
      .src_rst   (rst_core),
      .src_data  (ctl.cfg),
      .src_resend(!ctl.port_ready),
      .dst_clk   (port_clk),
      .dst_rst   (port_rst),
      .dst_data  (port_cfg)
  );

  // INGRESS FIFO
  logic                    rx_push;
  rx_word_t                rx_push_word;
  /* verilator lint_off UNUSEDSIGNAL */  // receive writes are sized by the free count
  logic                    rx_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [RxSpaceW-1:0] rx_space;
  logic                    rx_port_active;
  logic                    rx_core_active;

  logic                    rx_fifo_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the core side needs no fill level
  logic     [RxSpaceW-1:0] rx_core_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx.valid = rx_fifo_valid && ctl.port_ready;

  bnl_cdc_fifo #(
      .Width       ($bits(rx_word_t)),
      .Depth       (RxDepth),
      .WrHoldCycles(PortHold),
      .RdHoldCycles(CoreHold)
  ) u_rx_fifo (
      .wr_clk   (port_clk),
      .wr_rst   (port_rst),
      .wr_valid (rx_push),
      .wr_data  (rx_push_word),
      .wr_ready (rx_push_ready),
      .wr_space (rx_space),
      .wr_active(rx_port_active),
      .rd_clk   (clk_core),
      .rd_rst   (rst_core),
      .rd_valid (rx_fifo_valid),
      .rd_data  (rx.word),
      .rd_ready (rx.ready && ctl.port_ready),
      .rd_count (rx_core_count),
      .rd_active(rx_core_active)
  );

  // EGRESS FIFO
  logic                    tx_pop_valid;
  tx_word_t                tx_pop_word;
  logic                    tx_pop_ready;
  logic                    tx_port_active;
  logic                    tx_core_active;
  /* verilator lint_off UNUSEDSIGNAL */  // the core side needs no fill level
  logic     [TxSpaceW-1:0] tx_space;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                    tx_fifo_ready;
  logic     [TxSpaceW-1:0] tx_pop_count;

  assign tx.ready = tx_fifo_ready && ctl.port_ready;

  bnl_cdc_fifo #(
      .Width       ($bits(tx_word_t)),
      .Depth       (TxDepth),
      .WrHoldCycles(CoreHold),
      .RdHoldCycles(PortHold)
  ) u_tx_fifo (
      .wr_clk   (clk_core),
      .wr_rst   (rst_core),
      .wr_valid (tx.valid && ctl.port_ready),
      .wr_data  (tx.word),
      .wr_ready (tx_fifo_ready),
      .wr_space (tx_space),
      .wr_active(tx_core_active),
      .rd_clk   (port_clk),
      .rd_rst   (port_rst),
      .rd_valid (tx_pop_valid),
      .rd_data  (tx_pop_word),
      .rd_ready (tx_pop_ready),
      .rd_count (tx_pop_count),
      .rd_active(tx_port_active)
  );

  // STATISTICS FIFO
  logic                       stat_push;
  mac_stat_t                  stat_push_record;
  logic                       stat_push_ready;
  logic                       stat_core_active;
  logic                       stat_pop_valid;
  mac_stat_t                  stat_pop_record;
  /* verilator lint_off UNUSEDSIGNAL */  // records are dropped, never split, when full
  logic      [StatSpaceW-1:0] stat_space;
  logic      [StatSpaceW-1:0] stat_core_count;
  logic                       stat_port_active;
  /* verilator lint_on UNUSEDSIGNAL */

  bnl_cdc_fifo #(
      .Width       ($bits(mac_stat_t)),
      .Depth       (StatDepth),
      .WrHoldCycles(PortHold),
      .RdHoldCycles(CoreHold)
  ) u_stat_fifo (
      .wr_clk   (port_clk),
      .wr_rst   (port_rst),
      .wr_valid (stat_push),
      .wr_data  (stat_push_record),
      .wr_ready (stat_push_ready),
      .wr_space (stat_space),
      .wr_active(stat_port_active),
      .rd_clk   (clk_core),
      .rd_rst   (rst_core),
      .rd_valid (stat_pop_valid),
      .rd_data  (stat_pop_record),
      .rd_ready (1'b1),
      .rd_count (stat_core_count),
      .rd_active(stat_core_active)
  );

  // FRAMES LOST TO A PORT RESET
  // The MAC makes one transmit record for each frame that ends in a word of the core's
  // own, and a port reset loses the frames that have not had theirs. Once the statistics
  // FIFO falls inactive on this side, every record written a port cycle or more before
  // the reset has crossed, so the frames still owed then are taken as lost. Each is
  // reported as a discarded frame in a cycle without a record from the FIFO.
  localparam int OwedW = TxSpaceW + 1;
  localparam mac_stat_t LostRecord = '{
      tx: 1'b1,
      status: FRAME_DISABLED,
      cast: CAST_UNICAST,
      length: '0
  };

  logic             handed;
  logic             recorded;
  logic [OwedW-1:0] owed;
  logic [OwedW-1:0] lost;
  logic             lost_sent;

  assign handed = tx.valid && tx.ready && tx.word.last && !tx.word.counted;
  assign recorded = stat_pop_valid && stat_pop_record.tx && (stat_pop_record.status == FRAME_GOOD
      || stat_pop_record.status == FRAME_STOMPED || stat_pop_record.status == FRAME_DISABLED);
  assign lost_sent = lost != '0 && !stat_pop_valid;

  always_ff @(posedge clk_core) begin
    if (rst_core) begin
      owed <= '0;
      lost <= '0;
    end else begin
      owed <= stat_core_active ? owed + OwedW'(handed) - OwedW'(recorded) : '0;
      lost <= lost + (stat_core_active ? '0 : owed) - OwedW'(lost_sent);
    end
  end

  assign stat.valid = stat_pop_valid || lost != '0;
  assign stat.stat  = stat_pop_valid ? stat_pop_record : LostRecord;

  // MAC
  logic port_link_up;

  bnl_mac #(
      .SpaceW       (RxSpaceW),
      .TxCountW     (TxSpaceW),
      .DefaultMaxLen(DefaultMaxLen)
  ) u_mac (
      .clk       (port_clk),
      .rst       (port_rst),
      .cycle     (cycle),
      .cfg       (port_cfg),
      .link_up   (port_link_up),
      .xgmii_rxd (xgmii_rxd),
      .xgmii_rxc (xgmii_rxc),
      .xgmii_txd (xgmii_txd),
      .xgmii_txc (xgmii_txc),
      .rx_valid  (rx_push),
      .rx_word   (rx_push_word),
      .rx_space  (rx_space),
      .rx_active (rx_port_active),
      .tx_valid  (tx_pop_valid),
      .tx_word   (tx_pop_word),
      .tx_ready  (tx_pop_ready),
      .tx_count  (tx_pop_count),
      .tx_active (tx_port_active),
      .stat_valid(stat_push),
      .stat      (stat_push_record),
      .stat_ready(stat_push_ready)
  );

  // LINK STATUS
  // The MAC forms link up from both bits of its fault state, and a step from local to
  // remote fault can glitch it. It is registered here so the synchronizer samples a flop.
  logic link_up_launch;

  always_ff @(posedge port_clk) begin
    if (port_rst) begin
      link_up_launch <= 1'b0;
    end else begin
      link_up_launch <= port_link_up;
    end
  end

  // CORE-SIDE STATUS
  // The three crossings finish their reset handshakes in different cycles. The core sees
  // the port through one ready flag, so both data interfaces are gated by it.
  bnl_sync2 #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_link_sync (
      .clk(clk_core),
      .rst(rst_core),
      .d  (link_up_launch),
      .q  (ctl.link_up)
  );

  assign ctl.port_ready = rx_core_active && tx_core_active && stat_core_active;

endmodule
