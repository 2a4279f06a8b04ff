# Saltpan-LSU

An out-of-order load-store unit for a weakly ordered multi-core application
processor, in synthesizable SystemVerilog. It takes memory micro-ops from the
core's dispatch port, executes loads out of order with per-byte forwarding from
older stores, and keeps a 64 KiB non-blocking L1 data cache coherent with the
L2 as a MESI request node. One RTL gives a large build for the big core and a
small build for the efficiency cores.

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
                                                                     +-----------+
                                       L2 request, response, snoop <-->| miss unit |
                                       and acknowledge channels      +-----------+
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
  invalidation that discards its walk is followed.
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
- A store drain that coalesces committed stores into write-combine entries,
  two stores a cycle, keeping same-address order. A release store drains
  after every older store, and younger stores wait behind it. A line fetched
  for a drain holds snoops from its install until the drain has written it,
  for at most `HOLD_CYCLES`, and the held drain goes ahead of snoops, so a
  contended store drains within the bound that the interface document gives
  under Forward progress.
- Snoops (SnpShared, SnpUnique) answered from the cache through the line pipe
  or from the write-back buffer, with stale-PutM handling and Upgrades that
  accept Data after losing their copy.
- Marks on loads whose line a snoop or an eviction takes away, and
  re-execution of marked loads for same-address order, acquire loads and
  fences with R in their successor set, all through the violation port.
- A barrier table of 2 to 8 fences with a registered credit, counters of
  older unperformed loads, uncommitted and undrained stores, and RCsc acquire
  loads held behind undrained RCsc release stores.
- A store-set dependence predictor: a 1,024-entry table with four read ports,
  last-store table, training on violations and clearing every 65,536 cycles.
- LR, SC and AMO (swap, add, xor, and, or, min, max, minu, maxu on words and
  doublewords) performed at the retire pointer in the line pipe under unique
  ownership, with a reservation monitor, a hold window of `HOLD_CYCLES`
  (64 by default) that keeps snoops to the reserved line waiting, a
  commit point that a flush can still cancel, and `o_amo_busy` after it.

## Builds

| Build | Load pipes | LQ | SQ | Fill buffers | L1 | Ways | WC | WB |
|---|---|---|---|---|---|---|---|---|
| large | 2 | 72 | 56 | 16 | 64 KiB | 4 | 8 | 4 |
| small | 1 | 24 | 16 | 8 | 32 KiB | 4 | 4 | 2 |
| min | 1 | 16 | 12 | 4 | 16 KiB | 2 | 2 | 2 |
| max | 2 | 96 | 64 | 16 | 64 KiB | 8 | 8 | 4 |

`make lint`, `make test` and `make elab` run every build. `BUILD=` selects one
where a target takes a single build.

## Running

The test command, which CI runs after installing what it needs:

```
make -j$(nproc) lint test elab formal
make -j$(nproc) coverage
make mutants
```

`make formal` runs the SymbiYosys proofs, `make coverage` measures line and
branch coverage and the cover points (`dv/coverage/README.rst`), and
`make mutants` runs the planted faults of every unit against the test named
in its row of `dv/mutants/table.tsv`.

The program replays need the Debian packages `gcc-riscv64-unknown-elf` and
`qemu-user`, which the CI script installs. The requirements name Spike with
its commit log as the source of independent load values; Spike is not
packaged for Debian here, so the nearest served ISA simulator, the user-mode
emulator `qemu-riscv64`, stands in for it with a per-instruction register log
(`dv/replay/README.rst`).

Outside CI: `make synth` synthesizes the large build and prints its timing by
unit, `make pnr` lays it out and prints the layout figures, `make pnr-equiv`
compares the routed netlist with the RTL, `make sim4` runs the top-level
testbench in the four-state simulator, `make gls` runs it on the synthesized
netlist, and `make model` runs the protocol model checks (they need the rumur
package). Which tool runs each step, and the tool versions, are in
[tools/README.rst](tools/README.rst).

## Measured results

Each figure is printed by the named test on a `TARGET` line; `make test` runs
them all.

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
| Lint, Verilator `-Wall` and slang, four builds | clean | `make lint` |
| Elaboration by the synthesis tool's lint, four builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit, top-level, multi-node, litmus and replay tests, four builds | 440 tests; in the last whole run 429 passed, the 10 known failures above failed, and `unit_load_mark` failed to build because its source list lacked two files of the split load pipe (fixed, then built and passed alone) | `make test` |
| Axiomatic checker against labelled executions, every litmus outcome and a brute-force model | all answers as labelled | `make test` (`axiom_selftest`) |
| Line and branch coverage of the RTL, four builds, top-level and two-node tests | large 99.4% of lines and 97.3% of branches, small 99.3% and 96.9%, min 99.3% and 97.1%, max 99.4% and 97.0%, after the exclusions of `dv/coverage/exclusions.txt`, each with its reason (target 90% of each) | `make coverage` |
| Cover points of the test plan (seven, for the requirements' corner cases and the hold window) | every point hit | `make coverage` (`coverage_points`) |
| Covergroup bins of the interface rules (ordering class, fence sets, snoops, full tables, split halves, merged stores, atomics) | 167 of 179 hit, one listed as unreachable with its reason, 11 without a test (known issues) | `make coverage` (`coverage_bins`) |
| Forwarding selection, 4-entry store queue | proved by k-induction at depth 3 | `make formal` |
| Same-line drain order, release order, nothing lost or duplicated, 2 write-combine entries | proved by k-induction at depth 3 | `make formal` |
| Planted faults of the eleven units (deliberate test bugs, each in a copy) | 30 rows. In the last whole run 28 were caught and the two waived rows survived (reasons in `dv/mutants/waived.txt`). Rows m004 and m006 were retired because their text moved into the shared address generator and the load pipe's result stage, and m032 (parking) and m033 drawn in their place; rows whose lines moved were re-pointed to the same text | `make mutants` |

Outside CI:

| Check | Result | Target |
|---|---|---|
| Protocol model checks | nine runs with no error, 21 counterexamples with their rule switched off (10 of them new, for the holds, the snoop queue and resets). Each run and case was run on its own with the constants of `make model`; two runs and four cases also through make, and `make model` as a whole was not run | `make model` |
| Four-state runs of the top-level testbench, large and min builds, on the RTL before the store-address parking and the drain hold | 73 of 91 passed; the failures are under Known issues | `make sim4` |
| Gate-level runs of the large build's synthesized netlist, from unknown values | `top_target_lat4` and `top_random_s1` passed; the strict reset test failed (Known issues) | `make gls` |

Synthesis of the large build (outside CI), at 2.6 ns against the slow corner
with the SRAM macros as black boxes, run on the RTL before the store-address
parking and the drain hold were added:

| Figure | Result | Target |
|---|---|---|
| Cells | 479,146, of which 78,716 registers (92,918 um2) | `make synth` |
| Clock by the synthesis tool's layout estimate | met with 54 ps to spare | `make synth` |
| Worst setup slack per endpoint, before any repair | -317 ps (store drain), -287 ps (load queue), -283 ps (store queue), -247 ps (load pipe 0), -169 ps (load pipe 1), -89 ps (data cache), -58 ps (predictor), -52 ps (DTLB), +20 ps (store-address pipe), +44 ps (miss unit), +49 ps (atomics), +58 ps (dispatch), +347 ps (ordering unit) | `make synth` |

Layout of the large build (outside CI), on the same RTL as the synthesis
above, at 2.6 ns on ASAP7 in the stock OpenROAD flow, with the 76 SRAM macros (64 data tiles of 128x64, 12 tag
arrays of 256x32) placed by the flow's macro placer with a 2 um halo. Setup
is timed at the slow corner (WC) and hold at the fast one (BC), after routing
and extraction. Setup is met; hold is missed at output ports (see the known
issues).

| Figure | Result | Target |
|---|---|---|
| Setup at WC, after route | worst slack +141.0 ps, no failing endpoint | `make pnr` |
| Hold at BC, after route | worst slack -28.3 ps, total -2,831 ps over 402 endpoints, all output ports | `make pnr` |
| Core | 208,999 um2 (457 um square, from 45% utilization asked) | `make pnr` |
| Cells and macros | 100,752 um2, 48% of the core | `make pnr` |
| Standard cells, macros | 568,571 cells, 76 macros (27,327 um2) | `make pnr` |
| Router DRC violations | 0 | `make pnr` |
| Power, the flow's default activity | 147.0 mW at WC, 183.0 mW at BC | `make pnr` |
| Clock tree | insertion delay 467 to 500 ps at WC, skew 33 ps | `make pnr` |
| Worst setup slack after placement, before repair | -307 ps (`i_disp_op` into the load queue's dependence wait register) | `make pnr` |

In layout the port delays are taken from a virtual clock with 300 ps of
source latency, which stands for the clock tree of the registers beyond the
ports (`syn/boundary.tcl`). Synthesis times the ports against the bare
clock edge. The worst setup paths after route run from `i_disp_op` into the
load queue's dependence positions (`u_load_queue.u_wait.dep_pos_r`) and from
`i_ld_lq_idx` into load pipe 1's split-half register.

## Known issues

Each line is a feature not yet built, a target not yet met or measured, a
test that fails, or a weakness found by a test, a probe, a review or by
reading the design.

Tests that fail, listed in `dv/known_failures.txt` so that they run in every
CI run without failing it:
- `top_multi_snoop_burst_<build>` (all builds, two and four nodes): answers
  to a burst of snoops to different lines leave about 8.5 cycles apart,
  because the node takes one snoop at a time. The snoop queue that would send
  them down the line pipe back to back is not built.
- `top_multi_held_snoop_pass_<build>` (large and min, two and four nodes): a
  snoop held by an LR's window blocks the snoops to other lines behind it,
  which are answered after the held one (large) or 55 cycles after they are
  offered against the 38 the bound allows (min). This also needs the snoop
  queue.
- `coverage_bins`: 11 of the 179 covergroup bins have no test yet (every fill
  buffer or every write-back entry busy when a request arrives, a SnpShared to
  a line in I or S, a SnpShared meeting a fill, a hold window or a write-back
  entry, a SnpUnique meeting a write-back entry, and a split load that
  forwards after a TLB miss on its second or both halves).
- `coverage_<build>_runs`: each build's coverage leaves out the data of its
  known failing runs above.

Not built yet:
- The snoop queue. A node takes one snoop at a time, and a snoop that waits
  for a hold keeps snoop ready low, so it blocks snoops to other lines for up
  to `HOLD_CYCLES` (twice that after an LR that fetched its line). The
  progress bound of the interface document is stated for this one-snoop node.
- A bound of its own on an atomic's ownership request that is refused while
  a fill of its line has installed but not sent CompAck. The interface bounds
  that wait only through the CompAck's turn on the acknowledge channel.
- The AMO ALU in a line-pipe stage of its own and a register on the atomic
  kill before the cache's write enables. Both remain among the worst paths
  before repair.
- The restructuring of the long paths for the clock by design. In synthesis,
  the per-endpoint slacks before repair are negative in eight units, and only
  repair in layout closes them.
- The four-state runs of the formal properties.
- A verdict of the equivalence check of the routed netlist (`make pnr-equiv`),
  which was started and stopped after two minutes without one.

Targets not met:
- Hold at BC after route (`make pnr`): -28.3 ps worst, 402 endpoints, every
  one an output port captured by the ports' virtual clock, so no
  register-to-register path fails. Most are `o_l2_ack_data` (147),
  `o_l2_req_data` (115) and `o_wb_data` (67), with the rest of the
  writeback outputs (worst `o_wb_tval[59]` from load pipe 1's writeback
  register). The virtual clock's 300 ps applies at both corners, while our own
  tree is faster at BC, so these outputs change before the assumed capture
  plus the 50 ps hold of the budget. The hold repair after global routing had
  closed them (+10 ps); the extracted wires after route moved them back.
- Four-state runs (`make sim4`): 18 of 91 tests fail. Sixteen see one to five
  unknown bytes in load writeback data or in PutM data (`backpressure`,
  `cold_miss`, `corner_split3`, `corner_split_tlb`, `merge_miss`, `random`,
  `random_ord` and `reset_mid`, on the large and min builds). The large
  build's netlist runs five of them to the end without an unknown value, so
  the unknowns may come from how the RTL is evaluated in four states, but the
  cause has not been found.
- The LSU leaves reset with unknown payload outputs (writeback, completion,
  walker VPN, L2 request opcode and line) while their valids are low, and
  cause and tval are unknown on completions without a fault. The interface
  allows this, but `top_reset_mid_strict_<build>` of `make sim4` and
  `make gls`, which asks for every output known, fails on it in the RTL and
  the netlist.

Weaknesses:
- Layout: the 300 ps source latency of the ports' virtual clock is an
  assumption about the registers beyond the ports, a little below our own
  tree's insertion delay at WC, not a figure of the requirements. A first run that
  timed the ports against the bare clock edge met setup after repair but left
  hold at -546 ps on 27,851 endpoints (inputs and the synchronous reset,
  captured 400 to 650 ps late by a tree with 253 ps of skew), and was stopped
  during hold repair.
- Layout: the macro placer warned that about 44 more wires must pass between
  macros than fit, and that 5 pieces of rows between macros may be out of
  reach of the power straps. Global routing started with 241,126 tracks of
  overflow on 101,513 gcell edges and ended with 833 on 832.
- Layout: at BC the fast library's non-unate arcs of four XOR and XNOR cells
  are not timed, because the slow library that the cells are linked to has
  no such arcs (their positive and negative unate arcs are timed).
- The snoop path reads the whole line of every way even for a line it does
  not hold, and refuses a snoop while any install of its set is in the line
  pipe.
- There is one atomic hold register, so an op that fetches ownership while an
  LR's window is open on another line takes the hold over and ends that
  window early (the reservation stays). When the cache cannot tell the held
  line's way from the last atomic or install, the whole set is closed to
  victims for the hold.
- An atomic reads the whole line of every way, takes every bank in its P1 and
  P4 cycles and leaves P0 idle in its P3 cycle, although it writes one word.
  Installs go ahead of atomics in the line pipe, so a stream of installs into
  one set can delay an atomic to that set.
- An atomic's store queue entry is freed only after the retire pointer has
  left the op, so loads waiting on it, fences and release counters see it
  drained a few cycles after it performs. While the atomics unit offers a
  result, load pipe 0 takes no replay and its issue ready is low the next
  cycle. A flushed atomic request that the line pipe has not yet taken stays
  up and is killed in flight.
- The barrier counters count an LR, SC or AMO only as a store, so a fence with
  R alone in its predecessor set can complete before an older LR or AMO
  performs. The memory model document gives the argument that this keeps the
  fence's order (the op re-executes every younger marked load when it
  performs); it has not been proved, and the core model checks fences by the
  interface's rule.
- The same-address search treats a line-crossing load as touching both lines
  on either side of the compare, which costs only extra flushes.
- Fences complete only from the head of the barrier table, and a release
  closes every open write-combine entry, so less coalescing happens around
  releases. The barrier counters rely on every commit and drain event
  belonging to a store older than every pending fence; an assertion checks
  that they never underflow, but it is not proved. The ordering unit's own
  testbench and its model were written with the unit, so they are not
  independent of it.
- The predictor's table has six read ports (four for dispatch, two for
  training), about a third of its cells.
- Fences complete one or two cycles later than before the counters were
  retimed, so a fence with R in its successor set now has one cycle of margin
  to the 6-cycle bound of the interface. The counters assume that dispatch
  and the store totals move on the same edge and that nothing is dispatched
  in a flush cycle, which assertions check in simulation only. A walk
  installs in the DTLB one cycle after its response, and its slot frees a
  cycle later. Set ids come from a 7-bit counter,
  so after 128 new sets unrelated sets can merge until the next clearing.
- `sp_dcache_line_pipe.sv`, `sp_miss_unit.sv`, `sp_load_pipe.sv`,
  `sp_store_queue.sv` and `sp_atomic.sv` are past the 600-line guide (826,
  770, 645, 636 and 618 lines with comments and assertions). The load pipe
  and the store queue were split once and hold about 490 lines of logic
  each; the line pipe, the miss unit and the atomics unit have not been split.
- The single-node tests take an SC or AMO's commit point from a calibration
  run and assume the same timing in each trial of the flush sweeps, and the
  core model allows `o_amo_busy` from the cycle after the op is ready at the
  retire pointer, because it cannot see the commit point. In random programs
  the model allows any SC to fail, since it cannot see evictions; only the
  directed tests require an SC after its LR to succeed.
- The multi-node contention tests bound each node's progress only with the L2
  model serving requests in arrival order and its readies always high, with
  one snoop held at a time and 40 cycles for the core model to bring the next
  op to the retire pointer, which is the testbench's own figure.
  `top_multi_store_line_four_min` came within 53 cycles of its bound.
  The litmus format has AMO swap and add only, litmus SCs store constants, and
  AMO min, max, and, or and xor are not judged by the checker, which needs
  unique written values.
- The atomics unit's testbench models of the hold, the reservation and busy
  were written with the unit. Only its ALU reference is independent.
- Coverage leaves out the four-node runs and the litmus runs. The coverage
  tool never counts an `if` or `case` arm inside a function that ends in
  `return`, so such arms show as missed however often they run. The count of
  stores merged into one load counts committed but undrained stores as cache
  bytes.
- The AMO ALU sits in one line-pipe stage (P3), which is the data cache's
  worst pre-repair path.
- The axiomatic checker models no dependencies, so it is more permissive than
  RVWMO for code with them, and judges only aligned doublewords with unique
  store values. The checker, its brute-force model and the litmus labels come
  from one reading of the model.
- The multi-node L2 model reports to the checker only dirty words that differ
  from its copy. The multi-node reset test uses a weaker check on shared
  words (initial value or a value the reset node stored), and the litmus
  runner's initial cache states are only absent, shared, or owned through a
  store to another word of the line.
- In the litmus runs on the min build with two nodes (100 runs a case), the
  relaxed outcomes of plain message passing, store buffering and 2+2W are
  seen, but that of plain load buffering (each load reading the other node's
  store) never is, because a store drains only after it retires, which is
  after every older load has performed.
- The program replays use the core model's PCs and issue timing, not the
  program's, and only the linked-list program misses and evicts much.
- Back-to-back hits behind a forwarded load each slip by one cycle at the
  writeback register until a gap in the issue stream.
- A load whose bytes all come from stores still asks for a fill buffer when it
  misses, and pipe 1 can lose a bank to a load that then misses the TLB.
- Each parked store that goes back through the store-address pipe costs the
  core one issue cycle, and with three slots taken and an unparked store in
  stage 0 the port closes one store early. A store that found no free walk
  slot wakes when any slot frees, and loads can take that slot first; nothing
  shows that it cannot park again and again.
- The store-address violation search is conservative: a load between its
  stage 2 and its report is treated as having read the cache.
- Credits run one cycle behind the queue heads, and replay candidates are
  dropped for one cycle after a flush.
- The DTLB ORs multiple hits together, which gives a wrong translation only if
  software changes a mapping without an invalidation. A load that merged into
  a walk that finished before it slept can wait for a later walk on the same
  slot (latency only). Address-and-ASID invalidations also remove global
  entries.
- A drain's fetched line is held for its write, at most two lines at a time.
  A third drain fetch installed while both holds are open gets no hold and
  falls outside the progress bound. Installs count every install in flight
  against the free write-back entries, which serializes installs when entries
  are few.
- The cache refuses installs on a whole busy set, serializes drains to one
  line, and updates pseudo-LRU on a hit one cycle late.
- The protocol model checks leave out load marks, two banks, the second load
  pipe and silent evictions at any time (runs with them passed two million
  states without finishing). The cases of the snoop queue passing a parked
  snoop and of the hold limit rest on their counterexample traces, because
  the size at which they appear did not finish its liveness proof with the
  rule on. The no-Get-while-in-write-back rule showed no error when switched
  off. Liveness is checked as "every part can become idle", and the progress
  bound only in its safety form. The models describe the snoop queue of the
  plan, which the RTL does not have yet.
- Registered outputs are checked against the reset rules from the cycle after
  the first reset edge, not in that first cycle, and stores never modify
  page-table entries in the testbench.
- The whole CI run is over its 45-minute aim on eight cores. In the last run
  here, lint, tests, elaboration and proofs took about 41 minutes (the test
  builds now carry coverage, and the 440 tests take most of it), the
  coverage stage under a minute, because it merges the data the test runs
  left, and the planted faults about 33 minutes.
- Two planted faults survive and are waived by argument (a reset value that
  only lasts while every ready is low, and a default index that the miss unit
  never uses). An equivalence check of each against its unit alone did not
  prove it: one ended undecided, the other found a difference only under
  inputs that the cache never sends.
- The formal harnesses' induction invariants read the units' internal
  registers, so renaming them breaks the proofs (they then fail, never pass).
  The store-queue proof has one load pipe and no liveness, and the drain proof
  follows one watched byte per line with 2 write-combine entries.
- `miss_sleep` allows at most 4 of 300 cycles of lost issue slots while a
  load waits for its fill; that bound is the testbench's, not a requirement.
- The four-state checker looks at the top's ports only, not at internal
  control registers, and the gate-level runs use the cell models without
  timing, on the large build only.
- The planted-fault table has no rows yet in the drain hold or the held-op
  selection, and one row (m032) in the parking logic.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, rules and outcomes where requests meet
- [doc/protocol.rst](doc/protocol.rst): the L2 protocol and its model checks
- [doc/design.rst](doc/design.rst): the design, unit by unit
- [doc/memory_model.rst](doc/memory_model.rst): the memory model and the axiomatic checker
- [doc/design_review.rst](doc/design_review.rst): faults found in review and what covers them
- [doc/verification.rst](doc/verification.rst): testbench, tests and targets
- [dv/replay/README.rst](dv/replay/README.rst): the RV64 program replays and their emulator
