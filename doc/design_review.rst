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
     - ``test_r1``
   * - R2
     - A read looks up tracker 7, which sends its CompAck while the read waits for a read tracker. The
       read waits for an event that has passed.
     - serious
     - Lookup and allocation are one cycle, and a waiter also takes the broadcast of that cycle.
     - ``test_r2``
   * - R3
     - An ID has one line, head and tail. Its last beat leaves in the cycle a new line of the ID is
       appended, and the new line is never made head.
     - serious
     - An append whose tail leaves the list in that cycle makes the new line the head.
     - ``test_r3``
   * - R4
     - A failing or all-zero-strobe write never releases the writes and reads that wait on its line.
     - serious
     - An all-zero-strobe line is sent as a partial write with no byte enabled. A failing line becomes
       grant-equivalent when its own hold clears and is done in chain order.
     - ``test_r4``
   * - R5
     - Credits used in the order retries arrive: an older same-line write is queued behind younger
       writes that hold every home tracker and wait for its CompAck.
     - serious
     - A write credit goes to the oldest retried write by allocation age.
     - ``link_r5_credit_age``
   * - R6
     - A per-class home obligation lets snooped writes take the tracker owed to a retried non-snooped
       write of the same chain.
     - serious
     - Two classes only (read, write), and a home that owes any credit gives each freed tracker to its
       oldest owed credit first.
     - ``link_r6_class``
   * - R7
     - A two-line burst on an idle ID whose first line fails returns OKAY, because the second line has
       no elder to inherit the error from.
     - serious
     - Each AW reserves a B table entry at acceptance, which collects the errors of its lines.
     - ``test_r7``
   * - R8
     - A held write's younger chain members are sent, fill the home and wait for its CompAck, and the
       older same-line write it waits on finds no tracker.
     - serious
     - In-order send: a write sends only after its chain elder has sent.
     - ``link_r8_inorder``
   * - R9
     - Write slots chosen after the check put the first TXREQ at cycle 7 or 8.
     - serious
     - Allocation at split gives the write buffer slot before the check ends.
     - ``test_r9``, ``test_latency``
   * - R10
     - One RXRSP lane is saturated by WriteGrant and Comp at full write rate.
     - serious
     - RXRSP carries two flits a cycle.
     - ``link_r10_dual_rsp``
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
     - ``test_r12``
   * - R13
     - A one-line RXDAT staging register caps reads near 67% over a credit loop of three cycles.
     - minor
     - The RXDAT buffer holds 8 flits and covers the loop.
     - ``test_r13``
   * - R14
     - A head that moves when a line is freed leaves one idle cycle per line of one ID.
     - minor
     - The head moves when the line is picked for return.
     - ``test_r14``
   * - R15
     - A commit that changes the ordering mode cuts a burst.
     - minor
     - The commit waits until no write line is in flight, the rest of the burst follows the new mode,
       and its B entry keeps its error.
     - ``link_r15_mode_change``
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
     - ``link_r17_no_block``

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
     - ``test_strong_late_read``, ``test_r2``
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
