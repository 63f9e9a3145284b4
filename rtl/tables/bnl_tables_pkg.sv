// Geometry, timing and entry layouts of the hashed tables and the decision pipeline.
package bnl_tables_pkg;
  import bnl_pkg::*;

  // ENGINE GEOMETRY
  localparam int TableBanks = 4;
  localparam int TableWays = 4;
  localparam int TableBankW = 2;
  localparam int TableWayW = 2;
  localparam int ResultDelay = 7;  // read cycle to registered result

  typedef logic [TableBankW-1:0] table_bank_t;
  typedef logic [TableWayW-1:0] table_way_t;

  typedef enum logic [1:0] {
    WB_KEEP   = 2'd0,  // rewrite only to correct or drop uncorrectable ways
    WB_WRITE  = 2'd1,
    WB_REMOVE = 2'd2,
    WB_SCRUB  = 2'd3   // also drop expired ways
  } wb_action_e;

  // PIPELINE OFFSETS FROM THE SLOT ISSUE CYCLE
  // Slots issue on even cycles, so every read offset is even and every write
  // offset odd.
  localparam int NodeRead = 0;
  localparam int NodeWrite = 11;
  localparam int LateRead = 10;  // drop and proxy tables
  localparam int DropWrite = 23;
  localparam int ProxyWrite = 19;
  localparam int AdmitRequest = 18;  // admit.req visible
  localparam int CommitStage = 21;
  localparam int PipeDepth = DropWrite + 1;

  // Older slots that an issuing slot must clear, per table. The engine takes
  // the line of a write one or three cycles after a read in place of what it
  // read, so the two oldest slots whose writes are still pending are passed on.
  localparam int ForwardSlots = 2;
  localparam int NodeWindow = (NodeWrite - NodeRead) / 2 - ForwardSlots;
  localparam int DropWindow = (DropWrite - LateRead) / 2 - ForwardSlots;
  localparam int ProxyWindow = (ProxyWrite - LateRead) / 2 - ForwardSlots;

  // TABLE SIZES
  localparam int NodeSets = NodeEntries / (TableBanks * TableWays);
  localparam int DropSets = DropEntries / (TableBanks * TableWays);
  localparam int ProxySets = ProxyEntries / (TableBanks * TableWays);
  localparam int NodeSetW = $clog2(NodeSets);
  localparam int DropSetW = $clog2(DropSets);
  localparam int ProxySetW = $clog2(ProxySets);

  // RECORDS IN FLIGHT
  localparam int RecordSlots = 16;  // record store and commit queue
  localparam int RecordTagW = $clog2(RecordSlots);

  // Frame fields that travel with a slot.
  typedef struct packed {
    logic [RecordTagW-1:0] tag;
    port_e src;
    logic learn;  // node table operation
    logic part;  // window check and drop table
    logic use_proxy;
    logic use_box;
    logic sup_mark;  // supervision TLV marks the node a DAN
    logic supervision;  // numbered apart from every node
    logic trailer_valid;
    logic wrong_lan;
    logic size_mismatch;
    logic [SeqW-1:0] seq;
    logic [MacW-1:0] node_mac;  // source MAC, or the MAC a supervision frame names
    // HSR modes
    logic lane_b;  // node stage lane: ring port B, or LAN B as port 2 in HSR-PRP-B
    logic hsr;  // decided under an HSR mode
    logic ring_tagged;  // ring frame with a valid tag, probe slot issued before it
    logic own_early;  // source is BOX_MAC or the PathId is this RedBox's
    logic own_net;
    logic unicast_dst;  // unicast to another address than BOX_MAC
    logic ring_untagged;
    logic tag_mismatch;
    logic ptp_event;
    logic own_seq;  // the descriptor keeps the frame's own sequence number
    logic [NetIdW-1:0] net_id;
    logic lan_bit;
  } slot_frame_t;

  // A probe reads the node and proxy tables for a ring frame and writes nothing.
  typedef enum logic [1:0] {
    OP_FRAME = 2'd0,
    OP_TABLE = 2'd1,
    OP_SCRUB = 2'd2,
    OP_PROBE = 2'd3
  } op_kind_e;

  // A ring frame's slot issues this many slots after its probe, so that the
  // probe's proxy result (source proxied, so the frame is the box's own) is
  // known before the frame's node write-back.
  localparam int ProbeGap = 4;

  // SOFTWARE VIEW OF AN ENTRY (table_req_t.entry and table_resp_t.entry)
  // Index: way in bits 1:0, bank in bits 3:2, set from bit 4 up.
  // Node:  47:0 MAC, 63:48 highest sequence number, 71:64 its wrap count,
  //        79:72 wrong-LAN count A, 87:80 wrong-LAN count B, 94:88 size
  //        mismatches, 95 DAN, 111:96 last seen on A, 127:112 last seen on B.
  // Drop:  47:0 MAC, 63:48 sequence number, 71:64 wrap count, 74:72 arrival
  //        mask (bit 72 port 0, 73 port 1, 74 port 2), 95:80 time of the
  //        first copy.
  // Proxy: 47:0 MAC, 63:48 next send sequence number, 79:64 last seen.
  // Times are in the table's own ticks. Other bits read as zero.

  // NODE ENTRY
  localparam int ResyncCount = 4;
  localparam logic [SeqW:0] RestartBound = (SeqW + 1)'(1) << (SeqW - 2);  // a quarter of the space

  // Learn time in drop-table ticks, modulo 2^15. Drop entries stamped before it
  // belong to an earlier entry of the node. Once that is past DROP_FORGET, the
  // time is held a fixed age back (LearnHeldAge) so that it cannot wrap, and a
  // node silent for LearnSilentTicks node ticks is held back at once. The width
  // fills the node way's code word to 256 bits.
  localparam int LearnW = 15;
  localparam logic [LearnW-1:0] LearnHeldAge = LearnW'(1) << (LearnW - 1);
  localparam int LearnSilentTicks = 63;

  typedef struct packed {
    // window, restart and coupling state, not visible to software
    logic [LearnW-1:0] learned;
    logic seq_valid;
    // A kept frame equal to the highest stands for none, freeing two valid bits.
    logic prp_side;  // node reached through port 2 in the coupling modes
    logic spare;  // stored as zero
    logic [NumLans-1:0][SeqW-1:0] kept_seq;  // latest frame behind the highest, per LAN
    logic [NumLans-1:0][1:0] agree;  // one resynchronization run per receiving LAN
    logic [NumLans-1:0][SeqW-1:0] cand_seq;
    logic [SeqW-1:0] base;  // window base
    // software view above the key
    coarse_t seen_b;
    coarse_t seen_a;
    logic dan;
    logic [6:0] size_mismatch;
    logic [7:0] wrong_b;
    logic [7:0] wrong_a;
    logic [WrapW-1:0] wrap;
    logic [SeqW-1:0] highest;
  } node_data_t;

  localparam int NodeDataW = $bits(node_data_t);
  localparam int NodeKeyW = MacW;
  localparam int NodeViewDataW = TableEntryW - MacW;  // fields software sees

  // DROP ENTRY
  typedef struct packed {
    logic [WrapW-1:0] wrap;
    logic [MacW-1:0]  mac;
    logic [SeqW-1:0]  seq;
  } drop_key_t;

  localparam int DropKeyW = $bits(drop_key_t);
  localparam int DropHashW = MacW + SeqW;  // the wrap count is not hashed
  localparam int DropDataW = 3;  // arrival mask, bit p for port p

  // PROXY ENTRY
  localparam int ProxyKeyW = MacW;
  localparam int ProxyDataW = SeqW;  // next send sequence number

endpackage
