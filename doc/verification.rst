Verification plan
=================

We verify the block against the interface note by self-checking simulation,
at the top level and in testbenches of its hardest units, and back that with
formal proofs at small sizes, protocol models, line, branch and cover-point
coverage, and planted faults. Expected values come from one frame-level
reference model written from the interface note, or from an independent
implementation (zlib's CRC-32, tshark's PRP and HSR dissectors), never from
the RTL.
Where the model and the RTL disagree, the interface note decides which one is
fixed.

Testbench and reference model
-----------------------------

The top-level testbench ``bnl_tb`` (``dv/tb``) is module based, with tasks and
bus-functional models. It builds in the simulator of ``make test`` and in
Verilator for ``make coverage``, and uses neither UVM nor constrained
``randomize()``. Random choices come from ``$urandom`` on the seed given in the
test's line of ``tests.list``.

================================  ============================================================================
Component                         Job
================================  ============================================================================
``bnl_xgmii_driver``              One per XGMII port. Sends frames on lane 0 or 4 with gaps down to the
                                  minimum, and injects skew between the LANs, loss, corruption, link faults
                                  and link drops in mid-frame. A lost frame still takes its time on the wire,
                                  so the other LAN keeps its skew.
``bnl_xgmii_monitor``             One per XGMII port. Checks preamble, gap and FCS, tells a stomped FCS from a
                                  corrupted one, and records the start edge of PTP frames.
``bnl_axil_master``               Register accesses through a read and a write server process, every response
                                  checked, with background reads across resets.
``bnl_axis_source``               Host frames with random ``tvalid`` gaps.
``bnl_axis_sink``                 Host frames out with random ``tready`` backpressure.
``bnl_ref_model``                 Predicts the frames at each egress port with trailers, tags and sequence
                                  numbers, and the counters, in every box mode. Its scoreboards check order per
                                  source and class and count losses and duplicates against the invariants.
``bnl_ring_model``                The HSR ring behind ring ports A and B. Its nodes tag their frames, send both
                                  copies, remove their own frames and take their unicasts. Links have a delay
                                  and can lose frames or break. In the coupling modes one node is the partner
                                  RedBox, which brings the other LAN's copies of the PRP network into the ring.
``dv/scripts/gen_cases.py``       Writes the stimulus pcaps of ``dv/tests/cases`` with scapy, the FCS from
                                  zlib's CRC-32.
``dv/scripts/check_prp_pcap.py``  Decodes egress pcaps with tshark's PRP dissectors.
``dv/scripts/check_hsr_pcap.py``  Decodes the ring and port 2 pcaps of the HSR modes with tshark and checks the
                                  tag, PathId and LSDUsize of every ring frame, one number for all copies of a
                                  frame, and the port 2 trailer in the coupling modes.
================================  ============================================================================

Where the interface note leaves an outcome free (a frame caught by a reset, a
copy refused by admission), the test marks the frame and the model accepts any
allowed outcome. A test passes only when it prints ``BNL_TEST_PASS`` after all
of its checks have held. A failed check stops it with ``$error`` or
``$fatal``, and a cycle watchdog ends a hung run with ``$fatal``. Every
top-level test runs with the bound checkers of ``rtl/bnl_checkers.f``, and
``make test`` collects the figures that a test prints on ``BNL_MEASURE``
lines.

A test of the HSR modes sets the mode through the commit rule and places the
ring model behind the ring ports. From then on the reference model checks
every ring frame byte for byte: a passed-on frame unchanged but for its
correctionField, and an inserted tag with its PathId, LSDUsize, padding and
number. A number from a counter must be the same on both ring ports and on
port 2 and must run on per source. Port 2 frames are checked untagged in
HSR-SAN and with this RedBox's trailer in the coupling modes, and the
counters include the eight HSR box counters. At the end the ring model fails
the test when a copy reached a box ring port more often than the rules allow,
so a frame that circulates is caught, or when a node missed a group frame
that the box sent on both ring ports. The model leaves open what the
interface note leaves free:

- the evictions, once more than half the drop table has been inserted
- which of ``MIB_DUP_DISCARD_A`` and ``MIB_DUP_DISCARD_B`` counts two copies
  that arrive within 200 ns (their sum is checked)

The hashed tables with the decision pipeline (``dv/tables``), the buffer
manager (``dv/bufmgr``), the MAC with its crossing FIFO (``dv/mac``), the
time-stamp unit (``dv/tsu``), the SECDED codec (``dv/common``), the ingress
parser (``dv/ingress``), the egress editor (``dv/editor``), the supervision
engine (``dv/sup``), the commit rule of the management block (``dv/mgmt``)
and the admission stage of the forwarding unit (``dv/fwd``) have testbenches
of their own. The harness of the ingress bound proof also runs as
a testbench (``dv/formal``).

Test plan
---------

A test exists when its line is in a ``tests.list`` file, and ``make test``
runs every such line, 276 on this tree. The Covers column names what a test
is there for:

- R1 to R6, the numbered items of the requirements (the units, LAN to
  interlink, interlink and host to the LANs, error detection and recovery,
  supervision, PTP)
- I1 to I3, the invariants (each LAN frame delivered once, or twice when
  counted, one sequence number on both LANs, cell conservation)
- T1 to T4, the targets (skew at line rate, LAN B dead and restored, latency,
  PTP correction)
- C1 to C5, the corner cases (copies in consecutive cycles, wraparound,
  trailer-like payload, a double-bit error in a cell queued for both LANs, a
  LAN restored while the table is full)
- P for the parameter ranges, Reset for each reset alone in mid-traffic with an
  access in the first cycle after it, and Start for a run from a random
  initial state
- DR-n, a row of the design review
- H for a rule of the HSR modes in the interface note, and HR-n for a row of
  the design review's HSR section

Unit tests
~~~~~~~~~~

======================================  ============  ====================================================================
Test                                    Covers        Checks
======================================  ============  ====================================================================
``secded_flips``                        R4            Every single and double-bit flip of the codec at several widths.
``tables_engine_random``                R2, DR-30     The engine against a model of its banks, random operations.
``tables_engine_full_sets``             R2, DR-13     Full candidate sets, the oldest entry replaced.
``tables_engine_ecc``                   R4, DR-38     Injected single and double-bit errors, with scrubbing.
``tables_engine_same_key``              C1            Operations on one key in consecutive slots.
``tables_engine_same_set``              C1, DR-37,    One key, flipped write-backs, 1,000 operations through the bypass.
                                        DR-38
``tables_engine_age_tick``              DR-35         Frequent time steps, no entry stamped after the compare reading it.
``tables_engine_first_insert``          DR-39         The table cleared each round, bypassed hits on a set's first write.
``tables_decide_random``                R2, DR-30     The decision pipeline and its tables against a behavioural model.
``tables_decide_back_to_back``          C1            Copies back to back with the commit stalled.
``tables_decide_congestion``            DR-3          Admission refusing 30% of the copies.
``tables_decide_one_node``              R2            One node at high skew.
``tables_decide_wraparound``            C2, DR-12     Sequence wraparound from 65,000.
``tables_decide_out_of_window``         R2            Out-of-window frames at a window of 5 and a skew of 30.
``tables_decide_restart``               DR-2          A node restarting from 30,999 to 0.
``tables_decide_late_copy``             DR-14         One late out-of-window copy (the discard model's ``PlanResync``).
``tables_decide_stray_copy``            DR-14         A stray late copy opening a run far behind.
``tables_decide_both_out``              DR-14         Both LANs out of window at once.
``tables_decide_both_lose``             DR-41, DR-50  Alternate losses on both LANs at a window of 1 after a long jump.
``tables_decide_straddle``              DR-2, DR-41   A restart half the space on, LAN A ahead and lossy (``NoStraddle``).
``tables_decide_both_lose_random``      DR-41, DR-50  A window of 1, 30% loss on each LAN, skew up to 300, a wrap.
``tables_decide_quiet_restart``         DR-47         A node quiet after 1,000 restarts at 33,763 at a window of 65,535.
``tables_decide_relearn_lan_b_dead``    DR-49         A node removed with live drop entries, LAN B dead, frames all
                                                      delivered.
``tables_decide_relearn_late_copy``     DR-49         The same, LAN B 50 behind, its late copies delivered and counted.
``tables_decide_relearn_same_tick``     DR-49         The relearn in the tick of the removal, each second copy counted.
``tables_decide_relearn_fast_time``     DR-49         The late-copy case with fast ticks, learn times crossing 2^15.
``tables_decide_learn_held``            DR-49         4,000 frames with a tick every cycle, so learn times are held back.
``tables_decide_table_access``          R1            Management table operations among frame records.
``tables_decide_ecc_single``            R4            Injected single-bit errors in the tables.
``tables_decide_ecc_double``            R4            Injected double-bit errors in the tables.
``tables_decide_repair``                R4            A flipped node entry beside a searched key counted once and written
                                                      back.
``tables_decide_wrong_lan``             R4            6% of copies with the other LAN's LanId, counted per node entry.
``tables_decide_turns``                 R1            Management and supervision reads waiting, neither served twice in a
                                                      row.
``tables_decide_write_after_search``    R1            A supervision write right after a management search leaves that
                                                      entry.
``tables_decide_rate_many_nodes``       DR-21         Record rate with 64 nodes, at least 39 per 100 cycles.
``tables_decide_rate_one_node``         DR-21         Record rate with one node, at least 12 per 100 cycles.
``tables_decide_interlock_window``      DR-20         Pairs of one node back to back, each record taken within 20 cycles.
``tables_decide_commit_stall_pairs``    DR-34         The same pairs with the commit ready one cycle in ten.
``tables_decide_host_burst``            DR-36         Pairs with records of one SAN, at least 14 records per 100 cycles.
``tables_decide_reset_lan``             Reset         A core reset in mid-traffic with LAN records.
``tables_decide_reset_proxy``           Reset, DR-18  A core reset with interlink and host records among them.
``tables_decide_reset_queued``          Reset         A one-cycle core reset right after a commit is queued and not
                                                      taken, which must be withdrawn with the reset, not after it.
``tables_decide_smallest``              P             Random traffic and table access at the smallest table sizes.
``tables_decide_largest``               P             The same at the largest table sizes.
``tables_decide_hsr_directed``          H, HR-1,      Each ring rule once in HSR-SAN with counts written by hand, then the
                                        HR-4          coupling cases: own PathId, own net identifier, the third arrival
                                                      bit with either copy first, a port 2 repeat, a port 2 copy that
                                                      the host refuses.
``tables_decide_hsr_random``            H             Ring copies with skew, loss and repeats, own frames by all three
                                                      rules, PTP, supervision, untagged and mismatched frames, port 2 and
                                                      host records, refusals by admission and by the host, against a
                                                      sequential model. The tables are read back at the end.
``tables_decide_hsr_random_prp_a``      H             ``tables_decide_hsr_random`` in HSR-PRP-A.
``tables_decide_hsr_random_prp_b``      H             The same in HSR-PRP-B, with no gaps and no commit stall.
``tables_decide_hsr_full_set``          HR-2          A full candidate set with chosen ages. The oldest way goes whatever
                                                      its mask, counted only below ``RING_HOLD``, and a join keeps the
                                                      first time.
``tables_decide_hsr_mode_change``       H             Host records and ring copies through a ``BOX_MODE`` change. Node and
                                                      drop tables empty after it, proxy table and box counter kept.
``tables_decide_hsr_ecc``               H, R4         A double-bit error in copy A's entry. Copy B counts it once, is taken
                                                      as a miss and inserts its own entry.
``tables_decide_hsr_rate``              H             Ring records back to back, at least 6 taken per 100 cycles.
``tables_decide_hsr_line_rate``         H             Both ring ports and port 2 at the 64-byte line rate and the host at
                                                      one record per 8 cycles, each record taken within 100 cycles.
``bufmgr_random``                       R1, I3        Random traffic against models of the neighbours, oversize frames.
``bufmgr_backpressure``                 R1            Backpressure on every handshake.
``bufmgr_dual_lan_release``             DR-5          Frames owed to both LANs released together.
``bufmgr_exhaustion``                   R1            Buffer exhaustion with the egress models stopped for 40,000 cycles.
``bufmgr_link_drops``                   R4            Twenty link drops.
``bufmgr_recovery``                     DR-6, DR-16   Twelve next-pointer recoveries.
``bufmgr_buffer_ecc``                   R4            Single and double-bit errors in buffer words.
``bufmgr_buffer_flips``                 R4            Twenty random buffer flips.
``bufmgr_descriptor_ecc``               DR-6, DR-26   Single and double-bit errors in descriptors.
``bufmgr_live_descriptor_flip``         DR-15         A descriptor flipped while its frame is read.
``bufmgr_descriptor_single``            DR-26, DR-42  Twelve single-bit descriptor errors under constant audit.
``bufmgr_descriptor_writeback``         DR-26, DR-42  The descriptor table alone, write-backs against commit writes.
``bufmgr_audit_light``                  DR-1          The leak audit under light load.
``bufmgr_audit_heavy``                  DR-1          The audit back to back under heavy load, link drops and errors.
``bufmgr_core_reset``                   Reset, DR-44  Core resets in mid-traffic.
``bufmgr_random_start``                 Start         A run from a random initial state of the buffer manager's flops.
``bufmgr_mixed_faults``                 R4            Every fault kind in one run.
``bufmgr_size_64k``                     P             The smallest buffer build.
``bufmgr_size_512k``                    P             The largest buffer build.
``bufmgr_min_frame_rate``               R1            Back-to-back 60-byte frames through one reader at line rate.
``mac_rx_align``                        R1            Every start and terminate lane, and the length limits.
``mac_rx_errors``                       R1            Every receive error class.
``mac_rx_line_rate``                    R1            Minimum frames with the smallest gaps.
``mac_rx_overflow``                     R1            A full ingress FIFO.
``mac_rx_congested``                    R1            A core that reads far slower than the line.
``mac_interlink_rx_align``              R1            ``mac_rx_align`` with the interlink's length limit.
``mac_interlink_rx_errors``             R1            ``mac_rx_errors`` with the interlink's length limit.
``mac_tx_basic``                        R1, R3        Transmit padding and casts.
``mac_tx_line_rate``                    R1            Back-to-back frames with the gap measured.
``mac_tx_errors``                       R4            Stomped frames, underruns and a disabled port.
``mac_tx_pad_fault``                    R4            Short frames while the link fails.
``mac_faults``                          R4            Local and remote faults, a link lost in mid-frame.
``mac_ptp``                             R6, DR-10     The one-step correction with both start lanes.
``mac_latency``                         T3            Unloaded latency each way.
``mac_random``                          R1            Random lengths, alignments, gaps, errors and backpressure both ways.
``mac_random_b``                        R1            ``mac_random`` on a second seed.
``mac_resets``                          Reset, DR-7   Resets of each side in mid-traffic, a transfer in the first cycle
                                                      after.
``mac_resets_b``                        Reset, DR-7   ``mac_resets`` on a second seed.
``mac_reset_burst``                     Reset, DR-7   Bursts of resets a few cycles apart.
``mac_reset_burst_b``                   Reset, DR-7   ``mac_reset_burst`` on a second seed.
``mac_reset_uncounted``                 Reset         A frame cut by a core reset leaves no statistics record.
``mac_jitter_resets``                   DR-7          ``mac_resets`` with synchronizers that may resolve a cycle late.
``mac_jitter_reset_burst``              DR-7          ``mac_reset_burst`` with that synchronizer model.
``mac_jitter_random``                   DR-7          ``mac_random`` with that synchronizer model.
``mac_random_start_resets``             Start         ``mac_resets`` from a random initial state of the port's flops.
``mac_random_start_random``             Start         ``mac_random`` from a random initial state of the port's flops.
``cdc_fifo_fast_write``                 DR-19         The crossing FIFO under random resets, fast writer, nothing lost.
``cdc_fifo_fast_read``                  DR-19         The same with a fast reader.
``cdc_fifo_near_equal``                 DR-19         The same with clocks 3% apart.
``cdc_fifo_core_pair``                  DR-19         The same with two clocks near the core's.
``cdc_fifo_jitter_*``                   DR-19         The four tests above with late-resolving synchronizers.
``tsu_time_reference``                  R6            Time stamps of three ports, clocks a few ppm off, within the error.
``tsu_time_reference_b``                R6            ``tsu_time_reference`` on a second seed.
``ingress_bound_random``                DR-45         The ingress bound harness, 200,000 cycles of random host frames.
``ingress_bound_late_takes``            DR-45         The same with each record taken as late as the premise allows.
``fwd_admit_rules``                     H             ``fwd_admit_modes`` with a checker of the PRP and HSR rules of the
                                                      forwarding proof.
``decide_drop_rules``                   H             ``tables_decide_hsr_random`` with a checker of the drop write-backs
                                                      of the decision proof, failing a run without a join.
``decide_drop_rules_prp_a``             H             The same in HSR-PRP-A.
``editor_shift_MODE_KIND``              H             Five editor tests with a checker of every output byte of the shift
                                                      stage against its input frame.
``ingress_parse_modes``                 H, HR-3       The parser in all four modes against values from the frame formats:
                                                      tags behind 0 to 2 VLAN tags, size mismatches, PTP and supervision
                                                      behind a tag, the trailer ports and length rules of each mode.
``ingress_parse_back_to_back``          H             The same at one word per cycle from one source at a time.
``ingress_parse_interleaved``           H             The same with the sources interleaved word by word.
``ingress_parse_short_limit``           H, HR-3       The same with ``MAX_LEN[2]`` at 1,000 bytes.
``editor_MODE_sweep``                   H             Every stored length from 60 bytes, plain, tagged and trailered, with
                                                      0 to 2 VLAN tags, byte for byte against a model of the edits.
``editor_MODE_random``                  H             Idle cycles, 70% ready, frames from 24 bytes, 5% errors, 20% PTP.
``editor_MODE_ptp``                     H, R6         PTP event frames, the correctionField moved with the tag and the
                                                      residence added.
``editor_MODE_errors``                  H, R4         The error flag on a tag, trailer or random word, the last word
                                                      flagged and every earlier word as edited.
``editor_MODE_link``                    H, R4         The link dropped under a long frame, that frame closed with the
                                                      error flag, the later frames exact.
``editor_MODE_rate``                    H             Back-to-back 64-byte frames of each edit, at least one word per port
                                                      cycle.
``editor_MODE_port_rate``               H             The same with ready at the port rate, no ready cycle without a word.
``sup_modes``                           R5, H         Frames of every box mode against those built from the mode and
                                                      proxy table at each round start, mode switches in mid-round, no
                                                      HSR-SAN round while both ring links are down, a silent ring port.
                                                      In each coupling mode with both ring links down and port 2 up,
                                                      the PRP frame alone at the programmed interval, and no round once
                                                      port 2 is down too.
``sup_port2_ring_down``                 R5, H         The ring-down steps of ``sup_modes`` alone, output ready in 50% of
                                                      cycles.
``sup_reset_offers``                    Reset         A one-cycle core reset while a table read and while a frame word
                                                      waits with ready held low, in PRP and HSR-PRP-A. No valid is
                                                      high during the reset, and every frame after it is compared.
``sup_reset_offers_long``               Reset         The same with a three-cycle reset.
``sup_modes_stalls``                    R5, H         The same with the proxy table ready in 25% of cycles, the output in
                                                      20%, and 12 proxy entries.
``sup_modes_full_speed``                R5, H         The same with ready every cycle and a tick every 16 cycles.
``mgmt_reset_host_offer``               Reset         The whole management block with its checkers. A one-cycle core
                                                      reset while a host word waits with ready held low. Nothing is
                                                      offered during the reset, a cut host frame never reaches the
                                                      core, and a new frame goes through after it.
``mgmt_reset_table_offer``              Reset         The same with a register-started table read waiting
                                                      (``table_req_held``), and ``TABLE_CONTROL`` not busy after it.
``mgmt_reset_offers_long``              Reset         Both offers with a three-cycle reset.
``mgmt_commit_rule``                    H, HR-5       Commits refused with ports enabled and for a coupling mode with
                                                      net identifier 0, and the mode across core, bus and both resets.
``fwd_admit_modes``                     H, HR-1,      The destination masks of each mode, 4,000 answers per mode against
                                        HR-4          a model of the rules.
======================================  ============  ====================================================================

The editor tests run once per box mode, with ``prp``, ``hsr_san``,
``hsr_prp_a`` or ``hsr_prp_b`` in place of ``MODE``. Every test of
``dv/ingress``, ``dv/editor``, ``dv/sup``, ``dv/mgmt``, ``dv/fwd``,
``dv/formal`` and ``dv/tables``, 98 in all, passed in one run of
``tools/run_tests.py`` on this tree before the port 2 rule for ring unicasts
changed. After it the forwarding tests and the three HSR rate tests of the
decision pipeline passed again.

Top-level tests
~~~~~~~~~~~~~~~

The folder of a top-level test picks its build. ``dv/top`` runs on the default
build, ``dv/top_min`` on ``rtl/build/min.f`` (1,024 drop entries, 256 node
entries, 64 KiB, two classes) and ``dv/top_max`` on ``rtl/build/max.f``
(16,384 drop entries, 4,096 node entries, 512 KiB, eight classes). The
testbench and the model take every size from the build's package, so one
testbench serves all three.

======================================  ============  ====================================================================
Test                                    Covers        Checks
======================================  ============  ====================================================================
``top_lan_to_interlink``                R2, I1        LAN traffic through MACs, buffer, discard and editor.
``top_interlink_to_lans``               R3, I2        Interlink traffic to both LANs, one sequence number per frame.
``top_host``                            R1            Host frames both ways.
``top_line_rate``                       R1            Back-to-back minimum frames on all three ports.
``top_latency``                         T3            Unloaded LAN-to-interlink latency of a 64-byte frame.
``top_pcap_cases``                      R2, R3        Stimulus read from the pcap files in ``dv/tests/cases``.
``top_skew``                            C1            Either LAN leading, 40 pairs ending within a core period.
``top_skew_line_rate``                  T1, DR-13     Line rate in 64-byte frames, 4,000 frames of skew.
``top_skew_random``                     T1, DR-13     64 to 1,522-byte frames with a skew of 300.
``top_skew_full``                       T1, DR-13     5,000 frames of 64 to 1,522 bytes, 1,000 at 4,000 frames of skew.
``top_lan_b_dead``                      T2, DR-48     LAN B failing under traffic and returning, its copies discarded.
``top_lan_b_fail_live``                 T2, DR-22     LAN B down in mid-frame for 1,000 of 1,800 frames, each frame once.
``top_lan_a_fail_live``                 T2, DR-22     The same with LAN A failing.
``top_lan_b_fail_live_audit``           DR-51         ``top_lan_b_fail_live`` with the audit every 1,000 cycles.
``top_restore_table_full``              C5            LAN B returning to a drop table filled by LAN A frames.
``top_no_trailer``                      R2, C3        No valid trailer, size mismatches and wrong-LAN frames.
``top_trailer_tags``                    R4, C3        One and two VLAN tags with wrong sizes and LanIds.
``top_node_counts``                     R4            Wrong-LAN pairs and trailer-like tails, node counts saturating.
``top_max_vlan``                        R3, DR-4      Maximum frames with zero to two tags.
``top_small_trailered``                 DR-4          64 to 71-byte trailered frames.
``top_lan_length``                      DR-4          1,520 to 1,529-byte frames with and without a valid trailer.
``top_seq_wrap``                        C2, DR-12     One wrap with loss on LAN B.
``top_fast_wrap``                       C2, DR-12     One source wrapping 20 times in the forget time, LAN A lossy.
``top_seq_restart``                     DR-2          Restarts while LAN B carries earlier copies. Fails.
``top_late_copy``                       DR-14         One late out-of-window copy while LAN A leads by 4,000 frames.
``top_both_out_of_window``              DR-14         Seven restarts outside a window of 512, each frame once.
``top_both_lose``                       I1, DR-41     1% loss on each LAN, a wrap and a restart half the space on.
``top_both_lose_window_1``              I1, DR-41     ``top_both_lose`` with ``SEQ_WINDOW`` at 1.
``top_relearn``                         DR-49         A node entry removed with live drop entries, late copies counted.
``top_tables_full``                     I1            One eighth more SANs and DANs than entries, second copies counted
                                                      exactly.
``top_node_forget``                     R2            ``NODE_FORGET`` at 1, a stale node removed within ten scrub passes.
``top_drop_forget_limit``               R2, DR-49     ``DROP_FORGET`` held at 15,872 ticks, entries aged past it by table
                                                      writes.
``top_drop_forget``                     R2            ``DROP_FORGET`` at 2 ticks, an aged entry's late copy delivered.
``top_proxy_forget``                    R5            ``PROXY_FORGET`` at 1, no supervision frame for a stale proxy entry.
``top_worst_rate``                      DR-21, DR-53  One DAN, a SAN and the host at line rate, no overflow, no loss.
``top_worst_rate_shared``               DR-21         The host sending as the interlink's SAN, one proxy entry for both.
``top_worst_rate_short_host``           DR-36, DR-45  The same with 20-byte host frames, one line each.
``top_host_phase``                      DR-45         One-line host frames at up to 16 phases, no overflow.
``top_admission_first_copy``            DR-3          Copy A refused by admission, copy B admitted and delivered once.
``top_oversubscribed``                  R3, DR-54     Both LANs oversubscribed, counted losses from the lowest class.
``top_round_robin``                     R1            Weights 1 and 3 on two backlogged classes of LAN A.
``top_commit_threshold``                R3            A class threshold committed far below its backlog.
``top_egress_link_drop``                R4, DR-23     Local fault in mid-frame, stomped FCS within 16 port cycles.
``top_egress_remote_fault``             R4, DR-23     The same with remote fault.
``top_port_disable_lan``                DR-40         LAN A disabled in mid-frame, that frame whole, the rest flushed.
``top_port_disable_lan_b``              DR-40         The same on LAN B.
``top_port_disable_interlink``          DR-40         The same on the interlink.
``top_port_disable_lan_shared``         DR-40         The same with frames queued for both LANs.
``top_port_disable_brief``              DR-40         LAN A disabled and enabled by two commits back to back.
``top_port_disable_receive``            DR-32         Disable and enable in mid-frame on receive, each frame counted once.
``top_port_disable_host``               DR-33         The host port disabled and enabled in the middle of packets.
``top_reset_core``                      Reset, DR-44  A core reset in mid-traffic, a write in the first cycle after.
``top_reset_core_short``                Reset, DR-44  The same with a reset of one cycle.
``top_reset_bus``                       Reset, DR-17  A bus-interface reset in the same way.
``top_reset_lan_a``                     Reset, DR-7   A LAN A port reset in the same way.
``top_reset_lan_b_short``               Reset, DR-7   A short LAN B port reset.
``top_reset_interlink``                 Reset, DR-7   An interlink port reset.
``top_reset_interlink_short``           Reset, DR-7   A short interlink port reset.
``top_reset_core_host``                 Reset, DR-8   A host frame open each way across a core reset.
``top_reset_bus_host``                  Reset, DR-17  A host frame open each way across a bus reset.
``top_bus_reset_counter_read``          Reset         A counter read cut by a one-cycle bus reset, the next read answered.
``top_bus_reset_idle_host``             Reset         A bus reset before any host frame, then all frames reach the host.
``top_seq_core_reset``                  I2, DR-44     Six core resets among SAN and box frames, numbers never repeated.
``top_seq_refused_gap``                 I2            Frames refused while both LANs are disabled each take a number.
``top_random_start_lan_to_interlink``   Start         ``top_lan_to_interlink`` from a random state.
``top_random_start_interlink_to_lans``  Start         ``top_interlink_to_lans`` from a random state.
``top_ecc_buffer_single``               R4            A corrected buffer word, counters and ``BUF_ERROR_ADDR``.
``top_ecc_buffer_double``               R4, C4        A double-bit error in a frame queued for both LANs, cut on both.
``top_ecc_descriptor``                  DR-6, DR-15   An uncorrectable descriptor, its frame flushed, its cells reclaimed.
``top_ecc_descriptor_single``           DR-1, DR-26   A corrected descriptor under constant audit, nothing reclaimed.
``top_ecc_next_pointer``                DR-6, DR-16   An uncorrectable next pointer under a backlog, frames accounted for.
``top_ecc_next_pointer_single``         R4            A corrected next pointer, counted once, nothing flushed.
``top_ecc_table``                       R4, I1        An uncorrectable entry in each table, second copies counted exactly.
``top_audit_traffic``                   I3, DR-1      The audit every 2,000 cycles under traffic, cells conserved.
``top_ptp_residence``                   T4, DR-9      Sync frames both ways and a time step, corrections within 6.4 ns.
``top_lan_silent``                      R4            LAN B silent for a life-check interval, reported in time.
``top_supervision``                     R5            Supervision frames on both LANs at an interval of one tick.
``top_supervision_tshark``              R5            The egress pcaps decoded by tshark's PRP dissector.
``top_supervision_learning``            R5            Received supervision frames learn a DAN and are counted.
``top_sup_lans_down``                   R5            ``SUP_INTERVAL`` at 0, none while both LANs are disabled.
``top_commit_pending``                  R1            ``STATUS.commit_pending`` set by a write, cleared by the commit.
``top_commit_traffic``                  R1            ``HOST_FILTER`` committed under line-rate broadcast.
``top_commit_max_len``                  R1            ``MAX_LEN`` committed in mid-frame, each frame counted once.
``top_table_done_irq``                  R1            ``TABLE_ACCESS_DONE`` after a reset, a table read and its clear.
``top_table_ops``                       R1            One entry of each table searched, invalidated, written and read.
``top_regs_access``                     R1, DR-27     Reset values, fields, strobes, W1C and W1S, reserved addresses.
``top_regs_unaligned``                  DR-27         Unaligned addresses refused with SLVERR.
``top_regs_shadow``                     DR-27         Shadowed registers act only once committed.
``top_regs_same_cycle``                 DR-27         A read and a write on one edge.
``top_regs_counters``                   DR-27         Each counter's rise after single events, all others still.
``top_regs_flush_held_host``            DR-40         The host port disabled while its output is held.
``top_regs_rx_overflow``                DR-27         A 3.0 ns core clock, below its rate, so ``RX_OVERFLOW`` is reached.
======================================  ============  ====================================================================

The tests of the HSR modes follow. Each of the design review's rows HR-1 to
HR-5 has a test of its own, and the counterexamples of the ring model
that these tests repeat are listed under Protocol models. Every test below,
and the two ring tests of the min and max builds, passes in ``make test`` on
this tree.

======================================  ============  ====================================================================
Test                                    Covers        Checks
======================================  ============  ====================================================================
``top_hsr_san``                         H             The 12 tagged frames of ``dv/tests/cases/hsr_ring_a.pcap``, then
                                                      HSR-SAN traffic both ways, 64 to 1,522 bytes with 0 to 2 VLAN
                                                      tags, the captures checked by ``check_hsr_pcap.py``.
``top_hsr_mode_change``                 H             Reset values, commits refused with ports enabled, for
                                                      ``PRP_NET_ID`` alone and for a coupling mode with net identifier
                                                      0, tables cleared and the proxy entry kept at a mode change, PRP
                                                      to HSR-SAN to HSR-PRP-A to PRP with traffic in each.
``top_hsr_mode_in_flight``              H             PRP frames for the host held inside by a stalled host while ports
                                                      0 to 2 are stopped and HSR-SAN is committed. The commit waits
                                                      (``STATUS.commit_waiting``), the host stream takes no beat during
                                                      the wait, the six frames reach the host as the model decided them
                                                      in PRP mode, and HSR-SAN traffic follows once the ports are
                                                      enabled again.
``top_hsr_port_load``                   R1, H         HSR-SAN, 1,500 64-byte tagged ring frames on each ring port and
                                                      1,500 64-byte SAN frames on port 2, all three back to back at
                                                      once. ``MIB_RX_OVERFLOW`` stays 0 on ports 0 to 2, nothing is
                                                      refused, the model accounts for every frame.
``top_coupling_port_load``              R1, H         The same in HSR-PRP-A with trailered PRP frames on port 2.
``top_coupling_host_refusal``           H, HR-4       HSR-PRP-A. The host refuses the port 2 copies of 12 PRP
                                                      broadcasts (thresholds 0) and then takes each partner ring copy
                                                      once. With its stream held it takes the port 2 copies once and
                                                      never a ring copy.
``top_hsr_through_unicast``             HR-1          Two ring nodes exchange 2,000 unicasts at 6 Gb/s each way beside
                                                      SAN traffic. ``MIB_THROUGH_UNICAST`` rises by 2,000 and port 2
                                                      refuses nothing.
``top_hsr_circulation``                 HR-2          ``RING_HOLD`` at one tick and 9,090 inserts at line rate, more than
                                                      the table holds, with no eviction counted and the table turned
                                                      over. Then a node stops removing its frames, each reaches port 2
                                                      once, and with port 2 refusing 200 of them none circulates.
``top_coupling_lengths``                HR-3          HSR-PRP-A, frames of 1,517 to 1,522 bytes before the trailer with
                                                      0 to 2 VLAN tags from port 2 to the ring, from the ring to port 2
                                                      and from the host.
``top_coupling_partner_down``           HR-4          PRP broadcasts with both LANs up, with LAN B down and with the
                                                      partner RedBox down, each taken by the host once. Host frames
                                                      reach port 2 once with the partner down.
``top_hsr_reset_core``                  HR-5          A core reset alone under ring traffic in HSR-SAN, a write in the
                                                      first cycle after it, the mode read back, traffic, then both
                                                      resets and PRP traffic.
``top_coupling_reset_core``             HR-5          The same in HSR-PRP-A with net identifier 3.
``top_hsr_ring_break``                  H             Three links broken and repaired in turn under traffic, each ring
                                                      frame at port 2 once.
``top_coupling``                        H             HSR-PRP-A and HSR-PRP-B with the partner, PRP DANs and SANs, ring
                                                      nodes and the host, the captures checked per mode. Each of 40 ring
                                                      unicasts to PRP nodes reaches port 2 once.
``top_coupling_through_unicast``        HR-1, HR-6    Both coupling modes. Ring nodes 0 and 2 exchange 1,000 unicasts
                                                      each way at 6 Gb/s beside PRP and SAN traffic on port 2. One PRP
                                                      node is learned from port 2 only, one from the partner's ring
                                                      copies only, one from both, and a later ring frame of net
                                                      identifier 0 leaves its mark. ``MIB_THROUGH_UNICAST`` rises by the
                                                      through unicasts, port 2 refuses nothing and receives none of
                                                      them, and each ring unicast to a PRP node or SAN leaves on port 2
                                                      once. Its list entry ``_line_rate`` sends the unicasts at line
                                                      rate.
``top_coupling_sup_ring_down``          H, R5         HSR-PRP-A with both ring links faulted. The box's PRP supervision
                                                      frames leave port 2 every ``SUP_INTERVAL`` with trailer LAN A and
                                                      consecutive trailer and supervision sequence numbers, nothing
                                                      leaves the ring ports, no admission drop there, ``MIB_SUP_TX``,
                                                      the model and tshark agree.
``top_hsr_latency``                     H, T3         16 unloaded 64-byte frames from ring port A to ring port B, last
                                                      word in to first word out, against 96 port cycles.
``top_hsr_ptp``                         H, T4         24 Sync frames from ring nodes under load, each passed-on copy's
                                                      correction within 6.4 ns, both copies at port 2, none twice on a
                                                      ring port.
``top_hsr_errors``                      H, R4         Untagged ring frames, tag size mismatches, an uncorrectable drop
                                                      entry, frames cut on ring port A and a link drop while port A
                                                      sends, each counted exactly.
``top_hsr_ring_faults_prp_a``           H, R4         HSR-PRP-A. Untagged frames (8 on ring A, 4 on ring B), tag size
                                                      mismatches and repeats from a node that stops removing its
                                                      frames, each counter exact, frames to ``BOX_MAC`` at the host
                                                      once and nothing on ports 0 to 2.
``top_hsr_ring_faults_prp_b``           H, R4         The same in HSR-PRP-B.
``top_hsr_supervision``                 R5, H         Supervision frames with TLV1 type 23 for the box and two SANs on
                                                      both ring ports, a ring node learned from its supervision frames,
                                                      each ring port silent in turn, and the box's PRP frame on port 2
                                                      in HSR-PRP-B.
``top_ring_san``                        H             HSR-SAN frames among SANs, ring nodes and the box.
``top_ring_prp_a``                      H             PRP DANs through both RedBoxes, SANs of the PRP LAN, ring nodes to
                                                      the PRP network and host frames in HSR-PRP-A, with one copy of a
                                                      PRP frame missing.
``top_ring_prp_b``                      H             ``top_ring_prp_a`` in HSR-PRP-B.
``top_ring_faults``                     H             Lossy links, a break next to each ring port and one between nodes,
                                                      and a node that stops removing its frames.
======================================  ============  ====================================================================

The min and max builds run the main path both ways, a double-bit buffer error,
the oversubscription test and HSR-SAN traffic, and the min build one skew
test.

======================================  ============  ====================================================================
Test                                    Covers        Checks
======================================  ============  ====================================================================
``top_min_lan_to_interlink``            P             ``top_lan_to_interlink`` on the min build.
``top_min_interlink_to_lans``           P             ``top_interlink_to_lans`` on the min build.
``top_min_ecc_buffer_double``           P, C4         ``top_ecc_buffer_double`` on the min build.
``top_min_oversubscribed``              P, DR-25      ``top_oversubscribed`` with two classes.
``top_min_skew_evict``                  P, DR-25      2,048 frames of skew on 1,024 entries, no third delivery.
``top_min_hsr_ring``                    P, H          ``top_hsr_san`` with 40 frames per step on the min build.
``top_min_hsr_drop_full_san``           P, HR-2       HSR-SAN on 1,024 drop entries. With ``RING_HOLD`` at its maximum,
                                                      1,280 inserts, and the counted replacements equal to the inserts
                                                      less the valid entries read back. Then, past one tick with
                                                      ``RING_HOLD`` at one tick, 256 replacements with none counted.
``top_min_hsr_drop_full_prp_a``         P, HR-2       The same in HSR-PRP-A.
``top_min_hsr_drop_full_prp_b``         P, HR-2       The same in HSR-PRP-B.
``top_max_lan_to_interlink``            P             ``top_lan_to_interlink`` on the max build.
``top_max_interlink_to_lans``           P             ``top_interlink_to_lans`` on the max build.
``top_max_ecc_buffer_double``           P, C4         ``top_ecc_buffer_double`` on the max build.
``top_max_oversubscribed``              P             ``top_oversubscribed`` on the max build.
``top_max_hsr_ring``                    P, H          ``top_hsr_san`` with 40 frames per step on the max build.
======================================  ============  ====================================================================

The long runs are in ``dv/top/tests_long.list`` and ``dv/top_max/tests_long.list``.
``make test`` does not read these files, and ``make test-long`` runs them
outside CI.

======================================  ============  ====================================================================
Test                                    Covers        Checks
======================================  ============  ====================================================================
``top_max_skew_line_rate``              P, T1         ``top_skew_line_rate``, 4,000 frames of skew with no eviction.
``top_seq_wrap_twice``                  C2, DR-28     ``top_seq_wrap`` for 140,000 frames, extra deliveries counted.
``top_skew_full_long``                  T1            12,000 frames of 64 to 1,522 bytes, 8,000 of them at the full skew.
======================================  ============  ====================================================================

Two groups of top-level tests are planned and not written. One covers the
register rules listed as unchecked under Known issues. The other ages node and
proxy entries by the tick counter itself, which takes at least 16.777 ms of
simulated time, where ``top_node_forget`` and ``top_proxy_forget`` write old
last-seen times instead.

Admission bounds
~~~~~~~~~~~~~~~~

The model takes the refusal range of ``top_oversubscribed`` from the offered
load and three admission bounds of the interface note. A LAN with frames
queued sends at line rate within 100 ppm, an admission comes within 96 port
cycles of the frame's last word, and the frames past a port's queues are
bounded by the depths of its egress path, 8 on a LAN and 9 on the interlink
while every stored frame has 49 bytes or more. ``bnl_top_checker`` asserts
the last two bounds in every top-level test. ``a_admission_latency`` times
each admission from the frame's last word at the pins, and
``a_frames_past_queues`` checks each port against the bound for the shortest
frame stored so far, until a port becomes unusable or an uncorrectable word
or descriptor ends the check. The admission matching stops while a port is
unusable or after a core reset, and starts again once the port has been
quiet for twice the bound (192 port cycles) with every kept frame queried,
so frames that arrive in between are not timed. The average gap of a busy
port is not asserted. The columns give LAN A (ring A), LAN B (ring B) and the
interlink (port 2) in that order, from a run of the listed tests on this
tree.

===============================  =====================  =====================  ==================
Test (``make test``)             Frames past queues     Admissions timed of    Latest admission
                                 (bound) per port       frames received        per port (cycles)
===============================  =====================  =====================  ==================
``top_lan_to_interlink``         0 (8), 0 (8), 7 (9)    220/220, 220/220, 0/0  17, 17, 0
``top_line_rate``                7 (8), 7 (8), 3 (9)    1,000/1,000 each       17, 19, 19
``top_oversubscribed``           7 (8), 7 (8), 0 (9)    0/0, 0/0,              0, 0, 15
                                                        3,000/3,000
``top_host_phase``               10 (11), 10 (11),      2,090/2,090 each       18, 18, 19
                                 3 (12)
``top_hsr_san``                  6 (8), 6 (8), 4 (9)    202/202, 200/200,      20, 21, 19
                                                        129/129
``top_hsr_port_load``            7 (8), 7 (8), 4 (9)    1,503/1,503 each       20, 23, 20
``top_coupling_port_load``       3 (8), 3 (8), 7 (9)    1,503/1,503 each       21, 24, 17
``top_coupling``                 6 (8), 6 (8), 5 (9)    394/394, 314/314,      19, 21, 20
                                                        174/174
``top_hsr_ring_break``           6 (8), 6 (8), 6 (9)    1,226/1,226,           21, 23, 18
                                                        1,183/1,183, 309/309
``top_hsr_errors``               3 (8), 3 (8), 1 (9)    12/18, 15/15, 2/2      17, 21, 12
===============================  =====================  =====================  ==================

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
   * - Each ring outcome in each HSR mode (miss, join, repeat, own frame by
       ``BOX_MAC`` and by the proxy table, untagged, size mismatch, counted
       eviction, a live entry replaced past ``RING_HOLD``), and a through
       unicast held back in each HSR mode
     - ``cg_hsr_ring``, ``c_through_unicast_hsr_san``,
       ``c_through_unicast_hsr_prp_a``, ``c_through_unicast_hsr_prp_b``
   * - In both coupling modes an own frame by PathId, a port 2 miss, a port
       2 copy joining an entry, a ring copy joining an entry that holds bit
       2, an entry with all three bits
     - ``cg_coupling``
   * - A tag inserted on each ring port and removed for port 2 and the host,
       in each mode, every mode change, refused commits
     - ``cg_tag_edit``, ``cg_mode_change``,
       ``c_commit_refused_ports_enabled``, ``c_commit_refused_no_net_id``

The receive FIFO overflow is counted in the MAC testbench only, because at
the top level the core always drains a port's FIFO faster than the MAC fills
it. The other cover points of the checkers (``c_two_ports_clear_one_handle``,
``c_several_masks_empty``, ``c_frame_without_cell``, ``c_wr_full``,
``c_rd_stall``) are reported and must be hit in the same way. A point that
no test reaches yet stands in ``dv/coverage_known_misses.txt`` with the test
it lacks, and ``make coverage`` reports it without failing.

Coverage
--------

``make coverage`` runs the tests again in Verilator, because the simulator of
``make test`` counts neither lines nor branches. ``dv/scripts/coverage.py``
builds one model per testbench, runs its tests, merges the data of the passing
runs and gives lines and branches per unit (``rtl/<unit>/``) and for the block
through lcov, with an HTML report in ``build/coverage/html/``. It reads the
cover points from Verilator's records and checks each name of the Cover points
section against them. The target fails when the block or a unit is under 90%
of its lines or branches, when a cover point is missed or absent, or when a
model does not build or a test fails under Verilator. A test of
``dv/known_failures.list`` is reported without failing the run, and its data
is left out.

``make coverage`` runs the tests of ``dv/coverage_tests.list``, which
``dv/scripts/coverage_pick.py`` (``make coverage-pick``) picks from a run of
every test (``make coverage-full``) so that every line, branch and cover point
of the full run stays hit, and beside it the tests of
``dv/coverage_tests_added.list``, each added by hand with its reason after
the pick. The list must be picked again when tests change.

Only the design is counted, on the default build. Each exclusion of design
lines stands in ``dv/coverage_exclusions.txt`` with its reason. The min and
max builds are not built for coverage (``COVERAGE_SKIP_FOLDERS``).

Proofs
------

``make formal`` runs the default tasks of each SymbiYosys job, each job under
a wall-clock limit of 2,400 s (``FORMAL_TIME_LIMIT``). A job passes only when
the tool exits with 0 and every task reports PASS, so a failed, undecided or
timed-out task fails the target. Each proved property is also a concurrent
assertion of a bound checker that runs in simulation. The helper invariants
of an induction are asserted in simulation where the RTL alone shows them.

=========================  ===============  ========================================  ================  ======================
Job                        Task             Property                                  Size              Depth
=========================  ===============  ========================================  ================  ======================
``bnl_hash_table.sby``     ``prove``        No key twice among its candidate places,  3-bit keys, two   unbounded, induction 1
                                            drop-table timing                         sets per bank
``bnl_hash_table.sby``     ``prove_node``   The same at the node table's timing       as above          unbounded, induction 1
``bnl_hash_table.sby``     ``prove_proxy``  The same at the proxy table's timing      as above          unbounded, induction 1
``bnl_hash_table.sby``     ``cover``        A key written back twice, a key           as above          cover, depth 38
                                            reinserted
``bnl_bufmgr_audit.sby``   ``prove``        Cell conservation and the audit, owed     4 cells           unbounded, induction 2
                                            masks abstracted
``bnl_bufmgr_audit.sby``   ``cover``        A release, a sweep, a reclaimed orphan    4 cells           cover, depth 20
``bnl_bufmgr_cells.sby``   ``prove``        Cell conservation with the real owed      4 cells           unbounded, induction 2
                                            masks
``bnl_bufmgr_cells.sby``   ``prove_cover``  A release, a sweep, a reclaimed orphan    4 cells           cover, depth 24
``bnl_bufmgr_cells.sby``   ``bmc``          Cell conservation with the real owed      32 cells          bounded, 12 cycles
                                            masks
``bnl_bufmgr_cells.sby``   ``cover``        Pops, drops, commits, clears, recoveries  32 cells          cover, depth 17
``bnl_ingress_bound.sby``  ``order``        Round-robin port service, the host held   arbiter           unbounded, induction 2
                                            at the hold level
``bnl_ingress_bound.sby``  ``lemmas``       Harness invariants, a record place left   arbiter, writers  unbounded, induction 4
                                            to the ports
``bnl_ingress_bound.sby``  ``bound``        No port FIFO above 8 words                arbiter, writers  bounded, 40 cycles
``bnl_mgmt_cfg.sby``       ``prove``        The commit rule of the mode registers,    commit logic      unbounded, induction 6
                                            refused status, the mode through a core
                                            reset
``bnl_fwd_admit.sby``      ``prove``        Destination masks equal to the PRP and    admission stage   unbounded, induction 6
                                            HSR rules of the interface note
``bnl_decide_drop.sby``    ``prove``        HSR drop write-backs: never a removal, a  late stages       unbounded, induction 16
                                            join keeps the first time, repeats and
                                            own frames keep the entry
``bnl_editor_shift.sby``   ``bmc``          Every byte of the shift stage at its      frames of 33 to   bounded, 14 cycles
                                            place, the tag in order, the length       200 bytes
                                            changed by six
=========================  ===============  ========================================  ================  ======================

The hashed-table harness (``dv/tables/formal/bnl_hash_table_formal.sv``)
issues operations through ``bnl_table_interlock`` every other cycle, with the
scrubber, the other interlocks and the write-back as free inputs, from any
error-free table that holds each key once. The buffer-manager harnesses keep
the last descriptor written per handle. On 32 cells the induction did not
finish within 12 minutes, so that size is bounded at 12 cycles.

The ingress harness (``dv/formal/bnl_ingress_bound_formal.sv``) joins the
arbiter and the four line writers, with ports at line rate in 64-byte frames,
the host free and a decision pipeline that never falls more than 10 cycles
behind one take per 10 cycles, which is assumed, not shown. The FIFO bound is
checked to 40 cycles from reset only, because the unbounded ``prove`` task
gave no answer within 30 minutes. ``ingress_bound_random`` and
``ingress_bound_late_takes`` run the harness in simulation.

The four jobs of the HSR modes have a cover task each, and their properties
that the unit checkers lack are asserted in simulation by the checkers of
``fwd_admit_rules``, ``decide_drop_rules`` and ``editor_shift_*``. The commit
and forwarding harnesses leave every write, commit, reset and request field
free. The drop write-back harness takes the late stages of the decision
pipeline alone, with every table answer free, so it does not depend on the
table size. The shift-stage harness watches one byte of a frame whose other
bytes are zero, for frames of 33 to 200 bytes without error words. ``make
formal`` passed every job, the four new ones among them.

Protocol models
~~~~~~~~~~~~~~~

Three Murphi models run with ``make model`` outside CI, each verifier on three
threads under a limit of 300 s, and ``model/README.rst`` gives their cuts. The
discard model checks the discard protocol on a 3-bit sequence number with
losses, skew, eviction, wraparound and a restart. The decision pipeline model
steps the pipeline with its tables and interlock, and in a second run
(``decision_pipe_hsr``) the probe slot of ring records in HSR-SAN. The HSR
ring model checks the ring rules of the HSR modes on three nodes, in HSR-SAN
and in a coupling mode. Every variant must stop at a counterexample. The
discard model's are repeated by ``tables_decide_late_copy``
(``PlanResync``) and ``tables_decide_straddle`` (``NoStraddle``), and the
ring model's by the tests below. ``decision_pipe_hsr_gap``, a frame slot
three slots after its probe, has no test of its own. The assertion
``a_frame_after_probe`` of the decision checker fired in
``tables_decide_hsr_directed`` when that fault was planted on a copy. With
several threads the search order varies, so a variant's state count can
differ from run to run.

============================  ==========================================  ==========================================
Variant                       Counterexample                              Repeated by
============================  ==========================================  ==========================================
``hsr_ring_complete``         An eviction younger than ``RING_HOLD`` in   ``top_hsr_circulation``, healthy part: no
                              a healthy ring with through unicasts.       eviction counted with more inserts than
                                                                          entries.
``hsr_ring_complete_nohold``  A node stops removing a group frame, its    ``top_hsr_circulation``, second part: the
                              entry is replaced while a copy is on the    node stops removing with the table full.
                              ring, and the next lap misses.
``hsr_ring_deliver``          With an insert only when port 2 admits,     ``top_hsr_circulation``, third part: port
                              port 2 refuses and the box forwards a copy  2 refuses 200 frames of that node.
                              again.
``hsr_ring_small``            An eviction younger than ``RING_HOLD`` in   In part. ``top_hsr_circulation`` fills
                              a table of two entries.                     the default 8,192 entries, and
                                                                          ``top_min_hsr_drop_full_*`` the 1,024 of
                                                                          the min build in each HSR mode.
``hsr_ring_small_nohold``     A frame delivered to port 2 twice after     In part, by ``top_hsr_circulation`` and
                              its entry was replaced.                     the end check of every HSR test.
``hsr_coupling_lan``          A PRP frame reaches the host from LAN A     ``top_coupling_partner_down`` with both
                              and again from the ring.                    LANs up, and ``top_coupling``.
============================  ==========================================  ==========================================

=================================  ============================  =========  =======
Model (``make model``)             Result                           States  Time
=================================  ============================  =========  =======
``decision_pipe``                  no error, complete              564,015  42 s
``decision_pipe_hsr``              no error, complete            1,038,964  122 s
``decision_pipe_hsr_gap``          counterexample, as expected      11,509  1 s
``prp_discard``, windows 1, 2, 7   no error, complete              266,370  24-30 s
``prp_discard``, ``PlanResync``    counterexample, as expected      56,651  4 s
``prp_discard``, ``NoStraddle``    counterexample, as expected     218,182  23 s
``hsr_ring``                       no error, complete              318,872  13 s
``hsr_coupling``                   no error, complete            2,430,351  132 s
six other ``hsr_*`` variants       counterexample each, up to      775,488  0-21 s
=================================  ============================  =========  =======

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 53 planted faults, which are deliberate test
bugs, M01 to M55 without M07 and M24, whose lines are gone from the RTL.
``dv/mutants/draw.py`` drew their lines at random across the eleven units
with a fixed seed, half on control lines, and planted one fault from a fixed
list of operators on each. Rows M39 to M50 were drawn from the lines added
for the HSR modes alone, one control and one data row in each of the parser,
decision pipeline, forwarding, management, editor and supervision engine.
Rows M51 to M55 were drawn the same way from the lines added since for the
PRP-side mark of node entries, the held mode commit and the supervision
rounds of port 2 (two in the decision pipeline, two in management, one in
the supervision engine, whose added lines that the operators change are all
control lines). ``run.py --rows`` killed all five, M53 by ``top_host``, which
its column names besides the management tests because a stalled host stream
is seen only at the top level. ``dv/mutants/run.py`` applies each row to a copy
of the repository, never to the design, and runs the row's tests on the copy
in the order of its column, the cheapest killing test first, until one fails.
A kill is a failed check, assertion or cycle watchdog. A copy that does not
build, or a run stopped by the wall clock, is no kill. Each simulation of a
row ends at its first error. A row whose old text no longer stands at its
line fails the run. ``make mutants-ci`` runs every row but the two waived
ones (``MUTANTS_OUT_OF_CI``), whose outcome cannot fail the target, and
``make mutants`` runs all 53. ``dv/mutants/README.rst`` lists the rows of
each unit.

================  =====  ============================================================
Outcome           Rows   Which
================  =====  ============================================================
killed            50     every row but the three below
equivalent        1      M35, proved by ``dv/mutants/equiv/M35.sby``
waived            2      M20 and M27, each with its reason in ``dv/mutants/waivers.tsv``
================  =====  ============================================================

The verdicts of M01 to M38 were taken before the HSR modes. After the HSR
changes ``dv/mutants/run.py`` ran the 24 rows whose lines had moved, which
killed the 22 rows of CI with their first test, and the 12 HSR rows, each
killed by its first test, a unit test. The 12 rows whose lines did not move
have not been run again, and ``make mutants-ci`` has not been run whole. The
HSR rows name unit tests only. M42, M49 and M50 (the ring-node marking from
a supervision TLV and the HSR supervision frames) survived every top-level
HSR test they were run against.

Results
-------

Each figure below was printed by its test in a ``make test`` run of the tree
before the HSR modes. In ``make test`` on this tree (275 tests pass, and
``top_seq_restart`` fails as listed) ``top_latency`` prints 34 port cycles,
because the worst of its 16 frames waited a few issue slots in the decision
pipeline for a table scrub of the same set (the path of a frame without that
wait is unchanged, and with the scrub held off both trees give 32),
``top_ptp_residence`` 1.490 ns and ``top_oversubscribed`` 506 and 505
refusals. The latency, PTP, rate and gap budgets are in the architecture
note.

==================================  ================================================================================
Test                                Result
==================================  ================================================================================
``top_latency``                     32 port cycles, against 96.
``top_ptp_residence``               1.576 ns worst correction error over 66 copies, against 6.4 ns.
``top_skew_full``                   5,000 frames, the last 1,000 of LAN A at 4,000 frames of skew, none lost or
                                    duplicated, no eviction.
``top_lan_b_fail_live``             1,800 frames, 1,003 lost on LAN B. None lost or duplicated at the interlink, no
                                    eviction. LAN B flushed 29, refused 563 and stomped one.
``top_lan_a_fail_live``             1,800 frames, 1,001 lost on LAN A. None lost or duplicated at the interlink, no
                                    eviction. LAN A flushed 30, refused 612 and stomped one.
``top_worst_rate``                  11.81 records per 100 core cycles over 7,500 frames per port, 4.04 of them the
                                    host's. No overflow, no DAN frame lost or duplicated.
``top_worst_rate_shared``           11.79 records per 100 core cycles, with the same outcome.
``top_worst_rate_short_host``       17.28 records per 100 core cycles, 9.52 of them the host's, with the same
                                    outcome.
``top_host_phase``                  No overflow at any of 11 phases, the host at 9.66 frames per 100 core cycles
                                    (9.11 in the slowest phase).
``top_oversubscribed``              505 of 3,375 frames refused on each LAN, all in class 0, within 488 to 581.
                                    Higher classes waited at most 10.0 frame times (bound 26).
``top_min_oversubscribed``          506 refused on each LAN, within 492 to 581. Class 1 waited at most 9.1 frame
                                    times (bound 22).
``top_egress_link_drop``            Terminate 7 port cycles after the fourth fault sequence (bound 16), 6 in
                                    ``top_egress_remote_fault``.
``top_both_lose``                   1,200 pairs, 11 copies lost on LAN A and 17 on LAN B, no duplicate, no eviction,
                                    6 frames out of window as the model.
``top_both_lose_window_1``          1,200 pairs, 12 and 13 copies lost, no duplicate, no eviction, 1,192 frames out
                                    of window as the model.
``top_skew``                        All 40 lined-up pairs ended within a core period (the closest 0.42 ns apart),
                                    each delivered once.
``top_restore_table_full``          9,216 LAN A frames left 1,344 evictions, and no duplicate followed LAN B's
                                    return.
``top_fast_wrap``                   1,280 frames in 20 wraps with 123 losses on LAN A, none lost, no eviction.
``top_min_skew_evict``              3,048 evictions (1,024 at least), 2,036 frames delivered twice, none three
                                    times.
``top_tables_full``                 64 proxy evictions for 576 SANs, 152 node evictions for 1,152 DANs, 278 second
                                    copies and 278 drop evictions.
``top_ecc_table``                   20 second copies after the uncorrectable node entry and 20 drop evictions.
``top_lan_silent``                  LAN B reported silent 181.3 µs after its last frame, against an interval of
                                    196.6 µs.
``top_supervision_tshark``          484 frames decoded, 34 of them supervision frames, no error.
``top_both_out_of_window``          35 frames out of window, as the model, none lost or delivered twice.
``top_audit_traffic``               292 reads of ``FREE_CELLS`` under traffic, at most 36 cells allocated, none
                                    reclaimed.
``top_regs_rx_overflow``            With a 3.0 ns core clock, 71 of 300 frames overflowed on LAN A and 67 on LAN B.
``mac_tx_line_rate``                12.000 bytes average gap over 400 frames of 64 bytes.
==================================  ================================================================================

HSR figures
~~~~~~~~~~~

The figures of the HSR modes were printed by their tests in runs of
``tools/run_tests.py``, the runner of ``make test``, on this tree. The
editor figures were taken before the tree's last RTL change, which touched
only the decision pipeline and the forwarding unit.

==================================  ================================================================================
Test                                Result
==================================  ================================================================================
``top_hsr_latency``                 36 port cycles from ring port A to ring port B, against 96, counted from the
                                    edge that drives the last word, as in ``top_latency``.
``top_hsr_ptp``                     1.603 ns worst correction error over 48 passed-on copies, against 6.4 ns.
``top_hsr_san``                     418 ring frames decoded, 318 of them tagged by the box, and 74 port 2 frames, no
                                    error.
``tables_decide_hsr_rate``          5,985 ring records in 68,703 cycles, 8.71 per 100 core cycles (11.5 cycles per
                                    record), against the floor of 6. Two ring ports of 64-byte frames bring 5.17.
``tables_decide_hsr_random_prp_b``  6,965 mixed records in 68,897 cycles, 9.9 cycles per record.
``tables_decide_hsr_line_rate``     8,108 records in 40,000 cycles (20.3 per 100), each taken at most 33 cycles
                                    after its arrival, against 100.
``editor_MODE_port_rate``           1.000 words per port cycle, with no ready cycle left without a word, for every
                                    port, mode and edit.
``editor_MODE_rate``                0.800 to 0.900 words per core cycle (2.94 to 3.31 per port cycle), lowest for a
                                    trailer cut with a tag insert and for a tag removal.
``editor_MODE_sweep``               0.980 to 0.990 words per core cycle over every length. The first word leaves 9
                                    core cycles after the reader's handshake for every edit and mode.
==================================  ================================================================================

Coverage figures
~~~~~~~~~~~~~~~~

The figures below are of ``make coverage`` on this tree (35 tests on 7 models,
every test passed, 186 of 186 cover points). lcov counts a branch once per
instance, so the branches are fewer than in a run of every test, which gave
99.1 % and 97.0 % for the block.

===========  ========================  ===========================
Unit         Lines                     Branches
===========  ========================  ===========================
``bufmgr``   99.5 % (750 of 754)       98.4 % (3,358 of 3,414)
``cdc``      100.0 % (128 of 128)      99.6 % (704 of 707)
``common``   100.0 % (7 of 7)          100.0 % (89 of 89)
``editor``   99.6 % (256 of 257)       96.8 % (568 of 587)
``fwd``      99.6 % (268 of 269)       99.3 % (136 of 137)
``ingress``  99.7 % (347 of 348)       98.7 % (376 of 381)
``mac``      98.8 % (580 of 587)       95.8 % (1,616 of 1,686)
``mgmt``     97.1 % (737 of 759)       96.9 % (284 of 293)
``port``     100.0 % (5 of 5)          100.0 % (24 of 24)
``sup``      100.0 % (166 of 166)      100.0 % (76 of 76)
``tables``   99.9 % (975 of 976)       93.7 % (3,829 of 4,088)
``top``      100.0 % (3 of 3)          no branches
``tsu``      100.0 % (44 of 44)        100.0 % (10 of 10)
Block        99.1 % (4,266 of 4,303)   96.3 % (11,070 of 11,492)
===========  ========================  ===========================

These figures are of the tree before the HSR modes. With the HSR modes,
``make coverage`` ran the 44 picked tests and the seven of
``dv/coverage_tests_added.list``, three of them on the min build, whose 1,024
drop entries fill in a short run. All 51 tests passed under Verilator and
every unit met the floor:

===========  ========================  ===========================
Unit         Lines                     Branches
===========  ========================  ===========================
``bufmgr``   99.5 % (750 of 754)       98.4 % (3,558 of 3,615)
``cdc``      100.0 % (128 of 128)      99.6 % (704 of 707)
``common``   100.0 % (7 of 7)          98.0 % (144 of 147)
``editor``   99.8 % (402 of 403)       96.4 % (2,087 of 2,166)
``fwd``      99.3 % (294 of 296)       98.0 % (290 of 296)
``ingress``  99.0 % (385 of 389)       98.6 % (410 of 416)
``mac``      98.8 % (580 of 587)       95.7 % (1,350 of 1,410)
``mgmt``     96.7 % (768 of 794)       97.3 % (289 of 297)
``port``     100.0 % (5 of 5)          100.0 % (24 of 24)
``sup``      100.0 % (177 of 177)      99.5 % (440 of 442)
``tables``   99.3 % (1,133 of 1,141)   90.8 % (6,530 of 7,190)
``top``      100.0 % (14 of 14)        100.0 % (4 of 4)
``tsu``      100.0 % (44 of 44)        100.0 % (10 of 10)
Block        98.9 % (4,687 of 4,739)   94.7 % (15,840 of 16,724)
===========  ========================  ===========================

296 of 299 cover points were hit. The three missed are a port 2 copy
joining the entry of a ring copy at the top level, in each coupling mode,
listed in ``dv/coverage_known_misses.txt`` (Known issues). The run was of
this tree before they were listed there, so it failed on them, and it ran
alone on two cores (Run time of CI). It took 2,074 s, of which 140 CPU seconds to verilate, 2,138 for the C++ builds
(774 of them for the min model) and 1,598 for the runs. The tables' branches
stand close to the floor.

Synthesis and netlist simulation
--------------------------------

``make synth`` synthesizes the full-size build and ``make synth-pnr`` the
place-and-route build, each timed at 575 MHz for the core and 156.25 MHz for
the ports. Every RAM macro is a platform fakeram or fakeregfile. Neither run
wrote a warning.

=====================================  =======  =========  ======  ============  ===================
Build                                  Cells    Registers  Macros  Core slack    Make target
=====================================  =======  =========  ======  ============  ===================
Full size (``rtl/build/default.f``)    481,270  115,601    145     36 ps         ``make synth``
Place and route (``rtl/build/pnr.f``)  504,054  132,737    41      17 ps         ``make synth-pnr``
=====================================  =======  =========  ======  ============  ===================

The core slack is the synthesis estimate of the layout. Its latest paths run
into the descriptor RAM's write data on the full-size build and into the node
table's write line on the place-and-route build. The port clocks have at
least 1,675 ps to spare on the full-size build. Synthesis also times the core
clock with ideal clocks and wires estimated by fan-out alone, before any
repair. By that count the full-size build misses 1,739 ps by 212 ps from the
ingress arbiter's grant to the parser's supervision address compare, and the
place-and-route build by 130 ps at the audit countdown. The layout, not this
count, is the timing sign-off (Known issues).

``make synth-check`` finds no path from an input pin to an output pin of
either netlist.

The rows above are of the tree before the HSR modes. With them, ``make
synth`` ran on this tree's RTL and wrote no warning, and ``make synth-check``
found no path from an input pin to an output pin of its netlist. ``make
synth-pnr`` ran last on an earlier state of the HSR RTL, before the tag read
of the editor's shift stage and the insert of port 2 frames changed. That
run wrote one warning, that the tag read could pass the end of the tag. The
shift stage now reads the tag through eight lanes, and ``make synth`` and
``make elab`` on both builds write no warning.

============================================  =======  =========  ===========  ============  ==================
Build, HSR modes                              Cells    Registers  Core slack   Ideal clocks  Make target
============================================  =======  =========  ===========  ============  ==================
Full size, this tree                          490,638  119,234    23 ps        -188 ps       ``make synth``
Place and route, earlier                      520,327  137,617    6 ps         -116 ps       ``make synth-pnr``
============================================  =======  =========  ===========  ============  ==================

By the layout estimate the latest path of the full-size build runs from the
decision pipeline's node operation kind to the node table's write line, and
the port clocks have at least 1,736 ps to spare. With ideal clocks the
full-size build misses on paths of port 1's editor, from the PTP stage's
frame offset to its output word and from the shift stage's tail to the
sequencer. The editor's own layout met WC setup with 93 ps, and the layouts
are the timing sign-off.

``make gate`` runs the full-size netlist with the ASAP7 cell models and our
own models of the RAM macros (``dv/gate``). ``top_lan_to_interlink`` and
``top_interlink_to_lans`` pass on it, and ``bnl_gate_reset_tb`` starts it
from unknown values, holds the resets as ``bnl_tb`` does and then finds every
control output (ready and valid outputs, ``irq``, the XGMII control lanes)
known for 4,000 core cycles. With the resets never asserted the same check
fails. ``make gate-pnr`` does the same on the place-and-route build, and no
result of it is recorded here. With the HSR modes, ``make gate`` passed all
three runs on a full-size netlist of an earlier state of the HSR RTL.

Unit layouts
------------

``make pnr`` lays out the units of the place-and-route build one at a time,
each from the same settings (``syn/config.mk``) and constraints
(``syn/bnl_unit.sdc``), at the slow (WC) and fast (BC) corners. A unit passes
with every net routed, no router DRC violation and no negative setup or hold
slack at either corner. Each unit's ports take 40% of the period on either
side, as the pins of ``bnl_top`` do.

A unit is laid out at the size where it has fewer cells. At the reduced sizes
some arrays fall below the 4,096 bits at which the RAM wrapper maps them onto
macros and are built of flops, so the proxy table (34,391 cells at full size
against 77,277) is laid out from a second synthesis of the full-size build
(``PNR_FULL_UNITS``, run ``proxy_table_full``). The drop and node tables have
more cells at full size. The forwarding unit stays at the reduced size (Known
issues).

Cells below are counted after layout without fill, tap and decap cells, and
each slack column gives the worst and the total negative slack in
picoseconds. Wall times are rough, on shared machines.

=========================  =======  ======  ==============  ==========  ===========  ==========  ===  =========  ======
Unit                         Cells  Macros  WC setup        WC hold     BC setup     BC hold     DRC  Wall time  Result
=========================  =======  ======  ==============  ==========  ===========  ==========  ===  =========  ======
``bnl_tsu``                  2,368       0  99.8 / 0.0      23.4 / 0.0  589.3 / 0.0  29.6 / 0.0    0  0.4 min    pass
``bnl_sup``                  2,663       0  290.0 / 0.0     27.1 / 0.0  694.8 / 0.0  35.0 / 0.0    0  0.4 min    pass
``bnl_ingress``             13,204       0  1.9 / 0.0       36.7 / 0.0  172.8 / 0.0  32.9 / 0.0    0  1.5 min    pass
``bnl_port``, LAN A and B   23,153       0  582.0 / 0.0     12.6 / 0.0  810.8 / 0.0  23.8 / 0.0    0  0.8 min    pass
``bnl_port``, interlink     23,081       0  575.9 / 0.0     24.4 / 0.0  809.2 / 0.0  25.4 / 0.0    0  0.8 min    pass
``bnl_editor``              31,709       0  136.3 / 0.0     43.3 / 0.0  230.8 / 0.0  24.0 / 0.0    0  0.9 min    pass
``bnl_mgmt``                37,844       2  50.9 / 0.0      48.6 / 0.0  233.9 / 0.0  14.6 / 0.0    0  5.3 min    pass
drop table, 1,024 entries   51,151       8  54.2 / 0.0      43.6 / 0.0  576.8 / 0.0  18.5 / 0.0    0  7.3 min    pass
``bnl_bufmgr``, 64 KiB      84,539       9  23.1 / 0.0      46.8 / 0.0  181.9 / 0.0  6.5 / 0.0     0  9.2 min    pass
``bnl_fwd``                 79,407       0  166.9 / 0.0     58.0 / 0.0  248.3 / 0.0  26.5 / 0.0    0  1.7 min    pass
proxy table, 512 entries    41,746       8  133.3 / 0.0     52.7 / 0.0  618.8 / 0.0  18.6 / 0.0    0  6.9 min    pass
node table, 256 entries    112,743      16  88.5 / 0.0      42.1 / 0.0  601.4 / 0.0  7.1 / 0.0     0  13.8 min   pass
``bnl_decide``, no tables   38,957       6  90.3 / 0.0      37.6 / 0.0  209.6 / 0.0  15.5 / 0.0    0  6.9 min    pass
=========================  =======  ======  ==============  ==========  ===========  ==========  ===  =========  ======

The decision pipeline is laid out without its three tables, each net to a
table becoming a unit port, and ``make pnr`` moves each macro by less than
half a track so that its M4 pins lie between two M5 tracks, which keeps the
router's access vias off the register files' M4 power rails.

The six units with macros were laid out together from one synthesis of the
tree before the HSR modes. The RTL of the other six had not changed since
their rows were taken, and their cut netlists were the same from that tree's
synthesis as from one before its last RTL change.

With the HSR modes, ``make pnr`` laid out the units again from syntheses of
the HSR RTL, with the drop table under its new parameters (a three-bit
payload). The buffer manager's RTL did not change for the HSR modes, but its
descriptor is five bits wider. The timestamp unit was not laid out again,
because its RTL did not change. The decision pipeline, the forwarding unit,
the node table, the management block and the supervision engine were laid
out last on the RTL of this tree (the node table and the forwarding unit on a
tree whose RTL of them is this tree's). Two units take one setting of their
own in ``syn/config.mk``. The decision pipeline's setup repair keeps 30 ps in
hand, because the hold buffers that repair after global route puts on its
table inputs otherwise took the setup slack of one path to -14 ps. The node
table's layout swaps no pins and rebuilds no logic, which took the proof of
one netlist from 1,497 s to 145 s. The other rows stand for this tree's RTL
of their units. Synthesis draws a unit's cells anew whenever the design
around it changes, so a new ``make pnr`` gives other netlists than the ones
below. Wall times are left out, because each run was held to one to three
cores of a shared machine.

=============================  =======  ======  ==============  ==========  ===========  ==========  ===  ======
Unit, HSR modes                  Cells  Macros  WC setup        WC hold     BC setup     BC hold     DRC  Result
=============================  =======  ======  ==============  ==========  ===========  ==========  ===  ======
``bnl_sup``                      2,575       0  183.2 / 0.0     27.1 / 0.0  269.8 / 0.0  32.7 / 0.0    0  pass
``bnl_ingress``                 14,104       0  14.7 / 0.0      42.6 / 0.0  183.0 / 0.0  30.7 / 0.0    0  pass
``bnl_port``, LAN A and B       21,341       0  606.1 / 0.0     21.4 / 0.0  817.9 / 0.0  23.3 / 0.0    0  pass
``bnl_port``, interlink         21,550       0  592.6 / 0.0     18.7 / 0.0  817.7 / 0.0  26.3 / 0.0    0  pass
``bnl_editor``                  36,590       0  93.3 / 0.0      50.0 / 0.0  209.1 / 0.0  22.7 / 0.0    0  pass
``bnl_mgmt``                    38,428       2  16.7 / 0.0      47.1 / 0.0  183.8 / 0.0  10.5 / 0.0    0  pass
drop table, 1,024 entries       51,383       8  63.0 / 0.0      45.1 / 0.0  582.5 / 0.0  21.8 / 0.0    0  pass
``bnl_bufmgr``, 64 KiB          83,873       9  27.4 / 0.0      45.9 / 0.0  192.5 / 0.0  0.9 / 0.0     0  pass
``bnl_fwd``                     79,865       0  61.8 / 0.0      55.4 / 0.0  206.2 / 0.0  25.2 / 0.0    0  pass
proxy table, 512 entries        40,094       8  99.3 / 0.0      40.9 / 0.0  610.8 / 0.0  22.6 / 0.0    0  pass
node table, 256 entries        115,979      16  108.0 / 0.0     40.6 / 0.0  612.1 / 0.0  9.7 / 0.0     0  pass
``bnl_decide``, no tables       42,328       6  73.7 / 0.0      26.2 / 0.0  210.8 / 0.0  17.7 / 0.0    0  pass
=============================  =======  ======  ==============  ==========  ===========  ==========  ===  ======

The buffer manager meets BC hold by 0.9 ps, against 6.5 ps before the HSR
modes.

Equivalence of the routed units
-------------------------------

``make eq`` proves the final netlist of each unit that ``make pnr`` lays out
(``results/asap7/NAME/base/6_final.v``) equal to the unit's RTL, elaborated at
the place-and-route sizes with ``BNL_MACRO_RAMS``. The RAM macros are black
boxes on both sides and are compared at their pins. Both LAN ports share one
netlist, which is checked at port index 0 and 1, and the hashed tables are
checked at the sizes that the decision pipeline gives them.

The proof is sequential and starts from power-up. Every power-up state of the
netlist must act as some power-up state of the RTL for every input sequence,
resets included, so it covers every run that begins with a reset. Registers
need not pair one to one, and an unknown value in the RTL is no don't-care.
The ports have two clocks, so their proofs run without the check for pulses on
clocks and resets, and the clock-domain crossings are not judged. A copy of
the routed ``tsu`` netlist with one AND2 cell changed to an OR2 was reported
not equivalent. A missing netlist, a refused job, a run over
``EQ_WALL_SECONDS`` or an undecided proof fails the target.

====================  ===============================================  ===============  ================  ======  ======  =====
Unit                  Module and parameters                            Cells, macros    Netlist SHA-256   Result  Time    Pulse
====================  ===============================================  ===============  ================  ======  ======  =====
``tsu``               ``bnl_tsu``                                      2,368, 0         ``84b2f286b999``  pass    1 s     on
``sup``               ``bnl_sup``                                      2,663, 0         ``cbc9ed1c4c5c``  pass    0 s     on
``ingress``           ``bnl_ingress``                                  13,204, 0        ``6f7799e89523``  pass    5 s     on
``port_lan``          ``bnl_port__30a1cd59``, PortIndex=0              23,153, 0        ``6554a910d96e``  pass    19 s    off
``port_lan``          ``bnl_port__30a1cd59``, PortIndex=1              23,153, 0        ``6554a910d96e``  pass    19 s    off
``port_interlink``    ``bnl_port__2878cced``, PortIndex=2              23,081, 0        ``8c0094e7ac95``  pass    20 s    off
``editor``            ``bnl_editor``                                   31,709, 0        ``bb650a42b917``  pass    5 s     on
``mgmt``              ``bnl_mgmt``                                     37,844, 2        ``0cee603dbbc6``  pass    50 s    on
``drop_table``        ``bnl_hash_table__4ab1337b``, 1,024 entries      51,151, 8        ``a73b0e29fab4``  pass    77 s    on
``bufmgr``            ``bnl_bufmgr``                                   84,539, 9        ``69268fdfed88``  pass    75 s    on
``fwd``               ``bnl_fwd``                                      79,407, 0        ``d2689d0e6b72``  pass    24 s    on
``node_table``        ``bnl_hash_table__9a0b3a11``, 256 entries        112,743, 16      ``3734adaadca3``  pass    137 s   on
``proxy_table_full``  ``bnl_hash_table__3031a82d``, 512 entries        41,746, 8        ``98eb5fc79237``  pass    52 s    on
``decide``            ``bnl_decide``, tables as black boxes            38,957, 6        ``eb98446e684f``  fail    399 s   on
====================  ===============================================  ===============  ================  ======  ======  =====

The hash is the first 12 digits of the netlist's SHA-256, because layouts are
not kept in the repository. The parameters of each table are those of
``EQ_UNITS`` and ``EQ_FULL_UNITS`` in the Makefile. Four proofs of ``decide``
gave no answer, from power-up with the reference's unknown values free (1,210
s) and as don't-cares (399 s, the row), and after two reset cycles with unset
registers chosen freely (1,980 s) and with don't-cares as well (2,709 s).
About 1,950 register bits of the reference have no partner among the netlist's
flip-flops, which the proof has to find without hints.

The rows above are of the tree before the HSR modes. With the HSR modes,
``make eq`` proved the laid-out netlists below equal to their RTL, each from
power-up, except the decision pipeline. Its proof from power-up gave no
answer on its layout of the PRP-side mark (the row marked earlier, "no
relation between the registers was found", 485 s), and so did the same proof of its synthesized netlist
before layout (631 s), as four proofs had on the tree before the HSR modes.
Its proof from two cycles of reset, with the registers that no reset sets
chosen after the reset, passed on the layout of this tree's RTL (row below).
That claims equality for every run that starts with a reset, which is less
than the proof from every power-up. The node table's proof time followed its
layout (361 s, 1,497 s and, on an earlier layout, no answer in 2,391 s)
before its layout setting above.

====================  ===============================================  ================  ============  =======
Unit, HSR modes       Module and parameters                            Netlist SHA-256   Result        Time
====================  ===============================================  ================  ============  =======
``sup``               ``bnl_sup``                                      ``e8a14cfff12a``  pass          2 s
``ingress``           ``bnl_ingress``                                  ``a256db9c63ce``  pass          11 s
``port_lan``          ``bnl_port__30a1cd59``, PortIndex=0 and 1        ``424707243c82``  pass          90 s
``port_interlink``    ``bnl_port__2878cced``, PortIndex=2              ``2d27d04e9303``  pass          31 s
``editor``            ``bnl_editor``                                   ``3cd57d432475``  pass          53 s
``mgmt``              ``bnl_mgmt``                                     ``705377cf4058``  pass          19 s
``drop_table``        ``bnl_hash_table__767cb4bf``, 1,024 entries      ``189ff9edfbd8``  pass          120 s
``bufmgr``            ``bnl_bufmgr``                                   ``21032b9094d0``  pass          132 s
``fwd``               ``bnl_fwd``                                      ``901a082b6145``  pass          49 s
``proxy_table_full``  ``bnl_hash_table__3031a82d``, 512 entries        ``78fd6d91f155``  pass          30 s
``node_table``        ``bnl_hash_table__9a0b3a11``, 256 entries        ``d4f66b827ec8``  pass          145 s
``decide``, earlier   ``bnl_decide``, tables as black boxes            ``1b45f22dfc5b``  no answer     485 s
``decide``, reset     the same, from two reset cycles                  ``676e6baff734``  pass          365 s
====================  ===============================================  ================  ============  =======

Proof from reset
~~~~~~~~~~~~~~~~

``make eq-reset`` proves each unit from two cycles of reset once every
register that the reset leaves unset is listed in
``syn/unreset_registers.txt``, comparing data outputs with their valid
(``syn/eq_reset_outputs.txt``). Only the ingress and editor units are listed,
and their proofs gave no answer after 2,243 s and 1,127 s, so ``make eq`` from
power-up is the equivalence sign-off.

Run time of CI
--------------

CI must finish ``.ci/run`` within 60 minutes on two cores and aims at half an
hour. We ran ``.ci/run`` on a clean clone of this tree with an empty ``HOME``
on two cores of an eight-core machine (``taskset -c 0,1``), while a netlist
simulation ran on two other cores for its first 11 minutes and an equivalence
proof on four others. The figures before the cuts were taken stage by stage on
the same machine under a load of 10 to 30.

=======================  ======================  ===============  ===============
Stage of ``make ci``     Two cores, wall         CPU s            CPU s before
=======================  ======================  ===============  ===============
``make lint``, ``elab``  49 s                    not taken apart  not taken apart
``make test``            2,264 s                 4,503            4,217
``make coverage``        1,380 s                 2,032            7,177
``make formal``          896 s, beside coverage  not taken apart  about 616
``make mutants-ci``      585 s                   993              1,402
Whole ``.ci/run``        4,277 s (71.3 min)      8,175            about 13,500
=======================  ======================  ===============  ===============

The CPU seconds of a stage are those its runner prints, and the whole run's
are the user and system time of ``.ci/run`` with its children. ``make
coverage`` now runs the picked list, the worst-rate runs are 7,500 frames with
LAN B 100 ppm fast, a planted fault's simulation ends at its first error and
the waived rows run outside CI. ``make test`` alone takes 2,264 s on two
cores, because the top-level tests take about 4,000 CPU seconds and most of
them measure a target or carry a length whose reason stands in ``tests.list``.

The table above is of the tree before the HSR modes. With them, an earlier
HSR tree took 4,908 s (81.8 min) in a run of ``.ci/run`` made the same way,
with ``make test`` at 2,736 s (5,455 CPU s).

Since then the test runner runs one test of each model alone before the
others start, so that the simulator builds each model and its linked form
with no run beside it, and then starts the rest longest first by the CPU
seconds of ``dv/test_seconds.json`` (written by ``make test-seconds``). We
ran ``.ci/run`` on a clean clone of this tree before the last fixes (the
reset gating of the supervision and management outputs, the min build in
``make coverage`` and the known misses) with an empty ``HOME`` on two cores
of an eight-core machine, while layouts, proofs and simulations ran on the
other six. It took 4,500 s and failed, because ``make coverage`` stopped at
once on an option that skipped the min-build tests of its list. Its stages:

=======================  ======================  ===============
Stage of ``make ci``     Two cores, wall         CPU s
=======================  ======================  ===============
``make lint``, ``elab``  41 s                    not taken apart
``make test``            3,146 s                 6,194
``make coverage``        failed at 0 s           none
``make formal``          479 s, alone            not taken apart
``make mutants-ci``      835 s                   1,618
=======================  ======================  ===============

``make test`` ran 290 tests (289 passed, ``top_seq_restart`` failed as
listed). Every model had its linked form after the first phase, but eight
of 28 lost it later, the default top-level model by the end of its first
long test, so most top-level tests ran in the slower form (tools/README.rst).
``make coverage`` with the fixed option ran alone on two other cores of the
same machine in 2,074 s. In ``make mutants-ci`` M53 took 257 s to its cycle
watchdog under ``top_host``, and on this tree ``mgmt_reset_host_offer``
kills it in 3 CPU s. With coverage in place of the formal stage beside it,
the stages add up to about 6,100 s (102 min), and to about 97 min with
M53's cheaper killer, against 60. The run time of CI is a missed target.
``make test`` of this tree, run on six cores of the same machine, passed 294
of 295 tests (``top_seq_restart`` as listed) in 925 s and 5,233 CPU s, with
three of its models in the slower form.

Known issues
------------

Each item is open on this tree, with its reason. A failing test stays in its
``tests.list`` and in ``dv/known_failures.list``, which ``make test`` reports
without failing. Items marked (release) block the release.

- ``top_seq_restart`` fails. It restarts a node while LAN B still carries
  earlier copies, outside the restart limit, and three late copies are
  delivered twice, uncounted, as the interface note states.
- Nodes learned in the tick of a node eviction, or relearned after an
  uncorrectable entry, deliver second copies (278 in ``top_tables_full``, 20
  in ``top_ecc_table``), because the box keeps no evicted address. Each is
  counted as a drop eviction, which the invariant allows.
- A late copy from before a relearn goes uncounted when an expired entry of
  its key awaits the scrubber, because it replaces that entry. No test drives
  this.
- ``top_drop_forget_limit`` ages entries by moving their stamps back through
  table writes, not by a second of simulated time, so the held learn time
  after 16,384 ticks is reached by no test and not modelled.
- A late copy lagging by 32,768 frames or more, or such a run lost on both
  LANs, can be delivered twice, outside the limits and untested. That the
  restart rule never fires without a restart rests on the same limit.
- The port FIFO bound under host load is checked to a depth of 40 cycles only,
  because its unbounded proof gave no answer in 30 minutes.
- The decision pipeline takes a record every 2.52 cycles with 64 nodes and
  8.08 with one, against two in the architecture, because the bypass serves
  only two slots of each window.
- Host supervision frames take the highest class, because the admission
  request cannot tell them from the box's own.
- The average gap of a busy port is not asserted at the top level, because no
  checker measures it there (``mac_tx_line_rate`` measures one MAC).
- ``tsu_time_reference`` allows one common offset, because the interface note
  does not say which edge the time reference refers to.
- ``RX_OVERFLOW`` is reached only with the core clock below its rate
  (``top_regs_rx_overflow``), because the core otherwise drains every ingress
  FIFO.
- ``top_random_start_*`` with seed 80 is open under Verilator, because that
  seed tripped a release-unit FIFO assertion and has not been run since the
  checker fix.
- A run stopped while the simulator builds a model can corrupt its cache
  (remove ``build/test/cache`` after such a stop).
- Table access while ``busy``, the latched high counter word, clamping below
  eight classes and offsets 0x08C and 0x09C are unchecked, because the
  register tests run on the default build only.
- ``top_regs_counters`` leaves ``NO_BUFFER``, ``FLUSHED``, the uncorrectable
  and audit counters and the eviction counters to the fault tests, whose
  checks of them have not been reviewed.
- Cell conservation is unbounded only on 4 cells (the 32-cell induction did
  not finish in 12 minutes), and the hashed-table proof leaves out ECC errors
  and indexed writes of a key held elsewhere (simulated only).
- No proof covers the release of a handle or loss in the crossing FIFOs,
  because no such job is written.
- ``make eq`` fails on the decision pipeline, because its proof from
  power-up finds no relation between the registers of netlist and RTL (no
  answer on the layout of this tree's RTL and on two earlier ones). Its
  proof from two reset cycles passes on this tree's layout, which covers
  every run that starts with a reset but not every power-up state.
- The decision pipeline's ports to its tables take the unit budget of
  ``syn/bnl_unit.sdc``, unchecked against the tables' real times, and ``make
  pnr`` lays out the 512-entry proxy table beside a pipeline built for 128.
- 112 cover points rest on one picked test each, so a change of such a
  test's stimulus can make ``make coverage`` fail until ``make
  coverage-full`` and ``make coverage-pick`` pick the list again.
- The simulator drops the linked form of a model after runs that waited for
  a core, and the later tests of that model then take two to three times
  the CPU time. Building each model alone first does not prevent it, and
  ``make test`` names such entries at its end.
- The forwarding unit is laid out at the reduced size, because its full-size
  run left thousands of M4 spacing violations.
- The whole block has not been laid out, because it is far above 40,000 cells,
  so paths between units, the tables' ports to the decision pipeline among
  them, are timed by synthesis alone.
- The ideal-clock count of ``make synth`` misses by 188 ps in port 1's
  editor, from the PTP stage's frame offset to its output word, and that of
  ``make synth-pnr`` (on an earlier HSR state) by 116 ps. The unit layouts are the timing sign-off, and a path
  that fails in a layout is pipelined in the RTL.
- ``make eq-reset`` gives no pass, because the proofs from reset ended with no
  answer or are untraced. ``make eq`` from power-up is the equivalence
  sign-off.
- No test times the cycle in which the audit takes up a committed interval.
- ``.ci/run`` takes about 97 minutes on two cores by its stages on this
  tree (81.8 measured whole on an earlier HSR tree, 71.3 before the HSR
  modes), against 60. Most of it is ``make test``, 3,146 s, in the
  simulator's slower form, and ``make coverage``, 2,074 s (Run time of CI).

The HSR modes add these items.

- Every top-level HSR and coupling test (16) also passed on seeds 9101 and
  9102 (``tools/run_tests.py --seed``), once each, on the tree before the
  held mode commit.
- ``top_min_hsr_ring`` failed once because tshark found all four of its pcaps
  damaged (runs of zero bytes inside records), and passed when run again
  alone. The cause, perhaps a second writer of the same file, was not found.
- An insert replaces the oldest of its 16 candidates, not of the table, so
  the mean entry life bounds the round trip only on average and single
  entries go earlier.
- At its reset value of 4 ticks, ``RING_HOLD`` counts evictions in a healthy
  ring at full load with 8,192 entries, because the mean entry life is close
  to it. ``top_hsr_circulation`` sets one tick.
- The port FIFO bound is not proved for the HSR modes, because ring records
  use the whole take rate that the bound assumes. ``top_hsr_port_load`` and
  ``top_coupling_port_load`` run all three receive ports back to back for
  1,500 frames with no overflow, and ``tables_decide_hsr_line_rate`` shows
  the rate at the unit.
- A port under continuous load never has the quiet time that restarts the
  admission matching after a mode change, a disable or a reset, so frames
  of such stretches are not timed (6 of 18 on ring port A in
  ``top_hsr_errors``).
- No top-level test runs ring pass-through at line rate beside port 2 at
  line rate, because that oversubscribes a ring port and the model has no
  account of refused ring copies.
- The worst PRP mix of ``tables_decide_host_burst`` has not been run with
  ring records beside it.
- For a supervision frame behind a tag the node key is the TLV1 MAC and the
  drop key the source. Where they differ and their numbers lie far apart,
  the two copies can take different wrap counts and both reach the host.
  No test drives this.
- An own frame found by the proxy probe still runs the node stage. On a node
  miss with a live victim it moves another node's learn time in that tick
  one tick later, which is harmless.
- The quiet time of the held mode commit (512 core cycles) rests on the
  stated latency of the enable crossing and the MAC receive path, not on a
  measured bound.
- The probe-slot run of the decision pipeline model leaves out coupling
  frames, table requests, proxy scrubs, the host and supervision frames, and
  has one SAN record of one node.
- The ring model settles the fate of a copy when it leaves the box or a
  node, so a break set while a copy is in flight does not affect that copy.
- ``make synth-pnr``, ``make gate`` and ``make gate-pnr`` have not been run
  on this tree's RTL, and ``make eq-reset`` not with the HSR modes (the
  decision pipeline's proof from reset above ran through ``make eq`` with
  its reset settings).
- Three cover points are missed (Coverage figures): a port 2 copy joining
  the drop entry of a ring copy, at the top level, in each coupling mode. No
  test of the coverage run sends that order, and the random orders that
  reached it on an earlier tree moved with a testbench change.
  ``tables_decide_hsr_directed`` checks the order at the unit. The tables'
  branch coverage stands at 90.8 %, close to the floor.
- 1,280 inserts of two sources with consecutive sequence numbers left 896
  valid entries of 1,024 in the min build and replaced 384, where an even
  spread over the banks would leave about 1,024, so such traffic uses about
  87.5 % of the drop table (``top_min_hsr_drop_full_san``). The default
  build was not measured.
- The shift stage of the editor is proved to 14 cycles only, for frames of
  33 to 200 bytes without error words, and the drop write-back proof covers
  the late stages of the decision pipeline, not its tables.
- The HSR rows of ``make mutants`` are caught by unit tests alone. Of the
  top-level HSR tests run against them, none catches M42, M49 or M50.

Release
-------

Release 1.0 is not tagged. Every feature of the requirements is present, and
every planted fault but the two waived rows runs in CI. These items block it:

- the run time of CI, about 97 minutes on two cores against 60
- ``make eq`` on the decision pipeline, whose proof from power-up gives no
  answer. Its proof from reset passes.

The other known issues do not block the release, each for the reason given
in its line.
