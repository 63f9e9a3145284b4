Selection of make test
======================

CI runs a selection of the tests, and ``make regress`` runs every line of
every ``tests.list`` and ``tests_long.list``. A line that carries the word
``run=regress`` after its seed is left out of ``make test``. Any line
without the mark runs in CI, so a new test is selected until it is marked.
The test runner refuses a word on a line that is neither a plusarg,
``random_start=MODULE`` nor the mark, and it refuses a marked line whose test
is named in ``dv/coverage_tests.list`` or ``dv/coverage_tests_added.list``.

The selection keeps every unit test. At the top level it keeps at least one
test of each target and each corner case of the requirements, each row of the
design review, each reset (alone, in mid-traffic and with an access in the
first cycle after it), each module started from a random state, each box mode,
the min and max builds, and every test of the coverage run. Every test named
in a measured result of the README stays selected, except
``top_lan_a_fail_live``.

Each test left out repeats the feature of a selected test. We read both test
bodies in ``dv/tb`` for every row below. Where the two tests call one task,
the third column gives the argument or plusarg in which they differ.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Left out
     - Selected test of the same feature
     - What the left-out test adds
   * - ``top_skew_line_rate``
     - ``top_skew_full``
     - Same task, 64-byte frames only
   * - ``top_skew_random``
     - ``top_skew_full``
     - Same task, a skew of 300 frames
   * - ``top_lan_a_fail_live``
     - ``top_lan_b_fail_live``
     - Same task, LAN A fails
   * - ``top_lan_b_fail_live_audit``
     - ``top_lan_b_fail_live``
     - Same task, leak audit every 1,000 cycles
   * - ``top_worst_rate_shared``
     - ``top_worst_rate``
     - Same task, the host sends as the interlink's SAN
   * - ``top_host_phase``
     - ``top_worst_rate_short_host``
     - One-line host frames started at up to 16 phases of the LAN frames
   * - ``top_line_rate``
     - ``top_worst_rate``
     - The egress gap check at line rate
   * - ``top_both_lose_window_1``
     - ``top_both_lose``
     - Same task, ``SEQ_WINDOW`` at 1
   * - ``top_reset_core``
     - ``top_reset_core_short``
     - Same task, a core reset of 20 cycles instead of one
   * - ``top_reset_interlink``
     - ``top_reset_interlink_short``
     - Same task, an interlink reset of 50 cycles instead of one
   * - ``top_coupling_reset_core``
     - ``top_hsr_reset_core``
     - Same task, HSR-PRP-A with net identifier 3
   * - ``top_port_disable_lan``
     - ``top_port_disable_lan_b``
     - Same task, LAN A
   * - ``top_port_disable_interlink``
     - ``top_port_disable_lan_b``
     - Same task, the interlink
   * - ``top_port_disable_lan_shared``
     - ``top_port_disable_lan_b``
     - Same task, the backlog queued for both LANs
   * - ``top_port_disable_brief``
     - ``top_port_disable_lan_b``
     - Disable and enable by two commits back to back
   * - ``top_interlink_to_lans``
     - ``top_random_start_interlink_to_lans``
     - Same task, started from reset
   * - ``top_host``
     - ``top_reset_core_host``
     - Host frames to every port mask, throttled host streams
   * - ``top_no_trailer``
     - ``top_trailer_tags``
     - Untagged frames, a wrong suffix and frames without a trailer
   * - ``top_audit_traffic``
     - ``top_ecc_descriptor_single``
     - The audit every 2,000 cycles under random traffic on all four ports,
       with ``FREE_CELLS`` read throughout
   * - ``top_drop_forget_limit``
     - ``top_drop_forget``
     - The ``DROP_FORGET`` read-back limit and entries aged after a relearn
   * - ``top_ecc_table``
     - ``top_regs_counters``
     - The entries left after each uncorrectable entry read back from the
       tables
   * - ``top_commit_threshold``
     - ``top_admission_first_copy``
     - A LAN class threshold lowered and raised under a backlog
   * - ``top_commit_traffic``
     - ``top_commit_max_len``
     - ``HOST_FILTER`` committed under line-rate broadcast
   * - ``top_regs_shadow``
     - ``top_commit_pending``
     - Every shadowed register held inactive under traffic until the commit
   * - ``top_supervision``
     - ``top_supervision_tshark``
     - One proxied SAN instead of two, no dissector check
   * - ``top_sup_lans_down``
     - ``top_supervision_tshark``
     - ``SUP_INTERVAL`` at 0, and no round while both LANs are disabled
   * - ``top_min_skew_evict``
     - ``top_restore_table_full``
     - A skew of twice the drop table on the min build, no third delivery
   * - ``top_min_lan_to_interlink``
     - ``top_lan_to_interlink``
     - Same task, min build
   * - ``top_min_interlink_to_lans``
     - ``top_random_start_interlink_to_lans``
     - Same task, min build, started from reset
   * - ``top_min_ecc_buffer_double``
     - ``top_ecc_buffer_double``
     - Same task, min build
   * - ``top_min_hsr_ring``
     - ``top_max_hsr_ring``
     - Same task, min build
   * - ``top_max_lan_to_interlink``
     - ``top_lan_to_interlink``
     - Same task, max build
   * - ``top_max_interlink_to_lans``
     - ``top_random_start_interlink_to_lans``
     - Same task, max build, started from reset
   * - ``top_max_ecc_buffer_double``
     - ``top_ecc_buffer_double``
     - Same task, max build
   * - ``top_max_oversubscribed``
     - ``top_oversubscribed``
     - Same task, max build
   * - ``top_hsr_san``
     - ``top_max_hsr_ring``
     - Same task, default build, 120 rounds of mixed traffic instead of 40
   * - ``top_ring_san``
     - ``top_max_hsr_ring``
     - Ring nodes sending to each other at random lengths
   * - ``top_hsr_mode_in_flight``
     - ``top_hsr_mode_change``
     - A mode commit that waits while frames for the host are held inside
   * - ``top_coupling_through_unicast_line_rate``
     - ``top_coupling_through_unicast``
     - Same task, the unicasts at line rate
   * - ``top_coupling_host_refusal``
     - ``top_coupling_partner_down``
     - The host refusing the port 2 copies, then holding its stream
   * - ``top_coupling_sup_ring_down``
     - ``top_hsr_supervision``
     - Both ring links down, the trailer and supervision numbers and the
       interval of the port 2 frames in HSR-PRP-A
