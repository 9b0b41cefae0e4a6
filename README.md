# Randers-IQ

Randers-IQ is the register-rename and integer issue engine of an RV64
out-of-order core. It renames four micro-ops a cycle onto 128 physical
registers, keeps 16 branch checkpoints with one-cycle restore, holds up to 64
ops in one unified issue queue, and issues up to six a cycle, oldest first on
each port. Dependents of single-cycle ops issue back to back, and dependents
of loads wake speculatively three cycles after the load and are replayed
selectively when the load misses.

The RTL is Verilog-2005 and ships in two builds from one source. The full
build compares 7-bit tags in every queue entry. The split build divides the
queue into regions that compare 5, 6 and 7 bits and steers each op by the
widest tag it still waits for.

```
 dispatch, 4 slots
        |
  +-----v-------+   +--------+
  | rq_ren      |<--| rq_fl  |  free list, 16-tag buffer,
  | skid, RN1,  |   +--------+  allocation vectors
  | RN2, map,   |   +--------+
  | checkpoints |-->| rq_bsy |  busy table, 8 set ports
  +-----+-------+   +---+----+
        | rename        | ready bits
  +-----v---------------v------------------------+
  | rq_stq  DS: width class, region, entry, port |
  +-----+----------------------------------------+
        | up to 4 writes
  +-----v-------+   +--------+     8 tag buses
  | rq_iq       |<->| rq_sel |---> (4 fast, multiply, load hit,
  | 64 entries, |   | age    |      divide, refill)
  | CAM, store  |   | matrix |
  +-------------+   +---+----+
                        | 6 issue ports, kills
                    +---v----+
                    | rq_rpl |  load shadow, cancel, confirm
                    +--------+
```

## Features

- Four-wide rename with intra-bundle RAW and WAW bypass, `x0` never renamed,
  and a one-bundle skid register behind a registered dispatch ready.
- Free list that hands out the four lowest free tags a cycle from a
  two-stage pick and a 16-tag buffer, and returns up to four tags a cycle at
  commit.
- 16 branch checkpoints taken in RN2 for any number of branches per bundle,
  one-cycle restore, per-checkpoint allocation vectors, branch-mask kill and
  resolve clear everywhere an op can be.
- 64-entry queue with a single-cycle wakeup-select loop, a 64x64 age matrix
  and one oldest-ready pick per port.
- Speculative load wakeup with a cancel one cycle later, selective replay of
  transitive dependents and per-port kill outputs.
- Full flush from the committed map, and event outputs for performance
  counters.
- Split build with 5-, 6- and 7-bit regions, upper-zero flags computed once
  per bus, and per-region stall events.

The ports, their timing and every rule a testbench needs are in
[doc/interface.rst](doc/interface.rst). The unit contract is in
[doc/microarchitecture.rst](doc/microarchitecture.rst) and the design review
in [doc/design_review.rst](doc/design_review.rst).

## Using it

| Command | What it does |
| --- | --- |
| `make test BUILD=full SEED=3 TEST=chain` | one top-level test |
| `make test BUILD=split TEST=mix` | the independent-mix rate in the split build |
| `make test BUILD=split TEST=spike_prog PROG=qsort` | one program, checked against the ISA simulator's commit log |
| `make test` | the whole top-level regression in both builds |
| `make compare` | every program in both builds, cycle counts and per-region stalls |
| `make unit` | unit testbenches of `rq_fl` and of `rq_iq` with `rq_sel` |
| `make lint`, `make elab` | Verilator and slang lint, and the synthesis tool's structural checks |
| `make formal` | the proofs listed in [formal/README.rst](formal/README.rst) |
| `make mutants-ci` | the planted test bugs of [dv/mutants/table.tsv](dv/mutants/table.tsv) that CI runs |
| `make synth BUILD=full`, `make synth BUILD=split` | full-size synthesis at 400 MHz, ASAP7 slow corner |
| `make pnr BUILD=full` | layout block by block, outside CI (see [syn/README.rst](syn/README.rst)) |
| `make equiv BUILD=full` | equivalence check of every routed block against its RTL, outside CI |
| `make gls` | the chain and reset_mid tests on the synthesized full-build netlist, started from X |

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

The test command is `bash .ci/run`. It installs what it needs (the RISC-V
cross compiler and the device-tree compiler from Debian, and the ISA
simulator from the PyPI package `spike`, unpacked under `build/`), then runs
`make lint`, `make progs-check`, `make test`, `make unit`, `make elab`,
`make formal` and `make mutants-ci`, and ends with one `N passed, N failed`
line. The program tests are RV64IM programs of our own in
`dv/tests/cases`, built with `gcc-riscv64-unknown-elf` and run in Spike with
`--log-commits`. The testbench compares every committed destination value
with that log.

## Measured results

Simulation figures come from the named test on seed 1 (chain on seed 3), with
random initial state, in both builds. Synthesis is full size at the ASAP7
slow corner against a 2,500 ps clock.

| Figure | Target | Full build | Split build | Measured by |
| --- | --- | --- | --- | --- |
| dependent 1-cycle chain, issues per cycle | 1, no bubble | 1.000, 0 bubbles | 1.000, 0 bubbles | `make test TEST=chain SEED=3` |
| load-hit dependent, cycles after the load | exactly 3 | 3 in 50 of 50 pairs | 3 in 50 of 50 pairs | `make test TEST=loadhit` |
| independent mix, ops renamed and issued per cycle over 20,000 cycles | at least 3.8 | 4.000 and 4.000 | 4.000 and 4.000 | `make test TEST=mix` |
| program cycles, split against full | within 3% | | -0.12% to +0.93% | `make compare` |
| cells, flops | | 179,145, 21,202 | 175,063, 21,109 | `make synth` |
| worst setup slack | 0 or more | +58.7 ps | -26.4 ps | `make synth` |
| wakeup-select loop, arrival and slack | within 2,500 ps | 1,911 ps, +524.8 ps | 1,998 ps, +438.8 ps | `make synth` |

`make compare` printed these cycle counts and split-build stall cycles per
region.

| Program | Full | Split | Difference | R5 stalls | R6 stalls | R7 stalls |
| --- | --- | --- | --- | --- | --- | --- |
| qsort | 9,535 | 9,524 | -0.12% | 4 | 24 | 249 |
| list | 10,477 | 10,535 | +0.55% | 7 | 82 | 991 |
| matmul | 7,123 | 7,131 | +0.11% | 0 | 7 | 290 |
| crc32 | 9,585 | 9,617 | +0.33% | 15 | 75 | 1,027 |
| muldiv | 16,400 | 16,552 | +0.93% | 24 | 200 | 6,195 |

The queue's tag comparators hold 7,168 bits in the full build (64 entries, two
sources, eight buses, 7 bits) and 6,400 bits in the split build (16 x 5,
16 x 6 and 32 x 7 per source and bus). These counts follow from the region
sizes in `rtl/rq_defs.vh`. No make target counts them in the netlist.

The layout runs block by block from one configuration and one set of
constraints, because the whole block is far past 40,000 cells. `rq_iq` and
`rq_sel` are laid out together at the full 64 entries, so the wakeup-select
loop is timed in one run. Paths between blocks are timed only in the
full-size synthesis above. Every block of the full build below was routed
with no unrouted net and no router DRC violation, by `make pnr BUILD=full`.

| Block | Cells after layout | Setup slack WC / BC | Hold slack WC / BC |
| --- | --- | --- | --- |
| `rq_iq` + `rq_sel` | 160,634 | +230.4 / +972.5 ps | +57.8 / +20.4 ps |
| `rq_ren` | 45,772 | +226.0 / +761.7 ps | +96.2 / +19.4 ps |
| `rq_fl` | 27,881 | +904.3 / +1,411.6 ps | +99.0 / +19.9 ps |
| `rq_bsy` | 12,603 | +431.7 / +850.4 ps | +98.2 / +20.3 ps |
| `rq_stq` | 10,096 | +220.3 / +757.4 ps | +94.5 / +22.9 ps |
| `rq_rpl` | 860 | +734.1 / +1,004.6 ps | +71.9 / +19.8 ps |

`make pnr BUILD=split` routed the split build the same way, with no unrouted
net, no router DRC violation and no negative slack. Only two blocks differ
from the full build.

| Block, split build | Cells after layout | Setup slack WC / BC | Hold slack WC / BC |
| --- | --- | --- | --- |
| `rq_iq` + `rq_sel` | 159,821 | +256.9 / +953.7 ps | +68.0 / +16.3 ps |
| `rq_stq` | 9,208 | +191.1 / +742.7 ps | +83.2 / +23.7 ps |

`make gls` ran the chain and reset_mid tests on the synthesized full-build
netlist (179,145 cells) from an all-X start. Both passed, and no control
output was X or Z in any cycle after reset.

Each port has a maximum input and output delay of 600 ps and a minimum of
30 ps. `make equiv BUILD=full` proved every routed block's netlist equal to
its RTL. Only the router's own DRC was checked on the layouts.


## Known issues

- The split build misses 400 MHz in full-size synthesis by 26.4 ps
  (`make synth BUILD=split`). The path runs from the branch-resolve input
  through the mispredict kill of every queue entry into the issue-valid
  registers. Two RTL reworks were tried and neither closed it without
  breaking the full build, so the committed RTL keeps its -26.4 ps. The full
  build meets the clock.
- The free-list conservation proof is bounded at 7 cycles (`make formal`).
  Its unbounded form was undecided after 9 minutes, and it is not claimed.
- The proof that a ready op is on its port within 8 cycles (8-entry queue)
  was undecided after 11 minutes and is not in `make formal`. The same
  property runs as an assertion in the unit testbenches.
- Line and branch coverage is not measured. `make coverage` builds the
  testbenches with Verilator, but the top-level build did not finish in
  16 minutes, and the free-list unit bench stops under Verilator in cycle 3
  on a pool mismatch that the simulator does not show. The cause was not
  found. The test plan's cover points (`dv/cov/cover_points.sv`) are written
  but have not been seen to hit.
- Mutant m26 (the reset value of a rename-stage checkpoint field) survives
  every test. It is probably equivalent at the block's ports, because the
  field is read only with a valid slot, but the equivalence proof timed out.
  Two other rows are waived with reasons in the table.
- Not run yet: a gate-level run and the equivalence check of the split
  build's netlists, the proofs at 8 entries in the split build, and a DRC or
  LVS deck beyond the router's own checks.
