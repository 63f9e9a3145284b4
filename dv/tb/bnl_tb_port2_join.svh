// PORT 2 COPY BEHIND ITS RING COPIES
// The partner RedBox brings each PRP frame into the ring, and both of its ring
// copies are decided before this RedBox's LAN delivers the port 2 copy. The
// port 2 copy must then join the entry with bit 2, go to both ring ports, stay
// away from the host and count no discard. The first round waits for the ring
// between the two halves. The second sends the port 2 copy 3 us behind its
// ring copies while other frames are in flight, with ring port A now nearer
// the partner.
localparam realtime Port2Behind = 3000.0;

function automatic mac_t port2_join_dst(int pick);
  case (pick % 4)
    0: return Broadcast;
    1: return BoxMac;
    2: return HsrMulticast;
    default: return ring.prp_mac(3);
  endcase
endfunction

function automatic byte_q_t port2_copy(byte_q_t stored, logic [15:0] seq);
  return with_fcs(add_trailer(stored, seq, ring.partner_lan ? 4'hA : 4'hB));
endfunction

// Arrival masks of the drop entries of the frames, each entry required.
task automatic port2_join_masks(mac_t sources[$], logic [15:0] seqs[$], logic [2:0] wanted,
                                string what);
  bit found;
  logic [127:0] entry;
  int wrong;
  wrong = 0;
  foreach (sources[i]) begin
    table_search(TABLE_DROP, {56'd0, 8'd0, seqs[i], sources[i]}, found, entry);
    if (!found || entry[74:72] != wanted) begin
      if (wrong < 4) begin
        tb_fail($sformatf(
                "%s: seq %0d found %0d, arrival mask %b, expected %b",
                what,
                seqs[i],
                found,
                entry[74:72],
                wanted
                ));
      end
      wrong++;
    end
  end
  if (wrong != 0) tb_fail($sformatf("%s: %0d of %0d entries wrong", what, wrong, sources.size()));
endtask

// MIB_DUP_DISCARD_A and _B together since the counts were taken.
task automatic port2_join_discards(longint unsigned start[2], int expected, string what);
  longint unsigned after[2];
  longint rise;
  read_mib(box_counter(MIB_DUP_DISCARD_A), after[0]);
  read_mib(box_counter(MIB_DUP_DISCARD_B), after[1]);
  rise = longint'(after[0] - start[0]) + longint'(after[1] - start[1]);
  if (rise != longint'(expected)) begin
    tb_fail($sformatf("%s: MIB_DUP_DISCARD_A and _B rose by %0d, expected %0d", what, rise,
                      expected));
  end
endtask

task automatic test_coupling_port2_join(box_mode_e mode);
  localparam int Frames = 16;
  byte_q_t frames[$];
  mac_t sources[$];
  logic [15:0] seqs[$];
  logic [63:0] host_keys[$];
  longint unsigned discards[2];
  hsr_mode(mode, 3, 4, 1);

  // ROUND WITH THE RING DRAINED
  step("ring copies from the partner RedBox");
  read_mib(box_counter(MIB_DUP_DISCARD_A), discards[0]);
  read_mib(box_counter(MIB_DUP_DISCARD_B), discards[1]);
  for (int i = 0; i < Frames; i++) begin
    byte_q_t stored;
    stored = new_frame(ring.prp_mac(i % 3), random_length(60, 1518), i % 3, 3'd0,
                       port2_join_dst(i));
    frames.push_back(stored);
    sources.push_back(get_mac(stored, 6));
    seqs.push_back(ring.prp_send(stored, 0, 1));
    if (model.host_wanted(pad60(stored))) host_keys.push_back(model.key(pad60(stored)));
    #(400.0);
  end
  drain();
  port2_join_discards(discards, Frames, "second ring copies");
  port2_join_masks(sources, seqs, 3'b011, "after the ring copies");

  step("port 2 copies join the entries");
  read_mib(box_counter(MIB_DUP_DISCARD_A), discards[0]);
  read_mib(box_counter(MIB_DUP_DISCARD_B), discards[1]);
  foreach (frames[i]) begin
    push_port(2, new_item(port2_copy(frames[i], seqs[i])));
    #(400.0);
  end
  drain();
  port2_join_discards(discards, 0, "port 2 copies");
  port2_join_masks(sources, seqs, 3'b111, "after the port 2 copies");
  hsr_once_at_host(host_keys, "drained round");

  // ROUND WITH FRAMES IN FLIGHT
  step("port 2 copies 3 us behind their ring copies");
  sources.delete();
  seqs.delete();
  host_keys.delete();
  ring.set_delay_ns(0, 1500.0);
  read_mib(box_counter(MIB_DUP_DISCARD_A), discards[0]);
  read_mib(box_counter(MIB_DUP_DISCARD_B), discards[1]);
  for (int i = 0; i < Frames; i++) begin
    byte_q_t stored;
    timed_t late;
    stored = new_frame(ring.prp_mac(i % 3), random_length(60, 600), i % 2, 3'd0,
                       port2_join_dst(i + 1));
    sources.push_back(get_mac(stored, 6));
    seqs.push_back(ring.prp_send(stored, 0, 1));
    if (model.host_wanted(pad60(stored))) host_keys.push_back(model.key(pad60(stored)));
    late.due  = $realtime + Port2Behind;
    late.item = new(port2_copy(stored, seqs[i]));
    ring.to_interlink.push_back(late);
    #(1000.0);
  end
  drain();
  port2_join_discards(discards, Frames, "second ring copies in flight");
  port2_join_masks(sources, seqs, 3'b111, "after the round in flight");
  hsr_once_at_host(host_keys, "round in flight");
endtask
