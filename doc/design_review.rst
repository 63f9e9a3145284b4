Design review
=============

Before the RTL was written, the plan was worked through concrete cases
(operations that meet on the same state, full queues, errors and resets in
mid-operation) and its budgets were recomputed. Each row is a case that
broke the plan, with the fix now in the architecture and interface notes and
the test or run that covers it. The named tests are in the repository, and
their results are those of the regression, not of this table. A part marked
"not yet written" has no test yet, and its row is not closed.

Rows from DR-23 on were found after the RTL was written, while top-level
tests were written from the interface note.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Cells waiting in the allocator's prefetch FIFO are named by no
       descriptor, so the leak audit frees them. One cell is then given to
       two frames and the victim leaves with a valid FCS.
     - high
     - An uncommitted-cell bitmap covers the prefetch FIFO, line writers,
       records in flight and the release pipeline, and the audit marks it.
     - ``bufmgr_audit_light``, ``bufmgr_audit_heavy``, and the formal jobs
       ``bnl_bufmgr_audit.sby`` and ``bnl_bufmgr_cells.sby`` (no reclaim of
       an uncommitted or live cell, proved without a bound on 4 cells).
       ``top_ecc_descriptor_single`` runs the audit back to back through a
       whole top-level test under traffic on every port and a descriptor
       error, and requires every frame intact and nothing reclaimed.
       ``top_audit_traffic`` runs it every 2,000 cycles through random
       traffic on all four ports, and ``top_ecc_descriptor`` every 20,000
       cycles. No test forces a sweep into the exact cycles of a pick, a
       drop or a commit, which the proof and the unit tests cover.
   * - DR-2
     - A DAN restarts its sequence from 30,000 to 0. Both copies are out of
       window, the highest stays, and every frame is delivered twice for
       about 26,000 frames.
     - high
     - The window follows a restart after four agreeing out-of-window
       frames (see DR-14). The copies of those frames are still discarded
       through the drop table, because their numbers come from the node's
       highest and the restart rule of DR-41, not from the window.
     - ``tables_decide_restart``, ``tables_decide_straddle``, and
       ``prp_discard.m`` (a restart, with losses on either or both LANs).
       ``top_seq_restart`` restarts while copies of the previous sequence
       are still in flight, outside the restart limit, and fails (see Known
       issues).
   * - DR-3
     - The interlink's lowest class is full when copy A arrives. A inserts,
       is refused by admission, and copy B later hits and is discarded, so
       the frame is lost.
     - medium
     - Admission precedes the drop-table write-back. A copy that no
       destination admits does not insert.
     - ``top_admission_first_copy``, ``tables_decide_congestion``, and
       ``decision_pipe.m``
   * - DR-4
     - A 64-byte trailered frame leaves the interlink as a 58-byte runt, and
       a 1,525-byte untrailered LAN frame leaves it above 1,522 bytes.
     - high
     - Pad to 60 bytes after trailer removal, and pad in MAC transmit. The
       extra six bytes are allowed only with a valid trailer.
     - ``top_small_trailered``, ``top_lan_length``, ``top_max_vlan``
   * - DR-5
     - Two readers of one interlink frame finish two cycles apart, both read
       a count of 2 and write 1, and the cells are never freed.
     - high
     - Owed mask in flops, one bit per port, each port clearing its own bit.
     - ``bufmgr_dual_lan_release``
   * - DR-6
     - An uncorrectable next pointer strands the rest of its queue forever.
       An uncorrectable descriptor lets the audit free a handle another LAN
       still owes, which is reused, and the new frame is sent in its place.
     - high
     - Next-pointer recovery empties the port's queues and clears its owed
       bits. A bad descriptor poisons the handle, and the audit keeps every
       live handle's own cell.
     - ``bufmgr_recovery``, ``bufmgr_descriptor_ecc``,
       ``top_ecc_next_pointer``, ``top_ecc_descriptor``
   * - DR-7
     - A two-cycle core reset falls between port clock edges, and stale
       ingress words are taken for a new frame. A long port reset jumps a
       Gray pointer by several bits.
     - high
     - Reset handshake on every crossing, both sides inactive until both
       are clear, and the port configuration resent.
     - ``top_reset_core_short``, ``top_reset_lan_a``,
       ``top_reset_lan_b_short``, ``top_reset_interlink``,
       ``top_reset_interlink_short``, ``mac_resets``, ``mac_reset_burst``,
       ``mac_jitter_resets``
   * - DR-8
     - A core reset after beat 40 of a host frame makes beat 41 a new frame,
       and an accepted AXI4-Lite write never gets its response.
     - high
     - A separate bus-interface reset keeps the adapters' state. Open
       packets are drained or closed with an error and pending accesses get
       SLVERR.
     - ``top_reset_core_host``, ``top_reset_core``
   * - DR-9
     - Software steps the clock by 10 ms while a Sync waits in a queue, and
       its correction gains 10 ms.
     - medium
     - Residence uses T, which is never stepped. Time of day is T plus an
       offset.
     - ``top_ptp_residence`` (a 10 ms step while a Sync waits in its
       queue)
   * - DR-10
     - Start-of-frame capture one register late on receive and the
       correction two registers before the pins on transmit add about
       19 ns of error.
     - high
     - Capture in the first register behind the pins, compensate every
       fixed depth, and add per-port latency registers.
     - ``top_ptp_residence`` (every LAN and interlink pair, both start
       lanes, latency registers set), ``mac_ptp``
   * - DR-11
     - The time counter adds 64 to 80 bits in one feedback cycle, about
       twice the 32-bit budget at 575 MHz.
     - medium
     - 32-bit parts with registered carries, read through matching delays.
     - ``make synth``, which meets 575 MHz by the synthesis layout estimate
   * - DR-12
     - A fast source wraps its sequence within the forget time, and a new
       copy hits the stale entry of the earlier wrap and is lost.
     - high
     - Drop keys carry an 8-bit wrap count from the node stage.
     - ``top_seq_wrap`` (one wrap with loss on LAN B), ``top_fast_wrap``
       (20 wraps within the forget time), ``tables_decide_wraparound``, and
       ``top_seq_wrap_twice`` in the long list
   * - DR-13
     - With one hash, about one insert in eight at the skew target finds its
       set full and evicts a live entry, which is then delivered twice.
     - high
     - Four banks with independent hashes, inserting where most ways are
       free.
     - ``top_skew_line_rate`` (4,000 frames of skew, zero evictions
       required), ``top_skew_random``, ``tables_engine_full_sets``, and
       ``top_skew_full``
   * - DR-14
     - Window 8,192, LAN A 4,000 frames ahead. One late out-of-window copy
       moves the node's highest and wrap count, the next LAN A frame moves
       them back, and the 4,000 waiting LAN B copies miss and are delivered
       twice.
     - high
     - An out-of-window frame is delivered and counted without moving the
       highest or the wrap count, and still goes through the drop table. The
       node takes a new highest only after four agreeing out-of-window
       frames. Each receiving LAN keeps its own run, because with one shared
       run two LANs that are both out of window reset each other's run on
       every frame.
     - ``top_late_copy``, ``tables_decide_late_copy``,
       ``tables_decide_stray_copy``, ``tables_decide_both_out``, and the
       ``PlanResync`` and ``RunNumbering`` counterexamples of
       ``prp_discard.m``
   * - DR-15
     - A host reader is mid-frame when the descriptor flips. LAN A's read
       poisons the handle, the audit frees five of its cells, and the host
       reader sends data from reused cells.
     - high
     - Readers are not aborted. A reader that already holds a good copy of
       the descriptor finishes its frame, because aborting it would lose a
       protection frame that is intact in the buffer. The danger lies in the
       audit, so any sweep that meets an unreadable descriptor of a live
       handle frees nothing. Every uncorrectable descriptor read poisons the
       handle and is counted once, and the release of a poisoned handle
       frees only the handle's own cell, leaving the rest to a later sweep.
       A poisoned handle owed by a port that never drains therefore holds
       back reclaiming until it is released.
     - ``bufmgr_live_descriptor_flip``. ``top_ecc_descriptor`` covers in
       part, as its poisoned frame waits in the queues and is not being
       read.
   * - DR-16
     - Next-pointer recovery runs between an enqueue setting the owed mask
       and linking the handle, or meets the reader's prefetched handle, and
       a released handle is left in a queue.
     - high
     - The queue side takes no enqueue from the moment it gives up the
       port's queues until the buffer manager acknowledges the recovery, and
       forwarding holds every hand-over until the port is idle again. The
       handles in the hand-over FIFO, the reader's current and prefetched
       handles and a handle popped in that cycle keep their owed bits.
       Handles already taken are handed back and counted as flushed.
     - ``bufmgr_recovery``. ``top_ecc_next_pointer`` covers in part, as it
       recovers under enqueue traffic but does not force an enqueue into
       the exact cycles of the hand-over.
   * - DR-17
     - A bus-interface reset alone, mid-frame, leaves the core's open
       inbound frame open, and the next host frame is appended to it.
     - high
     - The core is told of the bus reset. It drops the open inbound frame,
       discards the rest of the outbound one and cancels pending responses
       before the interfaces are ready again.
     - ``top_reset_bus``, ``top_reset_bus_host``
   * - DR-18
     - After a core reset the send counters restart at 0, and the far box
       discards the new frames as same-LAN repeats for up to the forget
       time.
     - high
     - The box and proxy send counters survive a core reset in a
       SECDED-protected store that core reset does not clear.
     - ``tables_decide_reset_proxy`` (core reset alone in mid-traffic, the
       proxy and box counters continue). The proxy table and the box counter
       clear only when ``rst_core`` and ``rst_bus`` are asserted together.
   * - DR-19
     - A crossing FIFO side is reset again during the tail of its previous
       reset handshake. It takes a stale acknowledge, resumes early and is
       cleared again, and the reader takes a stale word.
     - high
     - An acknowledge counts only once it has been seen low since the
       reset, or after a hold of 18 core or 5 port cycles. Each side keeps
       its published pointer through its own reset and clears it only when
       the far side is seen to ignore it.
     - ``cdc_fifo_fast_write``, ``cdc_fifo_fast_read``,
       ``cdc_fifo_near_equal``, ``cdc_fifo_core_pair`` and their four
       ``cdc_fifo_jitter_*`` forms
   * - DR-20
     - A record waits in the set interlock on an older write to its node
       set, and its own inputs stay unchanged while that write leaves the
       recent window. The conflict function read the window as a module
       variable from a continuous assignment, so the netlist releases the
       record at once, while a simulator that wakes the assignment only on
       its arguments can hold it, or release it on a stale window.
     - high
     - The window is an argument of the conflict function. ``make elab``
       fails on this warning and on every other one after which simulation
       and the netlist can differ (``tools/README.rst``).
     - ``tables_decide_interlock_window`` and ``make elab``. The test also
       passes without the fix, because the team simulator wakes the
       assignment when the window changes. The proof of unique keys
       (``bnl_hash_table.sby``) reads the interlock as synthesis does and
       holds with the window of each table.
   * - DR-21
     - One node's records pass the decision pipeline only once per 14
       cycles, because a record waits for the write-back of an older one on
       the same set, against one record per two cycles planned. One DAN's
       64-byte frames at line rate on both LANs, whose copies can end in the
       same cycle, one SAN at line rate on the interlink and the host in
       every arbiter cycle left give that load, and no top-level test offered
       it. If the records back up, the ingress FIFOs overflow and LAN frames
       are lost.
     - high
     - None needed at this load. With the copies of the two LANs passing
       through a whole frame period against each other, the pipeline takes
       11.9 records per 100 core cycles, all the arbiter passes, with no
       ingress overflow and nothing lost. The host rate, 4.1 frames per 100
       core cycles, is set by the arbiter, not by the pipeline. It holds as
       well when the host sends as the interlink's SAN, so that one proxy
       entry takes one record every 15 cycles.
     - ``top_worst_rate``, ``top_worst_rate_shared``,
       ``tables_decide_rate_one_node``
   * - DR-22
     - LAN B's link drops in mid-frame while both LANs run at line rate with
       skew, stays down for thousands of frames and returns in mid-stream,
       with interlink traffic throughout. The cut frame must be dropped and
       counted, the frames queued for LAN B flushed and their cells released,
       and no duplicate may reach the interlink after the return. The
       existing test failed LAN B only between drained bursts.
     - high
     - None needed. The testbench's XGMII driver now drops a link in
       mid-frame, loses the frames due while it is down and brings it back in
       mid-stream, and the box met every check with either LAN failing: no
       frame lost or duplicated at the interlink, the cut frame counted as
       truncated, a frame that started inside the fault window counted as
       disabled, and every frame the failed LAN did not send counted.
     - ``top_lan_b_fail_live``, ``top_lan_a_fail_live``, ``top_lan_b_dead``
   * - DR-23
     - LAN A receives local fault while it sends a 1,502-byte frame. The
       interface note said only that the frame ends "at that point" with a
       stomped FCS, so neither where the cut falls, nor what follows the
       FCS, nor whether the rest is sent again when the link returns could
       be checked at the pins.
     - medium
     - The interface note gives the bytes on the wire: the leading bytes
       unchanged, the inverted CRC of those bytes, a terminate at most 16
       port cycles after the fourth fault sequence, then remote fault. The
       rest is dropped, and the queue is flushed.
     - ``top_egress_link_drop``, ``top_egress_remote_fault``
   * - DR-24
     - The interlink sends 64-byte frames at line rate in PCP 0, 3 and 6,
       so each LAN gets 90 byte times of work for every 84 that arrive. At
       the reset scheduling only the top class is strict, and three loaded
       classes with weight 1 get a third of the LAN each. Classes 3 and 6
       are each offered 36% of it, so their queues grow and are refused at
       their thresholds, and drops do not fall in the lowest class alone.
       With the reset boundary, ``top_oversubscribed`` saw class 3 and 6
       frames wait 206 frame times.
     - medium
     - The interface note states when an oversubscribed LAN drops from its
       lowest loaded class alone: every loaded class above it strict, or
       given a round-robin share that covers its load.
     - ``top_oversubscribed``, with every LAN class strict
   * - DR-25
     - Only the table and buffer testbenches ran outside the default sizes,
       so no test saw the whole box with a small drop table. With 1,024
       drop entries, LAN A 2,048 frames ahead and both LANs then sending at
       line rate, the second deliveries of evicted entries took the
       interlink past its line rate, and 870 copies were refused by the
       interlink's class 0. The top-level model had counted them as
       discarded duplicates, so its counter check failed although the box
       kept every rule.
     - low
     - The top-level tests run on the min and max builds as well, each
       build picked by the name of its test folder. The testbench and the
       model take the sizes from the build's package. The model checks the
       discards counted plus the second deliveries against the copies it
       discards, and the skew test stops LAN A before LAN B sends.
     - ``top_min_*`` and ``top_max_*`` (``dv/top_min``, ``dv/top_max``),
       among them ``top_min_skew_evict`` and ``top_min_oversubscribed``
   * - DR-26
     - A descriptor with one flipped bit is corrected on each read but never
       repaired, so it is counted by every reader, the release and every
       sweep, and a second flip in the same word makes it uncorrectable. A
       plain write-back would race the commit: a read in flight returns the
       old frame's descriptor after its handle was released and committed
       again, and writing it back would bring the old frame back.
     - medium
     - A corrected descriptor is written back through the table's port after
       the commit write and ahead of the reads, which wait while it is
       pending. A commit write to the same handle cancels the write-back,
       and a read that saw its handle rewritten after it was granted is not
       written back. Reads of the handle already in flight are not counted
       again. A release or a sweep that reads the handle around the
       write-back gets the same descriptor either way, corrected on the way
       or already clean, so only the commit can race it. The bound checker
       requires each write-back to carry the descriptor last committed for
       its handle and no handle to count again once written back.
     - ``bufmgr_descriptor_ecc``, ``bufmgr_descriptor_single`` and
       ``top_ecc_descriptor_single`` (one count per flipped bit, not one per
       read), and ``bufmgr_descriptor_writeback``, which lines corrected
       reads up with commit writes of other handles and of their own.
   * - DR-27
     - The register block is checked only through the traffic tests. No
       stimulus within the specified clocks fills an ingress FIFO, so a
       receive overflow that is never counted goes unseen (planted fault
       M03), and reset values, access types, strobes, refused addresses and
       the shadow are not checked at all.
     - medium
     - Register tests at the top level with the register table written from
       the register note, and a testbench plusarg that runs the core clock
       below its rate to overflow the LAN FIFOs. The tests found unaligned
       addresses answered as the aligned register. The register block now
       answers an address with either low bit set with SLVERR, and such a
       write changes nothing.
     - ``top_regs_access``, ``top_regs_shadow``, ``top_regs_same_cycle``,
       ``top_regs_counters``, ``top_regs_rx_overflow``,
       ``top_regs_unaligned``
   * - DR-28
     - ``top_seq_wrap_twice`` left out 5% of the LAN B copies, so LAN B ran
       ahead of LAN A by up to 7,000 frames, and the interlink was offered
       the LAN B stream at line rate plus the late LAN A copies of the lost
       frames, about 105% of its line rate. Admission refused frames in the
       lowest class and the test counted them as losses.
     - low
     - A lost copy keeps its time on the wire as idle, so LAN B stays in
       step with LAN A and the interlink is offered one LAN's rate. Each loss
       still leaves its LAN A entry for the 400 ms forget time, and about
       7,000 of them fill the drop table, so the test allows evictions up to
       the number of losses, as the specification does, and still counts
       every extra delivery against them. It stays in the long list.
     - ``top_seq_wrap_twice`` (``make test-long``), ``top_seq_wrap``
   * - DR-29
     - The planted faults cover seven of the eleven units. The port MAC, the
       ingress arbiter and parser, the timestamp unit and the proxy node
       table have none, and the register block's share is kept out of CI
       while M03 survives, so a weak test of those units goes unnoticed.
     - medium
     - Eight rows drawn by the same script in those units, two each, half in
       control logic. Every row of the table runs in ``make mutants-ci``.
       M33 and M36 survived at first with no test or proof, and are killed
       since, M36 by ``tsu_time_reference`` and M33 by the ingress
       arbiter's order assertion (DR-46).
     - ``make mutants``, ``dv/mutants/run.py --rows M36``,
       ``dv/mutants/run.py --rows M33``
   * - DR-30
     - The hashed-table engine carries all 16 decoded ways, with their error
       and liveness flags, through every stage up to the result, although
       after the target choice only the target bank's four ways are read
       (for the result and the write-back). On the place-and-route build
       this costs about 4,600 registers over the three tables.
     - low
     - The target bank's ways and flags are selected as the target is
       registered, and the last stage holds four ways instead of 16. The
       keys of all 16 ways stay in the two stages between the compare and
       the target choice, because the write-back rewrites the whole line of
       the target bank and the bank is known only at the target choice.
       ``make synth-pnr`` gave 128,993 registers (481,247 cells, 12 ps to
       spare) before and 124,419 registers (473,051 cells, 8 ps to spare)
       after.
     - The engine and decision tests, unchanged (``tables_engine_*``,
       ``tables_decide_*``), and the unbounded proof of unique keys
       (``bnl_hash_table.sby``), whose invariants check the four ways held
       after the target choice against the RAM
   * - DR-31
     - A node's last-seen times on both LANs are five ticks old and
       ``NODE_FORGET`` is 1. The interface note has the scrubber remove the
       entry within a pass, but it is still valid after ten passes. A proxy
       entry aged the same way is treated as expired.
     - medium
     - A node entry written through table access took the present tick as
       its age stamp, whatever last-seen times it carried. It now takes the
       later of its two last-seen times, modulo 2\ :sup:`16` ticks, as the
       drop and proxy tables take their written times. The rule is stated
       in the interface note under the node stage.
     - ``top_node_forget``, which writes the old times through table access
       because one tick is 16.777 ms
   * - DR-32
     - LAN A or the interlink is disabled while it is 500 bytes into a
       received frame. The frame is counted in ``RX_FRAMES`` as received,
       yet it goes no further and no drop counter counts it. From LAN A its
       LAN B copy is delivered in its place, but the interlink frame is sent
       on neither LAN.
     - medium
     - The ingress arbiter gated the ports with their usable state, which
       includes the enable, so it closed the open frame with an error word
       and discarded the frames still in the port FIFO. It now follows the
       link state alone and leaves the enable to the MAC, which applies it
       at frame starts and counts its drops. A frame that the MAC has passed
       and counted is carried through.
     - ``top_port_disable_receive``
   * - DR-33
     - The host port is disabled while the host sends. Packets that arrive
       on ``s_axis`` while ``LAN_STATUS`` shows the host port not usable are
       sent on both LANs and counted as received, where they must be
       dropped and counted in ``RX_DISABLED``.
     - medium
     - The host input adapter samples the host port enable at the first beat
       of each packet. A packet that starts while the port is disabled is
       discarded to ``tlast`` and counted in ``RX_DISABLED`` of port 3.
     - ``top_port_disable_host``
   * - DR-34
     - Both copies of a frame meet at zero skew. A's drop-table write is due
       13 cycles after its read, and B reads 10 cycles after A, relying on
       the bypass. If a stall downstream (a full hand-over to the buffer
       manager) held A's commit, and the drop write waited for the commit,
       B would read before the write, miss, and be delivered a second time.
     - high
     - None needed. The slot pipeline has no enable, so every write-back
       lands a fixed number of cycles after its read. The commit queue holds
       every record in flight, and a record is taken only with a free place,
       so commit back-pressure stops new records at issue. The architecture
       note now states the rule.
     - ``tables_decide_commit_stall_pairs`` (both copies of 400 frames back
       to back, the commit ready one cycle in ten, every LAN B copy
       discarded as a duplicate)
   * - DR-35
     - An entry stamped at its write-back and a younger bypassed read that
       takes its age reference at the read. A time step between them gives
       an age of 65,535, so the fresh entry counts as expired and a
       duplicate is delivered.
     - high
     - None needed. The stamp is the time in the cycle before the write, and
       the age reference is taken in the key-compare cycle, which for a
       bypassed read is the write cycle or later. The architecture note now
       states the order.
     - ``tables_engine_age_tick`` (time steps on 30% of cycles and every
       write stamped with the current time, 434 bypassed hits across a time
       step, and no entry stamped after the compare that read it). A copy of
       the engine that takes the reference three cycles early fails it.
   * - DR-36
     - Host frames of 14 to 32 bytes fill one line, so the host can offer a
       record every 8 cycles. With one DAN at zero skew and a SAN that sends
       on the interlink and from the host, the pipeline needs one record per
       4.83 cycles, and the budget did not say where a backlog goes or what
       the scrubber gets.
     - medium
     - None in the RTL. The pipeline takes 18.1 records per 100 cycles of
       that mix against 20.7 offered, and the excess holds back the host,
       which still gets more than its guaranteed word cycle in eight. At the
       top level the host got 10.40 frames per 100 cycles, and no port frame
       overflowed or was lost. Scrubs use only slots with no record. The
       budget in the architecture note now gives these figures.
     - ``tables_decide_host_burst``, ``top_worst_rate_short_host``
   * - DR-37
     - The late bypass decoded the written line in the compare cycle, so
       SECDED decode, the way select and the 48-bit key compare shared one
       cycle, against the rule that decode has its own stage. ``make
       synth`` had its worst path there (node table, ``write_line`` to
       ``match_q``).
     - medium
     - The written ways are registered with the line, before encoding,
       with the flags and data the decoder would give for an armed
       injection. The select between the read and the written ways is
       registered with the write, and both sets of ways are compared and
       aged before it picks the results, so the stage holds one compare or
       subtract and a multiplexer. ``make synth`` met 1,739 ps with 47 ps to
       spare before (470,274 cells, 107,060 registers) and 38 ps after
       (458,667 cells, 108,572 registers), its latest path now the drop
       table's 16-bit age subtract, which the synthesis tool builds as a
       ripple chain to save area.
     - ``make synth``, and the checker's comparison of the bypassed ways
       with a decode of the written line in every engine and decision test
       (``tables_engine_same_set`` bypasses 3,992 operations with
       injections)
   * - DR-38
     - An operation finds an uncorrectable entry, counts it and invalidates
       it. A younger operation read the bad line from the RAM before that
       write, but takes the written line through the bypass. The note did
       not say whether it counts the error again or reports it to software.
     - low
     - None needed in the RTL. Errors are counted by the write-back that
       rewrites the line, and the younger operation sees only the written
       line. The interface note now says so.
     - ``tables_engine_same_set``, ``tables_engine_ecc`` (counts checked
       against the model, write-back by write-back)
   * - DR-39
     - The first insert to a set after a core reset, with a younger read of
       the set through the bypass. If the read's clear set flag masked the
       forwarded line, the younger operation would miss the new entry.
     - low
     - None needed. The set flag gates only the RAM output, and both bypass
       paths take the written line whole. The architecture note now states
       the rule.
     - ``tables_engine_first_insert`` (the table cleared before each of 40
       rounds, 394 bypassed hits on a set's first write). A copy of the
       engine whose near bypass obeys the flag fails it.
   * - DR-40
     - The host holds ``m_axis_tready`` low with a frame offered, and
       software disables the host port. The port's usable state also gated
       the reader, so the offered frame was cut, ended with the error flag
       and counted both as flushed and as stomped, where a disabled port
       must finish the frame it is sending. A LAN port disabled in
       mid-frame was cut the same way.
     - medium
     - The link state carries two masks: usable (enabled, out of reset,
       link good) for taking new frames, and good (out of reset, link good)
       for cutting a frame already loaded. A disabled port finishes its
       frame, and only a link loss or a port reset cuts it.
     - ``top_regs_flush_held_host``, ``top_port_disable_lan``,
       ``top_port_disable_lan_b``, ``top_port_disable_interlink``
   * - DR-41
     - With ``SEQ_WINDOW`` at 1, a jump of half the space and alternate
       losses on both LANs, no resynchronization run agrees. Each frame is
       numbered from the other LAN's run, an in-window frame ends both runs,
       and copy B of 65,534 is numbered from the stale highest a wrap apart
       from copy A and is delivered twice, uncounted.
     - high
     - Every frame is numbered from the node's highest, now the modular
       maximum of the numbers seen, which both LANs move alike. The window
       and the runs move a separate window base and change no number. A
       restart whose first frames lie on both sides of the far side of the
       highest is caught by keeping each LAN's latest frame behind the
       highest and numbering from it the other LAN's frame that lies just
       behind it. The skew limit now counts runs lost on both LANs (narrowed
       to late copies in DR-50).
     - ``tables_decide_both_lose``, ``tables_decide_both_lose_random``,
       ``tables_decide_straddle``, and ``prp_discard.m`` at windows of 1
       and 2 with losses on both LANs and a restart
   * - DR-42
     - Two descriptors are read with one flipped bit each while commit
       writes hold the table's port. Only one write-back could wait, so the
       second correction was counted but not written back, and its next
       read corrected and counted the same bit again.
     - low
     - Corrections wait in a four-entry queue until they are written back.
       Reads are held while any write-back waits and while a single-bit
       error is at the response, so at most four corrections can follow one
       another. The bound checker fails a correction that finds the queue
       full or a handle counted twice between commit writes.
     - ``bufmgr_descriptor_writeback`` (a write-back behind commit writes,
       six corrections at once, a stale correction, two reads of one handle
       and a cancelled write-back), ``bufmgr_descriptor_single``
   * - DR-43
     - A recovery, a flush or a reader clears an owed bit while the commit
       sets another. Each request's handle was decoded to every cell of
       every mask and carried through the four-port OR to the release flags
       in the same cycle, so the enqueue FIFO's handles reached the release
       backlog through fan-outs of 70 to 90. ``make synth`` missed 1,739 ps
       there by 211 ps (ideal clocks), and ``make pnr`` missed it at WC by
       50.7 ps.
     - high
     - Every set and clear, and the handles a recovery keeps, are registered
       as two one-hot halves of the handle and reach the masks one cycle
       later, in order, so a cell is selected by one AND2. Each port still
       clears only its own bit, and a frame is released once its last bit
       clears. A committed handle counts as live while its set waits, and
       the recovery acknowledges after its clear.
     - The ``bufmgr`` tests, the top-level release and recovery tests,
       ``bnl_bufmgr_cells.sby`` with invariants for the request register,
       ``make synth`` (no buffer-manager endpoint among the 20 worst) and
       ``make pnr`` (see DR-44)
   * - DR-44
     - With the owed masks pipelined, the layout of the buffer manager still
       missed WC setup by 5.6 ps on one path, from the reset input to the
       writers' room output. The ready and valid gates that hold the
       handshakes off in reset hung at the far end of the reset buffer tree
       of every register in the unit, and a path through the unit gets only
       the 20% of the period that the port budgets leave.
     - medium
     - The registers are reset from a registered copy of the reset input.
       The input drives only that copy, the handshake gates and the
       registers of the event and status outputs. The handshakes are held
       off while either is asserted, one cycle longer than before, and the
       status outputs show their reset values for as long.
     - ``bufmgr_core_reset``, the ``bufmgr`` tests, ``top_reset_core``,
       ``top_reset_core_short`` (a reset of one cycle), ``top_reset_core_host``,
       ``top_seq_core_reset`` and ``make pnr``
   * - DR-45
     - One-line host frames sent as the interlink's SAN, with the three
       ports at line rate, offer 20.7 records per 100 core cycles, and the
       decision pipeline takes 18.1 of that mix. The host's records could
       take every place of the four-place record queue at any phase of the
       streams, so a port's last line waited on the queue while its ingress
       FIFO filled. Only one alignment had been run, and nothing bounded the
       FIFO.
     - high
     - The ingress arbiter holds the host channel while the record queue
       holds two or more records (``records_high`` on the word interface),
       so the host only takes the record rate that the ports leave. The
       interface note states the rule, the port FIFO bound and the take
       rate that the bound needs from the decision pipeline.
     - ``bnl_ingress_bound.sby`` (order proved without a bound, FIFO bound
       checked to 40 cycles only), ``ingress_bound_random``,
       ``ingress_bound_late_takes``, ``top_worst_rate_short_host`` (9.52
       host frames per 100 core cycles, no overflow), ``top_host_phase``
       (no overflow at any phase, 9.66 host frames per 100 core cycles).
   * - DR-46
     - The interface note left the order in which the arbiter serves the
       port FIFOs free, although the FIFO bound rests on it. A fault that
       served them in a fixed order (planted fault M33) passed every test.
     - medium
     - The interface note states round robin from the port served last,
       and that a waiting port is served before any other port twice. The
       arbiter's checker tracks the last port from the grants and asserts
       the order and the waiting bound.
     - ``a_port_order`` and ``a_port_wait`` in every top-level test, and
       the ``order`` task of ``bnl_ingress_bound.sby``. M33 is killed by
       ``top_lan_to_interlink``.
   * - DR-47
     - ``SEQ_WINDOW`` at 32,767 or above made the restart bound of
       32,768 - ``SEQ_WINDOW`` zero or negative, so the restart rule never
       fired and the skew limit vanished. At a window of 65,535 a node that
       goes quiet after 1,000 and restarts at 33,763, with LAN A losing the
       first eight frames and LAN B 100 frames behind, had LAN A's frames
       numbered wrap 255 and LAN B's wrap 0, and 52 frames reached the
       interlink twice, uncounted. Any window above 28,768 also took the skew
       limit below the 4,000 frames required.
     - high
     - The restart bound is a fixed 16,384, a quarter of the space
       (``RestartBound``), and the window no longer enters the numbering or
       its limits.
     - ``tables_decide_quiet_restart`` (fails on the earlier rule with 93
       checks, passes now), ``make model`` with ``prp_discard`` at windows
       of 1, 2 and 7
   * - DR-48
     - The skew limit's clause on the other LAN's latest frame ruled out an
       ordinary single-LAN failure. With LAN B dead after frame 999 at the
       reset window, LAN A's 17,383 already broke it, 1.1 ms into the
       failure of a full-rate node, although the rule numbers such traffic
       correctly.
     - high
     - Only a late copy is bounded, to less than 16,384 frames behind the
       newest frame received. A LAN that stops delivering is within the
       limits for any length of time.
     - ``make model``, in which a LAN can lose any run of frames, and
       ``top_lan_b_dead`` (600 frames). No test keeps one LAN dead for more
       than 16,384 frames.
   * - DR-49
     - A relearned node starts its wrap count at 0 while its drop entries
       can still be live, after a node eviction, an uncorrectable node entry
       or a ``NODE_FORGET`` below ``DROP_FORGET``. For a full-rate node with
       LAN B dead whose entry is lost 3.5 wraps in, the relearned (0, 32,768)
       matches its own entry from wrap 0, and the frames after it are
       discarded as repeats until the old entries age.
     - high
     - Each frame is stamped with the drop-table tick at the node stage, in
       pipeline order, and a node entry keeps its learn time. A lookup hits
       only entries stamped from the learn time on. A live older entry with
       the same MAC and sequence number, of any wrap count, is replaced by
       the next insert and counted as a drop eviction when it came from the
       other LAN, since its frame's late copy is then delivered again. A
       loss in the tick of the learn moves the learn time to the next tick.
       The learn time fills the node way's code word to 256 bits, and
       ``DROP_FORGET`` is limited to 15,872 ticks so that it cannot wrap.
     - ``tables_decide_relearn_lan_b_dead`` (100 unique frames discarded on
       the earlier RTL), ``tables_decide_relearn_late_copy`` (50 copies
       delivered twice and not counted on the earlier RTL),
       ``tables_decide_relearn_same_tick``, ``tables_decide_relearn_fast_time``,
       ``tables_decide_learn_held`` and ``top_relearn``. The discard model
       has no relearn.
   * - DR-50
     - Runs lost on both LANs counted in full against the skew limit, which
       ruled out plain two-LAN outages that the rule numbers correctly. The
       rule does fail when such a run and the lag of copies still in flight
       add up to half the space. At a window of 1, frames 1,001 to 33,760
       lost on both LANs and LAN B's copies of 990 to 1,000 after LAN A's
       33,761 are numbered a wrap apart, where a bare key delivers each
       once.
     - medium
     - A run lost on both LANs counts only through the lag of a late copy
       across it, and a run alone is bounded at 32,768 frames. The failing
       case is outside the late-copy limit and is listed under Known issues.
     - ``make model``, ``tables_decide_both_lose``,
       ``tables_decide_both_lose_random``. No test drives the failing case.
   * - DR-51
     - With the registers reset from a local copy, the layout of the buffer
       manager still missed WC setup by 12.4 ps (31.4 ps in all), from the
       audit interval input through the 32-bit compare with the countdown.
       The input arrives after 40% of the period, which leaves too little
       for the compare and the countdown's load select.
     - medium
     - The audit registers the interval before any compare or add. In the
       wait, a countdown at or above the registered interval is set one
       below it, which is the plain decrement while the interval holds and
       gives a shorter interval the same countdown as before. A finished
       sweep loads all ones, so the first wait cycle takes the interval. A
       change from or to zero reaches the audit one cycle later than the
       rest of a commit, as the interface note states.
     - The ``bufmgr`` tests with ``a_sweep_spacing``, ``top_audit_traffic``,
       ``top_lan_b_fail_live_audit``, ``top_commit_pending``,
       ``bnl_bufmgr_audit.sby`` and ``make pnr`` (WC setup met by 20.0 ps)
   * - DR-52
     - The flat layout of the decision pipeline missed WC setup by 34.2 ps
       (total 71.3 ps), from the configuration input (bit 1 of
       ``SEQ_WINDOW``) through the node stage's window add. The input
       arrives at 40% of the period, and the add and compare behind it do
       not fit in the rest.
     - medium
     - The unit registers ``BOX_MAC``, ``SCRUB_ENABLE``, ``SEQ_WINDOW`` and
       the three forget times once at its input. A commit reaches the
       decision one cycle later, which the register-bus rule allows because
       a record is issued several cycles after its last word enters the box.
     - The ``tables`` tests and the top-level commit, window, forget and
       table tests. No test commits one of these fields in the cycles around
       a frame's arrival. ``make pnr`` run ``decide`` of this RTL stopped
       at router DRC violations before its timing report (see Known issues).
   * - DR-53
     - The allocator's free and allocated cell counts and its prefetch count
       added the line writers' cell pop in the same adders as the returned
       and reclaimed cells. The pop is settled only at the end of the drain
       decision (the drained line's first flag, the cell request and the
       take), so ``make synth`` missed 1,739 ps there by 486 ps (ideal
       clocks) on the full-size build.
     - high
     - The counts add the returned and reclaimed cells from registers, once
       as they are and once with the pop taken off, and the pop only picks
       one of the two sums. The small FIFOs count the same way. The counts
       stay exact and change in the same cycle as before, so the interface
       note and the checkers are unchanged.
     - The ``bufmgr`` tests, ``top_worst_rate``, ``top_worst_rate_shared``,
       ``top_worst_rate_short_host``, ``top_oversubscribed``,
       ``top_lan_to_interlink``, ``top_lan_b_fail_live``,
       ``bnl_bufmgr_cells.sby`` and ``bnl_bufmgr_audit.sby`` (the count
       invariants), ``make synth`` (no buffer-manager endpoint among the 20
       worst), ``make pnr`` of the unit at 64 KiB (WC setup met by 18.9 ps)
       and ``make eq`` of that layout
   * - DR-54
     - While a LAN is oversubscribed, its reader, editor and egress FIFOs
       hold seven frames taken from its queues and not yet sent whole, and
       ten with 20-byte host frames. The interface note allowed four, and
       the refusal range of ``top_oversubscribed`` was derived from four.
       That figure was not worked out from the depths. The reader alone
       holds three frames of 60 bytes (one prefetched, one being read and
       one whose last line waits in its two-line output FIFO), and from the
       sequencer to the MAC 27 words hold the last words of three more.
     - medium
     - The design is unchanged. The interface note gives the bound worked
       out from the depth of every stage from the reader's handshake to the
       pins, with each frame at its smallest size in that stage: 8 frames
       on a LAN and 9 on the interlink while no stored frame is shorter
       than 49 bytes, and up to 12 and 13 with 14-byte host frames. The
       test model takes the note's formula for the refusal range and the
       wait bound of ``top_oversubscribed``. The checker asserts the bound
       in every top-level test, for the shortest frame written to the
       buffer so far.
     - ``a_frames_past_queues`` in every top-level test, with the count
       reaching one below the bound in ``top_line_rate`` (7 of 8) and
       ``top_worst_rate_short_host`` (10 of 11).
       ``top_oversubscribed``, whose copy with the old plusarg,
       ``top_oversubscribed_past_queues``, was removed
   * - DR-55
     - A one-cycle core reset comes right after the decision pipeline has
       queued a commit that the buffer manager has not taken. The buffer
       manager holds ready low in reset, the commit queue still shows valid
       in the reset cycle and is empty in the next, so an offer vanishes
       untaken. The same held for the supervision engine's table request
       and frame output and for the management block's host stream and
       table request. ``top_seq_core_reset`` found it in the decision
       pipeline once a change of the testbench moved its stimulus, and the
       others were then found by reading.
     - medium
     - Every handshake source holds its valid off while its reset is
       asserted, as the buffer manager, the forwarding unit and the editor
       already did. A hold assertion now watches the management block's
       table request as well.
     - ``tables_decide_reset_queued``, ``sup_reset_offers``,
       ``mgmt_reset_host_offer``, ``mgmt_reset_table_offer`` (each failed
       before the fix), ``top_seq_core_reset``
   * - DR-56
     - A one-cycle ``rst_bus`` arrives while the host holds ``m_axis_tready``
       low on the third beat of a frame and a read and a write response wait.
       The block registers the reset, so its bus logic is in reset in the
       next cycle, but the three valids still show the old beat and
       responses in that cycle. The host, already out of reset, takes them.
       Its next packet is 8 bytes of the cut frame joined to the next frame
       with the error flag clear, and it gets responses to requests made
       before the reset.
     - high
     - ``m_axis_tvalid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are gated
       by the registered bus reset, as the ready outputs already were. A
       bound assertion holds every bus valid low in that cycle.
     - ``top_reset_bus_one_cycle`` (resets of 1, 2 and 4 cycles),
       ``mgmt_bus_reset_stale``, ``mgmt_bus_reset_stale_long`` (each failed
       before the fix), ``mgmt_core_reset_waiting``
   * - DR-57
     - After a core reset, with weights 2 and 1 for classes 0 and 1 below
       the strict boundary, LAN A sends six queued short frames as classes
       1 0 0 1 0 1. The round-robin pointer reset to class 0 with no turn
       left, which the choice read as class 0 having had its turn.
     - low
     - The pointer resets to the top class, so the first round starts at
       the lowest ready class below the boundary. A bound assertion checks
       the first weighted pick after every reset.
     - ``top_wrr_first_round``, ``fwd_first_round``, ``fwd_reset_sweep`` and
       ``fwd_reset_sweep_classes2`` to ``_classes7`` (each failed before the
       fix)
   * - DR-58
     - A partner sends local-fault and then remote-fault sequences. The MAC's
       fault state steps from 01 to 10 in one port cycle, and link up, formed
       by a compare of both bits, can pulse. It went straight into the core's
       synchronizer, which can take one cycle of link up on a LAN that never
       came up, raising two link interrupts and admitting a frame that is
       then flushed.
     - medium
     - Link up is registered in the port domain before it crosses. Every
       other synchronizer input was traced in the RTL and in a synthesized
       port netlist to a flop of the sending domain.
     - Simulation cannot show the pulse. The routed LAN port netlist of
       ``make pnr`` was read at the link synchronizer (its first flop takes
       the port register and its own reset through one NOR2), ``make eq`` of
       both port layouts, the ``mac`` unit tests, ``top_egress_link_drop``,
       ``top_egress_remote_fault``, ``top_lan_b_fail_live``
   * - DR-59
     - The egress write pointer steps on four consecutive core edges. Each
       crossing path was held to one period of the receiving clock, 6.4 ns
       into a port clock, so bit 0 can arrive 5 ns after bits 1 and 2. A
       port edge then samples a mix of two steps that reads as a count never
       written, and the MAC sends a stale word under a good FCS.
     - high
     - Every crossing path is held to half a core period, so the bits of one
       step arrive within one core period of each other with the sending
       clock's skew included.
     - ``make pnr`` of both port units, whose sign-off reports the crossing
       paths of each corner and direction against the limit

HSR modes
---------

The plan of the HSR modes was reviewed before its RTL was written, by reading
only the requirements, the plan and the interface and architecture notes of
the PRP block. Each row is a case that broke the plan, with the fix now in the
interface and architecture notes. The tests named here were written
alongside the RTL of the HSR modes, and every one of them passes in ``make
test`` on this tree. The ``make model`` runs named are those recorded in
``model/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR-1
     - Two ring nodes exchange 6 Gb/s of unicast each way, and the box lies
       on one arc between them. Each frame missed the drop table once and was
       delivered to port 2, which was offered about 12 Gb/s that no SAN
       wants. Its class queue stayed at threshold and SAN frames were
       refused.
     - medium
     - Port 2 gets a ring unicast only for a proxied SAN, or for a
       destination that neither the node table nor the proxy table knows.
       The frames held back are counted in ``MIB_THROUGH_UNICAST``. The destination
       lookups use the probe slot that each ring record takes in the
       decision pipeline.
     - ``top_hsr_through_unicast`` (line-rate unicast between two ring
       nodes beside SAN traffic, no SAN frame refused, the counter checked).
       At the unit, ``tables_decide_hsr_directed`` (each destination rule)
       and ``fwd_admit_modes`` (the destination masks).
   * - HR-2
     - Through unicasts and a broken ring leave entries that never gain
       their second port. With entries that hold both ports replaced first,
       these lived about 18 µs at full load (2.3 µs at 1,024 entries). A
       broadcast left on the ring by a source that no longer removed it
       returned after a 24 µs round trip, found no entry, and was delivered
       again on every lap. A healthy ring also counted evictions as fast as
       it carried through unicasts.
     - high
     - After invalid and expired ways, an insert replaces the oldest of its
       16 candidates whatever its mask, and the replacement is counted only
       when the victim is younger than ``RING_HOLD``. The interface note
       gives the mean entry life, which bounds the round trip up to which
       circulation is stopped. It also states that single entries can go
       well before the mean, and that ``RING_HOLD`` must stay below the
       entry life at the ring's load, or a healthy ring counts evictions.
     - ``top_hsr_circulation`` (a source that stops removing its frames at
       full load, each frame stopped within one lap, ``MIB_DROP_EVICTIONS``
       at 0 while the ring is healthy and loaded), and at the unit
       ``tables_decide_hsr_full_set`` (a full candidate set with chosen
       ages, the oldest replaced whatever its mask and counted only below
       ``RING_HOLD``). In ``make model``,
       ``hsr_ring`` passes, and ``hsr_ring_complete`` and
       ``hsr_ring_complete_nohold`` give the expected counterexamples of the
       earlier policy.
   * - HR-3
     - Port 2 is a PRP LAN in the coupling modes, yet its MAC still checked
       the interlink limit of 1,522 bytes. A PRP DAN's 1,524-byte frame with
       its trailer was dropped as oversize by both RedBoxes, so it never
       reached the ring.
     - high
     - In the coupling modes the MAC of port 2 checks ``MAX_LEN[0]``, and a
       port 2 frame above ``MAX_LEN[2]`` passes only with a valid trailer,
       as on a PRP LAN.
     - ``top_coupling_lengths`` (frames of 1,517 to 1,522 bytes before the
       trailer, in both directions), and at the unit ``ingress_parse_modes``
       (the length rule of port 2 in the coupling modes)
   * - HR-4
     - Host frames in the coupling modes left only on the ring, so the PRP
       network saw them only by way of the partner RedBox, and not at all
       once the partner failed. In the other direction the host got a PRP
       broadcast twice, once from port 2 and once from the ring through the
       partner, since port 2 frames bypassed the drop table.
     - high
     - Host frames and the box's PRP supervision frame go to port 2 as well,
       with a trailer that carries the box counter's number and this
       RedBox's LanId, while their ring copies keep net identifier 0.
       Trailered port 2 frames go through the node stage and the drop table
       with arrival bit 2, so the host takes each PRP frame once.
     - ``top_coupling_partner_down`` (the partner RedBox or LAN B down, host
       frames still reach the PRP side, and the host takes each PRP frame
       once). At the unit, ``tables_decide_hsr_directed`` (the third
       arrival bit, with the port 2 copy first and with the ring copy first)
       and ``fwd_admit_modes`` (coupling host frames to port 2). In
       ``make model``, ``hsr_coupling`` passes and
       ``hsr_coupling_lan`` gives the expected counterexample when port 2
       frames bypass the table.
   * - HR-5
     - A core reset alone returned ``BOX_MODE`` to PRP. Back in PRP mode the
       box stopped passing frames round the ring and gave the SANs both
       copies of every ring frame with the tag still in place. It could not
       be restored in one commit, because its ports were enabled.
     - medium
     - ``BOX_MODE`` and ``PRP_NET_ID`` survive a core reset alone and take
       their reset values only when ``rst_core`` and ``rst_bus`` are
       asserted together, as the proxy table does.
     - ``top_hsr_reset_core`` (HSR-SAN) and ``top_coupling_reset_core``
       (a coupling mode), each a core reset alone under ring traffic, with
       the box back in its mode, nothing lost beyond the reset window, and a
       register access in the first cycle after the reset. At the unit,
       ``mgmt_commit_rule`` (the mode across a core reset, a bus reset and
       both together).
   * - HR-6
     - In the coupling modes every PRP node that has sent is in the node
       table, learned from its trailered port 2 frames and from its ring
       copies through the partner RedBox. A ring unicast to such a node was
       taken for a through unicast under the HR-1 rule and held back from
       port 2, and the partner RedBox held it back from its LAN in the same
       way, so the frame reached the PRP node by no path. In
       ``top_coupling`` only 2 of 40 such unicasts per mode left on port 2.
       This case was found by the top-level coupling test, after the rows
       above.
     - high
     - The first fix switched the HR-1 rule off in the coupling modes, so
       that every first copy of a tagged ring unicast went to port 2 unless
       its destination was ``BOX_MAC`` or its net identifier equalled
       ``PRP_NET_ID``. Through unicasts between two ring nodes then reached
       port 2 and could oversubscribe it. Each node entry now carries a
       PRP-side mark, set by a port 2 frame with a valid trailer or a ring
       frame whose net identifier equals ``PRP_NET_ID``, and kept for the
       life of the entry. In the coupling modes a first copy of a ring
       unicast to an unmarked node is a through unicast as in HSR-SAN mode,
       and one to a marked node goes to port 2. The mark takes a bit freed
       from the kept-frame state, so the node word keeps its width.
     - ``top_coupling`` (every ring unicast to a PRP node leaves on port 2
       exactly once in both coupling modes, and the partner's copies of PRP
       unicasts count no through unicast). At the unit, ``fwd_admit_modes``
       (the port 2 masks of both coupling modes, with a unicast to a ring
       node kept off port 2), ``tables_decide_hsr_directed`` (ring,
       PRP-side, software-written and unknown destinations in both coupling
       modes) and ``tables_decide_hsr_random_prp_a`` and ``_prp_b``.
   * - HR-7
     - A RedBox of another make sends supervision frames for its SAN X from
       its own source MAC and numbers them from its own counter. The node
       stage keyed such a frame on X and numbered it from X's sequence
       state, so it moved X's highest number and wrap count, opened
       resynchronization runs and was counted out of window, while its drop
       key took the source MAC with X's wrap count. The two copies of X's
       next data frame could then take different wrap counts, and the two
       copies of the supervision frame too. A node numbering its own
       supervision frames from a counter apart from its data also had them
       taken for repeats of its data frames. The case was listed as a known
       issue of the HSR modes before the fix. In PRP mode a supervision
       frame from LAN A or B took no part in the drop table, so the host
       took both LAN copies of every one.
     - high
     - A supervision frame that takes part learns and refreshes its node but
       leaves the node's sequence state alone. Its drop key is its source
       MAC with the group bit set, its sequence number and wrap count 0,
       with no learn limit, so its copies resolve alike in any order and
       never meet a data frame's entry. Port 2 supervision frames in the
       coupling modes follow the same rule, so they meet their ring copies
       through the partner RedBox whatever the wrap counts of the nodes. In
       PRP mode a supervision frame from LAN A or B with a valid trailer
       takes part under the same rule, and its second copy is discarded and
       counted as a duplicate. Both copies still refresh the named node,
       because the node stage comes before the drop table. A supervision
       frame without a trailer takes no part, as before.
     - ``tables_decide_hsr_sup_other_source`` (HSR-SAN and both coupling
       modes), which failed before the fix with data frames delivered twice,
       X two wraps ahead, supervision frames of one node dropped as ring
       repeats and PRP supervision frames delivered twice.
       ``tables_decide_supervision`` (PRP mode, the same sources with X
       across a wrap and a window of 200), which failed before the PRP
       change with 60 of 156 second copies delivered, all of them
       supervision frames. ``top_sup_remote_redbox_prp`` and
       ``top_sup_remote_redbox_hsr`` (nine cases each of counter offset,
       window edge, wrap and lag under line-rate traffic), in which the
       host took both copies of every PRP supervision frame and the HSR
       node entries took the RedBox's counter before the fix.
