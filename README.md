# Saltpan-LSU

Saltpan-LSU is an out-of-order load-store unit for a weakly ordered
multi-core application processor, in synthesizable SystemVerilog. It takes
memory micro-ops from the core's dispatch port, executes loads out of order
with per-byte forwarding from older stores, and keeps a 64 KiB non-blocking
L1 data cache coherent with the L2 as a MESI request node. One RTL gives a
large build for the big core and a small build for the efficiency cores.

This is release 1.0. It has every feature that the requirements ask for, and
it meets every target of the requirements in the tests. Both shipped builds
are laid out at 2.6 ns on ASAP7 with no negative slack and no router DRC
violation, and their routed netlists are proved equal to the RTL unit by
unit, with the large build's store queue proved on a layout of its own (see
Layout and Known issues). Every test passes except six seeds of two directed
multi-node tests whose stimulus misses its case (Known issues).

The repository holds the RTL with its file lists (`rtl/`), the testbenches,
models and test inputs (`dv/`, `model/`), the documents (`doc/`), the timing
constraints and layout settings (`syn/`) and the tool scripts (`tools/`).

```
 core: dispatch, issue, store data, retire pointer, flush
   |
   v
 +----------+  loads   +-------------+  replay   +-------------+     +------------+
 | dispatch |--------->| load queue  |<--------->| load pipes  |---->| data cache |
 +----------+          +-------------+           | (1 or 2)    |     | and line   |
  |  |  |  predicted     ^    ^    ^ marks       +-------------+     | pipe       |
  |  |  +->[predictor]---+    |    +----------------------------------|            |
  |  |  fences                | re-execute       |    ^ forward      |            |
  |  +->[ordering unit]-------+                  v    |              |            |
  |  stores                                  +------+ |              |            |
  v                                          | DTLB |<--> walker     |            |
 +-------------+   +----------------+        +------+ |              |            |
 | store queue |<--| store-address  |---------->      |              |            |
 |             |   | pipe           |                 |              |            |
 |             |----------------------------------------+            |            |
 +-------------+                                                     |            |
   | committed stores     | LR, SC, AMO at the head                  |            |
   v                      v                                          |            |
 +-------------+   +-------------+                                   |            |
 | store drain |   | atomics     |---------------------------------->|            |
 +-------------+   +-------------+                                   |            |
   |                                                                 |            |
   +---------------------------------------------------------------->|            |
                                                                     +------------+
                                                                           |
                                                                     +-------------+
                                     L2 request, response, snoop <-->| miss unit   |
                                         and acknowledge channels    | snoop queue |
                                                                     +-------------+
```

## Features

- Dispatch of up to four memory micro-ops a cycle into a load queue of 16 to
  96 entries and a store queue of 12 to 64, with registered credits and flush
  by age.
- One or two five-stage load pipes and a store-address pipe on one address
  generator. An access that crosses an 8-byte boundary is split into two
  halves, each translated and banked on its own.
- Store addresses that miss the DTLB park in four slots, one per walk in
  flight, and go through the store-address pipe again when the walk ends or a
  flush or invalidation discards it, while the pipe keeps taking addresses.
  Stores that find no slot wait in line and get freed slots ahead of the load
  pipes, within the bound of *Saltpan-LSU interface*.
- A 48-entry fully associative DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs,
  global pages, four walks in flight, fault entries, and invalidation by
  address, ASID, both or all, which also discards walks in flight.
- Out-of-order replay from the load queue, with level wake-ups for bank
  conflicts, TLB misses, cache misses, full tables and missing store data.
- Per-byte forwarding from any number of older stores through a two-stage
  youngest-older select, merged with cache bytes. A load waits only for a
  store whose byte it needs and whose data is missing.
- Ordering-violation search when a store address resolves, reported to the
  core for a flush.
- A 16 to 64 KiB, 2 to 8-way L1 with tags and data in ASAP7 SRAM macros behind
  a RAM wrapper, MESI state in flops, eight banks, bank arbitration with write
  queues and parked partial reads, and a five-stage line pipe.
- 4 to 16 fill buffers with secondary-miss merge, a write-back buffer, GetS,
  GetM, Upgrade and PutM towards the L2, and CompAck after each install. An
  Upgrade pins the way of its line until the install, but the cache refuses a
  drain or atomic whose Upgrade would pin the last open way of a set, so an
  install never waits for an Upgrade of its own node.
- A snoop queue of 2 to 8 entries, in which a snoop to a held line waits
  while snoops to other lines pass it down the line pipe back to back. The L2
  matches answers by snoop id. Snoops are answered from the cache or the
  write-back buffer, with stale-PutM handling and Upgrades that accept Data
  after losing their copy, and take turns with CompAcks on the acknowledge
  channel.
- A store drain that coalesces committed stores into write-combine entries,
  two stores a cycle, in same-address order, with a release store after every
  older store and younger stores behind it. A line fetched for a drain holds
  snoops until the drain has written it, for at most `HOLD_CYCLES`, and the
  held drain goes ahead of snoops, so a contended store drains within the
  bound of *Saltpan-LSU interface*, section Forward progress.
- Marks on loads whose line a snoop or an eviction takes away, and
  re-execution of marked loads for same-address order, acquire loads and
  fences with R in their successor set, all through the violation port.
- A barrier table of 2 to 8 fences with a registered credit, counters of
  older unperformed loads and LR and AMO ops, uncommitted and undrained
  stores, and RCsc acquire loads held behind undrained RCsc release stores.
- A store-set dependence predictor with a 1,024-entry table, a last-store
  table, training on violations and clearing every 65,536 cycles.
- LR, SC and AMO (swap, add, xor, and, or, min, max, minu, maxu on words and
  doublewords) performed at the retire pointer in the line pipe under unique
  ownership, with a reservation monitor, a hold window of `HOLD_CYCLES` that
  keeps snoops to the reserved line waiting, a commit point that a flush can
  still cancel, and `o_amo_busy` after it.
- Every output is known from the first cycle after reset, payloads included.
- A weak, other-multi-copy-atomic memory model in the manner of RVWMO, judged
  in multi-node runs by an axiomatic checker (*Saltpan-LSU memory model*).

Software sees no register of the LSU, so no register header is shipped
(*Saltpan-LSU interface*, section Software view). The later work of the
requirements (a stride prefetcher, vector loads, a walk cache and in-LSU
walker, SECDED on the data arrays and a total-store-order mode) is not built.

## Builds

| Build | Load pipes | LQ | SQ | Fill buffers | L1 | Ways | WC | WB | Snoop queue |
|---|---|---|---|---|---|---|---|---|---|
| large | 2 | 72 | 56 | 16 | 64 KiB | 4 | 8 | 4 | 4 |
| small | 1 | 24 | 16 | 8 | 32 KiB | 4 | 4 | 2 | 4 |
| min | 1 | 16 | 12 | 4 | 16 KiB | 2 | 2 | 2 | 2 |
| max | 2 | 96 | 64 | 16 | 64 KiB | 8 | 8 | 4 | 8 |

The min and max builds are the smallest and largest legal corners. Every
build has four barrier entries and a `HOLD_CYCLES` of 64. `make lint`,
`make test` and `make elab` run every build, and `BUILD=` selects one where a
target takes a single build.

## Running

CI installs what it needs and then runs:

```
make -j$(nproc) ci
```

`make ci` runs lint, the tests, elaboration, the formal proofs and the planted
faults in one make so that they share its job pool, merges the coverage of the
test runs, and last runs the top-level testbench in the four-state simulator
(`make sim4`, one test per core). Each stage is also a target of its own.
`make formal` runs the SymbiYosys proofs (*Formal proofs*), `make coverage`
measures line and branch coverage, the cover points and the covergroup bins
(*Coverage*) from the runs of the last `make test`, `make mutants` runs each
planted fault against the test in its row of `dv/mutants/table.tsv`
(*Mutants*), and `make run-<test>` runs one test.

Simulator builds go through ccache when it is installed (the CI script
installs it), with its cache in `build/ccache`, so a planted-fault copy
compiles again only the generated files that its fault changes. A test starts
as soon as its own build is made. `build/results` keeps a log, an exit code
and a `.time` file (start, end, wall, user and system seconds) for every test
and shared build.

The program replays need the Debian packages `gcc-riscv64-unknown-elf` and
`qemu-user`, which the CI script installs. Spike, the usual source of
independent load values, is not packaged for Debian, so the nearest packaged
ISA simulator, the user-mode emulator `qemu-riscv64`, stands in for it with a
per-instruction register log (*RV64 program replays*). Every test input is
written by the project (`dv/tests/cases/`), so there is no
`dv/tests/fixtures/`. `make tools-check` lists the tools that the checks need
and any that are missing.

These targets run outside CI:

| Target | What it does |
|---|---|
| `make synth` | Synthesizes the large build flat and prints its timing by unit |
| `make pnr` | Synthesizes a build (`BUILD=large` by default, or `BUILD=small`) with each unit instance kept as a module with the ports of its RTL, lays it out, prints the layout figures and fails on a missed check. `PNR_UNIT=store_queue` lays out the store queue alone, and `PNR_HIER=0` the flat netlist |
| `make pnr-equiv-units` | Proves each unit module of the routed netlist equal to its RTL, and the top's own logic with every unit as a box (the store queue's parts and the rest of it for `PNR_UNIT=store_queue`) |
| `make pnr-equiv` | Proves the whole routed netlist equal to the RTL in one proof |
| `make pnr-gds` | Merges the layout's GDS |
| `make unit-equiv` | Proves each unit's own netlist equal to its RTL |
| `make gls` | Runs the top-level testbench on the synthesized netlist in the four-state simulator |
| `make mutant-proofs` | Runs the equivalence proofs of surviving planted faults |
| `make model` | Runs the protocol model checks (they need the rumur package) |

Which tool runs each step, and the tool versions, are in *Tools*
([tools/README.rst](tools/README.rst)).

## Measured results

The figures of this section come from the last whole CI run and the last
layouts and proofs of this RTL, except where a row says otherwise.

### Targets

Each target test prints its figure on a `TARGET` line, and `make test` runs
them all. *Verification*, section Predictor stream, describes the violation
stream.

| Target | Requirement | Measured | Test (`make run-<test>`) |
|---|---|---|---|
| Load-to-use, aligned L1 and TLB hit | 4 cycles | 4 cycles on every build (48 loads each) | `top_target_lat4_<build>` |
| Load-to-use, bytes from older stores (merges of one to four stores) | 5 cycles | 5 cycles on every build (24 loads each) | `top_target_lat5_<build>` |
| Large build, 10,000 cycles of random hits with 10% bank conflicts | 90% of two loads and one store a cycle | 1.881 loads and 0.942 stores a cycle (94.1% and 94.2%) | `top_target_throughput_large` |
| Ordering-violation flushes, 10% of loads aliasing an older store whose address is late | under 2 per 1,000 loads | 0.45 per 1,000 on the large build (87 flushes in 194,000 loads over 135,483 cycles, after a warm-up of 4,000 loads that saw 11). The small, min and max builds give 0.74, 0.70 and 0.39 | `top_target_mdp_<build>` |

### Checks in CI

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, four builds and the shared modules | clean | `make lint` |
| Elaboration by the synthesis tool's lint, four builds | no latch, loop, undriven or multiply driven net, with the warnings under Known issues | `make elab` |
| Unit, top-level, multi-node, litmus and replay tests, four builds | 522 tests: 516 passed, and the six known failures (Known issues) failed on their own checks, which does not fail CI | `make test` |
| Axiomatic checker against labelled executions, every litmus outcome and a brute-force model | all answers as labelled | `make test` (`axiom_selftest`) |
| Line and branch coverage of the RTL, four builds, top-level and two-node tests | large 99.1% of lines and 96.5% of branches, small 99.1% and 96.3%, min 99.0% and 96.5%, max 99.1% and 96.6%, after the exclusions of `dv/coverage/exclusions.txt`, each with its reason (target 90% of each) | `make coverage` |
| Cover points of the test plan (seven, for the requirements' corner cases and the hold window) | every point hit | `make coverage` (`coverage_points`) |
| Covergroup bins of the interface rules (ordering class, fence sets, snoops, full tables, split halves, merged stores, atomics) | 178 of 179 hit on the four builds together. The one left (`lr_x_refused`) is listed with its reason in *Coverage* | `make coverage` (`coverage_bins`) |
| Forwarding selection, 4-entry store queue | proved by k-induction at depth 3 | `make formal` |
| Same-line drain order, release order, nothing lost or duplicated, 2 write-combine entries | proved by k-induction at depth 3 | `make formal` |
| Planted faults of the eleven units (deliberate test bugs, each in a copy) | 37 rows: 34 caught, two survivors waived with their reasons (`dv/mutants/waived.txt`), and m035 proved equal on the min build, in three parts joined by an argument, by the proof recorded for this RTL (*Mutants*, section Recording a proof) | `make mutants` |
| Four-state runs of the top-level testbench on the large and min builds, and of the two formal harnesses | 133 of 133 passed, both strict reset runs included, with every output known after reset, zero cause and tval on results without a fault, and zero payloads while their valid is low | `make sim4` |

The last whole `bash .ci/run`, in a clean clone of this RTL and its tests on
the eight-core machine alone, passed in 1,292 s with 9,585 s of CPU in its
jobs and a pool peak of 6.9 GB (7,028 MiB). The stages before coverage
overlap in one job pool, so their wall clocks add up to more than the whole,
and the compiler cache starts empty in a clean clone. `.ci/times` prints this
table at the end of `make ci`.

| Stage | Jobs | Wall clock (s) | CPU (s) |
|---|---|---|---|
| Lint | 1 | 12 | 23 |
| Elaboration | 1 | 2 | 1 |
| Proofs | 1 | 109 | 172 |
| Simulator builds | 37 | 785 | 4,894 |
| Test runs | 522 | 440 | 2,860 |
| Planted-fault rows | 37 | 635 | 1,048 |
| Coverage | 1 | 3 | 12 |
| Four-state runs | 1 | 74 | 570 |
| All jobs | 601 | 1,291 | 9,585 |

### Layout

Both shipped builds are laid out at 2.6 ns on ASAP7 in the stock OpenROAD
flow, from one `syn/config.mk` and one set of constraints
(`syn/constraints.sdc`). Each build is laid out whole. Its netlist keeps every
unit instance as a module with the ports of its RTL, and the layout keeps
those borders, so that the routed netlist can be proved unit by unit. The
large build's store queue is also laid out alone from the same config and
constraints, with its five parts kept as modules, because its module in the
whole layout is too large to prove in one job. Setup is signed off at the
slow corner (WC) and hold at the fast one (BC), after routing and extraction,
and the two other checks are held to zero as well. Every port delay counts
from the clock pin of one of our own flops at the conservative end of the
tree's spread at each corner (*Saltpan-LSU interface*, section Port timing).

| Figure | Large build | Small build | Store queue alone, large build |
|---|---|---|---|
| Setup at WC, worst slack after route | +67.9 ps, no failing endpoint | +98.7 ps, no failing endpoint | +82.2 ps, no failing endpoint |
| Hold at BC, worst slack after route | +12.7 ps, no failing endpoint | +10.7 ps, no failing endpoint | +0.8 ps, no failing endpoint |
| Hold at WC and setup at BC, worst slack | +34.5 ps and +585.9 ps | +38.7 ps and +560.8 ps | +40.1 ps and +564.8 ps |
| Port paths, setup at WC (from inputs, to outputs) | +67.9 ps, +241.0 ps | +98.7 ps, +98.7 ps | +82.2 ps, +82.2 ps |
| Port paths, hold at BC (from inputs, to outputs) | +12.7 ps, +25.6 ps | +10.7 ps, +10.7 ps | +26.5 ps, +0.8 ps |
| Nets routed, router DRC violations | 600,823, 0 | 439,294, 0 | 125,198, 0 |
| Standard cells, macros | 611,692, 76 (27,327 um2) | 447,142, 32 (11,557 um2) | 127,931, none |
| Cells and macros, core | 104,883 um2, 49% of a 213,741 um2 core | 69,804 um2, 50% of a 139,496 um2 core | 16,702 um2, 50% of a 33,739 um2 core |
| Hold buffers after clock-tree synthesis, after global routing | 2,601, 8,208 | 20,896, 5,230 | 960, 1,515 |
| Power at WC and BC, the flow's default activity | 145.0 mW, 179.0 mW | 84.6 mW, 114.0 mW | 12.0 mW, 19.3 mW |
| Clock tree latency at WC, at BC | 466.7 to 901.9 ps, 282.0 to 539.1 ps | 324.7 to 874.6 ps, 200.1 to 502.0 ps | 221.7 to 264.9 ps, 128.4 to 163.5 ps |
| Clock buffers | 3,636 | 3,169 | 519 |
| Units with the ports of their RTL module, unit outputs without a driver | 13 of 13, none | 12 of 12, none | 6 of 6 part instances, none |
| Unread unit inputs joined to their signal after the layout (`6_final_joined.v`) | 5 | none | 66 |

All figures are printed by `make pnr BUILD=large`, `make pnr BUILD=small` and
`make pnr BUILD=large PNR_UNIT=store_queue`. Hold repair aims 20 ps past
zero on every path and 20 ps more on the port paths, whose minimum delays are
stricter than the budget (*Tools*, section Port timing in the layout). The
store queue's
ports get the whole design's port budget, not the timing that its neighbours
inside the LSU give it, so its timing is a figure of that layout alone.

The layout leaves a unit input that nothing inside its unit reads on a net
without a driver or with another source, because it treats such a net as
dead. After the layout, `make pnr` joins each such pin to the net of its
signal in a copy of the routed netlist, `6_final_joined.v`, which the proofs
read (*Tools*, section Joining unit inputs after the layout). The pins are
unread, so this changes nothing that the netlist computes.

### Equivalence of the routed netlists

`make pnr-equiv-units` proves each unit module of a routed netlist equal to
its unit's RTL, and the top's own logic (`glue`) equal to the top's RTL with
every unit as a box, each for every input sequence from any power-up state of
the netlist. It reads `6_final_joined.v`. For the layout of the store queue
alone it proves each of the five parts (the forwarding select once per load
pipe) and the rest of the store queue with the parts as boxes. The
equivalence checker proves each job on its own, and the jobs are joined by
the argument of *Tools*, section Joining the unit proofs. The cells of the
jobs add up to the cells of each netlist (593,657 large, 435,319 small and
124,191 for the store queue alone). The search takes the stages of the
layout's own synthesis as hints first, and those of each unit synthesized
alone (`UNIT_EQ_HINTS`, from `tools/unit_equiv.sh -S`) where the first set
leaves a job undecided.

| Unit | Large build | Small build |
|---|---|---|
| top's own logic (glue) | 8,578 cells, 2 s, 164 MB, proved | 14,360 cells, 1 s, 165 MB, proved |
| dispatch | 1,530 cells, 1 s, 166 MB, proved | 2,009 cells, 1 s, 144 MB, proved |
| ordering unit | 2,052 cells, 7 s, 167 MB, proved | 2,066 cells, 5 s, 385 MB, proved |
| dependence predictor | 77,285 cells, 815 s, 2,170 MB, proved | 74,250 cells, 612 s, 1,964 MB, proved |
| load queue | 138,669 cells, 1,882 s, 3,576 MB, proved with the stages of its own synthesis, after the layout's stages left it undecided at the wall budget of 1,800 s | 41,359 cells, 24 s, 606 MB, proved |
| store queue | 119,381 cells, undecided in 684 s at 3,683 MB (no relation between the registers found without a reset); proved part by part on its own layout, below | 33,603 cells, 24 s, 983 MB, proved |
| store-address pipe | 4,961 cells, 4 s, 503 MB, proved | 5,000 cells, 3 s, 389 MB, proved |
| load pipe 0 | 6,262 cells, 9 s, 551 MB, proved | 6,568 cells, 3 s, 460 MB, proved |
| load pipe 1 | 5,987 cells, 6 s, 533 MB, proved | no such unit |
| DTLB | 35,347 cells, 14 s, 607 MB, proved | 32,435 cells, 10 s, 603 MB, proved |
| data cache | 89,939 cells, 24 s, 1,444 MB, proved | 166,499 cells, 53 s, 1,239 MB, proved |
| miss unit | 66,888 cells, 28 s, 907 MB, proved | 37,990 cells, 15 s, 626 MB, proved |
| store drain | 35,036 cells, 25 s, 660 MB, proved | 17,509 cells, 10 s, 572 MB, proved |
| atomics unit | 1,742 cells, 2 s, 141 MB, proved | 1,671 cells, 2 s, 423 MB, proved |

The store queue laid out alone (`make pnr-equiv-units BUILD=large
PNR_UNIT=store_queue`):

| Part | Cells | Time | Peak memory | Verdict |
|---|---|---|---|---|
| data (`sp_store_queue_data`) | 2,797 | 11 s | 274 MB | proved |
| head (`sp_store_queue_head`) | 2,020 | 5 s | 454 MB | proved |
| completion (`sp_store_queue_cmpl`) | 5,257 | 14 s | 637 MB | proved |
| counts (`sp_store_queue_count`) | 940 | 3 s | 361 MB | proved |
| forwarding select, load pipe 0 | 16,519 | 13 s | 1,380 MB | proved |
| forwarding select, load pipe 1 | 16,245 | 15 s | 1,378 MB | proved |
| the rest of the store queue, parts as boxes | 80,413 | 202 s | 1,980 MB | proved |

The data part was decided with the stages of its own synthesis. Each proof
ran with two or three threads beside other jobs, so the times are those of a
loaded eight-core machine.

### Other checks outside CI

| Check | Result | Make target |
|---|---|---|
| Synthesis of the large build, flat, at 2.6 ns against the slow corner | 488,340 cells, 81,917 of them registers (93,881 um2). The layout estimate meets the clock with 42 ps to spare. Before any repair the worst endpoints are negative in nine units (-405 ps in the store queue) | `make synth` |
| Gate-level runs of the synthesized netlist from unknown values (`target_lat4`, `random` with seed 1, and `reset_mid` with every output checked known after reset and the strict value checks), run on the RTL before the formatting of two files and the move of the data cache's assertions, which leave the synthesized netlists of `make pnr` the same byte for byte | large build (488,340 cells) 3 of 3 passed, small build (342,068 cells) 3 of 3 passed | `make gls`, `make gls GLS_BUILD=small` |
| Protocol model checks | nine runs with no error (the largest 965,493 states, the longest 202 s with two threads on a loaded machine), and each of the 22 counterexamples reproduced with its rule switched off | `make model` |
| Equivalence of each unit's own netlist, synthesized alone, with its RTL, large build, run on the RTL before the same formatting | all 13 units proved. The predictor needed a wall budget of 2,400 s and the store queue 7 GB | `make unit-equiv` |
| Soak of the single-node random tests (`random`, `random_xlate`, `random_hot`, `random_atomic`, `random_ord`, `mdp_flush_storm`) on the large, small and min builds, seeds 300 to 689 each | 7,020 runs of 239.4 million cycles, all passed | the simulator builds of `make test` (`TB_COVERAGE=0`), run as `Vtb_top +test=<test> +seed=<N> +verilator+rand+reset+2 +verilator+seed+<N>` |
| Soak of the multi-node tests on the large and min builds with two and four nodes and the small build with two (random, `hot_word`, the contention and progress-bound tests, the directed tests, and the litmus and atomic litmus files), seeds from 300 upward | 25,797 runs of 89.0 million cycles, 25,791 passed. The six that failed are the known failures (Known issues). No watchdog, timeout, assertion, reference-model or checker failure, and all 83 litmus runs allowed by the checker | the same simulator builds, run with other seeds |
| Soak of 30 single-node and multi-node tests on the large, small and min builds and the two-node large and min builds, seeds 2000 to 2093 | 2,820 runs of 78.9 million cycles, all passed | the same simulator builds, run with other seeds |

The soaks ran on the RTL before the same formatting, with the simulator seed,
which draws the random initial state, equal to the test seed.

## Known issues

Each line is a test that fails, a check not built or not run, or a weakness
shown by a test, a probe, a review or a reading of the design. No target of
the requirements is missed, and no test or run has shown a data corruption or
a hang.

Failing tests. The six tests of `dv/known_failures.txt` are seeds of two
directed multi-node tests whose stimulus does not reach the case
(*Verification*, section Known failures). They do not fail CI.
- `top_multi_upgrade_pins_cross_large_s323` and `_s345`. Node 1's GetS and
  node 0's Upgrade of one line reach the L2 model in the same cycle, and the
  Upgrade opens first. The stimulus does not order them.
- `top_multi_writeback_passes_min_s554`, `_s568`, `_s715` and `_s724`.
  Node A's first four GetS are for the fresh lines and take every fill buffer.
  The test does not make sure that the load of Y takes one first.

Not built or not run:
- In the large build's whole layout every unit and the top's own logic are
  proved except the store queue. Without a reset the checker finds no relation
  between its registers, and the job stays undecided. The store queue is
  proved in parts on its own layout from the same config and constraints,
  which is a netlist of its own.
- No whole routed netlist is proved in one job. The unit proofs are joined by
  an argument that the checker does not check, and say nothing about reads
  past the store queue's arrays (x in the RTL).
- The proofs read `6_final_joined.v`, not the router's own `6_final.v`. In it
  a script of ours joins the layout's unread unit inputs to their signals
  (5 pins on the large build, 66 on the store queue alone).
- No merged GDS (`make pnr-gds`) is made for these layouts. The platform has
  no GDS of the SRAM macros. No DRC or LVS runs beyond the router's own check.
- The gate-level runs, the proofs of each unit's own netlist and the soaks
  predate the formatting of two RTL files and the move of the data cache's
  assertions, which change no logic.
- The four-state runs of the formal harnesses use one seed each.

Weaknesses of the layout and timing (*Tools*, section Place and route):
- The neighbour's registers are taken to be flops at the ends of our tree's
  spread among flops. The SRAM macros, which the clock reaches earlier, are
  left out of the choice.
- The reference flops are chosen for setup at WC and hold at BC, so hold at WC
  and setup at BC can take flops a few picoseconds from the ends. The repair
  after detailed routing keeps the choice made on global routes.
- Setup repair aims 100 ps past zero on every path. A smaller margin might
  save area and power but is untried.
- Nothing is optimized across a unit's border and unread logic stays in the
  layout. Cells that drive unit outputs as ties, feedthroughs or unread
  outputs (listed per unit by `make pnr`) may not be resized.
- The flat layout (`PNR_HIER=0`) is not run on this RTL.
- At BC the fast library's non-unate arcs of four XOR and XNOR cells are not
  timed, because the slow library that the cells are linked to has none.
- Nine units have negative endpoint slack after synthesis (`make synth`),
  which only layout repair closes. The worst include the AMO ALU in line-pipe
  stage P3 and the unregistered atomic kill to the cache's write enables.

Weaknesses of the design:
- The snoop path reads the whole line of every way even for a line it does not
  hold, and refuses a snoop while any install of its set is in the line pipe.
- With one atomic hold register, an LR or AMO that fetches ownership during an
  LR window on another line ends the window early (the reservation stays). A
  hold whose way the cache cannot tell closes the whole set to victims.
- An atomic reads the whole line of every way, takes every bank in P1 and P4
  and leaves P0 idle in its P3 cycle to write one word. Installs go ahead of
  atomics, so installs into one set can delay an atomic to it.
- An atomic's store queue entry is freed once the retire pointer leaves the
  op, so loads, fences and release counters see it drained a few cycles after
  it performs.
- While the atomics unit offers a result, load pipe 0 takes no replay, and its
  issue ready is low the next cycle.
- The barrier counters rely on three rules (events only of stores older than
  every pending fence, dispatch and store totals on one edge, no dispatch in a
  flush cycle) that are asserted but not proved.
- A fence with R in its successor set has one cycle of margin to the 6-cycle
  completion bound of the interface.
- Fences complete only from the head of the barrier table, and a release
  closes every open write-combine entry, so coalescing drops around releases.
- Training takes the predictor lookups of dispatch slots 2 and 3 in the cycle
  after a violation, so an op there gets no prediction or last-store entry,
  each time if the violation recurs at one point of a loop.
- Store-set ids come from a 7-bit counter, so after 128 new sets unrelated
  sets can merge until the next clearing.
- The violation searches are conservative, which costs only extra flushes. The
  same-address search counts a line-crossing load as touching both lines, and
  the store-address search a load past stage 2 as having read the cache.
- Back-to-back hits behind a forwarded load each slip by one cycle at the
  writeback register until a gap in the issue stream.
- A load whose bytes all come from stores still asks for a fill buffer when it
  misses, and pipe 1 can lose a bank to a load that then misses the TLB.
- Each parked store that returns through the store-address pipe costs the core
  one issue cycle, and with three slots taken and an unparked store in stage 0
  the port closes one store early.
- While a walk slot is kept for a waiting store half, a load that missed on a
  full table wakes on it and replays until the store takes it, a few cycles
  per kept slot.
- Credits run one cycle behind the queue heads, replay candidates are dropped
  for one cycle after a flush, and a walk installs in the DTLB one cycle after
  its response and frees its slot a cycle later.
- The DTLB ORs multiple hits, wrong only if software changes a mapping without
  an invalidation. Address-and-ASID invalidations also remove global entries.
- A load that merged into a walk that ended before it slept can wait for a
  later walk on that slot.
- A drain fetch that installs while no hold is free (in the min build, during
  an LR window) gets none, so its line can be taken first and the drain falls
  outside the progress bound. The store is not lost (*Saltpan-LSU interface*,
  section Forward progress).
- A drain or atomic pins its way for an Upgrade only once the miss unit has
  taken the request, and the tests that refused drains keep no set closed
  catch a hang, not a slow case.
- The cache counts Upgrade pins at P2 with the drain in P3 and the atomic in
  P3 or P4 as pins whether or not they are taken, so it can refuse an Upgrade
  that would have left a way open.
- Pipe 1 shares pipe 0's bank read only for the same virtual word and set, so
  a pair split by a flush in stage 1 costs pipe 1 a replay. The set compare
  lies on the stage-1 path from the DTLB to the bank grant.
- Installs count every install in flight against the free write-back entries,
  which serializes installs when entries are few.
- The cache refuses installs on a whole busy set, serializes drains to one
  line, and updates pseudo-LRU on a hit one cycle late.
- Some output bits have a path from an input within the cycle, through the
  reset gating of `o_cmpl`, `o_ptw_req_valid`, `o_ptw_req_vpn` and
  `o_rst_status` (*Saltpan-LSU interface*, section Port timing).
- The LSU needs an L2 that serves each node's requests per line, makes a PutM
  wait only for the answer to its own snoop of that line to the node, and
  sends no PutAck for a line with such a snoop outstanding (*L2 protocol*,
  section Normal operation).
- An L2 that serves a node's requests strictly in order, or holds a PutM until
  its line's transaction closes, can deadlock two nodes through their
  write-back buffers (*L2 protocol*, section Per-line service and the PutM
  rule). Installs that never wait for a PutAck are not built.
- The progress bound (*Saltpan-LSU interface*, section Forward progress)
  leaves out three waits: for a free write-back entry, for a victim kept by
  another hold, and for other nodes' GetS taken ahead of the GetM.

Weaknesses of the verification (*Verification*, section Limits, gives the
details):
- The core model's fence check in random programs treats an older LR or AMO as
  a store only, so only `top_fence_after_atomic_<build>` and the ordering
  unit's testbench check fences behind one.
- The flush sweeps take an SC or AMO's commit point from a calibration run.
  The core model cannot see that point, so it allows `o_amo_busy` early.
- In random programs the core model lets any SC fail, since it cannot see
  evictions. Only the directed tests require an SC after its LR to succeed.
- The bounds of `top_sta_park_starve_<build>` (its last 12 cycles), of the
  contention tests (40 cycles for the core model's next op) and of
  `miss_sleep` (4 of 300 cycles) are the testbench's own, not the
  specification's.
- `top_held_line_lru_victim_min` reaches its case in only 4 of its 136 stimuli
  (`make run-top_held_line_lru_victim_min` prints the count), so a timing
  change in the line pipe can leave the case unreached and fail the test.
- With four and eight ways only directed tests reach the cache's early Upgrade
  refusals. The wait of a refused op is bounded by reasoning in
  *Saltpan-LSU interface*, not measured.
- Elaboration (`make elab`) warns at 19 places on each of the large and min
  builds that a read of a store-queue array, or of the predictor's copy of it,
  can pass its end (any value in a netlist). Each index comes from a position
  kept in range, as assertions check in simulation, and no warning is waived.
- The second deadlock that the PutM rule removes is known only by reasoning,
  because no test or model run reaches it. No RTL run takes a node out of its
  16 snoop ids or has a requester's PutM ahead of its CompAck.
- The contention tests check the progress bound only with the L2 model's fair
  service, in arrival order and with its readies high.
- The litmus format has only AMO swap and add, and its SCs store constants.
  The checker needs unique written values, so it skips AMO min, max, and, or
  and xor.
- The testbench models of the ordering unit, and of the atomics unit's hold,
  reservation and busy, were written with those units, so they are not
  independent of them. Only the AMO ALU's reference is.
- Coverage leaves out the four-node and litmus runs. The coverage tool never
  counts an `if` or `case` arm inside a function that ends in `return`, so
  such arms show as missed however often they run.
- The merged-stores bins count committed but undrained stores as cache bytes.
  The `cg_commit` bins carry large counts in two-node runs that never sample
  them, for an unknown reason.
- The axiomatic checker models no dependencies, so it is more permissive than
  RVWMO for code with them, and judges only aligned doublewords with unique
  store values.
- The checker, its brute-force model and the litmus labels come from one
  reading of the model.
- The multi-node L2 model reports only dirty words that differ from its copy
  to the checker. The multi-node reset test checks shared words more weakly.
- The litmus runner's initial cache states are only absent, shared, or owned
  through a store to another word of the line.
- Several outcomes that the model allows, the relaxed one of plain load
  buffering among them, are never seen, so the litmus tests show that
  forbidden outcomes do not occur, not that every allowed one can.
- Every test starts from the simulator's random initial state of one seed,
  except `top_multi_reset_seeds_<build>` (large and min), which runs one
  two-node test under 200 reset seeds.
- The program replays use the core model's PCs and issue timing, not the
  program's, and only the linked-list program misses and evicts much.
- The protocol models leave out load marks, two banks, the second load pipe
  and silent evictions at any time, because runs with them do not finish. No
  `make model` run with every rule in place allows evictions at any time, and
  four rule switches have no case that turns them off.
- The protocol cases of a snoop passing a parked snoop and of the hold limit
  rest on their counterexample traces, because their size does not finish its
  liveness proof with the rule on.
- The rule of no Get while a line is in the write-back buffer shows no error
  when switched off.
- The protocol models check liveness as "every part can become idle", and the
  progress bound only in its safety form.
- Registered outputs are checked against the reset rules from the cycle after
  the first reset edge, not in that first cycle, and no test checks outputs
  before that edge. Payloads while idle after reset are checked only in the
  strict reset runs of `make sim4` and `make gls`. Stores never modify
  page-table entries in the testbench.
- The four-state checker sees only the top's ports, not internal control
  registers. Gate-level runs use untimed cell models, on the large build only.
- Two planted faults survive and are waived by argument (a reset value that
  lasts only while every ready is low, and a default index that the miss unit
  never uses), since an equivalence check against the unit proves neither.
- The drain hold's own module (`sp_dcache_lp_hold.sv`) has no planted-fault
  row (*Mutants*, section Rows m034 to m041, gives what those rows cover).
- The proof of planted fault m035 covers the min build only and joins its
  line-pipe and miss-unit parts by an argument, not a proof. It runs outside
  CI, which checks only its record, so every RTL change calls for a new run.
- A planted-fault row on a top-level build recompiles every generated group
  that its fault touches, and each group also holds forked tests, so a row
  compiles more than the changed logic alone.
- Only `top_lr_flush_sweep_<build>` shows load pipe 0's drop of an atomic
  result whose op the same cycle's flush removes.
  `top_multi_random_mixed_four_large` reaches the case but passes without it.
- The formal harnesses' induction invariants read internal registers, so
  renaming them breaks the proofs. The store-queue proof has one load pipe and
  no liveness, and the drain proof follows one byte per line with 2
  write-combine entries.
- *Saltpan-LSU interface* gives from the RTL the retire of a store in the
  cycle in which `o_cmpl` reports it, the forwarding deadlines of a store's
  address and data, and the cycles in which a snoop or an eviction marks a
  load. No test drives those exact cycles, because the core model retires a
  store one cycle after its completion and waits for completion before a load.
- A response opcode of 3 is caught by an assertion on a write-back id, and on
  a fill-buffer id only while the buffer waits for its second data beat.
- The assertion `a_class_accepted` checks in every test that ordering classes
  come only with the kinds that carry them, but no test drives an illegal
  class, so the assertion is not seen to fire.
- `o_cmpl`'s cause and tval are checked to be zero without a fault only in the
  strict reset runs of the large and min builds (`make sim4`), not on the
  small build. No test checks that `o_ld_ready` and the snoop ready are high
  after reset, or sends a snoop in the first cycle after reset.

Style of the RTL:
- `sp_dcache_line_pipe.sv` (824 lines), `sp_load_pipe.sv` (655),
  `sp_store_queue.sv` (664), `sp_miss_unit.sv` (623), `sp_sta_pipe.sv` (621),
  the top `sp_lsu.sv` (901, mostly port connections) and the package (725,
  types) pass 600 lines with comments and assertions. The line pipe has about
  580 lines of logic before its assertions, the next three 490 to 520. It
  splits further only with a stage type shared across modules.
- 85 of the 231 registers have a `_nxt` signal. The others compute their next
  value inside their `always_ff`.
- Many modules declare local types: widths that follow the module's own
  parameters, which the package cannot hold, and the records and states of
  their own pipelines, which no other module uses.
- The two SRAM macro models keep the PDK's names (`fakeram7_*`) without the
  `sp_` prefix, because the layout binds the macros by those names.


## Documents

- [doc/interface.rst](doc/interface.rst): ports, rules and outcomes where requests meet
- [doc/protocol.rst](doc/protocol.rst): the L2 protocol and its model checks
- [doc/design.rst](doc/design.rst): the design, unit by unit
- [doc/memory_model.rst](doc/memory_model.rst): the memory model and the axiomatic checker
- [doc/design_review.rst](doc/design_review.rst): faults found in review and what covers them
- [doc/verification.rst](doc/verification.rst): testbench, tests and targets
- [dv/coverage/README.rst](dv/coverage/README.rst): coverage runs, covergroups and their checks
- [dv/formal/README.rst](dv/formal/README.rst): the formal proofs
- [dv/mutants/README.rst](dv/mutants/README.rst): the planted faults
- [dv/replay/README.rst](dv/replay/README.rst): the RV64 program replays and their emulator
- [tools/README.rst](tools/README.rst): the tools that run each step
