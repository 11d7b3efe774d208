Calella-IOCB interface specification
====================================

Calella-IOCB is an I/O-coherent bridge. It has one AXI4 slave port for the media masters of a
smart-TV SoC and one master port on a credit-based coherent link toward a home node. Every AXI burst
is cut into 64-byte line requests. Each line is checked against a table of secure-content regions
before it asks for ownership, it carries the master's 3-bit content-protection tag downstream, and it
goes out as a snooped or non-snooped request. Writes on one ordering chain become visible at the home
in the order they were issued, because the bridge sends their completion acknowledges (CompAck) in
chain order. An APB4 port programs the region table and reads the fault record.

This document describes everything that can be seen at the ports. It is written so that you can
build a testbench and a reference model from it without reading the RTL.

Builds
------

The block is one RTL description with four top-level parameters. Two builds are shipped.

============== ============================ ======= =======
Parameter      Meaning                      Large   Small
============== ============================ ======= =======
DATA_W         AXI and link data width      256     128
NUM_RD         read lines in flight         96      48
NUM_WR         write lines in flight        64      32
NUM_REGIONS    secure-content regions       32      16
============== ============================ ======= =======

The following are fixed in every build: a 40-bit address, 8-bit AXI IDs, 6-bit AxUSER, 64-byte
lines. A line is BEATS_PER_LINE = 512 / DATA_W link beats (2 in the large build, 4 in the small
build).

Clock and reset
---------------

There is one clock, ``i_clk``, with a target of 360 MHz, and one synchronous active-low reset,
``i_rst_n``, for the whole block including the APB registers.

While ``i_rst_n`` is low:

- every ready output (AWREADY, WREADY, ARREADY, PREADY) is low, so no port accepts a transfer,
- BVALID, RVALID and every link valid are low, and no link credit is returned,
- every tracker is freed, every link credit counter is cleared, the fault record is cleared and every
  register returns to its reset value.

A reset discards every transaction in flight. Granted lines and link credits do not survive a reset
on one side only, so the link partner (the home node) must be held in reset in the same cycles as the
bridge, and the AXI masters must abandon their outstanding transactions. After the reset ends, the
bridge hands out its receive credits again from zero and the home hands out its own. A transfer
presented in the first cycle after reset is accepted as soon as the port's ready is high, which can be
that first cycle.

Ports
-----

AXI4 slave
~~~~~~~~~~

The AXI channels use the usual AXI4 names with an ``i_`` or ``o_`` prefix. The port has no AxLOCK,
AxCACHE, AxQOS or AxREGION inputs. Exclusive accesses are not supported.

=============== ===== ============ =====================================================
Signal          Dir   Width        Notes
=============== ===== ============ =====================================================
i_awid, i_arid  in    8
i_awaddr,       in    40
i_araddr
i_awlen,        in    8            1 to 256 beats for INCR, 2, 4, 8 or 16 for WRAP,
i_arlen                            1 to 16 for FIXED
i_awsize,       in    3            up to DATA_W / 8 bytes
i_arsize
i_awburst,      in    2            FIXED, INCR, WRAP
i_arburst
i_awprot,       in    3            bit 1 set means non-secure
i_arprot
i_awuser,       in    6            [5:3] master number, [2:0] content-protection tag
i_aruser
i_wdata,        in/   DATA_W
o_rdata         out
i_wstrb         in    DATA_W / 8
o_bresp,        out   2            OKAY or SLVERR
o_rresp
=============== ===== ============ =====================================================

APB4 slave
~~~~~~~~~~

``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr`` (12 bits), ``i_pwdata`` (32 bits), ``i_pstrb``
(4 bits), ``i_pprot`` (3 bits), ``o_pready``, ``o_prdata`` (32 bits) and ``o_pslverr`` follow APB4.
``o_irq`` is a level interrupt.

Coherent link
~~~~~~~~~~~~~

The link types are defined in the package ``clb_link_pkg``.

================ ===== ================================================================
Signal           Dir   Contents
================ ===== ================================================================
o_txreq_valid    out   a request flit this cycle
o_txreq          out   ``txreq_t``: op, txn_id, line, tag, master, non_secure, allow_retry
i_txreq_lcrd     in    one TXREQ link credit returned by the home
o_txdat_valid    out   a write data flit this cycle
o_txdat          out   ``txdat_t``: dbid, beat, last
o_txdat_data     out   DATA_W bits of data
o_txdat_be       out   DATA_W / 8 byte enables
i_txdat_lcrd     in    one TXDAT link credit returned
o_txrsp_valid    out   a CompAck flit this cycle
o_txrsp          out   ``txrsp_t``: dbid
i_txrsp_lcrd     in    one TXRSP link credit returned
i_rxrsp_valid    in    2 bits, one per response lane
i_rxrsp          in    two ``rxrsp_t``: kind, cls, txn_id, dbid, err
o_rxrsp_lcrd     out   2 bits, one credit per lane
i_rxdat_valid    in    a read data flit this cycle
i_rxdat          in    ``rxdat_t``: txn_id, beat, err, last
i_rxdat_data     in    DATA_W bits of data
o_rxdat_lcrd     out   one RXDAT credit returned to the home
================ ===== ================================================================

AXI behaviour
-------------

Acceptance
~~~~~~~~~~

AR, AW and W are accepted independently, with these limits:

- An AW is accepted only while one of NUM_WR write response entries is free. The entry is held until
  its B response is accepted. Because of this a CompAck never waits for BREADY.
- W beats are accepted in AW order. A W beat whose AW has not been accepted yet waits, as AXI allows.
- AR and AW can also wait while the trackers are full or while a commit is in progress (see
  Registers).

Line splitting
~~~~~~~~~~~~~~

Every burst is cut into line requests in address order:

- INCR and WRAP start a new line whenever the beat address leaves the current 64-byte line. A WRAP
  burst that starts in the middle of a line returns to that line at its end, and that return is a
  separate, final line request.
- FIXED makes one line request per beat, even when every beat hits the same line.
- Narrow and unaligned beats stay inside their line. An INCR burst that crosses a 4 KB boundary is not
  rejected: its lines simply follow its address sequence and each is checked on its own.

Each line request is checked, sent and completed on its own, and the AXI response is put together
from the results of its lines.

Read data
~~~~~~~~~

Read data of one ID is returned in AR order. Data of different IDs can interleave, but only at line
boundaries: the beats of one line of one burst are always sent back to back. RLAST is set on the
final beat of the burst. A beat's data is taken from the line at the beat's address, so narrow beats
carry their bytes on the usual byte lanes. A line whose check fails, or whose read data comes back with
an error, returns SLVERR on every beat of that line, and a failing line returns zero data.

Write data and responses
~~~~~~~~~~~~~~~~~~~~~~~~

W beats are merged into their line with WSTRB. Strobes outside the bytes that a beat can carry (from
its address and AxSIZE) are ignored. A line whose 64 strobes are all set is sent as a full write, any
other line as a partial write. A line with no strobe set at all is sent as a partial write with no byte
enabled and completes normally.

The B response of a burst is sent after every line of the burst is done. A passing line is done when
its CompAck has been sent. A failing line is done when all of its W beats have arrived and every older
line of its chain is done. BRESP is SLVERR when any line failed its check or came back with an error,
and OKAY otherwise. B responses of one ID leave in AW order, even when BREADY is held low while later
bursts finish.

A failing line is ready to finish once its data is complete, its older chain lines are done and its
same-line hold is clear. Failing lines and CompAcks take turns. A ready failing line waits for at
most one CompAck offer, which stays offered until the link takes it, and the cycle after that
CompAck is taken belongs to the failing lines. Failing lines of different chains that are ready
together finish in round-robin order of their write trackers. While the link refuses a CompAck for
at most two cycles in a row, each failing line that finishes first costs at most 4 cycles. With four
write trackers a ready failing line finishes within 9 cycles (``make formal``, task
``wr_failtime``).

With BREADY held high and a home that returns a TXRSP credit whenever the bridge holds none, the B
response of a burst whose every line fails, on an ID with no older outstanding write, is sent at
most 14 + 10 x L cycles after the later of its last W beat and the CompAck on TXRSP of the last older
write line of its chain, where L is the number of lines of the burst that are not yet done when that
count starts (at most the burst's length). In strong mode all writes are one chain. The bound holds
while no failing line of another chain is ready, and each one that finishes first adds up to 4
cycles. It also assumes that every line of the burst holds a write tracker and its check result when
its data completes. A line that still waits for a free write tracker then waits as long as the home
keeps the trackers of other writes. The bound is added up in Formal checks, section "Failing bursts
at the ports".

Region check
------------

The region table has NUM_REGIONS entries. Each has an enable, a base and a size at 64-byte
granularity, a secure bit, an 8-bit allowed-master mask, a 3-bit tag and a snooped attribute. A line
matches a region when the region is enabled and ``base <= line address < base + size``. Regions can
overlap, and one burst can cover several regions.

A region passes a request when all of these hold:

- If the region is secure, the request is secure (AxPROT[1] = 0).
- The mask bit of the request's master (AxUSER[5:3]) is set.
- For a write, the region tag is at least the request tag. For a read, the request tag is at least the
  region tag. Tags therefore never flow down on writes nor up on reads.

A line passes when it passes every region it matches. A line that matches no region is checked against
the default region, which is non-secure, open to all masters, tag 0 and snooped.

A line is sent non-snooped (ReadNoSnoop or WriteNoSnoop) when any region it matches is non-snooped or
has a nonzero tag, because protected regions are reached only by non-snooped requests. Otherwise it is
sent snooped (ReadOnce, WriteUniqueFull or WriteUniquePtl). The tag on the link is always the
request's own AxUSER tag, and the master number and non-secure bit are copied from AxUSER[5:3] and
AxPROT[1].

A failing line sends nothing downstream. A failing write line drops its data but keeps its place in
its chain, so lines behind it are not reordered. A failing line is recorded in the fault registers.

Ordering
--------

Chains
~~~~~~

Write lines are ordered in chains. In weak mode (CTRL.STRONG = 0) each AXI ID is a chain. In strong
mode there is one chain for the whole port. Within a chain the lines are in AW order and, inside a
burst, in address-sequence order.

The home observes a write when the bridge sends its CompAck. The bridge sends CompAcks strictly in
chain order, so the writes of one chain are observed in issue order. Ownership requests of one chain
still overlap: a write sends its request as soon as the write before it in its chain has sent its own
first request. A failing write sends nothing, and it counts as sent once the write before it has sent
and its own same-line hold (below) is clear, the same wait that a passing write has before it sends. A write that the home
retries has sent, so it does not hold back the requests of younger writes. It does hold back their
CompAcks, because they must wait for its own.

Same-line hold
~~~~~~~~~~~~~~

A write line does not send its request until every older write to the same line, in any chain, has
been granted (WriteGrant) or has failed its check. Without this rule a younger write could be granted
first and hold the line that the older write needs, while it waits for the older write's CompAck. With
the rule, the holder of a line is always older than every write that waits for it, so waits form no
cycle. Note that, together with in-order send, a held line holds back the requests of the rest of its
chain, which costs throughput only when one chain writes one line twice within one grant latency.

Reads against writes
~~~~~~~~~~~~~~~~~~~~

In weak mode the order of a read and a write to the same address is free: the read can return the
data from before or after the write.

In strong mode a read does not pass an older write to the same line. A write is older than a read when
its AW was accepted in an earlier cycle than the AR or in the same cycle. Such a read returns data
that includes that write and every older write of the port. The read waits until the write is done.
A read that overlaps no line of an older write is not held, even when older writes are still waiting
for trackers or for W data, so a master may make its W data depend on such a read.

A held read takes a read tracker when it is split and waits there, so it does not hold back the reads
that arrive after it. Only the R data of its own ID waits for it, as AXI ordering requires. This is
also true when the older write is part of a burst that is not yet fully split into lines, because the
burst waits for free write trackers. Such a read is pending:

- It sends no request on the link, and it is not checked against the region table.
- It leaves the pending state when every AW accepted before it whose burst covers its line has been
  fully split. It is then checked, so a failing pending read is recorded in the fault registers only
  at that point.
- It then waits until the youngest older write to its line, if there is one, is done, and sends its
  request.

Each held read keeps a read tracker until its write is done, and there are NUM_RD read trackers. In
strong mode a master must therefore not make its W data depend on either of these reads:

- a read that reaches the port behind more held reads than there are free read trackers
- a read on the same AXI ID as a held read, because its R data returns after that of the held read

The pending state can be seen at the ports. A read of a line in a burst that is not fully split,
while every write tracker is held, sends no request on TXREQ, and a later read of another line and ID
returns its data. The pending read's request follows the CompAck of the youngest older write to its line. A
commit started while the read is pending ends without it, and a failing pending read sets
FAULT_STATUS.VALID only after the burst is fully split.

A write line sends its request only after all of its W beats have arrived. A write whose W data
waits for a read (a read-modify-write master) therefore holds no line at the home and cannot block
that read, whichever of the two is older.

Same address, several writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writes of one chain to the same byte leave the value of the youngest write. Writes of different
chains to the same byte leave the value of one of them, and which one is free. The home serializes
writes to one line, because it holds a granted line until its CompAck.

Why these rules
~~~~~~~~~~~~~~~

The ordering rules above were checked with two protocol models before the write tracker was built
(``make model``, outside CI). The message model runs four writes over two lines and two chains against
a home that keeps the home obligations below, once with two trackers, where the writes compete for
them, and once with four, where only the home's own retries take a tracker away. It finds a deadlock when any one of
these is dropped: in-order send, the same-line hold, credits given by allocation age, and the hold
condition on a failing write. The last one was found by the model, and it is why a failing write
counts as sent only once its own hold is clear. The cycle model runs the write tracker's pipeline with
three trackers. It shows that a write allocated in the cycle its elder sends its first request must
see the elder as sent, or it waits forever. Reads, W data timing and link credits are left out of both
models and are covered by the tests.

Mode changes
~~~~~~~~~~~~

The ordering mode changes only at a commit (see Registers). A commit that changes the mode waits until
no write line is in flight, so a chain never mixes modes. A burst cut by the commit continues under the
new mode with its error status kept. Every line, read or write, follows the mode that is active when
it is split. A read accepted in strong mode but split after a commit to weak mode is therefore not
ordered against older writes. A read that is pending when the commit starts was split in strong mode,
so it stays ordered against every older write to its line.

Coherent link
-------------

Flits and credits
~~~~~~~~~~~~~~~~~

Each channel carries at most one flit a cycle, except RXRSP, which has two lanes. A flit is valid for
exactly the cycle in which its valid is high. There is no ready signal: the sender may send only while
it holds a link credit of that channel (or lane), and the receiver returns one credit, as a one-cycle
pulse on its credit signal, for every buffer entry it frees. A credit whose pulse is sampled at edge t
is held from edge t + 1, and a flit that uses it is sampled at edge t + 2 or later.

============ ============ ================ ================================================
Channel      Sender       Credits start    Credit count
============ ============ ================ ================================================
TXREQ        bridge       0 after reset    given by the home, at most 15 outstanding
TXDAT        bridge       0 after reset    given by the home, at most 15 outstanding
TXRSP        bridge       0 after reset    given by the home, at most 15 outstanding
RXRSP        home         0 after reset    4 per lane, handed out by the bridge after reset
RXDAT        home         0 after reset    8, handed out by the bridge after reset
============ ============ ================ ================================================

After reset the bridge hands out its receive credits one pulse a cycle per lane. It returns a RXRSP
credit once the response is processed and a RXDAT credit once the flit leaves its 8-entry buffer, which
covers the credit loop so that read data can arrive every cycle.

Transaction IDs and opcodes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 8-bit transaction ID is the write bit (1 for writes) above the 7-bit tracker index. Read indices
are below NUM_RD and write indices below NUM_WR. A tracker index is reused only after the transaction
ends.

==================== ====== ====================================================
Opcode               Class  Sent for
==================== ====== ====================================================
ReadOnce             read   a passing read line to snooped memory
ReadNoSnoop          read   a passing read line to non-snooped memory
WriteUniqueFull      write  a passing snooped write line with all 64 strobes set
WriteUniquePtl       write  any other passing snooped write line
WriteNoSnoop         write  a passing non-snooped write line
==================== ====== ====================================================

The request flit carries the line address (address bits [39:6]), the tag, the master, the
non-secure bit and allow-retry. A first request is sent with allow-retry set. A request re-sent after
a Retry is sent with allow-retry clear.

Read flow
~~~~~~~~~

1. The bridge sends ReadOnce or ReadNoSnoop.
2. The home either returns the line on RXDAT or sends Retry (class read, with the transaction ID).
3. The line comes back as BEATS_PER_LINE flits with the transaction ID, in beat order 0 first, with
   ``last`` on the final flit. The flits of one line are not interleaved with those of another line.
   ``err`` on any flit makes the line return SLVERR, and the data of such a line is not defined. A read
   takes no other response.

Write flow
~~~~~~~~~~

1. The bridge sends WriteUniqueFull, WriteUniquePtl or WriteNoSnoop.
2. The home sends WriteGrant with the transaction ID and a buffer ID (dbid), or Retry (class write, with
   the transaction ID).
3. After the WriteGrant the bridge sends BEATS_PER_LINE TXDAT flits to that dbid, beat 0 first,
   ``last`` on the final one, with the byte enables of the line. Flits of different lines are not
   interleaved, but the flits of one line can pause while the bridge has no TXDAT credit.
4. After it has all the data the home sends Comp with the transaction ID and an error bit. With the
   error bit set the burst returns SLVERR. Whether the home kept the data is up to the home.
5. The bridge sends CompAck with the dbid once the write has its Comp and every older write of its
   chain has been acknowledged or has completed as a failing line. The CompAck always comes after all
   the line's data. From the later of these two events the CompAck is sent within 4 cycles, not
   counting cycles in which the bridge holds no TXRSP credit, cycles in which another CompAck is
   sent, and the cycle before each of those, in which the link takes that CompAck into its TXRSP
   register. A failing line of another chain can add at most one cycle for each other CompAck sent
   during the wait. That cycle is the one in which the other CompAck is on TXRSP, so it is already
   left out of the count and the 4-cycle bound holds with failing lines.

   With four write trackers, as in the formal proofs, and a home that returns a TXRSP credit
   whenever the bridge holds none, the CompAck is on TXRSP at most 14 cycles after the later of the
   Comp on RXRSP and the CompAck of the last older write of its chain. It is added up from the proved
   bounds of the link and the write tracker, and it includes the RXRSP and TXRSP register stages and
   the turns of the other three trackers' CompAcks. With more write trackers more CompAcks can be
   due together, and each one sent first adds its own cycles and the wait for the home's credit, so
   no bound in cycles at the ports is given for the full-size builds. There the 4-cycle rule above
   applies, and the order rule below bounds the wait in CompAcks.

   CompAcks that are due together are sent in round-robin order of their write trackers. At the
   ports a CompAck belongs to the tracker named by the low seven bits of the transaction ID of the
   WriteGrant that gave its dbid, and its write is the one that WriteGrant answered. A passing write
   whose last older write of its chain was acknowledged (or which has no older write) is due from
   the later of the cycle after its Comp is on RXRSP and the cycle in which the CompAck of that
   older write is on TXRSP. Take the CompAcks on TXRSP after the due cycle, up to and including the
   waiting write's own. Counted from the first of them, each one's tracker index lies further round
   than the one before, in rising order with wrap-around from NUM_WR - 1 to 0, and the last one is
   less than a full turn from the first. No other tracker therefore has two CompAcks sent while one
   waits, and at most NUM_WR - 1 other CompAcks (63 in the large build, 31 in the small) are sent
   before it, whatever the TXRSP credits and failing lines do. Behind a failing older write the
   wait starts when that write completes, which the ports do not show, so no count is given there.

Retry and credit grants
~~~~~~~~~~~~~~~~~~~~~~~

A Retry of class C is later followed by exactly one CreditGrant of class C. The credit is not tied to
the retried transaction. The bridge gives a read credit to the read retried first, and of two Retries
that arrive in one cycle, the one on lane 0 counts as first. The write credit goes to the oldest
write, by split order, that is retried when the re-send is chosen; a write retried in the
CreditGrant's own cycle may be passed over for one retried earlier. The re-sent request goes out with
allow-retry clear. If the CreditGrant is sampled at clock edge t, no new request of either class is
sampled on TXREQ from edge t + 3 until that re-send has been sent. Several CreditGrants can be
outstanding. A CreditGrant may arrive in the same cycle as the Retry it answers, on the other lane.

Home obligations
~~~~~~~~~~~~~~~~

The bridge is free of deadlock only with a home that keeps these rules. They are part of this
interface.

- Every CreditGrant reserves a home tracker. A request sent with allow-retry clear is never retried.
- Retries of one class are returned in the order of their requests.
- While it owes any credit, the home gives each freed tracker to its oldest owed credit before it
  accepts a new request. This stops younger writes from taking every tracker from a retried elder.
- The home holds a granted line from WriteGrant to CompAck, and grants another request for that line
  only after that CompAck.
- Comp for a write is sent only after all of its data has arrived.
- The flits of one read are sent in beat order and not interleaved with other reads.
- The home never sends more link credits than the counts in the table above.

Unexpected responses
~~~~~~~~~~~~~~~~~~~~

A response that the bridge does not expect is dropped and sets the sticky STATUS.LINK_ERR bit. This
covers a transaction ID out of range, a kind or class that does not match the transaction ID's write
bit (WriteGrant or Comp for a read, Retry of the other class), a CreditGrant of a class that has no
Retry outstanding, and a response for a tracker in the wrong state (for example a second WriteGrant,
a Comp before the WriteGrant, a Retry of a request sent with allow-retry clear, read data for a read
that was not sent).

Each response is judged on its own against the state of its tracker. When both RXRSP lanes carry a
response for one tracker in the same cycle, lane 0 counts as first. The response on lane 1 is then
dropped if the one on lane 0 is taken, and is judged as if it came alone if the one on lane 0 is
dropped.

A response is judged against what the home could have seen when the response was sampled. A
response or read data flit sampled at or before the clock edge at which the home samples its request
on TXREQ (for a re-sent request, the re-send) is in the wrong state. So is a Comp sampled at or
before the edge at which the home samples the last TXDAT flit of its write. A request whose only
response was dropped stays outstanding until the next reset.

Read data that breaks into the packet of another read is handled the same way. While the flits of one
line are arriving, a flit with another transaction ID is dropped as stray, its RXDAT credit is
returned and LINK_ERR is set. The line under way completes normally. The read whose flit was stray
never receives its line, because a flit is taken only as the next beat of its packet (beat 0 when no
packet is open), so its later flits are dropped as well. It stays outstanding until the next reset,
which is the only way to recover it. Reads of other transactions go on normally.

A read has been answered once a data flit with its transaction ID is sampled on RXDAT after the
edge at which the home samples its request, whether or not the bridge has taken that flit from its
RXDAT buffer yet. A Retry of
an answered read is in the wrong state, and so is a Retry sampled in the same cycle as the read's
first flit. Such a Retry is dropped, sets LINK_ERR and is not counted, so a later CreditGrant that
no other Retry of its class answers is dropped as well. The read completes with its data.

Requests that meet
------------------

================================================ ==========================================================
Case                                             Outcome
================================================ ==========================================================
Two writes of one chain to one line              Observed in chain order. The younger waits for the older's
                                                 WriteGrant before it sends its request.
Two writes of different chains to one line       The older (split first) is granted first. Final data is
                                                 either value where the bytes overlap.
Read and write to one line, weak mode            Order free.
Read after write to one line, strong mode        The read returns the written data.
Read and write in the same cycle, strong mode    The write counts as older.
Two reads of one ID                              Data in AR order.
Reads of different IDs                           Order free, interleaved at line boundaries.
B responses of one ID                            In AW order.
A failing write between passing writes           The failing line sends nothing and keeps its place.
                                                 Younger lines of the chain wait for its turn to send
                                                 their CompAcks.
Oldest write retried after younger ones granted  The younger writes' CompAcks wait. The re-sent write
                                                 uses the next write credit.
Register write during a commit                   Writes to CTRL and region registers return PSLVERR.
================================================ ==========================================================

Errors
------

============================================ ========================== ==================================
Case                                         Downstream                 AXI response
============================================ ========================== ==================================
Read line fails the check                    nothing                    SLVERR, zero data, in ID order
Write line fails the check                   nothing, data dropped      BRESP SLVERR after all its W beats,
                                                                        place in chain kept
Write line with no strobe set                partial write, no byte     OKAY
                                             enabled
Home returns an error (RXDAT err, Comp err)  as sent                    SLVERR on that line's beats or on
                                                                        the burst
Burst crossing 4 KB                          lines follow the address   per line
                                             sequence, each checked
Unexpected link response                     dropped                    none, STATUS.LINK_ERR set
============================================ ========================== ==================================

Registers
---------

The registers are 32 bits wide at 12-bit byte addresses. Only secure accesses (PPROT[1] = 0) may
access anything but ID. A non-secure access to any other address returns PSLVERR, reads 0 and changes
nothing. PSTRB selects the bytes written. PREADY is high in the access phase, so there are no wait
states, and it is low while the block is in reset. An APB transfer that is under way when reset is
asserted is abandoned, and the master must start it again after reset. Unlisted addresses and region registers of regions
at or above NUM_REGIONS read 0 and ignore writes. They answer without PSLVERR, and so do writes to
read-only registers and fields. Bits not listed read 0. The C header
``include/clb_regs.h`` gives the same map.

===================== ========= =========== =================================================
Offset                Name      Access      Reset
===================== ========= =========== =================================================
0x000                 ID        RO          0xC1B0_0100
0x004                 CONFIG    RO          build constants
0x008                 CTRL      RW          0
0x00C                 COMMIT    RW          0
0x010                 STATUS    RO, W1C     0, STRONG_ACTIVE reads the active mode
0x020                 FAULT_    W1C, RO     0
                      STATUS
0x024                 FAULT_    RO          0
                      ADDR_LO
0x028                 FAULT_    RO          0
                      ADDR_HI
0x02C                 FAULT_    RO          0
                      INFO
0x400 + 0x20 * n      REGION_   RW          0
                      BASE_LO
0x404 + 0x20 * n      REGION_   RW          0
                      BASE_HI
0x408 + 0x20 * n      REGION_   RW          0
                      SIZE_LO
0x40C + 0x20 * n      REGION_   RW          0
                      SIZE_HI
0x410 + 0x20 * n      REGION_   RW          0
                      ATTR
===================== ========= =========== =================================================

================ ======== ================================================================
Register         Bits     Field
================ ======== ================================================================
CONFIG           [7:0]    NUM_RD
CONFIG           [15:8]   NUM_WR
CONFIG           [23:16]  NUM_REGIONS
CONFIG           [31:24]  DATA_W / 8
CTRL             [0]      STRONG, the ordering mode that the next commit makes active
CTRL             [1]      IRQ_EN, takes effect at once
COMMIT           [0]      write 1 to start a commit, reads 1 while the commit is busy
STATUS           [0]      COMMIT_BUSY
STATUS           [1]      LINK_ERR, sticky, write 1 to clear
STATUS           [2]      STRONG_ACTIVE, the active ordering mode
FAULT_STATUS     [0]      VALID, write 1 to clear, which also clears COUNT
FAULT_STATUS     [31:16]  COUNT, faults after the first, saturating at 0xFFFF
FAULT_ADDR_LO    [31:6]   address bits [31:6] of the first failing line
FAULT_ADDR_HI    [7:0]    address bits [39:32] of the first failing line
FAULT_INFO       [2:0]    MASTER
FAULT_INFO       [6:4]    TAG
FAULT_INFO       [8]      WRITE, set for a write line
FAULT_INFO       [9]      NONSECURE, AxPROT[1] of the request
REGION_BASE_LO   [31:6]   base address bits [31:6]
REGION_BASE_HI   [7:0]    base address bits [39:32]
REGION_SIZE_LO   [31:6]   size bits [31:6], in bytes
REGION_SIZE_HI   [7:0]    size bits [39:32]
REGION_ATTR      [0]      ENABLE
REGION_ATTR      [1]      SECURE
REGION_ATTR      [2]      SNOOPED
REGION_ATTR      [6:4]    TAG
REGION_ATTR      [15:8]   MASTER_MASK, bit m allows master m
================ ======== ================================================================

Commit
~~~~~~

CTRL.STRONG and every region register are shadows. The checker uses an active copy, which changes
only at a commit. To reprogram the table you write the shadows and then write 1 to COMMIT. The commit
then runs as follows:

1. Write lines stop being split at once. Read lines continue under the old table until every write
   line already split has all its W data, so a master may make W data depend on a later read.
2. Read lines then stop too, and every line already split finishes its check under the old table.
   A pending read (see Reads against writes) is not checked here, and the commit does not wait for it.
3. The commit waits until every line that passed has been accepted by the home (a WriteGrant or its
   read data, not a Retry) or has failed. When the commit changes the ordering mode, it also waits
   until no write line is in flight.
4. Every shadow is copied to the active set in one cycle, and splitting resumes under the new table.

COMMIT and STATUS.COMMIT_BUSY read 1 until step 4. While the commit is busy, writes to CTRL and to the
region registers return PSLVERR and change nothing, so a commit never activates a half-written region.
A second write of 1 to COMMIT while busy has no effect. The wait depends only on the master's W data
and on the home, so it ends.

Every line is checked against exactly one table. A line split before COMMIT is written uses the old
table, and a line of a burst accepted after COMMIT reads 0 again uses the new one. A pending read is
checked after it leaves the pending state, under the table that is active then. While a commit has
stopped read lines, that check waits for the new table. At zero load the first line of a burst is
split 2 cycles after its AR or AW handshake.

Fault record and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

The first line that fails its check records its line address, master, tag, direction and AxPROT[1],
and sets FAULT_STATUS.VALID. While VALID is set, later failures only increment COUNT. Writing 1 to
VALID clears VALID and COUNT and re-arms the record. FAULT_ADDR_LO, FAULT_ADDR_HI and FAULT_INFO keep
their values until the next recorded fault. ``o_irq`` is high while VALID and CTRL.IRQ_EN are both
set.

Performance
-----------

Zero-load latency
~~~~~~~~~~~~~~~~~

At zero load (no traffic in flight, link credits available, W beats sent with their AW on consecutive
cycles) the first TXREQ flit of a burst is sent at most 6 cycles after the AR or AW handshake. If the
handshake is sampled at clock edge t, the request flit is sampled at edge t + 6 or earlier. The count
includes the region check.

Bandwidth
~~~~~~~~~

One line per two cycles on each of AR and AW is the splitting rate at DATA_W = 256, which matches the
port's peak of one beat a cycle (11.5 GB/s each way at 360 MHz). The targets and their test conditions
are below. In both, the home has enough trackers to cover its latency, and link credits are not a
limit.

=============================== =========== ================================================
Figure                          Target      Conditions
=============================== =========== ================================================
Read bandwidth, large build     95% of peak 8 IDs, aligned INCR16 bursts, fabric latency
                                            uniform over 60 to 140 cycles, no retries
Ordered write bandwidth         90% of peak one ID in strong mode, aligned full-line writes,
                                            grant latency 40 to 100 cycles, Comp 1 to 4
                                            cycles after the last data flit, 5% of requests
                                            retried, Retry 4 to 12 cycles after the request,
                                            CreditGrant 8 to 24 cycles after the Retry
=============================== =========== ================================================

Reads and writes at full rate together need more than one request a cycle on TXREQ when some are
retried, and they keep the region checker busy every cycle. No target is set for full duplex, and
such traffic runs slightly below the peak of both directions.
