Design review
=============

Before the RTL was written, the plan was worked through concrete cases
(operations that meet on the same state, full queues, errors and resets in
mid-operation) and its budgets were recomputed. Each row is a case that
broke the plan, with the fix now in the architecture and interface notes and
the test or run that covers it. The named tests are in the repository, and
their results are those of the regression, not of this table. A part marked
"not yet written" has no test yet, and its row is not closed.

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
     - ``bufmgr_audit_light``, ``bufmgr_audit_heavy``, and the formal job
       ``bnl_bufmgr_audit.sby`` (no reclaim of an uncommitted or live cell,
       bounded at 20 cycles on 4 cells). ``top_ecc_descriptor`` covers in
       part, with the audit running every 20,000 cycles under traffic. A
       top-level test with the audit running throughout: not yet written.
   * - DR-2
     - A DAN restarts its sequence from 30,000 to 0. Both copies are out of
       window, the highest stays, and every frame is delivered twice for
       about 26,000 frames.
     - high
     - The node follows a restart after four agreeing out-of-window frames
       (see DR-14), and the copies of those frames are still discarded
       through the drop table.
     - ``top_seq_restart``, ``tables_decide_restart``. The protocol model
       ``prp_discard.m`` includes a restart, but its bounded run stopped at
       the time limit, so it covers in part.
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
     - the synthesis timing run at 575 MHz (not yet run)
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
       ``top_skew_full`` in the long list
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
   * - DR-27
     - The register block is checked only through the traffic tests. No
       stimulus within the specified clocks fills an ingress FIFO, so a
       receive overflow that is never counted goes unseen (planted fault
       M03), and reset values, access types, strobes, refused addresses and
       the shadow are not checked at all.
     - medium
     - Register tests at the top level with the register table written from
       the register note, and a testbench plusarg that runs the core clock
       below its rate to overflow the LAN FIFOs. Unaligned addresses are
       answered as the aligned register, against the register note, and that
       row is not closed.
     - ``top_regs_access``, ``top_regs_shadow``, ``top_regs_same_cycle``,
       ``top_regs_counters``, ``top_regs_rx_overflow``. ``top_regs_unaligned``
       fails (known issue).
   * - DR-29
     - The planted faults cover seven of the eleven units. The port MAC, the
       ingress arbiter and parser, the timestamp unit and the proxy node
       table have none, and the register block's share is kept out of CI
       while M03 survives, so a weak test of those units goes unnoticed.
     - medium
     - Eight rows drawn by the same script in those units, two each, half in
       control logic, and every row of the table in ``make mutants-ci``.
     - ``make mutants``
