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
       corruption, link faults and link drops in mid-frame. A frame lost on
       the wire, or due while the link is down, still takes its time there
       as idle or fault columns, so the other LAN keeps its skew. A dropped
       link returns in mid-stream after 136 fault-free columns. The monitor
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
       ``tables_engine_ecc``, ``tables_engine_same_key``,
       ``tables_engine_same_set``
     - The hashed-table engine against a model of its four banks: random
       lookups, inserts and removals, full candidate sets with replacement of
       the oldest, injected single and double-bit errors with scrubbing, and
       operations on one key in consecutive slots. Operations issue as soon
       as the interlock with the write-back bypass allows, and each result is
       predicted from the model with every older write-back applied. In
       ``tables_engine_same_set`` every operation uses one key, with 10% of
       the write-backs injecting a flip, and at least 1,000 operations must
       take an older write through the bypass.
   * - ``tables_decide_random``, ``tables_decide_back_to_back``,
       ``tables_decide_congestion``, ``tables_decide_one_node``
     - The decision pipeline with all three tables against a behavioural
       model: random traffic, copies back to back with the commit stalled,
       admission refusing 30% of the copies, and one node at high skew.
   * - ``tables_decide_wraparound``, ``tables_decide_out_of_window``
     - Sequence wraparound from 65,000, and out-of-window frames with a
       window of 5 and skew of 30.
   * - ``tables_decide_restart``, ``tables_decide_late_copy``,
       ``tables_decide_stray_copy``, ``tables_decide_both_out``,
       ``tables_decide_both_lose``
     - Directed node-stage cases: a node restarting from 30,999 to 0, one
       late out-of-window copy, a stray late copy opening a run far behind,
       both LANs out of window at once, and alternate losses on both LANs
       with a window of 1. The last four are the counterexamples of the
       discard model.
   * - ``tables_decide_table_access``, ``tables_decide_ecc_single``,
       ``tables_decide_ecc_double``
     - Management table operations among frame records, and injected single
       and double-bit errors in the tables.
   * - ``tables_decide_rate_many_nodes``, ``tables_decide_rate_one_node``
     - The record rate with 64 nodes and with one node, which must reach at
       least 39 and 12 records per 100 cycles.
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
   * - ``tables_decide_interlock_window``
     - Both copies of 400 frames of one node, back to back, with scrubbing
       off. Each record waits on the node entry that the record before it
       writes, and nothing else changes its inputs while that write leaves
       the interlock window. Every record must be taken within 20 cycles of
       being offered, at least 11 records per 100 cycles, and the outcomes
       must match the model.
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
   * - ``top_skew_line_rate``, ``top_skew_random``, ``top_skew_full``
     - Both LANs at line rate with 4,000 frames of skew (64-byte frames),
       64 to 1,522-byte frames with a skew of 300, and 12,000 frames of 64 to
       1,522 bytes with 4,000 frames of skew. No frame lost, no duplicate and
       no drop-table eviction allowed.
   * - ``top_lan_b_dead``
     - LAN B failing under traffic with remote fault sent back, then
       returning, with every returning copy discarded.
   * - ``top_lan_b_fail_live``, ``top_lan_a_fail_live``
     - Both LANs at line rate with the same random 64 to 1,522-byte frames,
       LAN A 20 frames ahead, interlink frames at about half its line rate,
       and 40 host frames of 1,500 bytes queued for both LANs just before the
       drop. One LAN's link drops in mid-frame, stays down for 3,000 frames
       and returns in mid-stream, 5,500 frames in all. Every unique frame
       must reach the interlink once, or twice only for a counted eviction.
       The cut frame must be counted in ``MIB_RX_TRUNCATED`` alone and never
       forwarded. Each frame that the failed LAN did not send must be counted
       as flushed, refused or stomped (a frame cut on the wire may be counted
       both flushed and stomped), some must have been flushed, and the
       allocated cells, read in ``FREE_CELLS``, must return to their idle
       level. The link change must show in ``LAN_STATUS`` and
       ``IRQ_LINK_CHANGE``, and remote fault must be sent back.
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
   * - ``top_worst_rate``, ``top_worst_rate_shared``
     - The decision pipeline's worst same-set load: one DAN's 64-byte frames
       at line rate on both LANs, three frames apart, one SAN's 64-byte frames
       at line rate on the interlink, and the host sending 64-byte frames
       with no gaps, for 15,000 frames per port. The LAN clocks differ by
       70 ppm, so the two LANs' copies pass through a whole frame period
       against each other. Scrubbing is on, and the node table is searched
       for the DAN and drop entries read through the registers throughout.
       In the shared form the host sends as the interlink's SAN, so one proxy
       entry takes both streams. No DAN frame may be lost or duplicated and no
       ingress overflow counted. The LANs are oversubscribed, so each frame
       missing there must be an admission refusal. Every counter must match
       the model, and the record rate is printed.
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

One longer run is kept in ``dv/top/tests_long.list``. ``make test`` does
not read that file, and ``make test-long`` runs it outside CI.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``top_seq_wrap_twice``
     - ``top_seq_wrap`` with 140,000 frames from 65,000, so the sequence
       wraps three times. About 7,000 LAN B copies are lost, and each leaves
       its LAN A entry for the 400 ms forget time, so the drop table fills and
       evictions are allowed up to the number of losses. Every extra delivery
       must still be counted as an eviction.

These top-level tests are planned and not yet written:

- supervision learning of DANs, and the proxy-entry timeout
- drops from the lowest class when trailer overhead oversubscribes a LAN
- register access rules, a commit during traffic and the scope of each
  counter
- the leak audit running throughout a long run under traffic
- sequence numbers that continue across a core reset, which waits for the
  send-counter store
- a top-level run from a random initial state, and runs of the smallest and
  largest builds

Results
-------

These figures come from the logs of ``make test`` at commit f257f3a, and
those of the last five rows from ``make test`` and ``make test-long`` at
commit ed222e5. They shift a little as the RTL changes.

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
   * - ``top_worst_rate``
     - 68,733 records in 579,688 core cycles, 11.86 per 100 cycles, of which
       5.18 are the DAN's and 4.09 the host's. The two LANs' copies ended in
       the same core cycle at times. No ingress overflow, no DAN frame lost
       or duplicated, and all 48,952 frames missing on the LANs refused by
       admission.
   * - ``top_worst_rate_shared``
     - 11.86 records per 100 core cycles, one proxy entry taking 38,728
       interlink and host records (one per 15 cycles), with the same
       outcome.
   * - ``top_lan_b_fail_live``
     - 5,500 frames, 3,001 of them lost on LAN B while it was down (the cut
       one included). None lost or duplicated at the interlink and no
       eviction. LAN B flushed 28 frames, refused 1,638 and stomped one.
   * - ``top_lan_a_fail_live``
     - 5,500 frames, 3,001 of them lost on LAN A. None lost or duplicated at
       the interlink and no eviction. LAN A flushed 31 frames, refused 1,640
       and stomped one.
   * - ``top_seq_wrap_twice``
     - 140,000 frames with 6,924 LAN B copies lost, 5 evictions, no unique
       frame lost and no extra delivery.

The latency, PTP, rate and gap figures are given with the budgets in the
architecture note.

Cover points
------------

The cover points are SystemVerilog cover properties in the bound checkers
and covergroups in the testbenches. The coverage flow reports each point, and
each must be hit in the regression:

- both copy orders, copies in consecutive cycles, same-LAN repeats
- sequence wrap, out-of-window frames, a completed resynchronization
- inserts by number of free ways, a full candidate set and an eviction
- trailer valid, size mismatch and wrong LAN, with zero, one and two tags
- every receive outcome of each MAC, and lane-0 and lane-4 starts each way
- admission refusal in every class of every port, strict and round-robin
  service
- single and double-bit errors in every memory, poisoned handles, a
  next-pointer recovery, an audit reclaim
- each reset alone in mid-frame each way, and a transfer in the first cycle
  after it
- every interrupt cause, every table operation, a commit during traffic

Coverage
--------

``dv/scripts/coverage.py`` builds every test of every ``tests.list`` in
Verilator with line, branch and cover-point coverage, runs them, merges the
data of the passing runs and reports line and branch coverage per unit
against a target of 90% of each. Every cover point that was never hit is
listed. ``dv/coverage_exclusions.txt`` holds each exclusion with its reason,
and the checkers and bind files are excluded as not being design. The flow
is run by hand and is not yet part of CI, so no coverage figure is stated
here. A test that fails or does not build in Verilator adds nothing to the
merged data, and the report names it.

Formal
------

Formal proofs run in SymbiYosys at small sizes. ``make formal`` runs the
default tasks of every job with two processes, each job under a wall-clock
limit of 300 s (``FORMAL_TIME_LIMIT``). A job passes only when the tool exits
with 0 and every task reports PASS, so a failed, undecided or timed-out task
fails the target. ``make formal`` is part of CI (``formal-ci`` is the same
target). The property each job is written for is also a concurrent assertion
of a bound checker that runs in the simulation tests, in the form that the
unit's signals show. The helper invariants of an induction are not.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Job
     - Property and proof
     - Wall time
   * - ``dv/tables/formal/bnl_hash_table.sby``
     - No key is held twice among its candidate places, with the set
       interlock and the write-back bypass, on 3-bit keys and two sets per
       bank, at the timing of each of the three tables. Unbounded, by
       induction over one cycle with helper invariants. The cover task
       reaches a key written back twice and a key inserted, removed and
       inserted again.
     - 153 s
   * - ``dv/formal/bnl_bufmgr_audit.sby``
     - The leak audit beside allocation and release on 4 cells (1 KiB):
       free plus allocated cells equal the total, no free cell is held, and
       neither a release nor an audit reclaim frees an uncommitted or live
       cell. Bounded at 20 cycles, which includes the first reclaim of an
       orphan (cover step 19).
     - 31 s
   * - ``dv/formal/bnl_bufmgr_cells.sby``
     - The same cell properties on 32 cells (8 KiB) with allocation, owed
       masks, release, recoveries and the audit. Bounded at 12 cycles, which
       covers pops, drops, commits, clears and recoveries, but not a release
       (the first ends at step 15), so releases and the audit rest on the
       4-cell job.
     - 47 s

The wall times are those of one ``make formal`` run, 231 s in all, on a
shared machine whose load average stayed near 40 on eight cores, so a run on
two free cores should take less. The four tasks of the table job run two at
a time, and its cover task is the longest.

Each buffer-manager job also has a ``prove`` task by property-directed
reachability, which is run only on request and has no recorded result. No
job yet proves that a handle is released once after its last owed bit
clears, or that the crossing FIFOs lose, duplicate and reorder nothing. The
crossing FIFOs are covered by the ``cdc_fifo_*`` stress tests instead.

Hashed table
~~~~~~~~~~~~

The harness (``dv/tables/formal/bnl_hash_table_formal.sv``) issues
operations to the engine through ``bnl_table_interlock`` in slots every
other cycle, as the decision pipeline does. The waiting token, the other
tables' interlocks, the scrubber's requests and the write-back action are
free inputs, so any mix of lookups, indexed operations and scrubs is
checked. A lookup writes back only its own key. An indexed write may write
any key that the table does not hold in another of that key's candidate
places, because software that writes such a key makes the duplicate itself.
The proof starts in reset from any table of error-free code words that holds
each key once.

The ``prove`` task runs at the drop table's timing, 13 cycles from read to
write with an interlock window of four slots. The engine takes the line of a
write one or three cycles after a read in place of what it read, so an
operation may issue ten or twelve cycles after an older one on the same set.
``prove_node`` (11 cycles, three slots) and ``prove_proxy`` (9 cycles, two
slots) take the other tables' timing from the same package constants.

The sizes are cut to 3-bit keys and two sets in each bank, with a harness
hash in place of the H3 matrices, so keys meet in every bank. Stamps, the
current time and the forget time stay below four ticks, which still expires
entries and wraps ages. A reset can come at any time, and the table may
clear after it or keep its entries, as the proxy table does through a core
reset alone. Left out are ECC errors and injection, and the cycles between
slot issue and the table's read. The window counts slots, so that offset
does not change which operations overlap.

The property holds in every reachable state, by induction over one cycle
(bitwuzla). The helper invariants tie every operation in flight, by its age,
to the engine's stage registers, to its entry in the interlock window and to
the table words it read:

- no two operations within the interlock window share a set of a bank that
  both use, and every write lands in a set that its operation read;
- the registered line and every later stage hold the words of the sets the
  operation read as the RAM holds them now, with the writes of the bypass
  taken in, and no error flagged;
- from target selection on, a lookup's target way is the only place among
  its candidate sets that can hold its key;
- the RAM words stay error-free, every bank's copy of the write line is the
  same, and the pending write leaves no key twice.

Three deliberate faults, each applied to a copy, were run against the
``prove`` task: an interlock window one slot short, the late bypass taken
out and the early bypass taken out. Each makes the induction fail: the
short window at ``a_interlock``, the missing late bypass at the compare
stage's ways and the missing early bypass at the registered line. From reset,
a bounded run of the short window with the cover task's inputs reaches a
write onto a set that a younger read has taken at step 16.

The ``cover`` task narrows the inputs to lookups of one key through an empty
table with live entries. It reaches a set read again in the first slot that
the interlock allows, through the late bypass (step 14), a key written back
twice (step 26), and a key inserted, removed and inserted again (step 36).

The checker ``bnl_hash_table_checker`` holds the proved properties that the
engine's ports show: ``a_unique_key`` (a lookup matches at most one way of
its candidate sets), ``a_interlock`` (a write lands on no set that a younger
read has taken, except through the bypass) and ``a_read_not_on_write``. It
is bound into every table engine in the ``tables_decide_*`` tests. The
harness proves these three in the same form, beside the stronger statement on
the RAM contents.

Protocol models
---------------

Two Murphi models, described with their limits in ``model/README.rst``, are
run with ``make model`` outside CI, each verifier on two threads under a
limit of 300 s. The discard model checks the duplicate-discard protocol over
two LANs with loss, skew, eviction, wraparound and one node restart, and the
decision pipeline model steps the pipeline cycle by cycle with its tables,
interlock and the admission-before-write-back order. Both are explored
exhaustively.

To finish within the limit, the discard model was cut to a 3-bit sequence
number with a window of 1, a drop table of two sets of one way, and losses on
one LAN at a time. Between two frames that both LANs carry, only one LAN
loses frames. The smaller sizes keep the cases the rules are written for. A
late copy at a distance of 2 is out of window, a run can cross half the
space, and every insert into a full set evicts. The box treats the two LANs
alike, so either LAN may be the one that loses, and its losses still build
up skew against the other.

The loss cut is not safe. With losses on both LANs in one stretch, which
the variant ``BothLose`` allows, the model finds a copy delivered twice
after a restart (see Known issues). The model's pass therefore covers
losses on one LAN at a time only.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Model (``make model``)
     - Result
     - States
     - Time
   * - ``decision_pipe``
     - no error, complete
     - 564,015
     - 49 s
   * - ``prp_discard``
     - no error, complete
     - 112,568
     - 13 s
   * - ``prp_discard``, ``PlanResync``
     - counterexample, as expected
     - 1,412
     - under 1 s
   * - ``prp_discard``, ``RunNumbering``
     - counterexample, as expected
     - 9,872
     - 1 s
   * - ``prp_discard``, ``BothLose``
     - counterexample (known issue)
     - 29,615
     - 1 s

The figures are from one ``make model`` run with the verifiers on two
threads, on a shared machine whose load average stayed near 50 on eight
cores. With several threads the search order varies, so the variants' state
counts and traces differ from run to run.

The ``PlanResync`` and ``RunNumbering`` variants give their counterexamples
at the cut size too, and are repeated by the directed tests
``tables_decide_late_copy`` and ``tables_decide_stray_copy``. The model's
earlier finding that one run shared by both LANs fails is repeated by
``tables_decide_both_out``, and the ``BothLose`` counterexample by
``tables_decide_both_lose``, which fails (see Known issues).

Mutants
-------

``dv/mutants/draw.py`` draws RTL lines at random from the chosen units (with
a fixed seed) and plants one fault from a fixed list of operator changes on
each, half of them on control lines, appending each with its old text, new
text and the tests expected to catch it to ``dv/mutants/mutants.tsv``. These
are deliberate test bugs. ``dv/mutants/run.py`` (``make mutants``) applies
each one to a copy of the repository, never to the design, and runs the
unit's tests on the copy. A mutant is killed when a test fails by a check or
by its cycle watchdog. A copy that does not build, or a run stopped by the
wall-clock limit, is reported as such and is not a kill. A survivor gets a new
test or a proof of equivalence, and at most two are waived, each with its
reason in ``dv/mutants/waivers.tsv``. The table of 30 mutants is not yet
drawn.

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

- Planted fault M03 (``MIB_RX_OVERFLOW`` not counted by the register block)
  survives. No top-level stimulus within the specified clocks overflows a
  port's ingress FIFO, because the core always drains it faster than a MAC
  fills it, and the register block has no testbench of its own. Until a test
  catches it, the register block's share of the planted faults stays out of
  CI (``MUTANT_UNITS_CI`` in the Makefile).
- ``tables_decide_both_lose`` fails. The discard rules let a copy through
  twice when both LANs lose alternate frames and the window is 1, which
  ``SEQ_WINDOW`` allows. No resynchronization run ever agrees, and when a
  frame comes within the window behind the highest and ends both runs, the
  late copy of a frame that a run numbered gets another wrap count. The test
  takes the node from 0 to half the sequence space and on to 65,535, and
  copy B of 65,534 is delivered a second time. The RTL follows the rule, so
  this needs a change of the rule or of the limits in the specification. The
  discard model finds it as the ``BothLose`` variant (``make model``), where
  another search order ends with a copy discarded although its frame was
  never delivered. The model itself holds, exhaustively, only with losses on
  one LAN at a time (112,568 states in 13 s, and the decision pipeline model
  564,015 states in 49 s, ``make model``).
- The hashed-table proof leaves out ECC errors, and indexed writes of a key
  that the table holds elsewhere. Neither buffer-manager
  proof is unbounded: ``abc pdr`` on the audit job did not decide within 45
  minutes.
- Coverage is not in CI. Building the top-level testbench with coverage takes
  about 35 minutes, which does not fit the CI budget. Interim figures from
  ``make coverage`` on trees a few hours older than this one were 95.3 % of
  RTL lines and 94.1 % of branches over all tests, with the register block
  below the 90 % target (81.0 % of lines, 80.5 % of branches). They have not
  been measured on this tree.
- The decision pipeline takes a record every 2.52 cycles with 64 active
  nodes and every 8.08 cycles from a single node (``tables_decide_rate_*``),
  against the one every two cycles the architecture planned. The write-back
  bypass covers the last two slots of each interlock window only, because the
  node stage needs three cycles from its result to the new entry and the
  drop-table write waits for admission. Both rates are above what three
  ports of minimum frames need (one every 12.9 cycles), but the margin the
  plan kept for the host port and for management operations is smaller. At
  the top level, ``top_worst_rate`` and ``top_worst_rate_shared`` offer the
  worst same-set load with the host and table reads added. Both pass with
  the bypass, at 11.86 records per 100 core cycles (5.18 from the one
  node) and no ingress overflow, so the arrivals, not the pipeline, set
  that rate.
- The write-back bypass of the hashed-table engine changes the decision
  pipeline's architecture and has not yet been through a design review by
  reviewers outside the change.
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
  corners. ``make synth-pnr`` meets 1,739 ps on the place-and-route build by
  the synthesis tool's estimate of the layout, with 13 ps to spare, in
  483,018 cells, which is above the 40,000 cells at which the flow must go
  unit by unit. ``make synth`` meets it on the full-size build with 1 ps to
  spare, in 471,113 cells, so the margin there is nearly gone. Both are
  estimates before placement, not timing sign-off.
