// Rest of an HSR ring that closes the box's two ring ports.
// Class fields are read by the testbench, which lint does not follow.
/* verilator lint_off UNUSEDSIGNAL */
// The package file also holds its class.
/* verilator lint_off DECLFILENAME */
// Associative array iterators return int by definition.
/* verilator lint_off WIDTHTRUNC */
package bnl_ring_model;
  import bnl_tb_pkg::*;

  localparam int MaxNodes = 16;
  localparam int TowardA = 0;  // box port B, node 0, .., node N-1, box port A
  localparam int TowardB = 1;

  typedef struct {
    realtime   due;
    xgmii_item item;
  } timed_t;

  class ring_model;

    // TOPOLOGY
    int nodes;
    int partner_at = -1;  // node index of the partner RedBox, -1 without one
    logic [2:0] net_id = 3'd1;
    bit partner_lan = 1'b1;  // PRP LAN of the partner RedBox
    mac_t box_mac = 48'h02_00_00_00_00_01;
    realtime link_delay[MaxNodes+1];
    int loss_permille[MaxNodes+1];
    bit broken[MaxNodes+1];
    bit removes_own[MaxNodes];
    logic [15:0] node_seq[MaxNodes];
    int node_behind[mac_t];  // SANs a ring node brings in, by that node's index
    logic [15:0] prp_seq = 16'd0;

    // TRAFFIC
    timed_t to_box[2][$];  // by box ring port
    timed_t to_interlink[$];
    int arrivals[2][logic [63:0]];  // copies that reached each box ring port
    int allowed[logic [63:0]];  // arrivals allowed per port
    int got_by_node[MaxNodes][logic [63:0]];
    int got_by_partner_lan[logic [63:0]];
    bit partner_seen[logic [63:0]];  // source and number passed to LAN B
    int lost_on_links = 0;
    int removed_by_source = 0;
    int taken_by_destination = 0;
    int errors = 0;
    bit closed = 0;  // the test has ended, frames from the box go nowhere
    bit loss_used = 0;
    int most_broken = 0;  // most links broken at one time
    byte_q_t box_group[logic [63:0]];  // group frames the box started on the ring
    bit [1:0] box_group_ports[logic [63:0]];

    function new(int node_count, int partner = -1, logic [2:0] net = 3'd1, bit partner_lan_bit = 1);
      nodes = node_count;
      partner_at = partner;
      net_id = net;
      partner_lan = partner_lan_bit;
      for (int i = 0; i < MaxNodes; i++) begin
        removes_own[i] = 1;
        node_seq[i] = 16'(100 * i);
      end
      for (int i = 0; i <= MaxNodes; i++) begin
        loss_permille[i] = 0;
        broken[i] = 0;
      end
      set_ring_delay_ns(2000.0);
    endfunction

    function void fail(string text);
      errors++;
      $error("ring: %s", text);
    endfunction

    function mac_t node_mac(int node);
      return 48'h02_00_00_00_40_00 + 48'(node);
    endfunction

    function mac_t prp_mac(int node);
      return 48'h02_00_00_00_50_00 + 48'(node);
    endfunction

    function int node_of(mac_t mac);
      for (int i = 0; i < nodes; i++) if (node_mac(i) == mac) return i;
      return -1;
    endfunction

    // LINKS
    function void set_delay_ns(int link, realtime ns);
      link_delay[link] = ns;
    endfunction

    function void set_ring_delay_ns(realtime ns);
      for (int i = 0; i <= nodes; i++) link_delay[i] = ns / realtime'(nodes + 1);
    endfunction

    function void set_ring_delay_frames(int frames, int wire_bytes);
      set_ring_delay_ns(realtime'(frames * (wire_bytes + 20)) * 0.8);
    endfunction

    function void set_loss(int link, int permille);
      loss_permille[link] = permille;
      if (permille > 0) loss_used = 1;
    endfunction

    function void break_link(int link);
      int count;
      broken[link] = 1;
      count = 0;
      foreach (broken[i]) count += int'(broken[i]);
      if (count > most_broken) most_broken = count;
    endfunction

    function void repair_link(int link);
      broken[link] = 0;
    endfunction

    function bit crosses(int link);
      if (broken[link]) return 0;
      if (loss_permille[link] > 0 && $urandom_range(999, 0) < loss_permille[link]) return 0;
      return 1;
    endfunction

    // A copy is told apart from other copies by its untagged bytes, its
    // PathId and its number.
    function logic [63:0] copy_key(byte_q_t ring_bytes);
      return digest(strip_hsr_tag(ring_bytes)) ^ {44'd0, hsr_path(ring_bytes), hsr_seq(ring_bytes)};
    endfunction

    // TRAVEL
    // A copy moves from a position (a node, or -1 and nodes for box ports B
    // and A) in one direction until a node takes or removes it, a link
    // loses it, or it reaches the box. Its fate is settled when it starts.
    function void travel(byte_q_t ring_bytes, int from, int direction);
      realtime delay;
      int position;
      int link;
      mac_t dst;
      mac_t src;
      bit valid;
      delay = 0.0;
      position = from;
      dst = get_mac(ring_bytes, 0);
      src = get_mac(ring_bytes, 6);
      valid = hsr_valid(ring_bytes);
      forever begin
        link = direction == TowardA ? position + 1 : position;
        if (!crosses(link)) begin
          lost_on_links++;
          return;
        end
        delay += link_delay[link];
        position = direction == TowardA ? position + 1 : position - 1;
        if (position < 0 || position >= nodes) break;
        if (!node_passes(position, ring_bytes, dst, src, valid)) return;
      end
      arrive(direction == TowardA ? 0 : 1, ring_bytes, delay);
    endfunction

    // Returns 1 when node passes the copy on.
    function bit node_passes(int node, byte_q_t ring_bytes, mac_t dst, mac_t src, bit valid);
      logic [63:0] frame_key;
      bit own;  // sent by the node or a SAN behind it
      frame_key = digest(pad60(valid ? strip_hsr_tag(ring_bytes) : ring_bytes));
      if (node == partner_at && !partner_passes(ring_bytes, dst, frame_key, valid)) return 0;
      if (!valid) return 1;
      own = src == node_mac(node) || (node_behind.exists(src) && node_behind[src] == node);
      if (own && removes_own[node]) begin
        removed_by_source++;
        return 0;
      end
      if (dst == node_mac(node)) begin
        taken_by_destination++;
        got_by_node[node][frame_key]++;
        return 0;
      end
      if (dst[40]) got_by_node[node][frame_key]++;
      return 1;
    endfunction

    // The partner RedBox removes the ring frames it brought in from its PRP
    // LAN and gives net 0 frames to that LAN once. As a ring node of its own
    // it then removes and takes frames like the other nodes.
    function bit partner_passes(byte_q_t ring_bytes, mac_t dst, logic [63:0] frame_key, bit valid);
      logic [ 3:0] path;
      logic [63:0] seen_key;
      if (!valid) return 1;
      path = hsr_path(ring_bytes);
      if (path == {net_id, partner_lan}) begin
        removed_by_source++;
        return 0;
      end
      if (path[3:1] == 3'd0 && (dst[40] || (dst >> 8) == (prp_mac(0) >> 8))) begin
        seen_key = {get_mac(ring_bytes, 6), hsr_seq(ring_bytes)};
        if (!partner_seen.exists(seen_key)) begin
          partner_seen[seen_key] = 1;
          got_by_partner_lan[frame_key]++;
        end
      end
      return 1;
    endfunction

    function void arrive(int port, byte_q_t ring_bytes, realtime delay);
      logic [63:0] frame_key;
      timed_t entry;
      int at;
      frame_key = copy_key(ring_bytes);
      if (!arrivals[port].exists(frame_key)) arrivals[port][frame_key] = 0;
      arrivals[port][frame_key]++;
      if (!allowed.exists(frame_key)) allowed[frame_key] = 1;
      if (arrivals[port][frame_key] > allowed[frame_key]) begin
        fail($sformatf(
             "copy on box port %0d for the %0d. time: %s",
             port,
             arrivals[port][frame_key],
             hex(
                 ring_bytes
             )
             ));
        // stop it here, so that a circulating frame ends the test
        if (arrivals[port][frame_key] > allowed[frame_key] + 1) return;
      end
      entry.due = $realtime + delay;
      entry.item = new(with_fcs(ring_bytes));
      at = to_box[port].size();
      while (at > 0 && to_box[port][at-1].due > entry.due) at--;
      to_box[port].insert(at, entry);
    endfunction

    // FROM THE BOX
    // A frame the box sent on ring port 0 travels toward port 1, and the
    // other way round.
    function void from_box(int port, xgmii_item item);
      if (closed || !item.fcs_ok || !item.preamble_ok || item.code_error) return;
      note_box_group(port, strip_fcs(item.data));
      travel(strip_fcs(item.data), port == 0 ? nodes : -1, port == 0 ? TowardB : TowardA);
    endfunction

    // A group frame that the box started (not one of a ring node or of the
    // partner's PRP LAN passed on) must reach every node through one break
    // when it was sent on both ring ports.
    function void note_box_group(int port, byte_q_t ring_bytes);
      byte_q_t plain;
      logic [63:0] frame_key;
      if (!hsr_valid(ring_bytes) || !ring_bytes[0][0]) return;
      if (node_of(get_mac(ring_bytes, 6)) >= 0) return;
      if (partner_at >= 0 && hsr_path(ring_bytes) == {net_id, partner_lan}) return;
      plain = strip_hsr_tag(ring_bytes);
      frame_key = digest(pad60(plain));
      box_group[frame_key] = plain;
      if (!box_group_ports.exists(frame_key)) box_group_ports[frame_key] = 2'b00;
      box_group_ports[frame_key][port] = 1'b1;
    endfunction

    function void check_box_groups();
      int missed;
      if (loss_used || most_broken > 1) begin
        $display("BNL_INFO ring: delivery of the box's group frames to every node not checked (%s)",
                 loss_used ? "lossy links" : "two links broken");
        return;
      end
      missed = 0;
      foreach (box_group[frame_key]) begin
        // a frame sent on one ring port only reaches every node on a whole ring
        if (box_group_ports[frame_key] != 2'b11 && most_broken > 0) continue;
        for (int node = 0; node < nodes; node++) begin
          if (!got_by_node[node].exists(frame_key) && missed < 10) begin
            missed++;
            fail($sformatf(
                 "node %0d never got a group frame of the box: %s", node, hex(box_group[frame_key])
                 ));
          end
        end
      end
      $display("BNL_INFO ring: %0d group frames of the box checked at %0d nodes", box_group.size(),
               nodes);
    endfunction

    // NODE STIMULUS
    function logic [15:0] node_send(int node, byte_q_t stored);
      logic [15:0] seq;
      seq = node_seq[node];
      node_seq[node] = seq + 16'd1;
      node_send_copy(node, stored, seq, TowardA);
      node_send_copy(node, stored, seq, TowardB);
      return seq;
    endfunction

    function void node_send_copy(int node, byte_q_t stored, logic [15:0] seq, int direction);
      byte_q_t ring_bytes;
      ring_bytes = add_hsr_tag(stored, {3'd0, direction == TowardB}, seq);
      if (!removes_own[node]) allowed[copy_key(ring_bytes)] = 2;
      travel(ring_bytes, node, direction);
    endfunction

    // Bytes as given, tagged or not.
    function void node_send_raw(int node, byte_q_t data, int direction);
      travel(data, node, direction);
    endfunction

    // A DAN of the PRP network: one copy to port 2 with this RedBox's
    // LanId, the other into the ring through the partner RedBox.
    function logic [15:0] prp_send(byte_q_t stored, bit on_port2 = 1, bit on_partner_lan = 1);
      logic [15:0] seq;
      timed_t entry;
      seq = prp_seq;
      prp_seq = seq + 16'd1;
      if (on_port2) begin
        entry.due  = $realtime;
        entry.item = new(with_fcs(add_trailer(stored, seq, partner_lan ? 4'hA : 4'hB)));
        to_interlink.push_back(entry);
      end
      if (on_partner_lan && partner_at >= 0) begin
        travel(add_hsr_tag(stored, {net_id, partner_lan}, seq), partner_at, TowardA);
        travel(add_hsr_tag(stored, {net_id, partner_lan}, seq), partner_at, TowardB);
      end
      return seq;
    endfunction

    // PUMP
    function bit due(int port);
      return to_box[port].size() > 0 && to_box[port][0].due <= $realtime;
    endfunction

    function xgmii_item take(int port);
      xgmii_item item;
      item = to_box[port][0].item;
      void'(to_box[port].pop_front());
      return item;
    endfunction

    function bit interlink_due();
      return to_interlink.size() > 0 && to_interlink[0].due <= $realtime;
    endfunction

    function xgmii_item take_interlink();
      xgmii_item item;
      item = to_interlink[0].item;
      void'(to_interlink.pop_front());
      return item;
    endfunction

    function bit idle();
      return to_box[0].size() == 0 && to_box[1].size() == 0 && to_interlink.size() == 0;
    endfunction

    function void finish();
      if (!idle()) fail("frames still on the ring at the end of the test");
      closed = 1;
      check_box_groups();
      $display("BNL_INFO ring: %0d lost on links, %0d removed by their source, %0d taken",
               lost_on_links, removed_by_source, taken_by_destination);
    endfunction

  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHTRUNC */
