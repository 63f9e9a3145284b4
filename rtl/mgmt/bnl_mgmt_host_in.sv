// Host AXI4-Stream input adapter feeding the ingress host channel.
module bnl_mgmt_host_in
  import bnl_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rst_bus,
    input logic enable,   // host port enabled in the committed configuration
    input logic hold,     // take no new packet, a mode commit waits
    output logic idle,    // no packet on the pins or inside

    // HOST STREAM
    input  logic [      DataW-1:0] s_axis_tdata,
    input  logic [  DataBytes-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [HostInUserW-1:0] s_axis_tuser,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,

    // CORE SIDE
    bnl_rx_if.src host_rx,

    // COUNTS
    output logic             count_frame,      // good frame handed to the core
    output logic  [LenW-1:0] count_octets,     // its length
    output cast_e            count_cast,
    output logic             count_drop_core,  // dropped by the core side
    output logic             count_disabled,   // dropped while the port was disabled
    output logic             count_drop_bus    // dropped after a core reset
);

  // Longest host frame, a VLAN frame without FCS
  localparam int HostMaxBytes = MaxVlanFrameBytes - FcsBytes;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [DataBytes-1:0] keep;
    logic last;
    logic [HostInUserW-1:0] user;
  } beat_t;

  // BUS SIDE
  logic  axis_open;  // beats accepted, tlast not yet
  logic  drop_rest;  // discard to tlast after a core reset
  logic  skid_room;
  logic  skid_valid;
  beat_t skid_head;
  logic  skid_pop;
  logic  accept;
  logic  core_hold;
  beat_t pin_beat;

  assign pin_beat = '{
          data: s_axis_tdata,
          keep: s_axis_tkeep,
          last: s_axis_tlast,
          user: s_axis_tuser
      };
  // A mode commit stops the stream only between packets, so that no packet
  // is split across two modes.
  assign s_axis_tready = !rst && !rst_bus && !core_hold && !(hold && !axis_open)
      && (drop_rest || skid_room);
  assign accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk) begin
    if (rst_bus) begin
      axis_open <= 1'b0;
      drop_rest <= 1'b0;
      count_drop_bus <= 1'b0;
    end else begin
      count_drop_bus <= 1'b0;
      if (accept) axis_open <= !s_axis_tlast;

      if (rst && axis_open) begin
        drop_rest <= 1'b1;
      end else if (accept && drop_rest && s_axis_tlast) begin
        drop_rest <= 1'b0;
        count_drop_bus <= 1'b1;
      end
    end
  end

  // Beats waiting in the skid belong to core state, so a core reset flushes
  // them as well and the open packet is dropped at the pins.
  bnl_mgmt_skid #(
      .Width($bits(beat_t))
  ) u_skid (
      .clk      (clk),
      .rst      (rst || rst_bus),
      .push     (accept && !drop_rest),
      .push_data(pin_beat),
      .has_room (skid_room),
      .pop      (skid_pop),
      .not_empty(skid_valid),
      .head     (skid_head)
  );

  // CORE SIDE
  logic out_valid;
  rx_word_t out_word;
  logic load;
  logic frame_open;  // a word went to the core, its last not yet
  logic discard;  // rest of a refused packet
  logic terminate;  // close the open frame after a bus reset
  logic [LenW-1:0] length;
  cast_e cast;

  // Beat checks
  logic [BytesW-1:0] beat_bytes;
  logic keep_good;
  logic [LenW:0] length_next;
  logic too_long;
  logic take_beat;
  logic pass_beat;
  logic refuse;

  always_comb begin
    beat_bytes = '0;
    keep_good  = 1'b1;
    unique case (skid_head.keep)
      8'h01:   beat_bytes = 4'd1;
      8'h03:   beat_bytes = 4'd2;
      8'h07:   beat_bytes = 4'd3;
      8'h0F:   beat_bytes = 4'd4;
      8'h1F:   beat_bytes = 4'd5;
      8'h3F:   beat_bytes = 4'd6;
      8'h7F:   beat_bytes = 4'd7;
      8'hFF:   beat_bytes = 4'd8;
      default: keep_good = 1'b0;
    endcase
    if (!skid_head.last && beat_bytes != 4'(DataBytes)) keep_good = 1'b0;
  end

  assign length_next = (frame_open ? {1'b0, length} : '0) + (LenW + 1)'(beat_bytes);
  assign too_long = length_next > (LenW + 1)'(HostMaxBytes);
  assign refuse = !keep_good || too_long;

  assign load = !out_valid || host_rx.ready;
  assign core_hold = terminate;
  assign skid_pop = skid_valid && !rst_bus && !terminate && (discard || load);
  assign take_beat = skid_pop && !discard;

  // The enable is sampled at the first beat of each packet, so a packet is
  // dropped whole or passed whole when the enable changes under it.
  assign pass_beat = take_beat && (frame_open || enable);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      frame_open <= 1'b0;
      discard <= 1'b0;
      terminate <= 1'b0;
      length <= '0;
      cast <= CAST_UNICAST;
      count_frame <= 1'b0;
      count_drop_core <= 1'b0;
      count_disabled <= 1'b0;
    end else begin
      count_frame <= 1'b0;
      count_drop_core <= 1'b0;
      count_disabled <= 1'b0;
      if (host_rx.ready) out_valid <= 1'b0;

      if (rst_bus) begin
        discard <= 1'b0;
        if (frame_open) terminate <= 1'b1;
      end else if (discard && skid_pop && skid_head.last) begin
        discard <= 1'b0;
      end

      if (terminate && load) begin
        // Error word closing the frame
        out_valid <= 1'b1;
        terminate <= 1'b0;
        frame_open <= 1'b0;
        count_drop_core <= 1'b1;
      end else if (take_beat && !pass_beat) begin
        discard <= !skid_head.last;
        count_disabled <= 1'b1;
      end else if (pass_beat) begin
        out_valid <= 1'b1;
        length <= length_next[LenW-1:0];
        if (!frame_open) begin
          if (&skid_head.data[MacW-1:0]) cast <= CAST_BROADCAST;
          else if (skid_head.data[0]) cast <= CAST_MULTICAST;
          else cast <= CAST_UNICAST;
        end

        if (refuse) begin
          frame_open <= 1'b0;
          discard <= !skid_head.last;
          count_drop_core <= 1'b1;
        end else begin
          frame_open  <= !skid_head.last;
          count_frame <= skid_head.last;
        end
      end
    end
  end

  // Word fields
  port_mask_t dest_mask;

  assign dest_mask = skid_head.user[NumPorts-1:0] & ~port_mask_t'(1 << PORT_HOST);

  always_ff @(posedge clk) begin
    if (terminate && load) begin
      out_word <= '0;
      out_word.bytes <= 4'd1;
      out_word.last <= 1'b1;
      out_word.error <= 1'b1;
    end else if (pass_beat) begin
      out_word <= '0;
      out_word.data <= skid_head.data;
      out_word.bytes <= refuse ? 4'd1 : beat_bytes;
      out_word.first <= !frame_open;
      out_word.last <= skid_head.last || refuse;
      out_word.error <= refuse;
      if (!frame_open) out_word.dest_mask <= (dest_mask == '0) ? MaskLans : dest_mask;
    end
  end

  // The output register clears only at the edge that samples the reset, so the
  // word is held off while rst is asserted. Ingress takes nothing in reset, and
  // a word shown then would be withdrawn untaken.
  assign host_rx.valid = out_valid && !rst;
  assign idle = !axis_open && !skid_valid && !out_valid && !frame_open && !terminate;
  assign host_rx.word = out_word;

  // Counts of a good frame go out with its last word.
  assign count_octets = length;
  assign count_cast = cast;

endmodule
