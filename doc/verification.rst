Verification plan
=================

We verify the block against the interface note by self-checking simulation,
at the top level and in testbenches of its hardest units, and back that with
formal proofs at small sizes, protocol models, line, branch and cover-point
coverage, and planted faults. Expected values come from one frame-level
reference model written from the interface note, or from an independent
implementation (zlib's CRC-32, tshark's PRP and HSR dissectors), never from
the RTL. Where the model and the RTL disagree, the interface note decides
which one is fixed.

Testbench and reference model
-----------------------------

The top-level testbench ``bnl_tb`` (``dv/tb``) is module based, with tasks and
bus-functional models. It builds in the simulator of ``make test`` and in
Verilator for ``make coverage``, and uses neither UVM nor constrained
``randomize()``. Random choices come from ``$urandom`` on the seed given in the
test's line of ``tests.list``.

================================  ==========================================================================================
Component                         Job
================================  ==========================================================================================
``bnl_xgmii_driver``              Frames on lane 0 or 4 with gaps down to the minimum, skew between the LANs, loss,
                                  corruption, link faults and drops in mid-frame. A lost frame keeps its time on the wire.
``bnl_xgmii_monitor``             Preamble, gap and FCS, a stomped FCS told from a corrupted one, PTP start edges.
``bnl_axil_master``               Read and write server processes, every response checked, background reads across resets.
``bnl_axis_source``               Host frames in with random ``tvalid`` gaps.
``bnl_axis_sink``                 Host frames out with random ``tready`` backpressure.
``bnl_ref_model``                 The frames at each egress port with trailers, tags and numbers, and the counters, in
                                  every box mode. Scoreboards check order per source and class, losses and duplicates.
``bnl_ring_model``                The HSR ring behind ring ports A and B. Its nodes tag, send both copies, remove their
                                  own frames and those of the SANs they bring in, and take their unicasts, over links
                                  with delay, loss and breaks. In the coupling modes one node is the partner RedBox with
                                  the other LAN's PRP copies.
``dv/scripts/gen_cases.py``       The stimulus pcaps of ``dv/tests/cases``, written with scapy, the FCS from zlib.
``dv/scripts/check_prp_pcap.py``  Egress pcaps decoded by tshark's PRP dissectors.
``dv/scripts/check_hsr_pcap.py``  Ring and port 2 pcaps decoded by tshark, tag, PathId, LSDUsize, one number for all copies
                                  of a frame, and the port 2 trailer in the coupling modes.
================================  ==========================================================================================

Where the interface note leaves an outcome free (a frame caught by a reset, a
copy refused by admission), the test marks the frame and the model accepts any
allowed outcome. A test passes only when it prints ``BNL_TEST_PASS`` after all
of its checks have held. A failed check stops it with ``$error`` or
``$fatal``, and a cycle watchdog ends a hung run with ``$fatal``. Every
top-level test runs with the bound checkers of ``rtl/bnl_checkers.f``, and
``make test`` collects the figures that a test prints on ``BNL_MEASURE``
lines.

In the HSR modes the model checks every ring frame byte for byte, with one
number per frame on both ring ports and port 2, running on per source, and
port 2 frames untagged in HSR-SAN or with this RedBox's trailer. At the end
the ring model fails the test when a copy reached a box ring port more often
than the rules allow, so a frame that circulates is caught, or when a node
missed a group frame. As the interface note does, the model leaves open the
evictions once more than half the drop table has been inserted, and which of
``MIB_DUP_DISCARD_A`` and ``MIB_DUP_DISCARD_B`` counts two copies within
200 ns (their sum is checked).

Test plan
---------

A test exists when its line is in a ``tests.list`` file. ``make test`` runs
the lines without the ``run=regress`` mark, 288 of the 329 on this tree, and
``make regress`` runs every line of every list, the three long runs included.
``doc/test_selection.rst`` gives the rule of the selection and, for each of
the 41 top-level tests left out, the selected test of the same feature. Each
test name is followed by what it covers.

===========  ====================================================================================================
Covers       Meaning
===========  ====================================================================================================
R1 to R6     The items of the requirements (units, LAN to interlink, interlink and host to the LANs, errors and
             recovery, supervision, PTP)
I1 to I3     The invariants (each LAN frame once or counted, one sequence number on both LANs, cell conservation)
T1 to T4     The targets (skew at line rate, LAN B dead and restored, latency, PTP correction)
C1 to C5     The corner cases (copies in consecutive cycles, wraparound, trailer-like payload, a double-bit error
             in a cell for both LANs, a LAN restored to a full table)
P            The parameter ranges
Reset        Each reset alone in mid-traffic with an access in the first cycle after it
Start        A run from a random initial state
DR-n, HR-n   A row of the design review or of its HSR section
H            A rule of the HSR modes in the interface note
===========  ====================================================================================================

Unit tests
~~~~~~~~~~

===========  ========================================================================================================================
Unit         Tests (covers) and checks
===========  ========================================================================================================================
ECC, tables  ``secded_flips`` (R4) every single and double-bit flip of the SECDED codec. ``tables_engine_random`` (R2, DR-30) the
             engine against a model of its banks. ``tables_engine_full_sets`` (R2, DR-13) full candidate sets, the oldest entry
             replaced. ``tables_engine_ecc`` (R4, DR-38) single and double-bit errors with scrubbing. ``tables_engine_same_key`` (C1)
             one key in consecutive slots. ``tables_engine_same_set`` (C1, DR-37, DR-38) flipped write-backs, 1,000 operations
             through the bypass. ``tables_engine_age_tick`` (DR-35) no entry stamped after the compare reading it.
             ``tables_engine_first_insert`` (DR-39) bypassed hits on a set's first write.
Decision     ``tables_decide_random`` (R2, DR-30) the pipeline and tables against a behavioural model. ``tables_decide_back_to_back``
             (C1) copies back to back, commit stalled. ``tables_decide_congestion`` (DR-3) 30% of copies refused by admission.
             ``tables_decide_one_node`` (R2) one node at high skew. ``tables_decide_out_of_window`` (R2) a window of 5 at a skew of
             30. ``tables_decide_wraparound`` (C2, DR-12) wraparound from 65,000. ``tables_decide_restart`` (DR-2) a restart from
             30,999 to 0. ``tables_decide_late_copy`` (DR-14) one late copy (``PlanResync``). ``tables_decide_stray_copy`` (DR-14) a
             stray late copy opening a run far behind. ``tables_decide_both_out`` (DR-14) both LANs out of window.
             ``tables_decide_both_lose`` (DR-41, DR-50) alternate losses at a window of 1 after a long jump.
             ``tables_decide_both_lose_random`` (DR-41, DR-50) 30% loss on each LAN, skew up to 300, a wrap.
             ``tables_decide_straddle`` (DR-2, DR-41) a restart half the space on, LAN A ahead and lossy (``NoStraddle``).
             ``tables_decide_quiet_restart`` (DR-47) a node quiet after 1,000 restarts at 33,763, window 65,535. A node removed with
             live drop entries (DR-49), with LAN B dead (``tables_decide_relearn_lan_b_dead``), LAN B 50 behind, late copies counted
             (``tables_decide_relearn_late_copy``), relearned in the tick of the removal (``tables_decide_relearn_same_tick``), with
             learn times crossing 2^15 (``tables_decide_relearn_fast_time``). ``tables_decide_learn_held`` (DR-49) a tick every
             cycle, learn times held back. ``tables_decide_table_access`` (R1) table operations among frame records.
             ``tables_decide_turns`` (R1) management and supervision reads, neither served twice in a row.
             ``tables_decide_write_after_search`` (R1) a supervision write right after a management search.
             ``tables_decide_supervision`` (HR-7) PRP supervision frames of a RedBox naming X and Z from its own counter while X's
             data crosses a wrap, and a DAN's own supervision frames on the numbers of its data, each pair in four orders at a
             window of 200. Every pair resolves as one, X keeps its numbers, Z is refreshed on both LANs, and frames without a
             trailer reach the host from both LANs. ``tables_decide_hsr_sup_other_source`` (H, HR-7) the same behind HSR tags in
             the three HSR modes, with port 2 supervision frames meeting their ring copies in the coupling modes.
             ``tables_decide_ecc_single``, ``tables_decide_ecc_double`` (R4) single and double-bit table errors.
             ``tables_decide_repair`` (R4) a flipped node entry beside a searched key, counted once and written back.
             ``tables_decide_wrong_lan`` (R4) 6% of copies with the other LanId, counted per node. ``tables_decide_rate_many_nodes``,
             ``tables_decide_rate_one_node`` (DR-21) at least 39 and 12 records per 100 cycles with 64 nodes and one.
             ``tables_decide_interlock_window`` (DR-20) pairs of one node, each record taken within 20 cycles,
             ``tables_decide_commit_stall_pairs`` (DR-34) with the commit ready one cycle in ten. ``tables_decide_host_burst``
             (DR-36) with one SAN, at least 14 per 100 cycles. ``tables_decide_reset_lan`` (Reset) a core reset among LAN records,
             ``tables_decide_reset_proxy`` (Reset, DR-18) among interlink and host records, ``tables_decide_reset_queued`` (Reset) of
             one cycle right after a commit is queued, which must be withdrawn with the reset. ``tables_decide_smallest``,
             ``tables_decide_largest`` (P) the smallest and largest table sizes. ``tables_decide_hsr_directed`` (H, HR-1, HR-4) each
             ring rule in HSR-SAN, then the coupling cases (own PathId and net identifier, the third arrival bit, a port 2 repeat, a
             host refusal). ``tables_decide_hsr_random`` (H) ring copies with skew, loss, repeats, own, PTP, supervision, untagged
             and mismatched frames, port 2 and host records and refusals against a sequential model, the tables read back, in
             HSR-PRP-A in ``tables_decide_hsr_random_prp_a`` and in HSR-PRP-B, no gaps or stalls, in
             ``tables_decide_hsr_random_prp_b``. ``tables_decide_hsr_full_set`` (HR-2) the oldest way replaced whatever its mask,
             counted below ``RING_HOLD``, a join keeping the first time. ``tables_decide_hsr_mode_change`` (H) node and drop tables
             emptied by a ``BOX_MODE`` change, the proxy table kept. ``tables_decide_hsr_ecc`` (H, R4) a double-bit error in copy A's
             entry, copy B a miss. ``tables_decide_hsr_rate`` (H) at least 6 ring records per 100 cycles.
             ``tables_decide_hsr_line_rate`` (H) three ports at line rate and the host, each record within 100 cycles.
Buffer       ``bufmgr_random`` (R1, I3) random traffic against models of the neighbours. ``bufmgr_backpressure`` (R1) backpressure on
             every handshake. ``bufmgr_exhaustion`` (R1) the egress stopped for 40,000 cycles. ``bufmgr_min_frame_rate`` (R1) 60-byte
             frames through one reader at line rate. ``bufmgr_dual_lan_release`` (DR-5) frames owed to both LANs.
             ``bufmgr_link_drops`` (R4) twenty link drops. ``bufmgr_recovery`` (DR-6, DR-16) twelve next-pointer recoveries.
             ``bufmgr_buffer_ecc`` (R4) single and double-bit buffer errors. ``bufmgr_buffer_flips`` (R4) twenty random flips.
             ``bufmgr_descriptor_ecc`` (DR-6, DR-26) descriptor errors. ``bufmgr_live_descriptor_flip`` (DR-15) a flip while the
             frame is read. ``bufmgr_descriptor_single`` (DR-26, DR-42) twelve single-bit errors under constant audit.
             ``bufmgr_descriptor_writeback`` (DR-26, DR-42) write-backs against commit writes. ``bufmgr_mixed_faults`` (R4) every
             fault kind. ``bufmgr_audit_light``, ``bufmgr_audit_heavy`` (DR-1) the audit under light and heavy load.
             ``bufmgr_core_reset`` (Reset, DR-44) core resets. ``bufmgr_random_start`` (Start) a random initial state.
             ``bufmgr_size_64k``, ``bufmgr_size_512k`` (P) the smallest and largest buffers.
MAC          ``mac_rx_align`` (R1) every start and terminate lane, length limits. ``mac_rx_errors`` (R1) every receive error class.
             ``mac_interlink_rx_align``, ``mac_interlink_rx_errors`` (R1) both with the interlink's limit. ``mac_rx_line_rate`` (R1)
             smallest gaps. ``mac_rx_overflow`` (R1) a full FIFO. ``mac_rx_congested`` (R1) a slow core. ``mac_tx_basic`` (R1, R3)
             padding and casts. ``mac_tx_line_rate`` (R1) the gap measured. ``mac_tx_errors`` (R4) stomps, underruns, a disabled
             port. ``mac_tx_pad_fault`` (R4) short frames as the link fails. ``mac_faults`` (R4) local and remote faults, a link lost
             in mid-frame. ``mac_ptp`` (R6, DR-10) the one-step correction on both lanes. ``mac_latency`` (T3) unloaded latency each
             way. ``mac_random`` (R1) random lengths, gaps, errors and backpressure. ``mac_resets`` (Reset, DR-7) resets of each
             side, a transfer in the first cycle after. ``mac_reset_burst`` (Reset, DR-7) bursts of resets. ``mac_reset_uncounted``
             (Reset) no statistics record for a cut frame. ``mac_random_b``, ``mac_resets_b``, ``mac_reset_burst_b`` (R1, Reset,
             DR-7) a second seed. ``mac_jitter_random``, ``mac_jitter_resets``, ``mac_jitter_reset_burst`` (DR-7) late-resolving
             synchronizers. ``mac_random_start_random``, ``mac_random_start_resets`` (Start) a random initial state.
CDC, TSU     The crossing FIFO under random resets (DR-19) with a fast writer (``cdc_fifo_fast_write``), a fast reader
             (``cdc_fifo_fast_read``), clocks 3% apart (``cdc_fifo_near_equal``), two near the core's (``cdc_fifo_core_pair``), and
             the same with late synchronizers (``cdc_fifo_jitter_fast_write``, ``cdc_fifo_jitter_fast_read``,
             ``cdc_fifo_jitter_near_equal``, ``cdc_fifo_jitter_core_pair``). ``tsu_time_reference``, ``tsu_time_reference_b`` (R6)
             time stamps of three ports a few ppm apart.
Ingress      ``ingress_bound_random`` (DR-45) the bound harness, 200,000 cycles of host frames, ``ingress_bound_late_takes`` (DR-45)
             each record taken as late as allowed. ``ingress_parse_modes`` (H, HR-3) the parser in four modes against the frame
             formats (tags behind VLAN tags, size mismatches, PTP and supervision behind a tag, trailer ports and lengths),
             ``ingress_parse_back_to_back`` (H) a word per cycle, ``ingress_parse_interleaved`` (H) sources interleaved,
             ``ingress_parse_short_limit`` (H, HR-3) ``MAX_LEN[2]`` at 1,000 bytes.
Forwarding   ``fwd_admit_modes`` (H, HR-1, HR-4) 4,000 destination masks per mode. ``fwd_admit_rules`` (H) with the proof's checker.
             ``decide_drop_rules``, ``decide_drop_rules_prp_a`` (H) ``tables_decide_hsr_random`` with the drop proof's checker.
             ``fwd_first_round`` (DR-57) one port's queues, the first weighted round after a core reset. ``fwd_reset_sweep`` and
             ``fwd_reset_sweep_classes2`` to ``_classes7`` (DR-57, P) class order against the scheduling rule for every strict
             boundary and class count, random weights, resets before and inside batches, boundary changes and idle gaps.
Editor       Each runs per box mode, ``MODE`` being ``prp``, ``hsr_san``, ``hsr_prp_a`` or ``hsr_prp_b`` (H). ``editor_MODE_sweep``
             every stored length from 60 bytes with 0 to 2 VLAN tags, byte for byte. ``editor_MODE_random`` idle cycles, 70% ready,
             5% errors, 20% PTP. ``editor_MODE_ptp`` (R6) the correctionField moved with the tag, residence added.
             ``editor_MODE_errors`` (R4) the error flag on a tag, trailer or word. ``editor_MODE_link`` (R4) a link drop under a long
             frame. ``editor_MODE_rate`` one word per port cycle for 64-byte frames. ``editor_MODE_port_rate`` a word in every ready
             cycle at the port rate. They are ``editor_prp_sweep``, ``editor_hsr_san_sweep``, ``editor_hsr_prp_a_sweep``,
             ``editor_hsr_prp_b_sweep``, ``editor_prp_random``, ``editor_hsr_san_random``, ``editor_hsr_prp_a_random``,
             ``editor_hsr_prp_b_random``, ``editor_prp_ptp``, ``editor_hsr_san_ptp``, ``editor_hsr_prp_a_ptp``,
             ``editor_hsr_prp_b_ptp``, ``editor_prp_errors``, ``editor_hsr_san_errors``, ``editor_hsr_prp_a_errors``,
             ``editor_hsr_prp_b_errors``, ``editor_prp_link``, ``editor_hsr_san_link``, ``editor_hsr_prp_a_link``,
             ``editor_hsr_prp_b_link``, ``editor_prp_rate``, ``editor_hsr_san_rate``, ``editor_hsr_prp_a_rate``,
             ``editor_hsr_prp_b_rate``, ``editor_prp_port_rate``, ``editor_hsr_san_port_rate``, ``editor_hsr_prp_a_port_rate`` and
             ``editor_hsr_prp_b_port_rate``. ``editor_shift_san_random``, ``editor_shift_prp_a_random``,
             ``editor_shift_prp_b_errors``, ``editor_shift_san_link`` and ``editor_shift_prp_a_ptp`` (H) check every byte of the
             shift stage against its input frame.
Supervision  ``sup_modes`` (R5, H) frames of every mode against the mode and proxy table, mode switches in mid-round, ring links and
             port 2 down in turn. ``sup_port2_ring_down`` (R5, H) the ring-down steps, output ready in 50% of cycles.
             ``sup_modes_stalls`` (R5, H) ready in 25% and 20% of cycles, 12 proxy entries. ``sup_modes_full_speed`` (R5, H) ready
             every cycle. ``sup_reset_offers``, ``sup_reset_offers_long`` (Reset) one and three-cycle core resets while a table read
             or frame word waits, no valid during the reset.
Management   ``mgmt_reset_host_offer`` (Reset) a one-cycle core reset while a host word waits, the cut frame kept from the core.
             ``mgmt_reset_table_offer`` (Reset) the same with a table read waiting (``table_req_held``). ``mgmt_reset_offers_long``
             (Reset) both with a three-cycle reset. ``mgmt_commit_rule`` (H, HR-5) commits refused with ports enabled or net
             identifier 0, the mode across resets. ``mgmt_bus_reset_stale``, ``mgmt_bus_reset_stale_long`` (Reset, DR-56) one
             and three-cycle bus resets with a host beat and two register responses waiting: every valid low in the reset, the
             next packet the next frame alone, no response to a request made before it. ``mgmt_core_reset_waiting`` (Reset) the
             same waiting state across a one-cycle core reset, each response and beat taken once, the open packet closed.
===========  ========================================================================================================================

Top-level tests
~~~~~~~~~~~~~~~

The folder of a top-level test picks its build (``dv/top``, ``dv/top_min``,
``dv/top_max``), and the testbench and model take every size from the build's
package. The long lists, ``dv/top/tests_long.list`` and
``dv/top_max/tests_long.list``, run in ``make regress`` and ``make test-long``,
outside CI.

===========  ========================================================================================================================
Group        Tests (covers) and checks
===========  ========================================================================================================================
Main path    ``top_lan_to_interlink`` (R2, I1) LAN traffic through MACs, buffer, discard and editor. ``top_interlink_to_lans`` (R3,
             I2) one sequence number per frame on both LANs. ``top_host`` (R1) host frames both ways. ``top_line_rate`` (R1) minimum
             frames back to back on three ports. ``top_latency`` (T3) unloaded latency of a 64-byte frame. ``top_pcap_cases`` (R2,
             R3) the pcaps of ``dv/tests/cases``. ``top_ptp_residence`` (T4, DR-9) Sync both ways and a time step, within 6.4 ns.
Skew         ``top_skew`` (C1) 40 pairs ending within a core period. ``top_skew_line_rate`` (T1, DR-13) 64-byte frames at line rate,
             4,000 frames of skew. ``top_skew_random`` (T1, DR-13) 64 to 1,522 bytes, skew of 300. ``top_skew_full`` (T1, DR-13)
             5,000 frames of 64 to 1,522 bytes, 1,000 at 4,000 frames of skew. ``top_lan_b_dead`` (T2, DR-48) LAN B failing and
             returning. ``top_lan_b_fail_live``, ``top_lan_a_fail_live`` (T2, DR-22) one LAN down in mid-frame for 1,000 of 1,800
             frames, each frame once. ``top_lan_b_fail_live_audit`` (DR-51) with the audit every 1,000 cycles.
             ``top_restore_table_full`` (C5) LAN B returning to a drop table filled by LAN A.
Trailers     ``top_no_trailer`` (R2, C3) no trailer, size mismatches, wrong LAN. ``top_trailer_tags`` (R4, C3) one and two VLAN tags.
             ``top_node_counts`` (R4) node counts saturating. ``top_max_vlan`` (R3, DR-4) maximum frames. ``top_small_trailered``
             (DR-4) 64 to 71 bytes. ``top_lan_length`` (DR-4) 1,520 to 1,529 bytes.
Sequence     ``top_seq_wrap`` (C2, DR-12) a wrap with loss on LAN B. ``top_fast_wrap`` (C2, DR-12) 20 wraps in the forget time.
             ``top_seq_restart`` (DR-2) restarts with earlier copies on LAN B (fails). ``top_late_copy`` (DR-14) a late copy with LAN
             A 4,000 frames ahead. ``top_both_out_of_window`` (DR-14) seven restarts outside a window of 512, the frame ends of the two LANs at least 20 ns apart, because the interface note leaves the order of closer copies free. ``top_both_lose``,
             ``top_both_lose_window_1`` (I1, DR-41) 1% loss on each LAN, a wrap and a restart, at ``SEQ_WINDOW`` 1 in the second.
Tables       ``top_relearn`` (DR-49) a node removed with live entries. ``top_tables_full`` (I1) an eighth more nodes than entries,
             second copies counted. ``top_node_forget`` (R2) ``NODE_FORGET`` at 1. ``top_drop_forget_limit`` (R2, DR-49)
             ``DROP_FORGET`` held at 15,872 ticks. ``top_drop_forget`` (R2) 2 ticks. ``top_proxy_forget`` (R5) ``PROXY_FORGET`` at 1.
Load         ``top_worst_rate`` (DR-21, DR-53) a DAN, a SAN and the host at line rate, no overflow or loss. ``top_worst_rate_shared``
             (DR-21) the host as the interlink's SAN. ``top_worst_rate_short_host`` (DR-36, DR-45) 20-byte host frames.
             ``top_host_phase`` (DR-45) one-line host frames at 16 phases. ``top_admission_first_copy`` (DR-3) copy A refused, copy B
             delivered once. ``top_oversubscribed`` (R3, DR-54) counted losses from the lowest class. ``top_round_robin`` (R1)
             weights 1 and 3. ``top_commit_threshold`` (R3) a threshold far below its backlog.
Ports        ``top_egress_link_drop``, ``top_egress_remote_fault`` (R4, DR-23) a local or remote fault in mid-frame, stomped FCS
             within 16 port cycles. ``top_egress_drop_past_queues`` (R4) a local fault, a port reset, a remote fault and a disable
             on LAN A in a long frame with short frames behind it that have left the queues, each frame sent or counted, and
             counted once after a port reset or a disable. A port disabled in mid-frame, that frame whole, the rest flushed
             (DR-40): LAN A
             (``top_port_disable_lan``), LAN B (``top_port_disable_lan_b``), the interlink (``top_port_disable_interlink``), frames
             for both LANs (``top_port_disable_lan_shared``), two commits back to back (``top_port_disable_brief``).
             ``top_port_disable_receive`` (DR-32) on receive. ``top_port_disable_host`` (DR-33) the host port in mid-packet.
Ingress      ``top_ingress_all_sources`` (R1, I1, I2) LAN A, LAN B and the interlink back to back at line rate with 64 to
             1,528-byte frames, the host stream without pause and supervision rounds at every tick of a time base 16 times the
             default: every frame at each egress port in the order of its source port or counted as refused, each source's
             numbers stepping by its frames and supervision frames, every supervision frame on both LANs.
             ``top_ingress_link_drops`` (R4, T2) the same load while the link of LAN A and then of LAN B drops in mid-frame and
             returns: the cut frame counted as truncated and delivered from the other LAN, frames started in the fault window
             counted as disabled, 20 frames after each return carried by the restored LAN alone.
             ``top_ingress_host_stream`` (R1, Reset) 64-byte frames on three ports against host frames of 14 to 120 bytes with
             tvalid gaps and m_axis backpressure, host frame ends in the cycle of a frame start on each port, the offsets met
             within 32 core cycles either way reported. Then a 20-cycle core reset with a host frame offered in it:
             ``s_axis_tready`` low in every cycle in reset, the frame taken after it and delivered, and a write in the first
             cycle after. ``top_ingress_egress_stall`` (R3, DR-36) the worst mix for the decision pipeline with the host holding
             ``m_axis_tready`` low, LAN frames strict on the interlink in class 4 and host frames refused in its class 0, every
             refusal counted by port and class, no overflow.
Resets       A reset alone in mid-traffic, a write in the first cycle after (Reset): core (``top_reset_core``,
             ``top_reset_core_short``, DR-44), bus (``top_reset_bus``, DR-17), ports (``top_reset_lan_a``, ``top_reset_lan_b_short``,
             ``top_reset_interlink``, ``top_reset_interlink_short``, DR-7), a host frame open across a core or bus reset
             (``top_reset_core_host``, DR-8, ``top_reset_bus_host``, DR-17). ``top_bus_reset_counter_read`` (Reset) a counter read
             cut by a bus reset. ``top_bus_reset_idle_host`` (Reset) a bus reset before any host frame. ``top_seq_core_reset`` (I2,
             DR-44) six core resets, no number repeated. ``top_seq_refused_gap`` (I2) refused frames take a number.
             ``top_reset_bus_one_cycle`` (Reset, DR-56) bus resets of 1, 2 and 4 cycles with the host output held on a frame's
             third beat and a read and a write waiting, three cases also with a host frame open on ``s_axis``: the next two host
             packets are the next two frames whole, no earlier response arrives, ``HOST_OUT_ABORTED`` and ``HOST_IN_DROPPED``
             count each cut.
             ``top_random_start_lan_to_interlink``, ``top_random_start_interlink_to_lans`` (Start) from a random state.
Errors       ``top_ecc_buffer_single`` (R4) a corrected word and ``BUF_ERROR_ADDR``. ``top_ecc_buffer_double`` (R4, C4) a double-bit
             error in a frame for both LANs. ``top_ecc_descriptor`` (DR-6, DR-15) an uncorrectable descriptor, cells reclaimed.
             ``top_ecc_descriptor_single`` (DR-1, DR-26) a corrected one under constant audit. ``top_ecc_next_pointer`` (DR-6, DR-16)
             an uncorrectable next pointer under a backlog. ``top_ecc_next_pointer_single`` (R4) a corrected one. ``top_ecc_table``
             (R4, I1) an uncorrectable entry in each table. ``top_audit_traffic`` (I3, DR-1) the audit every 2,000 cycles.
             ``top_lan_silent`` (R4) LAN B silent for a life-check interval.
Supervision  ``top_supervision`` (R5) an interval of one tick. ``top_supervision_tshark`` (R5) decoded by tshark.
             ``top_supervision_learning`` (R5) a DAN learned. ``top_sup_lans_down`` (R5) none while both LANs are disabled.
             ``top_sup_remote_redbox_prp`` (R5, HR-7) a RedBox of another make sends its SAN's supervision frames from its own
             address and counter under line-rate traffic, in nine cases of counter offset, window edge, wrap and LAN B lag. Every
             data and supervision frame is delivered once, none is counted out of window, and a supervision frame alone on LAN B
             refreshes its SAN. ``top_sup_remote_redbox_hsr`` (R5, HR-7, H) the same nine cases from ring nodes in HSR-SAN, and a
             SAN named by supervision frames alone reads h = 0 and w = 0.
Registers    ``top_commit_pending`` (R1) ``STATUS.commit_pending``. ``top_commit_traffic`` (R1) ``HOST_FILTER`` under broadcast.
             ``top_commit_max_len`` (R1) ``MAX_LEN`` in mid-frame. ``top_table_done_irq`` (R1) ``TABLE_ACCESS_DONE``.
             ``top_table_ops`` (R1) each table operation. ``top_regs_access`` (R1, DR-27) reset values, fields, strobes, W1C, W1S,
             reserved addresses. ``top_regs_unaligned`` (DR-27) SLVERR. ``top_regs_shadow`` (DR-27) shadowed registers.
             ``top_regs_same_cycle`` (DR-27) a read and a write on one edge. ``top_regs_counters`` (DR-27) each counter alone.
             ``top_regs_flush_held_host`` (DR-40) the host disabled with its output held. ``top_regs_rx_overflow`` (DR-27) a 3.0 ns
             core clock, so ``RX_OVERFLOW`` is reached. ``top_regs_table_busy`` (R1) writes to ``TABLE_INDEX``, each
             ``TABLE_DATA`` word and a second start, 0 to 46 core cycles after a start, a refused write leaving the access whole.
             ``top_regs_counter_words`` (R1) low and high words read in pairs under traffic. ``top_regs_counter_latch`` (R1)
             counters preloaded below 2^32 and 2^64 through the counter RAM, the high word latched by the last low read of the
             same or another counter, the wrap to 0. ``top_regs_host_latency`` (R1) 0x08C and 0x09C answer SLVERR.
             ``top_regs_no_buffer`` (R4) a full buffer, one ``NO_BUFFER`` count per refused frame on each port.
             ``top_regs_classes`` (R1) class fields at 7 and each interlink threshold at 0 alone, every refusal in the mapped class.
             ``top_wrr_first_round`` (R3, DR-57) weights 2 and 1 for classes 0 and 1 below ``STRICT_BOUNDARY`` 2 on LAN A, six
             short frames behind a class 7 backlog leave as classes 0 0 1 0 1 1 after a core reset and after a one-cycle core reset.
HSR          ``top_hsr_san`` (H) ``dv/tests/cases/hsr_ring_a.pcap`` and HSR-SAN traffic, checked by ``check_hsr_pcap.py``.
             ``top_hsr_mode_change`` (H) refused commits, PRP to HSR-SAN to HSR-PRP-A to PRP. ``top_hsr_mode_in_flight`` (H) a commit
             held while a stalled host keeps PRP frames (``STATUS.commit_waiting``). ``top_hsr_port_load``,
             ``top_coupling_port_load`` (R1, H) 1,500 frames back to back on three ports in HSR-SAN and HSR-PRP-A, no overflow.
             ``top_coupling_host_refusal`` (H, HR-4) the host refusing port 2 copies, then taking each partner ring copy once.
             ``top_hsr_through_unicast`` (HR-1) 2,000 through unicasts at 6 Gb/s each way. ``top_hsr_circulation`` (HR-2) 9,090
             inserts with ``RING_HOLD`` at one tick, then a node that stops removing and port 2 refusing 200, none circulating.
             ``top_coupling_lengths`` (HR-3) 1,517 to 1,522-byte frames each way. ``top_coupling_partner_down`` (HR-4) PRP broadcasts
             with LAN B or the partner down. ``top_hsr_reset_core``, ``top_coupling_reset_core`` (HR-5) a core reset alone under ring
             traffic in HSR-SAN and HSR-PRP-A. ``top_hsr_ring_break`` (H) three links broken and repaired in turn. ``top_coupling``
             (H) both coupling modes with the partner, PRP and ring nodes and the host. ``top_coupling_through_unicast`` (HR-1, HR-6)
             1,000 through unicasts each way at 6 Gb/s beside PRP traffic, none to port 2, PRP nodes learned from port 2, the ring or
             both, and at line rate in ``top_coupling_through_unicast_line_rate``. ``top_coupling_sup_ring_down`` (H, R5) PRP
             supervision on port 2 alone with both ring links down. ``top_hsr_latency`` (H, T3) 16 frames from ring port A to B.
             ``top_hsr_ptp`` (H, T4) 24 Sync frames, each correction within 6.4 ns. ``top_hsr_errors`` (H, R4) untagged frames, tag
             size mismatches, an uncorrectable entry, cut frames, a link drop. ``top_hsr_ring_faults_prp_a``,
             ``top_hsr_ring_faults_prp_b`` (H, R4) those faults and a node that stops removing, in the coupling modes.
             ``top_hsr_supervision`` (R5, H) HSR supervision frames, a node learned, each port silent in turn. ``top_ring_san``,
             ``top_ring_prp_a``, ``top_ring_prp_b`` (H) frames among SANs, PRP nodes, ring nodes and the box in each mode.
             ``top_ring_faults`` (H) lossy links, breaks, a node that stops removing. ``top_hsr_oversubscribed`` (R3, H) ring
             pass-through of 70-byte frames back to back into both ring ports beside line-rate SAN frames on port 2, about twice
             each ring port's line rate, refusals in class 0 alone, counted per port and class and within the range of the
             admission bounds, nothing else lost, none circulating. ``top_coupling_oversubscribed`` (R3, H) the same in HSR-PRP-A.
             ``top_coupling_port2_join_prp_a``, ``top_coupling_port2_join_prp_b`` (H) the partner's ring copies of 16 PRP frames,
             then their port 2 copies, then 16 more with each port 2 copy 3 µs behind, the arrival masks read back as 011 and 111.
Min, max     The main path (``top_min_lan_to_interlink``, ``top_min_interlink_to_lans``, ``top_max_lan_to_interlink``,
             ``top_max_interlink_to_lans``, P), ``top_ecc_buffer_double`` (``top_min_ecc_buffer_double``,
             ``top_max_ecc_buffer_double``, P, C4), ``top_oversubscribed`` (``top_min_oversubscribed``, P, DR-25,
             ``top_max_oversubscribed``, P) and ``top_hsr_san`` with 40 frames per step (``top_min_hsr_ring``, ``top_max_hsr_ring``,
             P, H). ``top_min_skew_evict`` (P, DR-25) 2,048 frames of skew on 1,024 entries. ``top_min_hsr_drop_full_san``,
             ``top_min_hsr_drop_full_prp_a``, ``top_min_hsr_drop_full_prp_b`` (P, HR-2) 1,280 inserts into 1,024 drop entries, the
             counted replacements checked. ``top_min_regs_access`` (P, R1) ``top_regs_access`` with two classes.
             ``top_min_regs_classes`` (P, R1) ``top_regs_classes`` with two classes, where 7 is stored as 1.
Long         ``top_max_skew_line_rate`` (P, T1) 4,000 frames of skew on the max build, no eviction. ``top_seq_wrap_twice`` (C2,
             DR-28) 140,000 frames, extra deliveries counted. ``top_skew_full_long`` (T1) 12,000 frames, 8,000 at full skew.
===========  ========================================================================================================================

No top-level test ages node and proxy entries by the tick counter itself,
which takes at least 16.777 ms of simulated time (``top_node_forget`` and
``top_proxy_forget`` write old last-seen times).

The fault tests check the counters that they drive, exactly where the model
knows the count and within a range where the interface note leaves it free.
``NO_BUFFER`` counts one per refused frame (``top_regs_no_buffer``), and
``FLUSHED`` exactly the frames queued behind the one on the wire
(``top_port_disable_lan``, ``_lan_b``, ``_interlink``), one per LAN for a
poisoned frame and none for a stomped one (``top_ecc_descriptor``,
``top_ecc_buffer_double``). ``BUF_UNCORRECTABLE`` and each table's
uncorrectable counter count exactly one per error (``top_ecc_buffer_double``,
``top_ecc_table``), as does ``DESC_UNCORRECTABLE`` for its one poisoned
handle (``top_ecc_descriptor``). ``NEXT_UNCORRECTABLE`` counts at least one,
since the note counts each read. ``AUDIT_RECLAIMED`` lies between 1 and the
victim's cells in ``top_ecc_descriptor`` and stays 0 in
``top_ecc_descriptor_single`` and ``top_audit_traffic``. ``DROP_EVICTIONS``
equals the second copies delivered wherever the second-copy check runs, and
``top_tables_full`` bounds the node and proxy evictions by the surplus and
the inserts.

Admission bounds
~~~~~~~~~~~~~~~~

The model takes the refusal range of ``top_oversubscribed`` from the offered
load and three admission bounds of the interface note. A LAN with frames
queued sends at line rate within 100 ppm, an admission comes within 96 port
cycles of the frame's last word, and the frames past a port's queues are
bounded by the depths of its egress path, 8 on a LAN and 9 on the interlink
while every stored frame has 49 bytes or more. ``bnl_top_checker`` asserts
the last two in every top-level test (``a_admission_latency``,
``a_frames_past_queues``) until an uncorrectable error ends the check. The
matching stops after a core reset or while a port is unusable, until the port
has been quiet for 192 port cycles. Each column gives LAN A (ring A), LAN B
(ring B) and the interlink (port 2), from a run on this tree.

===============================  ==========================  ===================================  ===============
Test (``make test``)             Frames past queues (bound)  Admissions timed of frames received  Latest (cycles)
===============================  ==========================  ===================================  ===============
``top_lan_to_interlink``         0 (8), 0 (8), 7 (9)         220/220, 220/220, 0/0                17, 17, 0
``top_line_rate``                7 (8), 7 (8), 3 (9)         1,000/1,000 each                     17, 19, 19
``top_oversubscribed``           7 (8), 7 (8), 0 (9)         0/0, 0/0, 3,000/3,000                0, 0, 15
``top_host_phase``               10 (11), 10 (11), 3 (12)    2,090/2,090 each                     18, 18, 19
``top_hsr_san``                  6 (8), 6 (8), 4 (9)         202/202, 200/200, 129/129            20, 21, 19
``top_hsr_port_load``            7 (8), 7 (8), 4 (9)         1,503/1,503 each                     20, 23, 20
``top_coupling_port_load``       3 (8), 3 (8), 7 (9)         1,503/1,503 each                     21, 24, 17
``top_coupling``                 6 (8), 6 (8), 5 (9)         394/394, 314/314, 174/174            19, 21, 20
``top_hsr_ring_break``           6 (8), 6 (8), 6 (9)         1,226/1,226, 1,183/1,183, 309/309    21, 23, 18
``top_hsr_errors``               3 (8), 3 (8), 1 (9)         12/18, 15/15, 2/2                    17, 21, 12
``top_hsr_oversubscribed``       7 (8), 7 (8), 3 (9)         1,506/1,506 (ring), 1,503/1,503      25, 26, 24
``top_coupling_oversubscribed``  7 (8), 7 (8), 3 (9)         1,503/1,503 (ring), 1,500/1,500      24, 25, 26
===============================  ==========================  ===================================  ===============

The ring tests take their range from the same bounds. A ring port is offered
the frames that the other ring port passes on and every port 2 frame, all 70
bytes (72 ns) on the ring, over the window from its first offered frame out
to the last frame in. Each higher class is fed one frame in six by each of
two sources, so in the wait of nine frame times (648 ns) it holds at most 2
ring and 2 port 2 frames. With the lowest threshold of 64 one-cell frames and
8 frames past the queues, 80 frames can still be held at the last admission.
Over the 107,875 ns window of ring A, with 3,000 frames offered, the range is
3,000 - 1,508 - 80 = 1,412 to 3,000 - 1,496 = 1,504.

Cover points
------------

The cover points are cover properties and covergroups. Those of the top level
are in ``dv/tb/bnl_tb_cover.sv``, bound into ``bnl_top``, and the others are
in the bound checkers, so they count in the unit testbenches as well. Every
point, and every bin of a covergroup, must be hit in the regression.

===========  ========================================================================================================================
Group        Cover points
===========  ========================================================================================================================
Copies       ``c_copy_a_first``, ``c_copy_b_first``, ``c_same_lan_repeat``, ``c_copies_consecutive`` (the two copies taken one after
             the other by the decision pipeline), ``c_seq_wrap``, ``c_out_of_window``, ``c_resync_done``
Tables       ``cg_insert_free_ways`` (a missing lookup by the free ways of the emptiest bank of its set, and by table),
             ``c_drop_eviction``, ``cg_table_op``
Frames       ``cg_trailer_tags`` (valid, size mismatch and wrong LAN with zero to two tags), ``cg_rx_outcome`` (three ports by seven
             outcomes, a bad preamble among the code errors), ``c_overflow_marker``, ``c_rx_start_lane0``, ``c_rx_start_lane4``,
             ``c_tx_start_lane0``, ``c_tx_start_lane4``
Queues       ``cg_admit_refusal`` (every class of every port), ``c_strict_service``, ``c_weighted_service``
Memory       ``cg_memory_error``, ``c_poisoned_handle_dropped``, ``c_recovery_keeps_handles``, ``c_orphans_reclaimed``,
             ``c_audit_reclaim``
Resets       ``c_reset_lan_a_rx``, ``c_reset_lan_a_tx``, ``c_reset_lan_b_rx``, ``c_reset_lan_b_tx``, ``c_reset_interlink_rx``,
             ``c_reset_interlink_tx``, ``c_reset_core_rx``, ``c_reset_core_tx``, ``c_reset_bus_host_in``, ``c_reset_bus_host_out``
             (each reset in mid-frame each way)
After reset  ``c_tx_taken_first_cycle``, ``c_access_after_core_reset``, ``c_access_after_bus_reset`` (an access within two cycles,
             because the master drives from the edge after the bus reset)
Management   ``cg_irq_cause``, ``c_commit_in_traffic``, ``cg_mode_change``, ``c_commit_refused_ports_enabled``,
             ``c_commit_refused_no_net_id``
HSR          ``cg_hsr_ring`` (miss, join, repeat, own frame by ``BOX_MAC`` and by the proxy table, untagged, size mismatch, counted
             eviction, a live entry replaced past ``RING_HOLD``, per HSR mode), ``cg_tag_edit`` (a tag inserted on each ring port and
             removed for port 2 and the host, per mode), ``c_through_unicast_hsr_san``, ``c_through_unicast_hsr_prp_a``,
             ``c_through_unicast_hsr_prp_b``
Coupling     ``cg_coupling`` (an own frame by PathId, a port 2 miss, a port 2 copy joining an entry, a ring copy joining an entry
             that holds bit 2, an entry with all three bits, in both coupling modes)
Checkers     ``c_two_ports_clear_one_handle``, ``c_several_masks_empty``, ``c_frame_without_cell``, ``c_wr_full``, ``c_rd_stall``
===========  ========================================================================================================================

The receive FIFO overflow is counted in the MAC testbench only, because at
the top level the core drains a port's FIFO faster than the MAC fills it. A
point that no test reaches yet stands in ``dv/coverage_known_misses.txt``
with the test it lacks, and ``make coverage`` reports it without failing.

Coverage
--------

``make coverage`` runs the tests again in Verilator, because the simulator of
``make test`` counts neither lines nor branches, and gives lines and branches
of the design per unit (``rtl/<unit>/``) and for the block through lcov. It
fails when the block or a unit is under 90% of its lines or branches, when a
cover point of the section above is missed or absent, or when a model does
not build or a test fails, except a test of ``dv/known_failures.list``. It
runs the tests of ``dv/coverage_tests.list``, which ``make coverage-pick``
picks from a run of every test (``make coverage-full``) so that every line,
branch and cover point stays hit, and those of
``dv/coverage_tests_added.list``, each with its reason. Each exclusion stands
in ``dv/coverage_exclusions.txt`` with its reason. An exclusion names the
function, task, module or named block that it removes, and ``make coverage``
finds that declaration in the source of each run and fails unless it is
found exactly once. A line range stands only for part of a block, and its
entry quotes the text of its first line, so a range that has moved fails the
run. The report lists the lines that each exclusion took in that run.

Proofs
------

``make formal`` runs the default tasks of each SymbiYosys job under a
wall-clock limit of 2,400 s per job (``FORMAL_TIME_LIMIT``). A job passes only
when the tool exits with 0 and every task reports PASS, so a failed,
undecided or timed-out task fails the target. Each proved property, and each
helper invariant that the RTL alone shows, is also an assertion of a bound
checker in simulation. ``make formal`` passed every job, the four of the HSR
modes among them.

=========================  ===============  =====================================================================  ================  ======================
Job                        Task             Property                                                               Size              Depth
=========================  ===============  =====================================================================  ================  ======================
``bnl_hash_table.sby``     ``prove``        No key twice among its candidate places, drop-table timing             3-bit keys, two   unbounded, induction 1
                                                                                                                   sets per bank
``bnl_hash_table.sby``     ``prove_node``   The same at the node table's timing                                    as above          unbounded, induction 1
``bnl_hash_table.sby``     ``prove_proxy``  The same at the proxy table's timing                                   as above          unbounded, induction 1
``bnl_hash_table.sby``     ``cover``        A key written back twice, a key reinserted                             as above          cover, depth 38
``bnl_bufmgr_audit.sby``   ``prove``        Cell conservation and the audit, owed masks abstracted                 4 cells           unbounded, induction 2
``bnl_bufmgr_audit.sby``   ``cover``        A release, a sweep, a reclaimed orphan                                 4 cells           cover, depth 20
``bnl_bufmgr_cells.sby``   ``prove``        Cell conservation with the real owed masks                             4 cells           unbounded, induction 2
``bnl_bufmgr_cells.sby``   ``prove_cover``  A release, a sweep, a reclaimed orphan                                 4 cells           cover, depth 24
``bnl_bufmgr_cells.sby``   ``bmc``          Cell conservation with the real owed masks                             32 cells          bounded, 12 cycles
``bnl_bufmgr_cells.sby``   ``cover``        Pops, drops, commits, clears, recoveries                               32 cells          cover, depth 17
``bnl_ingress_bound.sby``  ``order``        Round-robin port service, the host held at the hold level              arbiter           unbounded, induction 2
``bnl_ingress_bound.sby``  ``lemmas``       Harness invariants, a record place left to the ports                   arbiter, port     unbounded, induction 4
                                                                                                                   slots, writers
``bnl_ingress_bound.sby``  ``bound``        No port FIFO above 8 words                                             arbiter, port     bounded, 40 cycles
                                                                                                                   slots, writers
``bnl_mgmt_cfg.sby``       ``prove``        The commit rule of the mode registers, refused status, the mode        commit logic      unbounded, induction 6
                                            through a core reset
``bnl_fwd_admit.sby``      ``prove``        Destination masks equal to the PRP and HSR rules of the interface      admission stage   unbounded, induction 6
                                            note
``bnl_decide_drop.sby``    ``prove``        HSR drop write-backs: never a removal, a join keeps the first time,    late stages       unbounded, induction 16
                                            repeats and own frames keep the entry
``bnl_editor_shift.sby``   ``bmc``          Every byte of the shift stage at its place, the tag in order, the      frames of 33 to   bounded, 14 cycles
                                            length changed by six                                                  200 bytes
=========================  ===============  =====================================================================  ================  ======================

The hashed-table harness issues operations through ``bnl_table_interlock``
every other cycle, with the scrubber, the other interlocks and the write-back
free, from any error-free table that holds each key once. On 32 cells the
buffer induction did not finish within 12 minutes. The ingress harness has
ports at line rate in 64-byte frames, each behind its input slot, the host
free and a decision pipeline
assumed never more than 10 cycles behind one take per 10 cycles, and its
unbounded task gave no answer within 30 minutes. The four HSR harnesses
leave every write, commit, reset, request field and table answer free.

Protocol models
~~~~~~~~~~~~~~~

Three Murphi models run with ``make model`` outside CI, each on three threads
under a limit of 300 s (cuts in ``model/README.rst``). The discard model takes
a 3-bit sequence number with losses, skew, eviction, wraparound and a restart.
The decision pipeline model steps the pipeline with its tables and interlock,
and in ``decision_pipe_hsr`` the probe slot of ring records. The HSR ring
model has three nodes, in HSR-SAN and in a coupling mode. State counts can
differ from run to run, because the threads vary the search order.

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

Every planted variant must stop at a counterexample, which a test repeats:
``PlanResync`` in ``tables_decide_late_copy``, ``NoStraddle`` in
``tables_decide_straddle``, ``hsr_ring_complete``,
``hsr_ring_complete_nohold`` and ``hsr_ring_deliver`` in
``top_hsr_circulation``, ``hsr_coupling_lan`` in
``top_coupling_partner_down`` and ``top_coupling``. ``hsr_ring_small`` and
``hsr_ring_small_nohold`` are repeated in part, by ``top_hsr_circulation``,
``top_min_hsr_drop_full_*`` and the end check of every HSR test.
``decision_pipe_hsr_gap`` (a frame slot three slots after its probe) has no
test, but ``a_frame_after_probe`` fired in ``tables_decide_hsr_directed`` when
that fault was planted on a copy.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 53 planted faults, which are deliberate test
bugs, M01 to M55 without M07 and M24, whose lines are gone from the RTL.
``dv/mutants/draw.py`` drew their lines at random across the eleven units
with a fixed seed, half on control lines, with one operator each. M39 to M50
come from the lines added for the HSR modes, and M51 to M55 from those of
the PRP-side mark, the held mode commit and port 2 supervision.
``dv/mutants/run.py`` applies each row to a copy of the repository, never to
the design, and runs its tests, the cheapest first, until one fails. A kill is
a failed check, assertion or cycle watchdog, never a build failure or a
wall-clock stop, and a row whose text has left its line fails the run. ``make
mutants-ci`` runs every row but the two waived ones, ``make mutants`` all 53.

================  =====  ============================================================
Outcome           Rows   Which
================  =====  ============================================================
killed            50     every row but the three below
equivalent        1      M35, proved by ``dv/mutants/equiv/M35.sby``
waived            2      M20 and M27, each with its reason in ``dv/mutants/waivers.tsv``
================  =====  ============================================================

The verdicts of M01 to M38 were taken before the HSR modes. After them
``run.py`` ran the 24 rows whose lines had moved, killing the 22 rows of CI
with their first test, and the 12 HSR rows, each killed by its first test, a
unit test. The other 12 rows were not run again by row. ``run.py --rows``
killed M51 to M55, M53 by ``top_host``. ``make mutants-ci`` ran as a stage of
the ``.ci/run`` under Run time of CI.

Results
-------

These figures were printed by ``make regress`` on the tree of ``v1.0``,
which passed 313 of its 314 tests (``top_seq_restart`` as listed) in 1,880 s
and 3,754 CPU seconds on two jobs. On this tree the ``make test`` stage of
``.ci/run`` printed the same figures for every test of the table that it
runs, all but ``top_lan_a_fail_live`` and ``top_seq_wrap_twice``.

==================================  ====================================================================================================
Test (``make regress``)             Result
==================================  ====================================================================================================
``top_latency``                     34 port cycles, against 96. The worst of its 16 frames waits a few issue slots for a table scrub of
                                    the same set.
``top_ptp_residence``               1.669 ns worst correction error over 66 copies of 49 Sync frames, against 6.4 ns.
``top_skew_full``                   5,000 frames of 64 to 1,522 bytes, 1,000 of them at 4,000 frames of skew, none lost, none
                                    delivered twice, no eviction.
``top_lan_b_fail_live``             1,800 frames, 1,002 of them lost on the failed LAN, none lost or duplicated at the interlink.
``top_lan_a_fail_live``             1,800 frames, 1,004 of them lost on the failed LAN, none lost or duplicated at the interlink.
``top_oversubscribed``              505 of 3,375 frames refused on each LAN, all in the lowest class and counted, within 488 to 581.
``top_hsr_oversubscribed``          1,431 and 1,430 of 3,000 frames offered to ring A and B refused, all in class 0, within 1,412 to
                                    1,504 and 1,411 to 1,504. ``top_coupling_oversubscribed`` 1,428 on each ring port.
``top_egress_link_drop``            FCS stomped and the frame ended 7 port cycles after the fault, against 16.
``top_worst_rate``                  11.69 records per 100 core cycles, none lost, no overflow.
``top_hsr_latency``                 36 port cycles from ring port A to ring port B, against 96, counted from the edge that drives the
                                    last word, as in ``top_latency``.
``top_hsr_ptp``                     1.622 ns worst correction error, against 6.4 ns.
``top_hsr_ring_break``              1,197 frames at the interlink, each once, none circulating, with 801 lost on links.
``top_seq_wrap_twice``              140,000 frames with 7,008 lost on LAN B, each delivered once.
``tables_decide_hsr_rate``          5,985 ring records in 68,941 cycles, 8.68 per 100 core cycles (11.5 cycles per record), against the
                                    floor of 6. Two ring ports of 64-byte frames bring 5.17.
``tables_decide_hsr_random_prp_b``  6,965 mixed records in 68,567 cycles, 9.8 cycles per record.
``tables_decide_hsr_line_rate``     8,108 records in 40,000 cycles (20.3 per 100), each taken at most 33 cycles after its arrival,
                                    against 100.
``editor_MODE_port_rate``           1.000 words per port cycle, with no ready cycle left without a word, for every port, mode and edit.
``editor_MODE_rate``                0.800 to 0.900 words per core cycle (2.94 to 3.31 per port cycle), lowest for a trailer cut with a
                                    tag insert and for a tag removal.
``editor_MODE_sweep``               0.980 to 0.990 words per core cycle over every length. The first word leaves 9 core cycles after the
                                    reader's handshake for every edit and mode.
==================================  ====================================================================================================

Coverage figures
~~~~~~~~~~~~~~~~

``make coverage`` ran on this tree, in the run of ``.ci/run`` under Run time
of CI, the 44 picked tests and the nine of ``dv/coverage_tests_added.list``,
three of them on the min build, whose 1,024 drop entries fill in a short run.
All 53 tests passed under Verilator and every unit met the floor. lcov counts
a branch once per instance.

===========  ========================  ===========================
Unit         Lines                     Branches
===========  ========================  ===========================
``bufmgr``   99.5 % (750 of 754)       98.5 % (3,622 of 3,679)
``cdc``      100.0 % (128 of 128)      99.4 % (703 of 707)
``common``   100.0 % (8 of 8)          97.5 % (157 of 161)
``editor``   99.8 % (426 of 427)       95.8 % (2,256 of 2,354)
``fwd``      99.3 % (294 of 296)       98.0 % (290 of 296)
``ingress``  99.0 % (385 of 389)       98.6 % (410 of 416)
``mac``      98.8 % (583 of 590)       96.2 % (1,374 of 1,428)
``mgmt``     97.4 % (774 of 795)       97.6 % (290 of 297)
``port``     100.0 % (18 of 18)        100.0 % (96 of 96)
``sup``      100.0 % (177 of 177)      99.5 % (440 of 442)
``tables``   99.3 % (1,136 of 1,144)   90.8 % (6,535 of 7,196)
``top``      100.0 % (14 of 14)        100.0 % (4 of 4)
``tsu``      100.0 % (44 of 44)        100.0 % (10 of 10)
Block        99.0 % (4,737 of 4,784)   94.7 % (16,187 of 17,086)
===========  ========================  ===========================

Of the 300 cover points, 299 were hit and ``c_fill`` of the ingress bound
harness is a known miss (Known issues), and ``top_coupling_port2_join_prp_a``
and ``_prp_b`` reach the port 2 joins. These figures are from the ``.ci/run``
of the tree before the buffer manager's registered corrected-word sum, on
eight cores beside the layouts, where the stage took 748 s. On two cores an
earlier tree's stage took 2,512 s, of which 177 CPU seconds went to
verilating, 2,409 to the C++ builds and 1,710 to the runs.

Synthesis and netlist simulation
--------------------------------

``make synth`` synthesizes the full-size build and ``make synth-pnr`` the
place-and-route build, each timed at 575 MHz for the core and 156.25 MHz for
the ports, with platform fakeram and fakeregfile macros. ``make synth`` ran
on this tree before the buffer manager's registered corrected-word sum, and
``make synth-pnr`` on the tree before the ingress input slots. Neither run
wrote a warning, and ``make synth-check`` found no path from an input pin to
an output pin of the full-size netlist (the place-and-route netlist was
checked on the earlier tree).

=====================================  =======  =========  ==========  ============  ==================
Build                                  Cells    Registers  Core slack  Ideal clocks  Make target
=====================================  =======  =========  ==========  ============  ==================
Full size (``rtl/build/default.f``)    497,492  120,244    28 ps       -295 ps       ``make synth``
Place and route (``rtl/build/pnr.f``)  513,177  136,680    49 ps       -106 ps       ``make synth-pnr``
=====================================  =======  =========  ==========  ============  ==================

The core slack is the synthesis estimate of the layout, on paths from the
decision pipeline's node fields to the node table's write line (full size)
and inside the editor's setup stage (place and route). The ideal-clock count,
with wires estimated by fan-out alone before any repair, misses on a queue
count of the forwarding unit's port 2 (full size) and on a way select of the
node table (place and route). The units' layouts meet timing, and the
layouts are the timing sign-off.

Every port-clock endpoint of the ideal-clock count is a crossing path, with
at least 549 ps to spare against the crossing limit of half a core period.
The layout estimate also lists the port reset inputs into the first flops of
the synchronizers and into the configuration register of the port side, with
up to 74 ps (full size) and 145 ps (place and route) missing, and names the
port clocks as missed by it. These are crossing endpoints, and the estimate
holds the reset input to the crossing limit of its endpoint. Static timing
of an earlier full-size netlist with ``syn/bnl_top.sdc`` timed the same
reset path of the interlink against the port period, with 3,726 ps of
slack. It was not timed that way on this tree.

``make gate`` runs the full-size netlist with the ASAP7 cell models and our
own RAM models (``dv/gate``) in ``top_lan_to_interlink``,
``top_interlink_to_lans`` and ``bnl_gate_reset_tb``, which starts from unknown
values and must find every control output known for 4,000 core cycles after
the resets. ``make gate-pnr`` does the same on the place-and-route build, and
``make pnr`` on the hierarchical netlist that its units are cut from. The
first two passed on the tree before the ingress input slots. The last passed
on this tree before the buffer manager's registered corrected-word sum.

=============================  ==============  =================  ==============
Run                            ``make gate``   ``make gate-pnr``  ``make pnr``
=============================  ==============  =================  ==============
``bnl_gate_reset_tb``          pass, 21 s      pass, 20 s         pass, 22 s
``top_lan_to_interlink``       pass, 329 s     pass, 272 s        pass, 329 s
``top_interlink_to_lans``      pass, 274 s     pass, 272 s        pass, 556 s
=============================  ==============  =================  ==============

Unit layouts
------------

``make pnr`` is the layout sign-off. It synthesizes the place-and-route build
hierarchically, lays out its units one at a time from one config and SDC
(``syn/config.mk``, ``syn/bnl_unit.sdc``, unit ports at 40% of the period on
either side, the pins of ``bnl_top`` as ``syn/bnl_top.sdc`` gives them) at
the slow (WC) and fast (BC) corners, then runs ``make eq`` on every routed
unit and simulates the netlist that the units were cut from in the three
runs of the netlist simulation. A unit passes with every net routed, no
router DRC violation and no negative setup or hold slack at either corner,
and the target fails on any failed unit, proof or run.

A unit is laid out at the size where it has fewer cells. At the reduced sizes
some arrays fall below the 4,096 bits at which the RAM wrapper maps them onto
macros, so the proxy table is laid out from a synthesis of the full-size build
(``PNR_FULL_UNITS``). The decision pipeline is laid out without its three
tables, and its setup repair keeps 30 ps in hand, because the hold buffers
placed on its table inputs after global route otherwise took one path to
-14 ps. The logic of ``bnl_top`` itself (its reset registers, the datapath
activity register and the glue between units) is laid out as the unit
``top``, with every other unit left out and its nets made ports. Its die is
40 by 40 um, sized by its 1,158 pins. Each macro is moved by less than half a
track so that its M4 pins lie between two M5 tracks, which keeps the router's
access vias off the register files' M4 power rails. The node table's layout
swaps no pins and rebuilds no logic, which keeps its equivalence proof short.

Every unit below was laid out from this tree's RTL by the steps of ``make
pnr`` on eight cores, with ``NUM_CORES=4``, not by one uninterrupted run of
the target. The disk of the first run filled while the buffer manager, the
forwarding unit, the node table, the decision pipeline and the proxy table
were laid out, and those were run again from the same synthesis. The buffer
manager then missed WC setup by 3.7 ps, and its corrected-word sum was
registered. The synthesis after that change writes new netlists for the
buffer manager, the management unit, the forwarding unit, the decision
pipeline and ``bnl_top``, and those five units were laid out again from it.
The other modules of the two syntheses are identical, and the proxy table
comes from the full-size synthesis before the change, which was not run
again. Cells exclude fill, tap and decap cells, and each slack gives the
worst and the total negative slack in picoseconds.

Every crossing path between ``clk_core`` and ``port_clk`` is held to half a
core period (869.5 ps), measured from the clock pin of the launching flop.
The sign-off report of each port unit gives the crossing endpoints and the
worst arrival and slack of each direction at each corner, and ``make pnr``
fails a port unit that misses the limit or lacks a line. The skew of the
sending clock tree, which the other half of the core period covers, is not
checked by the report.

==========================  =========  =========  ==============  ===========
Port unit (``make pnr``)    Corner     Direction  Worst arrival   Worst slack
==========================  =========  =========  ==============  ===========
LAN A and B                 WC         to port    280.8 ps        587.9 ps
LAN A and B                 WC         to core    273.5 ps        595.4 ps
LAN A and B                 BC         to port    132.0 ps        738.7 ps
LAN A and B                 BC         to core    132.1 ps        736.5 ps
interlink                   WC         to port    278.9 ps        590.3 ps
interlink                   WC         to core    273.0 ps        595.5 ps
interlink                   BC         to port    129.8 ps        740.9 ps
interlink                   BC         to core    132.8 ps        736.0 ps
==========================  =========  =========  ==============  ===========

Each port unit has 133 crossing endpoints towards the port and 144 towards
the core. The unit ``top`` has four clocks, and its report has a line for
each of the 12 directions at each corner, none with a crossing path.

=============================  =======  ======  ===========  ==========  ===========  ==========  ===  ======
Unit (``make pnr``)              Cells  Macros  WC setup     WC hold     BC setup     BC hold     DRC  Result
=============================  =======  ======  ===========  ==========  ===========  ==========  ===  ======
``top``, the top's own logic       146       0  67.1 / 0.0   64.2 / 0.0  215.1 / 0.0  41.1 / 0.0    0  pass
``bnl_tsu``                      2,348       0  124.2 / 0.0  25.4 / 0.0  600.4 / 0.0  29.2 / 0.0    0  pass
``bnl_sup``                      2,752       0  178.4 / 0.0  26.7 / 0.0  263.6 / 0.0  35.8 / 0.0    0  pass
``bnl_ingress``                 18,146       0  157.6 / 0.0  36.7 / 0.0  253.1 / 0.0  27.1 / 0.0    0  pass
``bnl_port``, LAN A and B       23,367       0  528.8 / 0.0  24.6 / 0.0  736.5 / 0.0  24.9 / 0.0    0  pass
``bnl_port``, interlink         23,265       0  590.3 / 0.0  24.2 / 0.0  736.0 / 0.0  23.8 / 0.0    0  pass
``bnl_editor``                  36,804       0  57.5 / 0.0   50.7 / 0.0  193.8 / 0.0  24.3 / 0.0    0  pass
``bnl_mgmt``                    37,957       2  65.9 / 0.0   45.5 / 0.0  223.6 / 0.0  15.6 / 0.0    0  pass
drop table, 1,024 entries       52,245       8  43.5 / 0.0   44.4 / 0.0  570.4 / 0.0  13.4 / 0.0    0  pass
``bnl_bufmgr``, 64 KiB          84,875       9  40.1 / 0.0   51.6 / 0.0  199.3 / 0.0  8.5 / 0.0     0  pass
``bnl_fwd``                     79,944       0  65.8 / 0.0   51.0 / 0.0  203.6 / 0.0  23.4 / 0.0    0  pass
node table, 256 entries        114,273      16  63.1 / 0.0   42.7 / 0.0  588.9 / 0.0  9.8 / 0.0     0  pass
proxy table, 512 entries        41,301       8  143.8 / 0.0  42.8 / 0.0  619.7 / 0.0  18.8 / 0.0    0  pass
``bnl_decide``, no tables       42,723       6  61.7 / 0.0   35.6 / 0.0  233.1 / 0.0  14.1 / 0.0    0  pass
=============================  =======  ======  ===========  ==========  ===========  ==========  ===  ======

The thinnest margins are 40.1 ps of WC setup in the buffer manager and
8.5 ps of BC hold in the buffer manager, into a RAM macro. The buffer manager's layout
before its corrected-word sum was registered missed WC setup by 3.7 ps, on
the path from its ``link.good`` input through the readers' corrected counts
into the pulse counter. The decision pipeline's hold repair after clock tree
synthesis stops at its buffer limit, and the repair after global route adds
as many again.

Equivalence of the routed units
-------------------------------

``make eq`` proves the final netlist of each laid-out unit equal to its RTL,
elaborated at the place-and-route sizes with ``BNL_MACRO_RAMS``, the RAM
macros compared at their pins. Both LAN ports share one netlist, checked at
port index 0 and 1. The proof is sequential from power-up: every power-up
state of the netlist must act as some power-up state of the RTL for every
input sequence, resets included, and an unknown value in the RTL is no
don't-care. The ports' proofs, with two clocks, run without the check for
pulses on clocks and resets and do not judge the crossings. A ``tsu`` netlist
with one AND2 changed to an OR2 was reported not equivalent. A missing
netlist, a refused job, a time-out or an undecided proof fails the target.
Each netlist is named by the first 12 digits of its SHA-256.

====================  ===========================================  ================  ==========  =====
Unit (``make eq``)    Module and parameters                        Netlist SHA-256   Result      Time
====================  ===========================================  ================  ==========  =====
``top``               ``bnl_top``, units as black boxes            ``8d28aab3019d``  pass        1 s
``tsu``               ``bnl_tsu``                                  ``2f5930d61616``  pass        0 s
``sup``               ``bnl_sup``                                  ``d71b1fc8e452``  pass        1 s
``ingress``           ``bnl_ingress``                              ``835e2b0804f8``  pass        6 s
``port_lan``          ``bnl_port``, PortIndex=0 and 1              ``f85b63e3ea68``  pass        42 s
``port_interlink``    ``bnl_port``, PortIndex=2                    ``af088082ad7c``  pass        40 s
``editor``            ``bnl_editor``                               ``4b9c52ce5f90``  pass        19 s
``mgmt``              ``bnl_mgmt``                                 ``da7d9b84d453``  pass        13 s
``drop_table``        ``bnl_hash_table__767cb4bf``, 1,024 entries  ``47d654554943``  pass        60 s
``bufmgr``            ``bnl_bufmgr``                               ``0338da464988``  pass        49 s
``fwd``               ``bnl_fwd``                                  ``c52477b31594``  pass        42 s
``node_table``        ``bnl_hash_table__9a0b3a11``, 256 entries    ``a13dc3ce4c8d``  pass        287 s
``proxy_table_full``  ``bnl_hash_table__3031a82d``, 512 entries    ``61a185d490cd``  pass        25 s
``decide``            ``bnl_decide``, tables as black boxes        ``69a702811d21``  pass        415 s
``decide``, reset     the same, from two reset cycles              none              not run
====================  ===========================================  ================  ==========  =====

Every unit passes from power-up, each on the layout in the table above.
The decision pipeline's proof takes as hints the inner stages of a synthesis
of the pipeline alone (``make eq-stages``), which ``make eq`` makes afresh
before that proof. The checker believes nothing in a hint, and the verdict
names the same assumptions as without one. Its proof from two reset cycles
gave no answer on an earlier layout, twice without hints and once with them,
and was not run on this one. The proof from power-up covers every run, those
that start with a reset among them, and is the pipeline's sign-off.
``make eq-reset`` proves units from reset with their unset registers listed in
``syn/unreset_registers.txt`` and outputs in ``syn/eq_reset_outputs.txt``,
the top's own logic after three reset cycles because its registers are reset
from the registered core reset. It was not run on this tree. On an earlier
tree only the ingress and editor units were listed, and their proofs gave no
answer after 2,243 s and 1,127 s.

Run time of CI
--------------

The project's CI budget is 60 minutes for ``.ci/run`` on two cores, and the
requirements aim at half an hour. The test runner builds each model alone
first and then runs the tests longest first by ``dv/test_seconds.json``. We
ran ``.ci/run`` on a clean clone of this tree (commit 24f1f86, after which
only documents changed) with an empty ``HOME``, on two cores of an
eight-core machine (``taskset -c 0,1``) with nothing else running. It passed
in 6,033 s (100.6 minutes), which misses the budget of 60 minutes. The same
run on the tree of ``v1.0``, on another machine of this kind, took 2,700 s
(45.0 minutes) and 5,289 CPU seconds. The tests took about 2.4 times the CPU
seconds of that machine here, so the budget holds only on the faster of the
machines that CI can get.

=======================  ================  ===================================
Stage of ``make ci``     Two cores, wall   CPU s
=======================  ================  ===================================
``make lint``, ``elab``  52 s              not taken apart
``make test``            2,803 s           5,565 in the runs, 283 tests
``make coverage``        2,513 s           177 verilate, 2,409 C++, 1,710 runs
``make formal``          974 s, beside     not taken apart
``make mutants-ci``      579 s             1,118 in the rows
=======================  ================  ===================================

``make test`` passed 282 of its 283 tests, with ``top_seq_restart`` failing
as listed. Seven of its models got the simulator's slow-form marker, and seven
ended without their linked form (``tools/README.rst``). ``make coverage`` ran
its 53 tests under Verilator, ``make formal`` passed its eight jobs, and
``make mutants-ci`` killed 50 rows and proved M35 equivalent.

The simulator's batch and compiled forms did not halve the runner's time
(``tools/README.rst``), so the cut comes from the selection.

Known issues
------------

Each item is open on this tree, with its reason. A failing test stays in its
``tests.list`` and in ``dv/known_failures.list``, which ``make test`` reports
without failing. Items marked (release) block the release.

- ``.ci/run`` took 100.6 minutes on two cores of this tree's machine,
  against the budget of 60 (Run time of CI). Most of it is ``make test``
  and ``make coverage``, whose tests ran at about 2.4 times the CPU seconds
  of the machine that measured 45.0 minutes for ``v1.0``.
- The cover point ``c_fill`` of the ingress bound harness (a port FIFO at
  four words or more) is missed and listed in
  ``dv/coverage_known_misses.txt``. With the ingress input slots the harness
  drains each port FIFO into a two-word slot, and ``ingress_bound_random``
  keeps at most one word in a port FIFO at record take rates of 1, 2 and 4
  percent, so the cover no longer shows the harness near its bound. The
  bounded proof of at most 8 words per port FIFO still passes.
- ``top_seq_restart`` fails. It restarts a node while LAN B still carries
  earlier copies, outside the restart limit, and three late copies are
  delivered twice, uncounted, as the interface note states.
- The ingress tests see the record queue and the hold of the host channel
  only through the host's frame rate, which ``top_ingress_egress_stall``
  reports and does not check. Their order check leaves out LAN frames whose
  two copies end less than 600 ns apart, because either copy may then be
  delivered.
- Nodes learned in the tick of a node eviction, or relearned after an
  uncorrectable entry, deliver second copies, counted as drop evictions as the
  invariant allows, because the box keeps no evicted address.
- A late copy from before a relearn goes uncounted when an expired entry of
  its key awaits the scrubber, because it replaces that entry (untested).
- ``top_drop_forget_limit`` ages entries by table writes, not in simulated
  time, so the held learn time after 16,384 ticks is untested and unmodelled.
- A late copy lagging by 32,768 frames or more, or such a run lost on both
  LANs, can be delivered twice (outside the limits, untested). That the
  restart rule never fires without a restart rests on the same limit.
- The port FIFO bound is checked to 40 cycles only, because its unbounded
  proof gave no answer in 30 minutes, and is not proved for the HSR modes,
  whose ring records use the whole take rate that the bound assumes.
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
  (``top_regs_rx_overflow``), because the core otherwise drains every FIFO.
- ``top_regs_counter_latch`` reaches the carry by writing the behavioural
  counter RAM and the running total of the bound counter checker, because no
  counter passes 2^32 in simulated time. The netlist runs leave it out, and
  the latch is not checked across a bus reset.
- Cell conservation is unbounded only on 4 cells, the hashed-table proof
  leaves out ECC errors and indexed writes of a key held elsewhere, and no job
  proves the release of a handle or loss in the crossing FIFOs.
- The decision pipeline's proof from two reset cycles gives no answer, with
  or without hints. Its proof from power-up passes with the hints of ``make
  eq-stages`` and gave no answer without them on earlier layouts, so a plain
  ``make eq`` is not that unit's sign-off.
- The whole block, far above 40,000 cells, has not been laid out, so paths
  between units are timed by synthesis alone. Each unit's ports take 40% of
  the period outside the unit on either side, so a path from a register of
  one unit through a second unit's input and into its registers is held to
  a budget of more than one period, and the two pieces are never timed
  together after layout. The decision pipeline's ports to its tables take
  the unit budget, unchecked against the tables' real times, and the
  512-entry proxy table is laid out beside a pipeline built for 128. The
  nets that run straight from one unit to another, or from a pin of
  ``bnl_top`` to a unit, have no cells and are in no layout.
- The forwarding unit is laid out at the reduced size, because its full-size
  run left thousands of M4 spacing violations. The ideal-clock count of
  ``make synth`` misses by 169 ps in the host port's queue count of the
  forwarding unit and that of ``make synth-pnr`` by 88 ps in the drop table,
  where both unit layouts meet timing.
- ``make eq-reset`` gives no pass, because its proofs ended with no answer or
  are untraced, and was not run with the HSR modes.
- 112 cover points rest on one picked test each, so a change of such a test's
  stimulus can make ``make coverage`` fail until the list is picked again.
- The simulator drops the linked form of some models after runs that waited
  for a core. A run stopped while it builds a model can corrupt its cache
  (remove ``build/test/cache`` after such a stop).
- No test times the cycle in which the audit takes up a committed interval.
- An insert replaces the oldest of its 16 candidates, not of the table, so the
  mean entry life bounds the round trip only on average. ``RING_HOLD`` at its
  reset value of 4 ticks counts evictions in a healthy ring at full load with
  8,192 entries, because the mean entry life is close to it.
- A port under continuous load never has the quiet time that restarts the
  admission matching after a mode change, a disable or a reset, so such
  frames are not timed (6 of 18 on ring port A in ``top_hsr_errors``).
- The ring oversubscription tests run HSR-SAN and HSR-PRP-A only and do not
  check the wait of the higher classes. The model inserts a drop entry for a
  ring first copy that every destination refuses, where the box inserts none,
  and no test sends such a copy whose other copy arrives later.
  ``tables_decide_host_burst`` has not run with ring records.
- A source that uses a supervision sequence number again within
  ``DROP_FORGET``, as after a restart of its counter, has those frames taken
  as copies or repeats until its entries age out (untested). A data frame
  whose source MAC has the group bit set, which is no valid source, shares
  the drop keys of that address's supervision frames.
- The model allows for a supervision round of the box among the counter reads
  at the end of a test, because the interface note leaves open when a new
  ``SUP_INTERVAL`` replaces a round already due. On a LAN such a frame lowers
  the floor of ``MIB_TX_FRAMES`` by one, and on the ring ports and port 2
  every supervision frame of the box does so, which is wider than needed.
- An own frame found by the proxy probe still runs the node stage. On a node
  miss with a live victim it delays another learn time by a tick (harmless).
- The quiet time of the held mode commit (512 core cycles) rests on the stated
  latency of the enable crossing and the MAC receive path, not a measurement.
- The probe-slot model leaves out coupling frames, table requests, proxy
  scrubs, the host and supervision frames, and has one SAN record of one node.
  The ring model settles a copy's fate as it leaves, so a break spares copies
  in flight.
- The tables' branch coverage stands close to the floor (Coverage figures).
- In the min build 1,280 inserts of two sources with consecutive numbers left
  896 valid entries of 1,024 and replaced 384, so such traffic uses about
  87.5 % of the drop table (``top_min_hsr_drop_full_san``, default unmeasured).
- The editor's shift stage is proved to 14 cycles only, for frames of 33 to
  200 bytes without error words, and the drop write-back proof covers the
  late stages of the decision pipeline, not its tables.
- A core reset sets the held word of the port configuration handshake to
  its reset value while the port side may be taking the previous word, so
  the port can hold a mixed configuration for a few port cycles until the
  word sent again after the reset arrives. Its FIFOs are then already
  inactive (reasoned from the RTL, untested).
- The crossing check of the port layouts covers the data paths against half
  a core period. The skew of the sending clock tree, which the other half
  covers, is read from the clock tree report (about 127 ps of insertion
  delay in the LAN port) but not checked.
- No test sets a round-robin weight of 0, which the register note counts as
  1, and the interface note does not fix which port the ingress arbiter
  serves first after a reset.
- The HSR rows of ``make mutants`` are caught by unit tests alone. Of the
  top-level HSR tests run against them, none catches M42, M49 or M50.

Release
-------

Release 1.0 is tagged ``v1.0``. Every feature of the requirements was
present, ``make regress`` and ``.ci/run`` passed on its tree, and every
planted fault but the two waived rows ran in CI. No known issue above is
data corruption or a hang, and none blocks the release, each for the reason
given in its line.

This tree adds repairs after the tag: the bus valids held low in a bus
reset (DR-56), the first weighted round from class 0 (DR-57), the registered
link-up input of its synchronizer (DR-58), the crossing limit of half a core
period (DR-59), coverage exclusions named by declaration, the interface
note's open points, the ingress input slots, the count of frames given up
after they have left the queues, and the buffer manager's registered
corrected-word sum. ``.ci/run`` passed on the tree before the last of these,
which ran with the buffer manager's unit tests and the seven top-level ECC
tests only. ``make regress`` was not run on this tree and it carries no tag.
