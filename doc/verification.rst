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
       link returns in mid-stream, and a frame that starts within 120
       columns of the last fault sequence is marked as one the receiver must
       drop. No start is placed within 8 columns of the 128-column limit. The
       monitor checks preamble, gap and FCS of every transmitted frame, tells
       a stomped FCS from a corrupted one, counts the fault sequences sent
       and records the start edge of PTP frames.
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
with its crossing FIFO, the port time references, and the SECDED codec have
testbenches of their own. Their tests are listed in ``dv/tables``,
``dv/bufmgr``, ``dv/mac``, ``dv/tsu`` and ``dv/common``.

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
   * - ``tables_engine_age_tick``, ``tables_engine_first_insert``
     - The engine test with time stepping on 30% of the cycles and every
       write stamped with the current time, and with the table cleared
       before each of 40 rounds. No entry may be stamped after the compare
       that reads it, and at least 200 bypassed hits must fall across a
       time step or on the first write to a set since the clear.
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
       ``tables_decide_both_lose``, ``tables_decide_straddle``
     - Directed node-stage cases: a node restarting from 30,999 to 0, one
       late out-of-window copy, a stray late copy opening a run far behind,
       both LANs out of window at once, alternate losses on both LANs with a
       window of 1 after a jump of half the space, and a restart to half the
       space from the highest with LAN A leading by 1,300 and losing the
       first hundred frames. The last two are counterexamples of the discard
       model's earlier rule and of its ``NoStraddle`` variant.
   * - ``tables_decide_both_lose_random``
     - One node at a window of 1 with 30% random loss on each LAN (so about
       9% on both), a skew of up to 300 and a wrap from 63,000.
   * - ``tables_decide_table_access``, ``tables_decide_ecc_single``,
       ``tables_decide_ecc_double``
     - Management table operations among frame records, and injected single
       and double-bit errors in the tables.
   * - ``tables_decide_relearn_lan_b_dead``,
       ``tables_decide_relearn_late_copy``,
       ``tables_decide_relearn_same_tick``
     - A node at wrap 1, reached through three jumps of 20,000, is removed
       through table access while its drop entries are live. With LAN B
       dead the relearned frames 100 to 199 must all be delivered. With
       LAN B 50 frames behind, its copies of 250 to 299 after the relearn
       must be delivered again and counted as drop evictions, and with the
       relearn in the tick of the removal every copy of the relearned node
       in that tick must be.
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
   * - ``tables_decide_commit_stall_pairs``
     - The same pairs with the commit ready one cycle in ten, so that the
       record store fills while both copies of a frame are in flight. The
       outcomes must match the model.
   * - ``tables_decide_host_burst``
     - For each of 400 frames, both copies from one node, one interlink
       record and five host records from the interlink's SAN, offered back
       to back. The outcomes must match the model, at no less than 14
       records per 100 cycles, the rate the ports and the host's guaranteed
       share need.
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
   * - ``bufmgr_descriptor_single``
     - Twelve single-bit errors in descriptors of frames owed to both LANs,
       with slow readers and the audit sweeping back to back, so each
       descriptor is read many times. The corrected count must equal the
       number of errors, because each corrected descriptor is written back.
   * - ``bufmgr_descriptor_writeback``
     - The descriptor table alone (``bnl_bufmgr_desc_tb``). Directed cases
       line corrected reads up with commit writes: a write-back held behind
       them, six corrections at once that fill the write-back queue, a
       commit write of the handle while its read is in flight, two reads of
       one handle, and a waiting write-back cancelled by a commit write.
       Each case must count every flipped bit once, and a second read of
       every handle must find it clean. A random phase of 20,000 cycles
       follows, after which two reads of every handle must leave the second
       read with nothing to correct.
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
   * - ``tsu_time_reference``, ``tsu_time_reference_b``
     - Three ports, the timestamp unit and the ingress-time pipeline, with
       each port clock a few ppm off nominal and at a random phase. Frames
       arrive on every port with random start lanes and receive latencies,
       and each is sent on again from the ports that PRP forwards it to,
       with the editor's part of the correction added by the testbench from
       the unit's reference pair. The testbench keeps its own T, advanced by
       the addend at every core edge and linear between edges. Every ingress
       time and every egress time (ingress time plus the correction added)
       must lie within the stated sampling error (half a core cycle and
       0.1 ns) of T at the edge that samples the start word, less the
       receive latency. The interface note does not fix the phase of T, so
       one common offset is allowed, and every added correction must be
       within twice that error of the residence between the two edges.

Top-level tests
---------------

The name of a top-level test folder picks the build its tests run on:
``dv/top`` the default build, ``dv/top_min`` the min build
(``rtl/build/min.f``: 1,024 drop entries, 256 node entries, 64 KiB, two
classes) and ``dv/top_max`` the max build (``rtl/build/max.f``: 16,384 drop
entries, 4,096 node entries, 512 KiB, eight classes). Each folder has its own
``tests.list`` and file list. The testbench and the model take every size
from the build's package, so one testbench serves all three. The tests of the
default build are listed in ``dv/top/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``top_lan_to_interlink``, ``top_interlink_to_lans``
     - Traffic through MACs, buffer, discard and editor in each direction,
       every frame accounted for by the model.
   * - ``top_skew``
     - Skew with either LAN leading, a lossy LAN, and 40 pairs lined up on
       purpose. Each such pair is released on both LANs together when the
       two LAN clock edges that start the copies lie within three quarters
       of a core period, so both copies end within a core period of each
       other. The test counts the pairs whose measured ends lie that close,
       requires 40 of them and requires each to reach the interlink once.
   * - ``top_skew_line_rate``, ``top_skew_random``, ``top_skew_full``
     - Both LANs at line rate with 4,000 frames of skew (64-byte frames),
       64 to 1,522-byte frames with a skew of 300, and 5,000 frames of 64 to
       1,522 bytes with 4,000 frames of skew. No frame lost, no duplicate and
       no drop-table eviction allowed. LAN B starts once LAN A is 4,000 frames
       ahead, so the last 1,000 frames of LAN A run at the full skew with both
       LANs at line rate and about 4,000 drop entries live. A longer run keeps
       that load and does not raise it.
   * - ``top_lan_b_dead``
     - LAN B failing under traffic with remote fault sent back, then
       returning, with every returning copy discarded.
   * - ``top_relearn``
     - A node at wrap 1, reached through three jumps of 20,000, has its
       node entry removed through table access while its drop entries are
       live, and its next frame comes 70 µs later. On LAN A alone, its 100
       relearned frames must all be delivered. On both LANs, with LAN B
       holding back 50 copies over the relearn, those copies must be
       delivered again and counted as drop evictions.
   * - ``top_lan_b_fail_live``, ``top_lan_a_fail_live``
     - Both LANs at line rate with the same random 64 to 1,522-byte frames,
       LAN A 20 frames ahead, interlink frames at about half its line rate,
       and 40 host frames of 1,500 bytes queued for both LANs just before the
       drop. One LAN's link drops in mid-frame after 300 frames, stays down
       for 1,000 frames and returns in mid-stream, 1,800 frames in all
       (``+before``, ``+down`` and ``+after``). Every unique frame
       must reach the interlink once, or twice only for a counted eviction.
       The cut frame must be counted in ``MIB_RX_TRUNCATED`` alone and never
       forwarded, and the frames that start while the receiver still
       signals the fault must be counted in ``MIB_RX_DISABLED``. Each frame that the failed LAN did not send must be counted
       as flushed, refused or stomped (a frame cut on the wire may be counted
       both flushed and stomped), some must have been flushed, and the
       allocated cells, read in ``FREE_CELLS``, must return to their idle
       level. The link change must show in ``LAN_STATUS`` and
       ``IRQ_LINK_CHANGE``, and remote fault must be sent back.
   * - ``top_no_trailer``
     - Frames without a valid trailer, size mismatches and wrong-LAN frames.
   * - ``top_both_lose``, ``top_both_lose_window_1``
     - Three DANs send 128-byte frames round robin on both LANs, and each
       copy is lost on the wire with a chance of 1 % on each LAN. One LAN
       leads by seven frames and the other runs half a frame period behind,
       so the model sees the copies in the box's order. One node wraps, and
       another restarts half the sequence space on while holding no drop
       entry. Its first new number lies just ahead of the point half the
       space from its highest and the next ones just behind it, and the LAN
       that leads after the restart loses that first frame, so the two LANs
       first see the new numbers on either side of that point.
       ``SEQ_WINDOW`` is at its
       reset value in the first test and 1 in the second. No duplicate may
       reach the interlink unless evictions or invalidations count it, the
       model's discard rules may not number the two copies of a frame apart,
       and every counter, ``MIB_OUT_OF_WINDOW`` included, must match the
       model.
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
   * - ``top_worst_rate``, ``top_worst_rate_shared``,
       ``top_worst_rate_short_host``
     - The decision pipeline's worst same-set load: one DAN's 64-byte frames
       at line rate on both LANs, three frames apart, one SAN's 64-byte frames
       at line rate on the interlink, and the host sending 64-byte frames
       with no gaps, for 15,000 frames per port. The LAN clocks differ by
       70 ppm, so the two LANs' copies pass through a whole frame period
       against each other. Scrubbing is on, and the node table is searched
       for the DAN and drop entries read through the registers throughout.
       In the shared form the host sends as the interlink's SAN, so one proxy
       entry takes both streams, and in ``top_worst_rate_short_host`` it
       sends 20-byte frames, one line each, as that SAN. No DAN frame may be
       lost or duplicated and no ingress overflow counted. The LANs are oversubscribed, so each frame
       missing there must be an admission refusal. Every counter must match
       the model, and the record rate is printed.
   * - ``top_host_phase``
     - One DAN on both LANs and one SAN on the interlink at line rate in
       64-byte frames, and the host sending 20-byte frames with the SAN's
       source address, back to back. In each step the host stream starts a
       given number of core cycles after a LAN A frame end and runs for 150
       LAN A frames. The first step measures the host frame period, and up
       to 16 steps spread their starts evenly over that period, one core
       cycle apart when it is short. No port may count ``MIB_RX_OVERFLOW``, the interlink must get
       every LAN frame, each frame missing on a LAN must be an admission
       refusal, and the host's rate is printed.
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
   * - ``top_ecc_descriptor_single``
     - A single-bit error injected into a descriptor while both LAN queues
       hold frames, with the leak audit sweeping back to back through the
       whole test under traffic on every port. ``MIB_DESC_CORRECTED`` must
       rise by exactly one, the audit must reclaim nothing, every frame must
       arrive intact, and the cells must return.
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
   * - ``top_egress_link_drop``, ``top_egress_remote_fault``
     - LAN A receives local fault (remote fault in the second test) in the
       middle of a long host frame with more queued behind it. The frame
       must show its leading bytes, the inverted CRC of those bytes and a
       terminate at most 16 port cycles after the fourth fault sequence,
       then remote fault (idle in the second test). The queue must be
       flushed, frames given during the fault refused by LAN A alone,
       ``TX_STOMPED`` raised by one and the cells returned. LAN B and the
       interlink must lose nothing, and LAN A must carry traffic again once
       the link returns.
   * - ``top_oversubscribed``
     - The interlink at line rate in 64-byte frames of PCP 0, 3 and 6, and
       a host frame for both LANs after every eighth, with every LAN class
       strict and low thresholds. Only the lowest class may lose frames,
       each loss must be counted in its class counter, the losses must fall
       in the model's range, and higher-class frames must pass the backlog
       of the lowest (see below).
   * - ``top_port_disable_lan``, ``top_port_disable_lan_b``,
       ``top_port_disable_interlink``, ``top_port_disable_lan_shared``
     - Software disables one XGMII port through ``PORT_ENABLE`` in the middle
       of a long host frame with eleven more queued for it (for both LANs in
       the shared form). That frame must finish whole with a good FCS, the
       frames behind it must be counted in ``MIB_FLUSHED`` and never sent,
       frames arriving at the port must be counted in ``MIB_RX_DISABLED``,
       frames given to it meanwhile must be refused, and the cells must
       return. The other ports must lose nothing (LAN B must send every
       shared frame), and the port must carry traffic both ways once enabled
       again.
   * - ``top_port_disable_brief``
     - LAN A is disabled and enabled again by two commits back to back while
       it sends from a queue shared with LAN B. Each queued frame must be
       sent whole or counted as flushed, LAN B must send all of them, and
       the frames given afterwards must all be sent.
   * - ``top_port_disable_receive``
     - LAN A receives long frames with the LAN B copies three frames behind,
       then the interlink receives long frames. For each port, one round
       disables it in the middle of a frame and another enables it in the
       middle of one. Every frame must be counted once, as received or as
       disabled, and never as a receive error, each LAN A frame received
       must make its LAN B copy a discard, each interlink frame received
       must be sent on LAN A, and every LAN frame must reach the interlink
       once.
   * - ``top_port_disable_host``
     - The host sends long frames for both LANs with gaps between beats, and
       the host port is disabled in the middle of one packet and enabled in
       the middle of a later one. Every frame must leave on both LANs or be
       counted in the host port's ``RX_DISABLED``, and every packet that
       arrives whole while the port is disabled must be dropped.
   * - ``top_both_out_of_window``
     - One DAN restarts its numbering seven times outside a window of 512,
       with one LAN two or three frames ahead, so the copies of the trailing
       LAN arrive out of window while the leading LAN's resynchronization
       run is open. The rounds include a stray frame on the trailing LAN, a
       restart across the wrap, runs left open on both LANs and a loss on
       each LAN. Every unique frame must reach the interlink once, and
       ``MIB_OUT_OF_WINDOW`` and the node entry's highest number and wrap
       count must match the model.
   * - ``top_supervision_learning``
     - Supervision frames received on the LANs (TLV1 types 20 and 21) must
       make a new node, and a node learned as a SAN, a DAN in the node
       table, read by table search, and be counted in ``MIB_SUP_RX``. With
       the node's last-seen times written five ticks back, a supervision
       frame on LAN B must bring that LAN's time to the present and leave
       LAN A's.
   * - ``top_node_counts``
     - 300 pairs of one DAN carry the other LAN's identifier and 140 of its
       LAN A frames a trailer-like tail with a wrong size. The node entry
       must show both wrong-LAN counts at 255 and the size-mismatch count at
       127, and the MIB counters must match the model.
   * - ``top_tables_full``
     - One eighth more SANs than proxy entries send on the interlink, and one
       eighth more DANs than node entries on both LANs, all live. Each table
       must count at least the surplus as evictions, and every SAN's first
       frame must be numbered 0. Every frame must be delivered once, or
       twice with a counted drop eviction, which a DAN learned in the tick
       of a node eviction may cause (see Known issues).
   * - ``top_node_forget``
     - With ``NODE_FORGET`` at 1, a node whose last-seen times on both LANs
       are written five ticks back must be removed by the scrubber within ten
       passes (200 µs), and a node seen in the present tick must stay.
   * - ``top_drop_forget``
     - With ``DROP_FORGET`` at 2 ticks, the drop entry of a copy that only
       LAN A sent must be found at once and gone five ticks later, its late
       LAN B copy must then be delivered, and copies that arrive together
       must still be discarded.
   * - ``top_proxy_forget``
     - With ``PROXY_FORGET`` at 1 and scrubbing off, a proxy entry whose
       last-seen time is written two ticks back must get no supervision
       frame in five ticks while a live entry gets one per tick, and the
       next frame from its source must take the counter held in the entry.
   * - ``top_sup_lans_down``
     - With ``SUP_INTERVAL`` at 0 the box must build one supervision frame
       per tick (3 to 5 in 4 ticks), none while both LANs are disabled, and
       one per tick again once LAN B returns.
   * - ``top_seq_core_reset``
     - An interlink SAN and the box (host frames from the box MAC) send
       before, during and after six core resets of one to 20 cycles, each
       at a random cycle among the frames. The numbers on the LANs must rise
       without a repeat, the numbers after each reset must continue within
       the count of frames given, and the proxy entry must hold the next
       number. After a core and bus reset together both must start again
       from 0.
   * - ``top_seq_refused_gap``
     - An interlink SAN and the box send 5 frames each, 7 more while both
       LANs are disabled and 5 after. The numbers on the LANs must be 0 to 4
       and 12 to 16 for both, because each refused frame takes a number, and
       the proxy entry must hold 17.
   * - ``top_commit_traffic``
     - Broadcast frames from both LANs and the interlink at line rate while
       the broadcast bit of ``HOST_FILTER`` is committed off, on and off
       again. A frame that ends at the pins after a commit has been answered
       must follow the new value. Frames that end from 200 ns before the
       commit to four port cycles after its answer may follow either, and
       the model takes them under either value. It passes in the team
       simulator and under Verilator (``make coverage``). An earlier model
       took a frame of that window under the old value only, so the two
       simulators' different random traffic made it fail under Verilator
       alone.
   * - ``top_commit_threshold``
     - Host and interlink frames build a backlog in class 0 of both LANs, and
       the class 0 threshold of LAN A is committed at 8 cells, far below what
       it holds, then raised again. Every frame LAN A does not send must be
       counted as a refusal, some must be refused, LAN B must send every
       frame, and the cells must return.
   * - ``top_commit_max_len``
     - The interlink's ``MAX_LEN`` is committed at 900 bytes in the middle of
       a received frame of 1,000 bytes or more, and at 1,522 in the middle
       of a later one. Every frame must be counted once, as received or as
       oversize, and each one received must be sent on LAN A.
   * - ``top_audit_traffic``
     - The leak audit every 2,000 core cycles while 1,200 LAN pairs, 600
       interlink frames and 200 host frames of random length run. Free and
       allocated cells, read every 2 µs, must add up to the total, no cell
       may be reclaimed, and no frame may be lost.
   * - ``top_lan_b_fail_live_audit``
     - ``top_lan_b_fail_live`` with the leak audit every 1,000 core cycles
       (``+audit_interval``, which any test takes).
   * - ``top_random_start_lan_to_interlink``,
       ``top_random_start_interlink_to_lans``
     - ``top_lan_to_interlink`` and ``top_interlink_to_lans`` with the state
       of ``bnl_top`` starting from random two-state values instead of
       unknown ones (the simulator's two-state option, seeds 77 and 78).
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
   * - ``top_table_ops``
     - One entry of each table (drop, node, proxy) is learned by traffic,
       found by search, invalidated and written back at its index with
       changed fields and the bits outside the entry layout set. The read
       and the search must return the written entry at that index with the
       unlisted bits zero. After a second invalidate the read and the search
       must miss. Every access must end with ``done`` set, ``busy`` and
       ``error`` clear, ``STATUS.table_busy`` clear and
       ``TABLE_ACCESS_DONE`` raised.
   * - ``top_trailer_tags``
     - Frames with one and with two VLAN tags from three nodes each: valid
       pairs, pairs with a wrong size field on both LANs (tags counted in
       the LSDU, one too large, one too small) and pairs whose LAN A copy
       carries LanId 0xB. Valid and wrong-LAN pairs must reach the interlink
       once and both mismatched copies unchanged. The node entries must
       show 12 size mismatches (SAN) and 6 wrong-LAN frames on LAN A, and
       ``WRONG_LAN_A``, ``SIZE_MISMATCH`` and ``NO_TRAILER`` must rise by
       12, 24 and 24 and match the model.

The min and max builds run the main path both ways, an uncorrectable buffer
word in a frame queued for both LANs (as ``top_ecc_buffer_double``) and
the oversubscription test, and one skew test each.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``top_min_lan_to_interlink``, ``top_min_interlink_to_lans``,
       ``top_max_lan_to_interlink``, ``top_max_interlink_to_lans``
     - As ``top_lan_to_interlink`` and ``top_interlink_to_lans``.
   * - ``top_min_ecc_buffer_double``, ``top_max_ecc_buffer_double``
     - As ``top_ecc_buffer_double``.
   * - ``top_min_oversubscribed``, ``top_max_oversubscribed``
     - As ``top_oversubscribed``. With two classes, PCP 0 and 3 share class
       0 with the host frames and PCP 6 takes class 1.
   * - ``top_min_skew_evict``
     - LAN A sends 2,048 frames at line rate before LAN B sends their
       copies, twice the drop table. At least 1,024 evictions must be
       counted, no frame may reach the interlink a third time, the second
       deliveries may not outnumber the evictions, and the discards
       counted plus the second deliveries must equal the copies the model
       discards.
   * - ``top_max_skew_line_rate``
     - As ``top_skew_line_rate``, 4,000 frames of skew with no eviction.

Oversubscription rule
~~~~~~~~~~~~~~~~~~~~~

The model gives the range of refusals on each LAN in ``top_oversubscribed``
from the offered load and the line rate. Every frame leaves the LANs as 70
bytes, which is 90 byte times (72 ns) with the preamble and the 12-byte
average gap. We take the window from the start of the LAN's first frame to
the last word of the last frame offered at the pins.

- The LAN sends back to back at line rate within 100 ppm, as the admission
  rules of the interface note require of a port with frames queued, less
  two frames cut at the ends of the window, so over the window it sends between
  ``sent_min`` and ``sent_max`` frames. ``sent_max`` also counts the
  96 port cycles by which the last admission may follow the last word.
- An admitted frame not yet sent at the end of the window waits in the
  lowest class (at most its threshold, 64 cells of one frame each), in a
  loaded class above it (two frames each, derived below) or past the queues
  (the four frames that the interface note allows).
- The refusals must lie between offered − ``sent_max`` − queued and
  offered − ``sent_min``.

A frame above the lowest class may wait no longer than the admission, the
frame on the wire, the four frames past the queues and two frames for each
loaded class above the lowest (18 frame times with eight classes, 16 with
two). A frame of the lowest class must be seen to wait at least twice that,
or the test has not built the backlog it needs. The allowance of two frames
per higher class is derived in the testbench. Under strict priority such a
frame waits at most five frame times (72 ns each) after its admission, and
its class is offered one interlink frame in three (every 201.6 ns), so no
more than two of its frames arrive in that wait. The four frames past the
queues, the 96-port-cycle admission bound and the largest average gap of a
busy port are stated under Admission in the interface note.

Admission bounds in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bnl_top_checker``, bound to ``bnl_top``, checks two of the admission bounds
of each XGMII port in every top-level test.

- ``a_admission_latency``: every admission query comes at most 96 port
  cycles after the frame's last word at the receive pins. Frames are matched
  in order from the pins through the line writer, where dropped frames leave,
  to the query. The match is given up for the rest of a run at a core reset,
  a port that is not usable, a frame that the MAC reports in error or that
  finds no buffer, or a frame whose length at the line writer differs from
  its length at the pins, so tests of those cases time fewer frames.
- ``a_frames_past_queues``: at most four frames of a port are taken by its
  reader and not yet sent whole, counted from the reader's handshake to the
  terminate character at the transmit pins. The count starts again while the
  port is not usable. The assertion is armed only by
  ``+frames_past_queues_note``, in ``top_oversubscribed_past_queues``, which
  fails (Known issues). Every run prints the largest count of each port.

The count of frames past the queues worked out from the RTL's depths, for
frames of at least 60 stored bytes, is eight:

- The reader holds one prefetched frame and up to two loaded frames whose
  last word the editor has not taken, as its output FIFO of two 32-byte
  lines keeps the last line of one frame while the next is read.
- After the reader a port has about 38 words of storage: 13 in its editor
  context (input FIFO 2, setup stages 4, sequence step 2, correction step 3,
  output FIFO 2), 17 in the transmit crossing FIFO with its output register,
  and 8 in the MAC's prefetch and pipeline. Frames leave the editor as at
  least 8 words (60 bytes) or 9 on a LAN (66 bytes with the trailer), so the
  last words of at most five frames fit in it.

Host frames shorter than 33 bytes fill a single line in the reader and fewer
words before the editor pads them, so more of them fit. The largest counts
seen are below, from the runs of ``python3 tools/run_tests.py`` named in
the table.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - Frames past the queues (LAN A, LAN B, interlink)
     - Admissions timed per port
     - Latest admission (port cycles)
   * - ``top_lan_to_interlink``
     - 0, 0, 6
     - 220, 220, 0
     - 16
   * - ``top_line_rate``
     - 7, 7, 3
     - 1,000 each
     - 20
   * - ``top_oversubscribed``
     - 7, 7, 0
     - 0, 0, 3,000
     - 15
   * - ``top_oversubscribed_past_queues`` (fails)
     - 7, 7, 0
     - 0, 0, 3,000
     - 15
   * - ``top_worst_rate``
     - 7, 7, 3
     - 15,000 each
     - 20
   * - ``top_worst_rate_shared``
     - 7, 7, 3
     - 15,000 each
     - 20
   * - ``top_worst_rate_short_host``
     - 10, 10, 4
     - 15,000 each
     - 20

No admission came later than 20 port cycles after its frame's last word,
against the bound of 96. In ``top_oversubscribed`` frames arrive only on the
interlink and the host, so the LANs time no admission. The largest counts of frames past the queues
exceed four in every test that loads a port, which is the finding of DR-54.
With seven frames the lower end of the refusal range of
``top_oversubscribed`` would be 493 rather than 496, and the test's 505
refusals lie inside both. The third bound, the average gap of a busy port, is
not asserted in the RTL.

Long runs
~~~~~~~~~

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

Planned tests
~~~~~~~~~~~~~

These top-level tests are planned and not yet written:

- the register access rules and counter scopes listed as unchecked under
  Results
- ageing of node and proxy entries by the tick counter itself, which takes
  at least 16.777 ms of simulated time (``top_node_forget`` and
  ``top_proxy_forget`` write old last-seen times instead)

Results
-------

Each figure below was printed by its test on this tree, in a run of these
tests by the runner of ``make test``. The latency, PTP, rate and gap figures
are given with the budgets in the architecture note.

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
     - The dissector checked 484 frames, 34 of them supervision frames, with
       no error and no LAN frame left undecoded.
   * - ``top_worst_rate``
     - 68,731 records in 579,688 core cycles, 11.86 per 100 cycles, of which
       5.18 are the DAN's and 4.09 the host's. The two LANs' copies ended in
       the same core cycle at times. No ingress overflow, no DAN frame lost
       or duplicated, and all 48,947 frames missing on the LANs refused by
       admission.
   * - ``top_worst_rate_shared``
     - 11.86 records per 100 core cycles, one proxy entry taking 38,731
       interlink and host records (one per 15 cycles), with the same
       outcome.
   * - ``top_worst_rate_short_host``
     - 103,694 records in 579,689 core cycles, 17.89 per 100 cycles, of
       which 10.13 are the host's, against 12.5 that the host's line slots
       allow. No ingress overflow and no DAN frame lost or duplicated. The
       host was held at the record queue's hold level.
   * - ``top_lan_b_fail_live``
     - 1,800 frames, 1,003 of them lost on LAN B: 999 while it was down,
       the cut one, and three dropped in the fault window after the return.
       None lost or duplicated at the interlink and no eviction. LAN B
       flushed 29 frames, refused 563 and stomped one.
   * - ``top_lan_a_fail_live``
     - 1,800 frames, 1,001 of them lost on LAN A in the same way, one of
       them in the fault window. None lost or duplicated at the interlink
       and no eviction. LAN A flushed 30 frames, refused 612 and stomped one.
   * - ``top_egress_link_drop``
     - Terminate 7 port cycles after the fourth local fault sequence, with a
       bound of 16 (6 after the fourth remote fault sequence in
       ``top_egress_remote_fault``). The frame was cut at 476 bytes, and LAN A flushed five
       frames (the four queued behind it and the cut frame itself).
   * - ``top_oversubscribed``
     - Of 3,375 frames offered to each LAN, LAN A refused 506 and LAN B 505,
       all in class 0, against a range of 496 to 581. Higher-class frames
       waited at most 10.1 frame times (bound 18), and class 0 frames up to
       232.1.
   * - ``top_min_oversubscribed``
     - Two classes: LAN A and LAN B each refused 506 against 498 to 581.
       Class 1 waited at most 9.1 frame times (bound 16), class 0 up to 107.0.
   * - ``top_min_skew_evict``
     - 2,048 frames of skew on 1,024 drop entries: 3,048 evictions (1,024 at
       least), 2,036 frames delivered twice and none three times.
   * - ``top_skew``
     - 40 pairs released, all 40 with their copy ends within a core period
       (the closest 0.42 ns apart), and each reached the interlink once.
   * - ``top_both_lose``
     - 1,200 pairs with 11 copies lost on LAN A and 17 on LAN B, no
       duplicate, no eviction, and 6 out-of-window frames as in the model.
   * - ``top_both_lose_window_1``
     - 1,200 pairs with 12 copies lost on LAN A and 13 on LAN B, no
       duplicate, no eviction, and 1,192 out-of-window frames as in the
       model. On the RTL that numbered frames by the resynchronization runs,
       frame 33,967 of the restarted node reached the interlink twice.
   * - ``top_host_phase``
     - 11 steps one core cycle apart, with a first host frame period of 11
       core cycles, on RTL without the host hold at the ingress arbiter. The
       host sent 9.77 frames per 100 core cycles, 9.44 in the slowest step.
       No ingress overflow on any port, and all 6,177 and 6,176 frames
       missing on LAN A and LAN B refused by admission.
   * - ``top_port_disable_lan``, ``top_port_disable_lan_shared``,
       ``top_port_disable_lan_b``
     - The disable landed 432 bytes into frame 7 of 12. That frame
       finished whole with a good FCS, 4 frames were flushed, 20 refused and
       15 dropped at the MAC.
   * - ``top_port_disable_interlink``
     - The disable landed 440 bytes into frame 8 of 12. It finished whole,
       3 frames were flushed, 20 refused and 15 dropped at the MAC.
   * - ``top_port_disable_brief``
     - LAN A sent 7 of the 12 queued frames and flushed 5.
   * - ``top_port_disable_receive``
     - The frame caught by a disable was received whole on LAN A and on the
       interlink. Each port counted 7 received and 5 disabled, all 7 LAN A
       frames made their LAN B copy a discard, and LAN A sent all 7 interlink
       frames. The enable rounds counted 5 received and 7 disabled.
   * - ``top_port_disable_host``
     - The packet caught by the disable was dropped and the one caught by the
       enable was passed. The host port counted 8 received and 4 disabled,
       and both LANs sent the 8.
   * - ``top_commit_max_len``
     - The frame caught by each change was dropped as oversize when the
       maximum fell and received when it rose, 6 of 12 each way.
   * - ``top_both_out_of_window``
     - 35 frames out of window, the same as the model, with no frame lost or
       delivered twice.
   * - ``top_proxy_forget``
     - 5 supervision frames for the live proxy entry and none for the stale
       one in 5 ticks. The stale entry's source took number 500.
   * - ``top_sup_lans_down``
     - 4 supervision frames built in 4 ticks with both LANs up, 0 with both
       disabled, and 5 with LAN B back.
   * - ``top_tables_full``
     - 576 SANs left 64 proxy evictions (the surplus exactly), and 1,152
       DANs 152 node evictions (128 at least).
   * - ``top_seq_core_reset``
     - 461 SAN frames and 173 box frames reached the LANs over six core
       resets, with numbers up to 556 and 189 and none repeated.
   * - ``top_commit_threshold``
     - LAN A sent 119 frames and refused 55, all while its threshold was
       lowered. LAN B sent all 174.
   * - ``top_audit_traffic``
     - 292 reads of ``FREE_CELLS`` under traffic, at most 38 cells
       allocated, no cell reclaimed and no frame lost.
   * - ``top_regs_rx_overflow``
     - With a 3.0 ns core clock, 72 of 300 line-rate frames overflowed on
       LAN A and 70 on LAN B, and every other frame was received.
   * - ``top_regs_same_cycle``
     - All 100 read and write pairs were accepted on one edge. Each of the
       40 reads beside a write of the same register returned the old value.
   * - ``top_regs_counters``
     - Exhausting the buffer behind the held host port left 30 of 200
       interlink frames without a cell. A supervision interval of one tick
       built 8 frames in 150 µs, each sent on both LANs.

``make test-long`` has not been run on this tree. In its last run, on an
earlier RTL, ``top_seq_wrap_twice`` sent 140,000 frames with 6,924 LAN B
copies lost, counted 5 evictions, and lost no unique frame and delivered
none twice.

Wall times depend mostly on the load of the machine. In the run above, with
three tests at a time and a load average of 40 to 70 on 8 cores, a short
test (``top_commit_pending``) took 47 s, ``top_max_skew_line_rate`` 336 s
and ``top_lan_a_fail_live`` 827 s.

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
``top_regs_flush_held_host``), the receive error counters of the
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

Line and branch coverage is measured in Verilator, which runs the tests of
the ``tests.list`` files itself (``make coverage``). The simulator of
``make test`` counts neither. ``dv/scripts/coverage.py`` builds one model per
testbench, runs all of that testbench's tests on it and merges the data of
the passing runs with ``verilator_coverage``, which also writes it as lcov
data. lcov then gives the lines and branches per unit (``rtl/<unit>/``) and
for the block, and the script checks them against the floor and reports
every cover point by name with its count. An HTML report of the uncovered
lines and branches is written to ``build/coverage/html/``.

The floor is taken on the default build (``dv/top`` with
``rtl/build/default.f``). The min and max builds read the same RTL files at
other sizes, and their tests run in ``make test``, so they are not built for
coverage (``COVERAGE_SKIP_FOLDERS`` in the Makefile). The tests that the
Makefile leaves out of the coverage run are listed there with their reasons
(``COVERAGE_SKIP``). Leaving a test out can only lower the figures.

``make coverage`` fails when the block or any unit is under 90% of its lines
or branches, when a cover point is missed, when a cover point named in the
plan is absent from the data, and when a model does not build or a test does
not pass under Verilator. A test listed in ``dv/known_failures.list`` is
reported but does not fail the run, and its data is left out.

Only the design is counted. Testbench, checker and bind files are built
without line and branch points (they keep their cover points).
``dv/coverage_exclusions.txt`` holds each exclusion of design lines with its
reason. A whole file is removed from the lcov data, and a line range is
built without coverage points, because lcov cannot remove lines by number.
Files that only the place-and-route build reads (the macro wrappers of the
RAMs) are not in any testbench and are not counted.

The figures below come from ``make coverage`` within ``.ci/run`` on a clean
clone of this tree, confined to six cores (``taskset -c 2-7``, 6 jobs) on a
machine shared with other jobs. Every test of the coverage run passed but
the two known failures (``top_seq_restart`` and
``top_oversubscribed_past_queues``), whose data is left out, and 186 of the
186 cover points were hit. The run took 1,979 s of wall time and 7,730 CPU
seconds (Verilator 122, C++ builds 2,543, runs 5,065). The C++ build of the
top-level model took 501 s (1,068 CPU seconds), and the longest runs were
``top_regs_counters`` (522 s), ``top_worst_rate`` (297 s) and
``top_worst_rate_short_host`` (294 s).

===========  ======================  ========================
Unit         Lines                   Branches
===========  ======================  ========================
``bufmgr``   99.5 % (750 of 754)     99.3 % (3788 of 3816)
``cdc``      100.0 % (128 of 128)    99.4 % (1173 of 1180)
``common``   100.0 % (7 of 7)        100.0 % (158 of 158)
``editor``   99.6 % (256 of 257)     96.8 % (568 of 587)
``fwd``      99.6 % (268 of 269)     99.3 % (136 of 137)
``ingress``  99.7 % (347 of 348)     99.0 % (502 of 507)
``mac``      98.8 % (580 of 587)     91.9 % (2451 of 2667)
``mgmt``     96.9 % (727 of 750)     96.8 % (276 of 285)
``port``     100.0 % (5 of 5)        100.0 % (48 of 48)
``sup``      100.0 % (166 of 166)    100.0 % (76 of 76)
``tables``   99.9 % (966 of 967)     97.1 % (5393 of 5556)
``top``      100.0 % (3 of 3)        no branches
``tsu``      100.0 % (44 of 44)      100.0 % (98 of 98)
Block        99.1 % (4247 of 4285)   97.0 % (14667 of 15115)
===========  ======================  ========================

Line and branch counts follow lcov's rules, so they are not comparable with
the figures of the earlier script, which counted 2,030 lines and 1,589
branches for the block.

The test sequence of ``bnl_tb`` is one initial block, and Verilator copies
every task and module function it calls into that block at each call site.
The result is one C++ coroutine, which Verilator cannot split. Two helpers
made most of it: the handshake loops of a register access and the frame
builders. A register access now hands its request to a read or a write
server process in ``bnl_axil_master`` and waits for the answer, and the
channel delays are still drawn in the caller. The frames are built in static
class functions, which stay functions of their own. On the default build
this took the coroutine from about 642,000 to 345,000 lines (44 MB to 23 MB
of C++) and the Verilator run of the top-level model from 151 to 42 CPU
seconds.

Verilator splits the rest of its output into small files and functions, which
make compiles side by side at ``-O1``. The coroutine's file is compiled at
``-O0``. DFG stays off, because it folds the node table's SECDED decoder into
one expression of about 120,000 lines.

The models are built one after the other, the top level first, each with
``COVERAGE_JOBS`` compile jobs. A model's tests start on ``COVERAGE_JOBS``
runners as soon as it is built, the longest of an earlier run first (from
``make test`` or an earlier coverage run). The script reads the names of
the cover points from Verilator's data, because the lcov data gives them by
line only.

Formal
------

Formal proofs run in SymbiYosys at small sizes. ``make formal`` runs the
default tasks of every job with two processes, each job under a wall-clock
limit of 2,400 s (``FORMAL_TIME_LIMIT``). A job passes only when the tool exits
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
     - 71 s
   * - ``dv/formal/bnl_bufmgr_audit.sby``
     - Cell conservation on 4 cells (1 KiB, the smallest buffer size a build
       takes, in two bitmap words of two) with allocation, release and the
       leak audit, the owed masks abstracted to one bit per handle that can
       empty at any time while the release queue has room. Free plus
       allocated cells equal the total, both counts match the cells held, no
       free cell is held, and neither a release nor an audit reclaim frees an
       uncommitted or live cell. Unbounded, by induction over two steps. The
       cover task reaches a release at step 13, a finished sweep at step 14
       and an orphan reclaimed beside a release at step 19.
     - 30 s
   * - ``dv/formal/bnl_bufmgr_cells.sby``
     - The same properties with the real owed masks, their clears and
       next-pointer recoveries, and the rules that tie the owed masks to the
       abstraction above. On 4 cells they are proved without a bound by the
       same induction (``prove``), and ``prove_cover`` reaches a finished
       sweep at step 14, a release at step 16 and a reclaimed orphan at step
       22. On 32 cells (8 KiB) they are bounded at 12 cycles (``bmc``),
       which covers pops, drops, commits, clears and recoveries but not a
       release (cover step 16), so releases and the audit rest on the 4-cell
       proofs. The owed masks apply their requests a cycle late, so the
       harness also requires each registered request to name at most one
       handle, a staged set to name a handle that is neither owed nor being
       released, and the handles kept by a recovery to be registered only in
       the cycle that clears.
     - 36 s
   * - ``dv/formal/bnl_ingress_bound.sby``
     - The arbiter serves the ports round robin, a waiting port before any
       other port twice, the host channel at least once in eight cycles
       while it waits, and never while the record queue is at its hold level
       (``order``, every input free, unbounded by induction over two steps).
       With the real arbiter and line writers, ports at line rate, the host
       unconstrained and the pipeline's take rate as the interface note
       requires, no port holds more than 8 words on the core side
       (``bound``, bounded at 40 cycles from reset, see below). The
       invariants of the harness on the words in flight and the record
       queue are proved without a bound (``lemmas``, induction over four
       steps), among them that the host's queued records and its last lines
       on the way never take all four record places. The bound itself has
       no unbounded proof.
     - 40 s, run alone at a load average near 21

The wall times are those of one passing ``make formal`` run on the RTL of
this tree, 137 s in all, on an 8-core machine shared with other work (load
average near 2). The four tasks of the table job run two at a time, and its
cover task is the longest (71 s, against 28 s for ``prove``, 25 s for
``prove_node`` and 43 s for ``prove_proxy``).

The times of ``bnl_bufmgr_cells.sby`` in the table are from before the owed
masks were pipelined. Since then its tasks were run one at a time with
``sby`` on a machine with a load average near 65 on 8 cores, not as one
``make formal`` job. ``prove`` passed by induction after 1,172 s of wall time
and 145 s of process time, against 35 s before, so the job will likely pass
the 300 s limit of ``make formal`` only on a quiet machine, and that was not
shown. ``cover`` passed at depth 17 in 181 s (25 s of process time), and
``prove_cover`` passed in 190 s (42 s) on the harness before its invariants
for the recovery's registered handles were added. ``bmc`` was not run
again.

After the allocator counts were changed (DR-53) both jobs were run with
``sby`` at a load average between 25 and 37, with every task passing. The
limit of 600 s in the job files counts from the start of the call, so the
tasks that ran into it behind a slow task of the same call were run again
alone. In the cell job ``prove`` passed in 389 s (141 s of process time) and
``prove_cover`` in 39 s, and alone ``cover`` passed in 114 s and ``bmc`` in
472 s, after one run alone that stopped at the limit after depth 10. In the
audit job ``prove`` passed in 583 s and ``cover`` alone in 42 s. These
tasks were not run as one ``make formal`` job.

Both harnesses reduce the descriptor table to the last descriptor written
per handle with the real read latency, and any answer may come back
unreadable. The inductions rest on invariants stated in the harnesses beside
the properties:

- every cell is in exactly one of the free bitmap, the prefetch FIFO, a
  writer's open frame or a committed frame, and the uncommitted bitmap is
  the prefetch FIFO plus the open frames;
- the prefetch FIFO holds distinct cells and never overflows, counting the
  pick already under way;
- live frames are disjoint and their stored descriptors name exactly their
  cells, handle cell first;
- every handle in the release pipeline is releasing and appears once, every
  copy of a descriptor in flight equals the stored one, and the reads out
  plus the answers waiting never exceed the freeing queue;
- while the audit walks or drains, each live frame is marked, or its read
  is still ahead (in the walk, the request register or in flight), or the
  sweep is tainted; while it reclaims, every live frame is marked and no
  read is out;
- the words in the reclaim pipeline follow the sweep one stage apart, and
  the cells found in them are committed cells of no live frame;
- with the real owed masks, no owed handle is releasing, the release
  backlog holds only releasing handles, and a handle in the release pipeline
  is no longer in the backlog.

The invariants that can be written on the RTL alone are also concurrent
assertions in ``bnl_bufmgr_checker.sv`` and ``bnl_bufmgr_fifo_checker.sv``
(``a_alloc_count``, ``a_prefetch_room``, ``a_prefetch_cells``,
``a_audit_idle``, ``a_audit_request``, ``a_reclaim_untainted``,
``a_reclaim_in_sweep``, ``a_reclaim_count``, ``a_live_frames_marked``,
``a_release_room``, ``a_release_handles`` and ``a_pointers``), beside
``a_conservation``, ``a_free_count`` and the rules listed in the harness.
The checker also times the sweeps (``a_sweep_spacing``). With the interval
unchanged since the last sweep ended, the audit must wait exactly one cycle
more than the interval, and after a reset it must start in the second cycle.
A sweep after a change of the interval is not checked.
The checker keeps the cells of the last descriptor committed per handle, so
the rules on live frames are checked there too (``a_live_cells_allocated``,
``a_release_spares_live``, ``a_reclaim_spares_live``). The rest need the
harness's record of which cells a writer holds.

========================================  ================  ============  ========
Job and task                              Engine            Depth         Run time
========================================  ================  ============  ========
``bnl_bufmgr_audit.sby`` ``prove``        ``smtbmc yices``  induction, 2  30 s
``bnl_bufmgr_audit.sby`` ``cover``        ``smtbmc yices``  20            2 s
``bnl_bufmgr_cells.sby`` ``prove``        ``smtbmc yices``  induction, 2  35 s
``bnl_bufmgr_cells.sby`` ``prove_cover``  ``smtbmc yices``  24            5 s
``bnl_bufmgr_cells.sby`` ``bmc``          ``abc bmc3``      12            25 s
``bnl_bufmgr_cells.sby`` ``cover``        ``smtbmc yices``  17            10 s
``bnl_ingress_bound.sby`` ``order``       ``smtbmc yices``  induction, 2  13 s
``bnl_ingress_bound.sby`` ``lemmas``      ``smtbmc yices``  induction, 4  16 s
``bnl_ingress_bound.sby`` ``bound``       ``abc bmc3``      40            39 s
========================================  ================  ============  ========

The times are the wall-clock times sby reported in the ``make formal`` run
above, where the tasks of a job run two at a time. The ingress job's times
are from ``make formal FORMAL_JOBS=dv/formal/bnl_ingress_bound.sby``, the
target run on that job alone, in the same way, at a load average near 21 on
8 cores. The buffer-manager and ingress jobs carry a time-out of 600 s of their
own, below the target's limit of 2,400 s.

The induction on 32 cells did not finish within 12 minutes with yices or 10
minutes with bitwuzla, and the bounded check reaches 14 cycles only after
four minutes, so the 32-cell tasks stay at 12 cycles and leave the
invariants out.

No job yet proves that a handle is released once after its last owed bit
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
- the compare stage's read ways are the words as the RAM holds them now, the
  late ways are the data of the pending write line, and the late bypass
  select of a bank is set when the pending write lands on the set of that
  bank which the operation at the compare reads, so the view that the
  compare picks is the table after the write;
- from target selection on, a lookup's target way is the only place among
  its candidate sets that can hold its key;
- the RAM words stay error-free, every bank's copy of the write line is the
  same, and the pending write leaves no key twice.

Three deliberate faults, each applied to a copy of the engine with the
split compare stages, were run against the ``prove`` task: an interlock window one slot short, the late
bypass select held off and the early bypass held off. Each makes the
induction fail: the short window at ``a_interlock``, the missing late bypass
at the invariant on its select and the missing early bypass at the
registered line. From reset, bounded runs with the cover task's inputs
reach both failures in reachable states at step 16: with the short window a
write onto a set that a younger read has taken, and with the late bypass held
off a bypassed write that its select misses.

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

Ingress bound
~~~~~~~~~~~~~

The harness (``dv/formal/bnl_ingress_bound_formal.sv``) joins the ingress
arbiter and the four line writers through a two-cycle stand-in for the
parser, which may also drop any frame at its last word. Each port writes
64-byte frames (8 words) at most one word per 3.67 core cycles, with two
idle port cycles after each frame, and its FIFO is a count. The host and
supervision streams are free inputs. The record queue has the buffer
manager's four places and hold level of two, and the pipeline may take a
record in any cycle, but never falls more than 10 cycles behind one take per
10 cycles while records wait. Cells are always at hand, and the time
pipeline never holds a last word. The property is ``a_fill_bound``: no port
count exceeds 8 words. With the 7 words that the pointer round trip can add
on the port side, that fits the 15 usable entries.

The ``lemmas`` task proves, by induction over four steps and with the bound
left out, the invariants that hold the harness together:

- a port FIFO count agrees with the words written and read, and the arbiter
  holds a port open exactly while its frame is partly read;
- for every source, the arbiter's line position is the line writer's
  position after the words in flight land, and the arbiter's registered
  line-close flags agree with it;
- every port word in flight, and every gather line of a port writer, carries
  the first and last flags of its place in the frame, and a port writer's
  frame state is never failed and names one cell once its first line is
  written;
- a writer holds at most two lines, counting the open line and those that
  words in flight will close, so no gather line is overwritten;
- the record queue holds at most four records, and the harness's count of
  how late the pipeline runs stays below 20;
- the host's records in the queue and its last lines still on the way
  (``a_host_places``) never exceed three, so one record place is always
  left to the ports.

Only the last of these needs the hold. On a copy of the arbiter without it
(a scratch copy, not kept in the tree) the other invariants still pass
``lemmas``, while a bounded run of the same harness breaks ``a_host_places``
at step 17, and with the stimulus of ``ingress_bound_random`` both the
harness and the checker report it within 80 cycles. The host share alone
does not give the bound, because it says nothing about how long the ports
wait for the places that are left.

The ``bound`` task checks ``a_fill_bound`` from reset to 40 cycles, and
shows little on its own. A copy of the arbiter without the hold also passes
it (checked to 64 cycles), while the random runs below overflow a port FIFO
of that copy within 650 cycles. The ``prove`` task is the same property
without a bound, by ``abc pdr`` with the invariants of ``lemmas`` taken as
assumptions. That is sound because ``lemmas`` proves them without assuming
the bound. Run before ``a_host_places`` was added, it gave no answer in 30
minutes of wall time under sby, at a load average near 27 on 8 cores, with
PDR at its fourteenth frame. A second run with ``a_host_places`` among the
assumptions gave no answer in 14 minutes, at its thirteenth frame. With the
invariants assumed, an induction over 12 steps fails from a port count
already at 8, which only a normal write-slot wait then pushes to 9, so the
bound is far from inductive. We expect an unbounded proof to need an
invariant over several frames that limits how often the record queue can be
full at a port's write turn while the host is held, and no such invariant is
written yet. The ``cover`` task found no port's last line waiting for a
record place, which is where a FIFO grows, within 26 cycles before its
10-minute limit, in a run before the invariants were added, and it was not
run again. Neither ``prove`` nor ``cover`` is a default task.

The take rate is an assumption of the harness. The decision pipeline is not
shown to keep it. ``tables_decide_interlock_window`` checks that every
record is taken within 20 cycles of being offered and that at least 11
records per 100 cycles are taken over the whole run, which does not bound
how far the pipeline falls behind one take per 10 cycles over a shorter
stretch.

The same bound is a concurrent assertion of
``dv/formal/bnl_ingress_bound_checker.sv`` (``a_fill_bound``,
``a_write_at_bound``, ``a_host_places`` and ``a_host_held``), bound into the
harness in ``ingress_bound_random`` and ``ingress_bound_late_takes`` of
``make test``, together with ``a_take_due``, which fails a run whose
stimulus breaks the take rate that the bound assumes. The harness's own
invariants run in these tests as immediate assertions. The tests run 200,000
cycles with random host frames, and the second lets the pipeline take each
record as late as the premise allows. They report a peak of 4 and 2 words.
The arbiter's own properties are also the concurrent assertions of
``bnl_ingress_arb_checker`` in every top-level test.

Protocol models
---------------

Three Murphi models, described with their limits in ``model/README.rst``, are
run with ``make model`` outside CI, each verifier on three threads under a
limit of 300 s. The discard model checks the duplicate-discard protocol over
two LANs with losses on either or both, skew, eviction, wraparound and one
node restart, and the decision pipeline model steps the pipeline cycle by
cycle with its tables, interlock and the admission-before-write-back order.
The HSR ring model is described below. All three are explored exhaustively.

To finish within the limit, the discard model was cut to a 3-bit sequence
number, a drop table of two sets of one way, and one frame in flight per
LAN, with a restart bound of 2, a quarter of the space as in the RTL. It runs
at windows of 1, 2 (a quarter of the space, like the reset value of
``SEQ_WINDOW``) and 7 (past half the space, like 65,535). The window enters
neither the numbering nor the limits, so the three runs explore the same
states. The window and the resynchronization
runs are left out, because they only count frames and never change an
extended number. The two LANs are a scalarset, so states are explored up to
their swap.

The cut leaves out two things that matter at full size. At the cut size a
late copy and a jump ahead together never reach the distance at which the
restart rule takes a frame for a restart, so the model cannot show the rule
firing without a restart. The late-copy limit excludes that at full size,
which the interface note argues and no run checks. Skew between the two LANs' latest frames beyond the frames in flight
is not modelled either.

=================================  ============================  =======  =========
Model (``make model``)             Result                         States  Time
=================================  ============================  =======  =========
``decision_pipe``                  no error, complete            564,015  42 s
``prp_discard``, window 1          no error, complete            266,370  30 s
``prp_discard``, window 2          no error, complete            266,370  26 s
``prp_discard``, window 7          no error, complete            266,370  24 s
``prp_discard``, ``PlanResync``    counterexample, as expected    56,651  4 s
``prp_discard``, ``NoStraddle``    counterexample, as expected   218,182  23 s
=================================  ============================  =======  =========

The figures are from one run of ``model/run.sh``, the script behind ``make
model``, with the verifiers on three threads, on a shared machine whose load
average was near 35 on eight cores. With several threads the search order varies, so the variants' state
counts and traces differ from run to run.

The ``PlanResync`` counterexample is repeated by the directed test
``tables_decide_late_copy``, and the ``NoStraddle`` counterexample by
``tables_decide_straddle``. The earlier rule's failures are kept as directed
tests: one run shared by both LANs (``tables_decide_both_out``), numbering
from an open run (``tables_decide_stray_copy``) and alternate losses on
both LANs at a window of 1 (``tables_decide_both_lose``).

HSR ring model
~~~~~~~~~~~~~~

``model/hsr_ring.m`` checks the ring rules of the HSR modes before their RTL
is written. The box sits in a ring of three nodes with a drop table of three
entries, each with a mask of the ports its frame arrived on. Its links lose
frames and one may break, a source may stop removing its own frames, and the
interlink refuses frames at random. Its second configuration
(``hsr_coupling``) makes the third node the partner RedBox of the same PRP
network, with port 2 as PRP LAN A and a third arrival bit. What each run
checks, its size and what the cut leaves out are in ``model/README.rst``.

The variants must each stop at a counterexample. They keep the earlier
rules that the model ruled out: replacing complete entries first, inserting
only when the interlink admits, a table smaller than the round trip needs,
and PRP LAN A frames that reach the host without the table.

=====================================  ===========================  =========  ======
Model (``make model``)                 Result                          States  Time
=====================================  ===========================  =========  ======
``hsr_ring``                           no error, complete             318,872  13 s
``hsr_coupling``                       no error, complete           2,430,351  132 s
``hsr_coupling_lan``                   counterexample, as expected      2,501  0 s
``hsr_ring_complete``                  counterexample, as expected    280,971  7 s
``hsr_ring_complete_nohold``           counterexample, as expected    775,488  21 s
``hsr_ring_deliver``                   counterexample, as expected     16,055  0 s
``hsr_ring_small``                     counterexample, as expected      9,253  1 s
``hsr_ring_small_nohold``              counterexample, as expected     47,143  1 s
=====================================  ===========================  =========  ======

The figures are from one run of ``make model`` with ``MODEL_THREADS=2``
under ``taskset -c 2-7``, on a shared machine whose load average was near
17 on eight cores. The other models passed in the same run. Their rows above
are from an earlier run on three threads. With several threads the search
order varies, so a variant's state count and trace can differ from run to run.

No HSR RTL or testbench exists yet, so no test repeats these counterexamples.
The HSR top-level tests must cover each of them:

- a source that stops removing a group frame while through unicasts fill the
  drop table (replacement whatever the mask);
- the same source with the interlink refusing the frame on every lap
  (insert when the forward is admitted);
- a healthy loaded ring with through unicasts, in which the eviction counter
  stays at 0;
- a PRP frame arriving at the host from PRP LAN A and from the ring, which
  the host takes once.

Mutants
-------

``dv/mutants/mutants.tsv`` holds planted faults, which are deliberate test
bugs. ``dv/mutants/draw.py`` drew their RTL lines at random from the units
(with a fixed seed) and planted one fault from a fixed list of operator
changes on each, half of them on control lines. Each row gives the old text,
the new text and the tests expected to catch it. ``dv/mutants/run.py``
(``make mutants``) applies each row to a copy of the repository, never to the
design, and runs the row's tests on the copy.

A mutant is killed when a test fails by a check, an assertion or its cycle
watchdog. A copy that does not build, or a run stopped by the wall-clock
limit, is reported as such and is not a kill. A survivor gets a new test or
a proof of equivalence, and at most two are waived, each with its reason in
``dv/mutants/waivers.tsv``. ``dv/mutants/README.rst`` lists the rows of each
of the eleven units and the follow-up of each survivor.

The table holds 36 rows, M01 to M38 without M07 and M24. Both left it because
the line they changed is gone from the RTL. ``make mutants-ci`` runs every row,
as ``MUTANTS_OUT_OF_CI`` is empty.

A row runs its tests in the order of its ``tests`` column and stops at the
first one that fails. The first test is the cheapest that killed the row on
its mutated copy, and the rest of the column follows, so a row that its first
test stops catching still meets every test it met before. Where a row was
caught only by a long top-level test, we ran shorter existing tests on its
copy, and three of them kill it: ``top_port_disable_host`` kills M23 by its
cycle watchdog at 1,000,000 core cycles (the write response never comes),
where ``top_reset_bus`` reached the same watchdog only at 4,000,000, and
``top_small_trailered`` kills M19 and M33.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make mutants-ci JOBS=4``, 36 rows, on a machine shared with
       other jobs
     - 32 killed, M35 proved equivalent by ``dv/mutants/equiv/M35.sby``,
       M20 and M27 waived, and M05 reported with its line gone, in 24 min
       of wall time. The run exits 1 on that row.
   * - ``dv/mutants/run.py --rows M05``, after the row followed its line
     - killed by ``bufmgr_random``
   * - ``dv/mutants/run.py --jobs 3 --rows M36``
     - M36 killed by ``tsu_time_reference``, whose time stamps spread over
       4.66 ns against the 1.94 ns its check allows
   * - ``dv/mutants/run.py --jobs 3 --rows M33``, after the ingress
       service order was stated
     - M33 killed by ``top_lan_to_interlink``, ``top_no_trailer``,
       ``top_max_vlan``, ``top_small_trailered``, ``top_lan_length``,
       ``top_host`` and ``top_ptp_residence``, each through
       ``a_port_order`` of the ingress arbiter's checker
   * - ``make mutants-ci JOBS=2`` on a clean clone, before the columns
       were reordered, on six cores shared with other jobs
     - 33 killed, M35 proved equivalent, M20 and M27 waived, in 61 min of
       wall time and 3,051 CPU s
   * - ``dv/mutants/run.py --jobs 2 --rows`` with the 24 reordered rows
     - each of the 24 killed by its first test, in 9.3 min of wall time and
       494 CPU s, against 2,259 CPU s for the same rows in the run above

Synthesis, netlist simulation and layout
----------------------------------------

``make synth`` synthesizes the full-size build and ``make synth-pnr`` the
place-and-route build, each timed at 575 MHz for the core and 156.25 MHz for
the ports. The clock figures are in the README. Registers are counted in the
cells below, and every RAM macro is a platform fakeram or fakeregfile.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Make target
   * - Full size (``rtl/build/default.f``)
     - 481,447
     - 115,598
     - 145
     - ``make synth``
   * - Place and route (``rtl/build/pnr.f``)
     - 504,344
     - 132,734
     - 41
     - ``make synth-pnr``

Both runs are of this tree, and neither wrote a warning. By the synthesis
estimate of the layout the core clock is met with 41 ps to spare on the
full-size build and with 38 ps on the place-and-route build, both on paths
into the node table's write line (from the node kind register and from the
coarse time). The port clocks have at least 1,804 ps to spare on the
full-size build.

Synthesis also times the core clock with ideal clocks and wires estimated
by fan-out alone, before any repair. By that count the worst path misses
1,739 ps by 205 ps on the full-size build, from the node kind register to
the node table's write line. Next come the allocator's free cell count
(199 ps short, from the drain index of line writer 2) and the queue
counters of forwarding port 3 (191 ps short). On the place-and-route build
the worst path is 61 ps short, from the ingress arbiter's grant to the
parser's supervision address check. An earlier synthesis of the tree with
DR-53 but without the relearn rule had the allocator counts off the 20
worst endpoints and its worst path 133 ps short, so the allocator count
result of DR-53 did not hold in this run. Before DR-53 the 17 worst
endpoints were the allocator's counts, 486 ps short.
The unit layout of the buffer manager at 64 KiB meets WC setup with
18.9 ps to spare (``make pnr``, see Unit layouts), but the allocator counts
at full size have not been laid out.

``make synth-check`` finds no path from an input pin to an output pin of
either netlist.

``make gate`` runs the synthesized netlist of the full-size build with the
ASAP7 cell models and our own behavioural models of the RAM macros
(``dv/gate``). It runs ``top_lan_to_interlink`` and ``top_interlink_to_lans``
of the top-level testbench, the main path both ways, and
``bnl_gate_reset_tb``, which starts the netlist from unknown values, holds
the resets as ``bnl_tb`` does and then requires every control output (the
ready and valid outputs, ``irq`` and the XGMII control lanes) to be known for
4,000 core cycles and the XGMII transmit lanes to be idle. With the resets
never asserted the same check fails, which shows that it can. On the
full-size netlist both traffic tests pass and every control output is known
after reset. ``make gate-pnr`` does the same on the place-and-route build,
and no result of it is recorded here.

Unit layouts
~~~~~~~~~~~~

``make pnr`` lays out the units of the place-and-route build one at a time,
each from the same settings (``syn/config.mk``) and constraints
(``syn/bnl_unit.sdc``), at the slow (WC) and fast (BC) corners. A unit passes
with every net routed, no router DRC violation and no negative setup or hold
slack at either corner. The decision pipeline is laid out flat with its three
hashed tables (run ``decide``), at the place-and-route build's sizes. Its
run fails (see Known issues).

Units are laid out at the size where they have fewer cells. At the reduced
sizes some arrays fall below the 4,096 bits at which the RAM wrapper maps them
onto macros and are built of flops. The forwarding unit and the proxy table
are therefore smaller at full size. ``make pnr`` lays the proxy table out
from a second synthesis, of the full-size build (``PNR_FULL_UNITS``, run
``proxy_table_full``). The forwarding unit's full-size run (``fwd_full``)
did not route clean in three attempts, so it stays at the reduced size (see
Known issues). The node table has 16 macros at
either size, and the drop table's 8,192 entries take 44 larger macros, so
both have more cells at full size and stay at the reduced size. The units
without RAM macros differ by less than 1% between the sizes and stay there
too. The counts below are synthesized cells with the macros among them, from
the two syntheses of ``make pnr``, and neither synthesis printed a warning.

==========================================  ============  ============  ==========
Unit                                        Reduced size  Full size     Laid out
==========================================  ============  ============  ==========
``bnl_fwd``                                 72,477 (0)    15,314 (32)   reduced
proxy table, 128 and 512 entries            77,277 (0)    34,391 (8)    full size
node table, 256 and 1,024 entries           76,390 (16)   77,916 (16)   reduced
drop table, 1,024 and 8,192 entries         41,057 (8)    48,582 (44)   reduced
``bnl_decide`` without its tables           25,916 (6)    28,242 (6)    reduced
``bnl_mgmt``                                27,676 (2)    28,382 (2)    reduced
==========================================  ============  ============  ==========

The figure in parentheses is the number of macros. The decision pipeline
with its three tables has 220,640 cells at the reduced sizes and 189,131 at
full size, because of the proxy table, but it is laid out only at the
place-and-route build's sizes. A full-size run of it has not been made.

Each row below is one run of ``make pnr`` on this tree, with ``NUM_CORES`` at
2 and four runs at a time on a shared machine, so the wall times are rough.
Cells are counted after layout without fill, tap and decap cells, and the
slack columns give the worst slack and the total negative slack in
picoseconds. All twelve units pass, and the decision pipeline's flat run
fails.

The buffer manager's row is from a later run of the same steps for that
unit alone on this tree, with the allocator counts of DR-53, as ``make pnr``
with ``PNR_UNITS`` set to ``bufmgr:bnl_bufmgr``. ``NUM_CORES`` was 2 on a
machine with a load average between 25 and 37, so its wall time is not
comparable with the others. A full-size run of the unit in the same call
(``PNR_FULL_UNITS`` set to ``bufmgr_full:bnl_bufmgr``) was stopped during
global routing, which reported 57,120 tracks of overflow on its first
routes, before it wrote any sign-off figure. The allocator counts at full
size have therefore not been laid out. The unit took
three changes to close at 64 KiB. Before its owed masks were pipelined it missed WC setup by
50.7 ps (total 101.4 ps), from the enqueue FIFO's handles to the release
flags. The pipelined masks left one path 5.6 ps short (83,853 cells), from
the reset input to the writers' room output. With the registers reset from
a local copy the worst path was the audit interval, from the configuration
input through the 32-bit compare with the countdown, 12.4 ps short (total
31.4 ps, 82,131 cells). With the interval registered in the audit before
the compare (DR-51), it met WC setup with 20.0 ps to spare, and ``make eq``
proved that layout equal to its RTL.

The rows of the three tables are from a later run of ``make pnr`` with
``PNR_UNITS`` set to the drop and node tables (the full-size proxy table
runs by default), after the relearn rule stamped each drop entry and gave
each node entry a learn time (182 bits of payload). It ran with
``NUM_CORES`` at 3 on a machine with a load average near 20, and neither of
its two syntheses wrote a warning.

The proxy table at 512 entries replaces the 128-entry run in ``make pnr``
and passes with half its cells. It was run with ``NUM_CORES`` at 3 on a
machine loaded far beyond its cores, which accounts for its wall time. The
ingress and editor runs were made again beside it and gave the same figures
as their rows. The decision pipeline's first run is of the RTL before the
node numbering was changed.

The second run of the decision pipeline is of this tree, with the
configuration fields registered at the unit's input and the mirrored macros
turned upright. It was made with ``NUM_CORES`` at 5. The router left 845 DRC
violations, nearly all on M4 at the pin edges of three register files that
the placer had mirrored about the y axis (MY). The final report then stopped,
because extraction refused the layout with 21 shorts, so the run wrote no
``bnl_signoff.txt`` and has no cell, slack or unrouted-net figures.

=========================  =======  ======  ==============  ==========  ===========  ==========  ===  =========  ======
Unit                         Cells  Macros  WC setup        WC hold     BC setup     BC hold     DRC  Wall time  Result
=========================  =======  ======  ==============  ==========  ===========  ==========  ===  =========  ======
``bnl_tsu``                  2,368       0  99.8 / 0.0      23.4 / 0.0  589.3 / 0.0  29.6 / 0.0    0  0.4 min    pass
``bnl_sup``                  2,663       0  290.0 / 0.0     27.1 / 0.0  694.8 / 0.0  35.0 / 0.0    0  0.4 min    pass
``bnl_ingress``             13,204       0  1.9 / 0.0       36.7 / 0.0  172.8 / 0.0  32.9 / 0.0    0  1.5 min    pass
``bnl_port``, LAN A and B   23,153       0  582.0 / 0.0     12.6 / 0.0  810.8 / 0.0  23.8 / 0.0    0  0.8 min    pass
``bnl_port``, interlink     23,081       0  575.9 / 0.0     24.4 / 0.0  809.2 / 0.0  25.4 / 0.0    0  0.8 min    pass
``bnl_editor``              31,709       0  136.3 / 0.0     43.3 / 0.0  230.8 / 0.0  24.0 / 0.0    0  0.9 min    pass
``bnl_mgmt``                36,546       2  38.9 / 0.0      43.4 / 0.0  210.1 / 0.0  10.4 / 0.0    0  1.1 min    pass
drop table, 1,024 entries   51,930       8  74.9 / 0.0      41.1 / 0.0  586.0 / 0.0  21.1 / 0.0    0  5.8 min    pass
``bnl_bufmgr``, 64 KiB      83,751       9  18.9 / 0.0      52.3 / 0.0  185.7 / 0.0  6.4 / 0.0     0  30.5 min   pass
``bnl_fwd``                 79,407       0  166.9 / 0.0     58.0 / 0.0  248.3 / 0.0  26.5 / 0.0    0  1.7 min    pass
proxy table, 128 entries    85,475       0  63.4 / 0.0      49.1 / 0.0  582.7 / 0.0  17.4 / 0.0    0  2.1 min    pass
proxy table, 512 entries    41,723       8  152.6 / 0.0     52.3 / 0.0  628.3 / 0.0  20.9 / 0.0    0  7.5 min    pass
node table, 256 entries    112,212      16  91.6 / 0.0      18.7 / 0.0  603.7 / 0.0  8.4 / 0.0     0  10.4 min   pass
``bnl_decide``, flat       258,723      30  -34.2 / -71.3   14.9 / 0.0  222.5 / 0.0  8.5 / 0.0   254  115 min    fail
``bnl_decide``, 2nd run        n/a     n/a  n/a             n/a         n/a          n/a         845  15.2 min   fail
=========================  =======  ======  ==============  ==========  ===========  ==========  ===  =========  ======

Equivalence of the routed units
-------------------------------

``make eq`` proves the final netlist of each unit that ``make pnr`` lays out
(``results/asap7/NAME/base/6_final.v``) equal to the RTL of that unit. The
reference is the unit's module elaborated at the place-and-route sizes
(``rtl/build/pnr.f``, with ``BNL_MACRO_RAMS`` so that the large arrays map
onto the RAM macros, as in synthesis). The RAM macros are black boxes on both
sides and are compared at their pins. The final netlist holds no fill, tap or
decap cells. Synthesis writes one module for both LAN ports, because the port
index changes nothing in it, so that netlist is checked against the RTL at
index 0 and again at index 1. The hashed tables are checked at the sizes that
the decision pipeline gives them in this build.

The proof is sequential and starts from power-up. Every power-up state of the
netlist must act as some power-up state of the RTL, for every sequence of
inputs, resets included. Registers need not pair one to one, because
synthesis merges copies and removes registers that hold a constant. An
unknown value in the RTL, such as a read past the end of an array, is not a
don't-care, so the netlist must agree whatever it holds. Note the limits of
the claim:

- The ports have two clocks, so their proofs run without the check for
  pulses on clocks and resets (the pulse check column below), and the
  clock-domain crossings are not judged.
  The crossing FIFOs are covered by the ``cdc_fifo_*`` stress tests in
  simulation.
- The single-clock units run with that check on, but it is only a guard and
  is no clock-domain crossing sign-off.
- The reference is read as word-level cells, so the form of its clock and
  reset logic is not judged.
- A proof that starts both designs from the unit's resets, rather than from
  power-up, was tried on the time-stamp, supervision, ingress, editor and
  management units and on both port netlists. It passes on the time-stamp unit
  and reports a difference on the others, and on the drop table it did not
  finish in 15 minutes. The power-up proof passes on the same netlists, and it
  covers every run that begins with a reset. See `Proof from reset`_ for the
  ingress and editor units.

To show that the check can fail, a copy of the routed ``tsu`` netlist with one
AND2 cell (``_2333_``) changed to an OR2 was run through the same script. It
reported the designs not equivalent, with a difference at
``time_bus.ref_time[140]``, and the script failed. That fault was a deliberate
test bug in a temporary copy and is not kept. A run of ``bufmgr`` with a wall
budget of 3 s ended with no answer and failed as well.

Results of ``make eq`` (with ``EQ_PNR_DIR`` set to the folder of the layout
runs) are listed below, for the layouts that ``make pnr`` made of the RTL of
this tree. The buffer manager's row is from a later run of ``make eq`` with
``EQ_UNITS`` set to that unit alone, on the layout in its row of Unit
layouts, on a machine with a load average near 30. Every unit of
``PNR_UNITS`` but the decision pipeline had a routed netlist and passed. The
decision pipeline's layout fails and is of the earlier RTL, so it has no
proof. The buffer manager's and the three tables' rows are from later
runs of ``make eq`` for those units alone, on the layouts in their rows of
Unit layouts. Wall times are on a loaded shared machine with
two solver threads.
Cells are the standard cells of the final netlist, and the hash is the first
12 digits of the netlist's SHA-256, because the layouts are not kept in the
repository.

.. list-table::
   :header-rows: 1
   :widths: 14 36 12 14 8 8 8

   * - Unit
     - Module and parameters
     - Cells, macros
     - Netlist SHA-256
     - Result
     - Wall time
     - Pulse check
   * - ``tsu``
     - ``bnl_tsu``
     - 2,368, 0
     - ``84b2f286b999``
     - pass
     - 1 s
     - on
   * - ``sup``
     - ``bnl_sup``
     - 2,663, 0
     - ``cbc9ed1c4c5c``
     - pass
     - 0 s
     - on
   * - ``ingress``
     - ``bnl_ingress``
     - 13,204, 0
     - ``6f7799e89523``
     - pass
     - 5 s
     - on
   * - ``port_lan``
     - ``bnl_port__30a1cd59`` (PortIndex=0)
     - 23,153, 0
     - ``6554a910d96e``
     - pass
     - 19 s
     - off
   * - ``port_lan``
     - ``bnl_port__30a1cd59`` (PortIndex=1)
     - 23,153, 0
     - ``6554a910d96e``
     - pass
     - 19 s
     - off
   * - ``port_interlink``
     - ``bnl_port__2878cced`` (PortIndex=2)
     - 23,081, 0
     - ``8c0094e7ac95``
     - pass
     - 20 s
     - off
   * - ``editor``
     - ``bnl_editor``
     - 31,709, 0
     - ``bb650a42b917``
     - pass
     - 5 s
     - on
   * - ``mgmt``
     - ``bnl_mgmt``
     - 36,546, 2
     - ``109bedc74b57``
     - pass
     - 6 s
     - on
   * - ``drop_table``
     - ``bnl_hash_table__2b2e41c8`` (Entries=1024, KeyW=72, PayloadW=1, WriteDelay=13, StaleKeyW=64)
     - 51,930, 8
     - ``4918f42c5582``
     - pass
     - 100 s
     - on
   * - ``bufmgr``
     - ``bnl_bufmgr``
     - 83,751, 9
     - ``e7e79d68319e``
     - pass
     - 123 s
     - on
   * - ``fwd``
     - ``bnl_fwd``
     - 79,407, 0
     - ``d2689d0e6b72``
     - pass
     - 24 s
     - on
   * - ``proxy_table``
     - ``bnl_hash_table__723f9295`` (Entries=128, KeyW=48, PayloadW=16, WriteDelay=9)
     - 85,475, 0
     - ``f4cc00c5bee7``
     - pass
     - 9 s
     - on
   * - ``node_table``
     - ``bnl_hash_table__fc469438`` (Entries=256, KeyW=48, PayloadW=182, WriteDelay=11)
     - 112,212, 16
     - ``3f499d814051``
     - pass
     - 279 s
     - on
   * - ``proxy_table_full``
     - ``bnl_hash_table__6070d005`` (Entries=512, KeyW=48, PayloadW=16, WriteDelay=9), full-size build
     - 41,723, 8
     - ``be0f6b38f167``
     - pass
     - 123 s
     - on

Only a finished proof counts as a pass. A missing netlist, a refused job, a
run over ``EQ_WALL_SECONDS`` (2400 s by default) or an undecided proof fails
the target.

Proof from reset
~~~~~~~~~~~~~~~~

From a reset, the RTL and the netlist can differ only at registers that the
reset does not set, because every other register is equal in both once the
power-up proof holds. ``make eq-reset`` therefore checks each unit in two
steps.

- Every register of the unit's reference that a reset leaves unset, as the
  equivalence tool lists it, must match an entry of
  ``syn/unreset_registers.txt``, and every entry must match such a register.
  An entry names a register (``*`` matches any part of a name) and its kind
  (table below). A unit with no entries fails as untraced, so does a new
  register without reset, and so does an entry that no longer matches.
- Both designs are then proved from two cycles of reset, each wrapped in a
  view whose data outputs read as zero while their valid is low, as listed
  in ``syn/eq_reset_outputs.txt``. The valid, ready, event and interrupt
  outputs are compared in every cycle. The proof may pick the values of the
  unset registers after the reset, which the pass line names.

Every unit gets one line in ``build/eq_reset/summary.txt``. Only the ingress
and editor units have entries so far, and the time-stamp unit needs none, as
its reset sets every register. ``EQ_RESET_UNITS`` names the units of
``EQ_UNITS`` (the full-size proxy table is not among them), so the other
units fail at the first step until they are traced (supervision, ports, management, tables, buffer manager, forwarding
and decision pipeline, each run through the first step here).

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Kind
     - Registers
     - Why no reset is needed
   * - ``stage``
     - Ingress arbiter grant and check stages, parser check stage, time
       pipeline fields, ``now_granted``. Editor setup stages, correction
       step's held words and sums.
     - Loaded with the valid of their stage or state, which is reset, and
       read only while it is set. ``now_granted`` is loaded every cycle.
   * - ``context``
     - Parser contexts of each source (``ctx_header``, ``ctx_tail``,
       ``ctx_dest``, ``ctx_time``). Sequence step's ``plan``, correction
       step's ``frame_offset`` and ``residence``.
     - Written by the first word of a frame, or by the time pipeline for that
       frame, before a later word of the frame reads them. The word index of
       each source is reset, so the first word after a reset starts a frame.
   * - ``word``
     - Line writer outputs (``wr_*``) and supervision fields (``sup_*``).
       Editor words of the sequence and correction steps.
     - Output words read only with their valid (and ``wr.last`` for the
       fields of a frame's end).
   * - ``fifo``
     - Editor input and output FIFO entries.
     - Read only while the FIFO's count, which is reset, covers them.

The ingress reference has 56 registers with unset bits (2,191 bits, of which
567 can reach an output within 32 cycles) and the editor 148 (9,096 bits, of
which 408 can). All of them are data registers of the kinds above, and none
is a control register, so no review row follows from them. The first step
passes on both units (``make eq-reset``, ``registers.txt`` of each unit).

The proof itself gives no pass yet. Without the view, the ingress unit still
differs at ``wr.parse[100]`` while ``wr.valid`` is low (routed netlist
``6f7799e89523``, 59 s), a data register of the list. With the view, the
ingress proof ended with no answer after 849 s and again after 2,243 s with
a wall budget of 2,400 s, both on one solver thread, with the search left
open at bit 62 of the arbiter's ``grant_word``, a register of the list. These
runs went through the script of ``make eq-reset`` with one solver thread
instead of two, on a machine shared with other jobs. The editor's proof with the view (routed netlist
``fec26322477e``) ended with no answer after 1,127 s with a wall budget of
1,200 s on two solver threads.

Run time of CI
--------------

CI must finish ``.ci/run`` within 100 minutes on two cores and aims at half
an hour. We ran ``.ci/run`` on clean clones with an empty ``HOME``, so that
``JOBS`` and every job count came from the cores given. Both runs shared a
machine of eight cores with each other and with other jobs (load average 10
to 20), each confined to its own cores.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Stage of ``make ci``
     - Six cores (``taskset -c 2-7``)
     - Two cores (``taskset -c 0,1``)
     - Notes
   * - ``make lint`` and ``make elab``
     - 18 s
     - 46 s
     - side by side
   * - ``make test``
     - 861 s
     - 2,701 s
     - 203 tests
   * - ``make coverage``
     - 1,979 s
     - 4,249 s
     - 7,730 CPU seconds on six cores
   * - ``make formal``
     - 1,316 s
     - 1,242 s
     - beside ``make coverage``, one solver process
   * - ``make mutants-ci``
     - 470 s
     - 627 s
     - 1,506 CPU seconds in the rows on six cores
   * - Whole ``.ci/run``
     - 3,328 s (55.5 min)
     - 7,623 s (127.1 min)
     - 14,422 CPU seconds on six cores

The six-core run is of this tree before the proof jobs' limit was raised
from 900 s to 2,400 s. Its table job passed its three proofs and ran past
900 s in its cover task, so ``make formal`` failed on time alone there. The
cover task passes alone in 121 s. The two-core run is of the tree before
``top_ecc_table`` and ``top_regs_counters`` followed the relearn rule, and
those two tests failed in its ``make test`` and ``make coverage``. Neither
change alters what the stages run.

``make ci`` takes 14,422 CPU seconds on this tree, so two cores need at
least 120 minutes, above the 100 minutes required. The half-hour aim is not
met on six cores either. Most of the CPU time is in the simulation of the
top-level tests, which ``make test`` runs in the simulator and ``make
coverage`` runs again in Verilator (5,065 CPU seconds of runs), and in the
C++ builds of the coverage models (2,543 CPU seconds).

These changes cut the run:

- ``make test`` runs one simulator thread per job, shares one compiled
  model per build through the simulator's cache, and starts the longest
  tests first. ``top_skew_full`` and the three link-failure runs are shorter
  where their length measured no figure of the specification, and
  ``tests.list`` gives the reason beside each shortened line.
- ``make coverage`` builds the default top level only, as the min and max
  builds run in ``make test``. Register accesses run in server processes of
  the AXI4-Lite master and frames are built in class functions, so the
  top-level test sequence, which Verilator turns into one coroutine with
  every task copied in at each call site, fell from about 642,000 to
  345,000 lines of C++. The other files of each model are split and built
  at ``-O1``.
- ``make mutants-ci`` runs the tests of a row in the order of its column,
  the cheapest test that kills it first, and stops at the first failure.
- ``make formal`` runs beside ``make coverage``, and every stage of ``make
  ci`` runs even after an earlier one failed, ending with a table of the
  stages' results and wall times.

The next cut would move each group of test tasks into its own initial
block, so that no single coroutine holds them all and the top-level model
builds in parallel at ``-O1``. It has not been done.

Known issues
------------

Each item below is open on this tree. A test that fails on the RTL stays in
its ``tests.list`` and in ``dv/known_failures.list``, so ``make test``
reports it without failing.

Discard rules and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``top_seq_restart`` fails. It restarts the node's sequence from 30,199 to
  0 and from 199 to 40,000 while LAN B, a few frames behind, still carries
  copies of the previous sequence. That is outside the restart limit of the
  interface note, which requires the node's entries to have aged out first.
  The node's highest stays at 30,199 through the first restart, the jump to
  40,000 moves it forward by 9,801, and the late LAN B copies of the last
  frames before the jump then lie ahead of it and are numbered a wrap apart
  from their LAN A copies. Three frames reach the interlink twice, uncounted. The test passed
  with the earlier rule, whose highest followed the restart through the
  window. A highest that moves back to a resynchronization run or to a frame
  far behind it failed the discard model (a later frame came half the space
  ahead of a highest pulled back to an older frame), so the test is listed
  here until it keeps to the limit. The top-level reference model numbers
  frames by the same rule and predicts the three second deliveries, and the
  test fails on the check, made in every top-level test, that the rules never
  number the two copies of a frame apart.
- ``top_oversubscribed_past_queues`` fails. It is ``top_oversubscribed``
  with the assertion on the interface note's bound of four frames past a
  port's queues, and seven frames of each LAN are taken by its reader and
  not yet sent whole (`Admission bounds in the RTL`_). The reader, editor and
  egress FIFOs hold more than four short frames, so the note's figure does
  not hold for them. The refusal range of ``top_oversubscribed`` rests on
  that figure, and its lower end would be three lower with seven frames.
- The restart rule of the node stage takes a frame ahead of the highest
  that lies less than 16,384 behind the other LAN's kept frame for the first
  frame after a restart. That it never fires without a restart rests on the
  late-copy limit (a kept frame less than 16,384 behind the highest, a frame
  less than 32,768 ahead of it), which the interface note argues. The
  discard model cannot reach that distance at its cut size.
  ``top_both_lose`` and ``top_both_lose_window_1`` are built to make the rule
  fire after a restart, and no test drives a case without one that comes
  close.
- A late copy that lags the newest frame by 32,768 or more is outside the
  limits, and the box then delivers frames twice where a box keyed on the
  bare sequence number would not. This happens when a run lost on both LANs
  and the lag of the copies still in flight add up to half the space. At a
  window of 1, with frames 1,001 to 33,760 lost on both LANs and LAN B
  delivering its copies of 990 to 1,000 after LAN A's 33,761, those copies
  come ahead of the highest and are numbered a wrap apart from their LAN A
  copies. No test drives this case. The limit of 16,384 leaves margin below
  it.
- A run of frames lost on both LANs of 32,768 or more is outside the limits.
  The box then numbers the node's next frames a wrap low, and a frame can
  match a stale entry of the frame one wrap earlier, as it would in a box
  keyed on the bare sequence number. No model or test covers this case.
- A relearned node ignores the drop entries of its earlier node entry by
  their time stamps (see the interface note's Relearning). The unit tests
  and ``top_relearn`` remove the node entry through table access, which
  stands for an eviction or an uncorrectable error but is neither. No test
  evicts a node or corrupts one while its drop entries are live, and the
  discard model has no relearn. The late copies of frames
  from before a relearn are still delivered twice, now counted as drop
  evictions. They are not counted when an expired entry of the same key
  awaits the scrubber, and no test drives that case. A node learned in the
  tick of another node's removal can deliver both copies of its first
  frames, counted the same way (``tables_decide_relearn_same_tick``). The
  same holds for every node learned in the tick of a node eviction, because
  the box does not keep the evicted node's address. In ``top_tables_full``,
  where the node table is overrun, 278 second copies were delivered and
  counted this way, where the earlier RTL delivered none. An uncorrectable
  node entry does the same for the relearned node through the rest of the
  tick, and in ``top_ecc_table`` the node's 20 following pairs each reached
  the interlink twice, counted, where the earlier RTL delivered them once.
  That test allows up to 21 such evictions, because the model does not time
  the ticks.
- ``DROP_FORGET`` is now limited to 15,872 ticks (1.04 s). The register
  still takes any 16-bit value, and a longer forget time can let a held
  learn time wrap, after which a relearned node can again match its earlier
  entries. No test runs above the limit.
- The node entry grew by 15 bits for the learn time, which fills its code
  word to exactly 256 bits, so the node table keeps its macro count. The
  drop lookup also gained a compare per way against the learn time and a
  match on the source MAC and sequence number alone. We ran only the first
  synthesis of ``make pnr`` (the place-and-route build with the units kept)
  on this RTL and on the RTL before it. By its layout estimate the worst
  path of ``bnl_decide`` is the record input into the record store at
  -7.5 ps in both, and the clock misses by 49 ps against 41 ps before, both
  times in the ingress unit's time stamp path. The three tables were laid
  out again on this RTL and pass at both corners with no DRC violation, and
  ``make eq`` proves each equal to its RTL (Unit layouts, Equivalence). The
  decision pipeline's flat layout was not repeated.
- The node entry grew by 34 bits (the window base and a kept frame per LAN,
  less the run candidates' wrap counts), which widens the node table's bank
  word. Synthesis and the node table's layout and equivalence were run again
  on it, but the decision pipeline's flat layout is of the earlier RTL.
- The decision pipeline takes a record every 2.52 cycles with 64 active
  nodes and every 8.08 cycles from a single node (``tables_decide_rate_*``),
  against the one every two cycles the architecture planned. The write-back
  bypass serves the last two slots of each interlock window only, because the
  node stage needs three cycles from its result to the new entry and the
  drop-table write waits for admission. With one-line host frames sent with
  the interlink SAN's address the ports and the host offer 20.7 records per
  100 core cycles and ``tables_decide_host_burst`` takes 18.1.
  The ingress arbiter now holds the host channel while the record queue is
  at its hold level, and ``top_worst_rate_short_host`` gets 10.13 host
  frames per 100 cycles with no port frame lost. The port FIFO bound that
  rests on this rule is checked only to 40 cycles from reset, a check that
  a copy without the hold passes as well, and in random runs of the proof
  harness. The harness invariants are proved without a bound, but the
  bound's own unbounded proof (``prove``) gave no answer in 30 minutes.
  The bound also needs the decision pipeline to stay within 10 cycles of
  one take per 10 cycles while records wait, which the harness assumes. ``tables_decide_interlock_window``, the worst mix of port records,
  requires at least 11 records per 100 cycles and no record waiting more
  than 20 cycles, which is close to that premise but does not imply it.
- Supervision frames that the host sends take the highest class, like those
  the box builds, because the admission request cannot tell them apart.

Planted faults and tests
~~~~~~~~~~~~~~~~~~~~~~~~

- The interface note does not fix the phase of T, so ``tsu_time_reference``
  checks the time stamps against one common offset. Taken against the
  published count at the edge that samples the start word, every ingress
  and egress time in that test lies 5.5 to 7.3 ns early, one port period
  less the sampling error. The timestamp unit refers each port count to the
  edge that launches the word, on both sides, so the residence is
  unaffected. The note should say which edge it means.
- ``RX_OVERFLOW`` is reached only with the core clock below its specified
  rate (``top_regs_rx_overflow``, 3.0 ns). Under Verilator that test once
  did not end (the cycle watchdog fired after 4,000,001 core cycles in its
  drain step). On this tree the coverage model of the default build runs it
  to a pass with seed 74, the seed of its line, and with seed 75, so
  ``make coverage`` runs it again. The earlier hang was not traced, because
  it no longer occurs.
- ``bufmgr_random_start``, ``mac_random_start_*`` and ``top_random_start_*``
  start from random two-state values of the named module in the simulator.
  Verilator can start them from random values too, with the model built
  with ``--x-initial unique --x-assign unique`` and run with
  ``+verilator+rand+reset+2`` and ``+verilator+seed+N``. This draws every
  variable that has no initial value, the testbench's included, and cannot
  be limited to one module. ``make coverage`` runs these tests with
  ``+verilator+rand+reset+2`` and the seed of their line, on models built
  with Verilator's default ``--x-initial`` and without ``--x-assign
  unique``. We ran each test this way by hand, not through a make target, for
  its own seed and the next five, on models built with the other options of
  ``dv/scripts/coverage.py`` but without coverage. The MAC and buffer
  manager models were compiled at ``-O1`` and the top-level model at
  ``-O0``.

  The MAC testbench and the port checker used to take the port's outputs at
  the first core edge (870 ps), before the synchronous reset had cleared the
  port's flops. A random statistics valid then gave one receive record too
  many (seeds 34 and 35 of ``mac_random_start_random``), a random ingress
  word gave a frame without a first word, and the reset rule of
  ``bnl_port_checker`` read that edge through ``$past``, whose sampling
  register is also drawn (seed 33). The monitors now ignore the port while
  the core is in reset, and the rule marks the second reset cycle with a
  sequence. We found no port state that outlasts the reset.
  ``mac_random_start_random`` (seeds 33 to 38) and
  ``mac_random_start_resets`` (seeds 32 to 37) pass.

  ``bufmgr_random_start`` failed with seeds 18 and 20 at the first clock
  edge, on checkers of the buffer manager's FIFOs and descriptor write-back.
  The buffer manager resets its units from ``core_rst``, a flop copy of
  ``rst`` without a reset of its own, and those checkers were disabled by
  that copy alone, so a copy that started low let the first edge check
  random pointers. The descriptor checker also compared a write-back with
  the last committed descriptor of a handle that no commit had written,
  which a random start leaves in the RAM. Both checkers now start once the
  copy has been seen high, and the descriptor check covers written handles
  only. The design was not changed. ``bufmgr_random_start`` then passed
  with seeds 15 to 20 (hand runs, as above).

  ``top_random_start_lan_to_interlink`` (seeds 77 to 82) and
  ``top_random_start_interlink_to_lans`` (seeds 78 to 83) passed, except
  with seed 80, before that checker change. Both tests then failed on the
  same FIFO assertion in the release unit's handle FIFO at 3 ns. They have
  not been run with seed 80 since the change.
- The admission paragraph of the interface note states three bounds that
  ``top_oversubscribed`` derives its refusal range from. Admission within
  96 port cycles of a frame's last word is asserted in every top-level test
  (`Admission bounds in the RTL`_), and the rate tests reach 20 port cycles.
  The bound of four frames past a port's queues does not hold (DR-54 and
  ``top_oversubscribed_past_queues`` above). The average gap of at most
  12 + 3/N bytes over N back-to-back frames is not asserted anywhere.
- A run stopped by a signal while the simulator builds a model can leave
  that model's cache entry incomplete. Every later test of that build in
  the same cache then ends without a pass line and fails. This was seen
  once, in a ``make test`` of this tree whose processes were killed, and
  the cache folder (``build/test/cache``) must be removed after such a
  stop.
- ``top_skew_full`` ran past the 900 s wall-clock guard of ``make test``
  with a load average near 40, and passed in 986 s when run again. The
  guard is now 3,600 s (``TEST_WALL_LIMIT``), and every test still ends on
  its own cycle watchdog.
- ``make ci`` does not finish within 100 minutes on two cores (Run time
  of CI). Every target stays in CI.
- The register rules that the register tests leave unchecked are listed
  under Results above.

Proofs
~~~~~~

- The unbounded cell proof on 4 cells (``bnl_bufmgr_cells.sby``
  ``prove``) took 145 s of process time after the owed masks were
  pipelined, against 35 s of wall time before. ``make formal`` on this job
  alone passed in 404 s with a load average near 20, within the limit of
  900 s. A run beside other jobs ran past the older limit of 300 s.
- Cell conservation is proved without a bound only on 4 cells. On 32 cells
  the check is bounded at 12 cycles, short of the first release.
- The hashed-table proof leaves out ECC errors and indexed writes of a key
  that the table holds elsewhere.
- ``bnl_hash_table.sby`` ran past the older 300 s limit of ``make formal``
  with a load average near 60 on 8 cores. ``make formal`` on this job alone
  passed in 263 s with a load average near 20.

Implementation
~~~~~~~~~~~~~~

- The decision pipeline's layout fails. ``make pnr`` lays it out flat with
  its three tables (run ``decide``), which avoids the power-grid conflict of
  an earlier trial that took the tables' abstracts as blocks (their M7 wiring
  blocked the parent's M6 straps). The first flat run, on the RTL before the
  node numbering was changed, routed every net but left 254 router DRC
  violations and missed WC setup by 34.2 ps (row ``bnl_decide`` under Unit
  layouts). Every DRC violation lay at the edges of the single register-file
  macro that the placer had mirrored (R180). The two setup misses ran from
  the configuration input ``cfg.cfg[251]`` (bit 1 of ``SEQ_WINDOW``), which
  takes 40% of the period as a unit port, across the die to
  ``u_node.b[132]``. The unit now registers its configuration fields at the
  input (DR-52), and ``make pnr`` turns mirrored macros upright. The second
  run, of this tree, left 845 router DRC violations at the pin edges of three
  register files placed in MY, and its final report stopped at 21 shorts, so
  it has no slack figures and it is not known whether the registered fields
  close WC setup. Two further runs changed only the register files and are
  not kept in the settings. Turned from MY to R0, they left 231 violations,
  at the one whose pin edge lay 7 nm past the 48 nm grid. Turned to R0 and
  set half a pitch off that grid, they left 31 at the same macro. Both
  stopped at shorts before the timing report. No routed netlist of this tree
  exists, so the unit has no equivalence proof.
- The forwarding unit has fewer cells at full size (15,314 with 32
  register-file macros, against 72,477), but its full-size run did not route
  clean, so it is laid out at the reduced size. The router left thousands of
  M4 spacing violations at the pin edges of the register files: 2,335 after
  five iterations with the macros as placed, 2,725 after two with every
  macro turned upright on the M4 grid, and 2,197 after two with 8 um
  channels between the macros at 25% utilization. Each run was stopped
  there, so none of them has slack figures.
- The whole block has not been assembled and laid out, so the paths between
  units are timed only by synthesis. Each unit's ports take 40% of the
  period on either side, as the pins of ``bnl_top`` do, which has not been
  checked against the units' real neighbours.
- The audit takes up a committed interval one cycle after the rest of the
  configuration, as the interface note states. No test checks the cycle at
  which a changed interval is taken up.
- On both builds the core clock passes synthesis only by the synthesis
  estimate of the layout (``make synth`` and ``make synth-pnr``). Timed with
  ideal clocks and wires by fan-out alone the worst paths miss, by 205 ps
  on the full-size build into the node table's write line, with the
  allocator's free cell count 199 ps short, so a
  layout of the whole block may still miss 1,739 ps.
- The routed equivalence proofs start from power-up, and ``make eq-reset``
  fails. Every register without reset of the ingress and editor units is a
  data register (`Proof from reset`_), but their proofs from reset have
  given no pass: the ingress proof ended with no answer after 2,243 s, and
  the editor's after 1,127 s. The time-stamp unit has no register
  without reset. The other units have not been traced and fail as untraced.

Release
~~~~~~~

Release 1.0 is not tagged. Every feature of the requirements is present,
and every planted fault runs in CI. These stand against it:

- the decision pipeline has no passing layout after two flat runs, and the
  whole block has not been laid out
- ``make ci`` does not finish within 100 minutes on two cores (Run time of
  CI)
- the port FIFO bound under host load has no unbounded proof after two
  attempts, only proved harness invariants and a bounded check
- ``top_seq_restart``, outside the stated restart limit, delivers three
  late copies twice where the earlier rule delivered none
- the interface note's bound of four frames past a port's queues does not
  hold in the RTL, which reaches seven (DR-54)
- in a node-table overrun, nodes learned in the tick of a node eviction
  deliver counted second copies of their first frames (278 in
  ``top_tables_full``), and a node relearned after an uncorrectable entry
  does the same for the rest of the tick (20 in ``top_ecc_table``)
- the register takes a ``DROP_FORGET`` above the 15,872 ticks that the
  relearn rule needs
- by the ideal-clock count the full-size build misses 1,739 ps by 205 ps
  into the node table's write line and by 199 ps at the allocator's free
  cell count, and ``make eq-reset`` gives no pass
