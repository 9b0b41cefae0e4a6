# Randers-IQ

Randers-IQ is the register-rename and integer issue engine of an RV64
out-of-order core. It renames four micro-ops a cycle onto 128 physical
registers, keeps 16 branch checkpoints with one-cycle restore, holds up to 64
ops in one unified issue queue, and issues up to six a cycle, oldest first on
each port. Dependents of single-cycle ops issue back to back, and dependents
of loads wake speculatively three cycles after the load and are replayed
selectively when the load misses.

The repository also holds the first companion block, the load-store unit
`rq_lsu` (see [Load-store unit](#load-store-unit) below), which plugs into
Randers-IQ's load and store-address ports and can be used alone. The second
companion block, the decoupled fetch front end `rq_fe` (see
[Fetch front end](#fetch-front-end)), can also be used alone.

The latest release is 1.2, in which the fetch front end is released.
Randers-IQ's RTL is as it was in release 1.0. The load-store unit's
allocation and retry paths were retimed after release 1.1, so that every
legal fence-queue size meets 400 MHz, and its store queue lost an input it
no longer read. The RTL is Verilog-2005 and Randers-IQ
ships in two builds from one source. The full build compares 7-bit tags in every queue entry. The
split build divides the queue into regions that compare 5, 6 and 7 bits and
steers each op by the widest tag it still waits for.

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
| `make unit` | unit testbenches of `rq_fl`, of `rq_iq` with `rq_sel`, of the load-store unit's `rq_lsu_fwd`, of the shared RAM wrapper `rq_ram_sp`, and of the front end's `rq_fe_tage` and `rq_fe_btb` |
| `make lint`, `make elab` | Verilator and slang lint, and the synthesis tool's structural checks |
| `make formal` | the proofs listed in [formal/README.rst](formal/README.rst) |
| `make coverage` | line and branch coverage of the RTL under Verilator, and the test plan's cover points |
| `make mutants-ci`, `make mutants` | the planted test bugs of [dv/mutants/table.tsv](dv/mutants/table.tsv), the CI rows or all of them |
| `make synth BUILD=full`, `make synth BUILD=split` | full-size synthesis at 400 MHz, ASAP7 slow corner. In every block, it fails when the worst path, the wakeup-select loop or a named path has negative slack or is missing |
| `make pnr BUILD=full`, `make pnr BUILD=split` | layout block by block, outside CI (see [syn/README.rst](syn/README.rst)) |
| `make equiv BUILD=full`, `make equiv BUILD=split` | equivalence check of every routed block against its RTL, outside CI |
| `make gls BUILD=full`, `make gls BUILD=split` | the chain and reset_mid tests on the build's synthesized netlist, started from X |

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

The test command is `bash .ci/run`. It installs what it needs (the RISC-V
cross compiler and the device-tree compiler from Debian, and the ISA
simulator from the PyPI package `spike`, unpacked under `build/`), then runs
`make lint`, `make progs-check`, `make test`, `make unit`, `make elab`,
the same lint, test and elaboration targets with `BLOCK=lsu` and with
`BLOCK=fe`, `make formal`, `make mutants-ci`, `make coverage`,
`make coverage BLOCK=lsu` and `make coverage BLOCK=fe`, and ends with one
`N passed, N failed` line. The program tests are RV64IM programs of our own
in `dv/tests/cases`, built with `gcc-riscv64-unknown-elf` and run in Spike
with `--log-commits`. The testbench compares every committed destination
value with that log.

## Measured results

Simulation figures come from the named test on seed 1 (chain on seed 3), with
random initial state, in both builds. Synthesis is full size at the ASAP7
slow corner against a 2,500 ps clock.

| Figure | Target | Full build | Split build | Measured by |
| --- | --- | --- | --- | --- |
| dependent 1-cycle chain, issues per cycle | 1, no bubble | 1.000, 0 bubbles | 1.000, 0 bubbles | `make test TEST=chain SEED=3` |
| load-hit dependent, cycles after the load | exactly 3 | 3 in 50 of 50 pairs | 3 in 50 of 50 pairs | `make test TEST=loadhit` |
| independent mix, ops renamed and issued per cycle over 20,000 cycles | at least 3.8 | 4.000 and 4.000 | 4.000 and 4.000 | `make test TEST=mix` |
| program cycles, split against full | within 3% | | -0.18% to +0.89% | `make compare` |
| cells, flops | | 178,676, 21,203 | 173,850, 21,109 | `make synth` |
| worst setup slack | 0 or more | +13.8 ps | +17.4 ps | `make synth` |
| wakeup-select loop, arrival and slack | within 2,500 ps | 1,992.0 ps, +422.3 ps | 2,121.6 ps, +313.3 ps | `make synth` |
| RTL lines and branches covered, both builds merged | 90% each | 100% of 779 line points, 100% of 245 branch points | | `make coverage` |

`make compare` printed these cycle counts and split-build stall cycles per
region.

| Program | Full | Split | Difference | R5 stalls | R6 stalls | R7 stalls |
| --- | --- | --- | --- | --- | --- | --- |
| qsort | 9,314 | 9,297 | -0.18% | 1 | 34 | 230 |
| list | 10,416 | 10,442 | +0.25% | 18 | 75 | 1,133 |
| matmul | 6,925 | 6,926 | +0.01% | 0 | 13 | 196 |
| crc32 | 9,855 | 9,881 | +0.26% | 28 | 103 | 1,077 |
| muldiv | 15,883 | 16,025 | +0.89% | 26 | 203 | 6,515 |

The queue's tag comparators hold 7,168 bits in the full build (64 entries, two
sources, eight buses, 7 bits) and 6,400 bits in the split build (16 x 5,
16 x 6 and 32 x 7 per source and bus). These counts follow from the region
sizes in `rtl/rq_defs.vh`. No make target counts them in the netlist.

`make formal` proves, with no bound, free-list conservation with 16
registers, and at 8 entries in both builds that every port takes its oldest
ready op and that a ready op is on its port within one cycle per older op on
that port (8 cycles at 8 entries). [formal/README.rst](formal/README.rst)
lists the proofs, their assumptions and run times. Of Randers-IQ's 30 rows
of the mutant table (m01 to m30), 24 are killed by a test and run in CI, 4 are proved equivalent
and 2 are waived with reasons (`make mutants`, results in
[dv/mutants/results.tsv](dv/mutants/results.tsv)).

The layout runs block by block from one configuration and one set of
constraints, because the whole block is far past 40,000 cells. `rq_iq` and
`rq_sel` are laid out together at the full 64 entries, in the `rq_iqsel`
wrapper, so the wakeup-select loop is timed in one run. Paths between blocks
are timed only in the full-size synthesis above. Every block of both builds
was routed with no unrouted net, no router DRC violation and no negative
setup or hold slack at either corner (`make pnr BUILD=full`,
`make pnr BUILD=split`). Only `rq_iqsel` and `rq_stq` take the build, and
the other four blocks gave the same routed netlist in both builds.

| Block | Cells after layout | Setup slack WC / BC | Hold slack WC / BC |
| --- | --- | --- | --- |
| `rq_iq` + `rq_sel`, full build | 164,422 | +178.4 / +1,019.9 ps | +71.0 / +20.5 ps |
| `rq_iq` + `rq_sel`, split build | 161,583 | +191.5 / +989.1 ps | +65.6 / +20.7 ps |
| `rq_ren` | 41,452 | +346.0 / +802.4 ps | +78.4 / +18.2 ps |
| `rq_fl` | 27,881 | +904.3 / +1,411.6 ps | +99.0 / +19.9 ps |
| `rq_bsy` | 12,603 | +431.7 / +850.4 ps | +98.2 / +20.3 ps |
| `rq_stq`, full build | 11,605 | +243.9 / +770.5 ps | +101.8 / +25.2 ps |
| `rq_stq`, split build | 10,058 | +199.5 / +742.4 ps | +90.4 / +23.3 ps |
| `rq_rpl` | 962 | +845.1 / +1,056.5 ps | +72.9 / +19.5 ps |

Each port has a maximum input and output delay of 600 ps and a minimum of
30 ps. `make equiv BUILD=full` and `make equiv BUILD=split` proved every
routed block's netlist equal to its RTL. `make gls BUILD=full` and
`make gls BUILD=split` ran the chain and reset_mid tests on each build's
synthesized netlist from an all-X start. All four runs passed, and no control
output was X or Z in any cycle after reset.

## Known issues

Randers-IQ has every feature of its specification, and no test, proof or
check shows a data corruption or a hang. What is still open is listed here.

- The setup slack of full-size synthesis is small in both builds (+13.8 ps
  full, +17.4 ps split, `make synth`), and the synthesis result moves by
  about 100 ps with unrelated changes to the source text. Several path groups
  sit within about 50 ps of the clock: DS entry pick to the queue writes, the
  flush and dispatch inputs, and the resolve inputs to the free list. The
  layout of every block has more margin, but paths between blocks are timed
  only in the full-size synthesis.
- The issue-bound proof assumes that from the cycle an op is ready until it
  is taken, its port stays ready and no mispredict, cancel or flush occurs
  anywhere in the block. It is proved at 8 entries. The 64-entry figure in
  `doc/interface.rst` follows from the same rule and is checked in every
  top-level test, but not proved at 64 entries.
- The proof that mutant m26 is equivalent takes 18 to 27 minutes in each
  build, so it runs in `make mutants` and not in CI. It compares `rq_ren` and `rq_stq` with
  their mutant, and the last step to the issue ports is by reading.
- Verilator places line points on procedural blocks only and merges the
  points of every instance of a line, so the coverage figures do not measure
  plain continuous assignments, much of `rq_iq`, `rq_sel` and `rq_sel_age`
  among them, and count a line hit in one queue entry for all 64.
- An invalid queue entry can keep the slot bit of a load killed by a
  mispredict in its shadow vector until the entry is written again. The
  vector is read only through a grant or a write, both of which need a valid
  entry, so no test has shown an effect, but no assertion checks that
  invalid entries are clean.
- Only the router's own DRC was run on the layouts. No DRC or LVS deck for
  ASAP7 beyond the flow's is available here.
- The testbench checks the tag-stall and region-stall events only as
  counts, not cycle by cycle. Its issue-bound check counts every older ALU op
  as sharing the port of an ALU op, because the port binding is not
  specified, so it is looser than the specification there.
- The routed netlists are not simulated. They are proved equal to the RTL,
  and the gate-level runs use the synthesized netlists, with two tests each.
- No regression test puts a mispredict or a load cancel in a flush cycle, or
  cancels a load in the cycle in which a mispredict kills it, and the
  testbench's replay-event check does not exempt a flush cycle. That these
  raise no event and have no effect, as `doc/interface.rst` states, was seen
  only in directed runs outside the regression.

## Load-store unit

`rq_lsu` holds every load and store of the core from dispatch until it leaves
memory order. It executes one load and one store a cycle, forwards store data
to younger loads, replays loads that miss, are nacked or wait for a partly
overlapping store or a fence, and reports ordering violations so that the
core can refetch. It enforces RVWMO for cacheable main memory and reaches the
data cache through a port of its own. Its load and store inputs follow the
timing of Randers-IQ's load and store-address ports: a load's dependents can
wake three cycles after the load and get the cancel one cycle later.

```
 allocation, 4 slots           load port        store port
        |                          |                |
  +-----v---------+   retry   +----v---------+  +---v----------+
  | rq_lsu_lq     |---------->| rq_lsu_ld    |  | rq_lsu_st    |
  | 32 loads,     |<----------| A  M  W  WB  |  | A  M         |
  | waits, both   |  M, W     +--+-------+---+  +--+-------+---+
  | order searches|              |       |         |       | store search
  | report        |<-------------+-------+---------+-------+
  +-------+-------+       +------v-------+  +------v-------+
          |               | rq_lsu_fwd   |  | rq_lsu_sq    |
          |               | age mask,    |<-| 32 stores,   |
          |               | youngest     |  | addresses,   |
          |               | older match  |  | data lanes   |
          |               +--------------+  +------+-------+
          |                                        | committed head
          |  fence hold   +--------------+         |
          +<--------------| rq_lsu_drain |<--------+
                          | 8 fences,    |-----> store write to the cache
                          | drain        |
                          +--------------+
```

Features:

- Load and store queues of 32 entries and a fence queue of 8, allocated four
  slots a cycle in program order, with a registered allocation ready.
- Load pipe A, M, W and a writeback register that a kill or flush never
  drops. A load that hits or forwards in full has its value on the writeback
  port three cycles after A, and a load that does not complete raises its
  cancel two cycles after A.
- Store-to-load forwarding from the youngest older store with a known
  address, including committed stores that are not yet written. Loads execute
  past older stores whose addresses are unknown.
- Store-to-load and load-to-load (CoRR) violation searches, one report a
  cycle, the older first.
- Waits for a refill, a nack, a partly overlapping store or a fence, with
  level readiness, a retry slot reserved two cycles ahead through
  `rq_lsu_ld_slot_free`, and a refill wakeup for every completed retry.
- FENCE with its four bits, cleared in program order. Misaligned and
  out-of-range accesses complete with their cause.
- Branch-mask kill and clear, flush and reset as Randers-IQ does them, and
  one-cycle events for performance counters.

The port specification is [doc/lsu_interface.rst](doc/lsu_interface.rst),
the unit contract [doc/lsu_microarchitecture.rst](doc/lsu_microarchitecture.rst),
the protocol models and what they found
[doc/lsu_model.rst](doc/lsu_model.rst), and the review findings are the LR
rows of [doc/design_review.rst](doc/design_review.rst). Software has no view
of the unit, so there are no registers and no register header.

### Using it

| Command | What it does |
| --- | --- |
| `make test BLOCK=lsu TEST=forward` | one test of the unit (`SEED=` picks the seed) |
| `make test BLOCK=lsu TEST=spike_prog PROG=qsort` | a program's loads and stores, issued out of order, every committed load value checked against the ISA simulator's commit log |
| `make test BLOCK=lsu` | the unit's whole regression, [dv/lsu/regress.list](dv/lsu/regress.list) |
| `make coverage BLOCK=lsu` | the same regression under Verilator, with line and branch coverage of `rtl/lsu` (90% each, exclusions in [dv/cov/lsu_exclusions](dv/cov/lsu_exclusions)) and the hit count of every cover point of the unit, in `build/cov-lsu` |
| `make lint BLOCK=lsu`, `make elab BLOCK=lsu` | lint and the synthesis tool's structural checks of the unit |
| `make synth BLOCK=lsu` | full-size synthesis at 400 MHz, ASAP7 slow corner, with the M-stage search paths and the A-stage address paths reported |
| `make pnr BLOCK=lsu`, `make equiv BLOCK=lsu` | layout of the whole unit at 8 load-queue, 16 store-queue entries and 8 fences, and the proof of the routed netlist against the RTL, outside CI (see [syn/README.rst](syn/README.rst)) |
| `make gls BLOCK=lsu` | the hit and reset_mid tests on the unit's full-size synthesized netlist, started from X |
| `make formal` | also runs the unit's proofs, listed in [formal/README.rst](formal/README.rst) |
| `make model` | the two Murphi models, with rumur, outside CI |

The testbench has a transaction-level reference model written from the
specification, which checks every committed load value against RVWMO, every
violation report, result, completion and store write. The core model
allocates, issues out of order with random delays, kills, mispredicts with
wrong-path ops, flushes, and refetches after a violation report. The cache
model answers hit, miss or nack by script or at random, sends refills late
and evicts lines, and a remote writer changes memory behind the unit. The
forwarding search also has a unit testbench of its own in `make unit`.

### Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| load that hits or forwards in full: cancel, and cycles from A to its value on the writeback port | no cancel, 3 | no cancel, 3 (2,682 loads) | `make test BLOCK=lsu TEST=hit` |
| loads and stores taken per cycle with all hits and no waits, over 20,000 cycles | 1 and 1, `rq_lsu_ld_slot_free` high | 1.000 and 1.000, slot free never low | `make test BLOCK=lsu TEST=stream` |
| cells, flops | | 49,407, 8,843 | `make synth BLOCK=lsu` |
| worst setup slack at 2,500 ps | 0 or more | +127.8 ps | `make synth BLOCK=lsu` |
| load's store-queue search, arrival and slack | within 2,500 ps | 1,702.7 ps, +708.8 ps | `make synth BLOCK=lsu` |
| store's load-queue search, arrival and slack | within 2,500 ps | 1,709.0 ps, +706.4 ps | `make synth BLOCK=lsu` |
| load's load-queue search, arrival and slack | within 2,500 ps | 1,918.4 ps, +497.0 ps | `make synth BLOCK=lsu` |
| load's A stage, base input to the M registers, arrival and slack | within 2,500 ps | 2,028.4 ps, +385.0 ps | `make synth BLOCK=lsu` |
| store's A stage, base input to the store-queue write, arrival and slack | within 2,500 ps | 1,996.3 ps, +423.9 ps | `make synth BLOCK=lsu` |
| worst setup slack with 4 fences (cells, flops) | 0 or more | +37.8 ps (47,782, 8,684) | `make synth BLOCK=lsu SYNTH_PARAMS=FENCES=4` |
| worst setup slack with 16 fences (cells, flops) | 0 or more | +28.4 ps (51,042, 9,158) | `make synth BLOCK=lsu SYNTH_PARAMS=FENCES=16` |
| worst setup slack with 32 fences (cells, flops) | 0 or more | +5.2 ps (54,398, 9,785) | `make synth BLOCK=lsu SYNTH_PARAMS=FENCES=32` |
| layout at 8, 16 and 8 entries: cells, unrouted nets, router DRC violations | every net routed, no violation | 32,302, 0, 0 | `make pnr BLOCK=lsu` |
| layout setup slack, WC / BC | 0 or more | +249.1 / +871.1 ps | `make pnr BLOCK=lsu` |
| layout hold slack, WC / BC | 0 or more | +76.6 / +15.7 ps | `make pnr BLOCK=lsu` |
| routed netlist against the RTL | proved equal | proved equal in 9 s | `make equiv BLOCK=lsu` |
| synthesized netlist from X: tests, unknown control outputs after reset | pass, none | hit and reset_mid pass, none | `make gls BLOCK=lsu` |
| RTL lines and branches of `rtl/lsu` covered | 90% each | 100% of 621 line points, 100% of 140 branch points, no exclusion | `make coverage BLOCK=lsu` |
| cover points of the test plan hit | every one | 59 of 59 | `make coverage BLOCK=lsu` |
| Murphi models: states, time | under 5 minutes each | message 13,466,825 states in 36 s, pipeline 4,913,463 in 127 s, on 8 cores | `make model` |

The regression of `make test BLOCK=lsu` has 49 runs, and every one passes.
Five of them (named `lsu4.*`) run the unit with a 4-entry fence queue, the
smallest legal size. The fence queue may have 4 to 32 entries, and
elaboration stops on any other size.
The cover points are one per row of the interface specification's table of
events that meet in one cycle, and one per stage of each pipe for a
mispredict and for a flush. They read only the unit's ports and the
reference model, and each names a test that hits it in
[doc/lsu_cover_points.rst](doc/lsu_cover_points.rst).
Of the 29 rows of the mutant table over the unit's RTL (m32 to m36, m38 to
m46, m48, m50 to m59 and m61 to m65), 20 are killed by a test and run in CI,
7 are proved equivalent by sby on a miter, and 2 are waived, because they
change a data register's reset value that reaches a unit port only while its
valid is low (`make mutants`, reasons in
[dv/mutants/results.tsv](dv/mutants/results.tsv)). Six of the proofs compare
their module's ports, and that of m62 compares the store pipe together with
the load queue that reads it. Rows m37, m47, m49, m53 and m60 left the table
when their lines moved into `rq_lsu_agu` and `rq_lsu_slot`, and m31 when the
load queue began to decode each entry's size ahead of its read
([dv/mutants/removed.tsv](dv/mutants/removed.tsv)).
The five program traces check 159 (muldiv) to 3,888 (matmul) committed
load values each against the ISA simulator's log.

`make formal` proves at small sizes that the forwarding search returns the
youngest older store with a known address that shares a byte with the load
and reports full cover exactly when that store covers the load (for all
inputs, at 4 and at 32 entries), that every committed store is written to the
cache exactly once and in program order and that kills and flushes drop
uncommitted stores only (8 and 4 store-queue entries), that load-queue
entries are valid exactly from the head to the tail, and that the violation
report names the oldest load that either search found in the cycle before
(8 load-queue entries). These proofs are unbounded. The progress bounds hold
that a load ready to retry enters A within `LQ_ENTRIES` + 1 cycles unless an
older load enters twice meanwhile, and that a fence whose older loads have
committed and older stores have drained completes in the next cycle. With
bundles of up to two slots both bounds are proved unbounded at 4 entries. With
full bundles they are checked from reset to depth 14 (retry) and 12 (fence),
and only the fence proof with bundles of two and the bounded runs are in
`make formal` (the retry proof with bundles of two took 17 minutes). Every
property also runs as a concurrent assertion in every test of the unit.
[formal/README.rst](formal/README.rst) has the harnesses, assumptions and run
times.

### Known issues

Release 1.1 has every feature of the unit's specification, and no test,
proof or check shows a data corruption or a hang of the unit. What is still
open is listed here.

- The layout is made at 8 load-queue and 16 store-queue entries, because the
  full-size unit is past the 40,000-cell limit of one run, and at 16 and 16
  it comes to 39,513 cells, too close to that limit to keep
  (`make pnr BLOCK=lsu PNR_PARAMS_rq_lsu="LQ_ENTRIES=16 SQ_ENTRIES=16 FENCES=8"`).
  Paths that only the full-size queues have are timed in the full-size
  synthesis only, and the routed netlist is proved equal to its RTL but not
  simulated.
- The setup margins of the larger fence queues are small (+28.4 ps with
  16 fences, +5.2 ps with 32), and a queue of 64 missed by 2.5 ps through
  the fence queue's kill count, which is why 32 is the largest legal size.
  Only the shipped size is laid out, and only 4 and 8 fences are
  simulated.
- The full-bundle retry and fence bounds are checked to a depth from reset
  only (14 and 12 cycles), which does not reach a queue whose pointers have
  wrapped with loads in flight. They are proved unbounded only with bundles
  of two, and the proof of the retry bound takes 17 minutes, so it is not in
  CI. The retry bound assumes no kill, flush or reset of the waiting load and
  exempts older loads that enter A twice, and the longest wait seen in the
  tests was 67 cycles, behind loads that the cache nacked again.
- The proofs run at small sizes (4 or 8 entries), the load-queue and drain
  proofs read some registers of the unit by name as proof aids, and the
  harnesses model the pipes around the proved units rather than using
  them.
- Verilator places line points on procedural blocks only and merges the
  points of every instance of a line, so the coverage figures do not measure
  the unit's 111 continuous assignments and count a line hit in one queue
  entry for all of them.
- The protocol models run at a reduced size to stay under five minutes:
  [doc/lsu_model.rst](doc/lsu_model.rst) lists what they leave out, and
  rumur's own liveness check did not finish and is replaced by bounded
  progress checks.
- Four of the five counterexamples of the models are rules for the cache,
  not for the unit. The unit's correctness under RVWMO depends on the cache
  keeping them, as the interface specification states.

## Fetch front end

`rq_fe` predicts the path of an RV64IM program one fetch block at a time,
fetches the blocks from the instruction cache and hands decode up to four
instructions a cycle. A fetch block starts at any instruction of an aligned
16-byte chunk and ends at the chunk's end or at its first branch predicted
taken. Prediction and fetch are decoupled by a 32-entry fetch target queue,
so the predictor runs ahead while fetch waits on a miss, and the queue's
blocks are hinted to the cache as prefetches. Directions come from a
tagged-geometric (TAGE) predictor, targets from a four-way BTB, returns from
a return stack that repairs exactly after any wrong path, and a 16-entry
micro-BTB gives a taken branch with no bubble. The predictor arrays are
single-port SRAM macros behind the shared wrapper `rq_ram_sp`
(`rtl/ram`), which other blocks can use too.

```
 redirect, flush (registered), commit
        |
  +-----v---------------------------+   +-----------+
  | rq_fe_bpu   P0: PC, hashes,     |<->| rq_fe_ubtb|  16 entries, same-cycle
  |             array reads         |   +-----------+
  |             P1: hits by slot,   |   +-----------+
  |             directions, first   |<->| rq_fe_btb |  256 x 4 ways, macros
  |             taken, override,    |   +-----------+
  |             history, training   |   +-----------+
  |             sequencer, walk     |<->| rq_fe_tage|  T0 + T1..T4, macros,
  +-----+-----------------+---------+   +-----------+  useful bits in flops
        | block           | fix bus      +-----------+
  +-----v-----------+     |       +----->| rq_fe_ras |  committed stack and
  | rq_fe_ftq       |<----+       |      +-----------+  one push per block
  | 32 blocks,      |-------------+
  | five pointers,  |---> prefetch hints
  +-----+-----------+
        | block to fetch
  +-----v-----------+  request, answer, refill
  | rq_fe_ifu       |<-----------------------> instruction cache
  | F1 F2 F3        |
  | predecode,      |---> early redirect (registered)
  | early redirect  |
  +-----+-----------+
        | up to 4 instructions
  +-----v-----------+
  | rq_fe_ibuf      |---> decode port, 4 a cycle, one ready
  | 16 instructions |
  +-----------------+
```

Features:

- Two-stage prediction: P0 reads every array and searches the micro-BTB,
  P1 combines BTB hits by slot, TAGE directions and the return-stack top
  into the block's end and next PC, and overrides P0 with one bubble. The
  override selects one-bit compares made beside the direction logic.
- TAGE with a 1,024-row base table and four tagged tables of 256 rows
  (history 5, 12, 27 and 64, tags of 8 to 11 bits), one entry per slot in a
  row, 4,096 useful bits in flops, a use-alternate counter, allocation with
  an LFSR, and a tick that clears the useful bits.
- A 64-bit global history indexed one block behind, kept per block in the
  queue and repaired on every redirect and flush.
- A return stack in two parts: a 16-entry committed stack updated at
  training and one speculative push per block with a link, so any wrong
  path is repaired exactly.
- Training at commit, in order, one block a cycle when nothing changes, and
  a read and a write cycle when an array row does. The first read after a
  redirect goes before a training read.
- Fetch straight from P1 when fetch has caught up, miss, nack and error
  handling with discard and rewind of the next block's answer, predecode of
  every slot, and early redirects for five causes, registered so the new
  path is at decode five cycles after the answer.
- A reset walk that zeroes every array row, out-of-range PC handling, and
  one-cycle events for performance counters.

The port specification is [doc/fe_interface.rst](doc/fe_interface.rst), the
unit contract [doc/fe_microarchitecture.rst](doc/fe_microarchitecture.rst),
and the review findings are the FR rows of
[doc/design_review.rst](doc/design_review.rst). Software has no view of the
block, so there are no registers and no register header.

### Using it

| Command | What it does |
| --- | --- |
| `make test BLOCK=fe TEST=stream` | one test of the front end (`SEED=` picks the seed) |
| `make test BLOCK=fe TEST=spike_prog PROG=qsort` | a program's path from the ISA simulator's commit log, fetched with the random cache and backend |
| `make test BLOCK=fe` | the whole regression, [dv/fe/regress.list](dv/fe/regress.list) |
| `make compare BLOCK=fe` | conditional mispredictions per 1,000 instructions of the front end, of the reference predictor trained in the front end's own cycles, and of the reference predictor updated without delay, for every program |
| `make unit` | also runs the bit-exact unit testbenches of `rq_fe_tage` and `rq_fe_btb` and the RAM wrapper's |
| `make lint BLOCK=fe`, `make elab BLOCK=fe` | lint and the synthesis tool's structural checks, with the RAM macros as black boxes |
| `make synth BLOCK=fe` | full-size synthesis at 400 MHz, ASAP7 slow corner, with the ten RAM macros and the named paths |
| `make coverage BLOCK=fe` | line and branch coverage of `rtl/fe` and `rtl/ram` under Verilator over the whole regression, and the test plan's cover points |
| `make formal` | also the front end's proofs (FTQ, instruction queue, return stack, progress bounds) |
| `make pnr BLOCK=fe`, `make equiv BLOCK=fe` | layout unit by unit with the FTQ at 16 entries, and equivalence of every routed unit, outside CI (see [syn/README.rst](syn/README.rst)) |
| `make gls BLOCK=fe` | the stream and reset_mid tests on the full-size synthesized netlist with the macro models, started from X |

The testbench has a transaction-level reference model written from the
specification. Its path oracle comes from the ISA simulator's commit log of
the team's programs, or from generated programs with scripted loops,
periodic patterns, call trees, indirect jumps and targets in mid-chunk and
across lines. It checks that every correct-path instruction reaches decode
exactly once and in order with its word, PC and fault, and that every
delivered instruction follows the previous one's prediction. The cache model
answers hit, miss, nack and error by script or at random, with refills in the
answer cycle or later. The backend model resolves branches out of order after
random delays, redirects mispredicts, commits in order at random rates,
flushes at random instructions and holds decode ready low. The predictor
model (TAGE, BTB, return stack) is also the reference of the unit
testbenches of `rq_fe_tage` and `rq_fe_btb`, which serialize lookups and
training and match it bit for bit.

A prediction checker, bound into every top-level test, drives the same
predictor model from the front end's own cycles. It looks up each block as
it leaves P1, with the block's start PC and index history, trains the model
with each block in the cycle its training applies, and keeps a whole return
stack of its own (committed part, pushes, links, checkpoints) driven by the
P1 writes, the fixes and the training pops. Every P1 prediction must equal
the model's, bit for bit: end slot, taken, next PC, and per slot the BTB
hit, way and type, TAGE's provider, its counter, the alternate and the
final direction. The return-stack top is compared in every cycle. The
checker reads only unit ports named in the microarchitecture document, and
a run that predicted blocks but checked none fails.

### Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| straight-line code, instructions a cycle over 20,000 cycles | 4.000 | 4.000 | `make test BLOCK=fe TEST=stream` |
| loop of two full chunks ending in a taken branch, after warm-up | 4 a cycle, no bubble | 4.000, no short cycle | `make test BLOCK=fe TEST=loop` |
| taken branch missed by the micro-BTB | exactly one bubble | one bubble for 1,000 of 1,000 blocks | `make test BLOCK=fe TEST=override` |
| backend redirect in C: first new-path instruction at decode | C+4, or C+5 with a training write in C+1 | 2,890 redirects, 53 at C+5 with a write, none later | `make test BLOCK=fe TEST=redirect` |
| branch with a repeating pattern of period 2 to 16 | at least 99% over 10,000 after 2,000 | 100.00% for every period | `make test BLOCK=fe TEST=pattern` |
| returns at depth 16 or less mispredicted after their first encounter | none | 0 of 9,026, with 2,002 wrong paths that pop two or more and push | `make test BLOCK=fe TEST=calls` |
| P1 predictions equal to the reference predictor trained in the front end's cycles | every one | 1,367,013 of 1,367,013 over the 63 runs, 87,240 of them returns | `make test BLOCK=fe` |
| conditional mispredictions per 1,000 instructions against the model updated without delay | within 10% (or 0.2) | within on 3 of 5 programs (table below) | `make compare BLOCK=fe` |
| cells, flops | | 99,187, 21,171, and ten macros | `make synth BLOCK=fe` |
| worst setup slack at 2,500 ps | 0 or more | +75.3 ps | `make synth BLOCK=fe` |
| override, array data to the P0 PC register | within 2,500 ps | 1,736.8 ps, +675.0 ps | `make synth BLOCK=fe` |
| override, array data to the drop of P0's read | within 2,500 ps | 1,513.6 ps, +893.5 ps | `make synth BLOCK=fe` |
| fix, registered redirect through the queue read to the BTB address | within 2,500 ps | 2,061.8 ps, +338.2 ps | `make synth BLOCK=fe` |
| early redirect, F3 compare to its register | within 2,500 ps | 758.9 ps, +1,676.6 ps | `make synth BLOCK=fe` |
| predecode, cache data to the instruction queue | within 2,500 ps | 2,339.9 ps, +99.2 ps | `make synth BLOCK=fe` |
| training, training registers through TAGE's decision | within 2,500 ps | 1,504.1 ps, +932.8 ps | `make synth BLOCK=fe` |
| decode port, ready to the queue pointers | within 2,500 ps | 1,037.0 ps, +1,377.7 ps | `make synth BLOCK=fe` |
| layout of the eight units (FTQ at 16 entries): unrouted nets, router DRC violations | every net routed, no violation | 0, 0 in every unit, 7,798 to 37,842 cells each | `make pnr BLOCK=fe` |
| layout setup slack, WC / BC, worst unit | 0 or more | +68.2 / +673.0 ps (`rq_fe_tage`) | `make pnr BLOCK=fe` |
| layout hold slack, WC / BC, worst unit | 0 or more | +37.1 (`rq_fe_bpu`) / +17.5 ps (`rq_fe_ftq`) | `make pnr BLOCK=fe` |
| routed netlists against the RTL, macros at their pins | proved equal | 8 of 8 proved, 53 s | `make equiv BLOCK=fe` |
| full-size synthesized netlist from X: tests, unknown control outputs after reset and the walk | pass, none | stream and reset_mid pass, none | `make gls BLOCK=fe` |
| RTL lines and branches of `rtl/fe` and `rtl/ram` covered | 90% each | 100% of 877 line points, 100% of 318 branch points, no exclusion | `make coverage BLOCK=fe` |
| cover points of the test plan hit | every one | 60 of 60 | `make coverage BLOCK=fe` |

`make compare BLOCK=fe` printed these figures, each from the program's
regression run (random cache and backend, seed 1). The delay-matched model
is the checker's, trained in the front end's own cycles, and its figure
equals the front end's on every program, as it must when every prediction
matches.

| Program | Front end | Delay-matched model | Model without delay | Difference | Limit |
| --- | --- | --- | --- | --- | --- |
| qsort | 55.913 | 55.913 | 55.653 | +0.260 | 5.565 |
| list | 2.914 | 2.914 | 2.331 | +0.583 | 0.233 |
| matmul | 3.444 | 3.444 | 3.392 | +0.052 | 0.339 |
| crc32 | 2.698 | 2.698 | 2.186 | +0.512 | 0.219 |
| muldiv | 6.088 | 6.088 | 5.649 | +0.439 | 0.565 |

The regression of `make test BLOCK=fe` has 63 runs: the targets above, the
five programs, generated programs with random traffic, cache answers around
hitting blocks, out-of-range PCs, and 44 directed tests, one for each row of
the specification's table of events that meet, one for each corner the plan
names (early redirects of each cause, flushes, out-of-order redirects,
aliases, return-stack overflow, pointer wrap, a full queue, reset in
mid-traffic, the first access after the walk), two for the predictor
(a training write cycle made for the BTB after a counter moved, and
coroutine swaps by return and call) and three for cover points. Every run
passes on seeds 1 to 7. The prediction checker found one fault in the RTL:
a training write cycle that only the BTB asked for left TAGE's rows
unchanged, so a counter that had moved since prediction did not step. It
was fixed, and `pred_btb_write_step` shows it.

`make coverage BLOCK=fe` runs the whole regression under Verilator. The 60
cover points are one per row of the table of events that meet, each
early-redirect cause, each branch type predicted and trained, BTB insert,
correct and invalidate, TAGE allocation that finds an entry and one that
fails, the useful-bit clear, the use-alternate counter in both directions
and the final direction from the alternate and from a weak provider,
return-stack overflow and repair after each stack action, a full FTQ, the
wrap of every FTQ pointer, a full instruction queue, and miss, nack, error
and refill each followed by a hitting block. They read the top's ports and
unit ports only, and each names a test that hits it in
[doc/fe_cover_points.rst](doc/fe_cover_points.rst).

`make formal` proves at small sizes that the FTQ's train, commit, fetch,
prefetch and predict pointers stay in order under any fix, commit and pop
and that every block written is trained exactly once or dropped by a fix
(4 and 8 entries), that the instruction queue hands decode every
instruction once and in order with decode ready low at random and clears
(8 and 12 entries), that after any mix of P1 actions, fixes and training
the return-stack top equals that of an ideal stack rebuilt from the
surviving blocks while the depth stays below the stack size (4 entries),
that with decode ready, no error and refills within two cycles the block at
the fetch pointer is requested within 2 cycles, and that a committed block
is trained within 3 cycles plus one per fix whatever P0 does and with a
full FTQ. All five are unbounded (k-induction or pdr), and every property
also runs as a concurrent assertion in every test of the front end.
[formal/README.rst](formal/README.rst) has the harnesses, assumptions and
run times.

Of the 30 rows of the mutant table over `rtl/fe` and the RAM wrapper (m66 to
m95, 15 in control logic), 29 are killed by a test and run in CI, and 1 is
waived because it changes the reset value of a training register that is
loaded before any use (`make mutants`, reasons in
[dv/mutants/results.tsv](dv/mutants/results.tsv)). Two of the kills come
from a checker of the history rules bound into every test, added when they
survived the first runs.

### Known issues

Release 1.2 has every feature of the front end's specification, and no
test, proof or check shows a data corruption or a hang. What is still open
is listed here.

- The conditional misprediction rate is more than 10% (and 0.2) above that
  of the model updated without delay on list (2.914 against 2.331 per 1,000
  instructions, limit 0.233) and crc32 (2.698 against 2.186, limit 0.219),
  `make compare BLOCK=fe`, so that target is missed. The same model trained
  in the front end's own cycles gives exactly the front end's figure on
  every program (table above), and every prediction matches it, so the gap
  is the delay between prediction and training and not a fault of the
  predictor. Training follows commit, as the plan requires, and a loop
  iteration is often predicted before the previous one is trained.
- The block synthesizes to 99,187 cells, above the plan's 60,000 to 90,000.
  The FTQ alone is about 41,000 cells (32 entries of about 317 bits in flops
  with their read multiplexers), and the instruction queue holds 1,869 flops
  against a budget of about 1,300, because each instruction keeps its full
  PC and target.
- No legal size with the ten macros fits one layout run, so the front end is
  laid out unit by unit with the FTQ at 16 entries. Paths between units and
  the 32-entry FTQ are timed only in `make synth BLOCK=fe`, and each unit's
  ports get the common 600 ps budgets rather than the front end's own split.
- The predecode path from the cache data to the instruction queue has the
  least margin of the named paths (+99.2 ps, worst +75.3 ps overall), and
  the synthesis result moves with unrelated changes.
- The return-stack proof compares only while the committed depth stays
  within the stack, and the fetch progress bound assumes no error, decode
  ready and refills within two cycles. The training bound is proved on
  `rq_fe_bpu` alone with its array data as free inputs, and the fetch
  bound's simulation twin reads two registers of the fetch unit by name.
  The instruction-queue proof is read by Yosys's own Verilog reader, because
  the slang reader makes two drivers of a static function's local variable.
- The prediction checker checks out-of-range blocks for their end slot and
  taken bit only, and the return stack's read port for unpredicted returns
  only through the targets of early redirects.
- The RAM macros are checked at their pins only, in the equivalence check
  and in elaboration, and simulated with the testbench's own models. The
  routed netlists are proved, not simulated.
- A return address past the top of the PC range wraps to 0, and targets are
  trained with their low bits, so code must not run into the last chunk of
  the range (stated in the specification).
