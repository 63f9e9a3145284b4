// Host AXI4-Stream output adapter fed by the editor's host context.
module bnl_mgmt_host_out
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_bus,

    // CORE SIDE
    bnl_tx_if.dst host_tx,

    // HOST STREAM
    output logic [       DataW-1:0] m_axis_tdata,
    output logic [   DataBytes-1:0] m_axis_tkeep,
    output logic                    m_axis_tlast,
    output logic [HostOutUserW-1:0] m_axis_tuser,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,

    // COUNTS
    output logic            count_frame,       // good frame passed to the host
    output logic [LenW-1:0] count_octets,      // its length
    output logic            count_error,       // frame passed with the error flag
    output logic            count_abort_core,  // rest discarded after a bus reset
    output logic            count_abort_bus    // closed after a core reset
);

  localparam int UserErrorBit = 2;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [DataBytes-1:0] keep;
    logic last;
    logic [HostOutUserW-1:0] user;
  } beat_t;

  // BUS SIDE
  logic skid_room;
  logic skid_push;
  logic skid_valid;
  beat_t skid_data;
  beat_t skid_head;
  logic core_push;
  beat_t core_beat;
  logic axis_open;  // last beat pushed was not tlast
  logic close_pending;  // close the open packet after a core reset
  logic abort_pending;
  logic push_close;
  logic [HostOutUserW-1:0] open_user;  // source and trailer bits of the open packet

  assign push_close = close_pending && skid_room;
  assign skid_push = push_close || core_push;
  assign skid_data = push_close ? beat_t
'{data: '0, keep: DataBytes'(1), last: 1'b1, user: open_user | HostOutUserW'(1 << UserErrorBit)}
      : core_beat;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      axis_open <= 1'b0;
      open_user <= '0;
      close_pending <= 1'b0;
      abort_pending <= 1'b0;
      count_abort_bus <= 1'b0;
    end else begin
      count_abort_bus <= 1'b0;
      if (skid_push) axis_open <= !skid_data.last;
      if (core_push) open_user <= core_beat.user & ~HostOutUserW'(1 << UserErrorBit);

      if (rst && axis_open && !push_close) begin
        close_pending <= 1'b1;
      end else if (push_close) begin
        close_pending <= 1'b0;
        abort_pending <= 1'b1;
      end

      // The counter sits in the core, so the count waits for its reset to end.
      if (abort_pending && !rst && !push_close) begin
        abort_pending   <= 1'b0;
        count_abort_bus <= 1'b1;
      end
    end
  end

  bnl_mgmt_skid #(
      .Width($bits(beat_t))
  ) u_skid (
      .clk      (clk),
      .rst      (rst_bus),
      .push     (skid_push),
      .push_data(skid_data),
      .has_room (skid_room),
      .pop      (m_axis_tvalid && m_axis_tready),
      .not_empty(skid_valid),
      .head     (skid_head)
  );

  // The skid count clears only at the edge that samples rst_bus, so the valid
  // is held off while rst_bus is asserted. The beats still in the skid belong
  // to a packet that the reset has cut.
  assign m_axis_tvalid = skid_valid && !rst_bus;
  assign m_axis_tdata  = skid_head.data;
  assign m_axis_tkeep  = skid_head.keep;
  assign m_axis_tlast  = skid_head.last;
  assign m_axis_tuser  = skid_head.user;

  // CORE SIDE
  logic frame_open;  // first word passed, last not yet
  logic discard;  // rest of a frame cut by a bus reset
  logic accept;
  port_e source;
  logic trailer_valid;
  logic [LenW-1:0] length;
  logic [LenW:0] length_next;

  assign host_tx.ready = !rst && (discard || (skid_room && !close_pending && !rst_bus));
  assign accept = host_tx.valid && host_tx.ready;
  assign core_push = accept && !discard;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_open <= 1'b0;
      discard <= 1'b0;
      source <= PORT_LAN_A;
      trailer_valid <= 1'b0;
      length <= '0;
      count_frame <= 1'b0;
      count_error <= 1'b0;
      count_abort_core <= 1'b0;
    end else begin
      count_frame <= 1'b0;
      count_error <= 1'b0;
      count_abort_core <= 1'b0;

      if (rst_bus && frame_open && !discard) begin
        discard <= 1'b1;
        count_abort_core <= 1'b1;
      end

      if (accept) begin
        frame_open <= !host_tx.word.last;
        if (host_tx.word.last) discard <= 1'b0;
      end

      if (core_push) begin
        length <= length_next[LenW] ? '1 : length_next[LenW-1:0];
        if (host_tx.word.first) begin
          source <= host_tx.word.src;
          trailer_valid <= host_tx.word.trailer_valid;
        end
        if (host_tx.word.last) begin
          count_frame <= !host_tx.word.error;
          count_error <= host_tx.word.error;
        end
      end
    end
  end

  // Editor fields meant for the MACs
  logic unused_word;
  assign unused_word = ^{host_tx.word.ptp_update, host_tx.word.corr_offset, host_tx.word.ref_cycle};

  // Beat fields
  port_e beat_source;
  logic  beat_trailer;

  assign length_next = (host_tx.word.first ? '0 : {1'b0, length}) + (LenW + 1)'(host_tx.word.bytes);
  assign beat_source = host_tx.word.first ? host_tx.word.src : source;
  assign beat_trailer = host_tx.word.first ? host_tx.word.trailer_valid : trailer_valid;

  always_comb begin
    core_beat.data = host_tx.word.data;
    core_beat.keep = DataBytes'((1 << host_tx.word.bytes) - 1);
    core_beat.last = host_tx.word.last;
    core_beat.user = {beat_trailer, host_tx.word.error && host_tx.word.last, beat_source};
  end

  assign count_octets = length;

endmodule
