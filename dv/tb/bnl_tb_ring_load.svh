// RING PORTS OVERSUBSCRIBED
// Ring nodes 0 and 2 send unicasts to each other, which pass the box from one
// ring port to the other, and node 1 sends broadcasts, whose two copies pass
// the box both ways and reach port 2 and the host once. Each ring port
// receives these back to back, while port 2 receives frames for node 1 at its
// line rate, and the box sends those on both ring ports as well. Every frame
// leaves a ring port as 70 bytes, so each ring port is offered about twice
// its line rate. Every ring class is strict, and two frames in three are
// untagged and in the lowest class. The others carry PCP 3 or 6.
//
// Port 2 starts once both ring ports receive, so that each ring port stays
// busy from its first frame out to the last frame in.
function automatic byte_q_t ring_load_frame(mac_t src, int stored_len, logic [2:0] pcp, mac_t dst);
  tag_counter++;
  return frame_builder::stored(src, stored_len, pcp == 3'd0 ? 0 : 1, pcp, dst, 32'(tag_counter));
endfunction

function automatic int ring_load_class(logic [2:0] pcp);
  return pcp == 3'd0 ? 0 : pcp_to_class(pcp);
endfunction

// Frames of a periodic source that arrive within a wait, at most.
function automatic int arrivals_within(realtime wait_time, realtime interval);
  return int'($floor(wait_time / interval)) + 1;
endfunction

task automatic test_ring_oversubscribed(box_mode_e mode);
  localparam int RingWireBytes = 70;
  localparam int StoredBytes = RingWireBytes - HsrTag - FcsBytes;
  localparam int LowestThreshold = 64;  // cells, one frame each
  localparam int ThresholdStep = 16;
  localparam int Pattern = 6;
  logic [2:0] pcps[Pattern];
  int frames;
  int port2_bytes;  // on the wire at port 2
  int smallest;
  realtime ring_time;
  realtime port2_time;
  int offered[2][int];  // by ring port and class
  int offered_class[2][logic [63:0]];
  logic [63:0] broadcasts[$];
  longint sent_before[3];
  realtime first_in[3];
  realtime last_in[3];
  longint unsigned refused_before[4][NumClasses];
  longint unsigned refused_after[4][NumClasses];
  int past_queues;
  int per_higher_class;
  int higher_classes;
  realtime wait_time;
  string names[2];

  frames = 1500;
  void'($value$plusargs("frames=%d", frames));
  pcps = '{3'd0, 3'd0, 3'd0, 3'd0, 3'd3, 3'd6};
  names = '{"ring A", "ring B"};

  // A SAN frame gains a tag on the ring, a PRP frame trades its trailer for one.
  port2_bytes = mode == MODE_HSR_SAN ? RingWireBytes - HsrTag : RingWireBytes;
  ring_time = realtime'(RingWireBytes + WireOverhead) * ByteTime;
  port2_time = realtime'(port2_bytes + WireOverhead) * ByteTime;
  smallest = StoredBytes;
  for (int p = 0; p < 2; p++) for (int c = 0; c < NumClasses; c++) offered[p][c] = 0;

  if (mode == MODE_HSR_SAN) hsr_mode(mode, 1, 3);
  else hsr_mode(mode, 1, 3, 1);
  if (mode == MODE_HSR_SAN) hsr_learn_sans(3);

  step("ring nodes learned");
  for (int node = 0; node < 3; node++) begin
    void'(ring.node_send(node, ring_load_frame(ring.node_mac(node), StoredBytes, 3'd0, Broadcast)));
  end
  drain();

  step("strict priority and low thresholds on the ring ports");
  reg_write(RegStrictBoundary, 32'((NumClasses - 1) << 8) | 32'((NumClasses - 1) << 12));
  for (int p = 0; p < 2; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      reg_write(RegThresholdBase + 16'(32 * p + 4 * c), 32'(LowestThreshold + ThresholdStep * c));
    end
  end
  commit();
  port_cycles(20);
  model.seq_gaps_ok = 1;
  model.refusable[0][0] = 1;
  model.refusable[1][0] = 1;
  for (int p = 0; p < 4; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      read_mib(port_counter(p, int'(MIB_ADMIT_DROP_CLASS0) + c), refused_before[p][c]);
    end
  end

  step($sformatf("%s: ring pass-through and port 2 at line rate", mode.name()));
  lan_a_out.log.delete();
  lan_b_out.log.delete();
  lan_a_out.keep_log = 1;
  lan_b_out.keep_log = 1;
  sent_before[0] = lan_a_in.frames_sent;
  sent_before[1] = lan_b_in.frames_sent;
  sent_before[2] = interlink_in.frames_sent;
  fork
    for (int i = 0; i < frames; i++) begin
      logic [2:0] pcp;
      byte_q_t stored;
      logic [63:0] frame_key;
      pcp = pcps[i%Pattern];
      if (i % 3 == 2) begin
        stored = ring_load_frame(ring.node_mac(1), StoredBytes, pcp, Broadcast);
        frame_key = model.key(pad60(stored));
        broadcasts.push_back(frame_key);
        void'(ring.node_send(1, stored));
        for (int p = 0; p < 2; p++) begin
          offered_class[p][frame_key] = ring_load_class(pcp);
          offered[p][ring_load_class(pcp)]++;
        end
      end else begin
        // ring A sends node 0's unicasts to node 2, ring B those of node 2 to node 0
        for (int p = 0; p < 2; p++) begin
          int source;
          source = p == 0 ? 0 : 2;
          stored =
              ring_load_frame(ring.node_mac(source), StoredBytes, pcp, ring.node_mac(2 - source));
          frame_key = model.key(pad60(stored));
          void'(ring.node_send(source, stored));
          offered_class[p][frame_key] = ring_load_class(pcp);
          offered[p][ring_load_class(pcp)]++;
        end
      end
      #(0.98 * ring_time);
    end
    begin
      wait (lan_a_in.frames_sent > sent_before[0] && lan_b_in.frames_sent > sent_before[1]);
      for (int i = 0; i < frames; i++) begin
        logic [2:0] pcp;
        byte_q_t stored;
        logic [63:0] frame_key;
        pcp = pcps[i%Pattern];
        if (mode == MODE_HSR_SAN) begin
          stored = ring_load_frame(san_mac(i % 3), port2_bytes - FcsBytes, pcp, ring.node_mac(1));
          push_port(2, new_item(with_fcs(stored)));
        end else begin
          stored = ring_load_frame(ring.prp_mac(0), port2_bytes - FcsBytes - Trailer, pcp,
                                   ring.node_mac(1));
          void'(ring.prp_send(stored, 1, 0));
        end
        frame_key = model.key(pad60(stored));
        for (int p = 0; p < 2; p++) begin
          offered_class[p][frame_key] = ring_load_class(pcp);
          offered[p][ring_load_class(pcp)]++;
        end
        #(0.98 * port2_time);
      end
    end
    begin
      wait (lan_a_in.frames_sent > sent_before[0]);
      first_in[0] = $realtime;
      wait (lan_a_in.frames_sent >= sent_before[0] + longint'(frames));
      last_in[0] = $realtime;
    end
    begin
      wait (lan_b_in.frames_sent > sent_before[1]);
      first_in[1] = $realtime;
      wait (lan_b_in.frames_sent >= sent_before[1] + longint'(frames));
      last_in[1] = $realtime;
    end
    begin
      wait (interlink_in.frames_sent > sent_before[2]);
      first_in[2] = $realtime;
      wait (interlink_in.frames_sent >= sent_before[2] + longint'(frames));
      last_in[2] = $realtime;
    end
  join
  drain();
  lan_a_out.keep_log = 0;
  lan_b_out.keep_log = 0;
  for (int p = 0; p < 4; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      read_mib(port_counter(p, int'(MIB_ADMIT_DROP_CLASS0) + c), refused_after[p][c]);
    end
  end
  $display("BNL_MEASURE ring_oversubscribed_%s_receive_ns=%0.1f,%0.1f,%0.1f", mode.name(),
           last_in[0] - first_in[0], last_in[1] - first_in[1], last_in[2] - first_in[2]);

  // Under strict priority a higher-class frame waits at most past_queues + 1
  // frame times after its admission, so its class holds no more than the
  // frames that the ring and port 2 bring in that wait.
  past_queues = frames_past_queues(PortLanA, smallest);
  higher_classes = 0;
  per_higher_class = 0;
  wait_time = real'(past_queues + 1) * ring_time;
  for (int c = 1; c < NumClasses; c++) begin
    int  in_pattern;
    int  held;
    real spacing;
    in_pattern = 0;
    foreach (pcps[k]) if (ring_load_class(pcps[k]) == c) in_pattern++;
    if (in_pattern == 0) continue;
    higher_classes++;
    spacing = real'(Pattern) / real'(in_pattern);
    held = arrivals_within(wait_time, spacing * ring_time) +
        arrivals_within(wait_time, spacing * port2_time);
    if (held > per_higher_class) per_higher_class = held;
  end

  for (int p = 0; p < 2; p++) begin
    xgmii_item log[$];
    int delivered[int];
    int not_offered;
    int offered_total;
    int low;
    int high;
    int refused;
    realtime first_out;
    realtime window_end;
    string label;
    log = p == 0 ? lan_a_out.log : lan_b_out.log;
    window_end = last_in[1-p] > last_in[2] ? last_in[1-p] : last_in[2];
    for (int c = 0; c < NumClasses; c++) delivered[c] = 0;
    not_offered = 0;
    first_out   = 0.0;

    // frames sent per class, and others in the window
    foreach (log[i]) begin
      logic [63:0] frame_key;
      byte_q_t stored;
      if (!log[i].fcs_ok) continue;
      stored = strip_fcs(log[i].data);
      if (hsr_valid(stored)) stored = strip_hsr_tag(stored);
      frame_key = model.key(pad60(stored));
      if (offered_class[p].exists(frame_key)) begin
        if (first_out == 0.0) first_out = log[i].start_time;
        delivered[offered_class[p][frame_key]]++;
      end else if (first_out != 0.0 && log[i].start_time < window_end) begin
        not_offered++;
      end
    end

    // refusals per class, against the frames sent and the model
    offered_total = 0;
    for (int c = 0; c < NumClasses; c++) begin
      int model_low;
      int model_high;
      offered_total += offered[p][c];
      refused = int'(refused_after[p][c] - refused_before[p][c]);
      model.refused_copies(p, c, model_low, model_high);
      if (refused != offered[p][c] - delivered[c]) begin
        tb_fail($sformatf(
                "%s class %0d: %0d frames not sent, ADMIT_DROP_CLASS%0d rose by %0d",
                names[p],
                c,
                offered[p][c] - delivered[c],
                c,
                refused
                ));
      end
      if (refused < model_low || refused > model_high) begin
        tb_fail($sformatf(
                "%s class %0d: ADMIT_DROP_CLASS%0d rose by %0d, model %0d to %0d",
                names[p],
                c,
                c,
                refused,
                model_low,
                model_high
                ));
      end
      if (c > 0 && refused != 0)
        tb_fail($sformatf("%s refused %0d class %0d frames", names[p], refused, c));
    end

    // lowest-class refusals against the line rate
    refused = int'(refused_after[p][0] - refused_before[p][0]);
    model.oversubscribed_drops(offered_total, first_out, window_end, RingWireBytes, LowestThreshold,
                               (StoredBytes + HsrTag + CellBytes - 1) / CellBytes, higher_classes,
                               per_higher_class, past_queues, low, high, not_offered);
    label = $sformatf("ring_oversubscribed_%s_%s", mode.name(), p == 0 ? "ring_a" : "ring_b");
    $display("BNL_MEASURE %s_lowest_class_drops=%0d range=%0d..%0d", label, refused, low, high);
    $display("BNL_MEASURE %s offered=%0d lowest=%0d window_ns=%0.1f not_offered=%0d", label,
             offered_total, offered[p][0], window_end - first_out, not_offered);
    $display("BNL_MEASURE %s higher_held=%0d x %0d past_queues=%0d", label, per_higher_class,
             higher_classes, past_queues);
    if (refused < low || refused > high) begin
      tb_fail(
          $sformatf(
          "%s refused %0d frames, %0d to %0d expected at line rate", names[p], refused, low, high));
    end
  end

  // port 2 and the host refuse nothing
  for (int p = 2; p < 4; p++) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (refused_after[p][c] != refused_before[p][c]) begin
        tb_fail($sformatf(
                "port %0d refused %0d class %0d frames",
                p,
                refused_after[p][c] - refused_before[p][c],
                c
                ));
      end
    end
  end

  hsr_once_at_interlink(broadcasts, "ring broadcasts");
  hsr_once_at_host(broadcasts, "ring broadcasts");
endtask
