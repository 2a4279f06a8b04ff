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
   | committed stores                                                |            |
   v                                                                 |            |
 +-------------+                                                     |            |
 | store drain |---------------------------------------------------->|            |
 +-------------+                                                     +------------+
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
  and banked on its own.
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
  after every older store, and younger stores wait behind it.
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

Not built yet, with what the ports do meanwhile:

| Part | Meanwhile |
|---|---|
| Exclusives and atomics (LR, SC, AMO, reservation, hold window) | The core must not dispatch LR, SC or AMO, `o_amo_busy` stays low, and the snoop hold input of the cache is tied off |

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
make mutants
```

`make formal` runs the SymbiYosys proofs, and `make mutants` runs the planted
faults of every built unit against the test named in its row of
`dv/mutants/table.tsv`.

The program replays need the Debian packages `gcc-riscv64-unknown-elf` and
`qemu-user`, which the CI script installs. The requirements name Spike with
its commit log as the source of independent load values; Spike is not
packaged for Debian here, so the nearest served ISA simulator, the user-mode
emulator `qemu-riscv64`, stands in for it with a per-instruction register log
(`dv/replay/README.rst`).

`make synth` synthesizes the large build and prints its timing by unit, and
`make model` runs the protocol model checks (both outside CI; the model checks
need the rumur package). Which tool runs each step, and the tool versions,
are in [tools/README.rst](tools/README.rst).

## Measured results

Each figure is printed by the named test on a `TARGET` line; `make test` runs
them all.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Load-to-use, aligned L1 and TLB hit | 4 cycles | 4 cycles on every build | `top_target_lat4_<build>` |
| Load-to-use, bytes from older stores (merges of one to four stores) | 5 cycles | 5 cycles on every build | `top_target_lat5_<build>` |
| Large build, 10,000 cycles of random hits with 10% bank conflicts | 90% of two loads and one store a cycle | 1.885 loads and 0.942 stores a cycle (94.2% of each) | `top_target_throughput_large` |
| Ordering-violation flushes with 10% late aliasing | under 2 per 1,000 loads | not measured | needs the dependence predictor |

Other checks, as run by CI:

| Check | Result | Target |
|---|---|---|
| Lint, Verilator `-Wall` and slang, four builds | clean | `make lint` |
| Elaboration by the synthesis tool's lint, four builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Unit and top-level tests, four builds | all pass | `make test` |
| Forwarding selection, 4-entry store queue | proved by k-induction at depth 3 | `make formal` |
| Same-line drain order, nothing lost or duplicated, 2 write-combine entries | proved by k-induction at depth 3 | `make formal` |
| Planted faults of the eight built units | 24 rows: 22 caught, 2 waived with reasons in `dv/mutants/waived.txt` | `make mutants` |
| Protocol model checks (outside CI) | five runs clean, 11 counterexamples reproduced with their rule switched off | `make model` |

Synthesis, timing and layout (`make synth`, `make pnr`) have not been run on
the whole design yet.

## Known issues

Each line is a feature not yet built, a target not yet met or measured, or a
weakness found by a test, a model check or by reading the design. No test is
listed as a known failure at present.

Not built yet:
- Snoop path. The LSU refuses snoops, so it cannot yet share lines with other
  nodes. The six protocol counterexamples that need snoops (`snoop_before_compack`,
  `snoop_hits_writeback`, `stale_putm`, `upgrade_after_losing_copy`,
  `evict_during_upgrade` at message level, `reset_requester_during_snoop`, in
  `dv/tests/cases/protocol/`) have no directed test yet, and the reset test runs
  with one node only.
- Ordering unit. Acquire loads, fences and the snoop and eviction marks are
  not built. A release store already drains after every older store, but
  stores younger than a release are not yet held back until the release's
  predecessors have drained.
- Dependence predictor, so the violation-rate target (under 2 flushes per
  1,000 loads) is not measured.
- Exclusives and atomics (LR, SC, AMO, the hold window, `o_amo_busy`).
- Litmus tests, the multi-core axiomatic checker and single-core replays of
  RV64 programs. Spike is not packaged for Debian here; the nearest served
  substitute (qemu-user) has not been set up.
- Line and branch coverage, the formal proofs in CI, synthesis with timing
  (`make synth`) and layout (`make pnr`). Unit synthesis estimates of the load
  queue and the data cache met 2.6 ns at the slow corner with thin margins on
  the cache's P0 paths (install against the set's state, drain against the
  bank queues); nothing has been placed or routed.
- Mutant rows of the ordering unit, the predictor and the atomics (two each),
  drawn when those units land.

Weaknesses:
- Back-to-back hits behind a forwarded load each slip by one cycle at the
  writeback register until a gap in the issue stream.
- A store queue match on an SC or AMO makes the load retry at once
  (`WAIT_NONE`) until the atomics unit gives it a wake-up.
- A load whose bytes all come from stores still asks for a fill buffer when it
  misses, and pipe 1 can lose a bank to a load that then misses the TLB.
- While a store waits in the store-address pipe for a walk, no other store
  address is accepted.
- The violation search is conservative: a load between its stage 2 and its
  report is treated as having read the cache.
- Credits run one cycle behind the queue heads, and replay candidates are
  dropped for one cycle after a flush.
- The DTLB ORs multiple hits together, which gives a wrong translation only if
  software changes a mapping without an invalidation. A load that merged into
  a walk that finished before it slept can wait for a later walk on the same
  slot (latency only). Address-and-ASID invalidations also remove global
  entries.
- The drain retries an ownership request without a forward-progress bound; with
  snoops this could livelock. Installs count every install in flight against
  the free write-back entries, which serializes installs when entries are few.
- The cache never answers a drain with `DRAIN_RETRY`, refuses installs on a
  whole busy set, serializes drains to one line, and updates pseudo-LRU on a
  hit one cycle late.
- The protocol model checks leave out atomics, load marks, two banks, the
  second load pipe and queues deeper than one entry. The no-Get-while-in-write-back
  rule cannot fail in the message model because its channels are in order, and
  liveness is checked only as "every part can become idle".
- The top-level reset rules skip the first cycle of each reset, and stores
  never modify page-table entries in the testbench.
- Building the store queue's unit test at 56 entries takes about six CPU
  minutes, most of the per-test budget.
- Two planted faults survive and are waived by argument (a reset value that
  only lasts while every ready is low, and a default index that the miss unit
  never uses); neither has an equivalence proof yet.
- The formal harnesses' induction invariants read the units' internal
  registers, so renaming them breaks the proofs (they then fail, never pass).
  The store-queue proof has one load pipe and no liveness, and the drain proof
  checks the data of one watched byte per line and leaves release order out.
- `miss_sleep` allows at most 4 of 300 cycles of lost issue slots while a
  load waits for its fill; that bound is the testbench's, not a requirement.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, rules and outcomes where requests meet
- [doc/protocol.rst](doc/protocol.rst): the L2 protocol and its model checks
- [doc/design.rst](doc/design.rst): the design, unit by unit
- [doc/design_review.rst](doc/design_review.rst): faults found in review and what covers them
- [doc/verification.rst](doc/verification.rst): testbench, tests and targets
