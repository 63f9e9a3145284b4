// Shared widths, types and register map of the PRP redundancy box.
`ifndef BNL_DROP_ENTRIES
`define BNL_DROP_ENTRIES 8192
`endif
`ifndef BNL_NODE_ENTRIES
`define BNL_NODE_ENTRIES 1024
`endif
`ifndef BNL_PROXY_ENTRIES
`define BNL_PROXY_ENTRIES 512
`endif
`ifndef BNL_BUF_KIB
`define BNL_BUF_KIB 256
`endif
`ifndef BNL_NUM_CLASSES
`define BNL_NUM_CLASSES 8
`endif

// Constants are shared by every unit, so a single build leaves some unused.
/* verilator lint_off UNUSEDPARAM */
package bnl_pkg;

  // BUILD SIZES
  localparam int DropEntries = `BNL_DROP_ENTRIES;
  localparam int NodeEntries = `BNL_NODE_ENTRIES;
  localparam int ProxyEntries = `BNL_PROXY_ENTRIES;
  localparam int BufKib = `BNL_BUF_KIB;
  localparam int NumClasses = `BNL_NUM_CLASSES;

  // PORTS
  localparam int NumXgmii = 3;
  localparam int NumPorts = 4;
  localparam int PortW = 2;
  localparam int NumLans = 2;

  typedef enum logic [PortW-1:0] {
    PORT_LAN_A = 2'd0,
    PORT_LAN_B = 2'd1,
    PORT_INTERLINK = 2'd2,
    PORT_HOST = 2'd3
  } port_e;

  typedef logic [NumPorts-1:0] port_mask_t;
  localparam port_mask_t MaskLans = 4'b0011;

  // DATA PATH WORDS
  localparam int DataW = 64;
  localparam int DataBytes = DataW / 8;
  localparam int BytesW = 4;  // valid bytes in a word, 1 to 8
  localparam int XgmiiCtlW = 8;

  // FRAME SIZES (bytes, stored frames carry no FCS)
  localparam int LenW = 11;
  localparam int FcsBytes = 4;
  localparam int MinFrameBytes = 64;
  localparam int MinStoredBytes = MinFrameBytes - FcsBytes;
  localparam int MaxVlanFrameBytes = 1522;
  localparam int TrailerBytes = 6;
  localparam int MaxStoredBytes = MaxVlanFrameBytes - FcsBytes + TrailerBytes;
  localparam int MaxLanFrameBytes = MaxVlanFrameBytes + TrailerBytes;
  localparam int EthHeaderBytes = 14;
  localparam int VlanTagBytes = 4;
  localparam logic [15:0] PrpSuffix = 16'h88FB;
  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [15:0] EtherTypeQinq = 16'h88A8;
  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [15:0] EtherTypeSupervision = 16'h88FB;
  localparam logic [39:0] SupervisionDstPrefix = 40'h01_15_4E_00_01;
  localparam logic [3:0] LanIdA = 4'hA;
  localparam logic [3:0] LanIdB = 4'hB;
  localparam int LsduW = 12;
  localparam int SeqW = 16;
  localparam int WrapW = 8;
  localparam int ExtSeqW = SeqW + WrapW;
  localparam int MacW = 48;

  // HSR TAG AND BOX MODES
  localparam logic [15:0] EtherTypeHsr = 16'h892F;
  localparam int HsrTagBytes = 6;
  localparam int NetIdW = 3;
  localparam int PathIdW = NetIdW + 1;  // {net identifier, LAN bit}
  localparam logic [7:0] SupTlvPrpDuplicateDiscard = 8'd20;
  localparam logic [7:0] SupTlvPrpDuplicateAccept = 8'd21;
  localparam logic [7:0] SupTlvHsr = 8'd23;
  localparam logic [7:0] SupTlvRedBox = 8'd30;

  typedef enum logic [1:0] {
    MODE_PRP = 2'd0,
    MODE_HSR_SAN = 2'd1,
    MODE_HSR_PRP_A = 2'd2,
    MODE_HSR_PRP_B = 2'd3
  } box_mode_e;

  function automatic logic mode_is_hsr(input box_mode_e mode);
    return mode != MODE_PRP;
  endfunction

  function automatic logic mode_is_coupling(input box_mode_e mode);
    return mode == MODE_HSR_PRP_A || mode == MODE_HSR_PRP_B;
  endfunction

  // SECDED GEOMETRY
  // Hamming check bits plus one overall parity bit for a data width.
  function automatic int secded_check_w(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  function automatic int secded_code_w(input int data_w);
    return data_w + secded_check_w(data_w);
  endfunction

  // Data bit j sits at the j-th Hamming position that is not a power of two.
  function automatic int secded_data_position(input int index);
    int position;
    int seen;
    position = 0;
    seen = -1;
    while (seen < index) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  // BUFFER GEOMETRY
  localparam int CellBytes = 256;
  localparam int LineBytes = 32;
  localparam int WordsPerLine = LineBytes / DataBytes;
  localparam int LinesPerCell = CellBytes / LineBytes;
  localparam int NumCells = BufKib * 1024 / CellBytes;
  localparam int CellW = $clog2(NumCells);
  localparam int CellCountW = CellW + 1;
  localparam int LineInCellW = $clog2(LinesPerCell);
  localparam int LineAddrW = CellW + LineInCellW;
  localparam int MaxCellsPerFrame = (MaxStoredBytes + CellBytes - 1) / CellBytes;
  localparam int CellsInFrameW = $clog2(MaxCellsPerFrame + 1);
  localparam int EccWordW = 72;
  localparam int LineW = WordsPerLine * EccWordW;
  localparam int CalendarSlots = 2 * NumPorts;

  typedef logic [CellW-1:0] cell_t;
  typedef logic [CellCountW-1:0] cell_count_t;
  typedef logic [LineAddrW-1:0] line_addr_t;

  // CLASSES
  localparam int ClassW = 3;
  typedef logic [ClassW-1:0] class_t;

  // TIME
  // T is nanoseconds with 16 fraction bits. Stored and carried times keep
  // 32 integer bits, enough for any residence in the buffer.
  localparam int TimeFracW = 16;
  localparam int TimeW = 64;
  localparam int TsW = 48;
  localparam int PortCycleW = 16;
  localparam int AddendW = 32;  // ns per core cycle, 24 fraction bits
  localparam int AddendFracW = 24;
  localparam logic [TsW-1:0] PortPeriodTs = 48'h6_6666;  // 6.4 ns
  localparam logic [TsW-1:0] LaneFourTs = 48'h3_3333;  // 3.2 ns
  localparam int CoarseW = 16;  // table ages, T bit 32 up (65.536 us ticks)
  localparam int CoarseShift = 32;
  localparam int NodeAgeShift = 40;  // node last-seen, 16.8 ms ticks

  typedef logic [TsW-1:0] ts_t;
  typedef logic [CoarseW-1:0] coarse_t;

  // MAC TO CORE
  typedef struct packed {
    logic [DataW-1:0] data;  // lane 0 in bits 7:0, first on the wire
    logic [BytesW-1:0] bytes;
    logic first;
    logic last;
    logic error;  // on the last word: drop the frame
    logic [PortCycleW-1:0] sof_cycle;  // on the first word
    logic sof_lane4;  // on the first word
    port_mask_t dest_mask;  // on the first word, host channel only
  } rx_word_t;

  // CORE TO MAC AND HOST
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [BytesW-1:0] bytes;
    logic first;
    logic last;
    logic error;  // on the last word: stomp the FCS or flag tuser
    logic counted;  // on a closing word: the frame was counted as given up before it
    logic ptp_update;  // on the first word
    logic [LenW-1:0] corr_offset;  // byte offset of correctionField
    logic [PortCycleW-1:0] ref_cycle;  // C_ref matched to the editor's T_ref
    port_e src;  // host port only
    logic trailer_valid;  // host port only
  } tx_word_t;

  // MAC STATISTICS RECORDS
  typedef enum logic [3:0] {
    FRAME_GOOD = 4'd0,
    FRAME_FCS = 4'd1,
    FRAME_RUNT = 4'd2,
    FRAME_OVERSIZE = 4'd3,
    FRAME_CODE = 4'd4,
    FRAME_TRUNCATED = 4'd5,
    FRAME_OVERFLOW = 4'd6,
    FRAME_DISABLED = 4'd7,
    FRAME_STOMPED = 4'd8,
    FRAME_PREAMBLE = 4'd9
  } frame_status_e;

  typedef enum logic [1:0] {
    CAST_UNICAST   = 2'd0,
    CAST_MULTICAST = 2'd1,
    CAST_BROADCAST = 2'd2
  } cast_e;

  typedef struct packed {
    logic tx;
    frame_status_e status;
    cast_e cast;
    logic [LenW-1:0] length;  // bytes on the wire including FCS
  } mac_stat_t;

  // PORT CONFIGURATION CARRIED INTO A PORT DOMAIN
  typedef struct packed {
    logic enable;
    logic [LenW-1:0] max_len;  // including FCS
  } port_cfg_t;

  // PARSE RESULT
  typedef struct packed {
    logic [MacW-1:0] dst_mac;
    logic [MacW-1:0] src_mac;
    logic [1:0] vlan_tags;
    logic [2:0] pcp;  // outer tag
    logic [15:0] ethertype;
    logic ptp_event;
    logic [LenW-1:0] corr_offset;
    logic supervision;
    logic [7:0] sup_tlv_type;
    logic [MacW-1:0] sup_mac;
    logic [SeqW-1:0] sup_seq;
    logic trailer_valid;
    logic size_mismatch;
    logic [SeqW-1:0] seq;  // from the HSR tag when hsr_tagged, else the trailer
    logic [3:0] lan_id;
    logic wrong_lan;
    logic hsr_tagged;  // HSR tag behind the VLAN tags with a matching LSDU size
    logic hsr_size_mismatch;  // HSR tag whose LSDU size does not match
    logic [PathIdW-1:0] path_id;
  } parse_t;

  // FRAME RECORD, LINE WRITER TO DECISION PIPELINE
  typedef struct packed {
    cell_t handle;
    cell_t [MaxCellsPerFrame-1:0] cells;
    logic [CellsInFrameW-1:0] num_cells;
    logic [LenW-1:0] length;  // stored bytes
    port_e src;
    parse_t parse;
    ts_t ingress_time;
    port_mask_t host_dest_mask;
  } frame_rec_t;

  // DESCRIPTOR
  typedef struct packed {
    cell_t [MaxCellsPerFrame-1:0] cells;
    logic [CellsInFrameW-1:0] num_cells;
    logic [LenW-1:0] length;
    port_e src;
    class_t tclass;
    logic [SeqW-1:0] seq;
    ts_t ingress_time;
    logic [1:0] vlan_tags;
    logic trailer_valid;
    logic ptp_event;
    logic [LenW-1:0] corr_offset;  // in the frame as stored
    logic supervision;
    logic hsr_tagged;  // the stored frame carries an HSR tag
    logic [NetIdW-1:0] net_id;  // PathId of an inserted tag, see the editor
    logic lan_bit;
  } desc_t;

  localparam int DescW = $bits(desc_t);

  // ADMISSION REQUEST AND ANSWER
  typedef struct packed {
    port_e src;
    logic [MacW-1:0] dst_mac;
    logic [2:0] pcp;
    logic vlan_tagged;
    logic ptp_event;
    logic supervision;
    logic discard;  // the drop table discards this copy
    port_mask_t host_dest_mask;
    logic [CellsInFrameW-1:0] num_cells;
    // HSR modes
    logic hsr_tagged;
    logic own_frame;  // sent by the box, a proxied SAN, or this RedBox's PRP LAN
    logic ring_repeat;  // drop-table hit whose mask holds the receiving port
    logic dst_proxied;  // unicast to a proxied SAN
    logic dst_ring_node;  // unicast to a node in the node table, not a PRP-side one
    logic own_net;  // coupling: the tag's net identifier is PRP_NET_ID
  } admit_req_t;

  typedef struct packed {
    port_mask_t dest;  // wanted by the forwarding rules
    port_mask_t accept;  // wanted and admitted
    class_t tclass;
  } admit_resp_t;

  localparam int AdmitLatency = 2;

  // COMMIT, DECISION PIPELINE TO BUFFER MANAGER
  typedef struct packed {
    cell_t handle;
    desc_t desc;
    port_mask_t owed;
  } commit_t;

  // ENQUEUE, BUFFER MANAGER TO QUEUES
  typedef struct packed {
    cell_t handle;
    port_mask_t dest;
    class_t tclass;
    logic [CellsInFrameW-1:0] num_cells;
  } enqueue_t;

  // TABLE ACCESS
  typedef enum logic [1:0] {
    TABLE_DROP  = 2'd0,
    TABLE_NODE  = 2'd1,
    TABLE_PROXY = 2'd2
  } table_e;

  typedef enum logic [1:0] {
    TABLE_OP_READ = 2'd0,
    TABLE_OP_WRITE = 2'd1,
    TABLE_OP_INVALIDATE = 2'd2,
    TABLE_OP_SEARCH = 2'd3
  } table_op_e;

  localparam int TableEntryW = 128;  // widest entry payload, key included
  localparam int TableIndexW = 16;  // bank, set and way

  typedef struct packed {
    table_e tbl;
    table_op_e op;
    logic [TableIndexW-1:0] index;  // {set, bank, way}
    logic [TableEntryW-1:0] entry;  // write data, or the key for a search
  } table_req_t;

  typedef struct packed {
    logic found;  // search hit, or a valid entry on read
    logic error;  // uncorrectable entry met
    logic [TableIndexW-1:0] index;
    logic [TableEntryW-1:0] entry;
  } table_resp_t;

  // ECC ERROR INJECTION TARGETS
  typedef enum logic [3:0] {
    MEM_BUFFER = 4'd0,
    MEM_DESCRIPTOR = 4'd1,
    MEM_NEXT_LAN_A = 4'd2,
    MEM_NEXT_LAN_B = 4'd3,
    MEM_NEXT_INTERLINK = 4'd4,
    MEM_NEXT_HOST = 4'd5,
    MEM_DROP_TABLE = 4'd6,
    MEM_NODE_TABLE = 4'd7,
    MEM_PROXY_TABLE = 4'd8
  } mem_e;

  localparam int NumMems = 9;
  localparam int InjectBitW = 9;  // bit position within the protected word

  // MIB COUNTERS, PER PORT (port p at p * MibPerPort + index)
  typedef enum logic [4:0] {
    MIB_RX_FRAMES = 5'd0,
    MIB_RX_OCTETS = 5'd1,
    MIB_RX_UNICAST = 5'd2,
    MIB_RX_MULTICAST = 5'd3,
    MIB_RX_BROADCAST = 5'd4,
    MIB_RX_FCS_ERRORS = 5'd5,
    MIB_RX_RUNTS = 5'd6,
    MIB_RX_OVERSIZE = 5'd7,
    MIB_RX_CODE_ERRORS = 5'd8,
    MIB_RX_TRUNCATED = 5'd9,
    MIB_RX_OVERFLOW = 5'd10,
    MIB_RX_DISABLED = 5'd11,
    MIB_TX_FRAMES = 5'd12,
    MIB_TX_OCTETS = 5'd13,
    MIB_TX_STOMPED = 5'd14,
    MIB_NO_BUFFER = 5'd15,
    MIB_FLUSHED = 5'd16,
    MIB_ADMIT_DROP_CLASS0 = 5'd17  // eight classes, 17 to 24
  } mib_port_e;

  localparam int MibPerPort = 32;

  // MIB COUNTERS, BOX-WIDE (at NumPorts * MibPerPort + index)
  typedef enum logic [5:0] {
    MIB_DUP_DISCARD_A = 6'd0,
    MIB_DUP_DISCARD_B = 6'd1,
    MIB_SAME_LAN_REPEAT = 6'd2,
    MIB_OUT_OF_WINDOW = 6'd3,
    MIB_DROP_EVICTIONS = 6'd4,
    MIB_WRONG_LAN_A = 6'd5,
    MIB_WRONG_LAN_B = 6'd6,
    MIB_SIZE_MISMATCH = 6'd7,
    MIB_NO_TRAILER = 6'd8,
    MIB_BUF_CORRECTED = 6'd9,
    MIB_BUF_UNCORRECTABLE = 6'd10,
    MIB_DESC_CORRECTED = 6'd11,
    MIB_DESC_UNCORRECTABLE = 6'd12,
    MIB_NEXT_CORRECTED = 6'd13,
    MIB_NEXT_UNCORRECTABLE = 6'd14,
    MIB_DROP_CORRECTED = 6'd15,
    MIB_DROP_UNCORRECTABLE = 6'd16,
    MIB_NODE_CORRECTED = 6'd17,
    MIB_NODE_UNCORRECTABLE = 6'd18,
    MIB_PROXY_CORRECTED = 6'd19,
    MIB_PROXY_UNCORRECTABLE = 6'd20,
    MIB_NODE_EVICTIONS = 6'd21,
    MIB_PROXY_EVICTIONS = 6'd22,
    MIB_AUDIT_RECLAIMED = 6'd23,
    MIB_SUP_TX = 6'd24,
    MIB_SUP_RX = 6'd25,
    MIB_PTP_EVENTS = 6'd26,
    MIB_HOST_IN_DROPPED = 6'd27,
    MIB_HOST_OUT_ABORTED = 6'd28,
    MIB_LAN_A_SILENT = 6'd29,
    MIB_LAN_B_SILENT = 6'd30,
    MIB_OWN_REMOVED_A = 6'd31,
    MIB_OWN_REMOVED_B = 6'd32,
    MIB_RING_REPEAT_A = 6'd33,
    MIB_RING_REPEAT_B = 6'd34,
    MIB_THROUGH_UNICAST = 6'd35,
    MIB_RING_UNTAGGED_A = 6'd36,
    MIB_RING_UNTAGGED_B = 6'd37,
    MIB_TAG_SIZE_MISMATCH = 6'd38
  } mib_box_e;

  localparam int MibBoxCount = 40;
  localparam int MibCount = NumPorts * MibPerPort + MibBoxCount;
  localparam int MibIndexW = $clog2(MibCount);

  // INTERRUPT CAUSES
  typedef enum logic [3:0] {
    IRQ_BUF_UNCORRECTABLE = 4'd0,
    IRQ_DESC_UNCORRECTABLE = 4'd1,
    IRQ_NEXT_UNCORRECTABLE = 4'd2,
    IRQ_TABLE_UNCORRECTABLE = 4'd3,
    IRQ_LAN_A_SILENT = 4'd4,
    IRQ_LAN_B_SILENT = 4'd5,
    IRQ_LAN_A_RESTORED = 4'd6,
    IRQ_LAN_B_RESTORED = 4'd7,
    IRQ_LINK_CHANGE = 4'd8,
    IRQ_AUDIT_RECLAIMED = 4'd9,
    IRQ_DROP_EVICTION = 4'd10,
    IRQ_TABLE_ACCESS_DONE = 4'd11,
    IRQ_CORRECTED = 4'd12,
    IRQ_COMMIT_REFUSED = 4'd13
  } irq_e;

  localparam int NumIrqs = 14;

  // COMMITTED CONFIGURATION
  typedef struct packed {
    box_mode_e box_mode;  // survives a core reset alone
    logic [NetIdW-1:0] prp_net_id;  // survives a core reset alone
    coarse_t ring_hold;  // 65.536 us ticks
    logic [MacW-1:0] box_mac;
    port_mask_t port_enable;
    logic [NumXgmii-1:0][LenW-1:0] max_len;  // including FCS
    logic [7:0][ClassW-1:0] pcp_class;
    logic [NumPorts-1:0][ClassW-1:0] default_class;
    class_t ptp_class;
    logic [NumPorts-1:0][7:0][CellCountW-1:0] admit_threshold;
    logic [NumPorts-1:0][ClassW-1:0] strict_boundary;  // classes at or above are strict
    logic [NumPorts-1:0][7:0][7:0] wrr_weight;
    logic host_broadcast;  // group addresses delivered to the host
    logic host_multicast;
    logic host_supervision;  // host copy of received supervision frames
    logic host_promiscuous;
    logic [SeqW-1:0] seq_window;
    coarse_t drop_forget;  // 65.536 us ticks
    coarse_t node_forget;  // 16.8 ms ticks
    coarse_t proxy_forget;  // 16.8 ms ticks
    coarse_t life_check;  // 65.536 us ticks
    coarse_t sup_interval;  // 65.536 us ticks
    logic [7:0] sup_dst_last;  // last byte of 01-15-4E-00-01-xx
    logic sup_enable;
    logic [31:0] audit_interval;  // core cycles between sweeps, 0 stops it
    logic scrub_enable;
    logic [NumXgmii-1:0][15:0] rx_latency_ns;
    logic [NumXgmii-1:0][15:0] tx_latency_ns;
    logic [AddendW-1:0] time_addend;
  } cfg_t;

  // A written DROP_FORGET above this is held as this. A longer forget time
  // lets a node's drop entries outlive its held learn time, which can then
  // wrap onto them.
  localparam coarse_t DropForgetMax = 16'd15872;

  // HOST STREAM SIDEBANDS
  localparam int HostInUserW = NumPorts;  // destination mask on the first beat
  localparam int HostOutUserW = 4;  // {trailer_valid, error, source port}

  // REGISTER MAP (byte addresses, 32-bit registers)
  localparam int AxilAddrW = 16;
  localparam int AxilDataW = 32;

  localparam logic [AxilAddrW-1:0] RegId = 16'h0000;
  localparam logic [AxilAddrW-1:0] RegVersion = 16'h0004;
  localparam logic [AxilAddrW-1:0] RegCommit = 16'h0008;
  localparam logic [AxilAddrW-1:0] RegStatus = 16'h000C;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 16'h0010;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 16'h0014;
  localparam logic [AxilAddrW-1:0] RegIrqRaw = 16'h0018;
  localparam logic [AxilAddrW-1:0] RegBoxMacLow = 16'h0020;
  localparam logic [AxilAddrW-1:0] RegBoxMacHigh = 16'h0024;
  localparam logic [AxilAddrW-1:0] RegPortEnable = 16'h0028;
  localparam logic [AxilAddrW-1:0] RegMaxLenBase = 16'h0030;  // one per port, 0 to 2
  localparam logic [AxilAddrW-1:0] RegPcpClass = 16'h0040;
  localparam logic [AxilAddrW-1:0] RegDefaultClass = 16'h0044;
  localparam logic [AxilAddrW-1:0] RegPtpClass = 16'h0048;
  localparam logic [AxilAddrW-1:0] RegStrictBoundary = 16'h004C;
  localparam logic [AxilAddrW-1:0] RegHostFilter = 16'h0050;
  localparam logic [AxilAddrW-1:0] RegSeqWindow = 16'h0054;
  localparam logic [AxilAddrW-1:0] RegDropForget = 16'h0058;
  localparam logic [AxilAddrW-1:0] RegNodeForget = 16'h005C;
  localparam logic [AxilAddrW-1:0] RegProxyForget = 16'h0060;
  localparam logic [AxilAddrW-1:0] RegLifeCheck = 16'h0064;
  localparam logic [AxilAddrW-1:0] RegSupInterval = 16'h0068;
  localparam logic [AxilAddrW-1:0] RegSupControl = 16'h006C;
  localparam logic [AxilAddrW-1:0] RegAuditInterval = 16'h0070;
  localparam logic [AxilAddrW-1:0] RegScrubControl = 16'h0074;
  localparam logic [AxilAddrW-1:0] RegTimeAddend = 16'h0078;
  localparam logic [AxilAddrW-1:0] RegRxLatencyBase = 16'h0080;  // one per port, 0 to 2
  localparam logic [AxilAddrW-1:0] RegTxLatencyBase = 16'h0090;  // one per port, 0 to 2
  localparam logic [AxilAddrW-1:0] RegTimeOffsetLow = 16'h00A0;
  localparam logic [AxilAddrW-1:0] RegTimeOffsetHigh = 16'h00A4;
  localparam logic [AxilAddrW-1:0] RegTimeSnapshot = 16'h00A8;
  localparam logic [AxilAddrW-1:0] RegTimeSnapLow = 16'h00AC;
  localparam logic [AxilAddrW-1:0] RegTimeSnapHigh = 16'h00B0;
  localparam logic [AxilAddrW-1:0] RegFreeCells = 16'h00C0;
  localparam logic [AxilAddrW-1:0] RegLanStatus = 16'h00C4;
  localparam logic [AxilAddrW-1:0] RegBufErrorAddr = 16'h00C8;
  localparam logic [AxilAddrW-1:0] RegInjectControl = 16'h00D0;
  localparam logic [AxilAddrW-1:0] RegBoxMode = 16'h00E0;
  localparam logic [AxilAddrW-1:0] RegRingHold = 16'h00E4;
  localparam logic [AxilAddrW-1:0] RegTableControl = 16'h0100;
  localparam logic [AxilAddrW-1:0] RegTableIndex = 16'h0104;
  localparam logic [AxilAddrW-1:0] RegTableDataBase = 16'h0110;  // four words
  localparam logic [AxilAddrW-1:0] RegThresholdBase = 16'h0200;  // port * 32 + class * 4
  localparam logic [AxilAddrW-1:0] RegWeightBase = 16'h0300;  // port * 8, four classes a word
  localparam logic [AxilAddrW-1:0] RegMibBase = 16'h1000;  // counter * 8, low then high

  localparam logic [31:0] BlockId = 32'h424E_4C50;  // "BNLP"
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

endpackage
/* verilator lint_on UNUSEDPARAM */
