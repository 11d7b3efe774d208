Test plan
=========

The bridge is verified at the top level by one testbench (``dv/tb``): an AXI master, an APB master,
a home node model with variable latency, retries, credit grants, line holding and memory, and a
transaction-level reference model that predicts every AXI response and the final memory image.
Every test is listed with its build and seed in ``dv/tests/cases/`` and passes in both builds.

``make test`` runs every listed test in the simulator. ``make coverage`` builds the bridge's
testbench and the MMU's testbench (``dv/mmu``) with Verilator, runs each listed test once per build
on its first listed seed, merges the line and branch coverage of the RTL per build and checks the
cover points. It leaves out the further seeds and the ``perf_`` and ``mmu_perf_`` tests, which
repeat the random tests' traffic at length, so that CI fits on two cores. ``COVERAGE_ALL=1`` runs
every listed entry. When one make call names both targets, as CI does, each of those runs is made
once, in Verilator (see Running coverage). To run only some lists in the simulator, name them in
``TEST_LISTS`` (for example ``TEST_LISTS="dv/tests/cases/mmu_*.list" make test``).

Coverage goals
--------------

=================== ========= ==================================================================
Measure             Goal      Scope
=================== ========= ==================================================================
Line coverage       90%       the files of ``rtl/clb.f``, per bridge build, the runs of that build
                              merged
Branch coverage     90%       as for lines
Line coverage       90%       the files of ``rtl/clb_mmu.f``, per MMU build, the runs of that
                              build merged
Branch coverage     90%       as for lines
Cover points        every one hit in the builds that ``dv/coverage/cover_points.txt`` (bridge) and
                              ``dv/coverage/mmu_cover_points.txt`` (MMU) name for each
=================== ========= ==================================================================

Each top is judged on its own files, so the bridge's figure and the MMU's figure are separate. The
figures are those that ``verilator_coverage`` writes to its lcov file for those files (``DA``
records for lines, ``BRDA`` records for branches). The testbench is not counted. Code that no listed
test can reach may be switched off in the top's Verilator control file (``dv/coverage/clb_cov.vlt``
for the bridge, ``dv/coverage/clb_mmu_cov.vlt`` for the MMU) with its reason on the lines above, and
is then listed under Results.

In a list of MMU cover points, ``large`` and ``small`` name the MMU builds. The MMU gate fails when
its list is missing, lists no point, or names a point that is not hit in the builds it asks for.

Tests that need a feature Verilator lacks, or a top that has no coverage build, are named with the
reason in ``dv/coverage/skip.txt``. They still run under ``make test``, also when it is called
together with ``make coverage``. The chain test (``mmu_chain``) is one of them: its top compiles the
bridge below the MMU, so its coverage build would cost as much as a further bridge build.

Cover points
------------

The cover points are in the checker ``clb_cover`` (``dv/tb/clb_cover.sv``), which is placed in the
testbench and reads the ports of the bridge and, where a case cannot be seen at the ports, its
internal state. Each row names the tests that reach the case. The Builds column says where the
point must be hit.

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Feature or corner case
     - Tests
     - Cover points
     - Builds
   * - Every request opcode (ReadOnce, ReadNoSnoop, WriteUniqueFull, WriteUniquePtl, WriteNoSnoop)
     - ``test_bursts``, ``test_check_fail``, ``test_overlap``, ``test_random``, ``test_zero_strobe``
     - ``txreq_cg.op_cp`` bins ``read_once``, ``read_no_snoop``, ``write_unique_full``,
       ``write_unique_ptl``, ``write_no_snoop``
     - both
   * - Every response kind on each RXRSP lane
     - ``link_dual_lane_rsp``, ``link_stress``, ``link_credit_by_age``, ``test_retry_order``
     - ``lane0_retry_c``, ``lane0_credit_grant_c``, ``lane0_write_grant_c``, ``lane0_comp_c``
       and the same four for lane 1
     - both
   * - Two responses in one cycle
     - ``link_dual_lane_rsp``, ``link_stress``
     - ``two_responses_c``
     - both
   * - Retry of each class, its CreditGrant and the re-sent request
     - ``link_stress``, ``link_stress_tight``, ``test_random``, ``cov_read_retry_pairs`` (reads),
       ``link_credit_by_age``, ``link_oldest_retried``, ``test_retry_order`` (writes)
     - ``read_retry_c``, ``write_retry_c``, ``read_grant_taken_c``, ``write_grant_taken_c``,
       ``read_resend_c``, ``write_resend_c``
     - both
   * - Oldest write retried after three younger writes are granted
     - ``cov_oldest_retried_late`` (the Retry arrives after three younger WriteGrants),
       ``link_oldest_retried`` (the re-sent request follows three younger WriteGrants)
     - ``oldest_retried_c``
     - both
   * - Failing write between two passing writes of one chain
     - ``link_fail_middle``, ``test_random``, ``test_b_order``
     - ``fail_between_c``
     - both
   * - WRAP burst whose lines fall in two regions
     - ``cov_wrap_regions``, ``test_wrap_regions`` (large build only, because the 16-beat wrap
       block of the small build stays inside one region)
     - ``wrap_two_regions_c``
     - both
   * - All-zero strobe beat
     - ``test_zero_strobe``, ``test_bursts``, ``test_failing_and_empty_write_release``
     - ``zero_strobe_beat_c``
     - both
   * - Region registers written while writes to that region are in the checker
     - ``test_commit_inflight``
     - ``reprogram_busy_region_c``
     - both
   * - COMMIT waiting for W data
     - ``test_commit_wait_w``, ``test_commit_inflight``, ``test_copy_engine``
     - ``commit_wait_data_c``
     - both
   * - COMMIT waiting for a CreditGrant
     - ``test_commit_credit_wait``, ``test_commit_mode``
     - ``commit_wait_credit_c``
     - both
   * - Mode change, weak to strong and strong to weak
     - ``test_commit_mode``, ``link_mode_change_mid_burst``, ``test_regs``
     - ``mode_to_strong_c``, ``mode_to_weak_c``
     - both
   * - Every write tracker busy, every read tracker busy
     - ``cov_trackers_full``, ``link_stress``, ``test_random``
     - ``write_trackers_full_c``, ``read_trackers_full_c``
     - both
   * - Strong-mode read pending while an older AW of its range is not fully split
     - ``test_pend_read_beside_unsplit_write``, ``test_pend_*``, ``test_read_past_burst_end``, ``test_random_strong``
     - ``pending_read_c``
     - both
   * - Link credits exhausted on TXREQ, TXDAT and TXRSP with a flit waiting
     - ``link_stress_tight``, ``cov_backpressure``
     - ``txreq_no_credit_c``, ``txdat_no_credit_c``, ``txrsp_no_credit_c``
     - both
   * - BREADY and RREADY low with a response waiting
     - ``test_b_order``, ``test_bursts_gaps``, ``test_random``, ``cov_backpressure``
     - ``bready_low_c``, ``rready_low_c``
     - both
   * - PSLVERR for a non-secure access and for a CTRL or region write during a commit
     - ``test_regs`` (non-secure), ``test_commit_wait_w``, ``test_commit_credit_wait`` (commit)
     - ``pslverr_nonsecure_c``, ``pslverr_commit_ctrl_c``, ``pslverr_commit_region_c``
     - both
   * - Reset with traffic in flight
     - ``test_reset_traffic``, ``test_apb_reset``, ``test_random_init``
     - ``reset_in_traffic_c``
     - both

RXRSP and RXDAT credits are not cover points, because the home cannot run out of them. The bridge
takes every RXRSP flit and every RXDAT flit in the cycle after it arrives (the reorder buffer asserts
that it is always ready for a flit), and it returns the credit two cycles after the flit. The four
credits of an RXRSP lane and the eight of RXDAT cover that loop for a home that sends one flit a
cycle.

Results
-------

Bridge
~~~~~~

Measured by ``make coverage`` on both builds, 89 runs of each build (the
first listed seed of each test, without the ``perf_`` tests), merged per build.

============== ===================== ===================== ============
Build          Lines                 Branches              Cover points
============== ===================== ===================== ============
Large          1521 of 1524 (99.8%)  973 of 995 (97.8%)    41 of 41
Small          1521 of 1524 (99.8%)  973 of 995 (97.8%)    41 of 41
============== ===================== ===================== ============

These points are not hit in either build:

- ``clb_check_commit``: the default item of the commit state case, which the state register, with
  its four named states, never selects.
- ``clb_wr_rr``: four of its 48 branches. They were not analysed.
- ``clb_fifo``: the taken branch of the pointer wrap in ``ptr_inc``. The pointers do wrap, because
  the function body runs more often than its else branch, but Verilator does not count an ``if``
  whose branch returns from the function early.

MMU
~~~

Measured by ``make coverage`` in CI, 82 runs per build (the first listed seed of each MMU test,
without the ``mmu_perf_`` tests and the chain test), merged per build, with the cover points of
``dv/coverage/mmu_cover_points.txt``.

============== ===================== ===================== ============
Build          Lines                 Branches              Cover points
============== ===================== ===================== ============
MMU large      1760 of 1784 (98.7%)  1564 of 1584 (98.7%)  104 of 104
MMU small      1760 of 1784 (98.7%)  1550 of 1572 (98.6%)  104 of 104
============== ===================== ===================== ============

The files with the lowest figures are ``clb_mmu_ptw_step`` (88.5% of lines), ``clb_mmu_wcache``
(93.3% of lines), ``clb_mmu_tlb`` (94.2% of lines) and ``clb_mmu_req_issue`` (95.7% of branches),
in both builds. Every point that
is still missed falls in one of these groups:

- Code for the other channel. ``clb_mmu_req`` and its units are placed once for AR and once for AW
  (``IS_WRITE``), and Verilator counts each instance on its own. The AR instance never takes the
  write-only branches of ``clb_mmu_req`` (AW counters), ``clb_mmu_req_entry`` (write issue states)
  and ``clb_mmu_req_issue`` (write order, error hold, commit and cancel), and the AW instance never
  takes the read order branch of ``clb_mmu_req_issue``. The control file can switch a line off only
  in every instance, so these are left counted as missed.
- Functions whose case items or ``if`` branches return: ``level_size``, ``s1_index`` and
  ``s2_index`` in ``clb_mmu_ptw_step``, ``inv_hit`` in ``clb_mmu_tlb``, the prefix mask and
  invalidation match in ``clb_mmu_wcache``, and the pointer wraps in ``clb_mmu_resp`` and
  ``clb_mmu_wdat``. As in the bridge's ``clb_fifo``, Verilator counts no line of a case item or
  branch that returns from its function, although these functions are evaluated in every cycle.
- Small build only: the count of ``clb_mmu_req_idt`` that a response and a cancelled write lower
  in the same cycle. The large build reaches it (``mmu_probe_ttbr_switch_in_use``), and no test was
  written that times it in the small build.

The following are switched off in ``dv/coverage/clb_mmu_cov.vlt``, each with its reason there:

- the flags of the assertions ``dep_ok_a`` (``clb_mmu_req``), ``no_overlap_a`` (``clb_mmu_tlb``),
  ``no_duplicate_a`` (``clb_mmu_wcache``) and ``ids_unique_a`` (``clb_mmu_req_idt``), whose
  flagged branch runs only when the assertion fails or during a reset from a random state,
- the branch of ``clb_mmu_regs`` for a context number at or above NUM_CTX, which both MMU builds
  (NUM_CTX = 8, a 3-bit field) never take.

The tests of ``dv/tests/cases/mmu_lines.list`` (``dv/mmu/clb_mmu_tests_lines.svh``) reach a walk
that starts after its context was switched to bypass, and a prefetch walk made stale while it reads a
table. The reference model and the scoreboard check them like every other test.

Running coverage
----------------

``make coverage`` calls ``dv/coverage/run.sh``. It builds the bridge's testbench (top ``clb_tb``)
in the builds ``large`` and ``small`` and the MMU's testbench (top ``clb_mmu_tb``) in the builds
``mmu_large`` and ``mmu_small``, with the parameters of the Makefile, in Verilator
(``--coverage-line --coverage-user``, assertions on, X values randomized when asked). It then runs
the listed tests in parallel, merges each build with ``verilator_coverage`` and judges the result
with ``dv/coverage/gate.py``, once for the bridge and once for the MMU. The control files
``dv/coverage/clb_cov.vlt`` and ``dv/coverage/clb_mmu_cov.vlt`` switch coverage off for the
testbench files. Every build log, test log and coverage database is kept under
``build/coverage/<build>/``, and the script prints the CPU time of each build and of the runs of
each build. Entries of a list whose build ends in ``+randinit`` run with ``+verilator+rand+reset+2``.

A run passes exactly as in ``make test``: the model exits with 0, and its log has the test's PASS
line and no FAIL line. Each run is judged against its list. A ``known-fail`` entry is reported and
does not fail, and a run without a result, or with an expected outcome that cannot be read, fails.

When one make call names both ``test`` and ``coverage`` (``make test coverage``, as in CI), the
Makefile sets ``LEAVE_TO_COVERAGE=1`` for ``dv/run_regress.sh``. It asks ``dv/coverage/run.sh
--list`` which runs coverage will make in Verilator, leaves those out and prints how many it left
to ``make coverage``. Coverage then judges them as above, so each of them is made once. The runs of
``dv/coverage/skip.txt``, of builds that ``BUILDS`` leaves out and from a random initial state
(``+randinit``) stay in ``make test``. The last stay because only the simulator runs them in four
states, in which an unknown value shows. ``make test`` on its own still runs every listed run in
the simulator. Note that Verilator draws other
random numbers than the simulator from the same seed, so in that call the first seed of each test
runs other traffic than ``make test`` alone would.

In the CI run on this machine the bridge's builds took 365 (large) and 305 (small) CPU seconds and
their runs 912 and 615, and the MMU's builds 247 and 238 CPU seconds and their runs 479 and 271.
The runs that ``make test`` leaves to coverage took about 590 CPU seconds in the simulator, measured
by ``make test`` alone on the lists before the MMU's coverage tests were added.

Switches for working on coverage:

================ ======================================================================
Variable         Effect
================ ======================================================================
``JOBS``         parallel runs and builds (default: the number of cores)
``BUILDS``       builds to make, out of ``large small mmu_large mmu_small``. The runs of
                 the others are reported as not run, and the call fails
``TESTS``        a regular expression on test names that selects the runs. The others are
                 reported as not run, and the call fails
``REUSE_BUILD``  ``1`` keeps a model that is already built
``COVERAGE_ALL`` ``1`` runs every listed entry instead of the first seed of each test
================ ======================================================================

To see which lines are missed, annotate the merged database of a build::

    verilator_coverage --annotate build/coverage/annotate build/coverage/mmu_large/merged.dat

Verilator inlines every task call. To keep the C++ of the MMU's testbench small enough to compile
in a few minutes, ``clb_mmu_tb`` runs each group of tests in a process of its own when it is built
with Verilator, and the simulator calls the groups directly. A new group of tests is added to
``run_top_test`` in the same form.

Other features
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Tests
   * - INCR up to 256 beats, WRAP, FIXED, narrow, unaligned and 4 KB crossing bursts
     - ``test_bursts``, ``test_bursts_gaps``, ``test_random``, ``test_random_strong``
   * - Region rules (secure bit, master mask, tag direction, default region, overlapping regions)
     - ``test_check_fail``, ``test_overlap``, ``test_fault_irq``
   * - Fault record, COUNT and interrupt
     - ``test_fault_irq``, ``test_check_fail``
   * - Same-line hold in one chain and across chains
     - ``link_same_line_chain``, ``link_same_line_chains``
   * - CompAck order and BRESP order per ID
     - ``test_b_order``, ``test_retry_order``, ``link_inorder_send``, ``link_retry_no_block``
   * - CompAck wait bound with failing lines of another chain finishing
     - ``link_ack_beside_failing``
   * - Wait of a failing burst beside back-to-back CompAcks of other chains, in weak and strong mode,
       with Comps returned singly or released in bursts, and with failing bursts of up to 256 beats
     - ``test_fail_wait_beside_ack_stream``, ``test_fail_wait_beside_ack_stream_strong``,
       ``test_fail_wait_comp_bursts``, ``test_fail_wait_long_burst``,
       ``test_fail_wait_long_burst_strong``
   * - Wait of a failing burst that fills the write trackers behind a write held by a late CreditGrant
     - ``test_fail_wait_long_behind_elder``
   * - CompAck wait with one TXRSP credit, returned when the bridge holds none
     - ``test_ack_wait_credit_on_empty``
   * - Two read Retries in one cycle, the older on lane 0
     - ``cov_read_retry_same_cycle``
   * - Check of a pending read held while a commit stops reads
     - ``test_pend_check_held_by_commit``
   * - FAULT_STATUS.COUNT holding at 0xFFFF
     - ``cov_fault_count_saturate``
   * - Unexpected link responses and LINK_ERR
     - ``test_link_err``
   * - Retry in a wrong state (a second Retry, a Retry of a re-sent request, after WriteGrant or after
       read data), dropped without being counted, so that a later extra CreditGrant is dropped too
     - ``link_retry_dropped_read``, ``link_retry_dropped_write``
   * - Retry of a read whose data has been sampled: one edge after its first flit, in the first flit's
       edge, and while its last flit is in the RXDAT buffer
     - ``link_retry_answered_read``
   * - Responses and read data sampled no later than the edge at which the home samples their request
       or re-send, and a Comp sampled no later than the edge at which the home samples the write's
       last data flit, each followed by the home's real answer
     - ``link_early_response``, ``link_early_comp``
   * - A write response in a wrong state on RXRSP lane 0 beside the same write's right response on
       lane 1 in the same cycle (a second WriteGrant, a write Retry or a read Retry beside the Comp, a
       Comp or a WriteGrant with an out-of-range transaction ID beside the first WriteGrant, and in
       case e a Comp beside the Retry of a write sent with allow-retry set), run again until the home
       has put the wrong one on lane 0, each dropped with LINK_ERR while the right one is taken and the
       write completes. In case e the CreditGrant is taken and the write is re-sent once with
       allow-retry clear before its WriteGrant, data, Comp, single CompAck and OKAY response.
     - ``link_dropped_lane_pair``
   * - Re-sent request ahead of new requests after a CreditGrant, with one TXREQ credit
     - ``link_resend_first``, and the home model's check in every test
   * - Valid and credit outputs low in every reset cycle, the first included, at power-up and in
       mid-traffic
     - ``link_reset_first_cycle``
   * - Registers, reset values and the C header
     - ``test_regs``, ``test_apb_reset``
   * - Random initial state
     - ``test_random_init``
   * - Latency and bandwidth targets
     - ``test_latency``, ``perf_read_bw``, ``perf_write_bw``, ``perf_duplex``

Failing write waits
-------------------

The failing write wait tests keep four IDs writing at full rate for 4,000 cycles while failing bursts
are sent on four IDs of their own, each only when its ID has no write outstanding. Half of the
passing bursts are single beats, so that lines are split at full rate in both builds. A failing
burst fails because its region refuses the master or because the region tag is below the write tag.
Two of the four IDs follow each failing burst with a passing write, whose CompAck must come after the
last W beat of the failing burst. The home returns Comps 0 to 2 cycles after the data (or holds them
and releases 16 at a time in ``test_fail_wait_comp_bursts``) and returns a TXRSP credit only when
the bridge holds none, so CompAcks wait back to back. In the small build four data flits a line
limit writes to one line in four cycles, which the CompAcks keep up with, so there the credit is
returned one cycle later. BREADY is held high.

Each run prints the wait of every failing burst, from the later of its last W beat and the CompAck
of the last older line of its chain to its B response, with the longest and the mean. It fails when a
wait exceeds the bound that the interface specification gives for such a burst, 14 + 10 x L cycles
for a burst of L lines (``FW_WAIT_BASE``, ``FW_WAIT_PER_LINE``) and one cycle more for each other B
response sent in that time. A wait that never ends stops the run at the testbench watchdog. The
CompAck wait of every passing line, from the later of its Comp and its elder's CompAck, is printed
too, and ``test_ack_wait_credit_on_empty`` (no failing bursts, no credit delay) checks it against
``FW_ACK_BOUND``, the 14 cycles that the specification gives for four write trackers. The SVA
checker's 4-cycle CompAck rule runs in every one of these tests. Memory, B responses and CompAck
order are checked by the reference model as in the other tests.

The longest waits measured by ``make test`` on the listed seeds of each build are below, in cycles.
The large build's CompAck waits exceed 14 cycles, because up to 64 write trackers can have their
CompAcks due together. That run is listed as ``known-fail`` in ``dv/tests/cases/fail_wait.list``.
With CompAcks always served ahead of failing lines, the weak-mode failing bursts of the large build
wait until the passing traffic stops, more than 4,000 cycles on both seeds, so these tests fail.

=========================================== ============= ============= =============
Test                                        Measures      Large         Small
=========================================== ============= ============= =============
``test_fail_wait_beside_ack_stream``        failing burst 13, 13        8, 8
``test_fail_wait_beside_ack_stream_strong`` failing burst 5, 5          5, 5
``test_fail_wait_comp_bursts``              failing burst 18, 13        8, 8
``test_fail_wait_long_burst``               failing burst 10, 8         6, 8
``test_fail_wait_long_burst_strong``        failing burst 16, 10        4, 4
``test_fail_wait_long_behind_elder``        failing burst 63 (62 lines) 31 (30 lines)
``test_ack_wait_credit_on_empty``           CompAck       54            3
=========================================== ============= ============= =============

System MMU cover points
-----------------------

The MMU's cover points are in ``clb_mmu_cover`` (``dv/mmu/clb_mmu_cover.sv``), which is bound to
``clb_mmu_top`` and so is present in both MMU testbenches. It reads the MMU's ports and, where a case
cannot be seen at the ports, the signals between its units. Each point is a named ``cover property``
whose name begins with ``mmu_``, and ``dv/coverage/mmu_cover_points.txt`` gives the builds in which
it must be hit. Every point must be hit in both MMU builds.

The simulator keeps no cover database, so the module also counts each point. Add ``+COVER_REPORT``
to a run and it prints one ``COVER <name> <count>`` line per point when the run ends, for example::

    tools/sim_mmu_run.sh build/test/cov.log clb_mmu_tb mmu_cov_idt_full 1 0 \
        rtl/clb_mmu.f:dv/mmu/clb_mmu_tb.f -GDATA_W=128 -GNUM_TLB=32 -GNUM_WC=16 -GNUM_WALK=2 \
        -GNUM_AR=8 -GNUM_AW=8 -GNUM_IDT=8 +COVER_REPORT

The table names, for each group of points, tests that hit every point of the group in both builds
on their listed seeds, as counted by the simulator with ``+COVER_REPORT``. A fill is the cycle in
which the TLB or the walk cache writes a new entry. The write error queue alone can never fill,
because every pending local B response holds one of the NUM_IDT ID table entries until it is sent,
NUM_IDT equals NUM_AW in both builds, and two of those responses can wait in the B output register
and its skid entry. ``mmu_werr_full`` therefore counts those two as well.

.. list-table::
   :header-rows: 1
   :widths: 34 44 22

   * - Cover points
     - What they show
     - Tests
   * - ``mmu_fault_s1_trans_l0`` to ``_l3``
     - Stage-1 translation fault at each level, including a block descriptor at level 0 and a level-3 descriptor with bit 1 clear
     - ``mmu_faults_s1``
   * - ``mmu_fault_s1_size_l0`` to ``_l3``
     - Stage-1 address size fault, from a VA beyond T0SZ at level 0 and from an output address above 40 bits at each level
     - ``mmu_faults_s1``
   * - ``mmu_fault_s1_access_l1`` to ``_l3``
     - Stage-1 access flag fault on a 1 GB block, a 2 MB block and a page
     - ``mmu_faults_s1``
   * - ``mmu_fault_s1_perm_l1`` to ``_l3``
     - Stage-1 permission fault at each leaf level
     - ``mmu_faults_s1``
   * - ``mmu_fault_s1_ext_l0`` to ``_l3``
     - SLVERR or DECERR on a stage-1 descriptor read at each level
     - ``mmu_faults_s1``
   * - ``mmu_fault_s2_trans_l0`` to ``_l3``
     - Stage-2 translation fault on the final IPA at each level, including a bad SL0 at level 0
     - ``mmu_faults_s2``
   * - ``mmu_fault_s2_size_l0`` to ``_l3``
     - Stage-2 address size fault, from an IPA beyond VT0SZ at level 0 and from an output address above 40 bits at each level
     - ``mmu_faults_s2``
   * - ``mmu_fault_s2_access_l1`` to ``_l3``
     - Stage-2 access flag fault at each leaf level
     - ``mmu_faults_s2``
   * - ``mmu_fault_s2_perm_l1`` to ``_l3``
     - Stage-2 permission fault at each leaf level
     - ``mmu_faults_s2``
   * - ``mmu_fault_s2_ext_l0`` to ``_l3``
     - SLVERR or DECERR on a stage-2 descriptor read of the final IPA at each level
     - ``mmu_faults_s2``
   * - ``mmu_fault_s1walk_trans``, ``_size``, ``_access``, ``_perm``, ``_ext``
     - Each stage-2 fault type on the IPA of a stage-1 table, recorded with S1WALK
     - ``mmu_faults_s2``, ``mmu_probe_nested_ipa_size_faults``
   * - ``mmu_fault_stream``
     - Stream fault in the global record
     - ``mmu_cov_local_resp_full``, ``mmu_stream_faults``
   * - ``mmu_fault_global_size``
     - Address size fault with ENABLE clear, in the global record
     - ``mmu_stream_faults``, ``mmu_probe_long_bursts``
   * - ``mmu_size_s1_4k``, ``_2m``, ``_1g``
     - Walk ended on a stage-1 page, 2 MB block and 1 GB block
     - ``mmu_faults_s1``, ``mmu_inv_race``
   * - ``mmu_size_s2_4k``, ``_2m``, ``_1g``
     - Walk ended on a stage-2 page, 2 MB block and 1 GB block
     - ``mmu_faults_s2``, ``mmu_inv_race``
   * - ``mmu_size_combined_4k``, ``_2m``, ``_1g``
     - Each combined page size of a translation
     - ``mmu_faults_s1``, ``mmu_faults_s2``
   * - ``mmu_size_nested_4k``, ``_2m``, ``_1g``
     - Each combined page size of a nested translation
     - ``mmu_inv_race``, ``mmu_cov_nested_1g``
   * - ``mmu_inv_all_tlb``, ``_ctx_tlb``, ``_va_tlb``, ``_ipa_tlb``
     - Each command kind removes a TLB entry
     - ``mmu_probe_hot_page_storm``, ``mmu_probe_inv_at_walk_end``
   * - ``mmu_inv_all_wc``, ``_ctx_wc``, ``_va_wc``, ``_ipa_wc``
     - Each command kind removes a walk cache entry
     - ``mmu_cov_inv_fill_sweep``, ``mmu_inv_race``
   * - ``mmu_inv_all_fill``, ``_ctx_fill``, ``_va_fill``, ``_ipa_fill``
     - Each command kind removes a TLB or walk cache fill in the cycle it is written
     - ``mmu_cov_inv_fill_sweep``
   * - ``mmu_inv_all_walk``, ``_ctx_walk``, ``_va_walk``, ``_ipa_walk``
     - Each command kind makes a walk in flight stale
     - ``mmu_cov_inv_fill_sweep``, ``mmu_inv_race``
   * - ``mmu_sync_pending``
     - SYNC written while one is active sets PENDING
     - ``mmu_second_sync_completes_under_traffic``, ``mmu_sync_pair``
   * - ``mmu_sync_pending_ignored``
     - SYNC written while PENDING is set
     - ``mmu_second_sync_completes_under_traffic``, ``mmu_sync_pair``
   * - ``mmu_sync_pending_restart``
     - Active SYNC completes with PENDING set and a new one starts
     - ``mmu_second_sync_completes_under_traffic``, ``mmu_sync_pair``
   * - ``mmu_walk_join``
     - A miss joins a demand walk of its page
     - ``mmu_faults_s1``, ``mmu_faults_s2``
   * - ``mmu_pf_start``
     - Prefetch walk started
     - ``mmu_inv_race``, ``mmu_prefetch``
   * - ``mmu_pf_hit_later``
     - First hit on a prefetched TLB entry
     - ``mmu_prefetch``, ``mmu_probe_hot_page_storm``
   * - ``mmu_pf_fault_dropped``
     - Prefetch walk that faults, dropped without a record
     - ``mmu_prefetch``, ``mmu_probe_hot_page_storm``
   * - ``mmu_pf_to_demand``
     - A demand miss joins a prefetch walk
     - ``mmu_probe_hot_page_storm``, ``mmu_probe_long_stalls``
   * - ``mmu_pf_queue_full``, ``mmu_pf_overflow``
     - Prefetch queue full, and a page dropped from it
     - ``mmu_inv_race``, ``mmu_reg_traffic``
   * - ``mmu_secure_ctrl``
     - Non-secure write to CTRL refused
     - ``mmu_apb_secure``, ``mmu_ns_write_cannot_make_secure``
   * - ``mmu_secure_ctx_reg``
     - Non-secure write to a register of a secure context refused
     - ``mmu_apb_secure``, ``mmu_ns_write_cannot_make_secure``
   * - ``mmu_secure_cfg_ns_clear``
     - Non-secure CFG write that would clear NS refused
     - ``mmu_apb_secure``, ``mmu_ns_write_cannot_make_secure``
   * - ``mmu_secure_stream_old``, ``_stream_new``
     - Non-secure stream entry write refused because the entry names a secure context, or would
     - ``mmu_apb_secure``, ``mmu_ns_write_cannot_make_secure``
   * - ``mmu_ar_after_aw_hold``, ``_hold_fault``
     - Translated read, and faulting read, held by AR_AFTER_AW
     - ``mmu_probe_hot_page_storm``, ``mmu_rand_bypass``
   * - ``mmu_w_dropped``, ``_dropped_burst``
     - W beats of a faulting write dropped, also before WLAST
     - ``mmu_cov_local_resp_full``, ``mmu_faults_s1``
   * - ``mmu_ar_idt_full``, ``mmu_aw_idt_full``
     - ID table of each channel full
     - ``mmu_cov_idt_full``, ``mmu_cov_local_resp_full``
   * - ``mmu_ar_queue_full``, ``mmu_aw_queue_full``
     - Translation queue of each channel full
     - ``mmu_reg_traffic``, ``mmu_reset_mid_traffic``
   * - ``mmu_wdec_full``
     - W forward or drop decisions queued for NUM_AW writes
     - ``mmu_reg_traffic``, ``mmu_second_sync_completes_under_traffic``
   * - ``mmu_rerr_full``
     - Local read error queue full
     - ``mmu_cov_local_resp_full``
   * - ``mmu_werr_full``
     - Local write responses held for NUM_AW writes, counting the two in the B output register and skid
     - ``mmu_cov_local_resp_full``
   * - ``mmu_stall_b``, ``_r``, ``_m_aw``, ``_m_w``, ``_m_ar``, ``_walk_ar``
     - Each ready input held low while its valid is high
     - ``mmu_inv_race``, ``mmu_reg_traffic``
   * - ``mmu_reset_mid_traffic``
     - Reset with bursts queued or walks in flight
     - ``mmu_reset_mid_traffic``, ``mmu_reset_with_partners_mid_burst``

The tests of ``dv/tests/cases/mmu_cov.list`` reach the points that the other lists leave unhit.

======================== =======================================================================
Test                     Stimulus
======================== =======================================================================
mmu_cov_nested_1g        a nested 1 GB stage-1 block over a 1 GB stage-2 block, walked once, then
                         16 bursts across the block, which must make no further walk read
mmu_cov_inv_fill_sweep   one command of each kind written 0 to 7 cycles after the first, second
                         and third walk-port beat of a lone nested walk, one fresh page each time
mmu_cov_idt_full         NUM_IDT + 1 write IDs and as many read IDs against a slave that answers
                         after 300 cycles
mmu_cov_local_resp_full  NUM_AW reads and NUM_AW writes of distinct IDs on an invalid stream,
                         while upstream R and B are held back
mmu_cov_power_up_reset   a random start state, with every ready and valid output checked in the
                         first cycle of reset, which the harness's own check leaves out
======================== =======================================================================

``mmu_cov_power_up_reset`` found the walk port's ARVALID and RREADY high in the first cycle of
reset from some start states, because the reset cleared their registers only at the first clock
edge. Both outputs are now gated by the reset, as the other ready and valid outputs are.
