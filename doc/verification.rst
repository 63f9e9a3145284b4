Verification plan
=================

The block is verified against the interface note by self-checking
simulation, at the top level and for its hardest units, backed by formal
proofs at small sizes, protocol models, line and branch coverage and planted
faults. Expected values come from one frame-level reference model written
from the interface note, or from an independent implementation such as a CRC
or a packet dissector, never from the RTL. Where the model and the RTL
disagree, the interface note decides which is fixed.

A test exists when its line is in a ``tests.list`` file, and ``make test``
runs every such line. The tests still planned are listed at the end of the
top-level section.

Testbench
---------

The top-level testbench ``bnl_tb`` is module based, with tasks and
bus-functional models, and is written to build in the team simulator and in
Verilator 5.052 (for coverage). It uses no UVM and no constrained
``randomize()``. Random choices come from ``$urandom`` on the seed given in
``tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Job
   * - XGMII driver and monitor, one each per port
     - The driver sends frames with lane-0 or lane-4 starts and gaps down to
       the minimum, and injects skew between the LANs, frame loss, byte
       corruption, link faults and link drops in mid-frame. The monitor
       checks preamble, gap and FCS of every transmitted frame and records
       the start edge of PTP frames.
   * - AXI4-Lite master
     - Reads and writes registers and checks every response. Background
       reads keep running across resets.
   * - AXI4-Stream source and sink
     - Send host frames with random ``tvalid`` gaps and receive with random
       ``tready`` backpressure.
   * - Reference model (``bnl_ref_model``)
     - Takes every frame offered at every port and predicts the frames at
       each egress port with their trailers and sequence numbers, and the
       counters, as the interface note states them. Where the note leaves an
       outcome free (frames caught by a reset, a copy refused by admission),
       the test marks the frame and the model accepts every allowed outcome.
   * - Scoreboards
     - One per egress port, inside the model. They compare what leaves with
       what was predicted, check order per source and class, and count losses
       and duplicates against the invariants.
   * - Packet files
     - Stimulus pcaps in ``dv/tests/cases`` are written by
       ``dv/scripts/gen_cases.py`` with the FCS from zlib's CRC-32. The
       testbench writes an egress pcap per port and test.
       ``dv/scripts/check_prp_pcap.py`` decodes them with tshark's PRP
       dissectors as an independent check of trailer and supervision fields.
       Only ``top_supervision_tshark`` calls it at present.

Every test prints ``BNL_TEST_PASS`` only when it has finished and every
check held, stops with ``$error`` or ``$fatal`` on a failure, and has a
cycle watchdog that calls ``$fatal``. Every top-level test runs with all
bound assertion checkers (``rtl/bnl_checkers.f``). Figures that a test
prints on a ``BNL_MEASURE`` line are collected by ``make test``.

Unit tests
----------

The hashed tables with the decision pipeline, the buffer manager, the MAC
with its crossing FIFO, and the SECDED codec have testbenches of their own.
Their tests are listed in ``dv/tables``, ``dv/bufmgr``, ``dv/mac`` and
``dv/common``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - Checks
   * - ``secded_flips``
     - Every single and double bit flip of the SECDED codec at several data
       widths.
   * - ``tables_engine_random``, ``tables_engine_full_sets``,
       ``tables_engine_ecc``, ``tables_engine_same_key``
     - The hashed-table engine against a model of its four banks: random
       lookups, inserts and removals, full candidate sets with replacement of
       the oldest, injected single and double-bit errors with scrubbing, and
       operations on one key in consecutive slots.
   * - ``tables_decide_random``, ``tables_decide_back_to_back``,
       ``tables_decide_congestion``, ``tables_decide_one_node``
     - The decision pipeline with all three tables against a behavioural
       model: random traffic, copies back to back with the commit stalled,
       admission refusing 30% of the copies, and one node at high skew.
   * - ``tables_decide_wraparound``, ``tables_decide_out_of_window``
     - Sequence wraparound from 65,000, and out-of-window frames with a
       window of 5 and skew of 30.
   * - ``tables_decide_restart``, ``tables_decide_late_copy``,
       ``tables_decide_stray_copy``, ``tables_decide_both_out``
     - Directed node-stage cases: a node restarting from 30,999 to 0, one
       late out-of-window copy, a stray late copy opening a run far behind,
       and both LANs out of window at once. The last three are the
       counterexamples of the discard model.
   * - ``tables_decide_table_access``, ``tables_decide_ecc_single``,
       ``tables_decide_ecc_double``
     - Management table operations among frame records, and injected single
       and double-bit errors in the tables.
   * - ``tables_decide_rate_many_nodes``, ``tables_decide_rate_one_node``
     - The record rate with 64 nodes and with one node, which must reach at
       least 25 and 7 records per 100 cycles.
   * - ``tables_decide_reset_lan``, ``tables_decide_reset_proxy``
     - A core reset in mid-traffic, with LAN records alone and with
       interlink and host records among them.
   * - ``tables_decide_smallest``, ``tables_decide_largest``
     - Random traffic and table access at the smallest and largest table
       sizes.
   * - ``tables_decide_wrong_lan``
     - 6% of the LAN copies carry the other LAN's LanId. Each node entry's
       wrong-LAN counts, read by table access, must equal the number of its
       wrong-LAN frames, and its size-mismatch count must stay 0.
   * - ``tables_decide_repair``
     - With scrubbing off, a node entry with one flipped bit placed in the
       bank 0 candidate set of a key held in bank 1. A search for the key
       must count the flip once, the entry must be written back before the
       next search, and a later scrub pass must find nothing.
   * - ``tables_decide_turns``
     - Management and supervision each keep a table read waiting. Neither
       may be served twice in a row while the other waits.
   * - ``tables_decide_write_after_search``
     - A supervision write into a free way as soon as a management search
       is answered. The searched entry must not change.
   * - ``bufmgr_random``, ``bufmgr_backpressure``, ``bufmgr_dual_lan_release``
     - The buffer manager with models of its sources, the decision pipeline,
       the queues and the editor: random traffic with oversize frames,
       backpressure on every handshake, and frames owed to both LANs
       released together.
   * - ``bufmgr_exhaustion``, ``bufmgr_link_drops``, ``bufmgr_recovery``
     - Buffer exhaustion while the egress models stop for 40,000 cycles,
       link drops, and 12 next-pointer recoveries.
   * - ``bufmgr_buffer_ecc``, ``bufmgr_buffer_flips``,
       ``bufmgr_descriptor_ecc``, ``bufmgr_live_descriptor_flip``
     - Single and double-bit errors in buffer words and descriptors, random
       buffer flips, and a descriptor flipped while its frame is read.
   * - ``bufmgr_audit_light``, ``bufmgr_audit_heavy``
     - The leak audit under light load, and running back to back under heavy
       load with link drops, recoveries and descriptor errors.
   * - ``bufmgr_core_reset``, ``bufmgr_random_start``, ``bufmgr_mixed_faults``
     - Core resets in mid-traffic, a run from a random initial state of the
       buffer manager's flops, and every fault kind in one run.
   * - ``bufmgr_size_64k``, ``bufmgr_size_512k``
     - The smallest and largest buffer builds.
   * - ``bufmgr_min_frame_rate``
     - Back-to-back 60-byte frames through one reader, against the line
       rate.
   * - ``mac_rx_align``, ``mac_rx_errors``, ``mac_rx_line_rate``,
       ``mac_rx_overflow``, ``mac_rx_congested``
     - Every start and terminate lane and the length limits, every receive
       error class, minimum frames with the smallest gaps, a full ingress
       FIFO, and a core that reads far slower than the line.
   * - ``mac_interlink_rx_align``, ``mac_interlink_rx_errors``
     - The same alignment and error checks with the interlink's length
       limit.
   * - ``mac_tx_basic``, ``mac_tx_line_rate``, ``mac_tx_errors``,
       ``mac_tx_pad_fault``
     - Transmit padding and casts, back-to-back frames with the gap
       measured, stomped frames, underruns and a disabled port, and short
       frames while the link fails.
   * - ``mac_faults``, ``mac_ptp``, ``mac_latency``
     - Local and remote faults with a link lost in mid-frame, the one-step
       correction with both start lanes, and the unloaded latency each way.
   * - ``mac_random``, ``mac_random_b``
     - Random lengths, alignments, gaps, errors and backpressure in both
       directions.
   * - ``mac_resets``, ``mac_resets_b``, ``mac_reset_burst``,
       ``mac_reset_burst_b``, ``mac_reset_uncounted``
     - Resets of each side in mid-traffic with a transfer in the first cycle
       after them, bursts of resets a few cycles apart, and frames cut by a
       core reset leaving no statistics record.
   * - ``mac_jitter_resets``, ``mac_jitter_reset_burst``,
       ``mac_jitter_random``
     - The reset and random tests with a synchronizer model whose first
       stage may resolve a cycle late.
   * - ``mac_random_start_resets``, ``mac_random_start_random``
     - The reset and random tests from a random initial state of the port's
       flops.
   * - ``cdc_fifo_fast_write``, ``cdc_fifo_fast_read``,
       ``cdc_fifo_near_equal``, ``cdc_fifo_core_pair``
     - The crossing FIFO alone under 2,000 random resets of either side at
       four clock ratios. No word may be lost, repeated or reordered within
       a writer epoch, and no word taken before a read-side clear may be
       read.
   * - ``cdc_fifo_jitter_*`` (four tests)
     - The same four ratios with the late-resolving synchronizer model.

Top-level tests
---------------

The top-level tests are listed in ``dv/top/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``top_lan_to_interlink``, ``top_interlink_to_lans``
     - Traffic through MACs, buffer, discard and editor in each direction,
       every frame accounted for by the model.
   * - ``top_skew``
     - Skew with either LAN leading, copies that end in consecutive core
       cycles, and a lossy LAN.
   * - ``top_skew_line_rate``, ``top_skew_random``
     - Both LANs at line rate with 4,000 frames of skew (64-byte frames),
       and 64 to 1,522-byte frames with a skew of 300. No frame lost, no
       duplicate and no drop-table eviction allowed.
   * - ``top_lan_b_dead``
     - LAN B failing under traffic with remote fault sent back, then
       returning, with every returning copy discarded.
   * - ``top_no_trailer``
     - Frames without a valid trailer, size mismatches and wrong-LAN frames.
   * - ``top_seq_wrap``, ``top_seq_restart``, ``top_late_copy``
     - One wrap with loss on LAN B, a node restarting its sequence, and one
       late out-of-window copy while LAN A leads by 4,000 frames.
   * - ``top_fast_wrap``
     - One fast source wrapping 20 times within the forget time with losses
       on LAN A. No unique frame may be lost, and an eviction is allowed only
       once the losses could fill half the drop table.
   * - ``top_restore_table_full``
     - LAN B returning to a drop table filled by 9,216 LAN A frames. No
       duplicate may reach the interlink.
   * - ``top_max_vlan``, ``top_small_trailered``, ``top_lan_length``
     - Maximum frames with zero to two tags, 64 to 71-byte trailered frames,
       and 1,520 to 1,529-byte frames with and without a valid trailer.
   * - ``top_host``
     - Host frames both ways.
   * - ``top_line_rate``, ``top_latency``
     - Back-to-back minimum frames on all three ports, and the unloaded
       LAN-to-interlink latency of a 64-byte frame against 96 port cycles,
       measured 20 µs after power-up, once the tables have cleared.
   * - ``top_admission_first_copy``
     - Copy A refused by the interlink's class 0 and copy B admitted. Copy B
       must be delivered once, and each refusal counted.
   * - ``top_reset_core``, ``top_reset_core_short``, ``top_reset_bus``,
       ``top_reset_lan_a``, ``top_reset_lan_b_short``,
       ``top_reset_interlink``, ``top_reset_interlink_short``
     - Each reset alone in mid-traffic, long and short, with register reads
       running across it, a register write in the first cycle after it, and
       a frame that starts after the crossing bound.
   * - ``top_reset_core_host``, ``top_reset_bus_host``
     - A host frame open in each direction across a core or bus-interface
       reset.
   * - ``top_ecc_buffer_single``, ``top_ecc_buffer_double``
     - A corrected buffer word, and an uncorrectable one in a frame queued
       for both LANs, which both must cut with a bad FCS, with the counters
       and ``BUF_ERROR_ADDR``.
   * - ``top_ecc_descriptor``
     - An uncorrectable descriptor of a queued frame: the frame never
       leaves, each LAN counts one flush, and the leak audit reclaims its
       cells.
   * - ``top_ecc_next_pointer``
     - An uncorrectable next pointer of LAN A under a backlog. Frames sent,
       flushed and refused must add up to those given, and the cells must
       return.
   * - ``top_ecc_next_pointer_single``
     - A single-bit error in a next pointer of LAN A under a backlog.
       ``MIB_NEXT_CORRECTED`` must rise by exactly one, with every frame
       delivered and nothing flushed.
   * - ``top_ecc_table``
     - An uncorrectable entry in each table: copy B delivered after its
       drop entry was invalidated, the node relearned, and the proxy entry
       relearned with its counter from 0.
   * - ``top_ptp_residence``
     - Sync frames in both directions between every LAN and the interlink,
       both start lanes, latency registers set, and a 10 ms step of the time
       of day while a Sync waits. Every correction must be within 6.4 ns of
       the residence measured at the pins.
   * - ``top_lan_silent``
     - LAN B silent for a life-check interval of three ticks, reported in
       time and not before, counted once, and restored by its next frame.
   * - ``top_supervision``, ``top_supervision_tshark``
     - Supervision frames sent on both LANs at an interval of one tick, and
       their egress pcaps decoded by tshark's PRP dissector for the box and
       a proxied node.
   * - ``top_pcap_cases``
     - Stimulus read from the pcap files in ``dv/tests/cases``.
   * - ``top_round_robin``
     - Weights of 1 and 3 for classes 0 and 1 of LAN A, both backlogged from
       the host and the interlink. Once both queues have built up, neither
       class may send more than its weight in a row, and class 1 must use
       its whole weight at least four times.
   * - ``top_commit_pending``
     - ``STATUS.commit_pending`` reads 1 after a configuration write and 0
       after the commit, and a write to ``IRQ_ENABLE`` does not set it.
   * - ``top_bus_reset_counter_read``
     - A counter read waiting for the counters to clear after a core reset,
       cut by a one-cycle bus reset. It must get no response, and the next
       read must be accepted within seven cycles of the bus reset and
       answered.
   * - ``top_table_done_irq``
     - ``TABLE_ACCESS_DONE`` clear after power-up and after a core reset, set
       by a table read, and cleared by its clearing write.
   * - ``top_bus_reset_idle_host``
     - A bus reset before any frame has gone to the host. The frames that
       follow must all reach the host, with ``HOST_OUT_ABORTED`` at 0.
   * - ``top_regs_access``
     - Every register read after power-up against the reset value and fields
       of the register note, read-write and shadowed registers written with
       four patterns and read back, read-only registers unchanged by writes,
       byte strobes on fields and on action bits, write-one-to-clear and
       write-one-to-set interrupt bits with the ``irq`` output, reserved
       addresses refused with SLVERR, and a refused injection arm and table
       start. The register table sits in the test and is written from
       ``doc/registers.rst`` and ``include/bnl_regs.h``.
   * - ``top_regs_unaligned``
     - Unaligned addresses refused with SLVERR, read as zero, and writes to
       them without effect.
   * - ``top_regs_shadow``
     - Every shadowed register written with values that would stop the
       datapath, and traffic passing unchanged until the commit. The time
       offset, the time addend, the maximum length of LAN A and the
       promiscuous host filter each act only once committed.
   * - ``top_regs_same_cycle``
     - A read and a write offered on one edge: of one read-write or shadowed
       register, of ``IRQ_STATUS`` beside its clear or set, of ``STATUS``
       beside a commit, of ``TIME_SNAP_LOW`` beside a snapshot, and of two
       different registers. The read must return the value before or after
       the write, and the write must take effect once.
   * - ``top_regs_counters``
     - Every counter compared with its expected rise after each single
       event, with all others still. The events are good frames of each
       destination kind on each XGMII port, each receive error on each port,
       a disabled port, admission refused in every class of every port, the
       discard, repeat, window, wrong-LAN and size-mismatch cases,
       supervision, PTP and host frames, each LAN falling silent, single and
       double-bit errors in the buffer and each table, a single-bit
       descriptor error, the buffer exhausted behind a held host port, and
       a host frame cut by a bus reset.
   * - ``top_regs_flush_held_host``
     - The host port disabled while its output is held with a frame waiting
       on ``m_axis``. That frame must finish without the error flag and the
       queued ones be counted in ``FLUSHED``.
   * - ``top_regs_rx_overflow``
     - Both LANs at line rate with the core clock at 3.0 ns (333 MHz), below
       its specified 575 MHz. Within the specified clocks the core empties
       every ingress FIFO faster than a MAC fills it, so this is the only
       stimulus that reaches ``RX_OVERFLOW``. Every frame must be counted
       as received or as an overflow, at least one overflow must be
       counted, and the traffic that follows must pass.

Two longer runs are kept in ``dv/top/tests_long.list``. ``make test`` does
not read that file, so they are not part of CI and are run by hand.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``top_skew_full``
     - ``top_skew_line_rate`` with 12,000 frames of 64 to 1,522 bytes and
       4,000 frames of skew.
   * - ``top_seq_wrap_twice``
     - ``top_seq_wrap`` with 140,000 frames, so the sequence wraps twice.

These top-level tests are planned and not yet written:

- supervision learning of DANs, and the proxy-entry timeout
- drops from the lowest class when trailer overhead oversubscribes a LAN
- a commit during traffic
- the leak audit running throughout a long run under traffic
- sequence numbers that continue across a core reset, which waits for the
  send-counter store
- a top-level run from a random initial state, and runs of the smallest and
  largest builds

Results
-------

These figures come from the logs of ``make test`` at commit f257f3a. They
shift a little as the RTL changes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``top_lan_silent``
     - LAN B reported silent 181.3 µs after its last frame, with a
       life-check interval of 196.6 µs.
   * - ``top_restore_table_full``
     - 9,216 LAN A frames left 1,344 drop-table evictions while LAN B was
       away, and no duplicate reached the interlink after it returned.
   * - ``top_fast_wrap``
     - 1,280 frames in 20 wraps with 123 losses on LAN A, no unique frame
       lost and no eviction.
   * - ``top_supervision_tshark``
     - The dissector checked 486 frames, 36 of them supervision frames, with
       no error and no LAN frame left undecoded.

The register test figures below come from runs of the named tests by
``tools/run_tests.py`` on the tree of the mutant results.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``top_regs_rx_overflow``
     - With a 3.0 ns core clock, 77 of 300 line-rate frames overflowed on
       LAN A and 73 on LAN B, and every other frame was received.
   * - ``top_regs_same_cycle``
     - All 100 read and write pairs were accepted on one edge. Each of the
       40 reads beside a write of the same register returned the old value.
   * - ``top_regs_counters``
     - Exhausting the buffer behind the held host port left 30 of 200
       interlink frames without a cell. A supervision interval of one tick
       built 8 frames in 150 µs, each sent on both LANs.

The latency, PTP, rate and gap figures are given with the budgets in the
architecture note.

The register tests leave these rules of the register note unchecked: a
write to the table access registers while ``busy`` is set (refused with
SLVERR), the high word latched by a counter's low-word read, and the class
and weight clamping at fewer than eight classes, since they run only on the
default build. ``TIME_SNAP_LOW`` and ``TIME_SNAP_HIGH`` have no stated reset
value and are not compared after reset, and ``BUF_ERROR_ADDR`` only in its
flag. Offsets 0x08C and 0x09C are not probed, because the note does not say
whether the host port, which has no PHY, has latency registers.

``top_regs_counters`` does not move these counters: ``NO_BUFFER`` of the
host, ``NO_BUFFER`` and
``FLUSHED`` of the LANs and the interlink, ``FLUSHED`` of the host (moved by
``top_regs_flush_held_host``, which fails), the receive error counters of the
host port (the register note gives no host event for them),
``DESC_UNCORRECTABLE``, ``NEXT_CORRECTED``, ``NEXT_UNCORRECTABLE``,
``AUDIT_RECLAIMED`` and the three eviction counters. ``RX_OVERFLOW`` is moved
by ``top_regs_rx_overflow``, and ``top_ecc_next_pointer_single`` checks that
``NEXT_CORRECTED`` rises by exactly one. The ECC and table-full tests
(``top_ecc_descriptor``, ``top_ecc_next_pointer``,
``top_restore_table_full``) read several of the others, and how tightly each
is checked there has not been reviewed.

The testbench takes ``+core_period_ns`` to run the core clock at another
period. Only ``top_regs_rx_overflow`` uses it. At 4.0 ns the port cycle
crossing's checker fires, because it assumes a core clock faster than the
ports' by a margin, and at 3.2 ns it fires now and then. At 2.8 ns no FIFO
overflows.

Cover points
------------

The cover points of the plan are cover properties and covergroups. Those of
the top level are in ``dv/tb/bnl_tb_cover.sv``, bound into ``bnl_top``. They
read the pins, the MAC statistics records, the counter pulses and interrupt
causes of the management block, and a few internal signals of the decision
pipeline, the tables and the queue schedulers. The others are in the bound
checkers and so count in the unit testbenches as well. Each point must be hit
in the regression, and every bin of a covergroup counts as a point of its
own.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Plan item
     - Cover points
   * - Both copy orders, copies in consecutive cycles, same-LAN repeats
     - ``c_copy_a_first``, ``c_copy_b_first``, ``c_copies_consecutive``
       (the two copies of a frame taken one after the other by the decision
       pipeline, which takes a record every few cycles), ``c_same_lan_repeat``
   * - Sequence wrap, out-of-window frames, a completed resynchronization
     - ``c_seq_wrap``, ``c_out_of_window``, ``c_resync_done``
   * - Inserts by number of free ways, a full candidate set, an eviction
     - ``cg_insert_free_ways`` (a lookup that misses, by the free ways of the
       emptiest bank of its candidate set, where none is a full set, and by
       table), ``c_drop_eviction``
   * - Trailer valid, size mismatch and wrong LAN with zero, one and two tags
     - ``cg_trailer_tags``
   * - Every receive outcome of each MAC, lane-0 and lane-4 starts each way
     - ``cg_rx_outcome`` (each MAC's statistics records, three ports by seven
       outcomes, a bad preamble counted with the code errors as the counters
       do), ``c_overflow_marker`` (the FIFO overflow, in the MAC
       checker), ``c_rx_start_lane0``,
       ``c_rx_start_lane4``, ``c_tx_start_lane0``, ``c_tx_start_lane4``
   * - Admission refusal in every class of every port, strict and
       round-robin service
     - ``cg_admit_refusal``, ``c_strict_service``, ``c_weighted_service``
   * - Single and double-bit errors in every memory, poisoned handles, a
       next-pointer recovery, an audit reclaim
     - ``cg_memory_error``, ``c_poisoned_handle_dropped``,
       ``c_recovery_keeps_handles``, ``c_orphans_reclaimed``,
       ``c_audit_reclaim``
   * - Each reset alone in mid-frame each way
     - ``c_reset_lan_a_rx``, ``c_reset_lan_a_tx``, ``c_reset_lan_b_rx``,
       ``c_reset_lan_b_tx``, ``c_reset_interlink_rx``,
       ``c_reset_interlink_tx``, ``c_reset_core_rx``, ``c_reset_core_tx``,
       ``c_reset_bus_host_in``, ``c_reset_bus_host_out``
   * - A transfer in the first cycle after a reset
     - ``c_tx_taken_first_cycle`` (port checker, the first cycle a port is
       ready), ``c_access_after_core_reset``, ``c_access_after_bus_reset``
       (a register access taken in the first two cycles after the reset,
       because the master is held by the bus reset and drives from the edge
       after it)
   * - Every interrupt cause, every table operation, a commit during traffic
     - ``cg_irq_cause``, ``cg_table_op``, ``c_commit_in_traffic``

The receive FIFO overflow is counted in the MAC testbench only, because at
the top level the core always drains a port's FIFO faster than the MAC fills
it. The other cover points of the checkers (``c_two_ports_clear_one_handle``,
``c_several_masks_empty``, ``c_frame_without_cell``, ``c_wr_full``,
``c_rd_stall``) are reported and must be hit in the same way.

Coverage
--------

Line and branch coverage is measured in Verilator, which runs every test of
every ``tests.list`` itself (``make coverage``). The simulator of
``make test`` counts neither. ``dv/scripts/coverage.py`` builds one model per
testbench and runs all of that testbench's tests on it. A top-level folder's
name picks the design build, as in ``make test``: ``dv/top`` takes
``rtl/build/default.f``, and ``dv/top_min`` and ``dv/top_max`` take
``min.f`` and ``max.f``, each with the bound checkers. The data of the
passing runs is merged, and the report gives lines and branches per unit
(``rtl/<unit>/``) and for the block, and every cover point by name with its
count. An uncovered-lines summary per unit, with the missed lines and
branches of each file, is written to ``build/coverage/uncovered/``.

``make coverage`` fails when the block or any unit is under 90% of its lines
or branches, when a cover point is missed, when a cover point named in the
plan is absent from the data, and when a model does not build or a test does
not pass under Verilator. A test listed in ``dv/known_failures.list`` is
reported but does not fail the run, and its data is left out.

Only the design is counted. Testbench, checker and bind files are built
without line and branch points (they keep their cover points), and
``dv/coverage_exclusions.txt`` holds each exclusion of design lines with its
reason. Files that only the place-and-route build reads (the macro wrappers
of the RAMs) are not in any testbench and are not counted.

The figures below come from ``make coverage COVERAGE_JOBS=4`` at commit
790d2fb, over the 128 of 131 tests that passed under Verilator.
``top_regs_unaligned`` and ``top_regs_flush_held_host`` fail as listed
below, and ``top_regs_rx_overflow`` fails under Verilator only, so the data
of all three is left out.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26

   * - Unit
     - Lines
     - Branches
   * - ``bufmgr``
     - 98.1 % (303 of 309)
     - 97.7 % (296 of 303)
   * - ``cdc``
     - 97.7 % (42 of 43)
     - 98.3 % (59 of 60)
   * - ``common``
     - 100.0 % (2 of 2)
     - 100.0 % (8 of 8)
   * - ``editor``
     - 99.1 % (109 of 110)
     - 95.8 % (136 of 142)
   * - ``fwd``
     - 99.3 % (134 of 135)
     - 95.2 % (100 of 105)
   * - ``ingress``
     - 98.9 % (187 of 189)
     - 98.1 % (106 of 108)
   * - ``mac``
     - 97.8 % (273 of 279)
     - 97.3 % (181 of 186)
   * - ``mgmt``
     - 95.8 % (368 of 384)
     - 94.9 % (297 of 313)
   * - ``port``
     - 100.0 % (1 of 1)
     - 100.0 % (2 of 2)
   * - ``sup``
     - 100.0 % (89 of 89)
     - 100.0 % (64 of 64)
   * - ``tables``
     - 99.1 % (445 of 449)
     - 98.1 % (259 of 264)
   * - ``tsu``
     - 100.0 % (4 of 4)
     - 100.0 % (8 of 8)
   * - Block
     - 98.1 % (1957 of 1994)
     - 97.0 % (1516 of 1563)

The top-level model used to take about 35 minutes to build. Two generated
functions took almost all of it: the testbench's initial block, into which
Verilator inlines every test task (a coroutine of about 200,000 lines), and
the SECDED decoder of the node table, which Verilator's DFG pass folds into
one expression of 120,000 lines. Compiled alone, the testbench file took 132
CPU seconds at ``-O0``, and Verilator's default ``-Os`` had not finished it
after 406 CPU seconds. The build now turns DFG off, compiles C++ files over
4 MB at ``-O0`` and the rest at ``-O1``, and keeps line and branch points out
of testbench files. The C++ builds and the test runs share one pool of
``COVERAGE_JOBS`` slots (a make jobserver). At most two models are compiled
at once, the top-level model first, and the longest tests of an earlier run
in the same build folder are started first.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22

   * - Phase of ``make coverage COVERAGE_JOBS=4`` (ba4b826)
     - Wall time
     - CPU time
   * - Verilator, 14 testbenches
     - 44 s
     - 46 s
   * - C++ builds (top-level model alone)
     - 575 s (296 s)
     - 740 s (281 s)
   * - 124 test runs
     - 503 s
     - 568 s
   * - Whole flow, phases overlapping
     - 638 s
     - 1,354 s

The machine was shared with other jobs during the measurement (load average
35 to 40 on 8 cores), so the wall times are well above what the CPU times
need. Spread over 8 jobs, the CPU time comes to about 3 minutes, a bound that
was not measured. The path through the top-level model (its Verilator run,
its C++ build with the large file at ``-O0`` and its longest test) sets the
floor.

Formal
------

Formal proofs run in SymbiYosys (``make formal``) at small sizes. The
property in each harness is also checked in simulation by the bound
checkers.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Job
     - Property and depth
   * - ``dv/tables/formal/bnl_hash_table.sby``
     - No key is held twice among its candidate places, starting from any
       table of error-free code words that holds each key once, with no write
       under way. Bounded model check to depth 24, with a cover task of the
       same depth.
   * - ``dv/formal/bnl_bufmgr_audit.sby``
     - The leak audit beside allocation and release on 4 cells (1 KiB):
       free plus allocated cells equal the total, no free cell is held, and
       neither a release nor an audit reclaim frees an uncommitted or live
       cell. Bounded at 20 cycles, which includes the first reclaim of an
       orphan (cover step 19).
   * - ``dv/formal/bnl_bufmgr_cells.sby``
     - The same cell properties on 32 cells (8 KiB) with allocation, owed
       masks, release, recoveries and the audit. Bounded at 12 cycles, which
       covers pops, drops, commits, clears and recoveries, but not a release
       (the first ends at step 15), so releases and the audit rest on the
       4-cell job.

Each buffer-manager job also has a ``prove`` task by property-directed
reachability, which is run only on request and has no recorded result. No
job yet proves that a handle is released once after its last owed bit
clears, or that the crossing FIFOs lose, duplicate and reorder nothing. The
crossing FIFOs are covered by the ``cdc_fifo_*`` stress tests instead.

Protocol models
---------------

Two Murphi models, described with their limits and results in
``model/README.rst``, are run with ``make model`` outside CI. The discard
model checks the duplicate-discard protocol over two LANs with loss, skew,
eviction, wraparound and one node restart. It is explored breadth first to a
bound of 30 rule firings and did not finish within its time limit, so it is
not a pass. Its two variants with the plan's resynchronization rule and with
run numbering each give the expected counterexample. The decision pipeline
model steps the pipeline cycle by cycle with its tables, interlock and the
admission-before-write-back order, and finished without error. Each
counterexample of the models became a directed ``tables_decide_*`` test.

Mutants
-------

``dv/mutants/draw.py`` draws RTL lines at random from the chosen units (with
a fixed seed) and plants one fault from a fixed list of operator changes on
each, half of them on control lines, appending each with its old text, new
text and the tests expected to catch it to ``dv/mutants/mutants.tsv``. These
are deliberate test bugs. ``dv/mutants/run.py`` (``make mutants``) applies
each one to a copy of the repository, never to the design, and runs the
row's tests on the copy. A mutant is killed when a test fails by a check, an
assertion or its cycle watchdog. A copy that does not build, or a run stopped
by the wall-clock limit, is reported as such and is not a kill. A survivor
gets a new test or a proof of equivalence, and at most two are waived, each
with its reason in ``dv/mutants/waivers.tsv``. ``dv/mutants/README.rst``
lists the rows of each of the eleven units and the follow-up of each
survivor.

The table holds 37 rows, 18 on control lines. Rows M31 to M38 add the port
MAC, the ingress arbiter and parser, the timestamp unit and the proxy node
table, two rows each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make mutants JOBS=3``, all 37 rows
     - 31 killed, 6 survived (M20 and M27 waived, M33, M35, M36, M37),
       48 min 46 s of wall time on a shared machine
   * - ``dv/mutants/run.py --rows M35,M37``, after the follow-up
     - M37 killed by ``top_regs_access``, M35 proved equivalent by
       ``dv/mutants/equiv/M35.sby``
   * - ``make mutants-ci JOBS=3``, every row but M33 and M36
       (``MUTANTS_OUT_OF_CI``)
     - 32 killed, M35 proved equivalent, M20 and M27 waived, exit 0,
       24 min 06 s of wall time on a less loaded machine

Netlist and release
-------------------

The synthesized netlist runs ``top_smoke``, and started from unknown values
it must leave reset with every control output known. A release also needs
each routed block with no router DRC violation and no negative setup or hold
slack at the slow and fast corners, and an equivalence proof of each routed
netlist against its RTL. None of these has been run, and ``top_smoke`` is not
yet written.

Known issues
------------

The open issues of the regression are listed below.

- ``top_regs_unaligned`` fails. An unaligned register address is answered
  OKAY and acts on the aligned word below it (a read of 0x0001 returns the
  ID, a write to 0x0015 writes ``IRQ_ENABLE``), where the register note has
  every register as one aligned word and refuses an address without a
  register with SLVERR.
- ``top_regs_flush_held_host`` fails. When the host port is disabled while
  a frame waits on ``m_axis``, that frame ends with the error flag and is
  counted in both ``FLUSHED`` and ``TX_STOMPED`` of the host, where the
  interface note lets the frame being sent finish.
- Planted faults M33 and M36 survive and are left out of ``make
  mutants-ci``, so ``make mutants`` fails on them. M33 serves the port FIFOs
  in a fixed order instead of round robin, which the interface note does not
  constrain. M36 makes the port time references lag, and the PTP correction
  error it causes (4.2 ns in ``top_ptp_residence``) stays within the 6.4 ns
  bound. Neither has a test or a proof, and both waivers are taken.
- ``RX_OVERFLOW`` is reached only with the core clock below its specified
  rate (``top_regs_rx_overflow``), so the test also exercises the block
  outside its specified clocks.
- The protocol model of the discard rules (``model/prp_discard.m``) is not
  checked. Breadth first it explored 3.94 million states without an error but
  did not finish its depth bound of 30 rule firings within the five-minute
  limit, and bounds of 24 and 26 do not finish either, so ``make model``
  reports it as a time-out. The model still has to be cut down further. Its
  two variants with the plan's rules give their counterexamples within
  seconds, and the decision pipeline model finishes with no error in
  2,450,756 states (``make model``).
- The bounded check of unique keys in the hashed table runs to depth 12. The
  shortest run that writes one key back twice needs 21 cycles, so the check
  does not yet reach that case. Neither buffer-manager proof is unbounded:
  ``abc pdr`` on the audit job did not decide within 45 minutes.
- ``make coverage`` fails on this tree, on its cover points. Every unit and
  the block meet the 90 % targets (commit 790d2fb), but 6 of the 176 cover
  points are missed: table writes and invalidations (``cg_table_op``), and
  size mismatch and wrong LAN with one and two tags (``cg_trailer_tags``).
  No passing top-level test issues either table operation or sends a tagged
  frame with a size mismatch or a wrong LAN. Before the register tests were
  merged (commit ba4b826), the register block was under target with 83.3 %
  of its lines and 81.8 % of its branches, and 61 cover points were missed.
- ``top_regs_rx_overflow`` fails under ``make coverage`` (commit 790d2fb).
  It slows the core clock to 3.0 ns for 300 pairs of 1,528-byte frames, and
  in Verilator the cycle watchdog fired after 4,000,001 core cycles in its
  drain step, after 895 s of wall time. It has not been run in the team
  simulator on this tree. Because of it, ``make coverage`` with the register
  tests took 1,334 s with 4 jobs, against its 10-minute budget. The other 130
  runs had finished 11 minutes after the start, with the top-level model
  built in 230 s.
- ``make coverage`` leaves out ``top_skew_full`` (``COVERAGE_SKIP`` in the
  Makefile). Under Verilator it ran for 1,079 s on the shared machine, longer
  than the whole rest of the flow. With and without its data, the merged
  figures of every unit and every cover point were the same (commit
  3579c71), and leaving a test out can only lower them.
- ``bufmgr_random_start``, ``mac_random_start_resets`` and
  ``mac_random_start_random`` start from a random state of their unit's flops
  in the simulator. Verilator does not take that option, so under
  ``make coverage`` they start from its own initial values.
- ``top_seq_wrap_twice`` (in ``dv/top/tests_long.list``, not in
  ``make test``) fails. Its stimulus offers the interlink about 105 % of its
  line rate, so admission refuses frames in the lowest class and the test
  counts those refusals as losses. The stimulus must be brought under the
  interlink rate, or the test must expect the admission drops.
- The decision pipeline takes a record every 3.3 cycles with 64 active nodes
  and every 14 cycles from a single node (``tables_decide_rate_*``), against
  the one every two cycles the architecture planned. The set interlock
  compares all four banks and has no bypass. Both rates are above what three
  ports of minimum frames need (one every 12.9 cycles), but the margin the
  plan kept for the host port and for management operations is smaller.
- No top-level test has both LANs out of window while a resynchronization run
  is open. The per-LAN run rule is checked in the design only by the decision
  testbench (``tables_decide_both_out``, ``tables_decide_stray_copy``).
- A corrected descriptor error is counted but not written back to the
  descriptor table, so a word with one flipped bit is corrected again on
  every read.
- Supervision frames that the host sends take the highest class, like those
  the box builds, because the admission request cannot tell them apart.
- The release flow has not been run: place and route, the routed equivalence
  proofs, gate-level simulation of the netlist and timing at the slow and fast
  corners. The full-size build has not been synthesized (``make synth``).
  ``make synth-pnr`` meets 1,739 ps on the place-and-route build by the
  synthesis tool's estimate of the layout, with 2 ps to spare, in 485,217
  cells, which is above the 40,000 cells at which the flow must go unit by
  unit.
