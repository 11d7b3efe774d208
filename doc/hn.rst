Calella-IOCB directory home node
================================

The directory home node is the point of coherence and serialization between memory and the agents
that share it. Up to four CPU clusters reach it through cache ports, and the home tracks their caches
in an inclusive snoop filter. I/O-coherent requesters reach it through I/O ports, which are the slave
side of the bridge's coherent link, so ``clb_top`` connects to ``clb_hn_top`` port to port. The home
snoops the caches for the I/O requesters' reads and writes and for the caches' own requests, and it
reaches memory through one AXI4 master port that carries the content-protection tag to the
memory-side encryption engine. The home is a block of its own and can be used without the bridge or
the MMU.

This document describes what can be seen at the ports and registers. It is written so that you can
build a testbench and a reference model from it without reading the RTL.

Builds
------

============ ============================================ ============ ============ ========
Parameter    Meaning                                      Large        Small        Formal
============ ============================================ ============ ============ ========
DATA_W       link and memory data width                   256          128          128
NUM_IO       I/O ports                                    2            1            1
NUM_CPU      cache ports                                  4            2            2
NUM_HT       home trackers                                128          64           4
NUM_EVT      trackers kept for snoop filter evictions     8            4            1
SF_SETS x    snoop filter sets and ways                   2048 x 8     2048 x 4     2 x 2
SF_WAYS
============ ============================================ ============ ============ ========

The following are fixed in every build: a 40-bit address, 64-byte lines, 8-bit transaction IDs, a
3-bit master number and a 3-bit tag. A line is BEATS = 512 / DATA_W flits or memory beats (2 in the
large build, 4 in the others). A line's snoop filter set is its line address modulo SF_SETS, which is
address bits [16:6] in the large and small builds. The large snoop filter tracks 16K lines and the
small one 8K.

Clock and reset
---------------

There is one clock, ``i_clk``, with a target of 360 MHz, and one synchronous active-low reset,
``i_rst_n``, for the whole block including the registers.

While ``i_rst_n`` is low, all valid and credit outputs are low, and ``o_pready``,
``o_m_rready`` and ``o_m_bready`` are low, so no port accepts a transfer. A flit that a partner sends
during reset is ignored. Reset discards all transactions in flight, frees the trackers, clears the
queues and the credit counters in both directions, and returns the registers to their reset values.

Credits, transactions on the link and AXI transfers do not survive a reset of one side only. The
bridges, the caches and the memory slave must therefore be reset in the same cycles as the home, as
the bridge's specification already requires of its home, and each cache must come out of reset with
all lines invalid.

After reset the home clears the snoop filter by writing one set a cycle, which takes SF_SETS cycles.
STATUS.SWEEP_DONE reads 1 at most SF_SETS + 4 cycles after the reset ends and stays 1 until the next
reset. Before SWEEP_DONE is set the home hands out no link credit, so no request can be sent and
none is accepted. The home then hands out its receive credits, one pulse a cycle per channel. A flit
sent while its sender holds no credit is dropped and recorded as an unexpected flit (see Errors).
The APB port works during the sweep, from the first cycle after reset.

Ports
-----

I/O ports
~~~~~~~~~

Each of the NUM_IO I/O ports is the slave side of the bridge's coherent link. The flits, their
fields, the read and write flows and the credit conventions are those of the section "Coherent link"
of the Calella-IOCB interface specification. The top-level signals carry an ``io_`` in their names,
and each is a vector with one element per port.

================== ===== =============================================================
Signal             Dir   Contents
================== ===== =============================================================
i_io_txreq_valid   in    a request flit this cycle
i_io_txreq         in    ``txreq_t``
o_io_txreq_lcrd    out   one TXREQ credit
i_io_txdat_valid   in    a write data flit this cycle
i_io_txdat         in    ``txdat_t``, with ``i_io_txdat_data`` (DATA_W) and
                         ``i_io_txdat_be`` (DATA_W / 8)
o_io_txdat_lcrd    out   one TXDAT credit
i_io_txrsp_valid   in    a CompAck flit this cycle
i_io_txrsp         in    ``txrsp_t``
o_io_txrsp_lcrd    out   one TXRSP credit
o_io_rxrsp_valid   out   2 bits, one per response lane
o_io_rxrsp         out   two ``rxrsp_t``
i_io_rxrsp_lcrd    in    2 bits, one credit per lane
o_io_rxdat_valid   out   a read data flit this cycle
o_io_rxdat         out   ``rxdat_t``, with ``o_io_rxdat_data`` (DATA_W)
i_io_rxdat_lcrd    in    one RXDAT credit
================== ===== =============================================================

The home adds the following to the link's definition:

- It hands out 8 TXREQ, 8 TXDAT and 4 TXRSP credits. It accepts up to 15 credits per RXRSP lane
  and for RXDAT, which is more than the bridge hands out.
- It never sends Retry or CreditGrant. It takes a request the same way whether allow-retry is set or
  clear. The home obligations of the link therefore hold with no credit ever owed.
- WriteGrant and Comp carry class write, the request's transaction ID, and the tracker number as
  dbid (below NUM_HT). Comp follows the WriteGrant of its write and never carries an error.
  Responses may use either lane.
- Every I/O write is answered with WriteGrant, then Comp, and must be acknowledged with CompAck.
  Reads take no CompAck.

Cache ports
~~~~~~~~~~~

Each of the NUM_CPU cache ports connects one CPU cluster's last-level cache. The signals carry a
``cpu_`` in their names, and each is a vector with one element per port. The flit types are in the
package ``clb_hn_pkg``.

================== ===== =============================================================
Signal             Dir   Contents
================== ===== =============================================================
i_cpu_txreq_valid  in    a request flit this cycle
i_cpu_txreq        in    ``creq_t``
o_cpu_txreq_lcrd   out   one TXREQ credit
i_cpu_txdat_valid  in    a data flit this cycle
i_cpu_txdat        in    ``cdat_t``, with ``i_cpu_txdat_data`` (DATA_W) and
                         ``i_cpu_txdat_be`` (DATA_W / 8)
o_cpu_txdat_lcrd   out   one TXDAT credit
i_cpu_txrsp_valid  in    a CompAck or snoop response flit this cycle
i_cpu_txrsp        in    ``crsp_t``
o_cpu_txrsp_lcrd   out   one TXRSP credit
o_cpu_rxrsp_valid  out   a response flit this cycle (one lane)
o_cpu_rxrsp        out   ``chrsp_t``
i_cpu_rxrsp_lcrd   in    one RXRSP credit
o_cpu_rxdat_valid  out   a data flit this cycle
o_cpu_rxdat        out   ``chdat_t``, with ``o_cpu_rxdat_data`` (DATA_W)
i_cpu_rxdat_lcrd   in    one RXDAT credit
o_cpu_rxsnp_valid  out   a snoop flit this cycle
o_cpu_rxsnp        out   ``csnp_t``
i_cpu_rxsnp_lcrd   in    one RXSNP credit
================== ===== =============================================================

================ ============ =================================================================
Flit             Field        Meaning
================ ============ =================================================================
``creq_t``       op           ``creq_op_e``: ReadShared 1, ReadUnique 2, CleanUnique 3,
                              WriteBack 4, Evict 5, ReadNoSnoop 6, WriteNoSnoop 7
                 txn_id       the cache's own ID, returned in every response to the request
                 line         address bits [39:6]
                 tag          content-protection tag
                 non_secure   AxPROT[1] of the memory access
``cdat_t``       kind         ``CDAT_WRITE`` for a write's data, ``CDAT_SNOOP`` for snoop data
                 id           the dbid of the WriteGrant, or the snoop's transaction ID
                 beat, last   beat number, set on beat BEATS - 1
                 dirty        snoop data only: the line was dirty
                 cancel       write data only: the WriteBack's line was taken by a snoop
``crsp_t``       kind         ``CRSP_COMP_ACK`` or ``CRSP_SNP_RESP``
                 id           the dbid of the response acknowledged, or the snoop's
                              transaction ID
                 state        snoop response only: the cache's state after the snoop
                 data         snoop response only: snoop data follows on TXDAT
``chrsp_t``      kind         ``CHRSP_COMP`` or ``CHRSP_WRITE_GRANT``
                 txn_id       the request's transaction ID
                 dbid         the tracker number, used by the data and CompAck that follow
                 state        Comp only: the state granted (UC for CleanUnique, else I)
                 err          always 0
``chdat_t``      txn_id       the request's transaction ID
                 dbid         the tracker number, used by the CompAck
                 state        the state granted
                 beat, last   beat number, set on beat BEATS - 1
                 err          the memory read of the line failed
``csnp_t``       op           ``snp_op_e``: SnpOnce 1, SnpShared 2, SnpUnique 3
                 txn_id       the tracker number, returned in the response and data
                 line         address bits [39:6]
================ ============ =================================================================

Cache states are encoded I 0, SC 1, UC 2, UD 3 (``cache_state_e``). The byte enables of a write's
data select the bytes written. The byte enables of snoop data are ignored, and the whole line is
taken.

Memory port
~~~~~~~~~~~

The memory port is an AXI4 master with the usual channel names, an ``o_m_`` or ``i_m_`` prefix, and
no AxLOCK, AxCACHE, AxQOS or AxREGION. Every burst carries exactly one line.

=================== ========== ============================================================
Signal              Width      Value
=================== ========== ============================================================
AWID, ARID          7          the tracker number
AWADDR, ARADDR      40         the line's address, bits [5:0] zero
AWLEN, ARLEN        8          BEATS - 1
AWSIZE, ARSIZE      3          log2(DATA_W / 8), the full width
AWBURST, ARBURST    2          INCR
AWPROT, ARPROT      3          {0, non-secure, 0}
AWUSER, ARUSER      7          [6] the request came from a cache port, [5:3] master, [2:0]
                               tag
WDATA, RDATA        DATA_W
WSTRB               DATA_W / 8 the bytes of the line that were written (see below)
BRESP, RRESP        2          SLVERR and DECERR are errors
=================== ========== ============================================================

A cache port request carries its cache port index as master and its own tag and non-secure bit.
Every memory access of a transaction carries the fields of that transaction's request. A snoop filter
eviction has no request of its own, and the snoop filter keeps neither the line's tag nor its
security state. Its memory write therefore carries AWUSER = {1, 0, 0} and AWPROT = 0, and the
memory-side encryption engine sees tag 0 for it. Note that the bridge reaches tagged regions only with
non-snooped requests (see the section "Region check" of the Calella-IOCB interface specification).

WSTRB enables the bytes of the line that the write holds: the bytes the requester enabled, or the
whole line when snoop data, dirty or clean, was merged in or the write is a dirty line from a snoop. A
write whose requester enabled no byte still goes to memory, with WSTRB all clear. The W beats of a
line are in AW order, and they may be offered before their AW is accepted. R beats of different lines may interleave at beat level, as AXI allows, and each
R and B is matched to its line by its ID. BREADY is high in every cycle outside reset.

APB4 and interrupt
~~~~~~~~~~~~~~~~~~

``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr`` (12 bits), ``i_pwdata`` (32 bits), ``i_pstrb``
(4 bits), ``i_pprot`` (3 bits), ``o_pready``, ``o_prdata`` (32 bits) and ``o_pslverr`` follow APB4.
``o_irq`` is a level interrupt (see Registers).

Cache link
----------

The cache link uses the conventions of the bridge's link. Each channel carries at most one flit a
cycle, a flit is valid for the one cycle in which its valid is high, and there is no ready. A sender
may send only while it holds a credit of that channel, and the receiver returns one credit, as a
one-cycle pulse, for each buffer entry it frees.

============ ======== ======================================================================
Channel      Sender   Credits
============ ======== ======================================================================
TXREQ        cache    4, handed out by the home after the sweep
TXDAT        cache    8, handed out by the home after the sweep
TXRSP        cache    8, handed out by the home after the sweep
RXRSP        home     1 to 15, handed out by the cache after reset
RXDAT        home     1 to 15, handed out by the cache after reset
RXSNP        home     1 to 15, handed out by the cache after reset
============ ======== ======================================================================

Cache states
~~~~~~~~~~~~

A cache holds each line in one of four states: I (invalid), SC (shared clean), UC (unique clean) or
UD (unique dirty). There is no shared dirty state. When dirty data is shared, the home writes it to
memory. A cache may write a UC line, which makes it UD, and it may drop an SC or UC line, without
telling the home. It gives up a UD line only with WriteBack.

Requests
~~~~~~~~

============== ============= =====================================================================
Request        From state    Home's answer, and the cache's CompAck
============== ============= =====================================================================
ReadShared     I             CompData with UC when the snoop filter lists no other cache for the
                             line, SC otherwise. CompAck.
ReadUnique     I or SC       CompData with UC, or UD when a snooped cache passed dirty data.
                             CompAck.
CleanUnique    SC            Comp with UC when the snoop filter still lists the requester,
                             otherwise CompData as for ReadUnique. CompAck.
WriteBack      UD            WriteGrant. The cache sends the line on TXDAT to its dbid, with every
                             flit marked cancel when a snoop took the line after the request was
                             sent. Then Comp. No CompAck.
Evict          SC or UC      Comp. No CompAck.
ReadNoSnoop    not cached    CompData with I. CompAck.
WriteNoSnoop   not cached    WriteGrant, the data, then Comp. CompAck.
============== ============= =====================================================================

CompData is BEATS flits on RXDAT in beat order, not interleaved with another line's flits on that
port. WriteGrant, and Comp of a WriteBack and of Evict, carry state I.

Snoops
~~~~~~

============ ========================================= ==========================================
Snoop        Sent for                                  The cache's change
============ ========================================= ==========================================
SnpOnce      ReadOnce from an I/O port                 keeps its state, returns the line if UD
SnpShared    ReadShared                                UD to SC with the line, UC to SC, SC and I
                                                       stay
SnpUnique    ReadUnique and CleanUnique of another     to I, returns the line if UD
             cache, WriteUniqueFull and WriteUniquePtl
             from an I/O port, snoop filter eviction
============ ========================================= ==========================================

The cache answers every snoop with one SnpResp on TXRSP, with the snoop's transaction ID, its state
after the snoop and the data bit. When the data bit is set, it also sends the line as BEATS snoop data
flits (SnpRespData) on TXDAT, with the snoop's transaction ID and the dirty flag. The response and
its data may arrive in either order. A cache returns the line, with dirty set, when it holds it UD.
It may also return a UC line with dirty clear, which the home uses like memory data. It never returns
data from SC or I.

The home never snoops the requester of the transaction that sends the snoop, and it has at most one
snoop of a line outstanding to each cache. Between a response to a cache's request and that cache's
CompAck, no snoop of the line reaches the cache. Once the home has sent the WriteGrant of a cache's
WriteBack or the Comp of its Evict, no snoop of that line reaches the cache until it requests the
line again.

Rules for a cache
~~~~~~~~~~~~~~~~~

The home is free of deadlock only with caches that keep these rules. They are part of this interface.

- It answers every snoop, and it never makes a snoop response, snoop data, a WriteBack's data or a
  CompAck wait for one of its own requests.
- It has at most one request per line outstanding, from the request until its last response and, where
  one is due, its CompAck.
- It sends each request only from the states in the table above.
- It keeps its SC copy while its CleanUnique is outstanding, and loses it only to a snoop. A silent
  drop there would leave the home listing the cache, so the home would answer with Comp and no data.
- After it sends WriteBack or Evict, it answers snoops of the line from its eviction buffer until the
  WriteGrant or the Comp arrives. A SnpShared or SnpUnique answered in that time turns the
  WriteBack's data into cancelled flits. A SnpOnce does not.
- A snoop that arrives while the cache's own request for the line is outstanding is answered from the
  state the cache holds at that moment. A CleanUnique whose SC copy is taken this way ends in CompData,
  and the cache then takes the line from that data.
- It sends CompAck, with the dbid of the response, after CompData or Comp of every read, CleanUnique
  and WriteNoSnoop.
- It hands out between 1 and 15 credits on each receive channel, and it returns them without waiting
  for any flit from the home.

Home behaviour
--------------

Snoop filter
~~~~~~~~~~~~

The snoop filter is inclusive. Every line that a cache may hold has an entry with a presence bit per
cache port and a unique bit, and its invariant is:

- the presence bits cover every cache that holds the line,
- a cache that may hold the line in UC or UD is the only one present, and the unique bit is set.

The invariant holds for every line that no live transaction works on. While a transaction works on a
line, the entry already shows the state that the transaction will leave.

A presence bit can be stale after a silent drop. The only cost is a snoop answered with I and no data.
Without the unique bit every present cache holds SC or I and memory is current, so a read needs no
snoop at all.

Transactions
~~~~~~~~~~~~

================= ===================== ============================ ================================
Request           Snoops                Data                         Snoop filter after
================= ===================== ============================ ================================
ReadOnce (I/O)    SnpOnce when the      the snooped line if          unchanged
                  unique bit is set     returned, else memory
ReadNoSnoop,      none, no lookup       from memory, or to memory    unchanged
WriteNoSnoop
WriteUniqueFull,  SnpUnique to every    the requester's bytes over   entry removed
WriteUniquePtl    present cache         any snooped line, to memory
(I/O)
ReadShared        SnpShared to a        the snooped line, also       requester added, unique only if
                  unique holder other   written to memory if dirty,  no other cache was present
                  than the requester    else memory
ReadUnique        SnpUnique to every    the snooped line (UD if      requester alone, unique
                  other present cache   dirty), else memory
CleanUnique       as ReadUnique         none when the requester was  requester alone, unique
                                        present at the lookup, else
                                        as ReadUnique
WriteBack         none                  the cache's line to memory   requester removed
                                        (see below)
Evict             none                  none                         requester removed
================= ===================== ============================ ================================

A presence bit that is set counts even when it is stale. A ReadShared that finds a stale bit of
another cache is granted SC, and one whose own requester is listed as the unique holder sends no
snoop and is granted UC.

A WriteBack or Evict clears the requester's presence bit and the unique bit. When the requester is
no longer present at its lookup, because a snoop of an earlier transaction removed it, the entry is
left unchanged, so that the unique bit of a new holder is kept. A WriteBack writes its line to memory
only when its requester was present with the unique bit set at the lookup and the data is not
cancelled. Otherwise it expects cancelled data and discards the line, whatever its flits say.

An entry whose last presence bit is removed is freed. ReadShared, ReadUnique and CleanUnique
allocate an entry when their line has none. The decision is made at the lookup, against the entry
that every earlier transaction on the line left, and the entry is written at once with the state the
transaction will leave. The granted state in CompData or Comp is the one decided at the lookup,
whatever state the snoop responses report, except that UD depends on whether a snoop returned a dirty
line. The home does not check the state in a snoop response.

A transaction runs once it is the head of its line (see Ordering). It then sends its snoops and, for
a write, its WriteGrant, and an Evict sends its Comp. It reads memory only after all its snoop
responses are in, and only when it needs data and no snoop returned a line. CompData and Comp are
sent only after all snoop responses and announced snoop data have arrived. A write's Comp is sent
after all of its data and snoop responses are in, and it does not wait for the memory write's B. The
transaction ends when its last response is sent, its CompAck, where one is due, has arrived, and its
memory write, if any, has its B.

Acceptance and the tracker reserve
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port queues its requests in a queue as deep as the TXREQ credits it hands out. One request a
cycle over all ports is taken, round-robin between the ports whose head can get a tracker. A new
request is taken only while at least NUM_EVT + 2 trackers are free. The one tracker above the
reserve is kept because an eviction can take a tracker in the same cycle, too late to hold back the
port. At most NUM_HT - NUM_EVT - 1 requests (119 in the large build) therefore hold a tracker at
once. A request that cannot be taken waits at the head of its queue, the port returns no TXREQ credit
for it, and the link credits hold the requester back.

A request is taken into the lookup in one cycle, which reads every way of its set. Its entry is
compared in the next cycle, its outcome is decided in the third, and the entry is written in the
fourth. The lookup never stalls once a request is taken. Two stalls hold a request back before that,
neither waits for a transaction to end, and nothing is forwarded past them:

- A lookup does not read a set while an older request of that set has not passed its write stage, so
  requests to one set are taken at most one every 4 cycles. ReadNoSnoop and WriteNoSnoop skip the
  lookup but wait the same way by set, because the decision for a request can evict any line of its
  set. The stall compares sets, not lines, so it also holds back unrelated lines of one set, and
  traffic whose reads and writes fall in the same sets is slowed by it.
- No lookup is taken in a cycle in which an entry is written, because the snoop filter has one port
  per way and every way holds every set. An entry is written only when the lookup changes it, an
  allocation included. A ReadNoSnoop or WriteNoSnoop may be taken in that cycle, and the figure
  does not count on it.

The home never sends Retry. With Retry, a retried older write of one bridge could be re-sent after a
younger write of its chain had been looked up. Two bridges whose chains cross (one writes line A then
B, the other B then A) would then each wait for the other's CompAck while holding the line that the
other needs, for ever. Without Retry, each port's requests are looked up in the order they were sent.

Evictions and parking
~~~~~~~~~~~~~~~~~~~~~

A cache read whose line misses takes an invalid way of its set when there is one. When every way is
valid, it evicts one of them. The victim is a valid entry that no live ReadShared, ReadUnique or
CleanUnique of that set still keeps, and which one is not specified. Such a transaction keeps its
way from its lookup until it ends, even after a later transaction on its line has removed the entry.
The eviction takes any free tracker, including the NUM_EVT kept for it, and is ordered on the
victim's line, in the cycle of the decision, behind every transaction looked up before it. It sends
SnpUnique to every cache present in the victim's entry, writes a returned dirty line to memory, and
ends once its snoop responses are in and its memory write, if any, has its B. At the ports an
eviction is seen as SnpUnique flits for a line that no request asked for, and SF_EVICT_COUNT counts
it. The allocating read goes on at once and does not wait for the eviction. Until the eviction ends,
its caches may still hold the victim line, and a request for that line waits behind the eviction.

A cache read that finds no usable victim, or no free tracker for its eviction, is parked. It keeps
its tracker, and any tracker that ends, from the cycle it parked on, wakes it. Woken requests are
looked up again, oldest first, ahead of new requests, and no new request is taken while a woken one
waits to be. New requests are also paused while the oldest parked request was taken 1,024 or more
new requests ago, which bounds how long a parked request waits behind new traffic. PARK_COUNT counts
each time a request is parked. Only ReadShared, ReadUnique and CleanUnique park, and only when their
set has no invalid way. A parked request can be passed by later requests of its own port, which the
ordering rules allow, because a cache has only one request per line outstanding.

Ordering
~~~~~~~~

Transactions on one line are serialized in the order of their lookups. A transaction whose line
already has a live transaction waits until the earlier ones on the line have ended, and only then
becomes the head. A transaction that ends while a later request on its line is being looked up is
seen as ended by that lookup, and the later request becomes the head at once. ReadNoSnoop and
WriteNoSnoop skip the lookup but take their place in the line's order at the same point. Each port's
requests are looked up in the order they were sent, except that a parked request is looked up again
when it re-enters. Requests of different ports that arrive together are taken in round-robin order.

Nothing is ordered across lines. Comp and CompData of different transactions to one requester leave
in any order, and no order is kept between the channels of a port. The bridge makes the order of
its write chains itself, with CompAck, and its own rules are enough for this home. No agent sees a
chain's younger write while the older one is not applied.

A line whose write has sent Comp stays held until that write ends, so a transaction behind it reads
memory only after the write's B and sees its data.

Deadlock freedom
~~~~~~~~~~~~~~~~

Every wait in the home points to a transaction that was looked up earlier, or to a partner that
answers unconditionally:

- A head transaction needs only snoop responses and data, write data and CompAck from the requesters,
  which the rules for a cache and the bridge's own rules guarantee, and memory responses.
- A bridge's CompAck waits for the older writes of its chain, which were sent, and therefore looked
  up, before it.
- A transaction that is not yet head waits for transactions looked up before it on its line.
- An eviction has trackers kept for it and waits only for snoop responses, memory, and transactions
  ahead of it on the victim's line.
- A parked request waits for a tracker to end, and one always will. The ways it cannot use are
  kept by live transactions, and when no tracker is free, evictions hold the kept trackers that
  requests never take.
- The lookup never waits for a transaction to end.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two requests to one line from different ports
     - Serialized in the order they are taken, which is free when they arrive close together. The
       later one is decided against the entry the earlier one left and sees its data.
   * - Two requests to one line from one I/O port
     - In send order. The later one sees the earlier one's data.
   * - Requests to different lines
     - Order free. Their responses to one requester may leave in any order.
   * - WriteBack crossing a SnpShared or SnpUnique (the snooping transaction was looked up first)
     - The cache answers from its eviction buffer with the dirty line, which the snooping transaction
       uses. The WriteBack's data is cancelled, and the WriteBack writes nothing to memory.
   * - WriteBack crossing a SnpOnce
     - The cache returns the line and keeps it UD. The WriteBack's data is written to memory.
   * - WriteBack looked up before another cache's request to its line
     - The WriteBack's line is written to memory. The other request finds the writer removed, sends it
       no snoop, and reads memory after the WriteBack's B.
   * - CleanUnique that lost its copy (a SnpUnique of another transaction looked up first)
     - The cache answers the snoop with I. The CleanUnique gets CompData with UC, or UD when dirty data
       was passed, and the cache takes the line from it.
   * - CleanUnique looked up before a ReadUnique of another cache
     - The CleanUnique gets Comp with UC. The ReadUnique's SnpUnique reaches the cache only after its
       CompAck.
   * - ReadOnce against a UD line
     - SnpOnce. The requester gets the dirty line, the holder keeps it UD, and memory is not written.
   * - ReadOnce against a UC line
     - SnpOnce. The requester gets the line as it was when the snoop was answered, from the holder or
       from memory, and a store that the holder makes after answering is not seen.
   * - WriteUniquePtl against a UD line
     - SnpUnique. The requester's bytes are merged over the dirty line, the whole line is written to
       memory with every strobe set, and the holder goes to I.
   * - WriteUniqueFull against a UD line
     - SnpUnique. The dirty line is discarded, and the requester's line is written.
   * - ReadShared right behind a WriteUniqueFull that misses
     - The read waits for the write's memory B, then reads memory and returns the written data with UC.
   * - Two bridges whose write chains cross on two lines
     - Both chains complete. Each line takes its writes in lookup order, and each bridge's chain order
       holds.
   * - Non-snooped request and a snoop filter eviction on one line
     - Serialized in the order of the decision, which is free. A ReadNoSnoop ordered first may return
       data older than the cache's dirty copy. A WriteNoSnoop ordered first is overwritten by the
       victim's dirty line. Software must keep non-snooped lines out of the caches.
   * - Non-snooped request to a line a cache holds
     - No snoop. The cache's copy is neither updated nor invalidated.
   * - Cache read into a full set whose entries live cache reads keep
     - Parked. It completes after a tracker ends, and later requests of its port may pass it.
   * - Request to a victim line while its eviction runs
     - Waits behind the eviction, misses in the snoop filter, and reads memory after the eviction
       ends.
   * - Snoop to a cache that has its own request for the line outstanding
     - The cache answers from its current state. Its request is decided against the entry that the
       snooping transaction left.
   * - R beats of two memory reads interleaved
     - Each line is returned whole to its own requester.

Errors
------

========================================== ===================================================
Case                                       Result
========================================== ===================================================
Memory read answered SLVERR or DECERR on   ``err`` on every data flit of the line. The bridge
any beat of the line                       returns SLVERR. A cache gets the line in its granted
                                           state with undefined data.
Memory write answered SLVERR or DECERR     Comp has already left without error. The error is
                                           recorded (kind memory write) and STATUS.MEM_ERR is set.
Unexpected flit (table below)              Dropped, its credit returned, recorded with its port,
                                           channel and ID, and the port's sticky bit in STATUS
                                           is set. Other traffic goes on.
========================================== ===================================================

A transaction that loses a flit this way may never complete, and only a reset recovers it. The kinds
are encoded as ERR_INFO.KIND gives them (see Registers).

=========== ====================================================================== ==============
Channel     Unexpected flit                                                        Kind
=========== ====================================================================== ==============
any         a flit sent while the sender held no credit of that channel            NO_CREDIT
TXREQ       I/O port: opcode ``OP_NONE`` or above ``OP_WRITE_NO_SNOOP``. Cache     BAD_OP
            port: ``CREQ_NONE``
TXDAT       an ID at or above NUM_HT, write data for a transaction of another      BAD_ID
            port or one not waiting for its data (including a second copy of a
            line), snoop data for a snoop that is not outstanding to this port
            or whose response announced no data
TXDAT       a flit that is not the next beat of the line under way on the          DATA_BEYOND
            channel (beat 0 of any line when none is under way), or whose
            ``last`` is wrong. A line is no longer under way once its
            transaction stops waiting for it.
TXRSP       an ID at or above NUM_HT                                               BAD_ID
TXRSP       a CompAck whose dbid names no transaction of this port waiting for     NO_WAITER
            one, a SnpResp for a snoop not outstanding to this port
=========== ====================================================================== ==============

A line must carry every beat, with ``last`` set on beat BEATS - 1 and on no other beat. A cancelled
line (a WriteBack's data marked cancel) may end early, and the home accepts it when ``last`` is set
on any beat, which ends the line there. A flit that breaks both TXDAT rules is recorded as BAD_ID.

Snoop data is judged against its snoop's own response as the port sampled it. That response is the
first SnpResp for the snoop that the port samples while the snoop is outstanding. A later SnpResp for
the same snoop is NO_WAITER and changes nothing. A snoop data flit sampled in the same cycle as its
snoop's own response, when that response announces no data, or in any later cycle, is BAD_ID, even
while the home has not yet acted on that response. Such a response also ends the snoop's line if it
is under way on the channel. The beats already taken are discarded, and beat 0 of another line is
accepted from that same cycle.

The error record takes at most one error per source in a cycle, and this is a limit of the design.
Each port reports one, taking TXREQ first, then TXDAT, then TXRSP. The trackers report one, a memory
write error ahead of an unexpected CompAck, and among CompAcks the lowest port. The snoop unit
reports one unexpected snoop response, that of the lowest port. Every other error of that cycle is
dropped, is not recorded and does not set its port's sticky bit.

Registers
---------

The registers are 32 bits wide at 12-bit byte addresses, and address bits [1:0] are ignored. PREADY
is high in every cycle outside reset, so there are no wait states. An
address that is not in the map reads 0 and answers PSLVERR, and a write to it changes nothing. Writes
honour PSTRB. PPROT is not checked. ``include/clb_hn_regs.h`` gives the same map for software.

======= ================ =========== ======= ===============================================
Offset  Name             Access      Reset   Fields
======= ================ =========== ======= ===============================================
0x000   CTRL             RW          0       [0] IRQ_EN
0x004   STATUS           RO, W1C     0       [0] SWEEP_DONE (RO), [1] MEM_ERR, [9:8]
                                             IO_ERR, bit 8 + p for I/O port p, [15:12]
                                             CPU_ERR, bit 12 + c for cache port c
0x008   ERR_INFO         RO, W1C     0       [0] VALID, [7:4] KIND, [10:8] PORT, [14:12]
                                             CHAN, [23:16] ID
0x00C   ERR_ADDR_LO      RO          0       address bits [31:0] of the line, [5:0] zero
0x010   ERR_ADDR_HI      RO          0       [7:0] address bits [39:32]
0x014   SNP_COUNT        RO          0       snoop flits sent
0x018   SF_EVICT_COUNT   RO          0       snoop filter evictions
0x01C   PARK_COUNT       RO          0       requests parked
======= ================ =========== ======= ===============================================

Every bit that is not listed reads 0, and so do the STATUS bits of ports the build does not have.
MEM_ERR, IO_ERR and CPU_ERR are sticky and cleared by writing 1, and an error in the cycle of that
write sets its bit again. The counters run freely, wrap at
2^32 and ignore writes. SNP_COUNT counts one for each snoop flit, so a snoop to three caches counts
three.

The error record (ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI) holds the first error after it was last
cleared. A later error leaves the record unchanged while VALID is set, but it still sets its sticky
bit.
When several sources report an error in one cycle, one of them is recorded, and which one is not
specified. Writing 1 to ERR_INFO.VALID
clears it and re-arms the record, and an error detected in the cycle of that write is recorded. The
other fields keep their values until the next error is recorded. The record is written a few cycles
after the flit or B that caused it, and that delay is not specified.

============= ======================================================================================
Field         Value
============= ======================================================================================
KIND          ``hn_err_kind_e``: MEM_WRITE 1, BAD_OP 2, BAD_ID 3, NO_WAITER 4, DATA_BEYOND 5,
              NO_CREDIT 6
PORT          [10] set for a cache port, [9:8] the port's index. For MEM_WRITE, the port of the
              transaction's request, which is cache port 0 for an eviction
CHAN          ``hn_chan_e``: TXREQ 0, TXDAT 1, TXRSP 2, memory B 3
ID            the transaction ID, dbid or snoop transaction ID of the flit, as it arrived. For
              MEM_WRITE, the BID
ERR_ADDR      the line of a request flit or of the failed memory write, and 0 for other errors
============= ======================================================================================

``o_irq`` is high while ERR_INFO.VALID and CTRL.IRQ_EN are both set.

Performance
-----------

Each latency counts clock edges: if the first event is sampled at edge t, the second is seen at edge
t + n or earlier. At zero load no other traffic is in flight, the sweep has ended, the partners hold
the credits they need, and memory and the caches are ready.

========================================= ================= =====================================
Figure                                    Target            Conditions
========================================= ================= =====================================
Request flit to memory ARVALID            at most 8 cycles  ReadOnce that misses in the snoop
                                                            filter, zero load
Request flit to WriteGrant                at most 8 cycles  WriteUniqueFull that misses, zero load
Memory RLAST to the requester's last      at most 6 cycles  large build, zero load
data flit
Request flit to snoop flit                at most 8 cycles  ReadShared that hits a unique holder,
                                                            zero load
Requests taken                            one a cycle over  requests to different sets, less one
                                          all ports         cycle per entry written
Allocating cache misses                   at least 90% of   large build, one allocating read
                                          the offered rate  every 4 cycles offered over four
                                                            caches, every set full, every victim
                                                            dirty
Bridge in front, reads                    95% of peak       ``clb_top`` large build on one I/O
                                                            port, the bridge's read conditions
Bridge in front, ordered writes           90% of peak       the bridge's write conditions, with
                                                            the home's grants and no retries
Bridge in front, full duplex              90% each way      both of the above at once
========================================= ================= =====================================

At DATA_W 128 a line has four beats, so the last flit leaves two cycles later, 8 cycles after
RLAST.

Unless a row says otherwise, memory answers a read uniformly 60 to 140 cycles after its AR and sends
the beats of each line together, memory answers a write uniformly 20 to 60 cycles after its last W
beat, caches answer a snoop and send CompAck 2 to 8 cycles after the flit that calls for it, and there
is no cache traffic in the bridge rows. R beats interleaved between lines lower the read figures.

The large build's 119 request trackers carry one bridge at full rate both ways, because 140 cycles
of read latency need 70 lines in flight and writes held until their B need about 40. Two bridges at
full duplex need more trackers than the home has, and their traffic is then held back by link
credits, which the figures do not cover.

Protocol models
---------------

The home's protocol is checked by two models for the rumur model checker, which ``make model`` runs
outside CI. Each model, and each of the variants below, finishes within five minutes. The models
must pass. Each variant drops one rule and must fail, which shows that the checks can see the fault
that the rule prevents.

Message model
~~~~~~~~~~~~~

The message model runs the home at transaction level, with each lookup one atomic step. It has one
snoop filter set of one way and two lines, so every allocation of the other line evicts, and three
trackers of which one is kept for evictions. In its main configuration two caches and one I/O
requester share the home. The caches drop clean lines and store to UC lines silently, and they make
at most three requests between them besides WriteBack. The I/O requester sends two WriteUniquePtl of
one chain, the older to the first line and the younger to either line. A second run adds a ReadOnce
to either line and allows two cache requests, because both together do not finish in time. The
crossing configuration has no caches, five trackers, and two I/O requesters whose chains of
WriteUniqueFull cross on the two lines.

It checks the following:

- A line has one writer at a time.
- Every valid copy, every read at its point of serialization and, while no cache is dirty, memory
  hold the latest data, and a partial write merges over the latest data.
- The snoop filter invariant holds on every line that no transaction works on.
- The I/O write order holds, and no agent sees a chain's younger write before its older one.
- No message is unexpected, and every run ends with all requests done.

It leaves out link credits and channel order (any message may overtake any other), beats, byte
enables and dbids, memory latency and errors, ReadNoSnoop and WriteNoSnoop, more than one set or
way, and the timing of the lookup. Because it passes with messages delivered in any order, the home
needs no order between channels or between transactions.

Cycle model
~~~~~~~~~~~

The cycle model runs the lookup, one rule firing per clock cycle. Each cycle it may offer one
request (an allocating cache read, another lookup, or a non-snooped request) and end one head
transaction. It has three trackers of which one is kept for evictions, two sets of two ways, and four
lines, three of which share a set. This is one tracker fewer than the formal build, because four
trackers do not finish in time.

It checks the following:

- Each line has one head at a time, and its transactions follow their lookup order.
- Every decision is made against the entry that its predecessors left, and the snoop filter always
  matches a filter updated in lookup order.
- No entry is evicted while a live cache read keeps its way.
- Every transaction waits only on a live, older transaction of its line, and a parked request that
  is not yet woken has a live tracker whose end will wake it.

Draining is not checked directly, because the liveness search does not finish. The last two checks
stand in for it. The model leaves out the trackers' own work (a head ends at any time, at most one a
cycle), the ports and the round-robin, the reset sweep, the replacement order and data. A request
that parks is also woken by a tracker that ends in the same cycle. Dropping this does not fail at
this size, because another tracker is always live, but it is needed when the ending tracker is the
last live one.

Decisions
~~~~~~~~~

The models settled the following, which the sections named state:

- The lookup has four stages, never stalls once a request is taken, and has only the set stall,
  which includes non-snooped requests, and the write stall (Acceptance and the tracker reserve).
- The home never sends Retry and looks up each port's requests in the order they were sent (same
  section).
- Woken parked requests are looked up again ahead of new ones and hold them back, and any tracker end
  from the parking cycle on wakes them (Evictions and parking).
- The victim is never a way that a live cache read keeps, and an eviction takes any free tracker and
  is ordered behind the victim line's transactions at the decision (same section).
- A transaction that ends during a later lookup on its line is seen as ended by it (Ordering).
- The snoop filter is updated at the lookup by the table in Transactions, stale bits count, and a
  WriteBack or Evict whose requester is gone leaves the entry unchanged.
- Only the head acts, and no order is needed between channels or transactions (Transactions and
  Ordering).
- A cache keeps its SC copy while its CleanUnique is outstanding, and answers snoops from its
  eviction buffer (Rules for a cache).
- Every wait points to an earlier lookup or to a partner that answers unconditionally (Deadlock
  freedom).

Failing variants and tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample found by a failing variant is repeated against the RTL by a top-level test.
Cache ports are C0 and C1, and lines X, Y and Z share a snoop filter set.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Variant
     - Counterexample
     - Test
   * - ``hn_msg_cu_drop``, a cache drops SC during its CleanUnique
     - M1. C1 holds X in SC, sends CleanUnique and drops X silently. The home still lists C1, answers
       Comp with UC and no data, and C1 would hold UC without the line.
     - ``hn_cex_cu_silent_drop`` checks that the cache model keeps the rule and that the Comp path
       grants UC without data.
   * - ``hn_msg_absent_evict``, a WriteBack or Evict of an absent cache clears the unique bit
     - M2. C0 ReadShared X is looked up before C1 ReadUnique X. C0 then sends Evict X, which is
       looked up after the ReadUnique removed C0. Clearing the unique bit lets C1 store while a later
       read takes stale memory without a snoop.
     - ``hn_cex_evict_after_snoop`` checks that C1 stays unique and that a later read snoops it.
   * - ``hn_msg_cross_retry``, a port's younger request looked up before its elder, as a Retry would
       allow
     - M3. One I/O port writes X then Y, the other Y then X, and both younger writes are looked up
       first. Each port holds the CompAck of its younger write for its elder, which waits behind the
       other port's younger write, for ever.
     - ``hn_h1_crossing_chains`` runs the crossing chains with every tracker busy and checks that
       both complete.
   * - ``hn_pipe_no_set_hazard``, no set stall between lookups
     - P1. A ReadShared to X enters one cycle after a lookup to X, searches the trackers before the
       first is linked, and both become head.
     - ``hn_h2_read_behind_write_miss`` sends WriteUniqueFull X on an I/O port and ReadShared X on a
       cache port a cycle later, and checks the data read and the entry left.
   * - ``hn_pipe_no_line_hazard``, no set stall for non-snooped requests
     - P2. A ReadNoSnoop or WriteNoSnoop to X right behind a lookup to X becomes a second head.
     - ``hn_cex_nosnoop_behind_lookup`` sends WriteUniqueFull X and ReadNoSnoop X back to back, both
       ways round, and a non-snooped request to a line that an allocating read evicts.
   * - ``hn_pipe_no_end_forward``, an end during a lookup not seen by it
     - P3. The head of X ends while a later request to X is compared. The request is ordered behind a
       freed tracker and never becomes head, or waits on an unrelated request that reuses it.
     - ``hn_cex_end_in_tc`` sweeps the arrival of a second request to X over the cycles around the end
       of a ReadOnce to X.
   * - ``hn_pipe_victim_recorded``, the victim may be a kept way
     - P4. ReadShared Y ends, ReadShared X is still in progress, and ReadShared Z evicts X's entry
       instead of Y's.
     - ``hn_cex_victim_recorded`` checks that Z evicts Y while X waits for memory, and that Z parks
       and completes when X and Y are both in progress.

Integration
-----------

- Reset the bridges, the caches and the memory slave in the same cycles as the home, and bring each
  cache out of reset with all lines invalid.
- Keep the rules for a cache.
- Keep non-snooped lines out of the caches.
- Wait for STATUS.SWEEP_DONE, or simply for the first link credit, before sending traffic.
