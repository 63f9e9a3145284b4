// Supervision frame builder with a pipelined walk of the proxy node table.
module bnl_sup_tx
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,

    // ROUND CONTROL
    input  logic round_start,
    output logic round_busy,
    input  logic ring_up,

    // SETTINGS
    input box_mode_e            box_mode,
    input logic      [MacW-1:0] box_mac,
    input logic      [     7:0] dst_last,
    input coarse_t              proxy_forget,
    input coarse_t              now_age,       // T bit 40 up, 16.777 ms ticks

    // PROXY TABLE READS
    output logic        req_valid,
    output table_req_t  req,
    input  logic        req_ready,
    input  logic        resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // responses come back in request order
    input  table_resp_t resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAME WORDS TO THE HOST CHANNEL
    output logic     out_valid,
    output rx_word_t out_word,
    input  logic     out_ready,
    output logic     frame_sent
);

  // Proxy entry fields within table_resp_t.entry.
  localparam int ProxyMacLsb = 0;
  localparam int ProxyLastSeenLsb = 64;

  localparam int FifoDepth = 4;
  localparam int ClaimW = $clog2(FifoDepth + 1);
  localparam int WalkW = $clog2(ProxyEntries + 1);
  localparam int FrameWords = (MinStoredBytes + DataBytes - 1) / DataBytes;
  localparam int WordIndexW = $clog2(FrameWords);
  localparam logic [7:0] TlvMacLength = 8'd6;
  localparam port_mask_t MaskInterlink = port_mask_t'(1) << PORT_INTERLINK;
  localparam logic [15:0] SupPathVersion = 16'h0001;

  typedef logic [7:0] byte_t;

  // TABLE WALK
  // Reads are issued back to back while the claimed places (reads in flight plus
  // live MACs waiting in the FIFO) stay below the FIFO depth, so a response
  // always finds a place.
  logic                 walking;
  logic    [ WalkW-1:0] walk_index;
  logic    [ClaimW-1:0] claimed;
  logic                 issue;
  logic                 resp_stage_valid;
  logic                 resp_stage_live;  // found and readable
  logic    [  MacW-1:0] resp_stage_mac;
  coarse_t              resp_stage_seen;
  logic                 live;
  logic                 release_claim;
  logic                 fifo_pop;
  logic    [  MacW-1:0] fifo_head;
  logic                 fifo_empty;

  // The walk stops only at the edge that samples the reset, so the read is
  // held off while rst is asserted. A reset of one cycle would otherwise offer
  // a read and withdraw it untaken.
  assign req_valid = walking && (claimed != ClaimW'(FifoDepth)) && !rst;
  assign issue = req_valid && req_ready;

  always_comb begin
    req = '0;
    req.tbl = TABLE_PROXY;
    req.op = TABLE_OP_READ;
    req.index = TableIndexW'(walk_index);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      walking <= 1'b0;
      walk_index <= '0;
    end else if (round_start) begin
      walking <= ring_up;
      walk_index <= '0;
    end else if (issue) begin
      walk_index <= walk_index + WalkW'(1);
      if (walk_index == WalkW'(ProxyEntries - 1)) walking <= 1'b0;
    end
  end

  // the response is registered before its age check
  always_ff @(posedge clk) begin
    if (rst) begin
      resp_stage_valid <= 1'b0;
    end else begin
      resp_stage_valid <= resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_valid) begin
      resp_stage_live <= resp.found && !resp.error;
      resp_stage_mac  <= resp.entry[ProxyMacLsb+:MacW];
      resp_stage_seen <= resp.entry[ProxyLastSeenLsb+:CoarseW];
    end
  end

  always_comb begin
    live = resp_stage_live && ((now_age - resp_stage_seen) <= proxy_forget);
  end

  assign release_claim = resp_stage_valid && !live;

  always_ff @(posedge clk) begin
    if (rst) begin
      claimed <= '0;
    end else begin
      claimed <= claimed + ClaimW'(issue) - ClaimW'(release_claim) - ClaimW'(fifo_pop);
    end
  end

  bnl_sup_fifo #(
      .Width(MacW),
      .Depth(FifoDepth)
  ) u_mac_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (resp_stage_valid && live),
      .push_data(resp_stage_mac),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .empty    (fifo_empty)
  );

  // FRAME SELECTION
  // Order within a round: the box's frame, the box's PRP frame for the interlink
  // (coupling modes), then the live proxy entries. The mode is taken at the start
  // of the round, so a commit in mid-round cannot mix frame kinds within it.
  // A round that starts with both ring links down builds the interlink frame
  // alone, because the ring frames would only be refused at admission.
  box_mode_e                  round_mode;
  logic                       box_pending;
  logic                       interlink_pending;
  logic                       own_frame;
  logic                       frame_active;
  logic                       frame_start;
  logic                       frame_proxied;
  logic                       frame_interlink;
  logic      [           7:0] frame_tlv_type;
  logic      [      MacW-1:0] frame_mac;
  logic      [      SeqW-1:0] sup_seq;
  logic      [      SeqW-1:0] frame_seq;
  logic      [WordIndexW-1:0] word_index;
  logic                       advance;
  logic                       out_loaded;

  assign own_frame = box_pending || interlink_pending;
  assign frame_start = !frame_active && (own_frame || !fifo_empty);
  assign fifo_pop = frame_start && !own_frame;
  assign advance = frame_active && (!out_loaded || out_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      round_mode <= MODE_PRP;
      box_pending <= 1'b0;
      interlink_pending <= 1'b0;
      frame_active <= 1'b0;
      sup_seq <= '0;
      word_index <= '0;
    end else begin
      if (round_start) begin
        round_mode <= box_mode;
        box_pending <= ring_up;
        interlink_pending <= mode_is_coupling(box_mode);
      end else if (frame_start && box_pending) begin
        box_pending <= 1'b0;
      end else if (frame_start) begin
        interlink_pending <= 1'b0;
      end

      if (frame_start) begin
        frame_active <= 1'b1;
        sup_seq <= sup_seq + SeqW'(1);
        word_index <= '0;
      end else if (advance) begin
        word_index <= word_index + WordIndexW'(1);
        if (word_index == WordIndexW'(FrameWords - 1)) frame_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_proxied <= !own_frame;
      frame_interlink <= !box_pending && interlink_pending;
      frame_mac <= own_frame ? box_mac : fifo_head;
      frame_seq <= sup_seq;
      if (mode_is_hsr(round_mode) && (box_pending || !interlink_pending)) begin
        frame_tlv_type <= SupTlvHsr;
      end else begin
        frame_tlv_type <= SupTlvPrpDuplicateDiscard;
      end
    end
  end

  assign round_busy = walking || own_frame || frame_active || (claimed != '0);

  // FRAME BYTES
  byte_t [FrameWords*DataBytes-1:0] frame;

  always_comb begin
    frame = '0;
    for (int i = 0; i < 6; i++) begin
      frame[6+i]  = frame_mac[MacW-1-8*i-:8];
      frame[20+i] = frame_mac[MacW-1-8*i-:8];
      frame[28+i] = frame_proxied ? box_mac[MacW-1-8*i-:8] : 8'h00;
    end
    for (int i = 0; i < 5; i++) begin
      frame[i] = SupervisionDstPrefix[39-8*i-:8];
    end
    frame[5]  = dst_last;
    frame[12] = EtherTypeSupervision[15:8];
    frame[13] = EtherTypeSupervision[7:0];
    frame[14] = SupPathVersion[15:8];
    frame[15] = SupPathVersion[7:0];
    frame[16] = frame_seq[15:8];
    frame[17] = frame_seq[7:0];
    frame[18] = frame_tlv_type;
    frame[19] = TlvMacLength;
    frame[26] = frame_proxied ? SupTlvRedBox : 8'h00;
    frame[27] = frame_proxied ? TlvMacLength : 8'h00;
  end

  // OUTPUT REGISTER
  rx_word_t next_word;

  always_comb begin
    next_word = '0;
    next_word.data = frame[DataBytes*word_index+:DataBytes];
    next_word.first = (word_index == '0);
    next_word.last = (word_index == WordIndexW'(FrameWords - 1));
    next_word.bytes = next_word.last ? BytesW'(MinStoredBytes - (FrameWords - 1) * DataBytes)
        : BytesW'(DataBytes);
    next_word.dest_mask = frame_interlink ? MaskInterlink : MaskLans;
  end

  // The word is shown only outside reset, for the same reason as the read.
  assign out_valid = out_loaded && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_loaded <= 1'b0;
      frame_sent <= 1'b0;
    end else begin
      if (advance) begin
        out_loaded <= 1'b1;
      end else if (out_ready) begin
        out_loaded <= 1'b0;
      end
      frame_sent <= out_valid && out_ready && out_word.last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) out_word <= next_word;
  end

endmodule
