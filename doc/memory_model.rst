Saltpan-LSU memory model
========================

Saltpan-LSU implements a weak memory model that is other-multi-copy-atomic.
A store becomes visible to every other node at once, although its own node may
read it earlier from the store queue. Accesses to different addresses may be
reordered freely, and order comes only from the same-address rules and from
what the program asks for with acquire loads, release stores and fences. We
follow the structure of the chapter "RVWMO Memory Consistency Model" of *The
RISC-V Instruction Set Manual, Volume I: Unprivileged Architecture*, and the
rules below are those of that chapter reduced to what the LSU's dispatch
interface carries.

The multi-node testbench checks every run against this model with an
axiomatic checker in C (``dv/model/sp_axiom.c``). The checker sees each node's
retired memory operations and the order in which the L2 received each word's
data, and answers whether some global memory order explains what the loads
returned.

Events
------

Every retired memory operation of a node is one event. An event has a node,
its index in that node's program order, a kind, an ordering class, an address,
a size and the values it read and wrote. Fences also carry a predecessor and a
successor set. An AMO is a single event that both reads and writes, and an SC
that failed is no memory event at all. A successful SC is paired with its
node's latest LR, provided no other SC lies between them.

.. list-table:: Kinds and ordering classes, numbered as in ``sp_lsu_pkg``
   :header-rows: 1

   * - Field
     - Values
   * - Kind
     - 0 load, 1 store, 2 LR, 3 SC, 4 AMO, 5 fence
   * - Ordering class
     - 0 none, 1 acquire RCpc, 2 acquire RCsc, 3 release RCpc, 4 release RCsc, 5 acquire and release (both RCsc)
   * - Fence sets
     - Bit 1 is R (loads), bit 0 is W (stores)

Program order (po) is the order in which a node retires its operations.

Preserved program order
-----------------------

Preserved program order (ppo) is the part of program order that every other
node must observe. For two memory events *a* and *b* of one node, with *a*
before *b* in program order, *a* ppo *b* holds when any rule of the table
holds.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
   * - Same-address store
     - *a* and *b* access the same address and *b* is a store
   * - Same-address loads
     - *a* and *b* are loads of the same address, the node has no store to that address between them, and they read from different stores
   * - Fence
     - A fence lies between them, *a* is in its predecessor set and *b* in its successor set
   * - Acquire
     - *a* has an acquire class, RCpc or RCsc
   * - Release
     - *b* has a release class, RCpc or RCsc
   * - RCsc
     - *a* is an RCsc release and *b* an RCsc acquire
   * - Atomic write read
     - *a* is an SC or AMO, and *b* reads the value *a* wrote
   * - Pair
     - *a* is an LR and *b* the SC paired with it

In these rules an LR counts as a load, a successful SC as a store and an AMO
as both, also for the fence sets.

The fences of the LSU follow this directly (*Saltpan-LSU interface*, section
Exclusives and atomics), except that an LR also counts as a store for a
fence's W set, which orders a little more than the rule asks.

The RCsc rule is the only difference between the two flavours. An RCpc
release store followed by an RCpc acquire load of another address may be
reordered, as in store buffering, while the RCsc pair may not. Class 5 counts
as an RCsc acquire and an RCsc release. As in the RISC-V instructions, the
dispatch interface allows a plain load only an acquire class and a plain
store only a release class, while LR, SC and AMO take any class, class 5
included.

The dispatch interface does not carry register dependencies, so the model has
no address, data or control dependency rules and no pipeline-dependency rules.
The checker assumes that no two events depend on each other. This makes it
more permissive than RVWMO for code with dependencies (load buffering with
a data dependency, for example, is judged allowed), and never stricter.

Note that whenever the coherence axiom below holds, every edge of the two
same-address rules, and of the pair rule for an LR and SC on one word, is
already implied by coherence order or from-reads. We keep the rules so that
the model matches RVWMO, but no execution can tell them apart.

Relations between nodes
-----------------------

Reads-from (rf) links a store to every load that returns its value. The
checker finds it by value, so every store to a judged word must write a value
that no other store to that word writes and that differs from the word's
initial value. A load that returns the initial value reads from no store.
rfe is the part of rf between different nodes.

Coherence order (co) is a total order of the stores to each word. The checker
takes it from the L2. Each time the L2 accepts a word's data from a node
(write-back data, snoop response data, or the final collection at the end of a
run), every store of that node to that word that has not been placed yet, up
to and including the one whose value the data shows, is placed next in
coherence order, in that node's program order. For example, if node 0 stores 1
and then 2 to a word and the L2 first receives 2 from node 0, both stores are
placed, 1 directly before 2.

From-reads (fr) links a load to every store that follows, in coherence order,
the store it read from (to every store of the word, for a load of the initial
value).

Axioms
------

An execution is allowed exactly when all four axioms hold.

.. list-table::
   :header-rows: 1

   * - Axiom
     - Condition
   * - Load value
     - Every load returns the initial value or the value of a store to its word
   * - Coherence
     - po-loc ∪ rf ∪ co ∪ fr is acyclic, where po-loc is program order between accesses to the same word
   * - Atomicity
     - For an LR and its paired SC, no store of another node lies between the store the LR read and the SC in coherence order. A successful SC must have a paired LR.
   * - Global memory order
     - ppo ∪ rfe ∪ co ∪ fr is acyclic

The coherence axiom gives same-address order. Two loads of one word on one
node never see its stores go backwards, and a load never reads an older value
than its own node's last store. The global axiom uses rfe rather than rf,
because a load may take a value from its own node's store queue before the
store is in the global order.

Because an AMO is one event, its own atomicity follows from the coherence
axiom. An AMO that read a store other than its coherence predecessor has an
fr edge to a store that is older than itself in coherence order, which closes
a cycle.

What the checker judges
-----------------------

Only aligned 8-byte accesses are judged. A word is judged when every access to
it is aligned and 8 bytes wide and the values written to it are unique and
differ from its initial value. When the testbench names the shared words, only
those are judged, and a shared word that breaks these conditions makes the
check undecided. Events on words that are not judged still take part in
preserved program order, so a fence or an acquire on a private word still
orders the shared accesses around it.

.. list-table:: Answers of ``sp_ax_check``
   :header-rows: 1

   * - Answer
     - Meaning
   * - 0
     - Allowed
   * - 1
     - Forbidden: a load returned a value that no store wrote, an SC succeeded without a paired LR, the L2 received a value older than the word's latest placed store (a lost store), a value that its sender never wrote or no store wrote, or one of the two cycles exists
   * - 2
     - Undecided, which is a failure: a store was never received by the L2, an LR, SC or AMO came through ``sp_ax_op``, an LR and its SC are on different words, a shared word cannot be judged, no word was judged, or a call was out of range

The report names the broken axiom. For a cycle it lists every event on it
with node, program-order index, kind and class, address, size and the values
read and written, and the relation that leads to the next event (for ppo,
with the rule).

Checker interface
-----------------

The testbenches import these functions over DPI-C. Their C declarations are in
``dv/model/sp_axiom.h``.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``sp_ax_init(nodes)``
     - Start a new execution
   * - ``sp_ax_op(node, kind, ord, pred, succ, pa, size, value)``
     - One retired operation, in the node's program order. The value is zero-extended.
   * - ``sp_ax_atomic(node, kind, ord, pa, size, loaded, stored, success)``
     - An LR, SC or AMO in place of ``sp_ax_op``. ``loaded`` is what an LR or AMO returned, ``stored`` what an SC or AMO wrote, and ``success`` is zero for an SC that failed.
   * - ``sp_ax_coherence(node, pa_word, value)``
     - The L2 accepted this word's data from this node, in the order it serializes the line
   * - ``sp_ax_init_word(pa_word, value)``
     - Initial value of a word that does not start at zero
   * - ``sp_ax_shared(lo, hi)``
     - Optional. Judge only words in [lo, hi), and treat a word there that cannot be judged as undecided.
   * - ``sp_ax_check(path)``
     - Check the axioms and write the report. Returns 0, 1 or 2.

How the checker works
---------------------

The checker builds one graph for each acyclicity axiom and searches it with an
iterative depth-first search, so that long runs check quickly (see the long
run of the self-test below). Preserved program order is not built pair by
pair, because a fence or an acquire would then need an edge to every later
event. Each rule instead links an event to its nearest partners and lets
transitivity do the rest. An acquire links to every later event up to and
including the next acquire. A release is linked from every event since the
previous release and from that release. An RCsc acquire is linked from the
latest RCsc release only.

Fences and the same-address load rule use extra vertices, which are not
events. Each fence has one vertex for every pair of its predecessor and
successor kinds (R to R, R to W, W to R, W to W). Events of the predecessor
kind since the previous fence of that pair link into the vertex, the vertex
links to the next fence's vertex of the same pair, and it links out to events
of the successor kind up to that next fence. Loads of one word between two of
the node's stores to it are grouped into runs that read from the same store,
and an extra vertex between two runs orders every load of a run before every
load of the next. A path through an extra vertex is always implied by the
rules, so a cycle in the graph is a cycle of the model. Every pair that a rule
orders is still joined by a path, so no cycle of the model is missed.

Litmus tests
------------

The litmus tests in ``dv/tests/cases/litmus`` list, for every combination of
values their loads can return, whether the model allows it. A file has a
``litmus NAME`` line, one ``node`` line before each node's operations, an
optional ``final LOC...`` line, and then one ``allowed`` or ``forbidden`` line
per outcome. The operations are:

.. list-table::
   :header-rows: 1

   * - Line
     - Operation
     - Entry in the outcome
   * - ``ld[.CLASS] LOC``
     - Load
     - Value read
   * - ``st[.CLASS] LOC VALUE``
     - Store
     - None
   * - ``lr[.CLASS] LOC``
     - LR
     - Value read
   * - ``sc[.CLASS] LOC VALUE``
     - SC, writing the value when it succeeds
     - 0 for success and 1 for failure, as the LSU writes it back
   * - ``amo[.OP][.CLASS] LOC VALUE``
     - AMO swap (``.swap`` or no operation) or add (``.add``) of the value
     - Value read
   * - ``fence PRED SUCC``
     - Fence with sets ``r``, ``w`` or ``rw``
     - None

A class is ``acq_pc``, ``acq_sc``, ``rel_pc``, ``rel_sc`` or ``acq_rel``. An
outcome lists the entries in file order, followed by the final value of each
location of the final line. Every location is one 8-byte word in its own line,
at 64 times its order of first use, and starts at zero. An SC pairs with the
node's latest LR as in the model above, and can fail in any execution, so a
file lists outcomes with every SC failing as well as succeeding. The values
written to a location must be unique and non-zero in every execution. AMO adds
to one location therefore take distinct powers of two, and no other store
writes there. For example, in ``SB+lr.sc.aqrl`` (two nodes each running LR,
SC.aqrl and a load of the other's word) the outcome ``0 0 0 0 0 0`` says that
both LRs read zero, both SCs succeeded and both loads read zero, which is
forbidden.

.. list-table::
   :header-rows: 1

   * - Test
     - Variants
     - Forbidden outcome of the ordered variants
   * - Message passing (MP)
     - plain, fences, writer fence only, fences with the wrong sets, release only, RCpc and RCsc release and acquire
     - flag seen, data not seen
   * - Store buffering (SB)
     - plain, fences, RCpc, RCsc, RCsc release with RCpc acquire, forwarding with fences
     - both loads read zero (allowed for RCpc and for the mixed pair)
   * - Load buffering (LB)
     - plain, fences, acquire, release
     - both loads read the other node's store
   * - IRIW
     - plain, fences, acquire
     - the readers see the two stores in opposite orders
   * - WRC
     - plain, fences, RCpc release and acquire
     - node 2 sees node 1's flag but not the store node 1 saw
   * - RWC
     - plain, fences
     - node 1 sees node 0's store and misses node 2's, while node 2 misses node 0's
   * - ISA2
     - plain, RCpc release and acquire
     - node 2 sees the flag node 1 set after it saw node 0's flag, but misses node 0's data
   * - 2+2W
     - plain, fences, release
     - each node's first store is last in coherence order
   * - R
     - plain, fences
     - node 1's store follows node 0's second store in coherence order, yet node 1's load misses node 0's first store
   * - S
     - plain, fences
     - node 1 reads node 0's flag, yet its own store to the data comes before node 0's in coherence order
   * - CoRR, CoWR, CoRW
     - plain
     - a load sees a word's stores go backwards
   * - AMO swap
     - two swaps on one word
     - both swaps, or neither, read the initial value
   * - SB and MP with AMOs
     - AMO swaps in place of the stores, plain, with RCpc acquire, with release, with acquire and release, and an RCsc release AMO before an RCsc acquire load, and a release AMO as the flag, an acquire AMO taking the flag, and acquire-release AMOs on both sides
     - as for SB and MP (allowed for the release AMO in SB)
   * - SB with LR and SC
     - LR, then an SC of the same word, then a load of the other node's word, with the SC acquire, release, or acquire and release, or an RCsc release before an RCsc acquire load
     - both SCs succeed and both loads read zero (allowed for the release SC)
   * - MP with LR and SC
     - the flag set by an LR and a release SC and read by an acquire LR, RCpc and with acquire and release on both
     - the SC succeeded, and the reader's LR saw the flag but not the data
   * - Atomicity
     - two AMO adds of 1 and 2 on one word, and two LR/SC pairs on one word
     - an add misses the other (final value not 3), or both SCs succeed on LRs that read the same value

The multi-node testbench reads a file through ``sp_lit_load`` and the other
``sp_lit_*`` functions of ``dv/model/sp_axiom.h``, maps each location's offset
into its shared range, runs the nodes, and asks ``sp_lit_is_forbidden`` (or
``sp_lit_outcome_forbidden``) about the outcome it saw. The answer is 0 for an
allowed outcome, 1 for a forbidden one and 2 for one the file does not list.
Files with an LR, SC or AMO run in a litmus test of their own
(``top_multi_litmus_atomic_large`` and ``top_multi_litmus_atomic_min``, and
their four-node runs), which passes them to the core model as single LR, SC
and AMO operations, and the ordinary litmus test (``top_multi_litmus_<build>``)
skips them.

Self-test
---------

``make run-axiom_selftest`` builds ``dv/model/axiom_test.c`` with the checker
and fails on any mismatch. It runs five parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Checks
   * - Labelled executions (``dv/tests/cases/axiom``)
     - Each file gives the events of every node with their values, the L2's coherence messages, and the expected answer. There are cases that only the fence rule, the fence sets, the fence chain, the acquire rule, the release rule, the release chain, the RCsc rule, the acquire-and-release class, the atomic-write-read rule, an AMO in a fence's R set and the LR and SC atomicity reject, allowed counterparts for most, coherence violations, lost and corrupt write-back data, reads of values no store wrote, and undecided cases.
   * - Litmus outcomes
     - For every litmus file, every choice of SC results, every choice of the store each load, LR or AMO reads (the initial value or any store to its word, which fixes the values AMO adds write) and every coherence order that keeps each node's stores in program order is built and checked. The checker's answer for each execution must match a second, plain implementation in the test, which searches for a global memory order that keeps every ppo rule pair by pair and in which each load returns what the load value axiom of RVWMO gives. An outcome must be listed as allowed exactly when some execution with it is allowed, and every listed outcome must occur.
   * - Litmus reader
     - Six malformed files are refused (an SC result other than 0 or 1, missing or extra operands, an unknown AMO operation, a value no AMO add can reach, a value written twice), and the operations, classes and outcome positions of a file with LR, SC and AMO lines are read back.
   * - Random programs
     - 3,000 small programs on two or three nodes and two words with loads, stores, fences and random classes, and 3,000 more that add LR, SC (successful or not) and AMO. Every execution of each (every choice of read values and every coherence order) is compared with the plain implementation, as for the litmus files. The plain implementation checks LR and SC atomicity on coherence order and performs an AMO at one point of its global memory order.
   * - Long run
     - 100,000 events on four nodes and 48 words, executed in one interleaving so that the model must allow it, then the same run with a forbidden message-passing pattern added. Both must be answered correctly within 5 s.
