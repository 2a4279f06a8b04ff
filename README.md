# Saltpan-LSU

Saltpan-LSU is an out-of-order load-store unit for a weakly ordered
multi-core application processor, in synthesizable SystemVerilog. It takes
memory micro-ops from the core's dispatch port, executes loads out of order
with per-byte forwarding from older stores, and keeps a 64 KiB non-blocking
L1 data cache coherent with the L2 as a MESI request node. One RTL gives a
large build for the big core and a small build for the efficiency cores.

This is release 1.0 with a stride prefetcher added. Release 1.0 has every
feature that the requirements ask for and meets every target of the
requirements in the tests. Both builds of this RTL, with a load and an
input transition on every port, were laid out at 2.6 ns on ASAP7 with no
negative slack and no router DRC violation, and each routed netlist was
proved equal to the RTL unit by unit (the large build's load queue and store
queue part by part). The synthesized netlists of both builds pass the
gate-level runs (*Saltpan-LSU layout*). Loads leave the last free fill
buffer to the drain and the atomics unit, so an atomic at the retire pointer
meets the progress bound's own term however many younger loads miss.
*Saltpan-LSU known issues* lists what is open.

The repository holds the RTL with its file lists (`rtl/`), the testbenches,
models and test inputs (`dv/`, `model/`), the documents (`doc/`), the timing
constraints and layout settings (`syn/`) and the tool scripts (`tools/`).

```
 core: dispatch, issue, store data, retire pointer, flush
   |                                               [prefetcher]
   v                                                    | probes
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

- Up to four memory micro-ops a cycle into a load queue of 16 to 96 entries
  and a store queue of 12 to 64, with flush by age.
- One or two load pipes and a store-address pipe, with accesses that cross an
  8-byte boundary split into two halves.
- A 48-entry DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs and four walks in
  flight.
- Out-of-order replay, per-byte forwarding from any number of older stores,
  and an ordering-violation search when a store address resolves.
- A 16 to 64 KiB, 2 to 8-way L1 in ASAP7 SRAM macros with eight banks, 4 to
  16 fill buffers, a write-back buffer and a snoop queue, as a MESI request
  node of the L2.
- A coalescing store drain in same-address and release order, acquire,
  release and fence ordering, and a store-set dependence predictor.
- LR, SC and AMO in L1 under unique ownership with a bounded hold window, in a
  weak, other-multi-copy-atomic memory model like RVWMO
  (*Saltpan-LSU memory model*).
- A stride prefetcher: a table of strides by load PC, a frontier up to
  `PF_DEPTH` steps ahead of each stream, probes that use only idle load-pipe
  slots, walks of their own while two walk slots are free, and a budget of
  fill buffers, with an enable input and two event outputs for the core's
  performance counters (*Saltpan-LSU interface*, section Stride prefetcher).

*Saltpan-LSU design* describes each unit. Software sees no register of the
LSU, so no register header is shipped (*Saltpan-LSU interface*, section
Software view). The rest of the later work of the requirements (vector
loads, a walk cache and in-LSU walker, SECDED on the data arrays and a
total-store-order mode) is not built.

## Builds

| Build | Load pipes | LQ | SQ | Fill buffers | L1 | Ways | WC | WB | Snoop queue |
|---|---|---|---|---|---|---|---|---|---|
| large | 2 | 72 | 56 | 16 | 64 KiB | 4 | 8 | 4 | 4 |
| small | 1 | 24 | 16 | 8 | 32 KiB | 4 | 4 | 2 | 4 |
| min | 1 | 16 | 12 | 4 | 16 KiB | 2 | 2 | 2 | 2 |
| max | 2 | 96 | 64 | 16 | 64 KiB | 8 | 8 | 4 | 8 |

| Build | `PF_ENTRIES` | `PF_DEPTH` | `PF_FB_MAX` | `PF_FB_FREE` | `PF_QUEUE` |
|---|---|---|---|---|---|
| large | 16 | 8 | 8 | 2 | 4 |
| small | 8 | 4 | 4 | 1 | 2 |
| min | 4 | 2 | 1 | 1 | 2 |
| max | 32 | 16 | 8 | 2 | 8 |

Every build runs with the prefetcher enabled. The min and max builds are the smallest and largest legal corners. Every
build has four barrier entries and a `HOLD_CYCLES` of 64. `make lint`,
`make test` and `make elab` run every build, and `BUILD=` selects one where a
target takes a single build.

## Running

CI installs what it needs (`.ci/run`) and then runs `make -j$(nproc) ci`. It
runs lint, the tests, elaboration, the formal proofs and the planted faults
in one job pool, then merges the coverage of the test runs, and last runs the
top-level testbench in the four-state simulator. Each stage is a target of
its own (`make lint`, `test`, `elab`, `formal`, `mutants`, `coverage`,
`sim4`), and `make run-<test>` runs one test. `build/results` keeps a log,
an exit code and the times of every test and simulator build, and
`.ci/times` prints the table of stage times below.

Outside CI, `make synth` synthesizes a build, `make pnr` lays it out,
`make pnr-equiv-units` proves its routed netlist unit by unit,
`make rtl-equiv OLD=<revision> UNITS="<unit> ..."` proves units of the working
tree equal to the same units at an earlier revision, `make gls`
runs the testbench on the synthesized netlist and `make model` runs the
protocol model checks (*Saltpan-LSU layout*, *L2 protocol*). Which tool
runs each step, and its version, is given in *Tools*
([tools/README.rst](tools/README.rst)).

The program replays need the Debian packages `gcc-riscv64-unknown-elf` and
`qemu-user`. Spike, the usual source of independent load values, is not
packaged for Debian, so the nearest packaged ISA simulator, the user-mode
emulator `qemu-riscv64`, stands in for it (*RV64 program replays*). Every
test input is written by the project (`dv/tests/cases/`), so there is no
`dv/tests/fixtures/`. `make tools-check` lists the tools that the checks need.

## Measured results

The figures come from the last whole CI run and the last layouts and proofs
of this RTL, except where a row says otherwise. Each target test prints its
figure on a `TARGET` line.

| Target | Requirement | Measured | Test (`make run-<test>`) |
|---|---|---|---|
| Load-to-use, aligned L1 and TLB hit | 4 cycles | 4 cycles on every build (48 loads each) | `top_target_lat4_<build>` |
| Load-to-use, bytes from older stores (merges of one to four stores) | 5 cycles | 5 cycles on every build (24 loads each) | `top_target_lat5_<build>` |
| Large build, 10,000 cycles of random hits with 10% bank conflicts | 90% of two loads and one store a cycle | 1.888 loads and 0.943 stores a cycle (94.4% and 94.3%) | `top_target_throughput_large` |
| Ordering-violation flushes, 10% of loads aliasing an older store whose address is late | under 2 per 1,000 loads | 0.36 per 1,000 on the large build (70 flushes in 193,491 loads). The small, min and max builds give 0.69, 0.62 and 0.48 | `top_target_mdp_<build>` |
| Prefetch: one stream of 2,000 loads, cold TLB over 4 KiB pages, L2 at 30 cycles, walker at 20 | 90% of the loads after the first 16 served by the L1 or a prefetch | large: +8 100%, +24 100%, +64 99.5%, +192 98.9%, -64 99.4%. small: 100% at every stride | `top_pf_stream_<stride>_<build>` |
| Prefetch: 40 loads at +4 KiB, translations in the TLB | as above | large 100% (24 of 24), small 100% | `top_pf_stream_4k_<build>` |
| Prefetch: second sweep over a buffer twice the L1's size | as above | large 100%, small 100% | `top_pf_sweep2_<build>` |
| Prefetch: random addresses from many PCs | prefetch fills under 2% of the loads | no prefetch fill in 3,000 loads on every build | `top_pf_random_<build>` |

The prefetch targets are the plan's, held on the large and small builds. The
min build (one prefetch fill buffer) reaches about 70% on the +64, +192 and
-64 streams and 67% at +4 KiB, and the max build 83% at +4 KiB, which the tests report
without a target. With the prefetcher disabled every stream misses on every
new line (`top_pf_off_<build>`). The release targets above are measured with
the prefetcher enabled.

| Check | Result | Make target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, four builds and the shared modules | clean | `make lint` |
| Elaboration by the synthesis tool's lint, four builds | no latch, loop, undriven or multiply driven net, with the warnings listed in *Saltpan-LSU known issues* | `make elab` |
| Unit, top-level, multi-node, litmus and replay tests, four builds | 730 tests, four of them listed known failures, in the last whole CI run of this RTL (below) | `make test` |
| Axiomatic checker against labelled executions, every litmus outcome and a brute-force model | all answers as labelled | `make test` (`axiom_selftest`) |
| Line and branch coverage of the RTL, four builds, top-level and two-node tests | large 98.3% of lines and 93.8% of branches, small 97.4% and 92.6%, min 97.4% and 92.9%, max 98.3% and 93.8%, after the exclusions of `dv/coverage/exclusions.txt`, each with its reason (target 90% of each) | `make coverage` |
| Cover points of the test plan (seven, for the requirements' corner cases and the hold window) | every point hit | `make coverage` (`coverage_points`) |
| Covergroup bins of the interface rules (ordering class, fence sets, snoops, full tables, split halves, merged stores, atomics, prefetcher) | 185 of 186 hit on the four builds together. The one left (`lr_x_refused`) is listed with its reason in *Coverage* | `make coverage` (`coverage_bins`) |
| Forwarding selection, 4-entry store queue | proved by k-induction at depth 3 | `make formal` |
| Same-line drain order, release order, nothing lost or duplicated, 2 write-combine entries | proved by k-induction at depth 3 | `make formal` |
| Planted faults of the twelve units (deliberate test bugs, each in a copy) | 49 rows. In the last whole CI run of this RTL, 46 were caught, two survivors waived with their reasons (`dv/mutants/waived.txt`), and m035 survived with its proof of equality on the min build for these sources, in three parts joined by an argument (*Mutants*, section Recording a proof) | `make mutants` |
| Four-state runs of the top-level testbench on the large and min builds, and of the two formal harnesses | 133 of 133 passed, with every output known after reset, zero cause and tval on results without a fault, and zero payloads while their valid is low | `make sim4` |

The last whole `bash .ci/run`, in a fresh clone of this work on the
eight-core machine, passed in 1,975 s with 14,995 s of CPU in its jobs and a
pool peak of 6,836 MiB: 726 tests passed and the four listed known failures
failed as listed, 46 planted-fault rows were caught, two waived and one
proved equal, and the coverage and four-state stages passed. Nothing else
ran on the machine for most of its time. The stages before coverage share
one job pool, so their wall clocks overlap.

| Stage | Jobs | Wall clock (s) | CPU (s) |
|---|---|---|---|
| Lint | 1 | 14 | 33 |
| Elaboration | 1 | 2 | 2 |
| Proofs | 1 | 127 | 198 |
| Simulator builds | 42 | 1,210 | 6,506 |
| Test runs | 730 | 956 | 4,991 |
| Planted-fault rows | 49 | 1,140 | 2,415 |
| Coverage | 1 | 4 | 17 |
| Four-state runs | 1 | 110 | 829 |
| All jobs | 826 | 1,972 | 14,995 |

Outside CI:

| Check | Result | Make target |
|---|---|---|
| Layout of the large build at 2.6 ns, with a load and an input transition on every port, the load queue's and store queue's parts kept | setup at WC +78.9 ps, hold at BC +7.4 ps (hold at WC +42.5 ps, setup at BC +632.8 ps), no failing endpoint, 663,791 nets routed with 0 router DRC violations, 675,371 cells, 151.0 mW at WC, every unit and part keeping its borders | `make pnr BUILD=large` on commit 62a2dd3 |
| Layout of the small build at 2.6 ns | setup at WC +157.0 ps, hold at BC +22.6 ps (hold at WC +35.2 ps, setup at BC +622.1 ps), no failing endpoint, 441,262 nets routed with 0 router DRC violations, 448,741 cells, 84.6 mW at WC, every unit keeping its borders | `make pnr BUILD=small` on commit 62a2dd3 |
| Routed netlists against the RTL, unit by unit | large build: all 25 jobs proved (13 units, the load queue's four parts and the store queue's six part instances with the rest of each unit, and the top's logic), 654,902 cells, the store queue's data part with the stages of its own synthesis after the layout's left it undecided. Small build: all 14 jobs proved (13 units and the top's logic), 436,560 cells. Both on commit 62a2dd3 | `make pnr-equiv-units` |
| Gate-level runs of the synthesized netlists from unknown values (`target_lat4`, `random`, `reset_mid` with every output checked known) | large 3 of 3 passed, small 3 of 3 passed, on commit 62a2dd3 | `make gls`, `make gls GLS_BUILD=small` |
| Protocol model checks | on the present line-pipe model: eleven runs with no error (the largest 1,105,925 states), `line_pipe_three_ways` stopped at its 300 s time-out on a loaded machine, the removal runs of the group order and of held drains ahead of installs end with their error, and `line_pipe_no_held_victim` no longer finds its error, which fails `make model` (*Saltpan-LSU known issues*) | `make model` |
| Soak of this RTL (commit 62a2dd3): single-node `random` on the min, large and small builds, `random_atomic` on the min and large builds, `random_ord`, `thrash_load` and `thrash_store` on the min build, and the two-node `random`, `amo_contend`, `store_line` and `lr_sc_contend` on the min build, `amo_contend` on the large build and `snoop_starve_store` on both, seeds from 7000 | 384 runs of 11.3 million cycles, all passed | `make soak-top`, `make soak-multi` with `TB_COVERAGE=0` |
| Soak of the RTL before the present line-pipe order, with the prefetcher enabled: the two-node tests on the large and min builds (random and its three forms, `hot_word`, `amo_contend`, `lr_sc_contend`, `store_line`, the snoop starvation, fill order, snoop set, flood, queue and stream tests, `held_snoop_pass`, litmus and atomic litmus), and the single-node random tests on the large, min and small builds, seeds from 6000 | 3,130 runs, 3,116 passed (88.3 million cycles in the passing runs). The 14 failures are all `snoop_starve_store` on the large build, 14 of its 32 seeds, which hang (*Saltpan-LSU known issues*); two of them are in the test list as known failures. All 14 litmus runs allowed by the checker | `make soak-multi`, `make soak-top` with `TB_COVERAGE=0` |
| Soak of the single-node random tests (`random`, `random_xlate`, `random_hot`, `random_atomic`, `random_ord`, `mdp_flush_storm`) on the large, small and min builds, seeds 300 to 689 each | 7,020 runs of 239.4 million cycles, all passed | the simulator builds of `make test` (`TB_COVERAGE=0`), run as `Vtb_top +test=<test> +seed=<N> +verilator+rand+reset+2 +verilator+seed+<N>` |
| Soak of the multi-node tests on the large and min builds with two and four nodes and the small build with two (random, `hot_word`, the contention and progress-bound tests, the directed tests, and the litmus and atomic litmus files), seeds from 300 upward | 25,797 runs of 89.0 million cycles, 25,791 passed. The six that failed are the known failures. No watchdog, timeout, assertion, reference-model or checker failure, and all 83 litmus runs allowed by the checker | the same simulator builds, run with other seeds |
| Soak of 30 single-node and multi-node tests on the large, small and min builds and the two-node large and min builds, seeds 2000 to 2093 | 2,820 runs of 78.9 million cycles, all passed | the same simulator builds, run with other seeds |
| Soak of the previous RTL (before the head load's keeps and the split-load search): the single-node random tests on the four builds, seeds 5000 upward, and the multi-node random and litmus tests on the large and min builds with two and four nodes | 4,722 runs, 4,721 passed. `random_xlate` on the max build, seed 5038, failed: the core model took a flush of a faulting SC at the retire pointer, before its fault's writeback, for a cancel that clears the reservation, and then judged a later SC's success wrong. The design keeps the reservation, as the interface asks, and the core model now does too. The seed is in the test list | `make soak-top`, `make soak-multi` |

Every register now takes its next value from a `_nxt` signal. Each unit that
this changed was proved equal to the same unit before the change, by
synthesis of the new RTL and the equivalence checker against the old RTL
(`make rtl-equiv`), with the build's parameters:

| Unit | Large build | Min build |
|---|---|---|
| Load pipes (each instance), DTLB, the top's own logic | proved | not run |
| Store-address pipe, store queue, load queue, ordering unit, atomics unit, predictor | proved | proved |
| Miss unit (its own change, and the shared arbiter's) | proved | proved |
| Data cache (its own change) | proved | not run |
| Data cache (the shared RAM wrapper's change) | proved | proved |

The FIFO, arbiter and RAM wrapper were also proved alone at several sizes.
Dispatch, the store drain and the rest of the atomics unit already had the
form and did not change. A planted one-line change gave a difference in each
kind of run, so the proofs can fail.

*Saltpan-LSU layout* gives every layout and proof figure, and the synthesis,
gate-level and unit netlist results. The first soak row is of this RTL,
the second of the RTL before the present line-pipe order. The next three ran
on the RTL of release 1.0, before the prefetcher and the
present line-pipe and install order, and the last on the RTL before the head
load's keeps, each with the simulator seed equal to the test seed.

## Known issues

*Saltpan-LSU known issues* lists the failing tests, the checks not built or
not run, and the known weaknesses of the design, the layout and the
verification, each with its reason. Four tests fail and are listed in
`dv/known_failures.txt`, none of them by a hang or a wrong value. They look
for a held op that installs of its set keep waiting until its hold ends,
which the present order no longer lets happen, so they do not reach their
case.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, rules and outcomes where requests meet
- [doc/layout.rst](doc/layout.rst): layout, timing, equivalence proofs and their results
- [doc/known_issues.rst](doc/known_issues.rst): failing tests, checks not run and weaknesses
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
