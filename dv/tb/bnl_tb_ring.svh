// HSR mode set-up, ring frames and the ring smoke tests.

// MODE REGISTERS
task automatic hsr_write(logic [AxilAddrW-1:0] addr, logic [31:0] data);
  reg_write(addr, data);
  model.cfg_write(addr, data);
endtask

// Commits and compares the outcome with the commit rule of the model.
// A mode commit waits until the box has drained, which takes about 140 port
// cycles on an idle box.
task automatic commit_settle(output logic [31:0] status);
  int polls;
  reg_read(RegStatus, status);
  polls = 0;
  while (status[5] && polls < 100) begin
    port_cycles(16);
    reg_read(RegStatus, status);
    polls++;
  end
  if (status[5]) tb_fail($sformatf("STATUS %h: mode commit still waiting", status));
endtask

task automatic hsr_commit_expect(bit refused);
  logic [31:0] status;
  bit predicted;
  commit();
  predicted = model.cfg_commit();
  if (predicted != refused) begin
    tb_fail($sformatf("test expects commit refused %0d, model %0d", refused, predicted));
  end
  port_cycles(4);
  commit_settle(status);
  if (status[4] != predicted) begin
    tb_fail($sformatf("STATUS %h after a commit, commit_refused expected %0d", status, predicted));
  end
endtask

// Turns the box into the given mode with ports 0 to 2 disabled around the
// commit, and closes the ring through the ring model.
task automatic hsr_mode(box_mode_e mode, int net_id = 1, int node_count = 3, int partner_at = -1);
  logic [31:0] value;
  logic [31:0] written;
  step($sformatf("box mode %s net %0d", mode.name(), net_id));
  hsr_write(RegPortEnable, 32'h8);
  hsr_commit_expect(0);
  written = {25'd0, 3'(net_id), 2'd0, 2'(mode)};
  hsr_write(RegBoxMode, written);
  hsr_commit_expect(0);
  hsr_write(RegPortEnable, 32'hF);
  hsr_commit_expect(0);
  reg_read(RegBoxMode, value);
  if (value[6:0] != written[6:0]) tb_fail($sformatf("BOX_MODE reads %h after %h", value, written));
  wait_usable(4'hF);
  ring = new(node_count, partner_at, 3'(net_id), mode != MODE_HSR_PRP_B);
  ring.box_mac = BoxMac;
endtask

// FRAMES
function automatic byte_q_t ring_frame(int node, int stored_len, mac_t dst, int tags = 0);
  tag_counter++;
  return frame_builder::stored(ring.node_mac(node), stored_len, tags, 3'd0, dst, 32'(tag_counter));
endfunction

function automatic byte_q_t san_frame(int node, int stored_len, mac_t dst, int tags = 0);
  tag_counter++;
  return frame_builder::stored(san_mac(node), stored_len, tags, 3'd0, dst, 32'(tag_counter));
endfunction

// RING SMOKE TESTS
// SAN traffic to the ring, ring traffic to the SANs and the box, host
// frames, then all of them at once.
task automatic test_ring_san();
  hsr_mode(MODE_HSR_SAN, 1, 3);

  step("SANs to the ring");
  for (int i = 0; i < 12; i++) begin
    mac_t dst;
    dst = i % 3 == 0 ? Broadcast : ring.node_mac(i % 3);
    push_port(2, new_item(
              frame_builder::on_wire(san_frame(i % 4, random_length(60, 1518), dst, i % 3))));
  end
  drain();

  step("ring nodes to the SANs, the box and each other");
  for (int i = 0; i < 12; i++) begin
    mac_t dst;
    case (i % 4)
      0: dst = Broadcast;
      1: dst = san_mac(i % 4);
      2: dst = BoxMac;
      default: dst = ring.node_mac((i + 1) % 3);
    endcase
    void'(ring.node_send(i % 3, ring_frame(i % 3, random_length(60, 1518), dst, i % 3)));
    #(300.0);
  end
  drain();

  step("host frames");
  push_host(new_frame(BoxMac, 100, 0, 3'd0, Broadcast), 4'b0000);
  push_host(new_frame(BoxMac, 60, 0, 3'd0, ring.node_mac(1)), 4'b0000);
  push_host(new_frame(BoxMac, 300, 1, 3'd0, san_mac(1)), 4'b0100);
  drain();

  step("both ways at once");
  for (int i = 0; i < 40; i++) begin
    push_port(2, new_item(
              frame_builder::on_wire(
                  san_frame(i % 4, random_length(60, 1518), i % 2 ? Broadcast : ring.node_mac(2)))
              ));
    void'(ring.node_send(
        i % 3, ring_frame(i % 3, random_length(60, 1518), i % 2 ? Broadcast : san_mac(i % 4))
    ));
    #(200.0);
  end
  drain();
endtask

// COUPLING SMOKE TEST
// PRP DANs on both LANs, a SAN of this RedBox's LAN, ring nodes and the
// host, first one at a time, then with the partner's LAN B or this
// RedBox's port 2 copy missing.
task automatic test_ring_coupling(box_mode_e mode);
  hsr_mode(mode, 2, 4, 2);

  step("PRP DANs through both RedBoxes");
  for (int i = 0; i < 12; i++) begin
    mac_t dst;
    dst = i % 3 == 0 ? Broadcast : ring.node_mac(i % 2 == 0 ? 0 : 3);
    void'(ring.prp_send(
        frame_builder::stored(
            ring.prp_mac(i % 3), random_length(60, 1518), i % 3, 3'd0, dst, 32'(++tag_counter))
    ));
    #(400.0);
  end
  drain();

  step("SAN of the PRP LAN");
  for (int i = 0; i < 6; i++) begin
    push_port(2, new_item(
              frame_builder::on_wire(
                  san_frame(i % 2, random_length(60, 1518), i % 2 ? Broadcast : ring.node_mac(1)))
              ));
  end
  drain();

  step("ring nodes to the PRP network");
  for (int i = 0; i < 12; i++) begin
    mac_t dst;
    dst = i % 2 ? Broadcast : ring.prp_mac(i % 3);
    void'(ring.node_send(
        i % 4 == 2 ? 0 : i % 4, ring_frame(i % 4 == 2 ? 0 : i % 4, random_length(60, 1518), dst)
    ));
    #(400.0);
  end
  drain();

  step("host frames");
  push_host(new_frame(BoxMac, 100, 0, 3'd0, Broadcast), 4'b0000);
  push_host(new_frame(BoxMac, 200, 1, 3'd0, ring.prp_mac(1)), 4'b0000);
  push_host(new_frame(BoxMac, 80, 0, 3'd0, ring.node_mac(3)), 4'b0000);
  drain();

  step("partner LAN copy missing, then port 2 copy missing");
  for (int i = 0; i < 6; i++) begin
    void'(ring.prp_send(
        frame_builder::stored(
            ring.prp_mac(4), random_length(60, 1518), 0, 3'd0, Broadcast, 32'(++tag_counter)
        ),
        1,
        i % 2
    ));
    void'(ring.prp_send(
        frame_builder::stored(
            ring.prp_mac(5), random_length(60, 1518), 0, 3'd0, Broadcast, 32'(++tag_counter)
        ),
        i % 2,
        1
    ));
    #(600.0);
  end
  drain();
endtask

// RING FAULTS
// Lossy links, a break next to each ring port and one between two nodes,
// each repaired before the next, and a node that stops removing its own
// frames. Every group frame reaches port 2 once through any one break.
task automatic test_ring_faults();
  int links[3];
  hsr_mode(MODE_HSR_SAN, 1, 3);
  links = '{0, 3, 2};

  foreach (links[k]) begin
    step($sformatf("link %0d broken", links[k]));
    ring.break_link(links[k]);
    for (int i = 0; i < 12; i++) begin
      void'(ring.node_send(i % 3, ring_frame(i % 3, random_length(60, 600), Broadcast)));
      push_port(2, new_item(
                frame_builder::on_wire(san_frame(i % 2, random_length(60, 600), Broadcast))));
      #(300.0);
    end
    drain();
    ring.repair_link(links[k]);
  end

  step("one lossy link");
  ring.set_loss(1, 300);
  for (int i = 0; i < 30; i++) begin
    void'(ring.node_send(i % 3, ring_frame(i % 3, random_length(60, 600), Broadcast)));
    #(200.0);
  end
  drain();
  ring.set_loss(1, 0);

  step("node 1 stops removing its own frames");
  ring.removes_own[1] = 0;
  for (int i = 0; i < 12; i++) begin
    void'(ring.node_send(
        1, ring_frame(1, random_length(60, 600), i % 2 ? Broadcast : ring.node_mac(0))
    ));
    #(300.0);
  end
  drain();
  ring.removes_own[1] = 1;
endtask
