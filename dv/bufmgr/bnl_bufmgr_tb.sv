// Unit testbench of the shared buffer manager with source, decision, queue and editor models.
module bnl_bufmgr_tb;
  import bnl_pkg::*;

  // SETTINGS
  int unsigned num_frames;
  int unsigned source_rate;  // percent of cycles a source offers a word
  int unsigned rec_ready_rate;
  int unsigned commit_rate;
  int unsigned enq_ready_rate;
  int unsigned deq_rate;
  int unsigned rd_ready_rate;
  int unsigned drop_rate;  // percent of frames ending with the drop flag
  int unsigned zero_owed_rate;
  int unsigned small_frames;
  int unsigned dual_lan;  // every frame goes to both LANs
  int unsigned link_drops;
  int unsigned recoveries;
  int unsigned resets;  // core resets in mid-traffic
  int unsigned live_flips;  // two bits flipped in the stored descriptor of a frame being read
  int unsigned buf_flips;  // one or two bits flipped in any word of a stored frame
  int unsigned stall_cycles;  // editors stop for this long to exhaust the buffer
  int unsigned buf_single;
  int unsigned buf_double;
  int unsigned desc_single;
  int unsigned desc_double;
  int unsigned audit_interval;
  int unsigned watchdog_cycles;
  int unsigned fixed_length;  // every frame this long when not zero
  int unsigned oversize_rate;  // percent of frames longer than six cells, which the writer drops
  int unsigned only_port;  // every frame owed to this port alone when not zero (port + 1)

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  // INTERFACES
  bnl_cfg_if cfg ();
  bnl_link_if link ();
  bnl_wr_if wr ();
  bnl_rec_if rec ();
  bnl_commit_if commit ();
  bnl_enq_if enq ();
  bnl_deq_if deq[NumPorts] ();
  bnl_flush_if flush ();
  bnl_rd_if rd[NumPorts] ();
  bnl_inject_if inject ();
  bnl_status_if status ();
  bnl_event_if events ();

  bnl_bufmgr dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg),
      .link  (link),
      .wr    (wr),
      .rec   (rec),
      .commit(commit),
      .enq   (enq),
      .deq   (deq),
      .flush (flush),
      .rd    (rd),
      .inject(inject),
      .status(status),
      .events(events)
  );

  // FRAME BOOK-KEEPING
  typedef struct {
    int unsigned id;
    port_e src;
    int unsigned length;
    bit drop;
    bit recorded;
    bit committed;
    bit poisoned;
    cell_t handle;
    cell_t cells[MaxCellsPerFrame];
    int unsigned num_cells;
    port_mask_t owed;
    port_mask_t open;  // owed ports not yet delivered or dropped
    port_mask_t claim;  // owed ports whose reader may still read the cells
    desc_t desc;
  } frame_t;

  frame_t frames[int unsigned];
  int unsigned handle_frame[cell_t];  // committed handle to frame id
  int unsigned cell_user[cell_t];  // cells of frames the testbench still needs

  function automatic logic [7:0] frame_byte(int unsigned id, int unsigned index);
    return 8'(id * 37 + index * 11 + (index >> 8) * 5 + (id >> 8) * 3);
  endfunction

  function automatic int unsigned cells_for(int unsigned length);
    return (length + CellBytes - 1) / CellBytes;
  endfunction

  int errors = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Frees the testbench claim on a frame once no port owes it any more.
  function automatic void settle(int unsigned id);
    if (frames[id].committed && frames[id].claim == '0) begin
      for (int i = 0; i < frames[id].num_cells; i++) cell_user.delete(frames[id].cells[i]);
    end
  endfunction

  // SOURCES
  int unsigned next_id = 0;
  int unsigned frames_started = 0;
  int unsigned source_id[NumPorts];
  int unsigned source_word[NumPorts];
  bit source_busy[NumPorts];
  port_mask_t room_seen;
  bit traffic_on = 1'b1;
  int unsigned expected_no_buffer[NumPorts];
  int unsigned source_order[NumPorts][$];

  function automatic int unsigned draw_length();
    int unsigned kind;
    if (fixed_length != 0) return fixed_length;
    if ($urandom_range(0, 99) < oversize_rate) begin
      return MaxCellsPerFrame * CellBytes + 1 +
          $urandom_range(0, 2047 - MaxCellsPerFrame * CellBytes - 1);
    end
    if (small_frames != 0) return 60 + $urandom_range(0, 40);
    kind = $urandom_range(0, 99);
    if (kind < 35) return 60 + $urandom_range(0, 68);
    if (kind < 80) return 129 + $urandom_range(0, 900);
    return 1029 + $urandom_range(0, MaxStoredBytes - 1029);
  endfunction

  task automatic start_frame(int s);
    frame_t frame;
    frame.id = next_id++;
    frame.src = port_e'(s);
    frame.length = draw_length();
    frame.drop = ($urandom_range(0, 99) < drop_rate);
    frame.recorded = 1'b0;
    frame.committed = 1'b0;
    frame.poisoned = 1'b0;
    frame.num_cells = 0;
    frame.owed = '0;
    frame.open = '0;
    frame.claim = '0;
    frame.handle = '0;
    frame.desc = '0;
    frames[frame.id] = frame;
    source_id[s] = frame.id;
    source_word[s] = 0;
    source_busy[s] = 1'b1;
    source_order[s].push_back(frame.id);
    frames_started++;
  endtask

  always @(posedge clk) begin
    int candidates[$];
    int s;
    int unsigned id;
    int unsigned words;
    int unsigned w;
    logic [DataW-1:0] data;
    room_seen = wr.room;
    if (rst) begin
      wr.valid <= 1'b0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!source_busy[p] && traffic_on && frames_started < num_frames && $urandom_range(
                0, 99
            ) < source_rate) begin
          start_frame(p);
        end
      end
      candidates.delete();
      for (int p = 0; p < NumPorts; p++) begin
        if (source_busy[p] && room_seen[p] && $urandom_range(0, 99) < source_rate) begin
          candidates.push_back(p);
        end
      end
      if (candidates.size() == 0) begin
        wr.valid <= 1'b0;
      end else begin
        s = candidates[$urandom_range(0, candidates.size()-1)];
        id = source_id[s];
        words = (frames[id].length + 7) / 8;
        w = source_word[s];
        for (int b = 0; b < 8; b++) data[b*8+:8] = frame_byte(id, w * 8 + b);
        wr.valid <= 1'b1;
        wr.source <= port_e'(s);
        wr.data <= data;
        wr.first <= (w == 0);
        wr.last <= (w == words - 1);
        wr.bytes <= (w == words - 1) ? BytesW'(frames[id].length - 8 * (words - 1)) : BytesW'(8);
        wr.drop <= frames[id].drop;
        wr.parse <= '0;
        wr.parse.src_mac <= MacW'(id);
        wr.parse.seq <= SeqW'(id);
        wr.ingress_time <= ts_t'(id) * 3;
        wr.dest_mask <= port_mask_t'(id);
        source_word[s] = w + 1;
        if (w == words - 1) source_busy[s] = 1'b0;
      end
    end
  end

  // DECISION PIPELINE MODEL
  int unsigned commit_queue[$];
  int unsigned commit_ready_cycle[$];
  int unsigned commits_done = 0;
  int unsigned records_seen = 0;
  bit commit_busy = 1'b0;
  port_mask_t link_model;

  task automatic take_record(frame_rec_t record);
    int unsigned id;
    id = int'(record.parse.src_mac[31:0]);
    if (!frames.exists(id)) begin
      fail($sformatf("record for unknown frame %0d", id));
      return;
    end
    if (frames[id].drop) fail($sformatf("frame %0d ended with drop but has a record", id));
    if (frames[id].length > MaxCellsPerFrame * CellBytes) begin
      fail($sformatf("frame %0d of %0d bytes has a record", id, frames[id].length));
    end
    if (record.src != frames[id].src) fail($sformatf("frame %0d source", id));
    if (record.length != LenW'(frames[id].length)) begin
      fail($sformatf("frame %0d length %0d, expected %0d", id, record.length, frames[id].length));
    end
    if (record.num_cells != CellsInFrameW'(cells_for(frames[id].length))) begin
      fail($sformatf("frame %0d cells %0d", id, record.num_cells));
    end
    if (record.handle != record.cells[0]) fail($sformatf("frame %0d handle", id));
    if (record.ingress_time != ts_t'(id) * 3 || record.host_dest_mask != port_mask_t'(id)
        || record.parse.seq != SeqW'(id)) begin
      fail($sformatf("frame %0d record fields", id));
    end

    // Frames of one source leave in order; a skipped frame without the drop
    // flag had no cell.
    while (source_order[record.src].size() > 0 && source_order[record.src][0] != id) begin
      if (!frames[source_order[record.src][0]].drop
          && frames[source_order[record.src][0]].length <= MaxCellsPerFrame * CellBytes) begin
        expected_no_buffer[record.src]++;
      end
      frames.delete(source_order[record.src][0]);
      void'(source_order[record.src].pop_front());
    end
    if (source_order[record.src].size() == 0) begin
      fail($sformatf("frame %0d out of order", id));
    end else begin
      void'(source_order[record.src].pop_front());
    end

    frames[id].recorded = 1'b1;
    frames[id].handle = record.handle;
    frames[id].num_cells = record.num_cells;
    for (int i = 0; i < record.num_cells; i++) begin
      frames[id].cells[i] = record.cells[i];
      if (cell_user.exists(record.cells[i])) begin
        fail($sformatf(
             "cell %0d of frame %0d still belongs to frame %0d",
             record.cells[i],
             id,
             cell_user[record.cells[i]]
             ));
      end
      cell_user[record.cells[i]] = id;
    end
    records_seen++;
    commit_queue.push_back(id);
    commit_ready_cycle.push_back(int'(cycle) + $urandom_range(2, 30));
  endtask

  function automatic port_mask_t draw_owed();
    port_mask_t mask;
    if ($urandom_range(0, 99) < zero_owed_rate) return '0;
    if (only_port != 0) mask = port_mask_t'(1 << (only_port - 1));
    else if (dual_lan != 0) mask = MaskLans;
    else mask = port_mask_t'($urandom_range(1, 15));
    return mask & link_model;
  endfunction

  always @(posedge clk) begin
    int unsigned id;
    if (rst) begin
      rec.ready <= 1'b0;
      commit.valid <= 1'b0;
      commit_busy = 1'b0;
    end else begin
      if (rec.valid && rec.ready) take_record(rec.rec);
      rec.ready <= ($urandom_range(0, 99) < rec_ready_rate);

      if (commit.valid && commit.ready) begin
        id = commit_queue.pop_front();
        void'(commit_ready_cycle.pop_front());
        frames[id].committed = 1'b1;
        commits_done++;
        handle_frame[frames[id].handle] = id;
        commit_busy = 1'b0;
        settle(id);
      end
      if (!commit_busy && commit_queue.size() > 0 && commit_ready_cycle[0] <= int'(cycle)
          && $urandom_range(
              0, 99
          ) < commit_rate) begin
        commit_t entry;
        id = commit_queue[0];
        entry = '0;
        entry.handle = frames[id].handle;
        for (int i = 0; i < frames[id].num_cells; i++) entry.desc.cells[i] = frames[id].cells[i];
        entry.desc.num_cells = CellsInFrameW'(frames[id].num_cells);
        entry.desc.length = LenW'(frames[id].length);
        entry.desc.src = frames[id].src;
        entry.desc.tclass = class_t'(id);
        entry.desc.seq = SeqW'(id);
        entry.desc.ingress_time = ts_t'(id) * 3;
        entry.desc.trailer_valid = id[0];
        entry.desc.corr_offset = LenW'(id);
        entry.owed = draw_owed();
        frames[id].owed = entry.owed;
        frames[id].open = entry.owed;
        frames[id].claim = entry.owed;
        frames[id].desc = entry.desc;
        commit.commit <= entry;
        commit.valid  <= 1'b1;
        commit_busy = 1'b1;
      end else if (!commit_busy) begin
        commit.valid <= 1'b0;
      end
    end
  end

  // QUEUE MODEL
  cell_t queue[NumPorts][$];
  cell_t flush_list[NumPorts][$];
  bit hold_port[NumPorts];
  bit enq_block = 1'b0;
  int unsigned expect_rd[NumPorts][$];  // frame ids popped by each reader
  int unsigned expected_flushed[NumPorts];  // frames the readers give up
  int unsigned enq_seen = 0;

  // A port stops owing a frame.
  function automatic void resolve(int p, cell_t handle);
    if (!handle_frame.exists(handle)) return;
    resolve_id(p, handle_frame[handle]);
  endfunction

  function automatic void resolve_id(int p, int unsigned id);
    if (!frames.exists(id)) return;
    frames[id].open[p]  = 1'b0;
    frames[id].claim[p] = 1'b0;
    settle(id);
  endfunction

  // The reader lets go of the cells once the last line is in its output buffer,
  // which can be well before the editor takes the last word.
  for (genvar p = 0; p < NumPorts; p++) begin : g_reader_done
    always @(posedge clk) begin
      if (!rst && dut.g_reader[p].u_reader.clear_valid && handle_frame.exists(
              dut.g_reader[p].u_reader.clear_handle
          )) begin
        int unsigned id;
        id = handle_frame[dut.g_reader[p].u_reader.clear_handle];
        frames[id].claim[p] = 1'b0;
        settle(id);
      end
    end
  end

  always @(posedge clk) begin
    int unsigned id;
    if (rst) begin
      enq.ready <= 1'b0;
      flush.clear_valid <= '0;
    end else begin
      if (enq.valid && enq.ready) begin
        enq_seen++;
        if (!handle_frame.exists(enq.enq.handle)) begin
          fail($sformatf("enqueue of unknown handle %0d", enq.enq.handle));
        end else begin
          id = handle_frame[enq.enq.handle];
          if (enq.enq.dest != frames[id].owed || enq.enq.tclass != class_t'(id)
              || enq.enq.num_cells != CellsInFrameW'(frames[id].num_cells)) begin
            fail($sformatf("enqueue fields of frame %0d", id));
          end
          for (int p = 0; p < NumPorts; p++) begin
            if (enq.enq.dest[p]) begin
              if (!link_model[p]) flush_list[p].push_back(enq.enq.handle);
              else queue[p].push_back(enq.enq.handle);
            end
          end
        end
      end
      enq.ready <= !enq_block && ($urandom_range(0, 99) < enq_ready_rate);

      for (int p = 0; p < NumPorts; p++) begin
        if (flush.clear_valid[p]) resolve(p, flush.clear_handle[p]);
        if (flush_list[p].size() > 0) begin
          flush.clear_valid[p]  <= 1'b1;
          flush.clear_handle[p] <= flush_list[p].pop_front();
        end else begin
          flush.clear_valid[p] <= 1'b0;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue
    always @(posedge clk) begin
      int unsigned id;
      if (rst) begin
        deq[p].valid <= 1'b0;
      end else begin
        if (deq[p].valid && deq[p].ready) begin
          if (queue[p].size() > 0 && queue[p][0] == deq[p].handle) void'(queue[p].pop_front());
          id = handle_frame[deq[p].handle];
          if (frames[id].poisoned || !link_model[p]) begin
            resolve(p, deq[p].handle);
            expected_flushed[p]++;
          end else begin
            expect_rd[p].push_back(id);
          end
        end

        // A handle offered when the link fell is either taken by the reader,
        // which drops it, or flushed here, never both.
        if (!link_model[p]) begin
          while (queue[p].size() > 0) flush_list[p].push_back(queue[p].pop_front());
        end
        if (queue[p].size() > 0 && link_model[p] && !hold_port[p] && $urandom_range(
                0, 99
            ) < deq_rate) begin
          deq[p].valid  <= 1'b1;
          deq[p].handle <= queue[p][0];
          deq[p].tclass <= '0;
        end else begin
          deq[p].valid <= 1'b0;
        end
      end
    end
  end

  // READER STATE PEEKS
  function automatic int reader_next_state(int p);
    case (p)
      0: return int'(dut.g_reader[0].u_reader.next_state);
      1: return int'(dut.g_reader[1].u_reader.next_state);
      2: return int'(dut.g_reader[2].u_reader.next_state);
      default: return int'(dut.g_reader[3].u_reader.next_state);
    endcase
  endfunction

  function automatic cell_t reader_next_handle(int p);
    case (p)
      0: return dut.g_reader[0].u_reader.next_handle;
      1: return dut.g_reader[1].u_reader.next_handle;
      2: return dut.g_reader[2].u_reader.next_handle;
      default: return dut.g_reader[3].u_reader.next_handle;
    endcase
  endfunction

  function automatic int reader_current_state(int p);
    case (p)
      0: return int'(dut.g_reader[0].u_reader.current_state);
      1: return int'(dut.g_reader[1].u_reader.current_state);
      2: return int'(dut.g_reader[2].u_reader.current_state);
      default: return int'(dut.g_reader[3].u_reader.current_state);
    endcase
  endfunction

  function automatic int reader_current_line(int p);
    case (p)
      0: return int'(dut.g_reader[0].u_reader.current_line);
      1: return int'(dut.g_reader[1].u_reader.current_line);
      2: return int'(dut.g_reader[2].u_reader.current_line);
      default: return int'(dut.g_reader[3].u_reader.current_line);
    endcase
  endfunction

  function automatic cell_t reader_current_handle(int p);
    case (p)
      0: return dut.g_reader[0].u_reader.current_handle;
      1: return dut.g_reader[1].u_reader.current_handle;
      2: return dut.g_reader[2].u_reader.current_handle;
      default: return dut.g_reader[3].u_reader.current_handle;
    endcase
  endfunction

  // EDITOR MODEL
  int unsigned delivered[NumPorts];
  int unsigned error_frames = 0;
  int unsigned line_injected[line_addr_t];  // words with two flipped bits, by line
  bit stall_editors = 1'b0;

  int unsigned editor_word[NumPorts];
  int unsigned down_words[NumPorts];

  // Spacing of frame starts on a port whose queue never ran dry in between.
  longint unsigned last_start[NumPorts];
  longint unsigned spacing_sum[NumPorts];
  int unsigned spacing_count[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_editor
    always @(posedge clk) begin
      int unsigned id;
      cell_t handle;
      int unsigned words;
      int unsigned line;
      line_addr_t address;
      logic [7:0] expected;
      if (rst) begin
        rd[p].ready <= 1'b0;
        editor_word[p] = 0;
      end else begin
        // Like the editor, the model takes and discards words while the link is down.
        if (rd[p].valid && rd[p].ready && !link_model[p]) begin
          down_words[p]++;
        end else if (rd[p].valid && rd[p].ready) begin
          if (expect_rd[p].size() == 0) begin
            fail($sformatf("port %0d: word with no frame expected", p));
          end else begin
            id = expect_rd[p][0];
            words = (frames[id].length + 7) / 8;
            if (rd[p].first) begin
              if (last_start[p] != 0 && queue[p].size() > 0) begin
                spacing_sum[p] += cycle - last_start[p];
                spacing_count[p]++;
              end
              last_start[p] = (queue[p].size() > 0) ? cycle : 0;
            end
            if (rd[p].first != (editor_word[p] == 0)) begin
              fail($sformatf("port %0d frame %0d: first flag at word %0d", p, id, editor_word[p]));
            end
            if (editor_word[p] == 0 && rd[p].desc != frames[id].desc) begin
              fail($sformatf("port %0d frame %0d: descriptor", p, id));
            end
            if (rd[p].error) begin
              line = editor_word[p] / 4;
              address = {frames[id].cells[line/8], LineInCellW'(line % 8)};
              if (!line_injected.exists(address) || !line_injected[address][editor_word[p]%4]) begin
                fail(
                    $sformatf(
                    "port %0d frame %0d: error at word %0d without injection", p, id, editor_word[p]
                    ));
              end
              if (!rd[p].last) fail($sformatf("port %0d frame %0d: error without last", p, id));
            end else begin
              for (int b = 0; b < rd[p].bytes; b++) begin
                expected = frame_byte(id, editor_word[p] * 8 + b);
                if (rd[p].data[b*8+:8] !== expected) begin
                  fail($sformatf(
                       "port %0d frame %0d: byte %0d is %h, expected %h",
                       p,
                       id,
                       editor_word[p] * 8 + b,
                       rd[p].data[b*8+:8],
                       expected
                       ));
                  break;
                end
              end
              if (rd[p].last != (editor_word[p] == words - 1)) begin
                fail($sformatf("port %0d frame %0d: last flag at word %0d", p, id, editor_word[p]));
              end
              if (rd[p].last && rd[p].bytes != BytesW'(frames[id].length - 8 * (words - 1))) begin
                fail($sformatf("port %0d frame %0d: last word bytes", p, id));
              end
            end
            editor_word[p]++;
            if (rd[p].last) begin
              if (rd[p].error) error_frames++;
              else delivered[p]++;
              void'(expect_rd[p].pop_front());
              resolve_id(p, id);
              editor_word[p] = 0;
            end
          end
        end
        rd[p].ready <= !link_model[p] || (!stall_editors && $urandom_range(0, 99) < rd_ready_rate);
      end
    end
  end

  // LINK MODEL
  // Links change on the falling edge, away from the handshakes that the models
  // sample on the rising edge.
  int unsigned link_down_cycles[NumPorts];

  always @(negedge clk) begin
    if (rst) begin
      link_model = '1;
      link.up = '1;
      link.good = '1;
      for (int p = 0; p < NumPorts; p++) link_down_cycles[p] = 0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!link_model[p]) begin
          if (link_down_cycles[p] > 0) begin
            link_down_cycles[p]--;
          end else begin
            link_model[p] = 1'b1;
          end
        end else if (link_drops != 0 && traffic_on && !hold_port[p] && $urandom_range(
                0, 9999
            ) < link_drops) begin
          // The queue is flushed and every frame the reader holds is lost.
          link_model[p] = 1'b0;
          link_down_cycles[p] = $urandom_range(1, 60);
          expected_flushed[p] += expect_rd[p].size();
          while (expect_rd[p].size() > 0) resolve_id(p, expect_rd[p].pop_front());
          editor_word[p] = 0;
        end
      end
      link.up   = link_model;
      link.good = link_model;
    end
  end

  // NEXT-POINTER RECOVERY
  int unsigned recoveries_done = 0;

  // The queue side takes no hand-over from the moment it gives up the port's
  // queues until the acknowledge, so handles already owed to the port wait
  // inside the unit while its owed bits are cleared.
  task automatic recover(int p);
    cell_t lost;
    hold_port[p] = 1'b1;
    enq_block = 1'b1;
    repeat ($urandom_range(1, 200)) @(posedge clk);
    while (queue[p].size() > 0) begin
      lost = queue[p].pop_front();
      resolve(p, lost);
    end
    flush.recover_req[p] <= 1'b1;
    @(posedge clk);
    while (!flush.recover_ack[p]) @(posedge clk);
    flush.recover_req[p] <= 1'b0;
    @(posedge clk);
    enq_block = 1'b0;
    hold_port[p] = 1'b0;
    recoveries_done++;
  endtask

  // ERROR INJECTION
  int unsigned buf_singles_done = 0;
  int unsigned buf_doubles_done = 0;
  int unsigned desc_singles_done = 0;
  int unsigned desc_doubles_done = 0;
  int unsigned expected_orphans = 0;

  task automatic inject_once(mem_e mem, bit double_bit);
    inject.mem <= mem;
    inject.double_bit <= double_bit;
    if (mem == MEM_BUFFER) begin
      inject.bit_a <= InjectBitW'($urandom_range(0, 63));
      inject.bit_b <= InjectBitW'($urandom_range(64, 71));
    end else begin
      inject.bit_a <= InjectBitW'($urandom_range(0, 80));
      inject.bit_b <= InjectBitW'($urandom_range(81, secded_code_w(DescW) - 1));
    end
    inject.armed <= 1'b1;
    @(posedge clk);
    while (!inject.consumed[mem]) @(posedge clk);
    inject.armed <= 1'b0;
    @(posedge clk);
  endtask

  // Watch which line or handle took the injected bits.
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.u_calendar.w1_valid) begin
        if (dut.u_calendar.inject_now && inject.double_bit) begin
          line_injected[dut.u_calendar.w1_addr] = 1;  // word 0
        end else if (line_injected.exists(dut.u_calendar.w1_addr)) begin
          line_injected.delete(dut.u_calendar.w1_addr);
        end
      end
      if (dut.u_desc.inject_now && inject.double_bit) begin
        int unsigned id;
        id = handle_frame[dut.u_desc.write_handle];
        frames[id].poisoned = 1'b1;
        expected_orphans += frames[id].num_cells - 1;
      end
    end
  end

  // DESCRIPTOR FLIP UNDER A READER
  // Two bits of the stored descriptor flip while one reader has just started a
  // long frame with a good copy. That reader finishes the frame; every port that reads the
  // descriptor later drops the frame, and the audit recovers its cells.
  int unsigned live_flips_done = 0;

  function automatic bit reader_fetching(cell_t handle);
    for (int p = 0; p < NumPorts; p++) begin
      if ((reader_next_state(
              p
          ) == 1 || reader_next_state(
              p
          ) == 2) && reader_next_handle(
              p
          ) == handle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic flip_live_descriptor();
    cell_t handle;
    int unsigned id;
    bit found;
    found = 1'b0;
    while (!found) begin
      @(negedge clk);
      for (int p = 0; p < NumPorts && !found; p++) begin
        if (reader_current_state(p) == 1) begin
          handle = reader_current_handle(p);
          if (handle_frame.exists(handle) && !reader_fetching(handle)) begin
            id = handle_frame[handle];
            found = !frames[id].poisoned && frames[id].num_cells >= 4 &&
                reader_current_line(p) <= 2;
          end
        end
      end
    end
    dut.u_desc.u_ram.memory[handle][3] = !dut.u_desc.u_ram.memory[handle][3];
    dut.u_desc.u_ram.memory[handle][40] = !dut.u_desc.u_ram.memory[handle][40];
    frames[id].poisoned = 1'b1;
    expected_orphans += frames[id].num_cells - 1;
    live_flips_done++;
  endtask

  // BUFFER FLIP IN ANY WORD
  // The injection port reaches word 0 of a line only, so the other words of a
  // line are hit directly in the memory, in a frame no reader has started.
  int unsigned buf_flip_singles = 0;
  bit flipped_frame[int unsigned];
  int unsigned buf_flip_doubles = 0;

  function automatic bit reader_holds(cell_t handle);
    for (int p = 0; p < NumPorts; p++) begin
      if (reader_next_state(p) != 0 && reader_next_handle(p) == handle) return 1'b1;
      if (reader_current_state(p) != 0 && reader_current_handle(p) == handle) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic flip_buffer_word();
    int unsigned id;
    int unsigned word;
    int unsigned line;
    int unsigned bit_a;
    int unsigned bit_b;
    bit two;
    bit found;
    line_addr_t address;
    found = 1'b0;
    while (!found) begin
      int unsigned eligible[$];
      @(negedge clk);
      eligible.delete();
      foreach (frames[i]) begin
        if (frames[i].committed && frames[i].claim != '0 && !flipped_frame.exists(
                i
            ) && !reader_holds(
                frames[i].handle
            )) begin
          eligible.push_back(i);
        end
      end
      if (eligible.size() > 0) begin
        id = eligible[$urandom_range(0, eligible.size()-1)];
        flipped_frame[id] = 1'b1;
        found = 1'b1;
      end
    end
    word = $urandom_range(0, (frames[id].length + 7) / 8 - 1);
    line = word / 4;
    address = {frames[id].cells[line/8], LineInCellW'(line % 8)};
    two = $urandom_range(0, 1);
    bit_a = (word % 4) * EccWordW + $urandom_range(0, 63);
    dut.u_calendar.u_ram.memory[address][bit_a] = !dut.u_calendar.u_ram.memory[address][bit_a];
    if (two) begin
      bit_b = (word % 4) * EccWordW + 64 + $urandom_range(0, 7);
      dut.u_calendar.u_ram.memory[address][bit_b] = !dut.u_calendar.u_ram.memory[address][bit_b];
      if (!line_injected.exists(address)) line_injected[address] = 0;
      line_injected[address][word%4] = 1'b1;
      buf_flip_doubles++;
    end else begin
      buf_flip_singles++;
    end
  endtask

  // Cells the audit frees must belong to no frame the testbench still needs.
  always @(posedge clk) begin
    if (!rst && dut.u_alloc.reclaim_valid) begin
      for (int b = 0; b < 32; b++) begin
        if (dut.u_alloc.reclaim_bits[b] && cell_user.exists(
                cell_t'(dut.u_alloc.reclaim_word * 32 + b)
            )) begin
          fail($sformatf(
               "audit freed cell %0d of frame %0d",
               dut.u_alloc.reclaim_word * 32 + b,
               cell_user[cell_t'(dut.u_alloc.reclaim_word*32+b)]
               ));
        end
      end
    end
  end

  // CORE RESET IN MID-TRAFFIC
  // Everything in flight is lost. The book-keeping is cleared on the falling
  // edge, after the last handshakes before the reset have been taken.
  int unsigned resets_done = 0;

  task automatic core_reset();
    rst <= 1'b1;
    @(negedge clk);
    frames.delete();
    handle_frame.delete();
    cell_user.delete();
    commit_queue.delete();
    commit_ready_cycle.delete();
    commit_busy = 1'b0;
    line_injected.delete();
    for (int p = 0; p < NumPorts; p++) begin
      source_order[p].delete();
      source_busy[p] = 1'b0;
      queue[p].delete();
      flush_list[p].delete();
      expect_rd[p].delete();
      editor_word[p] = 0;
    end
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst <= 1'b0;
    resets_done++;
  endtask

  // EVENT COUNTS
  int unsigned count_no_buffer[NumPorts];
  int unsigned count_buf_corrected = 0;
  int unsigned count_buf_uncorrectable = 0;
  int unsigned count_desc_corrected = 0;
  int unsigned count_desc_uncorrectable = 0;
  int unsigned count_reclaimed = 0;
  int unsigned count_irq_buf = 0;
  int unsigned count_irq_desc = 0;
  int unsigned count_irq_audit = 0;
  int unsigned count_flushed[NumPorts];
  int unsigned count_other = 0;
  int unsigned errors_seen = 0;
  localparam int BoxBase = NumPorts * MibPerPort;

  always @(posedge clk) begin
    if (!rst) begin
      logic [MibCount-1:0] known;
      known = '0;
      for (int p = 0; p < NumPorts; p++) begin
        known[p*MibPerPort+int'(MIB_NO_BUFFER)] = 1'b1;
        count_no_buffer[p] += events.inc[p*MibPerPort+int'(MIB_NO_BUFFER)];
        known[p*MibPerPort+int'(MIB_FLUSHED)] = 1'b1;
        count_flushed[p] += events.inc[p*MibPerPort+int'(MIB_FLUSHED)];
      end
      known[BoxBase+int'(MIB_BUF_CORRECTED)] = 1'b1;
      known[BoxBase+int'(MIB_BUF_UNCORRECTABLE)] = 1'b1;
      known[BoxBase+int'(MIB_DESC_CORRECTED)] = 1'b1;
      known[BoxBase+int'(MIB_DESC_UNCORRECTABLE)] = 1'b1;
      known[BoxBase+int'(MIB_AUDIT_RECLAIMED)] = 1'b1;
      count_buf_corrected += events.inc[BoxBase+int'(MIB_BUF_CORRECTED)];
      count_buf_uncorrectable += events.inc[BoxBase+int'(MIB_BUF_UNCORRECTABLE)];
      count_desc_corrected += events.inc[BoxBase+int'(MIB_DESC_CORRECTED)];
      count_desc_uncorrectable += events.inc[BoxBase+int'(MIB_DESC_UNCORRECTABLE)];
      count_reclaimed += events.inc[BoxBase+int'(MIB_AUDIT_RECLAIMED)];
      count_irq_buf += events.irq[IRQ_BUF_UNCORRECTABLE];
      count_irq_desc += events.irq[IRQ_DESC_UNCORRECTABLE];
      count_irq_audit += events.irq[IRQ_AUDIT_RECLAIMED];
      if ((events.inc & ~known) != '0) count_other++;
      if ((events.irq & ~(NumIrqs'(1) << IRQ_BUF_UNCORRECTABLE)
           & ~(NumIrqs'(1) << IRQ_DESC_UNCORRECTABLE) & ~(NumIrqs'(1) << IRQ_AUDIT_RECLAIMED))
          != '0) begin
        count_other++;
      end
      if (status.buf_error_valid) errors_seen++;
      if (status.free_cells + status.alloc_cells != cell_count_t'(NumCells)) begin
        fail("free and allocated cells do not add up");
      end
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  // SEQUENCE
  function automatic int unsigned arg(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic bit drained();
    if (frames_started < num_frames) return 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (source_busy[p] || queue[p].size() > 0 || expect_rd[p].size() > 0) return 1'b0;
      if (flush_list[p].size() > 0) return 1'b0;
    end
    return (commit_queue.size() == 0) && !commit_busy && !rec.valid && !enq.valid;
  endfunction

  initial begin
    num_frames = arg("frames", 2000);
    source_rate = arg("source_rate", 60);
    rec_ready_rate = arg("rec_ready", 80);
    commit_rate = arg("commit_rate", 70);
    enq_ready_rate = arg("enq_ready", 80);
    deq_rate = arg("deq_rate", 80);
    rd_ready_rate = arg("rd_ready", 80);
    drop_rate = arg("drop_rate", 5);
    zero_owed_rate = arg("zero_owed", 5);
    small_frames = arg("small", 0);
    dual_lan = arg("dual_lan", 0);
    link_drops = arg("link_drops", 0);
    recoveries = arg("recoveries", 0);
    resets = arg("resets", 0);
    live_flips = arg("live_flips", 0);
    buf_flips = arg("buf_flips", 0);
    stall_cycles = arg("stall", 0);
    buf_single = arg("buf_single", 0);
    buf_double = arg("buf_double", 0);
    desc_single = arg("desc_single", 0);
    desc_double = arg("desc_double", 0);
    audit_interval = arg("audit", 0);
    watchdog_cycles = arg("watchdog", 2000000);
    fixed_length = arg("fixed_length", 0);
    oversize_rate = arg("oversize", 0);
    only_port = arg("only_port", 0);

    cfg.cfg = '0;
    cfg.cfg.audit_interval = audit_interval;
    inject.armed = 1'b0;
    inject.mem = MEM_BUFFER;
    inject.bit_a = '0;
    inject.bit_b = '0;
    inject.double_bit = 1'b0;
    flush.recover_req = '0;
    flush.clear_handle = '0;
    for (int p = 0; p < NumPorts; p++) hold_port[p] = 1'b0;

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    fork
      begin : stimulus
        // Exhaustion: the editors stop until the buffer runs out of cells.
        if (stall_cycles != 0) begin
          repeat (500) @(posedge clk);
          stall_editors = 1'b1;
          repeat (stall_cycles) @(posedge clk);
          if (status.free_cells > cell_count_t'(NumCells / 8)) begin
            fail($sformatf("buffer not exhausted by the stall, %0d cells free", status.free_cells));
          end
          stall_editors = 1'b0;
        end
      end
      begin : errors_in
        repeat (300) @(posedge clk);
        for (int i = 0; i < buf_single; i++) begin
          repeat ($urandom_range(50, 400)) @(posedge clk);
          inject_once(MEM_BUFFER, 1'b0);
          buf_singles_done++;
        end
        for (int i = 0; i < buf_double; i++) begin
          repeat ($urandom_range(50, 400)) @(posedge clk);
          inject_once(MEM_BUFFER, 1'b1);
          buf_doubles_done++;
        end
        for (int i = 0; i < desc_single; i++) begin
          repeat ($urandom_range(50, 400)) @(posedge clk);
          inject_once(MEM_DESCRIPTOR, 1'b0);
          desc_singles_done++;
        end
        for (int i = 0; i < desc_double; i++) begin
          repeat ($urandom_range(50, 400)) @(posedge clk);
          inject_once(MEM_DESCRIPTOR, 1'b1);
          desc_doubles_done++;
        end
      end
      begin : resets_in
        for (int i = 0; i < resets; i++) begin
          repeat ($urandom_range(2000, 8000)) @(posedge clk);
          core_reset();
        end
      end
      begin : buffer_flips_in
        for (int i = 0; i < buf_flips; i++) begin
          repeat ($urandom_range(200, 1500)) @(posedge clk);
          flip_buffer_word();
        end
      end
      begin : flips_in
        for (int i = 0; i < live_flips; i++) begin
          repeat ($urandom_range(500, 3000)) @(posedge clk);
          flip_live_descriptor();
        end
      end
      begin : recovery
        for (int i = 0; i < recoveries; i++) begin
          repeat ($urandom_range(200, 1500)) @(posedge clk);
          recover($urandom_range(0, NumPorts - 1));
        end
      end
    join

    // Let the traffic finish and the buffer empty.
    while (!drained()) @(posedge clk);
    traffic_on = 1'b0;
    repeat (200) @(posedge clk);
    if (audit_interval != 0) begin
      // Two full sweeps after the last frame, so that every orphan is found.
      repeat (2) begin
        wait (dut.u_audit.sweeping);
        wait (!dut.u_audit.sweeping);
      end
      repeat (NumCells * 2) @(posedge clk);
    end

    // END CHECKS
    if (status.free_cells != cell_count_t'(NumCells) || status.alloc_cells != '0) begin
      fail($sformatf(
           "%0d cells free and %0d allocated after the traffic",
           status.free_cells,
           status.alloc_cells
           ));
    end
    if (cell_user.size() != 0) begin
      fail($sformatf("%0d cells still claimed by unfinished frames", cell_user.size()));
    end
    foreach (frames[id]) begin
      if (frames[id].committed && frames[id].open != '0) begin
        fail($sformatf("frame %0d never reached ports %b", id, frames[id].open));
      end
    end
    for (int s = 0; s < NumPorts; s++) begin
      while (source_order[s].size() > 0) begin
        if (!frames[source_order[s][0]].drop
            && frames[source_order[s][0]].length <= MaxCellsPerFrame * CellBytes) begin
          expected_no_buffer[s]++;
        end
        void'(source_order[s].pop_front());
      end
      // A reset loses frames whose no-buffer count was raised but not yet
      // matched, so the count is compared only in runs without one.
      if (resets == 0 && count_no_buffer[s] != expected_no_buffer[s]) begin
        fail($sformatf(
             "source %0d: %0d no-buffer drops counted, %0d expected",
             s,
             count_no_buffer[s],
             expected_no_buffer[s]
             ));
      end
    end
    // Frames given up by a reader are counted here, one per handle it took and
    // did not finish, whether poisoned or cut by a link drop.
    for (int p = 0; p < NumPorts; p++) begin
      if (resets == 0 && live_flips == 0 && count_flushed[p] != expected_flushed[p]) begin
        fail($sformatf(
             "port %0d: %0d frames counted as given up, %0d expected",
             p,
             count_flushed[p],
             expected_flushed[p]
             ));
      end
    end
    if (count_other != 0) fail("events raised that this unit does not own");
    if (link_drops == 0) begin
      if (count_buf_uncorrectable != error_frames || count_irq_buf != error_frames
          || errors_seen != error_frames) begin
        fail($sformatf(
             "%0d uncorrectable words counted, %0d frames ended in error",
             count_buf_uncorrectable,
             error_frames
             ));
      end
    end
    if (buf_single != 0 && link_drops == 0 && count_buf_corrected == 0) begin
      fail("no corrected buffer word counted");
    end
    if (buf_flip_doubles != 0 && link_drops == 0 && error_frames < buf_flip_doubles) begin
      fail($sformatf(
           "%0d frames ended in error after %0d double-bit flips", error_frames, buf_flip_doubles));
    end
    if (buf_flip_singles != 0 && link_drops == 0 && count_buf_corrected < buf_flip_singles) begin
      fail($sformatf(
           "%0d corrected words counted after %0d single-bit flips",
           count_buf_corrected,
           buf_flip_singles
           ));
    end
    if (buf_double != 0 && link_drops == 0 && error_frames == 0) begin
      fail("no frame ended in error after double-bit buffer injections");
    end
    // A reset can wipe an injected descriptor before anyone reads it, so the
    // descriptor and audit counts are compared only in runs without one.
    if (resets == 0 && (count_desc_uncorrectable != desc_doubles_done + live_flips_done
        || count_irq_desc != desc_doubles_done + live_flips_done)) begin
      fail($sformatf(
           "%0d uncorrectable descriptors counted, %0d injected",
           count_desc_uncorrectable,
           desc_doubles_done
           ));
    end
    // Every descriptor is read at least once, by its release, and a corrected
    // one is written back, so each single-bit error counts once however often
    // its descriptor is read.
    if (resets == 0 && count_desc_corrected != desc_singles_done) begin
      fail($sformatf(
           "%0d corrected descriptors counted, %0d injected", count_desc_corrected, desc_singles_done
           ));
    end
    if (resets == 0 && count_reclaimed != expected_orphans) begin
      fail($sformatf(
           "audit reclaimed %0d cells, %0d orphans expected", count_reclaimed, expected_orphans));
    end
    if (resets == 0 && (expected_orphans != 0) != (count_irq_audit != 0)) begin
      fail("audit interrupt");
    end

    // A 64-byte frame with preamble and gap takes 84 byte times at 10 Gb/s,
    // 38.6 core cycles, so a reader of back-to-back minimum frames must start
    // one at least that often.
    if (only_port != 0 && fixed_length != 0) begin
      real spacing;
      if (spacing_count[only_port-1] < 100) begin
        fail($sformatf("only %0d back-to-back frames measured", spacing_count[only_port-1]));
      end else begin
        spacing = real'(spacing_sum[only_port-1]) / real'(spacing_count[only_port-1]);
        $display("BNL_MEASURE bufmgr_frame_spacing_cycles length=%0d port=%0d value=%0.2f",
                 fixed_length, only_port - 1, spacing);
        if (fixed_length <= 60 && spacing > 38.6) begin
          fail($sformatf("minimum frames leave every %0.2f cycles, above line rate", spacing));
        end
      end
    end

    $display("bufmgr: %0d frames started, %0d records, %0d commits, %0d enqueues", frames_started,
             records_seen, commits_done, enq_seen);
    $display("bufmgr: delivered %0d %0d %0d %0d, %0d in error, %0d recoveries, %0d reclaimed",
             delivered[0], delivered[1], delivered[2], delivered[3], error_frames, recoveries_done,
             count_reclaimed);
    $display("bufmgr: no-buffer %0d %0d %0d %0d, corrected buffer %0d, descriptor %0d",
             count_no_buffer[0], count_no_buffer[1], count_no_buffer[2], count_no_buffer[3],
             count_buf_corrected, count_desc_corrected);
    $display("bufmgr: given up %0d %0d %0d %0d", count_flushed[0], count_flushed[1],
             count_flushed[2], count_flushed[3]);
    $display(
        "bufmgr: %0d core resets, %0d descriptor and %0d buffer flips, %0d words taken on down links",
        resets_done, live_flips_done, buf_flip_singles + buf_flip_doubles,
        down_words[0] + down_words[1] + down_words[2] + down_words[3]);
    if (errors == 0) $display("BNL_TEST_PASS");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
