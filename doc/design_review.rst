Design review
=============

Each row is a fault in the architecture or the design, shown by a concrete
failing case, with its severity, the fix that the design carries or the
reason for none, and the test or run that covers it. A test name with
``<build>`` runs on the large, small, min and max builds, and a row names the
builds where a test runs on fewer. The protocol model runs and cases are
those of ``make model``, which runs outside CI, and are described in
*L2 protocol*. The proofs are those of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 36 10 30 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A drain's merged word waits in a bank write queue while loads hold the bank. A second drain, a snoop or a dirty-victim read of the same line passes P0 and reads the old word, so a store is lost or a stale line goes to the L2.
     - data corruption
     - P0 refuses an op whose line or victim line matches a queued write or a parked read. A refused op pushes the queue ahead of loads.
     - ``dcache_<build>`` (a dirty-victim read behind a queued word, a snoop behind a queued write and behind a parked read, and an AMO behind a queued or parked drain word, each under loads on that bank); ``top_bank_drain_<build>`` (byte stores to one word of each of 32 lines, drained while loads of that word keep its bank busy); the ``line_pipe`` model run and its ``line_pipe_snoop_behind_queued_write`` case
   * - A committed store waits hundreds of cycles for ownership while the core retires past it. The 9-bit ages wrap, so a flush or a same-address load treats the committed store as younger.
     - data corruption
     - Loads and stores are ordered by queue position recorded at dispatch. Ages are compared only on uncommitted entries, and committed stores are never flushed.
     - ``top_dr2_drain_wrap_<build>``
   * - A line in S with an Upgrade in flight is evicted by two load fills to its set. The UpgradeAck then leaves M over a line that is gone, or the fill hangs.
     - data corruption
     - Victim selection skips lines with an Upgrade in flight. An install that finds every way pinned waits outside the line pipe.
     - ``top_upgrade_<build>``; ``dcache_<build>`` (an install into a set whose other ways hold lines with Upgrades in flight takes the one open line); the ``evict_during_upgrade`` and ``line_pipe_evict_during_upgrade`` model cases
   * - A younger load to the address of an older AMO or SC reads the old value, or forwards the AMO's operand or a failed SC's data.
     - data corruption
     - SC and AMO resolve their address through the store-address pipe and never forward. An overlapping younger load waits until the op performs.
     - ``top_amo_load_<build>`` (AMO add, then a load of the same word), ``top_sc_fail_load_<build>`` (failed SC, then a load), ``top_random_atomic_<build>_s1`` and ``top_random_atomic_<build>_s2``
   * - A four-bank predictor table with one read per bank loses the same slot's lookup in every loop iteration, so a load in that slot is never predicted and the violation target is missed.
     - target missed
     - The store-set table is in flops with four read ports for dispatch, one per slot.
     - ``top_target_mdp_large`` (four loops of three stores and twenty loads, dispatched in groups of up to four ops, judged against the target)
   * - A load in stage 2 sees a store's data missing while the data port writes it in the same cycle. It sleeps on an event that has already passed and the core hangs. The same can happen with a fill install or a walker response during the load's trip down the pipe.
     - hang
     - Every wait is a level, checked at sleep time and in every cycle after.
     - ``top_dr6_std_race_<build>``, ``top_dr6_fill_race_<build>``, ``top_dr6_walk_race_<build>``; ``top_random_<build>_s1`` to ``top_random_<build>_s3`` under the retirement watchdog
   * - A snoop invalidates a line in P4 while a younger load to it is in stage 2 reading the old state. The load is not marked, and an acquire lets it stand.
     - ordering violation
     - The mark is taken in the P4 cycle and covers loads in stages 2 to 4 as well as the load queue.
     - ``top_multi_acquire_snoop_<build>`` (the snoop swept over 40 points); ``unit_load_mark`` (a mark 0 to 8 cycles after issue, through a real load pipe); the message-passing litmus files with acquire in ``top_multi_litmus_<build>``
   * - One LSU is reset in mid-traffic beside a running L2. A response arrives on a port with no ready, or the L2 later trusts the reset node for dirty data.
     - missed requirement
     - Every inbound channel has a ready, low in reset and the cycle after. A reset-status output tells the L2 and the walker to drop the node. Dirty lines are lost unless software cleans them first.
     - ``top_reset_mid_<build>`` with the L2 model running; ``top_multi_reset_mid_<build>`` (one node reset three times beside a running second node)
   * - Most random stores are sub-word and need a read for their merge. A read lost to a load stalls the only line pipe, and the large build falls short of its throughput target.
     - target missed
     - A lost partial read parks in a per-bank read slot and completes there while the line pipe keeps issuing.
     - ``top_target_throughput_large``, with mixed store sizes
   * - A fill's P4 tag write meets another op's P1 tag read on the one-port tag copy, and two whole-line ops can both claim every bank in one cycle.
     - not buildable
     - P0 leaves a P1 slot empty when its access would meet a P4 tag or whole-line write. A snoop, whose data read falls in P3, is not taken while P1 holds an op that writes the arrays in P4, and an op that reads in P1 is not taken while P2 holds a snoop.
     - Assertions ``a_tag_port``, ``a_line_port`` and ``a_one_line_read`` of ``sp_dcache_line_pipe``, ``a_snoop_not_behind_write`` and ``a_read_not_behind_snoop`` of ``sp_dcache_lp_select`` and ``a_data_one_access`` of ``sp_dcache``, on in every test; ``dcache_<build>`` (ops presented in an install's P3 cycle); ``top_fb_exhaust_<build>``; the ``line_pipe_tag_port`` model case
   * - Fill-buffer data in a one-port macro cannot take a beat every cycle and feed installs.
     - not buildable
     - Fill-buffer data stays in flops.
     - ``top_fb_exhaust_<build>``
   * - Two open write-combine entries exist for one line, an older one and a release's. A younger store to the same word merges into the older one and becomes visible before the release.
     - ordering violation
     - A committed store merges only into the youngest open entry of its line.
     - ``unit_store_drain`` (one word written on both sides of a release); the ``store_drain_order`` proof of ``make formal``
   * - A snoop held by the reservation window sits in the line pipe, where snoops have priority, and blocks the SC that would release it.
     - hang
     - A held snoop waits in its snoop-queue entry, outside the line pipe.
     - ``top_multi_sc_in_window_large`` and ``top_multi_sc_in_window_min`` (LR, a snoop to the reserved line, then the SC inside the window succeeds while the snoop waits); ``top_multi_hold_expiry_large`` and ``top_multi_hold_expiry_min``; ``dcache_<build>`` (a held snoop waits outside the line pipe while a drain of that line passes)
   * - A line-crossing store has drained one half while the other waits for a miss. A younger store to the same bytes drains and stops forwarding, and a later load takes the stale bytes of the older, half-drained store.
     - data corruption
     - Each half of a store queue entry has its own drained bit and stops forwarding once its own bytes are readable. The entry is freed when both are drained.
     - ``unit_store_queue``, ``unit_store_queue_min`` (half-drained line-crossing store)
   * - A store completes before its violation search. A core that retires several instructions a cycle retires the store and a wrong younger load together, and the violation then names a retired load.
     - data corruption
     - Store completion is reported only after the search, in the same cycle as any violation it finds or later. A load retires no earlier than the second cycle after its writeback.
     - ``top_corner_late_sta_<build>`` and the random tests, with the core model retiring at the earliest cycle the interface allows
   * - A walk in flight when a TLB invalidation is accepted returns the old PTE and is installed, so the invalidated translation stays in use.
     - data corruption
     - Every walk in flight at an accepted invalidation is discarded on return, and its waiters walk again.
     - ``unit_dtlb`` (invalidation against a walk in flight); ``top_tlbi_walk_<build>``
   * - An SC with acquire semantics does not re-execute younger marked loads, so two cores running LR, SC.aqrl, load can both read 0.
     - ordering violation
     - An SC with an acquire class joins the acquire rule: when it performs, younger performed marked loads re-execute. The LSU applies the rule to every LR, SC and AMO, whatever its class.
     - Litmus file ``sb_lr_sc_aqrl`` (LR, SC.aqrl, load on two cores) and the other litmus files with LR, SC or AMO, in ``top_multi_litmus_atomic_large``, ``top_multi_litmus_atomic_min``, ``top_multi_litmus_atomic_four_large`` and ``top_multi_litmus_atomic_four_min``
   * - Fences have no credit, so a run of fences behind a store miss overflows the barrier table and one is lost.
     - hang
     - The barrier table has a registered free count, ``o_bar_free``, with the rules of the queue credits.
     - ``top_fence_table_<build>`` (table full behind a held GetM, dispatch held and released); ``unit_ordering``, ``unit_ordering_min``, ``unit_ordering_max``
   * - Stores younger than a release drain before the release's predecessors, because only the release itself is held back.
     - ordering violation
     - Every store younger than a release is held out of draining, and out of entries older than the release, until every store older than the release has drained.
     - ``unit_store_drain`` (a release with an older store missing and a younger store to a line in M); ``top_multi_release_drain_<build>``; the 2+2W litmus file with release in ``top_multi_litmus_<build>``; the ``store_drain_order`` proof of ``make formal``
   * - Two installs to one set can pick the same invalid way, because the P0 refusal compares lines and a free way has none.
     - data corruption
     - The cache refuses an install while anything in its set is in the line pipe.
     - ``dcache_<build>`` (second install presented while the first is in P1 to P4); the ``line_pipe_install_same_way`` model case
   * - With three or more ways, a drain reaches P4 with its bank write queue full while a whole-line read takes every bank, so the queue overflows.
     - data corruption
     - A drain's words enter the bank write queue at P0, and only when the queue has room.
     - ``dcache_<build>`` (byte drains filling a bank queue under loads, then an install with a dirty victim). The ``line_pipe_three_ways`` model run and its ``line_pipe_write_queue_full`` case check the same overflow under the model's own rule, which issues no snoop or victim read at P0 while a drain is in P3, not under the design's.
   * - A plain load or store carries an ordering class that is both acquire and release. The load waits only for RCsc release stores, and the store holds no younger load, so store buffering with such ops gives a forbidden result.
     - ordering violation
     - The interface allows acquire classes only on loads, release classes only on stores and the combined class only on LR, SC and AMO, as the instructions carry them. Dispatch checks it with an assertion.
     - Assertion ``a_class_accepted`` of ``sp_dispatch``, on in every test
   * - A store that misses the TLB holds the store-address port for its whole walk, tens to hundreds of cycles, while the core has a store address ready every cycle. Every younger store, and every load that needs its bytes, waits behind the walk.
     - throughput
     - Missing stores park in four slots, one per walk in flight, and the port keeps taking store addresses. A parked store returns through the pipe when its walk slot frees.
     - ``unit_sta_pipe`` (stores passing a parked store, every slot parked and one more miss, no walk slot free, flushes of parked stores, a discarded walk, split stores with either or both halves missing, a random stream); ``top_sta_park_pass_<build>``, ``top_sta_park_full_<build>``, ``top_sta_park_flush_<build>``, ``top_sta_park_tlbi_<build>``, ``top_sta_park_split_<build>``
   * - A drain that had to fetch ownership loses the line to a snoop from another node before it writes, asks again, and loses it again, so under steady snoops a store never drains.
     - livelock
     - A fill fetched for a drain holds snoops to its line from its install in E or M until the drain's first write of the line performs, for at most ``HOLD_CYCLES``. The counter ends the hold, so holds in two nodes never wait on each other. The held drain goes ahead of snoops at P0, and the held line is never a victim.
     - ``top_coh_hold_store_<build>`` (the L2 starts taking the line back 0 to 16 cycles after the fill's last data beat, one trial per offset, and the store must write under its one GetM); ``top_multi_store_line_<build>``, ``top_multi_store_line_four_large`` and ``top_multi_store_line_four_min`` (every node storing to every word of one line, each store checked against the bound of *Saltpan-LSU interface*, section Forward progress); the ``install_hold``, ``hold_counter_own_install`` and ``hold_counter_cross_nodes`` model cases
   * - Four nodes contend for one word with AMOs or LR/SC pairs, and one node waits longer than the progress bound between two of its ops.
     - hang
     - None in the design. The bound of *Saltpan-LSU interface* (section Forward progress) defines every term and assumes an L2 that serves the ownership requests for one line in the order it accepted them. The L2 model keeps that order.
     - ``top_multi_amo_contend_<n>`` and ``top_multi_lr_sc_contend_<n>``, where ``<n>`` is ``large``, ``min``, ``four_large`` and ``four_min``
   * - Node Y resets while its snoop waits at node X under a hold. The L2 drops Y's transaction, and X's late answer carries the only copy of the line, or a later snoop finds a stale line.
     - lost store, hang
     - A snoop outstanding at a node that resets counts as answered with SnoopAck and no data. A transaction of a node that resets stays open at the L2 until its snoops are answered, and data they return is written into the L2. *L2 protocol* states both rules, and the L2 model keeps them.
     - ``top_multi_reset_requester_parked_four_large`` and ``top_multi_reset_requester_parked_four_min`` (a third node must then read the holder's value); ``top_multi_reset_holder_parked_<n>``, where ``<n>`` is ``large``, ``min``, ``four_large`` and ``four_min``; the ``coherence_resets`` model run and the ``reset_holder_during_snoop``, ``reset_requester_during_snoop`` and ``reset_requester_keeps_snoop_data`` model cases
   * - A steady stream of snoops to other lines keeps a held op out of P0, because snoops go first, until its hold expires and the waiting snoop takes the line.
     - livelock
     - A held op that is ready goes ahead of snoops, and of installs to other sets, at P0. A held line is never chosen as a victim while its hold lasts.
     - ``top_multi_amo_storm_four_large`` and ``top_multi_amo_storm_four_min`` (a held AMO under snoops caused by two streaming nodes, checked against the bound); ``top_held_line_lru_victim_min`` (a held drain line that the pseudo-LRU would evict, with a fill of its set arriving while it is held, must be written under one GetM); the ``line_pipe_storm`` model run and the ``line_pipe_held_first`` and ``held_line_victim`` cases
   * - A store's LFST write, if delayed by a cycle, lands after a flush that removed the store. A later load of the set then waits on whatever younger store takes the same queue position, which can depend on the load, and the core hangs.
     - hang
     - The store-set table is read, and the LFST written, in the dispatch cycle, so no predictor stage is delayed. A flush drops the LFST entries of removed stores one cycle later, and nothing is dispatched in that cycle, so no load reads a dropped entry. Assertions ``a_no_dispatch_after_flush`` and ``a_flush_drops_younger`` of ``sp_mdp`` check both.
     - ``unit_mdp_flush`` (a waiting load and its store flushed, and flushes between two sets' stores); ``unit_mdp_flush_reuse`` (a trained store flushed in the cycle after its dispatch, by its own flush or an older one, then a load of its set beside an untrained store at the freed queue position); ``unit_mdp_flush_storm`` (random traffic with a trained table and a flush in about every other cycle, checked against the model every cycle); ``top_mdp_flush_<build>``; ``top_mdp_flush_storm_<build>`` (random flushes in a quarter of the cycles on the violation stream after training, under the retirement watchdog); the two assertions, on in every test
   * - A younger marked load reports done in the same cycle as an older load's writeback, and the re-execution that the older load's performing should start is lost.
     - ordering violation
     - None needed in the design. The load queue's unit tests do not reach the case, so a top-level test with two load pipes covers it.
     - ``top_multi_mark_same_cycle_large``, ``top_multi_mark_same_cycle_max``
   * - A flush between an Upgrade answer and the atomic's ownership request leaves one way pinned until the next atomic, which halves a set on a two-way build.
     - performance
     - None needed. A flush of the atomic at any cycle from the retire pointer to past the Upgrade's install leaves no way pinned.
     - ``top_coh_upgrade_flush_min`` (the flush swept over 25 cycles, each trial checked for a pinned way)
   * - An LR at the retire pointer has performed and offers its result to load pipe 0 when the core flushes it. The writeback register takes the result in the flush cycle and reports it in the next, so the core sees a writeback for an op it has removed.
     - ordering violation
     - Load pipe 0 drops an atomic result whose op the flush of that cycle removes, as it drops the writebacks of its own stages. The atomics unit cancels the op in the same cycle.
     - ``top_lr_flush_sweep_<build>`` (the flush swept from the cycle the LR is at the retire pointer to one past its writeback). The four-node random run ``top_multi_random_mixed_four_large`` can reach the case but does not fail without the drop, so it does not cover it.
   * - The line pipe's answer types carry retry outcomes for drains and atomics that no path sends, so the drain and the atomics unit keep handling for an answer that never comes, which no test can reach.
     - none (untestable logic)
     - The answer types hold only the outcomes the line pipe sends. A drain is written or needs a GetM or an Upgrade, and an atomic is done, fails its SC or needs a GetM or an Upgrade.
     - ``dcache_<build>`` (every drain and atomic answer checked against the cache model); ``make coverage`` (an answer that is never sent shows as a missed branch)
   * - A snoop to a held line parks while snoops to other lines pass it, so answers leave in a different order from their snoops. An L2 that matched answers to transactions by arrival order would give one line's data to another's transaction.
     - data corruption
     - Answers to different lines can leave in any order, and *L2 protocol* and *Saltpan-LSU interface* say that the L2 matches every answer by its snoop id. The L2 model does so.
     - ``top_multi_held_snoop_pass_<n>``, where ``<n>`` is ``large``, ``min``, ``four_large`` and ``four_min`` (two snoops answered past a held one); the ``snoop_passes_parked`` model case
   * - Two of four nodes hold data for fills they cannot install, because every write-back entry of each waits for a PutAck. Each node's PutMs wait at the L2 behind its oldest Get, whose line has a transaction open for the other node, and that transaction waits for the other node's CompAck, which waits for its install (four-node random run, seeds 202 and 215). Serving requests per line leaves a second cycle: node 0's install waits for an entry whose PutM for W waits for node 2's transaction on W, while node 2's install waits for one whose PutM for V waits for node 0's transaction on V, which has node 2's snoop answer and waits only for node 0's CompAck.
     - hang
     - None in the LSU. *L2 protocol* requires the L2 to serve each node's requests per line and to answer a PutM without waiting for a transaction, only for the answer to a snoop of its line to the sender, which waits for nothing but holds and the snoop queue. The L2 model does both. *L2 protocol* and *Saltpan-LSU interface* say that an L2 serving each node's requests in order, or holding a PutM until its line's transaction closes, can deadlock the LSU.
     - ``top_multi_random_four_large_s202`` and ``top_multi_random_four_large_s215`` (seeds on which an L2 that serves each node's requests in order deadlocks two nodes); ``top_multi_writeback_passes_large`` and ``top_multi_writeback_passes_min``; ``multi_l2_nodes`` and ``multi_l2_nodes_four``; the ``coherence`` model runs with the PutM rule. The message model has one fill buffer and one write-back entry per node and can form neither cycle, and no test reaches the second one.
   * - An L2 that answers a PutM while a snoop of its line to the sender is outstanding sends the PutAck while the write-back entry still owes that snoop its answer. The LSU's write-back buffer asserts on this (four-node random run, seeds 1 and 215, with an L2 model that answers every PutM at once).
     - protocol violation
     - *L2 protocol* requires that no PutAck for a line reaches a node while a snoop of that line to the node is outstanding. The L2 serves such a PutM once the snoop's answer has arrived, and lists the sender as none, so no later snoop for the line reaches it. The L2 model keeps both and also holds such a PutAck back for the snoops it sends to unlisted nodes.
     - ``top_multi_random_four_large`` and ``top_multi_random_four_large_s215``; ``top_multi_writeback_passes_large`` and ``top_multi_writeback_passes_min`` (a PutM held for its snoop, then stale); ``multi_l2_nodes`` and ``multi_l2_nodes_four`` (a scripted node fails the run on such a PutAck); the ``putm_after_snoop`` model case
   * - A requester installs a line, drains a held store into it and evicts it while its CompAck still waits on the acknowledge channel, so its PutM reaches the L2 before the CompAck. An L2 that listed the requester only at the CompAck would take that PutM as stale and drop the store.
     - data corruption
     - *L2 protocol* requires the L2 to list the requester when it sends the response, and the CompAck only closes the line. The L2 model does so.
     - ``multi_l2_nodes`` and ``multi_l2_nodes_four`` (each run fails unless a requester's PutM is served before its own CompAck, and every load checks the last store); the ``coherence`` model runs, where such a PutM can be taken while the line waits for its CompAck
   * - Answers to different lines leave in any order, so the L2 tells them apart only by snoop id. An L2 that reused an id while its snoop is outstanding, or sent a node more snoops than it has ids, could match an answer to the wrong transaction.
     - data corruption
     - *L2 protocol* and *Saltpan-LSU interface* state that at most 16 snoops are outstanding to one node, that an id is not reused until the answer of its snoop has been taken, and that a transaction that must snoop a node with no free id waits before it opens. The L2 model keeps all three.
     - Every multi-node test, whose L2 model checks each answer's id against its open snoops. No test runs a node out of snoop ids, so the wait for a free id is not exercised.
   * - Two nodes of the min build each hold two lines of one set in S and send two Upgrades for them, which pin both ways, and each loads the other node's two lines of that set. The L2 answers the GetS first, both nodes' installs find every way pinned and send no CompAck, and each node's Upgrades wait at the L2 behind the other node's open transactions.
     - hang
     - At most one way less than the set has is pinned by ownership requests. The data cache refuses a drain's or atomic's Upgrade that would pin the last open way of its set, as the miss unit refuses one without a free fill buffer, and the op comes back. Assertion ``a_set_never_pinned_full`` of the line pipe checks that no set has every way pinned.
     - ``top_multi_upgrade_pins_cross_min`` and ``top_multi_upgrade_pins_cross_large``; ``dcache_<build>`` (``case_last_way_refused``, a drain and an atomic refused while every other way is pinned, then taken once a pin ends); the assertion, on in every test
   * - With the units' borders kept, the clock reaches our registers 440 to 550 ps after the edge at WC in the layout of ``make pnr``. Port delays counted from a virtual clock fixed at 300 ps give every input path 140 to 250 ps that the port budget does not allow and take as much from every output path. At BC the error has the opposite sign.
     - timing sign-off unsound
     - Once the clock tree exists, every port delay counts from the clock pin of one of our flops, the first or last that the clock reaches at the corner where the check is signed off, chosen again after each estimate or extraction of the wires. *Saltpan-LSU interface*, section Port timing, gives the budget and this rule.
     - ``make pnr`` on the large and small builds (port paths reported on their own for setup at WC and hold at BC, and the worst port path of each check in full, which names the reference flop)
   * - A hold margin of 100 ps on every path, meant for the port paths against the fixed virtual clock, puts 117,000 to 128,000 hold buffers into the large build's layout of ``make pnr``, and hold repair stops at the buffer cap.
     - area and power
     - Hold repair aims 20 ps past zero on every path, and the port paths get 20 ps more through minimum port delays that are stricter than the budget.
     - ``make pnr`` on the large and small builds (hold at both corners, hold buffers after clock-tree synthesis and global routing)
   * - The layout with the units' borders leaves unit outputs without a driver in their own module: the floorplan moves a constant's tie cell into the unit that reads it, buffer removal joins a feedthrough output to the net behind it, and outputs that no unit reads are removed as dead logic across the borders. Such a module then differs from its RTL, so the routed netlist cannot be proved unit by unit.
     - sign-off incomplete
     - Tie fan-out repair is off, and the ties, feedthrough buffers and drivers of unread outputs at unit outputs are kept through the layout. ``make pnr`` fails if any unit output has no driver after routing.
     - ``make pnr`` (driver check of every unit output of the routed netlist); ``make pnr-equiv-units``
   * - One PC sums a 128 KiB buffer twice at +8. On the second sweep the jump of -128 KiB never becomes a stride, so the frontier stays far ahead of the demand, is never behind its depth and is never overtaken, and every line of every later sweep misses.
     - target missed
     - After every trained load that is not within ``PF_DEPTH`` steps behind the frontier, the frontier restarts one step ahead of that load.
     - ``top_pf_sweep2_<build>`` (a stream swept twice over a buffer twice the L1's size, held to the stream target on its second sweep); ``unit_prefetch_<set>`` (a jump back)
   * - A stream at +192 over 4 KiB pages that the 48-entry DTLB does not hold: if a probe's TLB miss were dropped, the probes of the first loads of every new page would find nothing, which gives about 62% coverage in the large build against a target of 90%.
     - target missed
     - A probe's TLB miss opens a walk while at least two of the four walk slots are free. The walk reports nothing, a fault only ends it, and the table entry waits for it.
     - ``top_pf_stream_p192_<build>`` and the other stream targets (cold TLB, walker at 20 cycles, L2 at 30); ``top_pf_perm_fault_<build>`` (a walk that faults and a page without read permission)
   * - A probe enters load stage 0 in the cycle that the second half of a crossing load needs it, so one of them is lost and the load waits for its second half for good.
     - hang
     - A probe enters stage 0 only when that stage takes no replay, no issue and no second half, decided from the registered state behind the issue ready. An assertion of the load pipe checks it.
     - ``top_pf_split_<build>`` (crossing loads with the prefetch queue full) and its seeds; the load pipe's assertion, on in every test
   * - The frontier advance (behind-depth compare, round-robin pick, 32:1 mux and 39-bit add) takes about 3.1 ns in one cycle.
     - timing
     - Each entry keeps its next frontier and its steps ahead in registers, the pick uses registered eligibility, and an entry that advanced rests for a cycle.
     - ``make pnr`` of the large build at 2.6 ns (see the results in the README)
   * - A probe leaves the queue, the ASID changes in the next cycle, and the probe translates in the new address space, or comes back to a queue that was cleared. In a two-entry queue a returning probe also finds no free slot and is lost.
     - wrong address space, lost prefetch
     - Queue entries stay until their probe ends, so nothing comes back. Entries and probes carry an epoch that moves on every mode change, and the pipes drop a probe of an old epoch, or any probe in the cycle of a change, before it takes a fill buffer or opens a walk.
     - ``top_pf_asid_<build>`` (an ASID change and an invalidation of all entries with probes in flight); ``top_pf_toggle_<build>`` (the enable falling with probes in flight)
   * - With translation off, the frontier runs up to 256 KiB past the end of a buffer in physical space, past the end of memory, where the L2 has no error response.
     - minor
     - Without translation the frontier never leaves the 4 KiB page of the entry's last trained address.
     - ``top_pf_xlate_off_<build>`` (streams up and down to the ends of buffers with translation off)
   * - The plan asked for a probe in the first cycle after reset, which cannot happen, because an entry needs three trained loads first.
     - minor
     - The reset test puts a demand load in the first cycle after reset and checks the first prefetch after it.
     - ``top_pf_reset_<build>``
   * - Loads cycle through three times the ways plus two lines of one set, and fills of that set become ready every five cycles. Each install is taken at P0 as soon as the previous one leaves P4, and a snoop to a line of the set, which an install of its set in P1 to P4 keeps out, waits for good. With stores from two nodes in the set, both nodes stop.
     - hang
     - Installs go ahead of snoops at P0 until ``F`` installs have passed a waiting snoop. The waiting snoops then enter as one group of at most ``Q`` before the next install, so a snoop waits behind at most ``F`` installs and an install behind at most one group.
     - ``top_multi_snoop_starve_<build>``, ``top_multi_snoop_starve_store_<build>`` (large, small and min; every snoop within ``D_snoop``, retirement watchdog); the data cache bench's snoop among fills
   * - Loads cycle through four times the ways lines of one set. A refused install gives up the install register to the next ready fill buffer even when its set is only busy, so the buffer that installs is whichever holds the register when the set frees, and a fill's CompAck comes 196 cycles after its data against a ``D_fill`` of 143.
     - bound missed
     - A refused install keeps the register unless the line pipe reports no open way in its set.
     - ``top_multi_fill_order_<build>`` (large, small and min; every fill within ``D_fill``); the miss unit bench's install order case
   * - Loads cycle through four lines per way of one set of a two-way L1. A load woken by its line's install is refused its bank by the next install's whole-line access, and before it replays a later install evicts the line, so the oldest load misses again and again and nothing retires.
     - hang
     - The load queue registers the lines of its head load, and the victim choice keeps their ways from installs while another way of the set is open.
     - ``top_thrash_load_<build>``, ``top_thrash_store_<build>`` (large, small and min), ``top_thrash_split_min`` (retirement limit from the progress bound); the load queue and data cache benches
   * - The port delays give each port a maximum delay with one reference pin and a minimum delay with another. A timer that keeps one reference pin per port times every port setup check from the hold flop, up to the tree's spread too early, and nothing fails.
     - timing sign-off unsound under another timer
     - After every choice of the reference flops the layout reads each check back from a timed port path and stops when a launch or capture is not at its flop.
     - ``make pnr`` on both builds (the four read-back lines of the report); the read-back shown to stop OpenROAD's own timer on a small test design
   * - No port has a load or an input transition, so outputs are timed driving nothing and inputs as switched by an ideal edge.
     - timing sign-off optimistic
     - Every input gets a transition of 30 ps for setup and 15 ps for hold, and every output a load of 6 fF, in both constraint scripts (*Saltpan-LSU interface*, section Port timing).
     - ``make pnr`` on both builds
   * - A turn of P0 that belongs to the snoop P0 is offered lets installs of a younger snoop's set enter while an older snoop, whose hold has ended, is offered instead, about two for each older snoop.
     - minor
     - The count of installs that pass waiting snoops is kept for the whole snoop queue, so installs that enter while an older snoop is offered count for the younger one too.
     - ``top_multi_snoop_starve_<build>``, ``top_multi_snoop_set_<build>`` (large, small and min; every snoop within ``D_snoop``). No test is known to reach an older snoop's hold ending in that window.
   * - The head pin gives way when every other way is closed, which puts a 2:1 select in front of the victim pick and lengthens the path to the victim way by five gate levels.
     - timing
     - None. Both builds meet 2.6 ns after route.
     - ``make pnr BUILD=large``, ``make pnr BUILD=small``
   * - The head pin is registered two cycles after the load's stage 2, and the victim choice learns a way only from a tag write while the pin stands, so a fill installed in those two cycles is not kept.
     - minor
     - None. It costs one more fill of that line, and the design document and the known issues state it.
     - ``top_thrash_load_<build>`` (large, small and min; every load retires within the limit)
   * - Every fill buffer is busy when the oldest load misses. A buffer frees and wakes it, but a younger load that reaches stage 3 first takes the buffer, and this repeats while younger loads keep missing, until the load queue is full. The same holds for a walk slot.
     - progress only through a full queue
     - While the head load waits for a buffer or a walk slot, other loads and prefetches leave the last free one to it (*Saltpan-LSU interface*, Where requests meet). Drains, atomics and waiting store halves keep their turn.
     - ``top_reserve_fill_<build>``, ``top_reserve_walk_<build>`` (min and large; no younger GetS or walk while the oldest waits with one free); the load queue and miss unit benches
   * - The head's replay on pipe 1 loses its bank to a younger load on pipe 0 and reports a sleep with no reason before asking for its buffer. The keep flag drops, and a younger load takes the last buffer.
     - rule missed
     - Such a report keeps the head's buffer wait and its flag. The head also wins every clash of banks with the other load pipe.
     - ``top_reserve_fill_odd_<build>`` (large and max; oldest load at an odd index, in the younger loads' bank)
   * - The keep flags rise in the second cycle after the head's refusal, so a buffer or slot that frees in the cycle right after it still goes to a younger load.
     - minor
     - None. The interface states the window, and it costs at most one buffer or slot per refusal.
     - Reasoned, not tested
   * - A split load counts as a load of every line in the same-address search, on both sides of the compare. On thrashed sets that mark many loads, crossing loads re-execute again and again, and an op waits 1,916 cycles to retire against the test's limit of 1,780.
     - slow progress
     - The writeback carries the line of each half, and each entry compares the lines of its executed halves with both.
     - ``top_thrash_split_min`` (seeds 1 to 3, longest gap 287 cycles); the load queue bench's split cases
   * - The L2 keeps snooping at full rate while the node loads lines it holds. Every snoop reads the whole line of every way in P1, also for a line the node does not hold, and takes every bank ahead of the loads, in groups whose period equals a load's replay loop, so one load is refused its bank on every replay and does not write back while the stream lasts.
     - hang while the stream lasts
     - A snoop reads only the tag copy in P1. Only a snoop that hits a line in M reads data, the hit way's line in P3, which the P4 answer takes from the bank outputs, so a snoop that misses or hits a clean line takes no bank. The head load is kept out of whole-line writes, wins clashes with the other load pipe, and meets only a finite number of whole-line reads while it waits (*Saltpan-LSU design*, sections Data cache and the line pipe, and Miss handling).
     - ``top_multi_snoop_flood_<build>`` (large, small and min; snoops to lines of other sets while every load hits); ``top_multi_snoop_stream_full_<build>`` (large, small and min)
   * - An install and an unheld snoop of one set take turns at P0. Under a steady snoop stream to the set of waiting installs, each install ahead of a fill's own then also waits for a snoop of its set, so ``D_fill`` is exceeded (166 cycles against 143 on the large build).
     - bound missed
     - P0 lets installs go ahead until ``F`` of them have passed a waiting snoop, then takes the waiting snoops as one group of at most ``Q``. No order of P0 can keep ``D_fill`` without such a group, so ``D_fill`` counts one group, five cycles per snoop (*Saltpan-LSU interface*, section Forward progress).
     - ``top_multi_snoop_stream_<build>``, ``top_multi_snoop_stream_aim_<build>``, ``top_multi_snoop_set_<build>`` (large, small and min; every fill within ``D_fill`` and every snoop within ``D_snoop``)
   * - With installs ahead of snoops, an install that waits at P0 for a free write-back entry holds back every snoop, while the PutAck that would free the entry waits for the answer to one of those snoops, so the node deadlocks.
     - hang
     - None needed. The miss unit loads the install register only while every install in flight, this one included, has a free write-back entry for its victim, so an offered install never waits for one. *Saltpan-LSU design*, section Miss handling, states it.
     - Argued, not tested
   * - A stream of drains to other lines of the offered install's set keeps the set busy, so the install is kept out for good, and with it every snoop that waits behind it.
     - hang
     - Drains and atomics stay out of the set of an offered install that has an open way.
     - Argued. ``top_multi_snoop_starve_store_<build>`` (large, small and min) drains stores into the set of waiting installs under snoops, but no test is known to reach a stream of drains that keeps an install out.
   * - The head's replay waits for cycles free of whole-line writes, and a split head needs two in a row. Installs that enter every second cycle write in every second cycle and never leave such a pair.
     - hang while the installs last
     - While a split head waits, P0 takes no install and no atomic while P1 or P2 holds an op that writes the line, which keeps the writes three cycles apart. Assertion ``a_writes_spaced`` of ``sp_dcache_lp_select`` checks the rule.
     - Argued. The assertion is on in every test, and ``top_thrash_split_min`` runs crossing loads into thrashed sets, but no test is known to reach installs every second cycle beside a waiting split head.
   * - The group term of ``D_fill`` counted ``Q + 4`` cycles, as if the snoops of a group entered back to back. They need answer slots, so they can enter further apart and an install behind them waits longer.
     - bound missed
     - ``D_fill`` counts five cycles for each snoop of the group.
     - ``top_multi_snoop_set_<build>``, ``top_multi_snoop_stream_<build>`` and ``top_multi_snoop_stream_aim_<build>`` (every fill within ``D_fill``). The bound itself is argued in *Saltpan-LSU interface*, section Forward progress.
   * - The argument that whole-line reads cannot refuse the head for good took drains as the only ops that make a line M, but ownership fills and atomics do too.
     - argument incomplete
     - The argument counts every op that can make a line M while the head waits, each of which is older than the head (*Saltpan-LSU design*, section Miss handling).
     - Argued, not tested
   * - A stage 0 that the head's replay leaves empty is taken by the core's issue, whose load then meets the whole-line write instead.
     - minor
     - None needed. The issue ready is registered and low while a replay waits, so the stage stays empty for that cycle.
     - Assertion ``a_issue_or_replay`` of ``sp_load_pipe``, on in every test
   * - Loads that miss keep bringing fills of one set. Each install with an open way goes ahead of a held drain of that set, and the drain stays out of the set while the install is offered, so the drain waits five cycles per install and its hold can end before it writes (found by the line-pipe model at two ways and three lines).
     - bound missed
     - A ready held op goes ahead of every install, those of its own set included. Each hold lets one op pass, so ``D_fill`` counts five cycles for each held op, at most one per install ahead that opens a hold and ``Q - 1`` already open (*Saltpan-LSU interface*, section Forward progress).
     - ``line_pipe_hold_behind_installs`` of ``make model`` (no error), ``line_pipe_no_held_over_installs`` (the rule switched off, which must end with its error); ``top_multi_hold_behind_installs_<build>`` (large, small and min), which no longer reach a hold that runs out and are listed as known failures for that
   * - Loads that keep missing in one set keep an install of that set offered with an open way in nearly every cycle. Drains and atomics stay out of such an install's set, so a drain or an AMO to a line of the set never enters the line pipe and the node hangs (min build with an AMO or a release store at the retire pointer, large build with committed stores behind a fence).
     - hang
     - A drain or atomic that such an install keeps out is owed a place in the next group, which P0 takes after at most ``F`` installs, with at most ``Q`` snoops. ``D_snoop`` and ``D_fill`` count the group's drain and atomic, and the atomic's own term counts the group's snoops.
     - ``top_multi_snoop_starve_store_large_s6000`` and ``_s6006``; ``top_turn_atomic_<build>`` and ``top_turn_drain_<build>`` (large, small and min); ``line_pipe_no_drain_turn`` of ``make model``; mutant rows m056 and m057
   * - Younger loads' misses reach the miss unit up to twice a cycle and take each fill buffer as it frees. The atomics unit asks for a buffer only in the cycle of its line-pipe answer, so an AMO at the retire pointer finds none again and again and misses the atomic's term of the progress bound, and a drain that a fence waits for asks late the same way.
     - bound missed
     - Loads and prefetches never take the last free fill buffer, which is kept for the drain and the atomics unit, and the atomics unit's request goes to the request register ahead of the others (*Saltpan-LSU interface*, sections Where requests meet and Forward progress).
     - ``top_turn_atomic_<build>`` and ``top_turn_drain_<build>`` (large, small and min); the miss unit's own cases of the kept buffer, the buffer levels and the request order; assertions ``a_last_buffer_kept`` and ``a_atomic_request_first``
   * - With three or more buffers free, two loads in one cycle take both allocation slots ahead of the atomic that asks in the same cycle, which goes round the line pipe again.
     - bound missed
     - The drain and the atomics unit rank ahead of loads for free buffers, and the loads' keep check counts their requests.
     - Assertion ``a_own_not_passed`` of ``sp_miss_unit_alloc``, on in every test
   * - A load of pipe 0 that the head's keep held back still counted against the head in pipe 1, so the head was refused with two buffers free.
     - minor
     - Only loads that are not held back count against the next pipe.
     - Argued. The head is woken again at two free buffers, so the refusal costs a replay.
   * - The atomic's term counted the request register's wait once, while the register must hold a Get or a PutM loaded just before the atomic's request, and it did not say that an earlier drain's or a cancelled atomic's buffer, or a load's buffer of the atomic's line, adds waits.
     - bound missed
     - The term counts ``3 * L_Q``, and the specification states the waits it leaves out (*Saltpan-LSU interface*, section Forward progress).
     - Argued, not tested. The tests run with ``L_Q`` zero.
