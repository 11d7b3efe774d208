# Calella-IOCB

Calella-IOCB is an I/O-coherent bridge for an 8K smart-TV SoC. It takes one AXI4 slave port from
the media masters, cuts every burst into 64-byte lines, checks each line against a table of
secure-content regions, carries the master's 3-bit content-protection tag downstream, and issues
snooped or non-snooped line requests on a credit-based coherent link toward a home node. Writes on
one ordering chain become visible in the order they were issued, because their CompAcks leave in
chain order.

The repository also holds the system MMU that translates the media masters' addresses in two stages
before they reach the bridge. It is a second top level, `clb_mmu_top`, with its own file list, and
it can be used without the bridge (see [System MMU](#system-mmu)). A third top level,
`clb_hn_top`, is a directory home node with a snoop filter that the bridge can connect to port to
port, and it can also be used alone (see [Directory home node](#directory-home-node)).

```
            AXI4 slave                                             coherent link
   AR ──►┌────────────┐ alloc ┌──────────┐ result ┌────────────┐ TXREQ ┌──────────┐──► TXREQ
   AW ──►│ clb_axi_in │──────►│ clb_check│───────►│ clb_rd_trk │──────►│          │──► TXDAT
    W ──►│  splitters │──┐    │ regions  │   ┌───►│ clb_wr_trk │◄─────►│ clb_link │──► TXRSP
    B ◄──│  W buffer  │  │    │ APB regs │   │    └────────────┘  rsp  │ credits  │◄── RXRSP x2
    R ◄──│  R, B      │  └───►┌──────────┐   │          ▲              │          │◄── RXDAT
         └────────────┘       │clb_hazard│───┘          │ data, acks   └──────────┘
               ▲  ▲           │ line CAM │              │
               │  └───────────┴──────────┴──────────────┘
   APB ──► clb_check                                      o_irq ◄── fault record
```

## Features

This is release 1.0 of the bridge.

| Feature | Large build | Small build |
|---|---|---|
| AXI and link data width | 256 bits | 128 bits |
| Reads in flight (read trackers, reorder buffer lines) | 96 | 48 |
| Ordered writes in flight (write trackers, write buffer lines) | 64 | 32 |
| Secure-content regions | 32 | 16 |

- INCR bursts up to 256 beats, WRAP, FIXED, narrow and unaligned transfers, split into 64-byte lines.
- Region check before ownership: secure bit, allowed-master mask, tag direction, snoop attribute.
- Weak ordering (a chain per AXI ID) or strong ordering (one chain for the port), selected by a
  register and changed only at a commit.
- In strong mode a read waits for every older write to its line. A read that lies in the range of an
  older write burst that is not yet split takes a read tracker as a pending read, so it never holds
  back later reads.
- Retry and credit-grant handling per request class, with write credits given by allocation age.
- CompAcks and failing lines take turns, so neither a stream of failing writes nor a stream of
  CompAcks on other chains can hold back the other for more than one turn.
- APB4 register file with shadow region registers, commit, fault record and interrupt.

The interface is specified in [doc/interface.rst](doc/interface.rst), the design review table is in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst). Software sees the registers through
[include/clb_regs.h](include/clb_regs.h).

## System MMU

```
        upstream AXI4 slave                                         downstream AXI4 master
  AR ──►┌──────────────┐  lookup  ┌─────────────┐  fill  ┌──────────────┐
  AW ──►│ clb_mmu_req  │◄────────►│ clb_mmu_tlb │◄───────│ clb_mmu_ptw  │──► walk AR
        │ AR, AW queues│   walk   └─────────────┘        │ walk slots,  │◄── walk R
        │  ID tables   │◄─────────────────────────────── ►│ prefetch     │
        └──────┬───────┘  requests, results              └──────┬───────┘
               │ AR, AW ──────────────────────────────────────────────────────────► m_AR, m_AW
               │ W decisions                                     │ lookup, fill
    W ──► clb_mmu_wdat ──────────────────────────────────► m_W  ┌─┴──────────────┐
  B, R ◄── clb_mmu_resp ◄─────────────────────────── m_B, m_R   │ clb_mmu_wcache │
  APB ──► clb_mmu_regs (streams, contexts, SYNC, faults) ──► o_irq └────────────────┘
```

The system MMU sits between the media masters' interconnect and the bridge. Each burst is translated
from a 48-bit virtual address through an intermediate physical address to a 40-bit physical address
under VMSAv8-64 tables with the 4 KB granule. Its downstream port carries the bridge's AXI4 slave
signals, so it can drive `clb_top` directly, and its page-table walks use a read port of their own.

This is release 1.0 of the system MMU.

| Feature | Large build | Small build |
|---|---|---|
| AXI data width | 256 bits | 128 bits |
| TLB entries, fully associative | 64 | 32 |
| Walk cache entries | 32 | 16 |
| Walks in flight | 4 | 2 |
| Translation queue entries, each channel | 16 | 8 |
| IDs with bursts outstanding, each channel | 16 | 8 |
| Contexts, streams | 8, 8 | 8, 8 |

- Stage 1, stage 2, nested or bypass per context, with 4 KB pages and 2 MB and 1 GB blocks at each
  stage, concatenated stage-2 start tables and every fault type (translation, address size, access
  flag, permission, external abort on a walk read, stream).
- Two TLB lookups a cycle, one per channel. Hits issue one burst a cycle on each channel, and a miss
  never stops hits on other IDs. Writes leave in AW order.
- Walks join a walk in flight to the same page, share a walk cache of stage-1 and stage-2 table
  entries and stage-2 leaves, and prefetch the next page.
- Invalidation by ALL, context, VA and IPA, and SYNC with a pending second SYNC.
- Faulting bursts answer SLVERR in their place among their ID's responses, with a fault record per
  context and a global one, and a level interrupt.
- CTRL.AR_AFTER_AW keeps reads behind older writes, so the bridge's strong mode holds behind the MMU.
- Secure and non-secure contexts, with the APB rules checked on the old and the new value.

The MMU is specified in [doc/mmu.rst](doc/mmu.rst), and software sees its registers through
[include/clb_mmu_regs.h](include/clb_mmu_regs.h). Its review findings are in the design review table.
Its testbench, reference model and the checks they make are described in
[dv/mmu/README.rst](dv/mmu/README.rst).

The MMU has its own line and branch coverage and cover points in `make coverage`, unit proofs of
its six properties in `make formal`, its own mutants, and a reduced build that `make pnr` lays out,
`make eq` proves equal to its RTL and `make gls` runs at gate level. Its large build is synthesized
and timed by `make synth`.

## Directory home node

```
   I/O ports (bridge link, slave side)                     cache ports (cache link)
 TXREQ TXDAT TXRSP ─►┌──────────────┐            ┌───────────────┐◄─ TXREQ TXDAT TXRSP
   RXRSP x2, RXDAT ◄─│clb_hn_io_port│            │clb_hn_cpu_port│─► RXRSP RXDAT RXSNP
                     └──┬────────┬──┘            └──┬──────┬─────┘
              requests  │        │ data   requests  │      │ data, snoop responses
                        ▼        ▼                  ▼      ▼
            ┌──────────────┐  ┌────────────┐  ┌─────────────┐
            │clb_hn_ingress│  │clb_hn_dbuf │  │ clb_hn_snp  │─► snoops
            │ free, parked │  │ line per   │  └─────────────┘
            └──────┬───────┘  │ tracker    │         ▲ done
                   ▼          └─────┬──────┘         │
   ┌─────────┐  ┌───────────┐ plans ┌────────────┐───┘  ┌────────────┐
   │clb_hn_sf│◄►│clb_hn_pipe│──────►│ clb_hn_trk │─────►│ clb_hn_rsp │─► responses, data
   │ ways    │  │ RD TC DEC │ links │ line CAM,  │      └────────────┘
   └─────────┘  │ WR        │       │ age picks  │─────►┌────────────┐ AR AW W ─► memory
                └───────────┘       └────────────┘      │ clb_hn_mem │◄─ R B
   APB ──► clb_hn_regs (status, error record, counters) ──► o_irq   └────────────┘
```

The directory home node is the point of coherence between memory and the agents that share it: CPU
clusters on cache ports, whose lines it tracks in an inclusive snoop filter, and I/O-coherent
requesters such as the bridge on I/O ports, which speak the bridge's coherent link exactly, so
`clb_top` connects to it port to port. It is a third top level, `clb_hn_top`, with its own file list
`rtl/clb_hn.f`, and it can be used without the bridge or the MMU.

| Feature | Large build | Small build |
|---|---|---|
| Link and memory data width | 256 bits | 128 bits |
| I/O ports, cache ports | 2, 4 | 1, 2 |
| Home trackers, of which kept for evictions | 128, 8 | 64, 4 |
| Snoop filter, sets x ways (one fakeram7_2048x39 per way) | 2048 x 8 | 2048 x 4 |

- Cache states I, SC, UC and UD, with ReadShared, ReadUnique, CleanUnique, WriteBack (with cancelled
  data) and Evict from the caches, and SnpOnce, SnpShared and SnpUnique to them.
- I/O ReadOnce, ReadNoSnoop, WriteUniqueFull, WriteUniquePtl (merged over returned dirty data) and
  WriteNoSnoop, with CompAck, on the bridge's link.
- A coherence pipeline (read, compare, decision, write) that takes one request a cycle in acceptance
  order, with the set and line hazards, per-line chains in lookup order and victim choice that skips
  ways held by live trackers. Evictions take any free tracker, and a request that finds no usable way
  or no eviction tracker parks and re-enters ahead of new requests.
- No Retry. A request waits at its port queue for a tracker, held back by link credits, so two
  requesters whose write chains cross cannot deadlock.
- One 64-byte line per memory burst, with AxID the tracker and AxUSER carrying the source, master and
  content-protection tag.
- APB4 registers with a sweep status, per-port protocol error bits, an error record with interrupt and
  event counters.

The home node is specified in [doc/hn.rst](doc/hn.rst), software sees its registers through
[include/clb_hn_regs.h](include/clb_hn_regs.h), and its review findings are in the design review
table. Its testbench, reference model and behavioural caches are described in
[dv/hn/README.rst](dv/hn/README.rst). Its coherence protocol is model-checked by `make model`.

This is the first version of the home node. Every unit of its plan is in the RTL and its main paths
run end to end in both builds, but its coverage, proofs, synthesis and layout are not done yet, and
some figures are missed (see [Known issues](#known-issues)).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the design, with the file lists `rtl/clb.f` (bridge), `rtl/clb_mmu.f` (system MMU) and `rtl/clb_hn.f` (home node) |
| dv/ | testbenches, reference models, SVA checker, coverage flow, gate-level checks, mutant tables and test lists (`dv/tests/cases/`) |
| formal/ | formal checks of the bridge at the formal size |
| model/ | protocol models of the bridge's write chains and of the home node's coherence protocol and pipeline |
| doc/ | specifications, design review and test plan |
| include/ | C register headers |
| syn/ | synthesis constraints and layout settings |
| tools/ | everything that names the vendor tools (see [tools/README.rst](tools/README.rst)) |

## Running the checks

The test command is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator (`-Wall`) and slang on both builds of the three tops |
| `make test` | the write tracker's, the walker's and the home node data buffer's own testbenches, and every top-level test of `dv/tests/cases/` in the simulator, in both builds of the three tops, with the SVA checkers of the three tops bound |
| `make elab` | checks the elaborated design of the three tops for latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | the testbenches of the bridge and the MMU in Verilator, with line and branch coverage of each top's RTL and the cover points of the test plan, on the first listed seed of each test and build (the home node has no coverage run yet) |
| `make formal` | SymbiYosys proofs of the six properties of the bridge and the MMU, unit by unit, and bounded checks of the bridge's on the whole bridge (see [formal/README.rst](formal/README.rst)); the home node has no proofs yet |
| `make mutants` | plants each deliberate test bug of `dv/mutants/mutants.tsv` (bridge), `dv/mutants/mmu_mutants.tsv` (MMU) and `dv/mutants/hn_mutants.tsv` (home node) in a copy of the RTL and checks that its test fails |

`.ci/run` installs what these need and runs the same command. Two clean clones of this version, each
with an empty HOME and started together on this 8-core machine, passed in 33 min 31 s pinned to six
cores (`taskset -c 2-7`) and in 65 min 58 s pinned to the other two (`taskset -c 0,1`), within the
100 minutes that CI is allowed on a two-core machine. Those two runs shared the machine's memory and
caches for the first 33 minutes, so the two-core time is on the high side. On two cores, `make test`
took about 11 minutes, `make coverage` about 26, `make formal` about 15 and `make mutants` about 8.

Three changes keep that time down:

- When `make test` and `make coverage` run in one make call, as in CI, `make test` leaves to
  coverage the runs that coverage makes in Verilator (the first listed seed of each test and build,
  328 of 536 runs), and coverage judges them against their lists. Each of these runs is therefore
  made once. Runs from a random initial state stay in the simulator, which runs them in four states.
  `make test` on its own still runs every listed run in the simulator.
- The random soaks (`test_random`, `test_random_strong` and both W-after-R soaks) run 200
  transactions a seed instead of 400. At 400, the second half of their first seeds hit no line,
  branch or cover point that the other tests of `make coverage` missed, in either build. Halving
  them saved 187 CPU seconds in `make test` and 133 in `make coverage`.
- Eleven bridge mutants that ran to the testbench watchdog in a soak or in `link_stress` now name a
  shorter listed test that fails with the same fault, which saved 432 CPU seconds.

Coverage runs each test once per build, on its first listed seed, and leaves out the `perf_` and
`mmu_perf_` tests, which repeat the random tests' traffic at length to measure a figure, and the
chain test, whose top would need a third bridge build (`dv/coverage/skip.txt`). The simulator still
runs every listed seed in `make test`. Set `COVERAGE_ALL=1` to measure coverage over every listed
run. The longest single runs of CI are `cov_fault_count_saturate` in coverage, about 8 minutes per
build, because its 65,000 failing lines make the testbench slow in Verilator.

Outside CI, `make synth` synthesizes the large builds of the bridge and the MMU at the ASAP7 slow
corner, `make pnr` lays out their reduced builds, `make eq` proves each routed netlist equal to its
RTL, `make gls` runs the gate-level checks of both, and `make model` runs the protocol models of the
bridge and the home node. The home node is not yet synthesized or laid out. The targets
`pnr-bridge`, `pnr-mmu`, `eq-bridge`, `eq-mmu`, `gls-bridge` and `gls-mmu` run one top. The tools behind each target
are listed in `tools/README.rst`.

## Measured results

### Bridge

| Figure | Target | Measured | Conditions | Target of make |
|---|---|---|---|---|
| AR to first TXREQ at zero load | at most 6 cycles | 5 (large), 5 (small) | `test_latency` | `make test` |
| AW to first TXREQ at zero load, W with AW | at most 6 cycles | 5 (large), 6 (small) | `test_latency` | `make test` |
| Read bandwidth, large build | 95% of peak | 99.9% | 8 IDs, aligned INCR16, latency 60 to 140, no retries (`perf_read_bw`) | `make test` |
| Ordered write bandwidth | 90% of peak | 95.2% to 95.5% (large), 95.1% to 95.5% (small), five seeds each | one ID, strong mode, grant latency 40 to 100, 5% retried, 48,000 beats measured (`perf_write_bw`) | `make test` |
| Full duplex, large build | none | reads 95.2%, writes 95.5% | 8 read IDs and 4 write IDs, INCR16, latency 60 to 100, 5% retried (`perf_duplex`) | `make test` |
| Line coverage of the RTL | 90% | 99.8% (large), 99.8% (small) | first listed seed of each test, no `perf_` tests, merged per build | `make coverage` |
| Branch coverage of the RTL | 90% | 97.8% (large), 97.8% (small) | as above | `make coverage` |
| Cover points of the test plan | every one hit | 41 of 41 hit in each build | both builds | `make coverage` |
| Mutants killed | 28 of 30, at most 2 waived | 28 killed, 2 waived with their reasons | `dv/mutants/waivers.tsv` | `make mutants` |
| Worst setup slack at 360 MHz, large build | 0 ps or more | +84.1 ps by the layout estimate, +188.3 ps with ideal clocks | ASAP7 slow corner, 7 fakeram7_64x256 macros | `make synth` |
| Cells, large build | none | 194,399, of which 40,336 registers | area 37,342.9 um2 | `make synth` |

The bandwidth figures are printed by each run with its conditions. Peak is one data beat a cycle.
The write bandwidth seeds are listed in `dv/tests/cases/perf.list`, and each run also prints the mean
number of cycles that a write tracker spends in each state (lines beginning with `OCC`). A run of twice
the length moves each seed's figure by less than half a point. The synthesis figures are estimates
before placement.

### System MMU

| Figure | Target | Measured | Conditions | Target of make |
|---|---|---|---|---|
| Added latency on a TLB hit, AxVALID to downstream AxVALID | at most 4 cycles | 4 (AR and AW, both builds) | zero load, nested context, outputs registered (`mmu_perf_hit_latency`) | `make test` |
| Bursts issued on hits | one a cycle on each channel | 1.000 on AR and AW, both builds | 256 single-beat bursts on 4 IDs, every lookup a hit (`mmu_perf_hit_rate`) | `make test` |
| Read bandwidth, large build | 95% of peak | 98.1% to 98.3% on three seeds | 8 IDs on 8 streams in one context, each reading 128 KB linearly with aligned INCR16, nested 4 KB over 2 MB, prefetch on, cold TLB and walk cache, walk and downstream latency 60 to 140 (`mmu_perf_read_bw`) | `make test` |
| Read bandwidth, one context per stream, large build | 95% of peak | 95.6% to 97.1% on three seeds, 92.6% on a fourth | as above, with each stream in its own context (`mmu_perf_read_bw_ctx8`) | `make test` |
| Write bandwidth, large build | 90% of peak | 100.0% on three seeds | one ID writing 256 KB linearly with aligned INCR16, the same translation and latencies (`mmu_perf_write_bw`) | `make test` |
| Mutants killed | 28 of 30, at most 2 waived | 28 killed, 2 waived with their reasons | `dv/mutants/mmu_waivers.tsv` | `make mutants` |
| Line coverage of the RTL | 90% | 98.7% (large), 98.7% (small) | files of `rtl/clb_mmu.f`, first listed seed of each test, no `mmu_perf_` or chain tests, merged per build | `make coverage` |
| Branch coverage of the RTL | 90% | 98.7% (large), 98.6% (small) | as above | `make coverage` |
| Cover points of the test plan | every one hit | 104 of 104 hit in each build | both builds | `make coverage` |
| Worst setup slack at 360 MHz, large build | 0 ps or more | +160.2 ps by the layout estimate, +323.6 ps with ideal clocks | ASAP7 slow corner, no macros | `make synth` |
| Cells, large build | none | 122,956, of which 21,889 registers | area 16,850.9 um2 | `make synth` |

Bandwidth is counted from the first to the last data beat, so the cold-start walks before the first
beat are outside it. Counted from the first request, the figures are 95.2% to 95.7% (one context),
93.0% to 94.4% (one context per stream) and 90.3% to 90.8% (write). The plan's read conditions do not
say how many contexts the eight streams use, so both cases are measured.

### Directory home node

| Figure | Target | Measured | Conditions | Target of make |
|---|---|---|---|---|
| ReadOnce that misses, request flit to memory ARVALID | at most 8 cycles | 6 (large), 6 (small) | zero load (`hn_perf_latency`) | `make test` |
| WriteUniqueFull that misses, request flit to WriteGrant | at most 8 cycles | 6 (large), 6 (small) | zero load (`hn_perf_latency`) | `make test` |
| ReadShared on a unique holder, request flit to snoop flit | at most 8 cycles | 7 (large), 7 (small) | zero load (`hn_perf_latency`) | `make test` |
| Memory RLAST to the requester's last data flit | at most 6 cycles | 6 (large), 8 (small, missed) | zero load, credits available (`hn_h4_rlast_to_last_flit`) | `make test` |
| Allocating cache misses into full sets | at least 90% of one read every 4 cycles over four caches | 77.8% (missed), longest wait 1,562 cycles | large build, 16 warm sets, every victim dirty, memory read latency 60 to 140 and write response 20 to 60 (`hn_h3_full_sets_dirty_victims`) | `make test` |
| Bridge in front, reads | 95% of peak | 100.0% | `clb_top` large on one I/O port, 8 IDs, aligned INCR16, memory read latency 60 to 140, 2,000 beats after 1,000 of warm-up (`hn_chain_perf_read_bw`) | `make test` |
| Bridge in front, ordered writes | 90% of peak | 100.0% | one ID in strong mode, the home's own grants, memory write response 20 to 60, 2,000 beats after 1,000 of warm-up (`hn_chain_perf_write_bw`) | `make test` |
| Bridge in front, full duplex | 90% each way | reads 83.6%, writes 82.1% (missed) | the bridge's duplex traffic, the same latencies (`hn_chain_perf_duplex`) | `make test` |
| Ingress | one request a cycle over all ports | not measured yet | | |
| Mutants killed | 28 of 30, at most 2 waived | 29 killed, 1 waived with its reason | `dv/mutants/hn_mutants.tsv`, `dv/mutants/hn_waivers.tsv` | `make mutants` |

The bridge-in-front windows are shorter than the bridge's own runs, to keep CI within its time. The
home node's tests cost about 25 CPU-minutes in the simulator, most of it in the large build, whose
2,048-cycle snoop filter sweep alone takes 10 to 15 s of every run.

### Formal checks

`make formal` proves each of the bridge's six properties for unbounded time on the units that own
it, at the formal size (DATA_W 128, 4 read and 4 write trackers, 2 IDs, 2 regions). Each unit is
proved through its ports, with what its neighbours do as assumptions, and each such assumption is
proved as an assertion on the unit that drives it, except where [formal/README.rst](formal/README.rst)
says otherwise. The units' own invariants (busy bits, list heads and tails, elder pointers, one-hot
picks, counters) are proved with them. Every proof has a witness task that must reach the state the
property is about. The bounded checks of the properties on the whole bridge (ABC `bmc3`) stay in the
list. Each property is also a concurrent SVA assertion in `dv/sva/clb_top_sva.sv`, bound to `clb_top`
in every simulation of `make test` and `make coverage`.

| Property | Unbounded proof, units and engine | Bounded check of the whole bridge | Target of make |
|---|---|---|---|
| CompAcks leave in chain order, weak and strong mode | `wr_order` on `clb_wr_trk`, with the link and write buffer (`wr_link`, `wr_wdat`), k-induction | 23 steps | `make formal` |
| A failing write sends no request and no data | `wr_fail` on `clb_wr_trk` and `wr_wdat` on the write buffer, k-induction | 18 steps | `make formal` |
| Every accepted burst gets exactly one response | at most one, and none without one: `wr_bresp`, `rd_resp`, `rd_split`, k-induction. Gets one, written as a bounded-response safety property under a fair BREADY and RREADY: `wr_btime` (B within 17 cycles of the last line) and `rd_live` (a line's beats within 2n+1 cycles) | 15 (writes), 20 (reads) | `make formal` |
| Each ID's read data returns in order | `rd_order` on `clb_rd_order`, `rd_recv`, `rd_lane`, k-induction | not run (see known issues) | `make formal` |
| Every request carries the tag that was checked for its line | `rd_tag`, `chk_wr_tag`, `chk_link`, k-induction | 20 steps each class | `make formal` |
| A write whose elders are acknowledged is acknowledged within a stated bound | `wr_acktime`, `wr_acktime_chk`, `wr_acktime_failing`, k-induction: 11 cycles at the tracker, 14 at the ports with four write trackers | 8 cycles, 28 steps | `make formal` |
| A failing line that is ready to finish is done within a stated bound | `wr_failtime` on `clb_wr_trk`, k-induction: 9 cycles with four write trackers | | `make formal` |
| A line checked before and after a commit is judged by the table the specification assigns it, with APB writes free | `chk_commit` on `clb_check`, k-induction | | `make formal` |
| The units' own assertions | | 10 steps | `make formal` |

The system MMU's six properties are proved the same way, unit by unit, at the MMU's formal size
(DATA_W 128, ID_W 1, NUM_TLB 4, NUM_WC 4, NUM_WALK 2, NUM_AR 4, NUM_AW 4, NUM_IDT 2, NUM_CTX 2), with
the units' own invariants (age matrix, ID table counts, one-hot picks, a TLB that never holds two
entries one lookup can match). Each property is also written as concurrent SVA in
`dv/sva/clb_mmu_*_sva.sv`, bound in every MMU simulation of `make test` and `make coverage`. The 55
MMU tasks, witnesses included, took 6 min 46 s with two jobs and 571 s of CPU time. Engines, depths,
times and what each task leaves open are in [formal/README.rst](formal/README.rst).

| MMU property | Tasks, units and engine | Bound | Target of make |
|---|---|---|---|
| Each ID's responses return in upstream order | `mmu_req_order_ar`, `mmu_req_order_aw` on `clb_mmu_req`, `mmu_resp_b`, `mmu_resp_r` on `clb_mmu_resp`, k-induction | unbounded | `make formal` |
| Every accepted burst gets exactly one response | `mmu_req_once_ar`, `mmu_req_once_aw` (each burst leaves the queue once), `mmu_resp_b`, `mmu_resp_r` (one upstream response each), `mmu_resp_live` (at most 3 cycles while the master is ready), k-induction | unbounded, with no bound on the wait in the queue | `make formal` |
| A faulting burst sends no downstream request and no W beat | `mmu_req_fault_ar`, `mmu_req_fault_aw` (k-induction), `mmu_wdat_beats` on `clb_mmu_wdat` (pdr) | unbounded | `make formal` |
| Nothing is issued downstream on a TLB entry after the invalidation that removed it took effect | `mmu_inv_tlb`, `mmu_inv_wc`, `mmu_inv_req_rd`, `mmu_inv_req_wr`, with `mmu_tlb_overlap`, k-induction | unbounded | `make formal` |
| SYNC does not complete while an older transaction or walk remains | `mmu_sync_regs` on `clb_mmu_regs`, `mmu_sync_walk` on `clb_mmu_ptw` (k-induction), `mmu_sync_ar`, `mmu_sync_aw` on the queues (bounded) | unbounded, 10 steps for the queues | `make formal` |
| A walk ends within 10 cycles of its last descriptor read (11 for a prefetch walk nobody joined) | `mmu_ptw_end` on two walk slots (pdr), with `mmu_ptw_glue` and `mmu_ptw_wcache` (k-induction) | unbounded, at two walk slots | `make formal` |

### Layout, equivalence and gate level

The full-size design is synthesized and timed by `make synth`. It has about 200,000 cells, so
`make pnr` lays out a reduced build from the same `syn/config.mk` and `syn/constraints.sdc`
(`CLB_SIZE=reduced`): DATA_W=256, NUM_RD=18, NUM_WR=8, NUM_REGIONS=2. That is the smallest size that
keeps the 256-bit data path and maps both buffers to fakeram7_64x256 macros (seven macros, placed with
their halo). The reset is timed from the clock tree on. The layout took 2 min 16 s on four cores
(`PNR_CORES=4`), after 7 s of synthesis, on a machine busy with other builds.

| Figure | Required | Measured | Target of make |
|---|---|---|---|
| Cells after layout | none | 70,632 standard cells, 7 RAM macros (55,723 after synthesis, 14,265 of them registers) | `make pnr` |
| Area and utilization | none | 9,480.9 um2 of cells, 10,892.7 um2 of macros, 43.1% | `make pnr` |
| Routed nets, router DRC | all routed, no violation | 72,701 of 72,701, 0 | `make pnr` |
| Setup slack, WC and BC | 0 ps or more | +276.5 ps and +742.0 ps, no negative slack | `make pnr` |
| Hold slack, WC and BC | 0 ps or more | +61.7 ps and +9.6 ps, no negative slack | `make pnr` |
| Routed netlist against its RTL | equivalent | equivalent, with no x in the reference to let a difference pass, macros compared at their pins, 14 s on four threads | `make eq` |
| Synthesized netlist in the simulator | passes | `test_smoke` and `link_oldest_retried` pass | `make gls` |
| Routed netlist in the simulator | passes | `test_smoke` passes | `make gls` |
| Control outputs after reset, from X | all known | all known from the third clock edge of reset, and every valid, ready and link credit low in every reset cycle | `make gls` |

The system MMU has 122,956 cells at its large build, so `make pnr` lays out a reduced build from the
same `syn/config.mk` and `syn/constraints.sdc` (`CLB_TOP=clb_mmu_top`, `CLB_SIZE=reduced`):
DATA_W=256, ID_W=1, NUM_TLB=2, NUM_WC=2, NUM_WALK=2, NUM_AR=2, NUM_AW=2, NUM_IDT=1, NUM_CTX=1. That
keeps the 256-bit data path and both TLB lookup ports, with every other count at the least the RTL
takes: the TLB and the walk cache need two entries for their pseudo-LRU tree, the walker two slots,
and a translation queue of one entry would be read through an index that can pass its end. The MMU
has no RAM macros. Its layout took 95 s on two cores (`PNR_CORES=2`).

| MMU figure | Required | Measured | Target of make |
|---|---|---|---|
| Cells after layout | none | 26,778 standard cells (19,632 after synthesis, 4,884 of them registers) | `make pnr` |
| Area and utilization | none | 3,476.5 um2 of cells, 48.6% | `make pnr` |
| Routed nets, router DRC | all routed, no violation | 27,500 of 27,500, 0 | `make pnr` |
| Setup slack, WC and BC | 0 ps or more | +663.7 ps and +897.9 ps, no negative slack | `make pnr` |
| Hold slack, WC and BC | 0 ps or more | +58.4 ps and +16.2 ps, no negative slack | `make pnr` |
| Port delays | minimum and maximum on every port | on all 830 inputs but the clock and all 783 outputs | `make pnr` |
| Routed netlist against its RTL | equivalent | equivalent, with the eight x values of the reference free, so the netlist must agree whatever they hold | `make eq` |
| Synthesized and routed netlists in the simulator | pass | `mmu_smoke` and `mmu_rand_nested` pass on both | `make gls` |
| Control outputs after reset, from X | all known | all 15 known from the third clock edge of reset | `make gls` |

`make model` runs 19 protocol model checks, and all 19 gave their expected result in one run of
18 min 49 s with four threads on a machine shared with other builds.

- The bridge's eight: the message model (with two and with four home trackers) and the cycle model
  pass, and each variant that drops one ordering rule fails. The cycle model covers the write tracker
  pipeline only, so the read hazard and pending reads are not in it, and neither are the turns of
  CompAcks and failing lines. Its check `wrpipe` is close to the five-minute limit: it passed in
  277 s, and in an earlier run on the loaded machine it was cut off at 300 s.
- The home node's eleven: the message model (two caches and an I/O requester, a separate ReadOnce
  run, and two I/O requesters whose write chains cross) and the cycle model of the coherence pipeline
  pass, and the eight variants that drop a rule fail (a CleanUnique whose copy is dropped, an Evict
  from a cache that a snoop removed, a home that retries crossing chains, and a pipeline without its
  set hazard, line hazard, forward of an ending tracker or exclusion of recorded ways). Each home
  node check took at most 103 s. The specification's section "Protocol models" says what each model
  leaves out and which test covers each counterexample.

## Known issues

- The home node misses its budget for allocating cache misses into full sets: 77.8% of the offered
  rate against 90% in the large build, with 260 of 600 reads parked and one read waiting 1,562 cycles
  against the test's bound of 1,000. The small build, offered half the rate, has one wait of 1,115
  cycles (`hn_h3_full_sets_dirty_victims`, `known-fail` in both builds).
- In the home node's small build, memory RLAST to the requester's last data flit takes 8 cycles
  against 6, because a line has four beats at DATA_W 128 (`hn_h4_rlast_to_last_flit`, `known-fail`).
  The large build takes 6.
- With the bridge in front in full duplex, the home node reaches 83.6% of peak on reads and 82.1% on
  writes against 90% each way (`hn_chain_perf_duplex`, `known-fail`). The bridge's read and write
  bursts fall in the same snoop filter sets, and the set hazard holds back every later request of a
  set until the older one has passed its write stage. A hashed set index is the likely fix, but it
  changes the specification and needs the cycle model run again.
- A snoop filter eviction writes its dirty data to memory with AWUSER {1, 0, 0} and AWPROT 0, because
  the filter keeps neither the line's tag nor its security, so the memory-side encryption engine sees
  tag 0 for those writes. The specification states it. Carrying the tag and the non-secure bit with
  the snoop data would remove it.
- Each source of the home node's error record reports one error a cycle (every port, the trackers and
  the snoop unit). Other unexpected flits of that cycle are dropped without setting their port's
  sticky STATUS bit.
- The home node's snoop unit counts a snoop as outstanding from the cycle in which it accepts the
  snoop, before the snoop flit is sent on RXSNP. A SnpResp for that snoop sampled in between is taken
  as its response, although the cache cannot have seen the snoop. A cache that keeps the protocol never
  sends one, and no listed test does.
- When the system MMU's prefetch queue is full and no page leaves it, a new page pushes out the
  oldest queued page, where the specification ("Prefetch") drops the new page. Only the choice of
  pages walked ahead changes, never a translation, a fault record or a response. A run of the
  prefetch unit alone showed it, and no listed test checks which page is dropped.
- While many cache reads are parked, every tracker that ends wakes all of them, and their new
  lookups hold back new requests. With 12 reads parked across three full sets, I/O ReadOnce requests
  were served about once every 60 cycles in a scratch run of the large build. No listed test measures
  it.
- Requests hold at most NUM_HT - NUM_EVT - 1 home trackers (119 in the large build), one fewer than
  the NUM_EVT reserve alone would leave, because an eviction tracker taken in the same cycle cannot
  gate the port queues in time.
- The home node has no line or branch coverage run, no formal proofs, no synthesis and no layout yet.
  The ingress rate of one request a cycle is not measured by a test. The home node's tests predict
  PARK_COUNT only in `hn_cex_victim_recorded`, and check SF_EVICT_COUNT within a range, because a
  tracker reused on the same line can hide an eviction at the ports. The chain test with the bridge
  in front has no reset in mid-traffic.
- The bridge takes every RXDAT flit from its buffer in the cycle after the flit arrives, so no test
  can hold a read's first flit there. `link_retry_answered_read` places its third Retry while the
  line's last flit is in the buffer, and a Retry behind a first flit that waits there is covered only
  by the read units' proof (`rd_retry`).
- In strong mode a read held on an older write keeps its read tracker until that write is done. A
  master whose W data depends on a read that reaches the port behind more held reads than there are
  free read trackers, or on a read on the same ID as a held read, hangs the port. The specification
  states this as a rule for the masters, and `test_pend_held_reads_one_free` runs the largest legal
  case.
- The reduced layout has 55,723 cells after synthesis, above the 40,000 cells at which a block is laid
  out at reduced size. No smaller size keeps the 256-bit data path with both buffers in macros, and no
  unit-by-unit layout was run.
- The whole-bridge checks of `make formal` are bounded. The whole-bridge read order check is not in
  the list: its witness lies at step 22, and no depth past step 19 finished in 25 minutes. Read order
  is proved on the read units instead.
- The unit proofs leave some links of the chain argued rather than proved: the AR queue and
  allocation mux in `clb_axi_req`, data values through the reorder buffer's banks, that the home
  answers only what it was sent, and the write tracker's progress (`wr_done`, outside the default
  list). A second attempt split that progress into stages. The data send (`wr_dstime`, 11 cycles)
  and the finish of a failing line (`wr_failtime`, 9 cycles) are proved, but the request stage
  (`wr_reqtime`) is not: a bound of 16 cycles failed its induction step, and 24 cycles did not finish
  in 5 minutes. The "gets one response" half is therefore proved from the B table and the R
  sequencer onward only. That a held write resend keeps its class credit until the link takes it,
  and so goes to the write that was oldest when it was first offered, is argued from the link's
  credit count and not proved.
- The whole-bridge `acktime` check bounds the CompAck wait at 8 cycles to a depth of 28 steps, but the
  unit proofs support 14 cycles at the ports for four write trackers only. In the full-size builds,
  due CompAcks are sent in round-robin order of their write trackers, so a due CompAck waits for at
  most NUM_WR - 1 other CompAcks (63 large, 31 small), each of which can wait for the home's TXRSP
  credit. The failing-wait tests and `test_ack_order_credit_on_empty` check that order in both
  builds, but no proof covers it, and no test checks it behind a failing older write. With a home
  that returns a TXRSP credit only when the bridge holds none, a CompAck of the large build waited up
  to 54 cycles behind 17 others (`test_ack_wait_credit_on_empty`, `known-fail` against 14 cycles).
- The B response of a failing burst is bounded (14 + 10 cycles per line) only while each of its lines
  holds a write tracker when its data completes. A line that still waits for a free tracker waits as
  long as the home keeps the trackers of other writes. The 9-cycle wait of a ready failing line is
  proved for four write trackers only, and in the full-size builds each failing line of another chain
  served first adds up to 4 cycles, which no proof covers.
- The MMU's one-context-per-stream read bandwidth misses 95% on one of four listed seeds
  (`mmu_perf_read_bw_ctx8`, seed 186, 92.6%, listed as `known-fail`). Demand walks keep the four walk
  slots busy about half the time, so the prefetch cannot get ahead.
- The MMU files `clb_mmu_req.sv` and `clb_mmu_ptw_slot.sv` (617 lines each) are a little longer
  than the 600 lines after which a file is usually split.
- In the MMU's formal build (four AW queue entries), an AW stream that always hits reaches 0.8 bursts
  a cycle, because a write stays in its queue until its AW is first presented. The large and small
  builds run at one a cycle.
- The MMU's AxREADY drops for a cycle after an invalidation while translations are looked up again.
- Only the MMU's reduced build (one ID bit, one context, two-entry TLB, walk cache and queues) is laid
  out and simulated at gate level. The large build is timed by `make synth` only.
- The MMU's proofs run at its formal size only, and some links are open. The translation queues'
  SYNC drain reports (`mmu_sync_ar`, `mmu_sync_aw`) are bounded checks of 10 steps, after two
  attempts at an unbounded proof. The walk-end bound (10 cycles, 11 for a prefetch walk that frees
  its slot) is proved for two walk slots, and the large build's four are checked in simulation
  only. No bound on the time a translated burst waits in its queue is proved, because the ID table
  holds an ID back while 255 of its bursts of one generation are outstanding. That a done comes
  only for a burst that left the queue is argued from the response path's proofs and the AXI rules,
  not proved in one task.
- The MMU testbench's own checks accept a translation removed by an invalidation until the SYNC that
  follows, as the specification allows, so only the bound checkers (`dv/sva/clb_mmu_tlb_sva.sv`)
  catch a lookup or issue on a removed translation. No MMU test offers a dropped W beat while the W
  register slice's skid entry is full, which only the proof `mmu_wdat_beats` checks.
- The MMU's local write error queue uses at most NUM_AW - 2 of its NUM_AW entries, because every
  pending local B also holds an ID table entry, and the drop of a fill that meets an invalidation in
  the TLB and the walk cache can never act, because the walker withholds such fills. Both show as
  missed branches in `make coverage`. Verilator also counts the AR and AW copies of `clb_mmu_req`
  apart, so each copy's branches for the other channel are missed, and two lines of
  `clb_mmu_req_idt` are not reached in the small build.
- Some MMU cover points (the AR_AFTER_AW holds, full queues and stalls) are hit only by random tests
  on their listed seeds.
