Saltpan-LSU known issues
========================

This list holds every test that fails, every check that is not built or not
run, and every weakness shown by a test, a probe, a review or a reading of the
design, each with its reason. No target of the requirements is missed. The
stride prefetcher is built and tested, but its closure outside CI is not
complete (see Checks not built or not run).

Failing tests
-------------

``dv/known_failures.txt`` lists four tests. None of them hangs, and in every
one each load, store and atomic value is right.

- ``top_multi_hold_behind_installs_large``, ``_small``, ``_min`` and
  ``_amo_min`` fail because their case is not reached. They look for a held
  drain or AMO that installs of its own set keep waiting until its hold
  counter ends, and check that it still performs within ``B_own``. A held op
  now goes ahead of every install, so no hold ran out in them and every op
  of node A on X performed within ``B_own``. Before that order, the min
  forms hung, and on the large build with the group order alone 16 of 16
  drains lost X this way and 10 performed later than ``B_own``.

The ``turn`` tests pass. An AMO at the retire pointer, with younger loads
missing in its set, has its GetM taken at most 91 cycles after it is ready
against the term of 112 on the large build, 51 of 72 on the small build and
23 of 42 on the min build (``make run-top_turn_atomic_<build>``), and a
drain asks for its line at most 90, 50 and 22 cycles after its store
retires (``make run-top_turn_drain_<build>``).

The two seeds of ``snoop_starve_store`` on the large build (6000 and 6006)
that hung before drains and atomics got their place in a group pass now.

The snoop-stream tests
(``top_multi_snoop_stream_<build>``, ``top_multi_snoop_stream_aim_<build>``,
``top_multi_snoop_stream_full_<build>`` and
``top_multi_snoop_stream_large_s110``), ``top_multi_snoop_flood_<build>`` and
``top_multi_snoop_set_<build>`` pass on the large, small and min builds. Their
slowest fills and snoops against ``D_fill`` and ``D_snoop`` of
*Saltpan-LSU interface*, section Forward progress, were 84 of 262 and 100 of
167 cycles on the large build, 55 of 158 and 60 of 111 on the small build and
32 of 86 and 34 of 73 on the min build (a run of ``make test`` in a clean
clone of this RTL).

The crossing-load thrash seeds ``top_thrash_split_min_s2`` and ``_s3`` pass now
that the same-address search compares the lines of both halves of a split
load, with a longest retirement gap of 222 and 220 cycles against the limit
of 1,780 (``make run-top_thrash_split_min_s2`` and ``_s3``). The six seeds of the two
directed multi-node tests that used to miss their case
(``top_multi_upgrade_pins_cross_large_s323`` and ``_s345``,
``top_multi_writeback_passes_min_s554``, ``_s568``, ``_s715`` and ``_s724``)
now reach it and pass, because both tests wait on the L2 model for the order
they need. Each of the two tests also passed on 200 further seeds per build
outside CI.

Checks not built or not run
---------------------------

- The ``thrash`` tests run on the min, small and large builds only, and
  ``thrash_split`` on the min build only. One run of ``thrash_split`` on the
  large build had not ended after 300 s and was stopped, so it would not keep
  a CI run short. The max build was not run.
- The ``snoop_starve``, ``snoop_starve_store`` and ``fill_order`` tests run
  with the prefetcher off. In ``snoop_starve`` the snoops come from the L2
  model acting for another node, not from a second running node. On the min
  build all three also passed on the RTL before P0 kept an order between
  installs and snoops of one set and before the kept install register, so
  there they do not show the faults that they catch on the large and small
  builds.
- The last whole CI run, in a fresh clone, took 1,975 s on the eight-core
  machine, above the half hour that CI aims at. About 15,000 s of CPU go
  into its jobs, so even a perfectly packed run needs about 31 minutes. The simulator
  builds take the largest share, and over half of each top-level build's
  generated code is test code compiled at -O1.
- In ``make model`` on the present line-pipe model, ``line_pipe_three_ways``
  stopped at its five-minute time-out with no error found, on a machine busy
  with layouts and a CI run. It finished in 79 s on the model before held
  drains went ahead of installs of their set. Its size is not yet cut down.
- ``make model`` fails on the removal run ``line_pipe_no_held_victim``, which
  must stop with a held line evicted before its write. With held drains
  ahead of installs of their own set, the held drain at one way writes
  before any install can take its line, so the run finds no error (90,819
  states). The rule is still in the design, but the model no longer shows
  at that size that it is needed. A larger size for the run is not tried.
- The soak of this RTL (384 seeds, README) is short against the earlier
  soaks, with 16 to 48 seeds a test and most tests on the min build only.
- The line-pipe model has no fill buffers, so the buffer that loads leave
  to the drain and the atomics unit is checked only by the tests and the
  assertions of the miss unit.
- The proofs of each unit's own netlist (``make unit-equiv``) and ``make
  synth`` were not run on this RTL, and the synthesis figures below are of
  the RTL before the group order. The layouts of both builds, their
  routed-netlist proofs and the gate-level runs are of this RTL.
- The top-level tests of the head load's keeps (``reserve_fill``,
  ``reserve_fill_odd``, ``reserve_walk``) do not cover prefetches, drains or
  atomics that compete for the kept buffer or slot, store halves that wait
  for walk slots beside the head, or a new head after the first retires. The
  other top-level tests were seen, with a probe, to reach the keeps rarely
  (the walk keep for three cycles in ``random_xlate``, the buffer keep never).
  The unit benches of the load queue and the miss unit cover them directly.
  ``keep_fill`` and the reserve tests run with the prefetcher off, so only
  the miss unit's bench checks prefetches against the buffer that loads
  leave to the drain and the atomics unit.
- The prefetcher's own testbench (``unit_prefetch_<set>``) checks the unit
  against a model written with its RTL, which shares its training latency and
  its replacement rule. The top-level prefetch tests are written from the
  specification alone.
- The existing random, target, multi-node and litmus tests run with the
  prefetcher enabled, but give every op its own PC, so nothing trains in
  them (no prefetch GetS in ``random``, ``random_xlate``, ``random_hot``,
  ``top_multi_random`` or ``top_multi_litmus`` on the large build, seed 1).
  Prefetches under mixed traffic come only from ``top_pf_mix_<build>``,
  ``top_pf_split_<build>``, ``top_multi_pf_snoop_<build>``,
  ``top_multi_pf_snoop_meet_<build>`` and ``top_multi_pf_random_mix_<build>``.
  No litmus test runs with prefetches.
- Some prefetch cases are reached but not required: that the prefetch queue
  is full in ``pf_split``, that probes are in flight at the ASID change in
  ``pf_asid``, and the clearing of the prefetched bit on eviction. The stream
  targets recognise a prefetch by ``o_pf_fill``, whose marking of demand
  fetches only ``pf_events`` checks. On the min build ``pf_toggle_walk`` saw
  activity at one fall of 32 and ``pf_snoop_meet`` one meeting of each kind,
  so another seed could leave their cases unreached.
- With 4 fill buffers, ``PF_FB_MAX`` of 1 and ``PF_FB_FREE`` of 1, the min
  build sends almost no prefetch while demand misses hold two buffers, so
  ``pf_events`` reaches no merge into a prefetch there.
- The prefetch tests do not judge the first eight cycles after the enable
  falls or the mode changes, which is looser than the rule of
  *Saltpan-LSU interface* (no fill buffer from the cycle after the enable is
  first low). With more streams than ``PF_ENTRIES`` taken in turn, the small
  and min builds prefetch nothing, and the test does not require it.
- The stream targets are held on the large and small builds. On the min build
  (one prefetch fill buffer against a 30-cycle L2) the streams reach about 70%,
  and on the max build the +4 KiB stream 71%. These builds carry no prefetch
  target and are reported only.

- The load queue's pick logic is proved only inside the two load-queue
  parts that instantiate it, not as a part of its own.
- No whole routed netlist is proved in one job. The unit proofs are joined by
  an argument that the checker does not check, and say nothing about reads
  past the store queue's arrays (x in the RTL).
- The proofs read ``6_final_joined.v``, not the router's own ``6_final.v``. In it
  a script of ours joins the layout's unread unit inputs to their signals
  (220 input pins on the large build and none on the small build).
- No merged GDS (``make pnr-gds``) is made for these layouts. The platform has
  no GDS of the SRAM macros. No DRC or LVS runs beyond the router's own check.
- The four-state runs of the formal harnesses use one seed each.

Weaknesses of the layout and timing
-----------------------------------

The layout settings behind these are described in *Saltpan-LSU layout*.

- The large build keeps the load queue's and store queue's parts as modules,
  so nothing is optimized across their borders either.

- The neighbour's registers are taken to be flops at the ends of our tree's
  spread among flops. The SRAM macros, which the clock reaches earlier, are
  left out of the choice.
- The reference flops are chosen for setup at WC and hold at BC, so hold at WC
  and setup at BC can take flops a few picoseconds from the ends. The repair
  after detailed routing keeps the choice made on global routes.
- Setup repair aims 100 ps past zero on every path. A smaller margin might
  save area and power but is untried.
- Hold at BC on the large build ends at +7.4 ps on an output path, below
  the 20 ps past zero that hold repair aims for, so that port keeps less
  margin for the drift of the neighbour's tree and wires than intended.
- The setup repair after clock-tree synthesis can move logic across a unit's
  border and give the unit ports of its own, which the border check of
  ``make pnr`` refuses. It happened once, in load pipe 0 of the large
  build, in a layout of an earlier revision, so a layout that breaks a
  border must be run again.
- Nothing is optimized across a unit's border and unread logic stays in the
  layout. Cells that drive unit outputs as ties, feedthroughs or unread
  outputs (listed per unit by ``make pnr``) may not be resized.
- The flat layout (``PNR_HIER=0``) is not run on this RTL.
- At BC the fast library's non-unate arcs of four XOR and XNOR cells are not
  timed, because the slow library that the cells are linked to has none.
- Twelve units have negative endpoint slack after synthesis with ideal
  clocks and fan-out wires (``make synth``), which only layout repair closes.
  The worst are the prefetcher's table (-370.8 ps), the second load pipe's
  address add (-262.1 ps) and the store-address pipe's (-253.0 ps).

Weaknesses of the design
------------------------

- A drain or atomic that installs of its own set keep out of P0 enters in
  the next group, after at most ``F`` installs, and a held one goes ahead of
  every install. This bounds the wait that used to hang a node, but it costs
  the bounds of *Saltpan-LSU interface*, section Forward progress: against
  the RTL before this order, ``D_snoop`` counts ten more cycles for the
  drain and atomic of a group and two for each install ahead that can open
  a hold (``2 * (F + Q - 1)`` in place of ``2 * (Q - 1)``), ``D_fill`` counts
  the drain and atomic of a group and five cycles for each held op
  (``5 * (F + Q - 1)`` in place of ``2 * (Q - 1)``), and the atomic's own
  term counts ``5 * (F + Q)`` cycles at P0 in place of ``5 * F``. On the
  large build ``D_fill`` grew from 163 to 262 cycles and ``D_snoop`` from
  125 to 167.
- Loads and prefetches leave the last free fill buffer to the drain and the
  atomics unit, so loads hold at most ``FILL_BUFFERS - 1`` buffers (15 of 16
  on the large build, 3 of 4 at the smallest corner).
- The atomic's term ``12 + 5 * (F + Q) + 3 * L_Q`` of *Saltpan-LSU
  interface*, section Forward progress, counts the request register's wait
  three times, because the register holds a Get, or the two beats of a
  PutM, that was loaded just before the atomic's request, and it cannot drop
  them. The tests run with ``L_Q`` zero, so no test measures this part.
- The atomic's term holds only once the fill buffers of the node's earlier
  drains and atomics have freed. A drain's buffer stays busy until its
  CompAck is taken, and the buffer of an atomic that a flush cancelled for
  its whole transaction. An atomic that starts while loads hold every other
  buffer waits for such a buffer and then for one more line-pipe pass. No
  test reaches this case.
- An atomic whose line already has a fill buffer of a younger load shares
  that buffer and its GetS, and asks for ownership with Upgrade after the
  install if the line came in S. The atomic's term leaves this out, and no
  test measures it.
- The specification gives a drain no time of its own. The limits of
  ``top_turn_drain_<build>`` (one line fetch from a store's retirement to its
  request) are the testbench's. Write-combine entries that drain one after
  another can take the last free fill buffer each time and keep loads out of
  the buffers for as long as committed stores keep coming.
- ``D_fill`` counts one group of up to ``Q`` snoops, a drain and an atomic
  besides the ``F`` installs, five cycles each, because no order of P0 keeps
  both bounds without it.
- Two corners of the group order are known only by reasoning, and neither
  the tests nor the line-pipe model reach them. An install taken in the
  cycle in which a phase ends without its snoop (the snoop became held, or an
  owed atomic left) is not counted, so a drain first kept out in that phase
  can see ``F + 1`` installs. A snoop that waits in its queue without an
  answer slot keeps a phase open without deferring installs, so a drain
  first kept out in that phase waits for the next group for as long as the
  slot takes to free. While a phase waits for its owed drain or atomic and no
  install with an open way is offered, snoops past the group's ``Q`` still
  go ahead of the owed op, which keeps installs deferred meanwhile.
- While a split head load waits for two free bank cycles in a row, P0 takes
  at most one install or atomic in four cycles, where installs of different
  sets could otherwise enter about every second cycle.
- Only the head's replays are kept out of whole-line writes. A head whose
  first trip comes from the core's issue can meet one, which costs it a
  replay.
- The line of the load queue's head load is kept from installs only while
  another way of its set is open, so a load can still lose its line again and
  again while Upgrades, holds or atomic pins close every other way of its set,
  most likely in a two-way set. A line that was already in the L1 when its
  load became the head, or that was installed in the two cycles between the
  load's stage 2 and its pin, is kept only from its next install. Each such
  case costs one more fill.
- The head load keeps the last buffer free for loads and the last walk slot
  only from the second cycle after the refusal that made it wait, so a
  buffer or slot that frees in the cycle right after the refusal can go to a
  younger load, once per refusal. Loads other than the head can lose the buffer, walk slot,
  line or bank they were woken for, and progress for them rests on their
  becoming the head in turn. Store addresses are not held back by the kept
  walk slot, which the store queue's size bounds.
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
- The violation searches are conservative, which costs only extra flushes. A
  load keeps one mark for both halves, so a line-crossing load marked through
  one line re-executes when an older load of its other line performs, and the
  store-address search counts a load past stage 2 as having read the cache.
- Back-to-back hits behind a forwarded load each slip by one cycle at the
  writeback register, until the pipe has a cycle without a load or with a load
  that does not write back from it.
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
- The cache refuses installs on a whole busy set, refuses a snoop while any
  install of its set is in the line pipe, serializes drains to one line, and
  updates pseudo-LRU on a hit one cycle late.
- Some output bits have a path from an input within the cycle, through the
  reset gating of ``o_cmpl``, ``o_ptw_req_valid``, ``o_ptw_req_vpn`` and
  ``o_rst_status`` (*Saltpan-LSU interface*, section Port timing).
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

- Prefetcher counting: a demand hit that clears a line's prefetched bit is
  not counted on ``o_pf_use`` when a flush removes the load in stage 2, and a
  demand load that merges into a prefetch's fill buffer before its GetS has
  left counts as a use while that GetS is not counted on ``o_pf_fill``. Both
  affect the counters only.
- The prefetch budget counts marked fill buffers from a register, so a mark
  cleared in a cycle frees budget from the next cycle. Merges of the drain or
  an atomic into a prefetch's fill buffer do not clear its mark.
- A stride-table entry stopped by a walk fault restarts only when its loads
  reach or pass the faulted page, so a buffer whose end faults gets no
  prefetch on its next sweep until the loads get back there. A late fault can
  stop an entry that was meanwhile given to another PC.
- A probe dropped for its epoch still reads its pipe's tag copy in stage 1,
  which keeps the drop off the stage-1 path. ``pf_done_t.alloc`` is also set
  when a probe matches an existing fill buffer. No logic reads it.

Weaknesses of the verification
------------------------------

*Verification*, section Limits, gives the details of these.

- The gate-level runs do not start every register unknown. Synthesis of the
  gate-level netlist turns registers that no reset sets and that it finds
  constant into constants, taken to power up with that value (409 register
  bits on the small build, from the synthesis log of ``make gls
  GLS_BUILD=small``), so those bits start known in the runs from unknown
  values.
- A flush of an LR at the retire pointer makes the core model's reservation
  unsure, never cleared, until the next LR or SC, so the rule that such a
  flush clears the reservation is not checked and later SCs are judged
  loosely. A flush of an SC or AMO whose fault the model expects is taken as
  leaving the reservation alone, from the translation in force at the flush.
  No directed test flushes a faulting SC at the retire pointer before its
  writeback; ``top_random_xlate_max_s5038`` reached it on the previous RTL.
- The core model's fence check in random programs treats an older LR or AMO as
  a store only, so only ``top_fence_after_atomic_<build>`` and the ordering
  unit's testbench check fences behind one.
- The flush sweeps take an SC or AMO's commit point from a calibration run.
  The core model cannot see that point, so it allows ``o_amo_busy`` early.
- In random programs the core model lets any SC fail, since it cannot see
  evictions. Only the directed tests require an SC after its LR to succeed.
- The bounds of ``top_sta_park_starve_<build>`` (its last 12 cycles), of the
  contention tests (40 cycles for the core model's next op) and of
  ``miss_sleep`` (4 of 300 cycles) are the testbench's own, not the
  specification's.
- ``top_held_line_lru_victim_min`` reaches its case in only 4 of its 136 stimuli
  (``make run-top_held_line_lru_victim_min`` prints the count), so a timing
  change in the line pipe can leave the case unreached and fail the test.
- With four and eight ways only directed tests reach the cache's early Upgrade
  refusals. The wait of a refused op is bounded by reasoning in
  *Saltpan-LSU interface*, not measured.
- No test is known to reach a split head load that waits while installs come
  every second cycle. The rule rests on reasoning and on the line pipe's
  assertions.
- Elaboration (``make elab``) warns at 19 places on each of the large and min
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
  counts an ``if`` or ``case`` arm inside a function that ends in ``return``, so
  such arms show as missed however often they run.
- The merged-stores bins count committed but undrained stores as cache bytes.
  The ``cg_commit`` bins carry large counts in two-node runs that never sample
  them, for an unknown reason. The counts differ between two runs of one
  two-node binary with the same seeds, so they look like counters that were
  never cleared, while every other coverage count of those runs is the same.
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
  except ``top_multi_reset_seeds_<build>`` (large and min), which runs one
  two-node test under 200 reset seeds.
- The program replays use the core model's PCs and issue timing, not the
  program's, and only the linked-list program misses and evicts much.
- The protocol models leave out load marks, two banks, the second load pipe
  and silent evictions at any time, because runs with them do not finish. No
  ``make model`` run with every rule in place allows evictions at any time, and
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
  strict reset runs of ``make sim4`` and ``make gls``. Stores never modify
  page-table entries in the testbench.
- The four-state checker sees only the top's ports, not internal control
  registers. Gate-level runs use untimed cell models, on the large and small
  builds only.
- Two planted faults survive and are waived by argument (a reset value that
  lasts only while every ready is low, and a default index that the miss unit
  never uses), since an equivalence check against the unit proves neither.
- The drain hold's own module (``sp_dcache_lp_hold.sv``) has no planted-fault
  row (*Mutants*, section Rows m034 to m041, gives what those rows cover).
- The proof of planted fault m035 covers the min build only and joins its
  line-pipe and miss-unit parts by an argument, not a proof. It runs outside
  CI, which checks only its record, so every RTL change calls for a new run.
- A planted-fault row on a top-level build recompiles every generated group
  that its fault touches, and each group also holds forked tests, so a row
  compiles more than the changed logic alone.
- Only ``top_lr_flush_sweep_<build>`` shows load pipe 0's drop of an atomic
  result whose op the same cycle's flush removes.
  ``top_multi_random_mixed_four_large`` reaches the case but passes without it.
- The formal harnesses' induction invariants read internal registers, so
  renaming them breaks the proofs. The store-queue proof has one load pipe and
  no liveness, and the drain proof follows one byte per line with 2
  write-combine entries.
- The mark timing is swept with a snoop only (``top_spec_mark_sweep_<build>``).
  No test drives an eviction against a load in flight at a chosen cycle.
- A response opcode of 3 is caught by an assertion on a write-back id, and on
  a fill-buffer id only while the buffer waits for its second data beat.
- ``o_cmpl``'s cause and tval are checked to be zero without a fault only in the
  strict reset runs of the large and min builds (``make sim4``), not on the
  small build.
- ``top_spec_first_<build>`` checks the first cycles after resets that the test
  itself applies, not after the power-up reset.
- The testbench changes ``i_xlate`` once the LSU has drained and no walk
  response has been valid for 16 cycles, but does not wait for the walker to
  answer every walk, and the prefetcher stays enabled. A test can therefore
  change the translation control with a walk outstanding, which
  *Saltpan-LSU interface*, section Translation, does not allow. No run was
  checked for this case.

Style of the RTL
----------------

- ``sp_dcache_line_pipe.sv`` (903 lines), ``sp_load_pipe.sv`` (869),
  ``sp_miss_unit.sv`` (774), ``sp_dcache.sv`` (711), ``sp_store_queue.sv``
  (667), ``sp_sta_pipe.sv`` (658), ``sp_load_queue.sv`` (644),
  ``sp_dtlb.sv`` (623), the top ``sp_lsu.sv`` (1,109, mostly port
  connections) and the package (824, types) pass 600 lines with comments and
  assertions. Most of the growth since release 1.0 is the ``_nxt`` form of
  every register and the prefetcher's probe path. They split further only
  with stage types shared across modules.
- ``sp_prefetch_table.sv`` has about 640 lines of logic, past the 600-line
  guide. Its second training stage could become a module of its own.
- Every register of release 1.0 now takes its next value from a ``_nxt``
  signal, but about a dozen pipeline and capture registers of the prefetcher
  (the training stages of ``sp_prefetch_table``, the queue's insert fields
  and the enable register of ``sp_prefetch``) still load a stage signal or an
  input directly in their ``always_ff``.
- Many modules declare local types: widths that follow the module's own
  parameters, which the package cannot hold, and the records and states of
  their own pipelines, which no other module uses.
- The two SRAM macro models keep the PDK's names (``fakeram7_*``) without the
  ``sp_`` prefix, because the layout binds the macros by those names.
