Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the
plan, and a second time later by reading the plan against the requirements. Each row gives the case
that broke the plan, its severity, the fix now in the design and the test or run that covers it. A
test named here is listed in ``dv/tests/cases/`` and runs under ``make test``, unless the row says
otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Strong mode with every write tracker busy. A write to line X waits without a CAM entry, and a
       later read of X finds nothing and returns stale data. Two FIXED beats to one line can deadlock
       the same way.
     - serious
     - Trackers are taken at split and the CAM insert and lookup happen in the allocation cycle. A
       strong-mode read whose line lies in the range of an older AW that is not fully split is
       pending until that AW is split, and later writes to its line move its hold (see S1).
     - ``test_strong_read_write_waiting``
   * - R2
     - A read looks up tracker 7, which sends its CompAck while the read waits for a read tracker. The
       read waits for an event that has passed.
     - serious
     - Lookup and allocation are one cycle, and a waiter also takes the broadcast of that cycle.
     - ``test_strong_read_tracker_wait``
   * - R3
     - An ID has one line, head and tail. Its last beat leaves in the cycle a new line of the ID is
       appended, and the new line is never made head.
     - serious
     - An append whose tail leaves the list in that cycle makes the new line the head.
     - ``test_reads_back_to_back``
   * - R4
     - A failing or all-zero-strobe write never releases the writes and reads that wait on its line.
     - serious
     - An all-zero-strobe line is sent as a partial write with no byte enabled. A failing line becomes
       grant-equivalent when its own hold clears and is done in chain order.
     - ``test_failing_and_empty_write_release``
   * - R5
     - Credits used in the order retries arrive: an older same-line write is queued behind younger
       writes that hold every home tracker and wait for its CompAck.
     - serious
     - A write credit goes to the oldest retried write by allocation age.
     - ``link_credit_by_age``
   * - R6
     - A per-class home obligation lets snooped writes take the tracker owed to a retried non-snooped
       write of the same chain.
     - serious
     - Two classes only (read, write), and a home that owes any credit gives each freed tracker to its
       oldest owed credit first.
     - ``link_owed_credit_class``
   * - R7
     - A two-line burst on an idle ID whose first line fails returns OKAY, because the second line has
       no elder to inherit the error from.
     - serious
     - Each AW reserves a B table entry at acceptance, which collects the errors of its lines.
     - ``test_burst_first_line_fails``
   * - R8
     - A held write's younger chain members are sent, fill the home and wait for its CompAck, and the
       older same-line write it waits on finds no tracker.
     - serious
     - In-order send: a write sends only after its chain elder has sent.
     - ``link_inorder_send``
   * - R9
     - Write slots chosen after the check put the first TXREQ at cycle 7 or 8.
     - serious
     - Allocation at split gives the write buffer slot before the check ends.
     - ``test_write_latency``, ``test_latency``
   * - R10
     - One RXRSP lane is saturated by WriteGrant and Comp at full write rate.
     - serious
     - RXRSP carries two flits a cycle.
     - ``link_dual_lane_rsp``
   * - R11
     - About 52 of 64 write trackers are busy at 90% of peak, so retries eat the margin.
     - serious
     - Home retry and credit latencies are fixed in the test conditions, and the bridge's share of the
       retried path is kept short.
     - ``perf_write_bw``
   * - R12
     - A failing write completes before its W data, giving BVALID before the last W beat.
     - minor
     - A failing line is done only after all its W beats have arrived.
     - ``test_failing_write_b_after_w``
   * - R13
     - A one-line RXDAT staging register caps reads near 67% over a credit loop of three cycles.
     - minor
     - The RXDAT buffer holds 8 flits and covers the loop.
     - ``test_read_data_rate``
   * - R14
     - A head that moves when a line is freed leaves one idle cycle per line of one ID.
     - minor
     - The head moves when the line is picked for return.
     - ``test_read_stream_no_gap``
   * - R15
     - A commit that changes the ordering mode cuts a burst.
     - minor
     - The commit waits until no write line is in flight, the rest of the burst follows the new mode,
       and its B entry keeps its error.
     - ``link_mode_change_mid_burst``
   * - R16
     - Reads and writes at full rate need more than one TXREQ a cycle with retries.
     - minor
     - No fix. The limit is stated in the specification.
     - ``perf_duplex`` (reports the figure)
   * - R17
     - The same-line hold and in-order send hold back requests behind a held line, which the
       requirement wording seems to forbid.
     - minor
     - Both rules and the deadlock each prevents are stated in the specification. A retried write
       still holds back no younger request.
     - ``link_retry_no_block``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A copy engine sends AW, then AR for the source, and W only after the read data. A COMMIT that
       stops both splitters, or a strong-mode read that waits for every older AW to be split, hangs the
       port.
     - serious
     - A commit stops reads only after every split write has its data. A strong-mode read is compared
       with the line ranges of older unsplit AWs. One that overlaps takes a read tracker as a pending
       read, so it holds back no later read, and a commit does not wait for it.
     - ``test_copy_engine`` (plain, with a COMMIT, and in strong mode with every write tracker busy)
   * - S2
     - The CAM keeps only a youngest flag, so a read looked up late either waits for a younger write
       (hang) or misses the older one (stale data).
     - serious
     - Each CAM entry holds its AW sequence number and the successor's, and each read is stamped at
       acceptance. The lookup returns the youngest same-line entry older than the stamp.
     - ``test_strong_late_read``, ``test_strong_read_tracker_wait``
   * - S3
     - Two bursts of one ID finish while BREADY is low, the younger with OKAY and the older with
       SLVERR, and an arbiter over ready entries sends them swapped.
     - serious
     - Ready B entries leave through a FIFO in completion order, which is AW order per ID.
     - ``test_b_order``
   * - S4
     - A commit ends between two shadow writes of one region update and activates a half-written
       region.
     - serious
     - Writes to CTRL and the region registers return PSLVERR while a commit is busy.
     - ``test_commit_wait_w``, ``test_commit_credit_wait``
   * - S5
     - A failing write in a chain never sends, so the writes behind it either wait for CompAcks or
       overtake their elders and fill a four-tracker home.
     - serious
     - A failing write counts as sent once its own chain elder counts as sent and its own same-line
       hold is clear. Without the hold condition the write tracker's own testbench hung the same way,
       through a failing line whose hold waited on a retried write.
     - ``link_fail_middle``, the write tracker's own testbench, message model
   * - S6
     - Retry carries no transaction ID, and with one added, retries that arrive out of request order
       still give a credit to the wrong write and deadlock.
     - serious
     - Retry carries the transaction ID, and the home returns Retries of one class in request order.
     - ``test_retry_order``, message model

Review of the strong-mode read change
-------------------------------------

The pending read of S1 changed the architecture, so the change was reviewed on its own by a reviewer
who had only the requirements and the amended plan. A6 was found while the change was built, by a
directed case that hung under the first version of the release rule.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A read pends on AW A, whose first lines are split. A COMMIT stops the write splitter, so A is
       never fully split, the read never leaves the pending state and the drain waits for it.
     - serious
     - A pending read is checked when it leaves the pending state, under the table active then, and
       the drain does not count it.
     - ``test_pend_commit_checks_new_table``, ``test_pend_read_beside_unsplit_write_commit``
   * - A2
     - AW A covers L0 to L7 and L0 to L3 are split. A read of L1 pends. No later allocation matches
       L1, so the read has no hold and returns stale data.
     - serious
     - A pending read makes the stamped CAM lookup at allocation too. Later allocations only move its
       hold to younger writes that are still older than the read.
     - ``test_pend_read_waits_split_line``, ``test_pend_hold_moves_to_youngest``
   * - A3
     - AW A is split and its W data waits on read R2, which is not split when a COMMIT stops both
       splitters.
     - serious
     - Already handled: a commit stops the read splitter only once every split write has its data.
     - ``test_pend_commit_w_waits_read``
   * - A4
     - A read waits while more AWs are accepted than half the sequence space, so a younger AW
       compares as older.
     - serious
     - Pending stamps count in the stamp-gap stall of AW acceptance. AW acceptance also stops while
       four AWs are not fully split, so the gap stays far below half the space (assertion
       ``split_slots_a``).
     - ``test_pend_seq_wrap``
   * - A5
     - AW A (64 lines) is split and its W data waits on read R2. Other masters send 96 reads of A's
       lines, each held, and R2 finds no read tracker.
     - serious
     - No fix in finite storage. Pending is a state of any read tracker with no separate limit, and
       the specification gives the rule for masters. The largest legal case must complete.
     - ``test_pend_held_reads_one_free``, ``test_random_strong_w_after_r_tight``
   * - A6
     - Strong mode. AW P, then AW Y of one line L, then AW Z of other lines whose W data waits on read
       R of L. With a release rule of "every older AW fully split", R waits for Z, Z for its data and
       the data for R.
     - serious
     - A pending read leaves the pending state once every older AW whose line range covers its line
       is fully split. Only those AWs can move its hold, so ordering is unchanged.
     - ``test_pend_unrelated_write_waits_read``

Code review
-----------

A review of the RTL and the testbench, after the block first ran end to end, found these faults. C6
to C8 were found later, by reasoning and by tests of failing writes beside a stream of CompAcks.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Strong mode. Master 0 sends AW0 (INCR256 of 32-byte beats) and its W data only after the R
       data of its later read AR_b. Master 1 reads a line of the unsplit half of AW0 (AR_a). AR_a held
       at the read splitter stops AR_b, and the port hangs.
     - serious
     - The pending read of S1 and A1 to A6.
     - ``test_pend_read_beside_unsplit_write``, ``test_random_strong_w_after_r``
   * - C2
     - The reference model tied read data to link reads by line address, so random tests could not
       carry two reads of one line on different IDs.
     - testbench
     - The model pairs each returned line with a distinct link read of its line and checks the data
       against its own memory image.
     - ``test_same_line_reads``, ``test_random``, ``test_random_strong``
   * - C3
     - The home sends the flits of two reads alternately. The final flit of the stray read opened a
       packet, and every later read's data was dropped until reset.
     - minor
     - A flit is taken only as the next beat of its packet, so stray flits are dropped, set LINK_ERR
       and leave other reads running.
     - ``test_link_err_interleave``
   * - C4
     - Ordered write bandwidth passed its 90% target by 0.4 points on one seed, and an earlier build
       measured 89.98%.
     - major
     - Write data is sent oldest granted line first, a tracker is offered again the cycle after its
       CompAck, a Comp is acknowledged in the cycle it arrives, and a CreditGrant is used for a resend
       in the cycle after it arrives.
     - ``perf_write_bw`` on five seeds per build
   * - C5
     - The FIFO read index of a depth that is not a power of two was not bounded for synthesis.
     - minor
     - The read is a decoded AND-OR over exactly the entries of the array.
     - ``make elab`` (no warning)
   * - C6
     - Weak mode, large build. Four IDs write at full rate, the home returns a TXRSP credit only when
       the bridge holds none, and a one-line burst on a fifth ID fails its region check. CompAcks
       always went ahead of failing lines and each stayed offered until a credit came, so they never
       paused, and the failing burst's B came only after the traffic stopped (4,131 cycles).
     - major
     - After a CompAck is taken while a failing line is ready, the next cycle belongs to the failing
       lines, so the two take turns. The wait is proved at four write trackers (``wr_failtime``).
     - ``test_fail_wait_beside_ack_stream``, ``test_fail_wait_comp_bursts``
   * - C7
     - The same home. The specification's 4-cycle CompAck rule counted the cycle in which the link
       takes another CompAck into its TXRSP register, so a CompAck behind others broke it, and the
       14-cycle bound at the ports held only for four write trackers.
     - minor
     - The rule leaves that cycle out, as the SVA checker now does, and the 14-cycle bound is stated
       for four write trackers only.
     - ``test_ack_wait_credit_on_empty``
   * - C8
     - The same home, full-size builds. The specification gave no CompAck bound at the ports there
       beyond the 4-cycle rule, which leaves out every cycle in which another CompAck is sent, so a
       pick that served some trackers again and again would have met it while one CompAck waited
       without limit.
     - minor
     - The specification states the round-robin order in which due CompAcks are sent, which the
       acknowledge pick already kept, so at most NUM_WR - 1 other CompAcks go first.
     - ``test_ack_order_credit_on_empty`` and the other failing-write wait tests, both builds

Review of the system MMU plan
-----------------------------

The system MMU's plan was reviewed before its design work by one reviewer who had only the
requirements and the plan. The reviewer worked cases through it and recomputed its budgets, which hold
in steady state: a prefetch with a warm walk cache ends at most about 20 cycles late for one write
stream at full rate, and two queued bursts cover that. Each row below was fixed in the plan before the
RTL was written. The tests are in ``dv/tests/cases/mmu_review.list``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Nested context. A cached stage-1 level-2 entry points to a level-3 table reached through a 2 MB
       stage-2 block. The block is moved, the IPA is invalidated and synced, and the old page is given
       to another guest. A later walk starts from the cached entry and reads its descriptor from that
       guest's memory.
     - serious
     - An IPA invalidation also removes every stage-1 walk cache entry of the context.
     - ``mmu_ipa_inv_drops_s1_walk_cache``
   * - M2
     - Stage 1 maps a 2 MB block through 4 KB stage-2 pages, so two reads fill two TLB entries. A VA
       invalidation at the block's base removes only the first, and after SYNC a read still hits the
       second.
     - serious
     - Each TLB entry keeps its stage-1 size, and VA invalidations match under it.
     - ``mmu_va_inv_covers_split_block``
   * - M3
     - A non-secure write clears a context's NS bit and points its table base at secure memory, or
       makes a stream entry name a secure context, because only the old value was checked.
     - serious
     - A non-secure write is also refused when the value written clears an NS bit or names a secure
       context. CTRL is secure-only.
     - ``mmu_ns_write_cannot_make_secure``
   * - M4
     - A SYNC written while another is active. One generation bit cannot hold a third generation, so
       the second SYNC mixes old and new transactions or waits on a generation that never drains under
       streaming traffic.
     - serious
     - The second SYNC sets a pending bit, and the generation flips again only when the active one has
       drained.
     - ``mmu_second_sync_completes_under_traffic``
   * - M5
     - The MMU alone is reset in mid-traffic. A walk-port beat from before the reset is taken as the
       first descriptor after it under the same ARID, and a write burst cut after 5 of 16 W beats
       leaves the downstream slave waiting.
     - serious
     - The masters, the downstream slave and the walk port's memory path are reset in the same cycles
       as the MMU. The specification states this as an integration rule, and the testbench applies it.
     - ``mmu_reset_with_partners_mid_burst``
   * - M6
     - A hit that fails its permissions cannot report the fault's level and IPA, which the TLB entry
       does not keep.
     - minor
     - Such a hit is walked like a miss, and the walk's result gives the level and IPA.
     - ``mmu_perm_fault_on_hit_reports_level``
   * - M7
     - A read that hits is issued while an older write to its line waits behind a write miss at the
       head of the AW queue, so the bridge's strong-mode rule no longer holds behind the MMU.
     - major
     - CTRL.AR_AFTER_AW keeps every read behind each AW accepted before it. With the bit clear the
       channels are independent, as on any AXI path.
     - ``mmu_read_waits_for_older_write``
   * - M8
     - The plan's 3-cycle latency on a hit held only without an output register.
     - minor
     - The figure is 4 cycles with registered outputs.
     - ``mmu_perf_hit_latency``

Review of the directory home node plan
--------------------------------------

The home node's plan was reviewed before its design work by one reviewer who had the requirements,
the plan and the bridge's link specification. A WriteBack crossing a snoop, a CleanUnique that loses
its copy, ReadOnce and partial WriteUnique against dirty lines, and races on victim lines all held
under chaining in lookup order with Comp after every snoop response. Each row below was fixed in the
plan before the RTL was written. The tests are in ``dv/tests/cases/hn_review.list``, and the model
runs are those of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Bridge P writes line A then B, bridge Q writes B then A, and the trackers are full. The first
       write of each is retried, and while their credits travel the second writes take freed
       trackers and are granted. The re-sent writes link behind them, and each bridge holds its
       younger CompAck for its elder.
     - serious
     - The home never sends Retry. A request waits at the head of its port queue for a tracker,
       held back by link credits, so each port's requests are looked up in send order and every wait
       points to an earlier lookup.
     - ``hn_h1_crossing_chains``, model runs ``hn_msg_cross`` (passes) and ``hn_msg_cross_retry``
       (fails as it must)
   * - H2
     - A WriteUniqueFull to X misses and writes no entry. The ReadShared to X right behind it reads
       the set without a stall, misses the write in the line CAM, becomes a second head and reads
       memory before the write reaches it, so a cache holds stale data as unique.
     - serious
     - A lookup does not read a set while an older lookup of that set has not passed its write stage,
       written or not. A request that skips the lookup is held the same way, by set rather than by
       line, because a decision can evict any line of its set.
     - ``hn_h2_read_behind_write_miss``, model runs ``hn_pipe``, ``hn_pipe_no_set_hazard`` and
       ``hn_pipe_no_line_hazard`` (the last two fail as they must)
   * - H3
     - Warm caches make nearly every allocating read evict, and a dirty eviction lives 30 to 75
       cycles, so a pool of four eviction trackers allows 0.05 to 0.13 allocations a cycle, and a
       replayed request can lose every race for a freed tracker.
     - serious
     - Any free tracker serves an eviction, and NUM_EVT are kept for evictions only. A request that
       finds no usable way or tracker parks, oldest first, and re-enters ahead of new requests when
       a tracker ends. A budget for allocating misses is set.
     - ``hn_h3_full_sets_dirty_victims`` (misses its rate and wait bound, a known issue), model
       runs ``hn_pipe`` and ``hn_pipe_victim_recorded`` (fails as it must)
   * - H4
     - A line written whole into a one-port bank and read back takes 5 to 6 cycles from memory
       RLAST to the last data flit, against a budget of 4.
     - minor
     - The budget is 6 cycles.
     - ``hn_h4_rlast_to_last_flit``
