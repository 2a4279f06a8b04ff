# Saltpan-LSU

An out-of-order load-store unit for a weakly ordered multi-core application
processor, in synthesizable SystemVerilog. This revision has every feature of
release 1.0, passes all of its tests and meets timing after layout, but it is
not yet the release, because the equivalence check of the layout's netlist
against the RTL has no verdict (Known issues). It takes memory micro-ops
from the core's dispatch port, executes loads out of order with per-byte
forwarding from older stores, and keeps a 64 KiB non-blocking L1 data cache
coherent with the L2 as a MESI request node. One RTL gives a large build for
the big core and a small build for the efficiency cores. The repository holds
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

Software sees no register of the LSU, so no register header is shipped (see
the interface document, section "Software view"). The later work of the
requirements (a stride prefetcher, vector loads, a walk cache and in-LSU
walker, SECDED on the data arrays and a total-store-order mode) is not in this
release.

## Builds

| Build | Load pipes | LQ | SQ | Fill buffers | L1 | Ways | WC | WB | Snoop queue |
|---|---|---|---|---|---|---|---|---|---|
| large | 2 | 72 | 56 | 16 | 64 KiB | 4 | 8 | 4 | 4 |
| small | 1 | 24 | 16 | 8 | 32 KiB | 4 | 4 | 2 | 4 |
| min | 1 | 16 | 12 | 4 | 16 KiB | 2 | 2 | 2 | 2 |
| max | 2 | 96 | 64 | 16 | 64 KiB | 8 | 8 | 4 | 8 |

Every build has four barrier entries and a `HOLD_CYCLES` of 64. `make lint`,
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
per-instruction register log (`dv/replay/README.rst`).

Outside CI: `make synth` synthesizes the large build and prints its timing by
unit, `make pnr` lays it out and prints the layout figures, `make pnr-gds`
merges the layout's GDS, `make pnr-equiv` compares the routed netlist with
the RTL and `make unit-equiv` each unit's own netlist with its RTL,
`make gls` runs the top-level testbench on the synthesized netlist in the
four-state simulator, `make mutant-proofs` runs the
equivalence proofs of surviving planted faults, and `make model` runs the
protocol model checks (they need the rumur package). Which tool runs each
step, and the tool versions, are in [tools/README.rst](tools/README.rst).

## Measured results

Each target figure is printed by the named test on a `TARGET` line, and
`make test` runs them all. The figures below are those of the last whole run,
on the RTL of this revision.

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

Other checks, as run by CI:

| Check | Result | Target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, four builds and the shared modules | clean on this revision | `make lint` |
| Elaboration by the synthesis tool's lint, four builds | no latch, loop, undriven or multiply driven net on this revision, with the warnings under Known issues | `make elab` |
| Unit, top-level, multi-node, litmus and replay tests, four builds | 500 tests in the last whole run, all passed, and `dv/known_failures.txt` is empty | `make test` |
| Axiomatic checker against labelled executions, every litmus outcome and a brute-force model | all answers as labelled | `make test` (`axiom_selftest`) |
| Line and branch coverage of the RTL, four builds, top-level and two-node tests | large 99.2% of lines and 97.1% of branches, small 99.2% and 96.7%, min 99.2% and 96.9%, max 99.2% and 97.0%, after the exclusions of `dv/coverage/exclusions.txt`, each with its reason (target 90% of each) | `make coverage` |
| Cover points of the test plan (seven, for the requirements' corner cases and the hold window) | every point hit | `make coverage` (`coverage_points`) |
| Covergroup bins of the interface rules (ordering class, fence sets, snoops, full tables, split halves, merged stores, atomics) | 178 of 179 hit on the four builds together; the one left (`lr_x_refused`) is listed with its reason in `dv/coverage/README.rst` | `make coverage` (`coverage_bins`) |
| Forwarding selection, 4-entry store queue | proved by k-induction at depth 3 | `make formal` |
| Same-line drain order, release order, nothing lost or duplicated, 2 write-combine entries | proved by k-induction at depth 3 | `make formal` |
| Planted faults of the eleven units (deliberate test bugs, each in a copy) | 37 rows in the last whole run: 34 caught, two survivors waived with their reasons (`dv/mutants/waived.txt`), and m035 proved equal on the min build, in three parts joined by an argument, by the equivalence proof recorded for this RTL (`dv/mutants/README.rst`, section Recording a proof). Rows m034 to m041 are drawn from the snoop queue, the held-op selection, the acknowledge turns, the reservation and the store-address parking | `make mutants` |
| Four-state runs of the top-level testbench, large and min builds | 131 of 131 passed in the last whole run. Both strict reset runs passed, with every output known after reset, zero cause and tval on results without a fault, and zero payloads while their valid is low | `make sim4` |

Outside CI:

| Check | Result | Target |
|---|---|---|
| Protocol model checks | nine runs with no error (the largest 845,983 states, the longest 249 s), and each of the 21 counterexamples reproduced with its rule switched off | `make model` |
| Gate-level runs of the large build's synthesized netlist, from unknown values | all three passed on the RTL of this revision (`target_lat4`, `random` with seed 1, and `reset_mid` with every output checked known after reset and the strict value checks) | `make gls` |
| Equivalence of each unit's own netlist with its RTL, large build | all 13 units proved on the RTL of this revision. The predictor needed a wall budget of 2,400 s and the store queue 7 GB, above the 1,200 s and 4 GB with which the other eleven were proved. The store queue was also proved in six parts. The top's glue logic between the units is not compared | `make unit-equiv` |
| Equivalence of the layout's routed netlist with the RTL | undecided, see Known issues | `make pnr-equiv` |
| Soak of the single-node random tests (`random`, `random_xlate`, `random_hot`, `random_atomic`, `random_ord`, `mdp_flush_storm`) on the RTL before the last two data-cache changes, seeds 11 to 140 on the large and min builds and 11 to 60 on the small and max builds, each from the simulator seed equal to its test seed | 2,160 runs of 71.0 million cycles in all, 2,134 passed. The 26 failures were assertions: `a_shared_word` on two `random_xlate` seeds of the large build, a fault of the shared bank read that is fixed in this revision (both seeds are now tests), and the store-data block's index assertion before the first reset edge under four initial states, which is removed (two of them are now tests) | the simulator builds of `make test`, run by hand with other seeds |
| Soak of the multi-node tests on the same RTL, seeds 11 to 45, large and min builds with two and four nodes (15 tests, the litmus files and the atomic litmus files) | 1,595 runs, all passed. 149 runs that stopped before the first reset edge on the index assertion above were run again from reset seed 1 | the simulator builds of `make test`, run by hand with other seeds |

Synthesis of the large build (outside CI), at 2.6 ns against the slow corner
with the SRAM macros as black boxes, on the RTL of this revision. The figures
are those of the synthesis step of `make pnr`, which runs the script of
`make synth` and prints the same summary.

| Figure | Result | Target |
|---|---|---|
| Cells | 488,122, of which 81,915 registers (93,856 um2) | `make synth` |
| Clock by the synthesis tool's layout estimate | met with 49 ps to spare | `make synth` |
| Worst setup slack per endpoint, before any repair | -404 ps (store queue), -378 ps (load queue), -317 ps (store-address pipe), -244 ps (predictor), -219 ps (load pipe 0), -185 ps (load pipe 1), -143 ps (data cache), -96 ps (DTLB), -41 ps (store drain), +20 ps (dispatch), +63 ps (miss unit), +103 ps (atomics), +297 ps (ordering unit) | `make synth` |

The predictor's training reads the store-set table through the ports of the
last two dispatch slots, in the cycle after the violation, rather than through
two read ports of its own. Its cells before and after, with the
predictor kept as a module of its own (`make synth SYNTH_UNITS=sp_mdp`, large
build, same RTL otherwise):

| RTL | Predictor cells | Whole design | Layout estimate | Predictor's worst endpoint before repair |
|---|---|---|---|---|
| Six read ports (four for dispatch, two for training) | 64,513 | 476,732 | met with 79 ps to spare | -14.7 ps |
| Four read ports, training through slots 2 and 3 | 63,868 | 473,709 | met with 48 ps to spare | -83.9 ps |

The predictor lost 645 cells (1.0%). That is less than the synthesis tool's
own spread between runs of slightly different text (about 2%), and far from
the 7,000 or so that two of six ports would save if the ports were a third of
the predictor. The slack figures move by as much between such runs (the flat
netlist above puts the predictor at -100 ps), so the change of the worst
predictor endpoint from -14.7 to -83.9 ps is not measured as the cost of the
port multiplexer alone.

Layout of the large build (outside CI), on the RTL of this revision, at
2.6 ns on ASAP7 in the stock OpenROAD flow, with the 76 SRAM macros (64 data
tiles of 128x64, 12 tag arrays of 256x32) placed by the flow's macro placer
with a 2 um halo. Hold and setup repair both work to a margin of 100 ps
(`syn/config.mk`). Setup is timed at the slow corner (WC) and hold at the fast
one (BC), after routing and extraction. The port delays are taken from a
virtual clock with 300 ps of source latency, which stands for the clock tree
of the registers beyond the ports (`syn/boundary.tcl`). Setup and hold are
both met. The run took 26 minutes with three threads beside a CI run, and
the router peaked at 9.3 GB.

| Figure | Result | Target |
|---|---|---|
| Setup at WC, after route | worst slack +25.4 ps, total negative slack 0.0 ps over 0 endpoints | `make pnr` |
| Hold at BC, after route | worst slack +13.3 ps, total negative slack 0.0 ps over 0 endpoints | `make pnr` |
| Hold buffers | 115,235 after clock-tree synthesis and 128,223 after global routing | `make pnr` |
| Core | 211,028 um2 (die 214,892 um2) | `make pnr` |
| Cells and macros | 122,191 um2, 58% of the core | `make pnr` |
| Standard cells, macros | 821,668 cells, 76 macros (27,327 um2) | `make pnr` |
| Nets routed, router DRC violations | 811,687 nets, 0 violations | `make pnr` |
| Power, the flow's default activity | 151.0 mW at WC, 189.0 mW at BC | `make pnr` |
| Clock tree | latency 360.9 to 442.7 ps, setup skew 71.4 ps at WC, latency 226.2 to 273.1 ps, hold skew -42.6 ps at BC, 2,948 clock buffers | `make pnr` |

### CI run time

The last whole `bash .ci/run` was made in a clean clone of this revision's
RTL, tests and scripts, on this eight-core machine, while an equivalence run
(four threads) took cores beside it. It passed, and took 23 minutes from
start to end, of which `make ci` took 1,385 s with 9,054 s of CPU in its jobs.
The job pool peaked at 6.1 GB of resident memory. Its stage table, as
`make ci` prints it from the `.time` files of every build, test, stage and
row:

| Stage | Jobs | Wall clock (s) | CPU (s) |
|---|---|---|---|
| Lint | 1 | 32 | 30 |
| Elaboration | 1 | 3 | 1 |
| Proofs | 1 | 125 | 192 |
| Simulator builds | 36 | 826 | 4,483 |
| Test runs | 500 | 502 | 2,682 |
| Planted-fault rows | 37 | 661 | 963 |
| Coverage | 1 | 3 | 10 |
| Four-state runs | 1 | 104 | 690 |
| All jobs | 578 | 1,385 | 9,054 |

The stages before coverage overlap in one job pool, so their wall clocks add
up to more than the whole. Coverage and then the four-state runs follow the
pool. Simulator builds go through the compiler cache, which a clean clone
starts empty. Each top-level and multi-node test is forked from the
testbench's dispatch task, so that the simulator gives it a C++ function of
its own, and the testbench compiles take their slots from make's job pool.

## Known issues

Each line is a test that fails, a target not met, a check not built or not
run, or a weakness found by a test, a probe, a review or by reading the
design.

No test fails in the last whole run, and no target is missed.

Not built or not run:
- The equivalence of the layout's netlists with the RTL has no verdict, so
  the sign-off that the requirements ask of `make pnr` is not complete. On
  the layout of this revision, `make pnr-equiv PNR_EQ_WALL=3700 PNR_EQ_RSS=10`
  (the routed netlist against the RTL) ended undecided when its wall budget
  ran out after 3,630 s, at 7.6 GB, with no relation found between the registers. On the layout of the RTL before the two
  last changes to the data cache (the Upgrade pin and the shared bank read),
  the same check with `PNR_EQ_WALL=5400` ended undecided after 5,400 s, at
  7.5 GB and with no compare point decided, because the tool ran short while
  it read the synthesis hints. On the min build, laid out from that earlier
  RTL with the same settings, four runs of `make pnr-equiv BUILD=min` (routed
  and synthesized netlists, with and without the reset named, up to 3,600 s
  each) ended undecided, because the tool found no relation between the
  registers. Unit by unit, with each unit synthesized on its own
  (`make unit-equiv`), all 13 units are proved on the RTL of this revision:
  the data cache after the last change, the other twelve units on RTL that
  is unchanged for them since (the store queue's only change since is an
  assertion). The predictor needed a wall budget of 2,400 s and the store
  queue 7 GB. That check compares netlists other than the layout's flat one
  and leaves the top's glue logic out (`tools/README.rst`).
- The merged GDS (`make pnr-gds`) was written for the layouts of the earlier
  RTL named above, with the SRAM macro cells empty because the platform has
  no GDS of them. No DRC or LVS was run on it, and it was not made for the
  layout of this revision.
- The concurrent forms of the formal properties run in the two-state
  simulator only (`make formal-sim-<name>`), not in the four-state one.

Weaknesses of the layout and timing:
- The 300 ps source latency of the ports' virtual clock is our assumption
  about the registers beyond the ports, a little below our own tree's
  insertion delay at WC, and not a figure of the requirements.
- Hold and setup repair both work to a margin of 100 ps, because the clock
  tree times about 80 ps faster after extraction than on estimated wires and
  the port paths take that in full against the fixed virtual clock. The
  margins cover the gap rather than remove it. They put over a hundred
  thousand hold buffers into the layout, the hold repair after the clock
  tree stops at the router's buffer cap short of its margin, and the router
  peaks at about 9.3 GB.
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
  data cache's own testbench takes every ownership request, so the refusal
  is reached only in top-level runs.
- Pipe 1 shares pipe 0's bank read only when both loads have the same virtual
  word and set, so a pair split by a flush in stage 1 costs pipe 1 a replay.
  The set compare lies on the stage-1 path from the DTLB to the bank grant.
- Installs count every install in flight against the free write-back entries,
  which serializes installs when entries are few. The cache refuses installs
  on a whole busy set, serializes drains to one line, and updates pseudo-LRU
  on a hit one cycle late.
- `o_cmpl[j].valid` and `o_ptw_req_valid` are ANDed with `i_rst_n` after
  their registers, so each is a combinational path from an input to an output
  that the port timing must cover. Every ready and credit comes straight from
  a register.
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
- `sp_dcache_line_pipe.sv`, `sp_load_pipe.sv`, `sp_store_queue.sv`,
  `sp_miss_unit.sv` and `sp_sta_pipe.sv` are past 600 lines with comments and
  assertions (718, 655, 664, 623 and 621). The first four have been split once
  and hold 470 to 570 lines without blank lines, comments and assertions. The
  line pipe keeps its P0 choice, P1 entry and P4 writes, and splits further
  only with a stage type shared across modules.
- The single-node tests take an SC or AMO's commit point from a calibration
  run and assume the same timing in each trial of the flush sweeps. The core
  model allows `o_amo_busy` from the cycle after the op is ready at the retire
  pointer, because it cannot see the commit point.
- In random programs the core model lets any SC fail, since it cannot see
  evictions. Only the directed tests require an SC after its LR to succeed.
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
  runs of any build (up to 700 runs of the case in the multi-node soak),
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
- Each planted-fault copy of a top-level build now compiles larger groups of
  generated code, because a fault falls into groups that also hold forked
  tests, so a row costs a little more than before the tests were forked.
- The fix of a flushed LR's writeback (load pipe 0 now drops an atomic result
  whose op the flush of that cycle removes) is shown only by the directed
  test `top_lr_flush_sweep_<build>`. The four-node random run that had shown
  the fault passed both before and after the fix when run again.
- The formal harnesses' induction invariants read the units' internal
  registers, so renaming them breaks the proofs, which then fail. The
  store-queue proof has one load pipe and no liveness, and the drain proof
  follows one watched byte per line with 2 write-combine entries.
- `miss_sleep` allows at most 4 of 300 cycles of lost issue slots while a
  load waits for its fill. That bound is the testbench's, not a requirement.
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
