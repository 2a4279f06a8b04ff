# Saltpan-LSU

An out-of-order load-store unit for a weakly ordered multi-core application
processor, in synthesizable SystemVerilog. This revision has every feature
of release 1.0 and meets timing after layout on both shipped builds, and
every test passes but six soak seeds of two directed tests that miss their
case. It is not yet the release, because the store queue of the large
build's routed netlist is not proved equal to its RTL (Known issues). It
takes memory micro-ops from the core's dispatch port, executes loads out of
order with per-byte forwarding from older stores, and keeps a 64 KiB
non-blocking L1 data cache coherent with the L2 as a MESI request node. One
RTL gives a large build for the big core and a small build for the
efficiency cores. The repository holds
the RTL with its file lists (`rtl/`), the testbenches, models and test inputs
(`dv/`, `model/`), the documents (`doc/`), the timing constraints and layout
settings (`syn/`) and the tool scripts (`tools/`).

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
- One or two five-stage load pipes and a store-address pipe, with splitting
  of accesses that cross an 8-byte boundary into two halves, each translated
  and banked on its own. Both kinds of pipe share one address generator.
- Store addresses that miss the DTLB park in four slots, one per walk in
  flight, while the store-address pipe keeps taking addresses. A parked store
  goes through the pipe again when its walk ends, and a flush or an
  invalidation that discards its walk is followed. Stores that find no walk
  slot wait in line, and walk slots that free are kept for them ahead of the
  load pipes, so each gets its walk within a bound that the interface
  document gives.
- A 48-entry fully associative DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs,
  global pages, four walks in flight, fault entries, and invalidation by
  address, ASID, both or all that also discards walks in flight.
- Out-of-order load replay from the load queue, with level wake-ups for bank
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
  GetM, Upgrade and PutM towards the L2, and CompAck after each install.
- Upgrades pin the way of their line until the install, and never every way
  of a set: a drain or atomic whose Upgrade would pin the last open way is
  refused by the cache and comes back, so an install never waits for an
  Upgrade of its own node.
- A snoop queue of 2 to 8 entries. Snoops to different lines go down the line
  pipe back to back, a snoop to a held line waits in its entry while the
  others pass it, and the L2 matches answers by snoop id. Snoops are answered
  from the cache or from the write-back buffer, with stale-PutM handling and
  Upgrades that accept Data after losing their copy. Snoop answers and
  CompAcks take turns on the acknowledge channel.
- A store drain that coalesces committed stores into write-combine entries,
  two stores a cycle, keeping same-address order. A release store drains
  after every older store, and younger stores wait behind it. A line fetched
  for a drain holds snoops from its install until the drain has written it,
  for at most `HOLD_CYCLES`, and the held drain goes ahead of snoops, so a
  contended store drains within the bound of the interface document's
  section "Forward progress".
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

Software sees no register of the LSU, so no register header is shipped (see
the interface document, section "Software view"). The later work of the
requirements (a stride prefetcher, vector loads, a walk cache and in-LSU
walker, SECDED on the data arrays and a total-store-order mode) is not in this
revision.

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

The test command, which CI runs after installing what it needs:

```
make -j$(nproc) ci
```

`make ci` runs lint, the tests, elaboration, the formal proofs and the planted
faults in one make, so that they share its job pool, then merges the
coverage data of the test runs, and last runs the top-level testbench in the
four-state simulator (`make sim4`, one test per core). Each stage is a target
of its own as well.
`make formal` runs the SymbiYosys proofs, `make coverage` measures line and
branch coverage, the cover points and the covergroup bins
(`dv/coverage/README.rst`) from the runs of the last `make test`, and
`make mutants` runs the planted faults of every unit against the test named
in its row of `dv/mutants/table.tsv`. `make run-<test>` runs one test.

Simulator builds go through ccache when it is installed (the CI script
installs it), with its cache in `build/ccache`, so a planted-fault copy
compiles again only the generated files that its fault changes. A test starts
as soon as its own build is made, and `build/results` keeps a log, an exit
code and a `.time` file (start, end, wall, user and system seconds) for every
test and shared build.

The program replays need the Debian packages `gcc-riscv64-unknown-elf` and
`qemu-user`, which the CI script installs. Spike, the usual source of
independent load values, is not packaged for Debian, so the nearest packaged
ISA simulator, the user-mode emulator `qemu-riscv64`, stands in for it with a
per-instruction register log (`dv/replay/README.rst`). Every test input is
written by the project (`dv/tests/cases/`). None is taken from elsewhere, so
there is no `dv/tests/fixtures/`. `make tools-check` lists the tools that the
checks need and any that are missing.

Outside CI: `make synth` synthesizes the large build flat and prints its
timing by unit. `make pnr` (`BUILD=large` by default, or `BUILD=small`)
synthesizes a build with each unit instance kept as a module with the ports
of its RTL, lays it out, prints the layout figures and fails on a missed
check (`PNR_HIER=0` lays out the flat netlist instead).
`make pnr-gds` merges the layout's GDS. `make unit-equiv` proves each unit's
own netlist equal to its RTL, `make pnr-equiv-units` each unit module of the
routed netlist and the top's own logic with every unit as a box, and
`make pnr-equiv` the whole routed netlist in one proof.
`make gls` runs the top-level testbench on the synthesized netlist in the
four-state simulator, `make mutant-proofs` runs the
equivalence proofs of surviving planted faults, and `make model` runs the
protocol model checks (they need the rumur package). Which tool runs each
step, and the tool versions, are in [tools/README.rst](tools/README.rst).

## Measured results

Each target figure is printed by the named test on a `TARGET` line, and
`make test` runs them all. The figures are those of the last whole CI run
on the RTL and tests of this revision.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Load-to-use, aligned L1 and TLB hit | 4 cycles | 4 cycles on every build | `top_target_lat4_<build>` |
| Load-to-use, bytes from older stores (merges of one to four stores) | 5 cycles | 5 cycles on every build | `top_target_lat5_<build>` |
| Large build, 10,000 cycles of random hits with 10% bank conflicts | 90% of two loads and one store a cycle | 1.881 loads and 0.942 stores a cycle (94.1% and 94.2%) | `top_target_throughput_large` |
| Ordering-violation flushes, 10% of loads aliasing an older store whose address is late | under 2 per 1,000 loads | 0.45 per 1,000 (87 flushes in 194,000 loads over 135,483 cycles, after a warm-up of 4,000 loads that saw 11); the small, min and max builds print 0.74, 0.70 and 0.39 | `top_target_mdp_<build>` |

The violation stream runs four loops of three stores and twenty loads each
(92 static PCs). Every store address issues 20 cycles late, two loads of each
iteration alias an older store, the aliasing pairs change every 150
iterations, one load PC of each loop aliases in only a fifth of its
iterations, and the measured window spans two clearing periods of the
predictor's table.

Checks that CI runs (`make ci`), in the last whole run:

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, four builds and the shared modules | clean | `make lint` |
| Elaboration by the synthesis tool's lint, four builds | no latch, loop, undriven or multiply driven net, with the warnings under Known issues | `make elab` |
| Unit, top-level, multi-node, litmus and replay tests, four builds | 510 tests in the last whole run, all passed. The six tests added after it from failing soak seeds are known failures (Known issues), which do not fail CI | `make test` |
| Axiomatic checker against labelled executions, every litmus outcome and a brute-force model | all answers as labelled | `make test` (`axiom_selftest`) |
| Line and branch coverage of the RTL, four builds, top-level and two-node tests | large 99.1% of lines and 96.6% of branches, small 99.1% and 96.2%, min 99.0% and 96.3%, max 99.1% and 96.6%, after the exclusions of `dv/coverage/exclusions.txt`, each with its reason (target 90% of each) | `make coverage` |
| Cover points of the test plan (seven, for the requirements' corner cases and the hold window) | every point hit | `make coverage` (`coverage_points`) |
| Covergroup bins of the interface rules (ordering class, fence sets, snoops, full tables, split halves, merged stores, atomics) | 178 of 179 hit on the four builds together; the one left (`lr_x_refused`) is listed with its reason in `dv/coverage/README.rst` | `make coverage` (`coverage_bins`) |
| Forwarding selection, 4-entry store queue | proved by k-induction at depth 3 | `make formal` |
| Same-line drain order, release order, nothing lost or duplicated, 2 write-combine entries | proved by k-induction at depth 3 | `make formal` |
| Planted faults of the eleven units (deliberate test bugs, each in a copy) | 37 rows: 34 caught, two survivors waived with their reasons (`dv/mutants/waived.txt`), and m035 proved equal on the min build, in three parts joined by an argument, by the equivalence proof recorded for this RTL (`dv/mutants/README.rst`, section Recording a proof). Rows m034 to m041 are drawn from the snoop queue, the held-op selection, the acknowledge turns, the reservation and the store-address parking | `make mutants` |
| Four-state runs of the top-level testbench, large and min builds | 131 of 131 passed. Both strict reset runs passed, with every output known after reset, zero cause and tval on results without a fault, and zero payloads while their valid is low | `make sim4` |

The last whole `bash .ci/run`, in a clean clone of this revision's RTL,
tests and scripts before the six soak seeds were added, passed in 6,767 s
with 11,411 s of CPU in its jobs and a pool peak of 6.1 GB. It ran on the
eight-core machine beside two layouts, the equivalence proofs and two soaks
that took most of its cores, and its jobs ran at a lower priority for part
of the run, so the wall clock says little of a run alone. A whole run of the
RTL before the last changes to the data cache, beside one equivalence run,
took 23 minutes.

| Stage | Jobs | Wall clock (s) | CPU (s) |
|---|---|---|---|
| Lint | 1 | 54 | 39 |
| Elaboration | 1 | 5 | 3 |
| Proofs | 1 | 165 | 214 |
| Simulator builds | 36 | 5,799 | 5,676 |
| Test runs | 510 | 1,092 | 3,422 |
| Planted-fault rows | 37 | 2,145 | 1,301 |
| Coverage | 1 | 5 | 15 |
| Four-state runs | 1 | 106 | 739 |
| All jobs | 588 | 6,765 | 11,411 |

The stages before coverage overlap in one job pool, so their wall clocks add
up to more than the whole. Simulator builds go through the compiler cache,
which a clean clone starts empty.

### Layout

Both shipped builds are laid out at 2.6 ns on ASAP7 in the stock OpenROAD
flow with one `syn/config.mk` and one set of constraints (`make pnr BUILD=large`
and `make pnr BUILD=small`, outside CI). The netlist keeps each unit
instance as a module with the ports of its RTL, and the layout keeps those
borders, so that the routed netlist can be proved unit by unit. Setup is
signed off at the slow corner (WC) and hold at the fast one (BC), after
routing and extraction, and the two other checks are reported and met as
well. Every port delay counts from the clock pin of one of our own flops at
the conservative end of the tree's spread at each corner (*Saltpan-LSU
interface*, section Port timing). Hold repair aims 20 ps past zero on every
path, and the port paths get 20 ps more through stricter minimum port
delays.

| Figure | Large build | Small build | Make target |
|---|---|---|---|
| Setup at WC, worst slack after route | +149.9 ps, no failing endpoint | +98.7 ps, no failing endpoint | `make pnr` |
| Hold at BC, worst slack after route | +20.5 ps, no failing endpoint | +10.7 ps, no failing endpoint | `make pnr` |
| Hold at WC and setup at BC, worst slack | +37.1 ps and +645.3 ps | +38.7 ps and +560.8 ps | `make pnr` |
| Port paths, setup at WC (from inputs, to outputs) | +149.9 ps, +293.6 ps | +98.7 ps, +98.7 ps | `make pnr` |
| Port paths, hold at BC (from inputs, to outputs) | +20.5 ps, +43.4 ps | +10.7 ps, +10.7 ps | `make pnr` |
| Nets routed, router DRC violations | 601,642, 0 | 439,294, 0 | `make pnr` |
| Standard cells, macros | 611,194, 76 (27,327 um2) | 447,142, 32 (11,557 um2) | `make pnr` |
| Cells and macros, core | 104,891 um2, 49% of a 213,741 um2 core | 69,804 um2, 50% of a 139,496 um2 core | `make pnr` |
| Hold buffers after clock-tree synthesis, after global routing | 2,802, 8,378 | 20,896, 5,230 | `make pnr` |
| Power, the flow's default activity, at WC and BC | 144.0 mW, 178.0 mW | 84.6 mW, 114.0 mW | `make pnr` |
| Clock tree latency at WC, flops alone | 418.9 to 832.7 ps, flops 780.5 to 832.7 ps | 324.7 to 874.6 ps, flops 604.2 to 874.6 ps | `make pnr` |
| Clock tree latency at BC, flops alone | 267.4 to 495.7 ps, flops 437.8 to 477.7 ps | 200.1 to 502.0 ps, flops 336.1 to 483.1 ps | `make pnr` |
| Units with the ports of their RTL module, unit outputs without a driver | 13 of 13, none | 12 of 12, none | `make pnr` |

The layout before this revision, on the same RTL, took its port delays from a
virtual clock fixed at 300 ps and aimed hold repair 100 ps past zero on every
path. Against it the large build has 8,378 hold buffers after global
routing instead of 127,784 (2,802 after clock-tree synthesis instead of
117,095), 611,194 cells instead of 832,312, 104,891 um2 of cells and macros
instead of 123,298, and 144.0 and 178.0 mW instead of 147.0 and 182.0 mW.
The small build had not been laid out before. Run times and the tool steps
are in `tools/README.rst`.

### Equivalence of the routed netlists

`make pnr-equiv-units` proves each unit module of a routed netlist equal to
its unit's RTL, and the top's own logic (`glue`) equal to the top's RTL with
every unit as a box, each for every input sequence from any power-up state
of the netlist. Its script (`tools/unit_equiv.sh -n`) was run in groups, with
the stages of `tools/unit_equiv.sh -S` as hints. The proofs are joined by
the argument of `tools/README.rst`, not by the tool.

| Unit | Large build | Small build |
|---|---|---|
| top's own logic (glue) | 10,229 cells; refused (two unit inputs without a driver); proved in 3 s at 153 MB with the two inputs tied (Known issues) | 14,360 cells, 3 s, 154 MB, proved |
| dispatch | 1,593 cells, 3 s, 197 MB, proved | 2,009 cells, 3 s, 225 MB, proved |
| ordering unit | 2,037 cells, 17 s, 252 MB, proved | 2,066 cells, 12 s, 266 MB, proved |
| dependence predictor | 76,592 cells, 4,316 s, 4,936 MB, proved | 74,250 cells, 4,175 s, 4,540 MB, proved |
| load queue | 141,001 cells, 638 s, 2,754 MB, proved | 41,359 cells, 80 s, 1,090 MB, proved |
| store queue | 119,888 cells; undecided with 4 GB and with 8 GB (2,828 s, 6,101 MB, no relation found without a reset); undecided with the reset named, in 2,401 s at 6,907 MB | 33,603 cells, 59 s, 1,219 MB, proved |
| store-address pipe | 5,046 cells, 37 s, 295 MB, proved | 5,000 cells, 28 s, 340 MB, proved |
| load pipe 0 | 6,279 cells, 9 s, 305 MB, proved | 6,568 cells, 9 s, 310 MB, proved |
| load pipe 1 | 6,092 cells, 9 s, 278 MB, proved | no such unit |
| DTLB | 34,937 cells, 64 s, 822 MB, proved | 32,435 cells, 27 s, 731 MB, proved |
| data cache | 87,949 cells, 168 s, 1,929 MB, proved | 166,499 cells, 176 s, 2,361 MB, proved |
| miss unit | 66,056 cells, 120 s, 1,407 MB, proved | 37,990 cells, 31 s, 885 MB, proved |
| store drain | 34,964 cells, 237 s, 1,070 MB, proved | 17,509 cells, 53 s, 746 MB, proved |
| atomics unit | 1,823 cells, 3 s, 201 MB, proved | 1,671 cells, 3 s, 196 MB, proved |

### Other checks outside CI

| Check | Result | Make target |
|---|---|---|
| Synthesis of the large build, flat, at 2.6 ns against the slow corner, run before this revision on the same RTL | 488,340 cells, 81,917 of them registers (93,881 um2); the layout estimate meets the clock with 42 ps to spare; before any repair the worst endpoints are negative in nine units (-405 ps in the store queue) | `make synth` |
| Gate-level runs of the synthesized netlist from unknown values (`target_lat4`, `random` with seed 1, and `reset_mid` with every output checked known after reset and the strict value checks) | large build (488,340 cells) 3 of 3 passed, small build (342,068 cells) 3 of 3 passed | `make gls`, `make gls GLS_BUILD=small` |
| Protocol model checks, run before this revision on the same models | nine runs with no error (the largest 965,493 states, the longest 86 s), and each of the 22 counterexamples reproduced with its rule switched off | `make model` |
| Equivalence of each unit's own netlist, synthesized alone, with its RTL, large build, run before this revision on the same RTL | all 13 units proved; the predictor needed a wall budget of 2,400 s and the store queue 7 GB | `make unit-equiv` |
| Soak of the single-node random tests (`random`, `random_xlate`, `random_hot`, `random_atomic`, `random_ord`, `mdp_flush_storm`) on the large, small and min builds, seeds 300 to 689 each, with the simulator seed equal to the test seed | 7,020 runs of 239.4 million cycles, all passed | the simulator builds of `make test` (`TB_COVERAGE=0`), run as `Vtb_top +test=<test> +seed=<N> +verilator+rand+reset+2 +verilator+seed+<N>` |
| Soak of the multi-node tests on the large and min builds with two and four nodes and the small build with two (random, `hot_word`, the contention and progress-bound tests, the directed tests, and the litmus and atomic litmus files), seeds from 300 upward, with the simulator seed equal to the test seed | 25,797 runs of 89.0 million cycles, 25,791 passed. Six seeds of two directed tests do not reach their case and are now known failures (Known issues). No watchdog, timeout, assertion, reference-model or checker failure, and all 83 litmus runs allowed by the checker | the simulator builds of `make test` (`TB_COVERAGE=0`), run with other seeds |

## Known issues

Each line is a test that fails, a target not met, a check not built or not
run, or a weakness found by a test, a probe, a review or by reading the
design.

No target is missed. The six tests of `dv/known_failures.txt` fail, and
each is a seed of a directed multi-node test whose stimulus does not reach
the test's case, found by the multi-node soak of this revision:
- `top_multi_upgrade_pins_cross_large_s323` and `_s345` do not reach their
  case. Node 1's GetS of one of node 0's lines (0xc002001 in cycle 150, and
  0xc002101 in cycle 143) and node 0's Upgrade of the same line reach the L2
  model in the same cycle. The model numbers node 0's request first, so the
  Upgrade opens first, and when the test checks (cycles 733 and 723) node 1's
  first waiting request is that GetS rather than an Upgrade behind node 0's
  GetS. The stimulus does not make sure that the GetS arrives first. The test
  stops on this check, so it is not known whether both nodes would have
  finished. Both seeds fail on a large two-node build without coverage
  (`build/multi_large_soak_n2`), on which these two tests run, and pass on
  the build with coverage, whose stimulus timing for a seed differs.
- `top_multi_writeback_passes_min_s554`, `_s568`, `_s715` and `_s724` do not
  reach their case. In each, node A's first four GetS requests of the second
  step are all for the fresh lines and take request ids 0 to 3, as many as
  the min build has fill buffers. When the first fresh line's CompAck comes,
  no request has been served ahead of an older one, so the check fails. A has
  then sent no GetS for Y, except with seed 724, where it sends it with a
  freed id two cycles before the check. The loads issue in random order, and
  the test does not make sure that the load of Y takes a fill buffer first.
  The seeds fail on the min two-node build with coverage and without it, and
  `dv/known_failures.txt` gives the cycles of each.

Not built or not run:
- The store queue module of the large build's routed netlist (119,888
  cells) is not proved equal to its RTL, so the equivalence that the
  requirements ask of `make pnr` is met on the small build and not on the
  large one. Three attempts ended undecided: with 4 GB the memory budget ran
  out, with 8 GB no relation between the registers was found after 2,828 s,
  and with the reset named the wall budget of 2,400 s ran out at 6.9 GB. The
  store queue was not laid out alone from the same config and SDC, which is
  the next step, nor proved in parts. Every other unit of the large build
  and the top's own logic are proved.
- The equivalence of the routed netlists rests on proofs of each unit
  module and of the top's own logic, joined by an argument that the
  equivalence checker does not check (`tools/README.rst`). No proof of a
  whole routed netlist in one job was run on this revision. Each proof holds
  from any power-up state of the netlist and says nothing about reads past
  the end of the store queue's arrays, which are x in the RTL.
- On the large build's routed netlist, the top's own logic is proved only
  with two unit inputs tied by hand in a copy of the netlist: the layout left
  the ordering unit's `i_sq_alloc[335]` and the dispatch unit's
  `i_flush_age[2]` on nets without a driver, because neither unit reads that
  bit. The copy connects them to the nets that the RTL gives them (the
  dispatch unit's `o_sq_alloc[335]` and the input `i_flush_age[2]`). Since
  neither unit module has a load on that input, and each is proved equal to
  its RTL for every input, the value there changes nothing. The script of
  `make pnr-equiv-units` does not make this copy, so on the large build that
  target still refuses the glue. The layout does not keep the nets of unit
  inputs that nothing inside the unit reads.
- The merged GDS (`make pnr-gds`) was not made for the layouts of this
  revision. The platform has no GDS of the SRAM macros, so their cells would
  stay empty, and no DRC or LVS beyond the router's own check is run.
- The concurrent forms of the formal properties run in the two-state
  simulator only (`make formal-sim-<name>`), not in the four-state one.

Weaknesses of the layout and timing:
- The neighbour's registers are taken to be flops at the ends of our own
  tree's spread. The SRAM macros are left out of that choice, although the
  clock reaches them some 100 to 450 ps before the flops, so the spread that
  the port paths are timed against is that of the flops alone (about 90 ps
  at WC and 80 ps at BC on the large build). The four reference flops are
  chosen for setup at WC and hold at BC, so the hold check at WC and the
  setup check at BC, which are reported and met as well, take flops that can
  be a few picoseconds from the ends at those corners.
- The reference flops are chosen again after each estimate of the wires and
  after the final extraction, but the timing repair on the extracted routes
  after detailed routing keeps the choice made on global routes.
- Setup repair still aims 100 ps past zero on every path, which costs area
  and power that a smaller margin might save. It was not tried lower.
- Nothing is optimized across a unit's border, logic that no unit reads
  stays in the layout, and the cells that drive unit outputs as ties,
  feedthroughs or outputs that no unit reads (1,313 on the large build) may
  not be resized.
- The flat layout (`PNR_HIER=0`) was not run on this revision.
- At BC the fast library's non-unate arcs of four XOR and XNOR cells are not
  timed, because the slow library that the cells are linked to has no such
  arcs.
- In synthesis the per-endpoint slacks before repair are negative in nine
  units, and only repair in layout closes them. The AMO ALU shares line-pipe
  stage P3 and the atomic kill reaches the cache's write enables without a
  register, and both are among the worst paths before repair.

Weaknesses of the design:
- The snoop path reads the whole line of every way even for a line it does
  not hold, and refuses a snoop while any install of its set is in the line
  pipe.
- There is one atomic hold register, so an op that fetches ownership while an
  LR's window is open on another line ends that window early (the reservation
  stays). When the cache cannot tell the held line's way, the whole set is
  closed to victims for the hold.
- An atomic reads the whole line of every way, takes every bank in its P1 and
  P4 cycles and leaves P0 idle in its P3 cycle, although it writes one word.
  Installs go ahead of atomics, so a stream of installs into one set can delay
  an atomic to that set.
- An atomic's store queue entry is freed only after the retire pointer has
  left the op, so loads, fences and release counters see it drained a few
  cycles after it performs. While the atomics unit offers a result, load pipe
  0 takes no replay and its issue ready is low the next cycle.
- The core model's fence check in random programs still treats an older LR
  or AMO as a store only. That a fence with R in its predecessor set waits
  for an older LR or AMO is checked by the directed tests
  `top_fence_after_atomic_<build>` (large and min) and by the ordering unit's
  own testbench.
- The barrier counters rely on every commit and drain event belonging to a
  store older than every pending fence, on dispatch and the store totals
  moving on the same edge, and on no dispatch in a flush cycle. Assertions
  check these in simulation, but they are not proved.
- A fence with R in its successor set has one cycle of margin to the 6-cycle
  completion bound of the interface.
- Fences complete only from the head of the barrier table, and a release
  closes every open write-combine entry, so less coalescing happens around
  releases.
- The predictor's training takes the lookups of dispatch slots 2 and 3 in the
  cycle after each violation, so an op dispatched there gets no prediction or
  last-store entry. A violation that recurs at one point of a loop could cost
  the same op its prediction each time.
- Store-set ids come from a 7-bit counter, so after 128 new sets unrelated
  sets can merge until the next clearing.
- The violation searches are conservative, which costs only extra flushes. The
  same-address search treats a line-crossing load as touching both lines, and
  the store-address search treats a load between its stage 2 and its report
  as having read the cache.
- Back-to-back hits behind a forwarded load each slip by one cycle at the
  writeback register until a gap in the issue stream.
- A load whose bytes all come from stores still asks for a fill buffer when it
  misses, and pipe 1 can lose a bank to a load that then misses the TLB.
- Each parked store that returns through the store-address pipe costs the
  core one issue cycle, and with three slots taken and an unparked store in
  stage 0 the port closes one store early.
- While a walk slot is kept for a waiting store half, a load that missed on a
  full table wakes on the free slot and replays until the store takes it,
  a few cycles per kept slot. The store's bound is checked by `unit_walk_keep`
  and by `top_sta_park_starve_<build>` (large and min), whose last 12 cycles
  from the walk's answer to the store's completion are the testbench's
  allowance, not a figure of the specification.
- Credits run one cycle behind the queue heads, and replay candidates are
  dropped for one cycle after a flush. A walk installs in the DTLB one cycle
  after its response, and its slot frees a cycle later.
- The DTLB ORs multiple hits together, which gives a wrong translation only if
  software changes a mapping without an invalidation. Address-and-ASID
  invalidations also remove global entries. A load that merged into a walk
  that finished before it slept can wait for a later walk on the same slot.
- At most two drain holds are open at a time (one in a build with two
  snoop-queue entries), and the node keeps at most `SNOOP_ENTRIES - 1` holds
  in all. A drain fetch that installs while no hold is free gets no hold, so
  the node's own installs or another node's snoop can take the line before
  the drain writes it, and that drain falls outside the progress bound. In the
  min build an open LR window takes the only hold. The store is not lost, and
  the LR window ends within `HOLD_CYCLES`, after which the drain's next fetch
  gets a hold.
- `top_held_line_lru_victim_min` reaches its case (a held drain line that
  the pseudo-LRU would evict when the next install of its set arrives) in 4
  of its 136 stimuli, because the window between the line's install and the
  drain's write is about three cycles wide. A timing change in the line pipe
  can leave the case unreached, and the test then fails.
- A drain or atomic pins its way for an Upgrade only once the miss unit has
  taken the request. `top_drain_refused_fill_<build>` (large and min) checks
  that refused drains do not keep a set closed to installs, but its bound (40
  times the fill term of the interface) catches a hang, not a slow case. The
  data cache's testbench refuses requests at random (`dcache_refuse_<build>`)
  and in directed cases, whose bound takes only the line-pipe terms of the
  fill wait and is loose by five cycles for every fill buffer beyond two.
- The cache refuses an Upgrade that would pin the last open way of its set
  from a count taken at P2, in which the answers of the drain in P3 and the
  atomic in P3 or P4 count as pins whether or not they are taken, so an
  Upgrade can be refused although it would have left a way open. In random
  traffic these refusals occur on the min build only; with four and eight
  ways only the directed cases of `dcache_<build>` and
  `top_multi_upgrade_pins_cross_<build>` reach them. The wait of a refused
  op is bounded by reasoning in the interface document, not measured.
- Pipe 1 shares pipe 0's bank read only when both loads have the same virtual
  word and set, so a pair split by a flush in stage 1 costs pipe 1 a replay.
  The set compare lies on the stage-1 path from the DTLB to the bank grant.
- Installs count every install in flight against the free write-back entries,
  which serializes installs when entries are few. The cache refuses installs
  on a whole busy set, serializes drains to one line, and updates pseudo-LRU
  on a hit one cycle late.
- Every bit of `o_cmpl`, `o_ptw_req_valid` and `o_ptw_req_vpn` is gated by
  `i_rst_n` after its register, and `o_rst_status` follows a low `i_rst_n`
  without one, so 137 output bits have a path from an input within the cycle
  (*Saltpan-LSU interface*, section Port timing). The snoop ready is decoded
  from registers of the snoop queue.
- Elaboration warns, at 19 places on each of the large and min builds, that
  a read of a store-queue array (or of the predictor's copy of it) can pass
  the end of its 56 or 12 entries, where a netlist gives any value. The tool
  names only the first read of each array in a module, and every read was
  gone through. Each index is a queue position kept in range by the pointer
  wrap, a one-hot pick, or a port index whose value is used only while its
  valid is high, and assertions check this in simulation. The store queue's
  read of the entry size, kind and age for the store-address pipe is checked
  only when the op reaches the queue. The warnings are not waived in the
  tool.
- `sp_dcache_lp_atomic.sv` and `sp_store_queue_head.sv` differ from the
  output of the RTL formatter (`verible-verilog-format --verify`). They were
  left as they are in this revision, because any change to the text of the
  RTL calls for the layouts, their proofs and the recorded equivalence proof
  of planted fault m035 to be run again.
- `sp_dcache_line_pipe.sv`, `sp_load_pipe.sv`, `sp_store_queue.sv`,
  `sp_miss_unit.sv` and `sp_sta_pipe.sv` are past 600 lines with comments and
  assertions (824, 655, 664, 623 and 621), and so are the top `sp_lsu.sv`
  (901, mostly the units' port connections) and the package (725, types).
  The line pipe holds about 670 lines without blank lines and comments,
  assertions included, since it gained the count of Upgrade pins, and is past
  the guide of 600 lines of logic. The next three hold 490 to 520 lines. The
  line pipe keeps its P0 choice, P1 entry and P4 writes, and splits further
  only with a stage type shared across modules.
- The single-node tests take an SC or AMO's commit point from a calibration
  run and assume the same timing in each trial of the flush sweeps. The core
  model allows `o_amo_busy` from the cycle after the op is ready at the retire
  pointer, because it cannot see the commit point.
- In random programs the core model lets any SC fail, since it cannot see
  evictions. Only the directed tests require an SC after its LR to succeed.
- The LSU relies on the L2 to serve each node's requests per line, so that a
  request waits only for an open transaction on its own line, and to answer
  a PutM without waiting for any transaction, only for the answer to a snoop
  of its line that it has sent to the same node (*L2 protocol*, section
  Normal operation). The LSU also requires that no PutAck for a line comes
  while a snoop of that line to the node is outstanding. An L2 that serves a
  node's requests strictly in order, or holds a PutM until its line's
  transaction closes, can deadlock two nodes through their write-back
  buffers, because an install waits for a free write-back entry.
  `top_multi_random_four_large_s202` and `_s215` are two seeds on which such
  an L2 deadlocks. Installs that never wait for a PutAck were not built.
- The second deadlock that the PutM rule removes, in which a PutM waits for
  its line's transaction while that transaction's requester waits for a
  write-back entry, is known only by reasoning. No test and no model run
  reaches it, because the message model has one fill buffer and one
  write-back entry per node. No test runs a node out of its 16 snoop ids, so
  the L2's wait for a free snoop id is never exercised, and a requester's own
  PutM ahead of its CompAck happens only in the scripted-node test and the
  model, never in runs of the RTL.
- The progress bound (*Saltpan-LSU interface*, section Forward progress)
  leaves out three waits: for a free write-back entry, for an install whose
  victim is held by another hold, and for GetS requests of other nodes taken
  ahead of the GetM. The contention tests check it only with the L2 model's
  fair service.
- The multi-node contention tests bound each node's progress only with the L2
  model serving requests in arrival order and its readies high, and with 40
  cycles for the core model to bring the next op to the retire pointer, which
  is the testbench's own figure.
- The litmus format has AMO swap and add only, and litmus SCs store
  constants. AMO min, max, and, or and xor are not judged by the checker,
  which needs unique written values.
- The testbench models of the ordering unit, and of the atomics unit's hold,
  reservation and busy, were written with those units, so they are not
  independent of them. Only the AMO ALU's reference is.
- Coverage leaves out the four-node runs and the litmus runs. The coverage
  tool never counts an `if` or `case` arm inside a function that ends in
  `return`, so such arms show as missed however often they run.
- The merged-stores bins count committed but undrained stores as cache bytes,
  and the `cg_commit` bins carry large counts in two-node runs that never
  sample them, for a reason not found.
- The axiomatic checker models no dependencies, so it is more permissive than
  RVWMO for code with them, and it judges only aligned doublewords with
  unique store values. The checker, its brute-force model and the litmus
  labels come from one reading of the model.
- The multi-node L2 model reports to the checker only dirty words that differ
  from its copy. The multi-node reset test uses a weaker check on shared words
  (initial value or a value the reset node stored).
- The litmus runner's initial cache states are only absent, shared, or owned
  through a store to another word of the line.
- The relaxed outcome of plain load buffering is never seen in the litmus
  runs of any build (4,120 runs of the case in the last multi-node soak),
  because a store drains only after it retires, which is after every older
  load has performed. Nor were MP with an ordered writer ("1 0"), S ("1 2"),
  SB with AMOs ("0 0 0 0") or several LR/SC outcomes with a failed SC, which
  the model allows. The litmus tests therefore show that forbidden outcomes
  do not occur, not that every allowed one can.
- Every test starts from the simulator's random initial state of one seed,
  except `top_multi_reset_seeds_<build>` (large and min), which runs one
  two-node test under 200 reset seeds.
- The program replays use the core model's PCs and issue timing, not the
  program's, and only the linked-list program misses and evicts much.
- The protocol models leave out load marks, two banks, the second load pipe
  and silent evictions at any time, because runs with them passed two million
  states without finishing.
- The protocol cases of a snoop passing a parked snoop and of the hold limit
  rest on their counterexample traces, because the size at which they appear
  did not finish its liveness proof with the rule on. The rule of no Get while
  a line is in the write-back buffer showed no error when switched off.
- The protocol models check liveness as "every part can become idle", and the
  progress bound only in its safety form.
- Registered outputs are checked against the reset rules from the cycle after
  the first reset edge, not in that first cycle, and stores never modify
  page-table entries in the testbench.
- The four-state checker looks at the top's ports only, not at internal
  control registers. The gate-level runs use the cell models without timing,
  on the large build only.
- Two planted faults survive and are waived by argument (a reset value that
  only lasts while every ready is low, and a default index that the miss unit
  never uses). An equivalence check of each against its unit alone did not
  prove it. One ended undecided, and the other found a difference only under
  inputs that the cache never sends.
- The drain hold's own module (`sp_dcache_lp_hold.sv`) has no planted-fault
  row. Rows m034 to m041 cover the snoop queue, the held-op selection, the
  acknowledge turns, the reservation, the parking and the predictor's
  clearing.
- The equivalence proof of planted fault m035 covers the min build only,
  and its line-pipe and miss-unit parts are joined by an argument, not by a
  proof. It takes about half an hour of CPU, so it runs outside CI
  (`make mutant-proof-m035`), and CI checks only that its record matches the
  sources. Any change to the RTL calls for running it again.
- A planted-fault row on a top-level build recompiles every generated group
  that its fault touches, and each group also holds forked tests, so a row
  compiles more than the changed logic alone.
- Load pipe 0's drop of an atomic result whose op the flush of that cycle
  removes is shown only by `top_lr_flush_sweep_<build>`. The four-node random
  run `top_multi_random_mixed_four_large` reaches the case but also passes without
  the drop.
- The formal harnesses' induction invariants read the units' internal
  registers, so renaming them breaks the proofs, which then fail. The
  store-queue proof has one load pipe and no liveness, and the drain proof
  follows one watched byte per line with 2 write-combine entries.
- `miss_sleep` allows at most 4 of 300 cycles of lost issue slots while a
  load waits for its fill. That bound is the testbench's, not a requirement.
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
