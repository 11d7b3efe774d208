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
- Retry and credit-grant handling per request class, with write credits given by allocation age.
- APB4 register file with shadow region registers, commit, fault record and interrupt.

The interface is specified in [doc/interface.rst](doc/interface.rst), and the design review table is in
[doc/design_review.rst](doc/design_review.rst). Software sees the registers through
[include/clb_regs.h](include/clb_regs.h).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the design, with the file list `rtl/clb.f` |
| dv/ | testbench, reference model and test lists (`dv/tests/cases/`) |
| doc/ | specification and design review |
| include/ | C register header |
| syn/ | synthesis constraints |
| tools/ | everything that names the vendor tools (see [tools/README.rst](tools/README.rst)) |

## Running the checks

The test command is:

```
make lint test elab mutants
```

`make lint` reads both builds with Verilator (`-Wall`) and slang. `make test` runs the write
tracker's own testbench and every top-level test listed in `dv/tests/cases/` in the simulator, in both
builds. `make elab` checks the elaborated design for latches, combinational loops and undriven or
multiply driven nets. `make mutants` plants each of the 30 deliberate test bugs of
`dv/mutants/mutants.tsv` in a copy of the RTL and checks that its test fails. `.ci/run` installs what
these need and runs the same command.

`make synth` synthesizes the large build at the ASAP7 slow corner, and `make model` runs the protocol
models. Neither is part of CI. The tools behind each target are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Conditions | Target of make |
|---|---|---|---|---|
| AR to first TXREQ at zero load | at most 6 cycles | 5 (large), 5 (small) | `test_latency` | `make test` |
| AW to first TXREQ at zero load, W with AW | at most 6 cycles | 5 (large), 6 (small) | `test_latency` | `make test` |
| Read bandwidth, large build | 95% of peak | 99.9% | 8 IDs, aligned INCR16, latency 60 to 140, no retries (`perf_read_bw`) | `make test` |
| Ordered write bandwidth | 90% of peak | 95.5% to 96.2% (large), 95.5% to 96.0% (small), five seeds each | one ID, strong mode, grant latency 40 to 100, 5% retried, 48,000 beats measured (`perf_write_bw`) | `make test` |
| Full duplex, large build | none | reads 95.5%, writes 95.5% | 8 read IDs and 4 write IDs, INCR16, latency 60 to 100, 5% retried (`perf_duplex`) | `make test` |
| Worst setup slack at 360 MHz, large build | 0 ps or more | +70.5 ps by the layout estimate, +139.2 ps with ideal clocks | ASAP7 slow corner, 7 fakeram7_64x256 macros | `make synth` |
| Cells, large build | none | 193,078, of which 41,513 registers | area 37,113.8 um2 | `make synth` |

`make model` runs eight protocol model checks, and all eight give their expected result: the message
model (with two and with four home trackers) and the cycle model pass, and each variant that drops one
ordering rule fails. The largest run explores 6.6 million states in about two minutes.

The bandwidth figures are printed by each run with its conditions. Peak is one data beat a cycle.
The write bandwidth seeds are listed in `dv/tests/cases/perf.list`, and each run also prints the mean
number of cycles that a write tracker spends in each state (lines beginning with `OCC`). A run of twice
the length moves each seed's figure by less than half a point.
The synthesis figures are estimates before placement. Synthesis trades spare time for area, so the
slack moves by tens of picoseconds from one RTL change to the next. No layout has been run.

## Known issues

- The small build's write latency at zero load is exactly the 6-cycle limit, because its four W beats
  arrive over four cycles.
- Line and branch coverage and the layout (`make pnr`, equivalence of the routed netlist, gate-level
  simulation) are not built yet.
- `make formal` runs bounded checks only. The read order check is left out of it, because no depth
  that reaches its witness finishes in time. The chain order check stops at 23 steps, and no check
  yet bounds the time from an accepted burst to its response (see `formal/README.rst`).
- In strong mode a read held on an older write keeps its read tracker until that write is done. A
  master whose W data depends on a read that reaches the port behind more held reads than there are
  free read trackers, or on a read on the same ID as a held read, hangs the port. The specification
  states this as a rule for the masters.
