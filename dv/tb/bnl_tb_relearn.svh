// Relearn tests of the top-level testbench.

// RELEARN WITH LIVE DROP ENTRIES
// A node reaches wrap 1 through three jumps of 20,000, each a run lost on
// both LANs, and its node entry is then removed through table access while
// its drop entries are live. Its next frame comes a drop-table tick later and
// relearns it at wrap 0. Node 72 sends on LAN A alone, so its frames 100 to
// 199 after the relearn carry the numbers of its own entries from wrap 0, and
// each must still be delivered. Node 73 sends on both LANs, and LAN B holds
// back its copies of 250 to 299 until after the relearn. They are then
// delivered a second time and must be counted as drop evictions.
localparam int RelearnHeld = 50;

task automatic remove_node(mac_t source);
  bit found;
  bit error;
  logic [127:0] entry;
  logic [31:0] value;
  node_entry(source, found, entry);
  if (!found) tb_fail($sformatf("node %h not learned", source));
  reg_read(RegTableIndex, value);
  table_access(TABLE_NODE, TABLE_OP_INVALIDATE, int'(value[15:0]), '0, found, error, entry);
  model.forget_node(source);

  // past the drop-table tick of the removal
  #(70_000.0);
endtask

task automatic relearn_wrap_one(int node, int frames, bit on_b);
  next_seq[node] = 16'd0;
  for (int i = 0; i < 200; i++) void'(push_pair(node, 64, 0, 1, on_b));
  for (int j = 1; j <= 3; j++) begin
    next_seq[node] = 16'(20000 * j);
    void'(push_pair(node, 64, 0, 1, on_b));
  end
  next_seq[node] = 16'd0;
  for (int i = 0; i < frames; i++) void'(push_pair(node, 64, 0, 1, on_b));
endtask

task automatic test_relearn();
  byte_q_t held[$];
  int first_held;

  step("LAN B dead, relearn at wrap 1");
  relearn_wrap_one(72, 100, 0);
  drain();
  remove_node(dan_mac(72));
  for (int i = 0; i < 100; i++) void'(push_pair(72, 64, 0, 1, 0));
  drain();

  step("both LANs, LAN B holds 50 copies over the relearn");
  relearn_wrap_one(73, 300 - RelearnHeld, 1);
  first_held = int'(next_seq[73]);
  for (int i = 0; i < RelearnHeld; i++) begin
    byte_q_t stored;
    stored = new_frame(dan_mac(73), 64 - FcsBytes - Trailer);
    push_port(0, new_item(with_fcs(add_trailer(stored, next_seq[73], 4'hA))));
    next_seq[73] = next_seq[73] + 16'd1;
    held.push_back(stored);
  end
  drain();
  remove_node(dan_mac(73));
  foreach (held[k]) begin
    push_port(1, new_item(with_fcs(add_trailer(held[k], 16'(first_held + k), 4'hB))));
  end
  for (int i = 0; i < RelearnHeld; i++) void'(push_pair(73, 64));
endtask
