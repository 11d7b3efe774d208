# Calella-IOCB

Calella-IOCB is an I/O-coherent bridge for an 8K smart-TV SoC. It takes one AXI4 slave port from
the media masters, cuts every burst into 64-byte lines, checks each line against a table of
secure-content regions, carries the master's 3-bit content-protection tag downstream, and issues
snooped or non-snooped line requests on a credit-based coherent link toward a home node. Writes on
one ordering chain become visible in the order they were issued, because their CompAcks leave in
chain order.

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

This is release 1.0 of the block.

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
- APB4 register file with shadow region registers, commit, fault record and interrupt.

The interface is specified in [doc/interface.rst](doc/interface.rst), the design review table is in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst). Software sees the registers through
[include/clb_regs.h](include/clb_regs.h).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the design, with the file list `rtl/clb.f` |
| dv/ | testbench, reference model, SVA checker, coverage flow, gate-level checks and test lists (`dv/tests/cases/`) |
| formal/ | formal checks of the top level at the formal size |
| model/ | protocol models of the write chains |
| doc/ | specification, design review and test plan |
| include/ | C register header |
| syn/ | synthesis constraints and layout settings |
| tools/ | everything that names the vendor tools (see [tools/README.rst](tools/README.rst)) |

## Running the checks

The test command is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator (`-Wall`) and slang on both builds |
| `make test` | the write tracker's own testbench and every top-level test of `dv/tests/cases/` in the simulator, in both builds, with the SVA checker of the top level bound |
| `make elab` | checks the elaborated design for latches, combinational loops and undriven or multiply driven nets |
| `make coverage` | the same testbench and test lists in Verilator, with line and branch coverage of the RTL and the cover points of the test plan |
| `make formal` | SymbiYosys checks of the six top-level properties and of the units' own assertions (see [formal/README.rst](formal/README.rst)) |
| `make mutants` | plants each of the 30 deliberate test bugs of `dv/mutants/mutants.tsv` in a copy of the RTL and checks that its test fails |

`.ci/run` installs what these need and runs the same command. Outside CI, `make synth` synthesizes the
large build at the ASAP7 slow corner, `make pnr` lays out the reduced build, `make eq` proves the
routed netlist equal to its RTL, `make gls` runs the gate-level checks, and `make model` runs the
protocol models. The tools behind each target are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Conditions | Target of make |
|---|---|---|---|---|
| AR to first TXREQ at zero load | at most 6 cycles | 5 (large), 5 (small) | `test_latency` | `make test` |
| AW to first TXREQ at zero load, W with AW | at most 6 cycles | 5 (large), 6 (small) | `test_latency` | `make test` |
| Read bandwidth, large build | 95% of peak | 99.9% | 8 IDs, aligned INCR16, latency 60 to 140, no retries (`perf_read_bw`) | `make test` |
| Ordered write bandwidth | 90% of peak | 95.5% to 96.2% (large), 95.5% to 96.0% (small), five seeds each | one ID, strong mode, grant latency 40 to 100, 5% retried, 48,000 beats measured (`perf_write_bw`) | `make test` |
| Full duplex, large build | none | reads 95.5%, writes 95.5% | 8 read IDs and 4 write IDs, INCR16, latency 60 to 100, 5% retried (`perf_duplex`) | `make test` |
| Line coverage of the RTL | 90% | 99.5% (large), 99.5% (small) | all listed tests merged per build | `make coverage` |
| Branch coverage of the RTL | 90% | 97.8% (large), 97.6% (small) | all listed tests merged per build | `make coverage` |
| Cover points of the test plan | every one hit | 41 of 41 hit in each build | both builds | `make coverage` |
| Mutants killed | 28 of 30, at most 2 waived | 28 killed, 2 waived with their reasons | `dv/mutants/waivers.tsv` | `make mutants` |
| Worst setup slack at 360 MHz, large build | 0 ps or more | +99.9 ps by the layout estimate, +39.7 ps with ideal clocks | ASAP7 slow corner, 7 fakeram7_64x256 macros | `make synth` |
| Cells, large build | none | 201,160, of which 42,297 registers | area 38,343.0 um2 | `make synth` |

The coverage figures were measured before the trackers were split into their present units and are
not yet measured again (see the test plan). The bandwidth figures are printed by each run with its
conditions. Peak is one data beat a cycle.
The write bandwidth seeds are listed in `dv/tests/cases/perf.list`, and each run also prints the mean
number of cycles that a write tracker spends in each state (lines beginning with `OCC`). A run of twice
the length moves each seed's figure by less than half a point. The synthesis figures are estimates
before placement.

### Formal checks

`make formal` runs bounded model checks (ABC `bmc3`) of the six properties on the whole bridge at
the formal size (DATA_W 128, 4 read and 4 write trackers, 2 IDs, 2 regions), each against an
environment that keeps the AXI, APB and link rules, with a witness task that must reach the state the
property is about within its depth. The RAM read data and the AXI and link data are left free, which
only adds behaviour. [formal/README.rst](formal/README.rst) gives the environment's limits. Each
property is also a concurrent SVA assertion in `dv/sva/clb_top_sva.sv`, bound to `clb_top` in every
simulation of `make test` and `make coverage`.

| Property | Mode and depth | Witness step | Result | Target of make |
|---|---|---|---|---|
| CompAcks leave in chain order, weak and strong mode | bounded, 23 steps | 21 | pass | `make formal` |
| A failing write sends no request and no data | bounded, 18 steps | 8 | pass | `make formal` |
| At most one response per accepted burst, none without one | bounded, 15 (writes) and 20 (reads) | 10, 13 | pass | `make formal` |
| Each ID's read data returns in order | bounded, not reached | 22 | not run, see known issues | |
| Every request carries the tag that was checked for its line | bounded, 20 steps each class | 8 | pass | `make formal` |
| A write whose elders are acknowledged is acknowledged within 8 cycles | bounded, 28 steps | 21 | pass | `make formal` |
| The units' own assertions | bounded, 10 steps | | pass | `make formal` |

The whole list took 7 min 35 s with four tasks at a time on an 8-core machine, and 13 min 25 s with two tasks on a loaded one.

### Layout, equivalence and gate level

The full-size design is synthesized and timed by `make synth`. It has about 200,000 cells, so
`make pnr` lays out a reduced build from the same `syn/config.mk` and `syn/constraints.sdc`
(`CLB_SIZE=reduced`): DATA_W=256, NUM_RD=18, NUM_WR=8, NUM_REGIONS=2. That is the smallest size that
keeps the 256-bit data path and maps both buffers to fakeram7_64x256 macros (seven macros, placed with
their halo). The reset is timed from the clock tree on. The layout took 12 min 16 s on two cores
(`PNR_CORES=2`).

| Figure | Required | Measured | Target of make |
|---|---|---|---|
| Cells after layout | none | 71,697 standard cells, 7 RAM macros (55,744 after synthesis, 14,205 of them registers) | `make pnr` |
| Area and utilization | none | 9,562.4 um2 of cells, 10,892.7 um2 of macros, 43.3% | `make pnr` |
| Routed nets, router DRC | all routed, no violation | 74,055 of 74,055, 0 | `make pnr` |
| Setup slack, WC and BC | 0 ps or more | +311.8 ps and +755.9 ps, no negative slack | `make pnr` |
| Hold slack, WC and BC | 0 ps or more | +61.3 ps and +10.7 ps, no negative slack | `make pnr` |
| Routed netlist against its RTL | equivalent | equivalent, with no x in the reference to let a difference pass (see `tools/README.rst`), macros compared at their pins, 93 s on two threads | `make eq` |
| Synthesized netlist in the simulator | passes | `test_smoke` and `link_oldest_retried` pass | `make gls` |
| Routed netlist in the simulator | passes | `test_smoke` passes | `make gls` |
| Control outputs after reset, from X | all known | all known from the third clock edge of reset | `make gls` |

`make model` runs eight protocol model checks, and all eight give their expected result: the message
model (with two and with four home trackers) and the cycle model pass, and each variant that drops one
ordering rule fails. The cycle model covers the write tracker pipeline only, so the read hazard and
pending reads are not in it.

## Known issues

- In strong mode a read held on an older write keeps its read tracker until that write is done. A
  master whose W data depends on a read that reaches the port behind more held reads than there are
  free read trackers, or on a read on the same ID as a held read, hangs the port. The specification
  states this as a rule for the masters, and `test_pend_held_reads_one_free` runs the largest legal
  case.
- The reduced layout has 55,744 cells after synthesis, above the 40,000 cells at which a block is laid
  out at reduced size. No smaller size keeps the 256-bit data path with both buffers in macros, and no
  unit-by-unit layout was run.
- `make formal` gives bounded results only, and no unbounded proof finished (abc pdr and k-induction
  were tried on the tag check). The read order check is not in `make formal`: its witness lies at step
  22, and no depth past step 19 finished in 25 minutes. The check that every accepted burst gets its
  response within a bound is not written. Both properties are checked in every simulation by the SVA
  checker. The formal run takes about 13 minutes on two cores, over the 10 minutes it aims at.