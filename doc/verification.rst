Verification
============

The LSU is checked at the top by one testbench that drives every port of
``sp_lsu``, and the hardest units have testbenches of their own. Expected
values come from models written from the interface specification, never from
the design. The unit models of the ordering unit, and of the atomics unit's
hold, reservation and busy, are the exception (see Limits). Apart from the
four-state runs, the tests run in Verilator with assertions on, from a random
initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``). The
simulator seed that draws this state is 1, so each build starts from one
initial state only, except in the ``reset_mid`` runs from initial states 5
and 52 and in ``reset_seeds``. ``make test`` runs the whole suite on all four
builds. The top-level testbench also runs in a four-state simulator, on the
RTL and on the synthesized netlist (see Four-state and gate-level runs).

Top-level testbench
-------------------

The testbench in ``dv/tb`` has five parts.

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - Core model (``tb_core``)
     - Dispatches up to four micro-ops a cycle within the credits, issues load and store-address operands and store data with random delays and in random order on every pipe, retires in order through the retire pointer at the earliest cycle the interface allows in most cycles, flushes at random ages, answers every violation with a flush, replays flushed work, and skips a faulting op the way a trap handler would.
   * - Walker model (``tb_walker``)
     - Sv39 page tables with 4 KiB, 2 MiB and 1 GiB pages, invalid and permission-faulting PTEs and access faults, random latency and back-pressure.
   * - L2 model (``tb_l2``)
     - A MESI home with memory, per-line serialization, CompAck, PutM and PutAck, random latency and back-pressure on every channel it drives or receives. It serves each node's requests per line, so a request waits only for a transaction on its own line, and it answers a PutM without waiting for a transaction, only for the answer to a snoop of its line to the sender. It grants S at random, as if another node shared the line, so that upgrades happen. When a test asks for it, a GetS also sends SnpShared to the nodes listed as sharers, and every request also snoops the nodes not listed, as an L2 with a coarser directory may. It checks every message against the protocol.
   * - Reference model (``dv/model``, C over DPI-C)
     - Gives each load's legal value per byte in program order for one core, and the expected fault for each access. It logs every event with its kind, ordering class and fence sets.
   * - Axiomatic checker (``dv/model/sp_axiom.c``, C over DPI-C)
     - Decides whether a multi-node execution is allowed by *Saltpan-LSU memory model*. It takes each node's retired operations in program order and, from the L2 model, the order in which the L2 received each word's data, which fixes the coherence order. It judges aligned doublewords with unique store values and reports the cycle of a forbidden execution.

The core model also dispatches fences against ``o_bar_free``, gives loads and
stores ordering classes and repeatable PCs, and checks every fence completion
against the loads and stores older than it. Every load is checked at
retirement against the reference model, and every
fault against the model's expected cause and address. The testbench also
checks that each issued load writes back exactly once and each store completes
exactly once, and that nothing writes back or completes for a flushed op after
the flush cycle. At the end of each test it waits for the stores to drain and
reads every touched byte back through the LSU, which catches a lost or
duplicated store. A watchdog fails the test when no micro-op retires for
20,000 cycles (30,000 in ``dr2_drain_wrap``, whose store waits 4,000 cycles
for its fill).

Tests
-----

Each top-level test runs on the large, small, min and max builds, as
``top_<test>_<build>``, except where the table names the builds. Random tests
carry their seed in the name. ``dv/known_failures.txt`` lists every test that
fails, each with its reason. ``make test`` reports a listed test that fails
on its own checks without failing on it, but a build failure, a missing
result, a time-out or a crash fails the run whether the test is listed or
not.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random``, ``random_xlate``, ``random_hot``
     - Random programs of every micro-op kind, without and with translation, and on a few hot lines (see Random programs below)
   * - ``corner_split3``
     - A line-crossing load assembled from three stores and the cache
   * - ``corner_late_sta``
     - A store address resolving after a younger load forwarded from an even older store
   * - ``corner_split_tlb``
     - A TLB miss on the second half of a split access
   * - ``dr2_drain_wrap``
     - A committed store whose drain waits past more than 256 younger retirements, then a flush and a same-address load
   * - ``dr6_std_race``, ``dr6_fill_race``, ``dr6_walk_race``
     - Store data, a fill install and a walker response arriving while a load that needs them is between stage 2 and its sleep, swept over timing
   * - ``reset_mid``
     - Reset of the LSU in mid-traffic beside a running L2, and an access in the first cycle after reset ends
   * - ``reset_mid`` from initial states 5 (min build) and 52 (large build)
     - The same test with the simulator seed, which draws the random initial state, at 5 or 52 instead of 1 (``top_reset_mid_min_init5`` and ``top_reset_mid_large_init52``)
   * - ``spec_credits`` (large, small and min builds)
     - Dispatch groups, flushes and fences, with every queued op held for a while so that no entry frees. In the cycle after each dispatch the tails must have moved by exactly the ops dispatched, in the cycle after a flush each tail must be at the oldest entry that the flush removed or unchanged, ``o_bar_free`` must be exact in every cycle, and while nothing frees ``o_lq_free`` and ``o_sq_free`` must be exact, from the second cycle after a flush on.
   * - ``spec_reset`` (large, small and min builds)
     - Resets of exactly one cycle while a completion is valid and while a walker request waits. In the reset cycle ``o_rst_status`` must be high and ``o_cmpl`` and the walker request zero, an invalidation offered in the first cycle after reset must be taken only in the second, and the first dispatch must be accepted in the second cycle after reset.
   * - ``backpressure``
     - Back-pressure on every channel
   * - ``split_fault``
     - Page faults on either half of a split access
   * - ``cold_miss``, ``merge_miss``, ``evict_wb``, ``upgrade``, ``fb_exhaust``
     - Cold misses, secondary-miss merges, evictions with write-back, upgrades from S while misses fill the same set, fill-buffer exhaustion and back-to-back fills. In ``fb_exhaust`` the most fills open at once must be exactly ``FILL_BUFFERS - 1``, because loads leave the last buffer to the drain and the atomics unit.
   * - ``fb_full_issue``
     - Loads open a GetS in every fill buffer they may take, all but one, and in the last two of four rounds a committed store's drain then takes the last buffer. A hit, a new miss and a load of a line being filled issue next. The hit writes back 4 cycles after its issue before any fill arrives, the new miss asks only once a buffer frees and never takes the one that loads leave free, and the third load merges into the open fill.
   * - ``wb_full_fill``
     - One set more than there are write-back entries has only dirty lines, and a miss goes into each. The last fill arrives while every entry has its PutM open, and its CompAck comes only after a PutAck has freed an entry for its dirty victim.
   * - ``split_tlb_forward``
     - Split loads whose first half forwards from an uncommitted store, after a held walk of the second page or of both pages. Each writes back after its last walk has answered and before the store retires.
   * - ``wc_coalesce``, ``bank_drain``
     - Write-combine coalescing, and stores draining under continuous loads to the same bank
   * - ``tlbi_walk``
     - A TLB invalidation accepted while a walk is in flight, then accesses to the page
   * - ``sta_park_pass``
     - A store that misses the TLB, then stores to pages in the TLB whose addresses resolve and forward to younger loads while the walk is held
   * - ``sta_park_full``
     - Every parking slot taken and one more store that misses. The fifth store waits at the issue port until a walk ends, and a store behind it too.
   * - ``sta_park_flush``
     - A flush that removes parked stores, older and younger ones, with the walk held and after it ends
   * - ``sta_park_tlbi``
     - An invalidation that discards the walk of a parked store. The store walks again and writes the page the new mapping gives.
   * - ``sta_park_split``
     - A split store whose second half misses, with its first half resolved and younger stores and loads passing it during the walk
   * - ``sta_park_starve`` (min and large builds)
     - A store address misses the TLB while twice as many younger loads as the load queue holds, each on a page of its own, keep every walk slot busy, at 8 issue offsets. The walker takes every request at once and answers after its longest latency. The store must complete within the bound of *Saltpan-LSU interface*, section Store-address issue and store data, for a half with no other half waiting (one walk slot to free, its own walk), plus 12 cycles from its walk's response, and at least one store must have found every slot busy.
   * - ``late_sta_head`` (min and small builds)
     - A store at the store queue head resolving its address after a younger load to the same bytes read the cache, at every queue position with both wrap values
   * - ``miss_sleep`` (min and large builds)
     - Hits on one pipe while a load waits 400 cycles for its fill. The pipe's issue ready may be low in at most 4 of 300 cycles, because a missing load sleeps until its fill instead of replaying.
   * - ``target_lat4``, ``target_lat5``, ``target_throughput`` (large build), ``target_mdp``
     - The measured targets (below, and Predictor stream)
   * - ``random_ord``
     - Random programs with ordering classes on a fifth of the accesses
   * - ``fence_latency``, ``fence_table``, ``fence_drain``, ``fence_flush``
     - Completion within 6 cycles when the predecessor set is met, a full barrier table with dispatch held and released, pred W and pred R fences behind missing accesses, and flushes of pending fences
   * - ``fence_after_atomic`` (min and large builds)
     - An LR or an AMO add at the retire pointer misses and its ownership response comes 150 cycles late, with a fence behind it whose predecessor set is R or RW, under each successor set. An LR or AMO counts as a load for R, so the fence must complete only after the op's line was owned.
   * - ``rcsc``
     - An RCsc acquire load behind an RCsc release store that misses writes back only after the store's ownership answer
   * - ``mdp_flush``, ``mdp_pair``, ``mdp_clear``
     - A load waiting on a predicted store that is then flushed, two stores of one set in one dispatch group, and a run past the predictor's periodic clearing
   * - ``mdp_flush_storm``
     - The violation stream trains the predictor for 2,000 loads, then runs 20,000 cycles with a random flush in a quarter of them, so that loads see their predicted stores flushed at every point of their wait. The retirement watchdog catches a load left waiting on a store that is gone.
   * - ``ax_single``
     - One core with the checker hook on, judged by the axiomatic checker
   * - ``amo_ops``
     - Every AMO operation on words and doublewords, with signed and unsigned edge operands, against the reference model
   * - ``amo_load``, ``sc_fail_load``
     - An AMO add and then a load of the same word, and a failed SC and then a load, which must never see the operand or the SC's data
   * - ``sc_no_lr``, ``lr_replace``, ``resv_keep``, ``lrsc_pair``
     - An SC without an LR fails, a second LR replaces the reservation, a plain store keeps it, and LR/SC pairs and increment loops succeed
   * - ``sc_flush_sweep``, ``amo_flush_sweep``
     - A flush at the op's age swept from before its commit point to after it. Flushes up to and in the commit cycle cancel the op with nothing written and the reservation cleared. Later ones are held back by the core model because ``o_amo_busy`` is high, and the op takes effect exactly once.
   * - ``lr_flush_sweep``
     - A flush at an LR's age swept from the cycle it is at the retire pointer to one past its writeback. Every flush before the writeback must be made and remove the LR with no writeback from the next cycle on, and the LR then runs again and reads the word.
   * - ``atomic_fault``
     - LR, SC and AMO with a page fault and misaligned, with the causes of the interface and no change to memory
   * - ``ax_atomic``
     - One core running LR, SC and AMO with the checker hook on, judged by the axiomatic checker
   * - ``random_atomic``
     - Random programs with LR, SC and AMO mixed in, a fifth of them with an ordering class
   * - ``random_xlate`` with seeds 28 and 112 (large build)
     - The program of ``random_xlate`` on two seeds where a flush in stage 1 removes a load on pipe 0 while pipe 1 reads the same virtual word. The data cache's assertion ``a_shared_word`` must hold, so pipe 1 never shares a bank read whose set is not its own.
   * - ``coh_hold_store``, ``coh_hold_amo``, ``coh_hold_lrsc``
     - A store, an AMO add or an LR/SC pair fetches its line while the L2 starts taking the line back 0 to 16 cycles after the fill's last data beat, one trial per offset. The op must write under its one GetM, and the line must be snooped after the write.
   * - ``coh_upgrade_flush`` (min build)
     - A flush of an AMO swept over 25 cycles, from the op reaching the retire pointer to well past its Upgrade's install. Once the node is idle no way may be left pinned.
   * - ``hold_counter_own_install`` (min build)
     - An LR/SC pair with a load of another line of the set between LR and SC, whose install has only the reserved line as its victim while a store's Upgrade pins the other way, at 6 load offsets. The install must wait until the window can have ended and follow within ``D_fill`` of its latest end, the line must leave by PutM, the SC must fail, and a second pair must fetch the line again and succeed.
   * - ``held_line_victim`` (min build)
     - A store fetches line X while an LR keeps W, the other way of the set, reserved, and a load's fill of a third line Y arrives 0 to 16 cycles after X's. While the LR window is open it takes the only hold that two snoop-queue entries allow, so X's fill opens none, and Y's install may then take X before the store's write. The test decides from the L2's events whether the window was open at X's install. The store must write under one GetM where a hold was free and under at most two where none was, reach the L2 and a later load, and write within one transaction ``T`` of the progress bound (``N`` = 1) per GetM from the first, which the SC's writeback bounds because the SC waits for the store. W must never leave while its window is open, and the SC must succeed where every install into the set came inside the window.
   * - ``held_line_lru_victim`` (min build)
     - A dirty line W sits in one way of the set, a store fetches X into the other, a load of W 0 to 7 cycles after X's Data makes X the line the pseudo-LRU would evict, and Y's fill arrives 0 to 16 cycles after X's. Each stimulus runs twice. With an LR window open on a line of another set X's fill opens no hold, and the run shows whether Y's install takes X before the store's write (a second GetM). Without the LR X is held, and the store must write under one GetM. A stimulus reaches the case when the run without a hold lost X and both runs saw the same cycles from X's Data, and the test fails unless one does. Both runs check every load and the store's value at the L2.
   * - ``compack_wait`` (min and large builds)
     - One miss per fill buffer while the L2 snoops back a dozen lines the node owns and takes every acknowledge beat 9 cycles after its valid, for six rounds. Every CompAck must be taken within the acknowledge term ``3 * F * (1 + L_A)`` of ``D_fill`` from its install.
   * - ``atomic_refused`` (min and large builds)
     - A load's fill granted S and then an AMO or LR to the line, with the fill's CompAck held back until 0 to 69 cycles after the refusal. The op's Upgrade must be refused, and its ownership request taken within the CompAck's acknowledge term plus 6 cycles and its P0 waits.
   * - ``drain_refused_fill`` (min and large builds)
     - Every way of a set holds a shared line. Loads take every fill buffer but one for other lines of the set, and a store's drain takes the last one for a further line of the set. Stores to the shared lines then drain, as many at once as the write-combine entries left allow (every way on the large build, one on the min build), while the L2 keeps all these fills back for 200 cycles of refused Upgrade requests. Every buffer must stay busy and no Upgrade or GetM of a shared line may go out before the fills, the loads must then retire within ``40 * D_fill`` of the fills' release, and the loads and stores must give their values.
   * - ``reserve_fill`` (min and large builds)
     - Loads only, with translation and the prefetcher off. One younger load per fill buffer that loads may take (``FILL_BUFFERS - 1``) misses first, and the L2 model answers the first of these 300 cycles after its GetS and the others 150 to 210 cycles later. The oldest load then misses, half of the remaining younger loads miss on new lines right after it, and the other half one a cycle from 0 to 15 cycles after the first answer begins, an offset that moves with each of six rounds. A buffer counts as free from the acceptance of its CompAck, which is no later than the design frees it. No GetS may be taken with fewer than two buffers free by that count, and no younger GetS while the oldest load waits and fewer than three are free, so the first GetS after the first CompAck must be the oldest load's. Every round must see the oldest load issue with ``FILL_BUFFERS - 1`` buffers busy, the first CompAck more than 8 cycles later, and at least one younger load issued before the oldest load's GetS. The retirement watchdog is 1,500 cycles.
   * - ``reserve_fill_odd`` (large and max builds)
     - As ``reserve_fill``, after one load that runs first, so that the oldest load of every round sits at an odd load queue index and replays on pipe 1, and with the oldest load in bank 0 like the younger loads, so that its replays meet younger loads of pipe 0 in the same bank.
   * - ``reserve_walk`` (min and large builds)
     - Loads only, on 4 KiB pages that are not in the DTLB, with the prefetcher off and the walker's answers held. Four younger loads open every walk, the oldest load then misses on a fifth page, and up to 24 younger loads on new pages issue after it, half at once and half one a cycle around the release of a single walker answer. Over six rounds that answer moves from 8 cycles after the first of these loads is released to 2 cycles before it. A slot counts as free from the acceptance of its answer. No younger walk request may be taken while the oldest load waits and fewer than two slots are free by that count, so the next request after the answer must be the oldest load's page, and it must come within 200 cycles. Every round must see the oldest load issue with four walks open and at least one younger load issued before its walk. The retirement watchdog is 1,500 cycles.
   * - ``thrash_load`` (min, small and large builds, seeds in the test list)
     - 6,000 aligned doubleword loads cycle through four lines per way of one set (8 lines on the min build), dispatched as fast as the credits allow and issued oldest first, with every L2 ready high and each answer 2 to 14 cycles after its request. The L2 model's latency window within that range is drawn again every 1,000 cycles, starting with the whole range, because only windows of a few short latencies (2 to 6 cycles, for example) bring the installs of the set close enough together to reach the fault that this test was written for. Every load must write back the model's value, and some op must retire at least once in every ``4 * (F + 1)`` line fetches (see Limits).
   * - ``thrash_store`` (min, small and large builds, seeds in the test list)
     - The same traffic with one op in six a store of 1 to 8 aligned bytes to a line of the set, so that committed stores drain into the set while the loads keep fetching. Every op must retire within the same limit, and every load and the read-back must give the model's values.
   * - ``thrash_split`` (min build, seeds in the test list)
     - The same loads, three in four of them 2 to 8 bytes that cross from a line of the set into the next line, whose set is thrashed by the same loads. Every load must write back the model's value within the same limit.
   * - ``turn_atomic`` (large, small and min builds)
     - An AMO on a line X reaches the retire pointer behind ``LQ_ENTRIES + 8`` doubleword loads of ``8 * L1_WAYS`` other lines of X's set, with as many loads behind it, in 24 rounds. The loads are dispatched as fast as the credits allow and issued oldest first, and the L2 model answers after 2 to 14 cycles in the latency windows of ``thrash_load``. Every AMO that finds X missing must have its GetM or Upgrade taken within ``12 + 5 * (F + Q)`` cycles of the cycle it is at the retire pointer with its address and data issued (*Saltpan-LSU interface*, section Forward progress, with ``L_Q`` zero). The reference model checks every load and AMO, and once X has been evicted its words at the L2 must be the model's.
   * - ``turn_drain`` (large, small and min builds)
     - The same loads, with three doubleword stores to X (one of them a release store) in place of each AMO, followed by ``3 * LQ_ENTRIES`` loads and a fence (w,rw). The L2 must take the request for X within one line fetch (``12 + 5 * (F + Q) + 14 + D_fill``) of the retirement of the round's first store, and the fence must complete within four fetches of its dispatch or of its last store's retirement, whichever is later. Both limits are the testbench's own, because the specification gives a drain no time. After X has been evicted every store must be in the L2's copy.
   * - ``keep_fill`` (min, small and large builds)
     - Loads only, the prefetcher off, with ``min(LQ_ENTRIES - 2, 4 * F)`` loads to new lines behind one older store or AMO to another new line X, whose data is held until the loads have issued. The L2 model holds the loads' answers for 300 cycles, so they fill every buffer they may take, and it must never hold more than ``F - 1`` GetS of the node. In three rounds the store then retires and drains, and its GetM must be taken within ``12 + 5 * (F + Q)`` cycles of its retirement while ``F - 1`` GetS are open. That limit is the atomic's term of *Saltpan-LSU interface* (section Forward progress, ``L_Q`` zero), which we apply to the drain because it takes the same path (a line-pipe pass that finds X missing, the buffer that loads leave, the request register) and the specification gives it no term of its own. In three rounds an AMO takes the store's place, and its GetM must be taken within ``12 + 5 * (F + Q)`` cycles of the cycle it is at the retire pointer with its operands issued, also while ``F - 1`` GetS are open. In three more the L2 holds its request ready low from the start until ``12 + 5 * (F + Q)`` cycles after the AMO is ready, so that ``F - 1`` GetS wait beside the GetM. Only the GetS already on the channel may then be taken ahead of the GetM, which must come within the same term plus that hold (``L_Q``). Every round must reach its case, and the reference model checks every value.
   * - ``replay_<program>``
     - RV64 programs (copy with misaligned ends, sort, linked list, hash table) built with the RISC-V cross compiler and run on an ISA emulator, whose logged load values every replayed load must match (see *RV64 program replays*)
   * - ``spec_first`` (large, small and min builds)
     - Four one-cycle resets, idle and under traffic. Every ready must be low in the first cycle after reset and high in the second, and a snoop, an invalidation and a full dispatch group are offered in that second cycle and must be taken then.
   * - ``meet_retire_cmpl``, ``meet_flush_retire`` (large, small and min builds)
     - A store retired in the cycle its completion is on ``o_cmpl``, and a flush in that cycle or the next. A violation must come no later than the completion, and the store must stay.
   * - ``spec_fwd_deadline`` (large, small and min builds)
     - Store address and data swept around a load's issue, with one, a partial, a crossing or three stores. Every load must write back exactly 5 cycles after its issue when the deadlines of *Saltpan-LSU interface* are met.
   * - ``meet_std_lookup``, ``meet_sta_lookup``, ``meet_sta_std``, ``meet_issue_flush`` (large, small and min builds)
     - Store data and address swept around a load's store-queue read, and operand transfers taken in the cycle of the flush that removes their op. Each load must forward or be reported, and a removed op must leave no trace.
   * - ``spec_mark_sweep`` (large, small and min builds)
     - A snoop swept from 8 cycles before to 10 after a load's issue, behind an older acquire load or an older load of the same line. A load that read the line before the snoop took it must be reported.
   * - ``spec_bad_class`` (large, small and min builds)
     - A load dispatched with a release class. The test passes only when the run stops on the assertion ``a_class_accepted`` first.
   * - ``pf_stream_p8``, ``_p24``, ``_p64``, ``_p192``, ``_m64``, ``pf_stream_4k``, ``pf_sweep2``
     - The prefetcher's stream targets (see Targets). A GetS is a prefetch when ``o_pf_fill`` is high in the next cycle, and a demand load is served unless a demand GetS of its line was open between its issue and its writeback.
   * - ``pf_off``, ``pf_random``
     - The same streams with ``i_pf_enable`` low, which must miss on every new line, and random addresses from many PCs, whose prefetch fills must stay under 2% of the loads
   * - ``pf_streams8``, ``pf_streams_many``
     - Eight streams at once, and more streams than ``PF_ENTRIES``
   * - ``pf_perm_fault``, ``pf_xlate_off``
     - A page without read permission and a walk that faults (no request, no exception, bounded walks), and streams to the ends of buffers with translation off (no request outside the page of the last demand address)
   * - ``pf_toggle``, ``pf_asid``, ``pf_budget``, ``pf_split``, ``pf_reset``, ``pf_mix``
     - The enable falling and an ASID change or invalidation with probes in flight, a demand burst while prefetches hold their budget, which must leave exactly one buffer free, a stream behind a burst that leaves it ``PF_FB_FREE`` buffers, where no prefetch may take one, or one more, where exactly one must (one of the last two on the min build), crossing loads with the queue full, a reset in mid-stream with a load in the first cycle after it, and a random mix of every kind around three streams
   * - ``pf_events``
     - The event outputs, with loads pinned to pipes in turn and translation off. A +32 stream with snoops to some prefetched lines before their first load: ``o_pf_fill`` never follows a GetS that a load waited for, and each ``o_pf_use`` pulse must come from the first demand use of a prefetched line, on the pipe of the load issued within 12 cycles before it, with a line taken by SnpUnique fetched again. Then a +64 stream against a slow L2, so that loads merge into prefetches in flight: the pulses must lie between the loads that must pulse and those that may, with at least one merge on the large and small builds
   * - ``pf_toggle_walk``
     - A +192 stream over a cold TLB while the enable falls 32 times, 0 to 15 cycles after a stream load issues, for 1 to 120 cycles. From 8 cycles after a fall until the rise there must be no prefetch GetS and no walk of a page that no issued load waits for, and prefetching must resume after the last rise
   * - ``pf_stop_resume``
     - One stream runs into pages without read permission and another into a region whose walks fault. A probe's walk must reach each, with no request and no exception, and a third stream after them is held to the stream target on the large and small builds
   * - ``pf_streams_rotate``
     - ``PF_ENTRIES`` streams take every entry, then four new PCs take over. Every stream must be prefetched at least once, and the worst new stream is held to the stream target on the large and small builds

Multi-node testbench
--------------------

``dv/multi`` puts two or four ``sp_lsu`` nodes, each with its own core and
walker model, over one L2 model that keeps a directory per line and snoops
the other nodes as *L2 protocol* gives it, with random latency and
back-pressure on every channel. Every message is checked against the
protocol. Shared words are judged by the axiomatic checker and private
addresses by the reference model. Tests are named ``top_multi_<test>_<build>``
for two nodes, on every build unless the table names the builds. Four-node
runs are named ``top_multi_<test>_four_<build>`` and run on the large and min
builds. They exist for ``random``, ``random_mixed``, ``hot_word``, ``litmus``,
``litmus_atomic``, ``amo_contend``, ``lr_sc_contend``, ``held_snoop_pass``,
``reset_holder_parked``, ``snoop_burst``, ``snoop_queue_full`` and
``store_line``, and ``amo_storm`` and ``reset_requester_parked`` run with four
nodes only.

The L2 model accepts snoop answers by snoop id, so a node may answer snoops to
different lines in any order. The testbench logs every snoop a node takes and
fails a run in which a node answers a snoop before an older open snoop of the
same line, or answers an id it has no open snoop for. A snoop that is open when
its node resets counts as answered without data, and a transaction of the
reset node stays open until every snoop it sent is answered.

The L2 model holds a PutM while a snoop of its line to the sender is
outstanding, lists the sender as none when it serves the PutM, and holds a
PutAck while a snoop of its line to the node is outstanding (which only the
knob that snoops unlisted nodes can cause). Each run prints how many requests
were served ahead of an older one of their node, how many PutMs were written
while their line was open (and how many of those came before the sender's
own CompAck), how many stale PutMs were served while their line was open, and
how many PutMs and PutAcks waited for a snoop answer.

Tests that bound a node's progress take their bound from *Saltpan-LSU
interface*, section Forward progress. The L2 model's largest latencies are
put in for the L2's terms (``L_S`` is its snoop latency plus two cycles,
``L_R`` its response latency plus four), and these tests keep the model's
acknowledge and request readies high and its response beats back to back, so
``L_A`` and ``L_Q`` are zero. ``Q`` is the testbench parameter
``SNOOP_QUEUE``, which takes the build's ``SNOOP_ENTRIES``. The core model's
time to bring the next op to the retire pointer is not in the specification,
and the testbench allows 40 cycles for it. For example, with the L2 model's
largest latencies of 20 cycles for a snoop and 30 for a response, the bound
between two ops of one node works out at 984 cycles for four min-build nodes
running AMOs on one word, and at 1,764 for four large-build nodes. Each test
prints the bound it applies on its ``progress`` lines (``make
run-top_multi_amo_contend_four_min`` and ``make
run-top_multi_amo_contend_four_large``).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random``, ``hot_word``, ``random_private``
     - Shared and private pools so that lines move between nodes, one hot word with a check of same-address order, and private pools only. All three run plain loads and stores only, ``random`` and ``random_private`` by ``+plain``. The same random runs named ``random_mixed`` and ``random_private_mixed`` mix in fences with random predecessor and successor sets, acquire and release classes, LR and SC pairs, AMO swaps and AMO adds of counter words. A mixed run fails unless every node retires an LR, SC or AMO and a fence, and its program holds ops with an acquire and with a release class
   * - ``snoop_before_compack``, ``snoop_hits_writeback``, ``stale_putm``, ``upgrade_after_losing_copy``, ``evict_during_upgrade``, ``reset_requester_during_snoop``
     - The protocol model's counterexamples, each forced with hold knobs of the L2 model and checked on the L2's message order
   * - ``reset_mid``
     - One node reset three times beside a running second node, whose accesses to the reset node's lines complete, with a dispatch in the first cycle after each reset
   * - ``acquire_snoop``
     - A snoop invalidating a line read early under an outstanding acquire, swept over 40 start offsets
   * - ``release_drain``
     - A release store with an older store missing in L1 and a younger store to a line in M, watched from the other node
   * - ``sc_after_snoop``, ``sc_after_evict`` (large and min)
     - An SC fails after another node's store took the reserved line once the hold window ended, or after the node's own fills evicted it
   * - ``hold_expiry``, ``sc_in_window`` (large and min)
     - A snoop to a reserved line is answered no earlier than the hold window allows and no later than the window plus 32 cycles, after which the SC fails, and an SC inside the window succeeds while the snoop waits
   * - ``amo_contend``, ``lr_sc_contend`` (large and min, two and four nodes)
     - Every node runs AMO adds or LR/SC increment loops on one word. Each node must complete an op within the progress bound (with the L2 model serving requests in arrival order, and with the LR's two holds for the loops), the values read must be every count exactly once, and the final count must be exact.
   * - ``litmus_atomic`` (large and min, two and four nodes)
     - The litmus files with LR, SC or AMO, among them LR, SC.aqrl and a load on two cores, store buffering and message passing ordered by AMOs or LR/SC with acquire and release, and atomicity of AMO adds and LR/SC increments
   * - ``litmus``
     - Every litmus file of ``dv/tests/cases/litmus`` without LR, SC or AMO (message passing, store buffering, load buffering, IRIW, WRC, 2+2W and others, plain, with fences and with acquire and release), 100 runs each on two nodes and 40 on four, with random timing and cache states, with an outcome histogram. A forbidden outcome or a checker verdict other than allowed fails. A file that needs more nodes than the build has is skipped with a line that says so, so the files of three and four nodes (IRIW, ISA2, RWC, WRC and CoRR3) run only on the four-node large and min builds.
   * - ``store_line``
     - Every node stores every word of one line in a random order, with a fence behind every one to three stores. Each store must have drained (its fence completed) within the progress bound of its retirement, with the L2 model serving one line's requests in arrival order.
   * - ``snoop_burst``
     - The L2 takes back eight lines of one node at once, half of them dirty. The answers must leave at one per line-pipe slot, the first within ``D_snoop`` of its snoop and each later one ending at most its own beats plus one cycle after the one before, with data exactly for the dirty lines.
   * - ``held_snoop_pass`` (large and min, two and four nodes)
     - A snoop waits for an LR's hold window while two snoops to other lines come behind it. Those must be answered within ``D_snoop`` of the progress bound from the L2 presenting them, before the held one, which is answered no earlier than ``HOLD_CYCLES`` after the LR's fill.
   * - ``snoop_queue_full``
     - Snoops to twice as many other dirty lines as the node has snoop-queue entries, and two more (at least five, and at most 13, which leaves three of the L2's 16 snoop ids for the lines of the ops), arrive one a cycle while an install, a drain and an AMO to one set are in flight, at 12 swept offsets. Every op must finish within the progress bound and every snoop within a hold and ``D_snoop`` for itself and each snoop the node can hold, and a snoop must have waited at the port while ``SNOOP_QUEUE`` snoops were open.
   * - ``amo_storm`` (large and min, four nodes)
     - One node's AMO adds (and a fourth node's) under a stream of snoops to other lines caused by two streaming nodes. Each AMO node performs each op within the progress bound, the count is exact, and every snoop to the streamed lines is answered within ``D_snoop`` of its acceptance.
   * - ``install_snoop``
     - A store fetches ownership with GetM or Upgrade while another node's request for the line waits at the L2, whose snoop then comes 0 to 15 cycles after the CompAck, so that it reaches the owner in each cycle from the CompAck until after the write. The owner asks for the line once, answers with its stored value, and answers within ``HOLD_CYCLES`` and ``D_snoop``.
   * - ``snoop_shared_states``
     - SnpShared to a line the node holds in S, and SnpShared and SnpUnique to lines it does not hold, sent by the L2 model's coarse-directory knobs. All are answered with SnoopAck, the S copy stays and the other lines are fetched as usual.
   * - ``snoop_shared_fill``
     - A node drops its E line silently and asks for it again while another node's SnpShared to it waits at the L2. The snoop meets the fill buffer before its data and is answered with SnoopAck, and the node's GetS is served after the other transaction.
   * - ``snoop_shared_hold`` (large and min)
     - A SnpShared reaches a line inside an LR's hold window. It is answered no earlier than the window allows and no later than the window plus 32 cycles, with data exactly when the line was granted M, the L2 copy is unchanged, and the SC afterwards fails.
   * - ``reset_requester_parked`` (large and min, four nodes)
     - A requester is reset while its SnpShared waits in the holder's hold window. Its transaction stays open until the holder answers, and a third node then reads the holder's value.
   * - ``reset_holder_parked`` (large and min, two and four nodes)
     - A holder is reset while another node's SnpUnique waits in its hold window. The other node's store then drains within the progress bound of the end of the reset.
   * - ``mark_same_cycle`` (large and max)
     - An acquire load and a younger load write back in one cycle on the two pipes while a SnpUnique takes the younger load's line, swept over 17 offsets. Where the younger load wrote back the old value after the snoop had been answered, it must be re-executed.
   * - ``hold_counter_cross_nodes`` (large and min)
     - Each node reserves a line with an LR, then loads the line the other node reserves and puts its SC behind that load, at 9 offsets between the two LRs. Each SnpShared must wait in its holder's window and be answered with data within ``HOLD_CYCLES`` and ``D_snoop`` of the LR's writeback. At least one SC must fail, a failed SC's second pair must succeed, and both nodes and the L2 must end with the values of the SCs that succeeded. At least one trial must have both windows run out.
   * - ``reset_seeds`` (large and min)
     - ``held_snoop_pass`` under the simulator's reset seeds 1 to 200. Every run must pass, an assertion before the first reset edge included.
   * - ``writeback_passes`` (large and min)
     - Node A fills its write-back entries with PutMs, by loads that evict more dirty lines than it has entries, while its oldest request, a GetS for Y, waits because node B holds back its CompAck for Y. Every fill behind that GetS must install and send CompAck before B's CompAck, with more PutMs taken than A has entries. Then A evicts a dirty line W while B's GetS for W has a snoop out to A, held back by the L2 model, and B's CompAck is held. A's PutM must wait while the snoop is unanswered, and after the answer, which carries the data from the write-back entry, it must be served as stale before B's CompAck.
   * - ``upgrade_pins_cross`` (min and large)
     - Each node holds ``L1_WAYS`` lines of one set in S, stores to its own lines and loads the other node's, with the L2 model sharing every line and holding back the data. After 600 cycles each node's first waiting request must be an Upgrade that waits behind the other node's open GetS. Then the data is released and every value is checked. A node whose installs found every way pinned would stop on the watchdog.
   * - ``snoop_starve`` (large, small and min)
     - Node A loads doublewords of ``3 * L1_WAYS + 2`` lines of one L1 set in turn, 6,000 loads dispatched as fast as the credits allow and issued oldest first, with the prefetcher off. The L2 model answers every GetS after 2 to 14 cycles and, every 30 to 150 cycles, takes one of these lines that lists A, as a read (SnpShared, where A owns it) or a write (SnpUnique) of another node would. Every snoop must be answered within ``D_snoop`` of its acceptance and every fill must send CompAck within ``D_fill`` of its response's last beat. The L2's values never change, so the reference model checks every load.
   * - ``snoop_starve_store`` (large, small and min)
     - Both nodes load and store doublewords of ``3 * L1_WAYS`` lines of one set in turn, each node in its own half of every line, so that the lines move between the nodes and each node's reference model checks its loads. Each node runs 2,000 ops, about one in eight a store, with a fence (predecessors W, successors RW) after every 32 to 96 ops. Every snoop must be answered within ``HOLD_CYCLES`` and ``D_snoop`` of its acceptance, because it may wait for the drain hold of its line. A fill here can wait for a write-back entry, which the progress bound leaves out, so fills and fences are held only to the retirement watchdog.
   * - ``snoop_starve_store`` with seeds 6000 and 6006 (large build without coverage)
     - Two soak seeds of the store form, named ``top_multi_snoop_starve_store_large_s6000`` and ``_s6006``, on which a node left alone after the other has finished stops retiring with committed stores that never drain. Both are known failures.
   * - ``hold_behind_installs`` (large, small and min, and ``hold_behind_installs_amo_min``)
     - Node A loads doublewords of ``8 * L1_WAYS`` lines of one set in turn (the lines of ``snoop_starve``) with the prefetcher off, and after every ``LQ_ENTRIES + 8`` loads puts an op on a line X of the same set, alternately a release store of a new value to one of words 1 to 7 and an AMO add to word 0, 32 ops in all. Node B keeps two AMO adds to word 0 of X outstanding while A runs. The L2 model serves requests in order with readies high, answers after 2 to 4 cycles and sends snoops at once. Each AMO must perform within ``B_own`` of *Saltpan-LSU interface*, section Forward progress, of the L2 taking A's first request for X, and each drain, which is seen only when its value reaches the L2, within ``B_own + L_S + D_snoop``. Every snoop must be answered within ``HOLD_CYCLES + D_snoop`` of its acceptance, and every fill must send CompAck within ``D_fill``. Loads are checked by the reference model, X by the axiomatic checker, and every AMO's old value must be read exactly once, with the exact final count. The test fails unless some op lost X to a snoop answered ``HOLD_CYCLES`` or more after X's data reached A and had to ask for it again. ``+amo_only`` makes every op an AMO. Only the large build passes (see Known failures).
   * - ``pf_snoop``, ``pf_snoop_meet`` and ``pf_random_mix`` (every build)
     - Prefetching beside another node. In ``pf_snoop_meet`` the L2 model uses a coarse directory, and as each of node A's prefetch GetS is taken, node B gets an op aimed at one of the next two lines, or at that line once it is installed. At least one snoop must meet a line while A's prefetch waits, and at least one SnpUnique must meet a line that A prefetched and has not used. ``pf_random_mix`` runs 3,000 random ops per node (fences, ordering classes, atomics, 35% shared) around two private streams per node, and both nodes must send prefetch fills. The axiomatic checker judges the values
   * - ``fill_order`` (large, small and min)
     - Node A loads doublewords of ``4 * L1_WAYS`` lines of one set in turn, 3,000 loads as in ``snoop_starve``, with no snoop and no other node running. Every fill must send CompAck within ``D_fill`` of its response's last beat.
   * - ``snoop_stream`` (large, small and min)
     - Node A loads the lines of ``fill_order`` in the same way, while the L2 model, acting for other nodes, keeps snooping A. One snoop always waits behind the one on the snoop channel, so the next is presented in the cycle after A takes the previous one and A's snoop queue stays full. The seed draws the share of SnpUnique, the rate (a new snoop in every free cycle, or in 60 or 30 percent of them), and how the snoops divide between the loaded lines, as many lines of the set that A never loads, and lines of the neighbouring set. A line whose fill has not sent CompAck, or that has a snoop open, is not snooped. Every fill must send CompAck within ``D_fill`` of its response's last beat, and every snoop must be answered within ``D_snoop`` of its acceptance, both computed from the build's parameters with ``L_A`` zero. The node sets the pace at which it takes snoops, so the stream is judged by the share of cycles in which a snoop waited on A's snoop channel, which must be at least half the rate in percent. If A retires nothing for 10,000 cycles, the stream stops and the test fails after judging the bounds. ``top_multi_snoop_stream_full_<build>`` runs seed 2 at full rate, and ``top_multi_snoop_stream_large_s110`` adds seed 110 on the large build.
   * - ``snoop_stream_aim`` (large, small and min)
     - As ``snoop_stream``, but the L2 model sends one snoop 0 to 12 cycles after the last beat of each response, so that the snoops fall at different points of the set's installs. The install's own pass through P0 cannot be seen at the ports, so the snoops are not aimed more closely than this. At least one snoop must be sent for every two fills.
   * - ``snoop_flood`` (large, small and min)
     - Node A brings four lines into its L1, one in each of four sets, and then loads doublewords of them, 3,000 loads dispatched as fast as the credits allow and issued in program order, with the prefetcher off. The L2 model, acting for other nodes that read and write 32 lines of other sets through a coarse directory, keeps a SnpShared or SnpUnique to one of those lines on A's snoop channel whenever one is due, so the next is presented in the cycle after A takes the previous one. A holds none of these lines. Every load must hit and write back the model's value, every snoop must be answered with SnoopAck within ``D_snoop`` of its acceptance, and A must take at least one snoop every three cycles. If A retires nothing for ``4 * (D_snoop + D_fill)`` cycles, the stream stops and the test fails after judging the bounds.
   * - ``snoop_set`` (large, small and min)
     - Node A loads doublewords of ``4 * L1_WAYS`` lines of one set in turn (8 on the min build), 3,000 loads dispatched as fast as the credits allow and issued in program order, with the prefetcher off. Other nodes read and write ``8 * L1_WAYS`` lines of that set, A's lines among them, through a coarse directory, so the L2 model snoops A for them (SnpShared for a read, SnpUnique for a write) and presents the next snoop as soon as A takes one. A snoop to the set therefore nearly always waits. Every fill must send CompAck within ``D_fill`` of its response's last beat, and every snoop must be answered within ``D_snoop`` of its acceptance, both with ``L_A`` zero.
   * - ``random`` with seeds 202 and 215 (large build, four nodes)
     - Two seeds of the four-node random run, named ``top_multi_random_four_large_s202`` and ``top_multi_random_four_large_s215``, on which an L2 that serves each node's requests in order deadlocks. Two nodes then stop sending CompAck while every write-back entry of each waits for a PutAck that sits behind the node's oldest Get, whose line waits for the other node's CompAck. Under an L2 that answers every PutM at once, even with a snoop of its line to the sender unanswered, ``top_multi_random_four_large_s215`` and ``top_multi_random_four_large`` stop on the LSU's write-back buffer assertion.
   * - ``upgrade_pins_cross`` with seeds 323 and 345 (large build without coverage)
     - Two seeds of the cross-pin test, named ``top_multi_upgrade_pins_cross_large_s323`` and ``top_multi_upgrade_pins_cross_large_s345``. They run on a large two-node build of their own without coverage (``build/multi_large_soak_n2``).
   * - ``writeback_passes`` with seeds 554, 568, 715 and 724 (min build)
     - Four seeds of the write-back test, named ``top_multi_writeback_passes_min_s<seed>``.
   * - ``multi_l2_nodes``, ``multi_l2_nodes_four``
     - The L2 model alone against scripted nodes at three and four nodes. The nodes park up to four snoops, answer them in random order across lines, and are reset beside parked snoops. The run fails unless each of these happens at least once, as well as a PutM that waits for the answer of a snoop of its line and a requester's PutM that is served before its own CompAck. A scripted node fails the run if a PutAck arrives while it holds an unanswered snoop of that line. A run that has not met each case after 20,000 cycles goes on for up to 60,000 more.

``axiom_selftest`` is the checker's self-test, described in *Saltpan-LSU
memory model*, section Self-test.

.. list-table:: Unit testbenches
   :header-rows: 1

   * - Test
     - Unit
     - Checks
   * - ``unit_store_queue``, ``unit_store_queue_min``
     - Store queue
     - Every forwarded byte against a model of the youngest older store, waits on exactly the right store, the three-store line-crossing load, half-drained crossing stores, completion, drain order, reset in mid-traffic
   * - ``unit_dtlb``, ``unit_dtlb_two_ports``
     - Data TLB
     - Page sizes, ASIDs and global pages, permissions with SUM and MXR, miss merging, every invalidation kind including one against a walk in flight, fault entries
   * - ``dcache_<build>``
     - Data cache
     - Hits and data, victims, pins, drain merges, bank conflicts, hot banks, the line-pipe hazards of *Design review*, reset in mid-traffic, and ownership requests that the miss unit refuses. Drains of every line of a shared set, or an atomic and drains, keep coming back refused while two fills of that set wait, and both installs must be done within the line-pipe terms of ``D_fill`` in *Saltpan-LSU interface*, section Forward progress (``5 * (F + Q + 2) + 5 * (F + Q - 1) + 9`` cycles, 74 on the min build). With every other way's Upgrade in flight, the first fill must take the line of the refused request. An ownership answer taken or refused in the cycle an install into its set is presented, or one cycle either side, must keep its line from being the victim exactly when the request was taken. The bench also drives the snoop queue's queued-without-slot state, the head bit of each load pipe and the split head's wait, and checks that a clean or missing snoop takes no bank, that a dirty snoop's answer carries the model's line, both P0 port rules, the line-write warning exactly every cycle, the head's win of a bank clash, that a waiting snoop is passed by at most F installs, and that at most Q snoops enter between two installs while an install with an open way is offered.
   * - ``dcache_refuse_<build>``
     - Data cache
     - The same run with 30% of the ownership requests of drains and atomics refused at random, each refused drain or atomic coming back for a new lookup
   * - ``unit_load_queue``, ``unit_load_queue_min``, ``unit_load_mark``
     - Load queue
     - Violation reports of the store search, same-address, acquire and fence searches against a model, perform counts, waits, and mark timing through a real load pipe
   * - ``unit_ordering``, ``unit_ordering_min``, ``unit_ordering_max``
     - Ordering unit
     - Barrier credits, every predecessor and successor combination, flushes, counts across flushes, the re-execution handshake, LR and AMO held on a miss at the retire pointer in front of fences with R or W (an SC in front of a fence with R alone must not hold it)
   * - ``unit_store_drain``, ``unit_store_drain_min``
     - Store drain
     - Release order and same-address order against a model
   * - ``unit_atomic_alu``, ``unit_atomic_<test>``, ``unit_atomic_short_random``, ``unit_atomic_long_hold``
     - Atomics unit
     - The AMO ALU against the RISC-V definitions, and the unit against models of the store queue head, the line pipe, the miss unit and load pipe 0: faults, ownership fetches, reservation and hold window at the shortest and longest legal windows, flushes at every step
   * - ``unit_sta_pipe``
     - Store-address pipe
     - Permissions, alignment faults and causes of LR, SC and AMO against those of stores, and parking: stores passing a parked store, every slot parked and one more miss, no walk slot free, flushes of parked stores, a discarded walk, split stores with either or both halves missing, and a random stream
   * - ``unit_walk_keep``
     - Store-address pipe and DTLB
     - Store halves that find every walk slot busy while two load ports miss on a new page in 95% of cycles. Each half must get its walk within the bound of *Saltpan-LSU interface* (section Store-address issue and store data), taking ``T`` as the longest walk seen from its opening lookup to its answer, and every store must write its translated address
   * - ``unit_mdp_<test>``, ``unit_mdp_short_<test>``
     - Dependence predictor
     - Training, dispatch groups, address resolve, flushes (a trained store's queue position reused after its flush, and a flush in about every other cycle), reset and clearing against a store-set model
   * - ``miss_unit_large``, ``miss_unit_small``, ``miss_unit_min``
     - Miss unit
     - Snoops in every state, write-back hits, stale PutM, upgrades that lost their copy, snoops before and after CompAck and reset during a snoop, each also under acknowledge back-pressure, then snoop answers and CompAcks sharing the channel, the atomics unit's ownership requests with their merges, refusals and turns with the drain, a snoop burst, snoops passing a parked one, same-line order, a full snoop queue and reset with parked snoops. Fill-buffer allocation against a model of its rules: the last free buffer refused to loads and prefetches and taken by the drain or the atomics unit, one buffer left free when two loads ask at two free, three needed by other loads while the head load waits, the prefetch budget, the room signals for loads at zero to three free buffers, and the atomics unit's request sent next on the request channel ahead of waiting GetS, GetM and PutM requests
   * - ``ram_<shape>``, ``ram_<shape>_4state``
     - RAM wrapper
     - Random reads and writes at every shape the builds use and at the legal extremes, two-state and four-state

Targets
-------

Each target test prints a line starting with ``TARGET`` and fails when the
target is missed. The figures in the README come from those lines.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - Test
   * - Load-to-use, aligned L1 and TLB hit
     - 4 cycles, from acceptance on the issue port to data on the writeback port
     - ``top_target_lat4_<build>``
   * - Load-to-use, bytes from older stores, merges of up to four stores
     - 5 cycles
     - ``top_target_lat5_<build>``
   * - Large build, random hits with 10% bank conflicts, 10,000 cycles
     - At least 90% of two loads and one store a cycle
     - ``top_target_throughput_large``
   * - Ordering-violation flushes, 10% of loads aliasing a late store
     - Fewer than 2 per 1,000 loads after warm-up
     - ``top_target_mdp_<build>``, judged on the large build
   * - Prefetch coverage of one stream, strides +8, +24, +64, +192 and -64 bytes, 2,000 loads, cold TLB over 4 KiB pages, L2 at 30 cycles and walker at 20, one load every 8 cycles (large) or 16 (small)
     - At least 90% of the loads after the first 16 served by the L1 or a prefetch's fill buffer
     - ``top_pf_stream_<stride>_<build>``, judged on the large and small builds
   * - The same for 40 loads at +4 KiB over pages the TLB holds, and for a second sweep over a buffer larger than the L1
     - As above
     - ``top_pf_stream_4k_<build>``, ``top_pf_sweep2_<build>``, judged on the large and small builds
   * - Random addresses from many PCs
     - Prefetch fills under 2% of the loads
     - ``top_pf_random_<build>``

Random programs
---------------

The programs of ``random``, ``random_xlate`` and ``random_hot`` mix sizes,
alignments, line and page crossings, aliasing, flushes, misses and evictions
with the ordering operations. About one op in 60 is a fence with random
predecessor and successor sets, a tenth of the loads and stores carry an
acquire or a release class, and one op in 25 is an LR, an SC, an AMO of any
operation or an LR/SC increment loop, a fifth of them with a class. Fences go
out against ``o_bar_free`` on every build. ``FENCES=0`` drops them at
dispatch instead, and counts them in the summary. Every load, LR, SC and AMO
is checked by the reference model as in the other tests. A run fails unless
it retires a fence (with fences on), an LR, SC or AMO, an op with an acquire
class and one with a release class. Because the model
cannot see evictions, it lets any SC of these programs fail, and only the
directed tests require an SC after its LR to succeed.

Predictor stream
----------------

``target_mdp`` runs the stream of the predictor target. Four loops, each of
three stores and twenty loads with their own PCs (92 static PCs), run in
blocks of 25 iterations in turn. Every store address issues 20 cycles late,
and two loads of every iteration (10% of the loads) read the word that an
older store of the same iteration writes. Which load pairs with which store
changes every 150 iterations of a loop, and one load PC of each loop takes
the place of the second pair in a fifth of its iterations, so that it aliases
only sometimes. The program grows while it runs.

After 4,000 loads of warm-up the test prints the violation flushes and
reports seen so far, and fails if there was none, since the stream would then
not alias. The measured window follows. Iterations are pushed for 135,168
cycles (two clearing periods of 65,536 cycles and 4,096 more), so the window
holds at least two clearings of the predictor's table, and the program then
runs to its end. The ``TARGET`` line gives the violation flushes per 1,000
loads retired in the window, with its cycles (the drain at the end included),
its loads and its aliasing loads.

Soaks
-----

The test list runs each random test on a few fixed seeds. A soak runs one
test under a range of seeds on one build, outside the test list, and counts
the runs that pass and fail:

.. code-block:: sh

   make soak-top SOAK_TEST=random SOAK_BUILD=min SOAK_FIRST=5000 SOAK_COUNT=100 TB_COVERAGE=0
   make soak-multi SOAK_TEST=litmus SOAK_BUILD=large SOAK_NODES=4 SOAK_ARGS=+litmus_runs=40

The seed sets both the test's random choices and the simulator's initial
state, so a failing seed can be run again on its own as ``Vtb_top +test=random
+seed=5017 +verilator+rand+reset+2 +verilator+seed+5017``. A run passes when
the simulator exits with 0 and has printed the test's PASS line. A time-out or
a crash counts as a failure. Every failing seed is run once more, and the
summary says whether the failure repeats. The target fails when any seed
failed.

Each seed runs in a folder of its own, ``s<seed>`` under
``build/soak/<build folder>/<test>``, which keeps its log. ``results.txt``
beside them has a line per seed, with the first error of a failing one, and
``summary.txt`` the counts and the cycles of the runs that passed.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``SOAK_TEST``
     - ``random``
     - The test. For ``soak-multi`` the names ``random``, ``random_private``,
       ``random_mixed``, ``random_private_mixed``, ``litmus`` and
       ``litmus_atomic`` bring the plusargs they have in the test list.
   * - ``SOAK_BUILD``, ``SOAK_NODES``
     - ``large``, 2
     - The build, and for ``soak-multi`` the number of nodes
   * - ``SOAK_FIRST``, ``SOAK_COUNT``
     - 1000, 100
     - The first seed and the number of seeds
   * - ``SOAK_JOBS``
     - 2
     - Runs at a time
   * - ``SOAK_TIMEOUT``
     - ``TEST_TIMEOUT`` (1,800 s)
     - Wall-clock limit of one run
   * - ``SOAK_ARGS``
     - none
     - Further plusargs

The single-node soak uses the simulator build of ``make test``.
``TB_COVERAGE=0`` makes that build faster to compile and run, but ``make
coverage`` then finds no data for the build until it is made again with
coverage.

Planted faults
--------------

``dv/mutants`` holds the one-line faults of the mutation check.
``make mutants``, which CI runs, applies each to a copy of the RTL and runs
the test named in its row. The table, the draw and the run are described in
*Mutants*. The equivalence proofs of surviving faults (``make mutant-proofs``)
are not part of CI.

Formal proofs
-------------

``make formal`` runs two proofs with SymbiYosys at small sizes: the store
queue's forwarding select at 4 entries and the store drain's write and
release order at 2 write-combine entries. *Formal proofs* gives the
harnesses, their properties, depths and limits. CI runs the proofs.
``make formal-sim-<name>`` runs a harness once in the two-state simulator,
so that the concurrent forms of its properties and the unit's own assertions
run too, and ``make sim4`` runs each harness the same way in the four-state
simulator (``formal_<name>_4state``). The two-state runs are not part of CI,
and the four-state runs are, with ``make sim4``.

Protocol models
---------------

``make model`` checks the two Murphi models of *L2 protocol* with rumur, one
of the coherence protocol between the nodes and the L2 and one of a node's
line pipe. It runs them at nine sizes, and then runs each of the 22
counterexamples in ``dv/tests/cases/protocol`` with the rule that prevents it
switched off, where the model must report the case's error. The directed
multi-node tests, the data cache's testbench and the top-level tests
``hold_counter_own_install``, ``held_line_victim`` and
``held_line_lru_victim`` force several of these cases on the RTL (see *Design
review*). ``make model`` needs the rumur package and is not part of CI.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL on the four
builds, from most of the directed and random top-level tests and the directed
two-node tests (*Coverage* names the runs). The test builds carry the
coverage, so the data comes from the runs of ``make test`` and only missing or
failed runs are repeated. The target is 90% of lines and of branches in each
build, after the exclusions in ``dv/coverage/exclusions.txt``, each with its
reason. Every cover point below must be hit at least once, and so must every
bin of the testbench's covergroups (``dv/tb/tb_cover.sv``) unless *Coverage*
lists it with its reason in its section Bins never hit. *Coverage* also
describes the covergroups and the checks.

The covergroups follow the rules of the interface and the memory model: the
ordering class of a load against hit, miss and forwarding, the number of
stores merged into one load, fence predecessor against successor sets, snoop
kind against the line's state and against what is pending on the line, every
queue and table full with a request arriving as far as the ports show it,
split halves against a TLB miss on each half and forwarding, and LR, SC and
AMO against size, SC success and flush timing around the commit point.

Cover points
------------

Each point is a ``cover property`` in the RTL and stands for one of the
required corner cases, or for an event that a test is built
around.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Test built for it
   * - ``c_split_stores_and_cache``
     - A split load writes back with bytes from stores in both halves and bytes from the cache
     - ``top_corner_split3_<build>``
   * - ``c_fwd_two_stores``
     - One half of a load takes bytes from two different older stores
     - ``top_corner_split3_<build>``, ``top_target_lat5_<build>``
   * - ``c_store_hit_after_forward``
     - A store address resolves and hits a younger load that forwarded every overlapping byte from an even older store
     - ``top_corner_late_sta_<build>``
   * - ``c_acquire_reexec``
     - An acquire load writes back and finds a younger performed load that a snoop has marked
     - ``top_multi_acquire_snoop_<build>``
   * - ``c_split_second_tlb_miss``
     - The second half of a split load misses the DTLB while the first half hits
     - ``top_corner_split_tlb_<build>``
   * - ``c_flush_at_sc_commit``
     - A flush removes a succeeding SC in the cycle of its commit point
     - ``top_sc_flush_sweep_<build>``
   * - ``c_hold_window_ends``
     - The hold window of an LR runs out before its SC
     - ``top_multi_hold_expiry_large``, ``top_multi_hold_expiry_min``

Four-state and gate-level runs
------------------------------

In two states an unknown bit becomes a random value, so a register that is
read before it is ever written can go unnoticed as long as the value happens
not to matter. ``make sim4`` runs the top-level testbench in a four-state
simulator instead, where every register and RAM word starts unknown and stays
so until it is written. It runs the directed tests of the top-level list other
than ``target_throughput`` on the large and min builds, with
``late_sta_head``, ``miss_sleep``, ``coh_upgrade_flush`` and
``drain_refused_fill`` where they apply, ``random`` with seed 1 on both
builds, and ``reset_mid`` once more on both builds under the strict check
below (``top_reset_mid_strict_<build>_4state``). It also runs the two formal
harnesses (see Formal proofs). The directed tests that run
on some builds only (``sta_park_starve``, ``fence_after_atomic``,
``hold_counter_own_install``, ``held_line_victim``, ``held_line_lru_victim``,
``compack_wait`` and ``atomic_refused``) run where their build is large or
min. The replays are not among them. The tests are named
``top_<test>_<build>_4state``, and the random run
``top_random_<build>_s1_4state``. Two run at a time (``SIM4_JOBS``), and each
compiles from source in a few seconds. ``make ci`` runs ``make sim4`` after
coverage with one test per core. ``make gls`` is not part of ``make test`` or
CI.

``make gls`` synthesizes the large build with the synthesis script of
``make synth``, writes the netlist to ``build/gls/large/``, and runs
``target_lat4``, ``random`` with seed 1 and ``reset_mid`` under the strict
check on it from unknown values, with the PDK's cell models at the typical
corner and without timing, and with the SRAM macros' behavioural models. The
testbench is the same, with ``TB_NETLIST`` defined because the netlist has its
parameters built in. The tests are ``top_target_lat4_large_gls``,
``top_random_large_s1_gls`` and ``top_reset_mid_strict_large_gls``.

Unknown-value checks
~~~~~~~~~~~~~~~~~~~~

``tb_xcheck`` sits in the testbench beside the LSU and watches every port of
``sp_lsu`` at every clock edge, from the edge after the first one that samples
``i_rst_n`` low (when the registered outputs have taken their reset values).
An unknown bit is an error of the test, which then fails. In two states the
checks compile and never fire.

.. list-table::
   :header-rows: 1

   * - Signals
     - Known
   * - ``i_rst_n``
     - every cycle, from the start
   * - ``o_rst_status``, credits and tails, ``o_amo_busy``, ``i_xlate``, every valid and ready of both directions
     - every cycle
   * - ``i_retire_age``
     - every cycle outside reset
   * - Dispatch slot, issue, store data, flush, TLB invalidate, walker and L2 payloads
     - while their valid is high
   * - ``o_wb_lq_idx``, ``o_wb_age``, ``o_wb_rd``, ``o_wb_fault``, ``o_cmpl[j].age``, ``o_cmpl[j].fault``, ``o_viol_age``
     - while their valid is high
   * - ``o_wb_data``
     - while ``o_wb_valid`` is high for a load that did not fault
   * - ``o_wb_cause``, ``o_wb_tval``, ``o_cmpl[j].cause``, ``o_cmpl[j].tval``
     - while the valid is high for a result that faulted
   * - Every payload output
     - while its valid is low, in every cycle outside reset, under ``+x_strict`` only

A writeback or completion at or younger than a flush in the same cycle is
dropped by the core, so its data and fault report are not checked. By
default cause and tval are checked only on a result that faulted and data
only on one that did not. ``+x_strict`` checks all three on every writeback
and completion that the core keeps, and every payload while its valid is low,
against the interface's rule that every output is known from the first cycle
after reset. It also checks the values that the interface gives: zero cause
and tval on a result without a fault, zero data on a writeback with a fault,
zero writeback, completion, violation and walker-request payloads while their
valid is low, and an idle acknowledge that reads as a CompAck with zero data,
last set and the id of the last CompAck (zero after reset). The idle L2
request is checked as known but not for its value.

The valids, readies and credits are the registers that the checks reach from
the ports. Internal state is not checked by name. A register that holds an
unknown value without reaching a port in these tests is not found.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Make target
   * - Four-state RTL, large and min builds, and the two formal harnesses
     - 133 of 133 passed, both strict runs included
     - ``make sim4``
   * - Gate-level, large build (543,456 cells) and small build (364,757 cells)
     - All three passed on each (``target_lat4``, ``random`` with seed 1 and
       the strict ``reset_mid``)
     - ``make gls``, ``make gls GLS_BUILD=small``

Netlist builds (``TB_NETLIST``) leave out the coverage module's reads of the
top's parameters and the tests that read unit registers, which a flat netlist
does not have.

The simulator also warns of ``unique case`` statements with no matching item
in the miss unit at time 0, before the first clock edge, while every register
is still unknown. These are not errors.

Known failures
--------------

``dv/known_failures.txt`` lists five tests, each with the reason, and
*Saltpan-LSU known issues* explains them. ``hold_behind_installs`` on the
min build (both forms) and the two soak seeds of ``snoop_starve_store`` on
the large build stop on the retirement watchdog, because a drain or atomic
is kept out of its line's set while installs of that set are offered.
``hold_behind_installs`` on the small build fails because no hold runs out
there, so its case is not reached. The directed multi-node tests
``upgrade_pins_cross`` and ``writeback_passes`` wait on the L2 model for the
order of requests that their case needs, so every seed reaches the case.

Limits
------

Toggle coverage is not measured, and coverage leaves out the four-node runs
and the litmus runs. The write-combine entries have no covergroup bin for
being full, because nothing at the ports shows how many are open. The
covergroup counts a load's bytes as forwarded only when their store was still
uncommitted at the load's writeback, so merges from committed stores that
have not drained count as cache bytes. The L2 can only snoop a node after the
CompAck of its fill, so ``install_snoop`` reaches the cycles from the CompAck
to the write, and not those between the install and the CompAck. The data
cache's testbench refuses ownership requests at random or for the length of a
directed case, and not from a count of free fill buffers. Its install bound
takes ``F`` as the build's fill buffers and counts a group of ``Q`` snoops,
although only two installs and no snoop wait in those cases, so it is looser
than their own wait by ``5 * (F - 2 + Q)`` cycles.

The models in the testbenches of the ordering unit, and of the atomics unit's
hold, reservation and busy, were written together with those units, so they
are not independent of them. Only the AMO ALU's reference is. The flush
sweeps of SC and AMO take the commit point from a calibration run and assume
the same timing in every trial.

The core model's fence check in random programs treats an older LR or AMO as
a store only. That a fence with R in its predecessor set waits for an older
LR or AMO is checked by ``top_fence_after_atomic_<build>`` (large and min) and
by the ordering unit's own testbench. The core model also allows
``o_amo_busy`` from the cycle after the op is ready at the retire pointer,
because it cannot see the commit point.

Three bounds are the testbench's own and not figures of the specification:
the last 12 cycles of ``top_sta_park_starve_<build>``, from the walk's answer
to the store's completion, the 40 cycles that the multi-node contention tests
allow the core model to bring the next op to the retire pointer, and the 4 of
300 cycles with the issue ready low that ``miss_sleep`` allows. The retirement
limit of the ``thrash`` tests is also the testbench's own, because the
specification gives no time for a load. It is built from the terms of the
progress bound in *Saltpan-LSU interface*, section Forward progress. One line
fetch takes at most ``12 + 5 * (F + Q) + 3 * L_Q`` cycles to the request, the L2's
latency of 14 and ``D_fill``, with ``L_Q`` and ``L_A`` zero because the L2
model holds every ready high. The oldest op may wait for every fill buffer to
turn over once and for its own fetch, and the limit is four times that, which
is 2,840 cycles on the min build and 26,384 on the large one. A run with
``+thrash_limit=N`` goes on past the limit to ``N`` cycles, and still fails,
to tell a slow set from one whose oldest load never writes back. The contention
tests also bound progress only with the L2 model serving requests in arrival
order and its readies high.

Some cases are reached only narrowly or by few tests.
``top_held_line_lru_victim_min`` reaches its case (a held drain line that the
pseudo-LRU would evict when the next install of its set arrives) in 4 of its
136 stimuli (``make run-top_held_line_lru_victim_min``), because the window
between the line's install and the drain's write is about three cycles wide. A
timing change in the line pipe can leave the case unreached, and the test then
fails. ``top_drain_refused_fill_<build>`` (large and min) checks that refused
drains do not keep a set closed to installs, but its bound of ``40 * D_fill``
catches a hang, not a slow case. The cache refuses an Upgrade that would pin
the last open way from a count that can include ops whose answers are not
taken. In random traffic such refusals occur on the min build only, and with
four and eight ways only the directed cases of ``dcache_<build>`` and
``top_multi_upgrade_pins_cross_<build>`` reach them.

No test is known to reach a split head load that waits while installs come
every second cycle, or a stream of drains or atomics into the set of an
offered install that would keep it out. The line pipe's assertion
``a_writes_spaced`` checks the spacing of writes in every test, and the rule
for drains and atomics rests on reasoning. That an offered install never
waits for a write-back entry is also argued from the miss unit's rule, not
tested (*Design review*).

Elaboration (``make elab``) warns, at 19 places on each of the large and min
builds, that a read of a store-queue array (or of the predictor's copy of it)
can pass the end of its 56 or 12 entries, where a netlist gives any value. The
small and max builds, with 16 and 64 entries, give no such warning. The tool
names only the first read of each array in a module, but every read of these
arrays takes its index from a queue position kept in range by the pointer
wrap, a one-hot pick, or a port index whose value is used only while its valid
is high, and assertions check this in simulation. The store queue's read of
the entry size, kind and age for the store-address pipe is checked only when
the op reaches the queue. The warnings are not waived in the tool.

No test and no model run reaches the second deadlock that the PutM rule
removes (*L2 protocol*, section Per-line service and the PutM rule), because
the message model has one fill buffer and one write-back entry per node. No
test runs a node out of its 16 snoop ids, so the L2's wait for a free snoop id
is never exercised, and a requester's own PutM ahead of its CompAck happens
only in ``multi_l2_nodes`` and the model, never in runs of the RTL. The
multi-node reset test judges shared words only by a weaker check, which takes
the initial value or a value that the reset node stored.

The relaxed outcome of plain load buffering is never seen in the litmus runs
of any build, because a store drains only after it retires, which is after
every older load has performed. Nor were MP with an ordered writer ("1 0"), S
("1 2"), SB with AMOs ("0 0 0 0") or several LR/SC outcomes with a failed SC,
which the model allows. The litmus tests therefore show that forbidden
outcomes do not occur, not that every allowed one can.
