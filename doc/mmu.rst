Calella-IOCB system MMU
=======================

The system MMU translates the addresses of the media masters (video decoder, display engine, GPU)
before they reach memory. It has one AXI4 slave port toward the masters, one AXI4 master port toward
memory, a read-only AXI4 master port of its own for page-table walks, and an APB4 register port. Each
burst is translated in up to two stages: stage 1 maps a 48-bit virtual address (VA) to an
intermediate physical address (IPA) under the operating system's tables, and stage 2 maps the IPA to a
40-bit physical address (PA) under the hypervisor's tables. The downstream port carries exactly the
signals of the bridge's AXI4 slave port, so ``clb_mmu_top`` can drive ``clb_top`` directly, but the
MMU is a block of its own and can be used without the bridge.

This document describes what can be seen at the ports and registers. It is written so that you can
build a testbench and a reference model from it without reading the RTL.

Builds
------

============ ============================================ ======= ======= ========
Parameter    Meaning                                      Large   Small   Formal
============ ============================================ ======= ======= ========
DATA_W       AXI data width, both ports                   256     128     128
ID_W         AXI ID width, both ports                     8       8       1
NUM_TLB      fully associative TLB entries                64      32      4
NUM_WC       walk cache entries                           32      16      4
NUM_WALK     walks in flight                              4       2       2
NUM_AR       AR translation queue entries                 16      8       4
NUM_AW       AW translation queue entries                 16      8       4
NUM_IDT      distinct IDs with bursts outstanding, each   16      8       2
             channel
NUM_CTX      translation contexts                         8       8       2
============ ============================================ ======= ======= ========

The following are fixed in every build: a 48-bit upstream address, 40-bit downstream and walk
addresses, 6-bit AxUSER with the stream number in [5:3] and the content-protection tag in [2:0], and
a 64-bit walk port. The block holds no SRAM. W data passes through.

Clock and reset
---------------

There is one clock, ``i_clk``, with a target of 360 MHz, and one synchronous active-low reset,
``i_rst_n``, for the whole block. While ``i_rst_n`` is low, every ready and valid output is low, so no
port accepts or presents a transfer. Reset empties the queues, invalidates the TLB and the walk cache,
clears every fault record and returns every register to its reset value, which disables translation.

Transfers that are outstanding on the ports do not survive a reset. The upstream masters, the
downstream slave and the walk port's memory path must therefore be reset in the same cycles as the
MMU. Otherwise a walk read issued before the reset can return after it under a reused ARID and be
taken as a descriptor, and a write burst cut in mid-burst leaves the downstream slave waiting for W
beats. A transfer presented in the first cycle after reset is accepted as soon as its ready is high.

Ports
-----

All AXI signals use the usual AXI4 names with an ``i_`` or ``o_`` prefix. Downstream signals carry an
additional ``m_`` and walk-port signals a ``walk_`` in their names. None of the ports has AxLOCK,
AxCACHE, AxQOS or AxREGION.

================== ====== ============ ======================================================
Group              Dir    Width        Notes
================== ====== ============ ======================================================
AW, W, B, AR, R    slave  VA 48        from the masters, with AxID, AxADDR, AxLEN, AxSIZE,
                                       AxBURST, AxPROT, AxUSER, WDATA, WSTRB, WLAST, BRESP,
                                       RDATA, RRESP, RLAST
m_AW, m_W, m_B,    master PA 40        toward memory, the same fields as the slave port
m_AR, m_R
walk_AR, walk_R    master PA 40        page-table reads: ARLEN 0, ARSIZE 3 (8 bytes), ARBURST
                                       INCR, ARID = walk slot (2 bits), RDATA 64 bits
APB4               slave  12-bit addr  ``i_pprot[1]`` set means a non-secure access
``o_irq``          out    1            level interrupt
================== ====== ============ ======================================================

AxID, AxLEN, AxSIZE, AxBURST and AxUSER pass downstream unchanged, and the page offset of the address
is kept. Downstream AxPROT[1] is forced to 1 (non-secure) when the transaction's context is
non-secure, and passes unchanged for a secure context and when translation is disabled. Walk reads
carry ARPROT = {0, NS of the context, 1}: a privileged data access in the context's security state.

Bursts may not cross a 4 KB boundary, as AXI requires, so one translation serves a whole burst.

Translation
-----------

Streams and contexts
~~~~~~~~~~~~~~~~~~~~

The stream number is AxUSER[5:3]. While CTRL.ENABLE is 0, every transaction bypasses translation
(PA = VA). While CTRL.ENABLE is 1, the stream table selects a context for the stream. A transaction
of a stream whose entry is not valid gets a stream fault, which is recorded in the global fault
record.

A context enables stage 1, stage 2, both (nested translation) or neither (bypass). In bypass, and
while ENABLE is 0, PA = VA, and a VA with any of bits [47:40] set gets an address size fault at stage 1,
level 0. That fault goes to the context's record, or to the global record while ENABLE is 0.

The stream table and the context registers are read when a transaction is accepted. A walk copies its
context's registers when it starts. TLB and walk cache entries made before a register write remain
until they are invalidated.

Table format
~~~~~~~~~~~~

Both stages use the VMSAv8-64 descriptor format with the 4 KB granule, with these restrictions:

- only one stage-1 table base (TTBR) per context,
- table descriptors at levels 0 to 2, block descriptors at levels 1 and 2, page descriptors at level
  3, and output addresses of 40 bits,
- the access flag (bit 10) is checked and never set by hardware,
- stage-1 AP[2:1] (bits 7:6), PXN (bit 53) and UXN (bit 54), and stage-2 S2AP (bits 7:6, bit 6 read,
  bit 7 write) and XN (bit 54) are checked,
- memory attributes, shareability, the contiguous hint, the software bits and the hierarchical
  attributes of table descriptors are ignored.

T0SZ and VT0SZ use the Arm encoding: the input size is 64 - T0SZ bits. T0SZ is clamped to 16 to 39
(VA sizes of 48 down to 25 bits) and VT0SZ to 24 to 39 (IPA sizes of 40 down to 25 bits). Stage 1 starts
at level 0 for VA sizes of 40 bits or more, at level 1 for 31 to 39 bits and at level 2 for 25 to 30
bits. Stage 2 starts at the level that SL0 selects (0 for level 2, 1 for level 1, 2 for level 0). When
the IPA size needs more index bits at the start level than a table holds, up to 16 start tables are
concatenated, aligned to their total size. When it needs fewer, only the first entries of the start
table are used. SL0 = 3, or an SL0 and VT0SZ pair that would need more than 16 start tables, makes
every stage-2 walk of the context end with a stage-2 translation fault at level 0, which takes
priority over an address size fault of the IPA. Bits of a table base below the alignment of its start table are ignored.

Permissions
~~~~~~~~~~~

Each transaction is checked against its own AxPROT and direction. AxPROT[0] marks a privileged access
and AxPROT[2] an instruction access.

======== ================================================================================
Stage    The access is refused when
======== ================================================================================
1        it is unprivileged and AP[1] is 0, or it is a write and AP[2] is 1, or it is an
         instruction access and PXN (privileged) or UXN (unprivileged) is 1
2        it is a read and S2AP[0] is 0, or a write and S2AP[1] is 0, or it is an
         instruction access and XN is 1
======== ================================================================================

Permissions are checked only on a translation that the walk completed, so a fault found by the walk
(for example a stage-2 fault on the final IPA) is reported ahead of a permission fault. Stage 1 is
checked first. A stage-1 refusal is a stage-1 permission fault at the level of the stage-1
leaf, and a stage-2 refusal is a stage-2 permission fault at the level of the stage-2 leaf, with the
IPA recorded. Every stage-1 descriptor read of a nested walk is itself a privileged data read at
stage 2, and its refusal is recorded as a stage-2 permission fault with the S1WALK flag.

Faults
~~~~~~

=================== ====== =================================================================
Fault               Code   Cause
=================== ====== =================================================================
Translation         1      invalid descriptor (bit 0 clear), a block descriptor at level 0, a
                           descriptor at level 3 with bit 1 clear, or a bad SL0 and VT0SZ pair
Address size        2      input address beyond the configured VA or IPA size (level 0 of that
                           stage), or an output address with any of bits [47:40] set (the level
                           of the descriptor)
Access flag         3      leaf descriptor with the access flag clear
Permission          4      see Permissions
External abort      5      SLVERR or DECERR on a walk read (the stage and level of that read)
Stream              6      stream entry not valid while ENABLE is 1
=================== ====== =================================================================

A stage-2 fault met while translating a stage-1 table address is recorded as a stage-2 fault with the
S1WALK flag and the table's IPA. Faults are never cached, so a later access to the same page walks
again.

A faulting read returns SLVERR with zero data on every beat, with RLAST on the last, and a faulting
write drops its W beats and returns one SLVERR B after its WLAST. Nothing of either goes downstream.

The following worked examples use a context with stage 1 only, T0SZ = 25 (39-bit VA, start level 1)
and TTBR = 0x1000:

- A read of VA 0x4000_0000 reads the level-1 descriptor at 0x1000 + 1 * 8. If it is 0, the read gets a
  translation fault at stage 1, level 1.
- A VA of 0x80_0000_0000 has bit 39 set, beyond the 39-bit VA, and gets an address size fault at
  stage 1, level 0, without any walk read.
- A level-1 block descriptor with output address bits [47:40] = 1 gives an address size fault at
  level 1.
- A level-3 page descriptor with the access flag clear gives an access flag fault at level 3.
- A write through a page with AP[2] = 1 gives a permission fault at stage 1, level 3, after the walk.
- An SLVERR on the level-2 descriptor read gives an external abort at stage 1, level 2.

TLB and walk cache
~~~~~~~~~~~~~~~~~~

The TLB holds NUM_TLB translations, each for one context: the VA page, the combined page size (the
smaller of the stage-1 and stage-2 sizes, 4 KB, 2 MB or 1 GB), the stage-1 size, the PA and the
permission bits of both stages. A 2 MB stage-1 block mapped through 4 KB stage-2 pages is therefore
held as separate 4 KB entries. A hit whose permissions refuse the access is walked again like a miss,
so that the fault is reported with its stage, level and IPA. When the TLB is full, a new translation
replaces one of its entries. Which one is not specified, and it is seen at the ports only through the
walks that follow.

The walk cache holds NUM_WC entries of three kinds: stage-1 table descriptors (VA prefix to the PA of
the next table), stage-2 table descriptors (IPA prefix to the PA of the next table) and stage-2 leaves
(IPA page or block to PA, with the stage-2 permissions). A walk starts from the deepest cached entry
on its path, so the number of walk reads depends on the cache and is not specified.

Prefetch
~~~~~~~~

When a context has PF_EN set, a miss, or the first hit on a page that was prefetched, starts a walk of
the next 4 KB page if that page is inside the context's input range, is not in the TLB and is not
being walked. It starts only while at least two walk slots are free, so that one stays free for
demand walks. Until then the page waits in a queue of NUM_WALK pages, and a page that finds the queue
full is dropped. A prefetch fills the TLB like any walk. A prefetch that faults is dropped without a
record, unless a demand request has joined it, which makes it a demand walk.

Invalidation and SYNC
~~~~~~~~~~~~~~~~~~~~~

Software invalidates with one write to INV_CMD, whose address operand is taken from INV_ADDR_LO and
INV_ADDR_HI.

========= ============================================================================
Command   Removes
========= ============================================================================
ALL       every TLB and walk cache entry
CTX       every TLB and walk cache entry of the context
VA        the context's TLB entries whose stage-1 page or block covers the VA, and
          every stage-1 walk cache entry of the context
IPA       the context's stage-2 walk cache entries that cover the IPA, and every TLB
          entry and stage-1 walk cache entry of the context
========= ============================================================================

A VA command matches under each entry's stage-1 size, so it removes every TLB entry cut from one
stage-1 block. An IPA command removes every stage-1 walk cache entry of the context, because those
entries hold table addresses that were translated through stage 2.

A command takes effect for lookups in the cycle after the APB write. A transaction that holds a
translation and has not yet been issued downstream when a command takes effect is looked up again. A
walk that is in flight when a command is written is stale: it fills neither the TLB nor the walk
cache, no request joins it afterwards, and its result serves only the transactions that were already
waiting on it.

A write to SYNC starts a synchronization. SYNC_STATUS.ACTIVE reads 1 until every transaction accepted
before or in the cycle of the write has sent its response upstream, and every walk started before it
has ended. After SYNC completes, no access that used a translation removed before the SYNC can still
reach memory. Traffic never waits on a SYNC. A SYNC written while one is active sets
SYNC_STATUS.PENDING, and a further SYNC while PENDING is set changes nothing. When the active SYNC
completes with PENDING set, PENDING clears and a new synchronization starts at once, covering every
transaction accepted until then, so ACTIVE stays 1.

Software changes a translation in this order: write the tables, invalidate, write SYNC and wait for
ACTIVE to read 0. Between the table write and the end of that SYNC a transaction may use the old or
the new translation.

Ordering
--------

Each channel has its own translation queue. A transaction enters when an entry is free, and AxREADY is
registered from the number of free entries.

- Reads are issued downstream oldest first among those that are translated and have no older read of
  the same ID still in the queue. A miss therefore never stops hits on other IDs.
- Writes are issued strictly in AW order, because W data carries no ID. A write miss holds every
  later write.
- Downstream B and R pass upstream unchanged, and each ID's responses return in the order its
  transactions were accepted.
- A faulting transaction keeps its place among its ID's transactions. Its local response is sent only
  after every older transaction of its ID has sent its response upstream, and the ID's later
  transactions wait until it has gone.
- Upstream R beats of different IDs can be interleaved, both local error beats with downstream beats
  and downstream beats with each other. Masters behind the MMU must accept interleaved read data.
- W beats go downstream only after their AW has been accepted downstream. Dropped W beats are taken
  from the master at full rate.
- At most NUM_IDT distinct IDs per channel can have bursts outstanding downstream or local responses
  pending. A transaction of a further ID waits. At most 255 bursts of one ID can be outstanding
  downstream on each channel, and a further one waits until one of them returns.

Reads and writes are translated and issued independently, so their relative order downstream is free
unless CTRL.AR_AFTER_AW is set. With AR_AFTER_AW set, a read is issued downstream, or leaves as a
fault, only after every AW accepted in an earlier cycle has been issued downstream or has left its
queue as a fault. This keeps the bridge's strong-mode rule (a read does not pass an older write to its
line) true for masters behind the MMU, at the cost of reads waiting on write misses. With it clear, a
master that needs a read to follow a write waits for BRESP.

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================ ================================================================
Case                                         Outcome
============================================ ================================================================
Two writes to one address                    reach memory in AW order, because writes are issued in AW order
Two reads of one ID                          their data returns in AR order, whatever their addresses
Reads of different IDs, or reads of one      order free downstream and upstream
address on different IDs
A read and a write to one address            order free, unless AR_AFTER_AW is set, in which case the read is
                                             issued after the write
Several misses on one page and context       join one walk, and take its result in one cycle. A request that
                                             arrives in the cycle its walk ends starts a new walk
A miss on a page whose walk was made stale   starts a new walk, while the stale walk still serves the
by an invalidation                           requests that were already waiting on it
A lookup and a fill of one TLB entry         the fill is seen by lookups from the second cycle after the walk
                                             hands it over
A lookup and an invalidation that removes    no lookup from the cycle after the command hits the entry
its entry
A hit and a fault on one page                faults are never cached, so each access to the page walks
                                             again and reports its own fault
Two faults to one record                     the first fills the record and the later one sets MULTI
============================================ ================================================================

Performance
-----------

============================================== ===========================================
Figure                                         Value
============================================== ===========================================
Latency on a TLB hit, AxVALID to downstream    4 cycles, outputs registered
AxVALID, zero load
Lookups                                        one per cycle on each channel
Bursts issued on hits                          one per cycle on each channel
Walk reads in flight                           NUM_WALK, one per walk slot
============================================== ===========================================

A walk that needs no further descriptor read hands its result to the translation queues within
2 x NUM_WALK + 6 cycles of the walk-port R beat that returned its last descriptor (10 cycles with
two walk slots, 14 with four), and a prefetch walk that no request joined frees its slot within
2 x NUM_WALK + 7 cycles of that beat. At zero load, the downstream AxVALID of a burst that waits for
that walk follows within 2 x NUM_WALK + 10 cycles of that R beat.

The measured figures are in the README.

Registers
---------

The APB port has no wait states. Every register is 32 bits. Unlisted addresses and contexts at or
above NUM_CTX read as zero and ignore writes, without PSLVERR. Writes honour PSTRB. All fields reset to
zero.

Register map
~~~~~~~~~~~~

================= =============== ======= ===================================================
Offset            Name            Access  Fields
================= =============== ======= ===================================================
0x000             CTRL            RW      [0] ENABLE, [1] AR_AFTER_AW, [2] GFAULT_IRQ_EN
0x004             SYNC            WO      any write starts a synchronization
0x008             SYNC_STATUS     RO      [0] ACTIVE, [1] PENDING
0x00C             INV_CMD         WO      [1:0] KIND (0 ALL, 1 CTX, 2 VA, 3 IPA), [6:4] CTX
0x010             INV_ADDR_LO     RW      [31:12] address bits 31:12
0x014             INV_ADDR_HI     RW      [15:0] address bits 47:32
0x018             IRQ_STATUS      RO      [7:0] context record pending and enabled, [8] global
                                          record pending and enabled
0x040 + 4s        STREAM s        RW      [0] VALID, [6:4] CTX
0x080             global fault    RW      fault record, see below
                  record
0x100 + 0x40*c    CFG of          RW      [0] S1_EN, [1] S2_EN, [2] NS, [3] PF_EN, [4] IRQ_EN,
                  context c               [13:8] T0SZ, [21:16] VT0SZ, [25:24] SL0
+0x04, +0x08      TTBR_LO, _HI    RW      stage-1 table base, bits 31:0 and 39:32 (an IPA when
                                          stage 2 is on)
+0x0C, +0x10      VTTBR_LO, _HI   RW      stage-2 table base, bits 31:0 and 39:32 (a PA)
+0x20             fault record    RW      fault record of context c, see below
================= =============== ======= ===================================================

``include/clb_mmu_regs.h`` gives every offset and field for software.

Fault records
~~~~~~~~~~~~~

There is one fault record per context and one global record for stream faults and for address size
faults while ENABLE is 0. A stream fault records STAGE2 and LEVEL as 0.

====== ========= ==============================================================================
Offset Name      Fields
====== ========= ==============================================================================
+0x00  FSR       [0] VALID (write 1 to clear the whole record), [1] MULTI, [4:2] TYPE, [5] STAGE2,
                 [7:6] LEVEL, [8] WRITE, [9] S1WALK, [12:10] STREAM, [23:16] ID
+0x04  VA_LO     VA bits 31:0
+0x08  VA_HI     [15:0] VA bits 47:32
+0x0C  IPA_LO    IPA bits 31:0, for a stage-2 fault
+0x10  IPA_HI    [7:0] IPA bits 39:32
====== ========= ==============================================================================

The first fault fills an empty record and sets VALID. A fault is recorded when its translation ends,
before its SLVERR response, so a write of 1 to VALID in between clears it. A fault that finds VALID set only sets MULTI.
When both channels report a fault to one record in the same cycle, the read is recorded and the write
sets MULTI. The VA is the transaction's AxADDR. For a stage-2 fault on the final IPA, the IPA carries
the page offset of the VA. For an S1WALK fault it is the IPA of the stage-1 descriptor that was being read.
``o_irq`` is high while any record is VALID and enabled: a context record by its IRQ_EN, the global
record by CTRL.GFAULT_IRQ_EN.

Secure access
~~~~~~~~~~~~~

A non-secure APB write (``i_pprot[1]`` set) is refused with PSLVERR and changes nothing when:

- it targets CTRL,
- it targets any register of a context whose NS bit is 0,
- it writes a context's CFG with NS = 0 (the value after the PSTRB merge),
- it targets a stream entry that names a secure context, or would make it name one.

The check uses both the value before the write and the value written. A non-secure read of a secure
context's registers returns zero. SYNC, INV_CMD, INV_ADDR, the stream entries of non-secure contexts,
the global record, SYNC_STATUS and IRQ_STATUS are open to both.

Integration
-----------

- Reset the upstream interconnect, the downstream slave and the walk port's memory path in the same
  cycles as the MMU.
- Masters must accept interleaved read data of different IDs.
- Bursts must not cross a 4 KB boundary.
- The page tables must be in memory that the walk port can read and that no write through the MMU
  changes without an invalidation and SYNC.
