L2 protocol
===========

The LSU is a MESI request node of the L2. The L2 is the home of every line. It
keeps a directory entry per line that lists, for each node, none, shared or
owner, and it runs one transaction per line at a time. A node asks for a line
on the request channel, gets its answer on the response channel, receives
snoops on the snoop channel, and answers snoops and closes its fills on the
acknowledge channel. The L2 model of the testbench and the LSU both keep the
rules below, and two Murphi models check them (see `Model checks`_).

Channels
--------

Each channel is one valid/ready interface, so the messages on one channel
arrive in the order they were sent. There is no order between channels. A
two-beat message takes two consecutive transfers of its channel, low half
(bytes 0 to 31) first, and no other message is interleaved between its beats.
Every message that has no data is one beat with last set, and its data bits
are zero.

.. list-table:: Channel fields
   :header-rows: 1

   * - Channel
     - Direction
     - Fields
     - Flow control
   * - Request
     - LSU to L2
     - valid, ready, opcode (GetS, GetM, Upgrade, PutM), 34-bit line address,
       5-bit transaction id, 256-bit data beat, last
     - The L2 may hold ready low in reset, in the cycle after, and for a
       bounded time of its own, but never to wait for a snoop answer or a
       CompAck (rule 5).
   * - Response
     - L2 to LSU
     - valid, ready, opcode (Data, UpgradeAck, PutAck), transaction id, granted
       state (S, E, M), 256-bit data beat, last
     - Always accepted. Ready is low only during reset and the cycle after.
   * - Snoop
     - L2 to LSU
     - valid, ready, opcode (SnpShared, SnpUnique), 34-bit line address, 4-bit
       snoop id
     - Ready is low in reset and the cycle after, and while every snoop-queue
       entry is taken. A snoop that waits for a hold stays in its entry.
   * - Acknowledge
     - LSU to L2
     - valid, ready, opcode (CompAck, SnoopAck, SnoopAckData), id, 256-bit data
       beat, last
     - The L2 takes every beat within ``L_A`` cycles (*Saltpan-LSU
       interface*, section Forward progress) and never makes it wait on a
       request it has not accepted.

The transaction id of a GetS, GetM or Upgrade is the fill buffer number (0 to
15). A PutM uses 16 plus the write-back entry number. A response carries the id
of the request it answers, a CompAck carries the id of the fill it closes, and
a snoop answer carries the snoop id of the snoop.

.. list-table:: Messages
   :header-rows: 1

   * - Message
     - Channel
     - Beats
     - Sent when
   * - GetS
     - request
     - 1
     - A load misses. The answer is Data granted S or E.
   * - GetM
     - request
     - 1
     - A drain, an LR or an AMO needs ownership of a line it does not hold.
       The answer is Data granted M.
   * - Upgrade
     - request
     - 1
     - The same, for a line held in S. The answer is UpgradeAck, or Data
       granted M when the node lost its copy meanwhile.
   * - PutM
     - request
     - 2
     - A dirty line leaves the write-back buffer. The answer is PutAck.
   * - Data
     - response
     - 2
     - The L2 grants a line, with the granted state.
   * - UpgradeAck
     - response
     - 1
     - The L2 grants M on the node's own shared copy.
   * - PutAck
     - response
     - 1
     - The L2 has taken (or, if stale, dropped) a PutM.
   * - SnpShared
     - snoop
     - 1
     - Another node asked for the line with GetS while this node owns it.
   * - SnpUnique
     - snoop
     - 1
     - Another node asked for ownership while this node is listed as holder.
   * - CompAck
     - acknowledge
     - 1
     - A fill (Data or UpgradeAck) has been installed in the cache.
   * - SnoopAck
     - acknowledge
     - 1
     - A snoop was answered without data.
   * - SnoopAckData
     - acknowledge
     - 2
     - A snoop found dirty data, which goes with the answer.

An SC never asks for ownership. It succeeds only on a line that its LR
already holds in E or M.

Normal operation
----------------

A load miss allocates a fill buffer and sends GetS. The L2 answers with Data
in E when no other node is listed for the line, and in S otherwise. The fill
buffer collects both beats, the line pipe installs the line, and the fill
buffer then sends CompAck and frees. A drain into a line in E turns it into M
without a message. A drain, LR or AMO whose line is in I sends GetM, and one
whose line is in S sends Upgrade. Clean lines are dropped silently. A dirty
victim moves to the write-back buffer and leaves as PutM, and the entry frees
on PutAck. No Get or Upgrade is sent for a line that sits in the write-back
buffer until its PutAck has arrived.

The L2 keeps the requests it has taken and serves them per line (rule 1), so a
Get or Upgrade never waits for the node's older requests for other lines. The
L2 snoops the other nodes the
directory lists, waits for every snoop answer, writes any snooped data into
its own copy, lists the requester and sends the response, and then waits for
the CompAck before it opens the next transaction on that line. The CompAck
only closes the line and changes no directory entry. A node has at most
``FILL_BUFFERS + WB_ENTRIES`` requests outstanding and at most one per line
(rules 13 and 16), which bounds the storage this needs.

A PutM is not a transaction. The L2 answers it with PutAck at once, or, when
a snoop of its line to its sender is outstanding, as soon as that snoop's
answer has arrived (rules 2 and 3). If the sender is listed as owner, the L2
writes the PutM's data into its copy. If the sender's snoop answer already
carried the data, the PutM is stale and its data is not used. Either way the
L2 lists the sender as none, because a node keeps no copy of a line it writes
back, and sends it no further snoop for the line until the node asks for it
again. Why the LSU needs per-line service and this PutM rule is shown in
`Per-line service and the PutM rule`_.

.. list-table:: What the L2 does per request
   :header-rows: 1

   * - Request
     - Snoops sent
     - Response
     - Directory afterwards
   * - GetS
     - SnpShared to the owner, if another node is owner
     - Data in S if another node is still listed, otherwise Data in E
     - requester shared (or owner for E), snooped owner shared
   * - GetM
     - SnpUnique to every other listed node
     - Data in M
     - requester owner, the others none
   * - Upgrade
     - SnpUnique to every other listed node
     - UpgradeAck if the requester is still listed, otherwise Data in M
     - requester owner, the others none
   * - PutM
     - none
     - PutAck, once no snoop of the line to the requester is outstanding. The
       data is written only if the requester is listed as owner.
     - requester none

The directory may list a node that has dropped a clean copy. The snoop then
costs one SnoopAck and is otherwise harmless. A requester that is listed as
owner when its GetS or GetM arrives has dropped its line silently, so the L2
clears that entry first and does not snoop the requester.

An L2 with a coarser directory may also send SnpShared to nodes listed as
sharers, and either snoop to nodes it does not list. The node answers such a
snoop as the table below gives for the line's state, which for a line it does
not hold is SnoopAck.

.. list-table:: What the LSU answers to a snoop
   :header-rows: 1

   * - The line is
     - SnpShared
     - SnpUnique
   * - M in the cache
     - SnoopAckData, line goes to S
     - SnoopAckData, line goes to I
   * - E in the cache
     - SnoopAck, line goes to S
     - SnoopAck, line goes to I
   * - S in the cache (also with an Upgrade in flight)
     - SnoopAck, line stays S
     - SnoopAck, line goes to I
   * - in the write-back buffer, not yet snooped
     - SnoopAckData from the buffer
     - SnoopAckData from the buffer
   * - in the write-back buffer, snooped before
     - SnoopAck
     - SnoopAck
   * - in a fill buffer that has no data yet, or not held at all
     - SnoopAck
     - SnoopAck

Holds and the snoop queue
-------------------------

A node can hold a line for a short time, so that the op that needs it
performs before a snoop takes the line away. While a line is held, a snoop to
it waits at the node. There are two holds:

* The install-to-write hold opens when the install of an ownership answer
  (Data in M or UpgradeAck) reaches P4 while the drain, LR or AMO that asked
  for it still waits to write. A GetS answer granted E opens no hold.
* The atomic hold window opens when an LR performs, and ends early at the SC
  of the pair (*Saltpan-LSU interface*, section Exclusives and atomics).

A hold ends when its op performs (passes P4 under E or M) or when its counter
reaches ``HOLD_CYCLES``, whichever comes first. An op whose hold ran out keeps
waiting, and asks for its line again if a snoop took it. Its next install
opens a new hold. The counter ends a hold whose op waits on something that
the hold itself blocks, such as a snoop parked under another node's hold or
an install whose only victim is the held line.

Snoops enter a queue of ``SNOOP_ENTRIES`` entries. A snoop to a held line
parks in its entry and is answered, from the line's state at that time, once
the hold ends. A parked snoop never enters the line pipe. Any entry whose line
has no hold can go down the line pipe, unless an older entry has the same
line. The resulting order of the answers at the port is given in
*Saltpan-LSU interface*, section L2 channels. For example, with a snoop to
X parked under a hold, a later snoop to Y goes down the line pipe and its
answer leaves first.

The node keeps three rules so that holds cannot block the snoops that would
end them:

* It keeps at most ``SNOOP_ENTRIES - 1`` holds open, so a snoop to a line
  without a hold always finds an entry.
* A held line is never a victim, for an install or any other eviction, until
  its hold ends. An install whose only victims are pinned or held waits
  outside the line pipe until a hold ends.
* At P0 a held op that is ready goes ahead of snoops and of every install,
  those of its own set included.
  ``HOLD_CYCLES`` must be larger than the longest time that a ready held op
  needs to pass P4.

Rules the L2 keeps
------------------

#. The L2 runs one transaction per line at a time, and serves each node's
   requests per line. A Get or Upgrade waits only for an open transaction on
   its own line and for free snoop ids.
#. A PutM is not a transaction and never waits for one.
#. The L2 sends no PutAck for a line to a node while a snoop of that line to
   that node is outstanding (sent and not yet answered). An L2 that snoops
   nodes it does not list holds such a PutAck back until the snoop is
   answered.
#. The L2 does not snoop a node for a line while that node's fill for the line
   has not sent its CompAck. A fill buffer that holds data for its line
   therefore never meets a snoop for that line.
#. The L2 never holds request ready low to wait for a snoop answer or a
   CompAck, and never makes the acknowledge channel wait on a request it has
   not accepted. It takes every acknowledge beat within ``L_A`` cycles.
#. The L2 lists the requester when it sends the response, not at the CompAck,
   and lists the sender of a PutM as none once it is served.
#. A PutM from a node that is not listed as owner is stale. The L2 answers it
   with PutAck and does not use its data.
#. An Upgrade from a node that is no longer listed (its shared copy was taken
   by a SnpUnique, or the node was reset) is answered with Data in M.
#. GetS is never granted M, and GetM and Upgrade are only ever granted M.
#. A node has at most 16 snoops outstanding, one per snoop id. The L2 does not
   reuse a snoop id at a node until it has taken the answer to the snoop that
   used it, and a transaction that must snoop a node with no free id waits
   before it opens.
#. The L2 matches every snoop answer to its transaction by snoop id, never by
   arrival order.
#. While ``o_rst_status`` of a node is high, the L2 keeps the reset rules of
   `Reset of one node`_.

Rules the node keeps
--------------------

13. A node sends no GetS, GetM or Upgrade for a line while an earlier one of
    its own for that line waits for its response. A later miss to the line
    waits on the fill buffer that is open for it.
#. A snoop for a line the node does not hold is answered with SnoopAck.
#. A snoop that finds the line in the write-back buffer is answered from there
   with SnoopAckData, once. The PutM of that entry is then stale (rule 7).
#. No Get or Upgrade is sent for a line in the write-back buffer until its
   PutAck.
#. The fill buffer of an Upgrade accepts either UpgradeAck or Data in M.
#. A line with an Upgrade in flight is never chosen as a victim, so the shared
   copy that UpgradeAck turns into M is still there.
#. Responses are always accepted.
#. A snoop to a held line waits for the hold, and the holds follow `Holds and
   the snoop queue`_.

Races and their answers
-----------------------

.. list-table::
   :header-rows: 1

   * - Race
     - Answer
   * - Node B asks for X while node A has Data for X in a fill buffer but has
       not installed it
     - The L2 holds B's snoop until A's CompAck, so A installs first and then
       answers the snoop from its cache (rule 4).
   * - A snoop for X reaches a node whose own GetS or GetM for X is still
       waiting
     - SnoopAck. The node's request is served later and gets fresh data.
   * - A snoop for X reaches a node that has just moved dirty X into the
       write-back buffer, with its PutM not yet taken
     - SnoopAckData from the buffer. The PutM is stale when the L2 takes it,
       and PutAck frees the entry (rules 7 and 15).
   * - A node's PutM for X reaches the L2 while another node's transaction on
       X has snooped that node
     - The L2 answers the PutM once the snoop answer has arrived, which comes
       from the write-back buffer with the data. The PutM is then stale, and
       the PutAck goes back while the transaction may still be open (rules
       2 and 3).
   * - A node evicts a line it has just installed while its CompAck still
       waits
     - Its PutM can reach the L2 first. The node was listed as owner when the
       response was sent, so the PutM is written and answered at once, and
       the CompAck then closes the line.
   * - A node's oldest request waits for another node's transaction while
       the node's installs wait for free write-back entries
     - The L2 serves the node's later requests for other lines and its PutMs,
       so the installs go on and send their CompAcks.
   * - Both sharers of X send Upgrade
     - The L2 takes one. Its SnpUnique invalidates the other copy, so the
       second Upgrade gets Data in M with the first node's data (rule 8).
   * - A node evicts X in S while its Upgrade is in flight
     - Not allowed (rule 18). Fills that find every way pinned wait outside the
       line pipe.
   * - A SnpShared finds X in M in the cache
     - The node keeps a clean copy in S and sends the data. The L2 writes it to
       its copy, so the line is clean everywhere afterwards.
   * - A snoop for X arrives while an install into X's set is in the line
       pipe (P1 to P4)
     - The snoop waits at P0 until the install has left P4. If X was the
       install's dirty victim, the snoop is then answered from the write-back
       buffer, otherwise it finds X in the cache.
   * - A snoop for X arrives while a drain's word of X waits in a bank write
       queue
     - P0 refuses the snoop and pushes that queue ahead of loads, so the
       SnoopAckData carries the stored bytes.
   * - A snoop and a drain of the same line both wait at P0
     - The snoop goes first, unless the line is held for that drain (its
       fill fetched ownership for it) or for an atomic. Then the held op goes
       first and the snoop parks in its snoop-queue entry until the hold ends.
   * - A SnpUnique for X in S while the node's Upgrade for X is in flight
     - SnoopAck, and the line goes to I. Its way stays pinned, and the Data in
       M that answers the Upgrade is installed in that way (rules 8 and 17).
   * - A snoop answer and a CompAck are ready in the same cycle
     - They take turns, so a waiting CompAck goes after at most one snoop
       answer. A CompAck never comes between the two beats of a SnoopAckData.
   * - A second snoop arrives while one is being handled
     - It takes a free snoop-queue entry and goes down the line pipe right
       behind the first, or waits for the first to leave the line pipe when
       both are for one line. The snoop ready is low only while every entry
       is taken.
   * - A snoop arrives while another one is parked on a held line
     - A snoop to another line passes the parked one, and its answer can
       leave first. A snoop to the held line parks behind it and is answered
       after it.

Reset of one node
-----------------

While ``o_rst_status`` is high the L2 treats the node as gone. A transfer on
any of the node's channels in a cycle in which ``o_rst_status`` is high does
not count, on either side. This includes the cycle in which the node's reset
is asserted, when its registered valids and readies can still be high. The L2
discards every message to or from that node that it has not yet taken whole,
including a PutM of which only the first beat has passed, snoops it has queued
for the node and acknowledges already on the way. It also drops the node's
requests that it has taken but not yet served, and sets the node's directory
entries to none.

A snoop answer the L2 was waiting for from that node counts as a SnoopAck
without data. This includes a snoop the node had accepted and not yet
answered, whether it sat in the snoop channel, in a queue entry or parked
under a hold, because the reset forgets it and nothing is sent for it.

A transaction the node had requested ends without a response. If the L2 was
waiting for its CompAck, the line is simply closed. If it was still snooping
other nodes, the transaction stays open and its line busy until every snoop it
sent has been answered. SnoopAckData that arrives for it is written into the
L2 copy, and then the line closes without a response. The L2 must not close
the line before those answers arrive, because a late answer would otherwise
meet no transaction, and SnoopAckData from another node may carry the only
copy of its data.

Dirty data held by the reset node (a line in M, a write-back entry whose PutM
has not been taken, a SnoopAckData on the way) is lost, and later reads of
that line see the L2 copy. *Saltpan-LSU interface* asks software to clean
the L1 first where that data must survive. The first request from the node
after reset is served like any other.

Per-line service and the PutM rule
----------------------------------

The LSU needs rules 1 and 2 because of its write-back buffer. An install
whose dirty victim finds every write-back entry busy waits for a PutAck, and
its fill sends CompAck only after the install. If the L2 made a PutM wait for
another node's CompAck, two nodes could wait on each other for ever.

For example, take an L2 that serves each node's requests strictly in order.
Node 0's oldest request is a GetS for X, which waits for node 2's CompAck on
X, and node 0's PutMs are queued behind it. Node 2's oldest request is a GetS
for V, which waits for node 0's CompAck on V, with node 2's PutMs behind it.
Both CompAcks wait for installs, and the installs wait for those PutMs.
Serving per line removes this cycle.

A second cycle remains where the L2 holds a PutM until the transaction on its
own line closes. Node 0's install waits for a write-back entry whose PutM for
W waits for node 2's transaction on W, while node 2's install waits for an
entry whose PutM for V waits for node 0's transaction on V. The transaction on
V had snooped node 2, which answered from its write-back buffer, and waits
only for node 0's CompAck. Under rules 2 and 3, node 2's PutM for V is
answered at once, because its snoop has been answered, and the same holds for
node 0's PutM for W. A snoop answer waits only for holds, which their counters
end, and for the snoop queue, never for an install, so the wait of a PutM is
bounded.

.. note::

   An L2 that serves each node's requests strictly in order, or that holds a
   PutM until the transaction on its line has closed, can deadlock the LSU
   as above.

A PutM waits for an outstanding snoop of its line (rule 3) because such a
snoop is answered from the write-back entry, and the entry frees on the
PutAck, so the PutAck must not come first. The LSU's write-back buffer
asserts this. Because the sender is listed as none once its PutM is served,
no later snoop reaches it for that line either.

The L2 lists the requester when it sends the response (rule 6) because a
requester can install its line, drain a held store into it and evict it
while its CompAck still waits on the acknowledge channel, so its PutM can
reach the L2 before the CompAck. The requester is then listed as owner and
its PutM is written. An L2 that listed it only at the CompAck would take the
PutM as stale and lose the stored data.

Model checks
------------

Two Murphi models are run by ``make model`` with rumur, at several sizes. Each
run must finish within five minutes, and a time-out fails it. A run must find
no error, except the few listed in `Results`_ that must stop with a given
error.
The message model checks the rules above between two nodes and the L2, with
the holds, the snoop queue and resets. The line-pipe model checks one node's
data cache cycle by cycle, against loads in stage 2 and snoops.

To show that the checks can fail, and that each rule is needed, every rule the
models depend on has a switch. Each case file in ``dv/tests/cases/protocol``
names a model, a rule and an error. For every case file, ``make model`` (its
``model-cases`` part) builds that model with the rule switched off, at the
file's constants, and requires that error. Three switches of the message
model have no case file, and three of the line-pipe model have a removal run
in ``model/model.mk`` instead (see `Results`_). A case file has the fields
``model``, ``rule-removed``, ``constants`` (the size of the counterexample,
when not the model's own), ``model-error``, ``setup``, ``steps`` and
``expect``. The steps give the
sequence as a directed test for the RTL, and ``expect`` gives the outcome with
the rule in place.

Message model
~~~~~~~~~~~~~

``model/coherence.m`` has two nodes and the L2 home, two lines, two data
values, one fill buffer, one write-back entry and one outstanding write per
node. Each channel is a FIFO per node, deep enough for everything a node can
have in flight (request 2, response 2, snoop 2, acknowledge 3), and a message
that overflows it is an error. Any node may load or miss on any line at any
time. In most runs the cache holds one line, so an install may have to
evict the other one first, or wait while its dirty victim has no free
write-back entry.
Every run starts twice, once without reset and once with one reset of either
node allowed at any point, unless its size says otherwise. The reset is one
atomic step.

A node's write stands for a drain, or for an LR/SC pair or AMO. It asks for
ownership with GetM or Upgrade when the line is not in E or M, and it
performs by writing a new value into the line in E or M. In the hold runs a
write also waits for an older load of the other line, which is how a held
write comes to wait behind a request for a line that the other node holds.
The write's window opens when the fill it asked for installs, or, for an
atomic, when it finds its line already in E or M. The window closes when the
write performs or its counter expires. A hold is the window seen by snoops:
while it is open a snoop to the line parks in its snoop-queue entry.

Snoops enter a queue of two entries per node. An entry is answered when its
line has no hold and no older entry has the same line, so snoops to other
lines pass a parked one and answers to different lines leave in any order.
The L2 matches each answer to its transaction by line. The hold counter
counts cycles in the RTL. Here it may expire at any step, which covers every
expiry time, so a counter of one step is enough.

Every message a node or the L2 does not expect in its state is an explicit
error, as is a full channel, and so is a PutAck that reaches a node while a
snoop of the same line waits in its snoop queue (rule 3). The L2 of the
model takes the head of each node's request channel. A Get or Upgrade waits
while its line has a transaction open, and a PutM only while a snoop of its
line to its sender is unanswered. The checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Ownership
     - At most one node holds a line in M or E, and then no other node holds
       it at all. The directory lists every copy, and every M or E copy as
       owner. A write keeps its line in E or M while its window is open, which
       is the form of the progress bound that a model without time can check:
       every ownership a write fetches gives it one window.
   * - Data
     - Every readable copy in every node equals the last value written to the
       line. Every fill that carries data carries that value. When no
       transaction is open and no node holds the line dirty, the L2 copy
       equals it. A reset that loses dirty data rolls the expected value back
       to the L2 copy.
   * - Order
     - A fill that holds data never coexists with an M or E copy in another
       node. Because every readable copy equals the last write, same-line
       accesses cannot be seen out of order.
   * - Deadlock
     - rumur's deadlock check (no state without a move that changes it), and
       for every fill buffer, write-back entry, write, window, request,
       response, snoop and acknowledge channel, snoop queue and L2
       transaction, a liveness property that from every reachable state it
       can still become idle or empty. For a write this means it can still
       perform, and its window can still close.

The liveness properties hold trivially in states before the one allowed
reset, because the reset clears everything. The runs that start without reset
cover those states properly. Note also that "can still become idle" allows the
nodes to stop issuing, so starvation under endless traffic is not checked.

The runs differ in what they allow:

.. list-table::
   :header-rows: 1

   * - Run
     - Writes
     - Cache
     - Resets
   * - coherence
     - drains that wait for nothing
     - 1 line, evictions only by installs
     - 0 or 1
   * - coherence_holds
     - drains that wait for an older load of the other line
     - 1 line, evictions only by installs
     - none
   * - coherence_atomics
     - as coherence_holds, but LR/SC or AMO
     - 1 line, evictions only by installs
     - none
   * - coherence_resets
     - as coherence_holds
     - 2 lines, no evictions
     - 0 or 1
   * - coherence_lone_hold
     - as coherence_holds, but one node at a time has a write, and counters
       never expire
     - 2 lines, no evictions
     - 0 or 1

The lone-hold run checks that a hold that no other hold waits on never needs
its counter to make progress. The counter is only there for holds that wait
on each other, or on an install whose only way is held. The cases for snoops
passing a parked one and for the hold limit need evictions at any time as
well, so their case files set ``ANY_EVICTION=true`` at the lone-hold size (the
hold-limit case with one snoop-queue entry). No run with every rule in place
has that size with evictions at any time.

Line-pipe model
~~~~~~~~~~~~~~~

``model/line_pipe.m`` models one node's data cache in one set, one rumur rule
per clock cycle. The state is what the design keeps: the MESI state of each
way, the line-pipe tag copy and a load-pipe tag copy, the data array (each
bank word has two bytes, enough for a partial store beside a byte it must not
disturb), the ops in P1 to P4, a write queue and a read slot per bank (depth
one), fill buffers, one write-back entry, one committed store waiting in the
write-combine buffer, and the count and phase flag that order installs and
snoops at P0. Between cycles the environment commits a store, sends a snoop
(SnpShared to an owner, SnpUnique to any holder, one at a time, never for a
line whose fill holds data) or answers a fill or a PutM as the message model
does. In each cycle a load may reach any bank in stage 1.

When the install of a fill that the committed store asked for reaches P4,
the install-to-write hold opens on its line with a counter of HOLD_CYCLES (8
in the model). The L2's snoop to that line then waits outside the line pipe
until the drain passes P4 under E or M. The drain needs nothing but P0 at
that point, so the model treats a counter that runs out as an error, which
makes a run check that a ready held drain performs within the bound. The
storm run (``line_pipe_storm``) also offers a snoop to a line outside the
model in any cycle, every cycle included. Such a snoop takes P0 like any
other snoop, goes down the pipe and is answered with SnoopAck. Because
``line_pipe_storm`` passes with a counter of 8, a ready held drain passes P4
at most seven cycles after its install's P4 cycle, whatever the snoops to
other lines do.

Installs to the held line's own set are another matter. With more lines
than ways, loads that miss can bring installs with an open way one after
another for as long as they like. The ready held drain goes ahead of them
as well, so at two ways and three lines a counter of 8 is still enough
(``line_pipe_hold_behind_installs``). With that rule switched off, the drain
stays out of P0 behind them and the hold runs out
(``line_pipe_no_held_over_installs``). The run ``line_pipe_victims`` sets
``CHECK_HOLD=false``, and a hold that runs out then simply ends, as in the
design.

Data are not values. Every copy of a byte carries one bit, set while it holds
the last store to that byte, and a store that passes P4 clears the bit of
every other copy. This checks the same thing as values would, at a fraction of
the states.

The model keeps only the stalls and bypasses of the design (*Saltpan-LSU
design*, section Data cache and the line pipe) and the rules of `Holds and
the snoop queue`_:

* P0 takes at most one op a cycle: a ready held drain, then an install, then
  a snoop, then a drain. A snoop to a held line is not offered. P0 refuses an
  op whose line, or whose victim line, matches an op in P1 to P4, a word in a
  bank write queue or a parked read, and a refused op pushes that queue or
  read slot ahead of loads.
* An install has an open way when it is an UpgradeAck, or when some way is
  invalid or holds a line with no Upgrade in flight and no hold (a dirty line
  only while the write-back entry is free). While such an install is offered,
  drains other than the held one stay out of its set.
* Installs go ahead of the ops that wait behind them in group phases.
  Outside a phase, P0 takes no unheld snoop while an install with an open
  way is offered, and a drain stays out of the set of such an install. A
  drain kept out outside a phase is owed a place in the next group. P0
  counts the installs it takes while an unheld snoop waits or a drain is
  kept out or owed. When the count reaches ``FILL_COUNT`` a phase begins. In
  it, P0 takes no install while the group's snoop waits or the owed drain is
  offered, and the owed drain no longer stays out of the install's set. The
  phase ends when the owed drain has entered and one snoop has entered or
  none waits, and the count starts again from zero. A drain first kept out
  during a phase is owed only in the next group. At most ``FILL_COUNT``
  installs pass a drain that is offered and waits, which the model checks.
  An install with no open way holds back neither snoops nor drains.
* The arrays have one port. P0 leaves P1 empty in the cycle before an
  install reaches P4, for the tag copy. P0 takes no snoop while P1 holds an
  install with data, because the snoop's read in P3 would fall in the
  install's P4 write. It takes no victim read while P2 holds a snoop, because
  the victim read in P1 would fall in that snoop's P3 read.
* A snoop looks up the line-pipe tag copy in P1. Only a snoop that hits a
  line in M reads that line, in P3, and its P4 answer carries that read. A
  snoop that misses or hits a clean line takes no bank.
* The victim is an invalid way if there is one, otherwise any open way. A
  dirty victim is read into the write-back buffer by a victim read op first.
  An install that finds no open way waits outside the pipe.
* Bank priority, highest first: a whole-line access (a victim read in P1,
  the P3 read of a snoop that hit a dirty line, an install write in P4), a
  write queue that must take a new word or was pushed, a pushed read slot,
  the load, a partial read in P1 (the loser parks), an idle write queue, an
  idle read slot.

For example, with ``FILL_COUNT`` = 2, take a SnpShared that arrives while the
fills of two other lines are ready. P0 takes the first install. The second
waits four cycles for the set, and the snoop waits with it, because that
install has an open way. The second install enters in the fifth cycle and
the count reaches two. The snoop cannot follow it at once, because the
install in P1 will write in P4, so it enters one cycle later, ahead of any
further install.

Points that *Saltpan-LSU design* leaves open are settled in the model as
follows:

* Write queue and read slot are one entry deep. The queue writes when its
  bank is free, and is pushed when a drain in P4 brings a new word or a
  refused op matches it.
* At most one partial read per bank is between P1 and its read slot. P0
  holds a partial drain whose bank has its read slot busy, or has a partial
  drain in P1, and pushes the read slot.
* A parked read completes only after its drain has passed P4, and only when
  the write queue of its bank is empty.
* A drain that finds its line in S or I in P1 returns to the write-combine
  buffer, starts Upgrade or GetM, and is not selected again until that fill
  buffer frees. A store performs when it passes P4 under E or M.
* A snoop for a line that is not in the cache is answered in P4 from the
  write-back buffer, or with SnoopAck.
* The model has one open snoop and no answer slots, so a waiting snoop is
  always offered and a snoop phase takes one snoop (``Q`` = 1). A storm
  snoop counts as waiting in the cycle it is offered.
* The read of a dirty victim is an op of its own. Only the install counts
  towards a snoop phase, and a phase keeps the victim read out as it keeps
  the install out.
* The miss unit offers an install only while its victim can have a
  write-back entry. The model therefore counts a dirty way as open only
  while the entry is free. Otherwise the install would keep out the snoop
  that the PutM in the entry waits for.
* In one set, any two whole-line accesses in one cycle use the same macros,
  as two lines of different sets in the same way do in the design. The model
  resolves them as the macros would: the write wins, then the snoop's P3
  read, and a read that loses gets the bytes of another line. Those bytes
  are marked stale, so the data check catches any snoop answer or victim
  that lost the port.

Two further rules keep installs apart and keep a bank write queue from
overflowing. Their counterexamples are ``line_pipe_install_same_way.txt``
and ``line_pipe_write_queue_full.txt`` in the table below.

* P0 selects no install while another install or victim read of the same set
  is in P1 to P4. Otherwise two installs to one set can choose the same
  invalid way, because the second is selected in P0 while the first is in P4
  and the way still reads invalid, and its victim has no line for the refusal
  to compare.
* P0 issues no victim read while a drain is in P3, and no snoop while a
  drain is in P1, so the write queue can always write in the drain's P4
  cycle. P0 does not know yet whether the snoop will read, so every snoop
  counts. Otherwise a drain can reach P4 with its bank write queue full
  (loads kept the older word out of the bank) in the cycle a victim read in
  P1 or a snoop's read in P3 takes every bank, and the queue can neither
  write nor take the new word. This needs three lines in three ways of one
  set.

.. list-table:: Line-pipe checks
   :header-rows: 1

   * - Check
     - How
   * - Ownership
     - A line sits in one way at most. A held line stays in E or M until its
       drain performs. The tag copies agree for every valid
       way. Every queued write and parked read belongs to a line the cache
       holds in M (a parked read also in E, before its drain's P4). A queued
       write lands only on such a line. An install never overwrites an M
       line. The L2 lists every copy, and every M or E copy as owner.
   * - Data
     - Every cached byte holds the last store unless that store is still
       queued or parked. A load that wins its bank reads, at stage 2, only
       bytes that hold the last drained store. Snoop data (read in P3, or
       from the write-back entry), victim data and every fill carry the last
       store of every byte. The L2 copy is current when the node holds no
       dirty copy.
   * - Order
     - The line-pipe tag copy is never read and written in one cycle. A
       partial read in P1 never meets an install write, and a write queue
       that must take a new word always gets its bank. A partial read never
       loses its bank with its read slot busy, and a drain's parked read is
       still there at its P4. Whole-line accesses that meet are left to the
       data check, as described above.
   * - Deadlock
     - A hold never runs out (unless ``CHECK_HOLD=false``), so a ready held
       drain passes P4 within HOLD_CYCLES cycles of its install. Liveness
       properties: the committed store drains, every snoop is answered,
       every fill buffer, write-back entry, write queue and read slot frees.

Results
~~~~~~~

Every figure below was measured by one run of ``make model``. Its
``model-check`` and ``model-failures`` parts print the states, rules fired
and time of each run. Each run used two threads, on an eight-core machine
that was also building and running simulations. Times include the liveness
proofs. The whole ``make model`` took 23 minutes, about half of it in the case
runs.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Result
     - States
     - Rules fired
     - Time
   * - coherence
     - 2 nodes, 2 lines, cache of 1 line per node, drains, 0 or 1 reset
     - no error
     - 965,493
     - 4,762,289
     - 82 s
   * - coherence_holds
     - as above, drains behind an older load, no reset
     - no error
     - 599,404
     - 2,352,921
     - 44 s
   * - coherence_atomics
     - as coherence_holds, with LR/SC or AMO
     - no error
     - 667,644
     - 2,636,745
     - 52 s
   * - coherence_resets
     - cache of 2 lines, drains behind an older load, 0 or 1 reset
     - no error
     - 402,211
     - 1,571,121
     - 29 s
   * - coherence_lone_hold
     - cache of 2 lines, one writer at a time, counters stopped, 0 or 1 reset
     - no error
     - 61,919
     - 196,693
     - 4 s
   * - line_pipe
     - 2 ways, 2 lines, 1 bank, 2 fill buffers
     - no error
     - 81,538
     - 530,656
     - 106 s
   * - line_pipe_one_way
     - 1 way, 2 lines, 1 bank, 2 fill buffers
     - no error
     - 90,819
     - 377,440
     - 23 s
   * - line_pipe_three_ways
     - 3 ways, 3 lines, 1 bank, 1 fill buffer, without liveness
     - stopped at its time-out of 300 s, with no error found until then, on a loaded machine
     - not finished
     - not finished
     - 300 s
   * - line_pipe_storm
     - as line_pipe, a snoop to another line in any cycle, without liveness
     - no error
     - 570,154
     - 7,172,382
     - 106 s
   * - line_pipe_victims
     - 2 ways, 3 lines, 1 bank, 1 fill buffer, holds may run out, without
       liveness
     - no error
     - 1,105,925
     - 9,277,049
     - 171 s
   * - line_pipe_hold_behind_installs
     - as line_pipe_victims, holds that may not run out
     - no error
     - 1,105,925
     - 9,277,049
     - 288 s
   * - line_pipe_hold_bound
     - as line_pipe_hold_behind_installs with holds of 14 cycles
     - no error
     - 1,105,925
     - 9,277,049
     - 151 s

The runs below must stop with the error given. Each switches off a
line-pipe rule whose counterexample has no case file yet, so they show only
that the model needs the rule, with no directed test for the RTL. Without
the group order, installs of a set keep a drain out while a snoop to its
line holds it back, and a second install passes it
(``line_pipe_no_drain_turn``). Without held drains going ahead of installs
of their own set, the held drain stays out of P0 behind them until its hold
runs out (``line_pipe_no_held_over_installs``). A run that stops at an error
explores a different number of states each time, because the two threads
race to it.

.. list-table:: Runs that must stop with an error
   :header-rows: 1

   * - Run
     - Rule switched off, size
     - Error
     - States
     - Rules fired
     - Time
   * - line_pipe_no_snoop_read_port
     - ``RULE_SNOOP_READ_PORT``, as line_pipe. A snoop enters behind an
       install, and its P3 read of a dirty line loses the arrays to the
       install's P4 write.
     - line leaves the cache without the last store
     - 11,262
     - 62,692
     - 1 s
   * - line_pipe_no_victim_read_port
     - ``RULE_VICTIM_READ_PORT``, as line_pipe_victims. A victim read enters
       behind a snoop, and loses the arrays to the snoop's P3 read of another
       dirty line.
     - line leaves the cache without the last store
     - 332,606
     - 2,583,854
     - 20 s
   * - line_pipe_no_held_victim
     - ``RULE_HELD_NOT_VICTIM``, as line_pipe_one_way. The held drain waits
       for the install of a load's fill, which evicts the held line.
     - no error found, which fails the run, because the held drain now writes before any install can take its line
     - 90,819
     - 377,440
     - 6 s
   * - line_pipe_no_drain_turn
     - ``RULE_DRAIN_TURN``, as line_pipe_victims. Installs of a set keep a
       drain out while snoops to its line hold it back, and a second install
       passes it.
     - drain kept out of P0 behind more than FILL_COUNT installs
     - 63,198 (before held drains went ahead of installs of their set)
     - 409,639
     - 2 s
   * - line_pipe_no_held_over_installs
     - ``RULE_HELD_OVER_INSTALLS``, as line_pipe_hold_behind_installs. The
       held drain stays out of P0 behind installs of its set until its hold
       runs out.
     - hold expired before its write performed
     - 495,935
     - 3,824,266
     - 221 s

.. list-table:: Counterexamples, each found with one rule switched off
   :header-rows: 1

   * - Rule switched off
     - Error found
     - Case
   * - L2 waits for CompAck (rule 4)
     - A SnpShared reaches a fill buffer that holds Data for the line not yet
       installed.
     - ``snoop_before_compack.txt``
   * - Write-back buffer answers snoops (rule 15)
     - The L2 sends the requester its stale copy, because the dirty data sat in
       the write-back buffer.
     - ``snoop_hits_writeback.txt``
   * - Stale PutM is dropped (rule 7)
     - A stale PutM overwrites the L2 copy after a newer PutM from the other
       node.
     - ``stale_putm.txt``
   * - A PutM waits for the answer to a snoop of its line to its sender
       (rule 3)
     - PutAck reaches a node whose snoop queue holds a snoop of the line.
     - ``putm_after_snoop.txt``
   * - Upgrade of an unlisted node gets Data (rule 8)
     - UpgradeAck reaches a node whose shared copy a SnpUnique took.
     - ``upgrade_after_losing_copy.txt``
   * - Upgrade pins its line (rule 18)
     - UpgradeAck reaches a node that evicted its shared copy.
     - ``evict_during_upgrade.txt``
   * - A reset requester's transaction still collects its snoop answers
     - A snoop answer arrives after the L2 closed the reset requester's
       transaction.
     - ``reset_requester_during_snoop.txt``
   * - Install-to-write hold
     - A SnpShared takes a line that a drain fetched before the drain wrote
       it.
     - ``install_hold.txt``
   * - Atomic hold window
     - A SnpShared takes the line of an LR/SC pair that found it in E.
     - ``atomic_hold.txt``
   * - Hold counter (one node, 1 line per cache)
     - Deadlock. The held drain waits for its load of the other line, and
       that load's install has only the held line as its victim.
     - ``hold_counter_own_install.txt``
   * - Hold counter (two nodes, 2 lines per cache)
     - Deadlock. Each node's held drain waits for a load of the line the
       other node holds, and each load's snoop is parked under the other
       hold.
     - ``hold_counter_cross_nodes.txt``
   * - A held line is never a victim
     - The install of the held drain's own load evicts the held line.
     - ``held_line_victim.txt``
   * - Snoops to other lines pass a parked snoop (lone hold)
     - Deadlock. A snoop to the line that the held drain's load needs waits
       behind the parked snoop, which waits for that drain.
     - ``snoop_passes_parked.txt``
   * - At most one hold less than snoop-queue entries (one entry)
     - Deadlock. The parked snoop takes the only entry, and the snoop that
       the held drain's load needs cannot enter.
     - ``hold_limit_full_queue.txt``
   * - A snoop outstanding at a resetting node counts as answered
     - Deadlock. The L2 waits for ever for the answer of a node that has
       reset.
     - ``reset_holder_during_snoop.txt``
   * - A reset requester's transaction writes its snoop data into the L2
     - The owner's SnoopAckData for a dropped GetS is thrown away, and the L2
       copy is stale while the owner keeps a clean copy in S.
     - ``reset_requester_keeps_snoop_data.txt``
   * - P0 refuses a line with a queued write or parked read (line pipe)
     - A snoop's whole-line read misses a drained byte still in the write
       queue, and the snoop data leaves without it.
     - ``line_pipe_snoop_behind_queued_write.txt``
   * - Victim choice skips a line with an Upgrade in flight (line pipe, one
       way)
     - A fill install evicts the shared line, then UpgradeAck finds no copy.
     - ``line_pipe_evict_during_upgrade.txt``
   * - P0 bubble before an install's P4 (line pipe)
     - The line-pipe tag copy is read and written in one cycle.
     - ``line_pipe_tag_port.txt``
   * - One install per set in P1 to P4 (line pipe, one way)
     - A second install takes the way the first one fills, and a drain of
       the first line writes into the second.
     - ``line_pipe_install_same_way.txt``
   * - No whole-line read beside a drain's P4 (line pipe, three ways)
     - A bank write queue overflows.
     - ``line_pipe_write_queue_full.txt``
   * - A ready held drain goes first at P0 (line pipe, storm)
     - Snoops to other lines take P0 after the install, and the drain
       reaches P4 only after its hold has run out.
     - ``line_pipe_held_first.txt``

Three rules have no case file and no removal run, so ``make model`` never
switches them off. We keep them for the reasons given:

* No Get for a line in the write-back buffer (rule 16,
  ``RULE_NO_GET_IN_WRITEBACK``). The request channel is in order, so a node's
  PutM always reaches the L2 before its later Get for the same line. The rule
  makes the snoop answer unambiguous (a line is never in a fill buffer and the
  write-back buffer at once), and the L2 needs it, because it serves a node's
  requests per line and a Get could otherwise pass the PutM of its own line.
* A PutM does not wait for the transaction on its line (``RULE_PUTM_PASSES``).
  The cycle this rule breaks, the second one of `Per-line service and the PutM
  rule`_, needs more fill buffers and write-back entries per node than the
  model has (see `What the models leave out`_). No test reaches it either, so
  the rule rests on the argument given there.
* Snoops to one line stay in order (``RULE_LINE_ORDER``). The L2 runs one
  transaction per line and waits for every answer, so a node never has two
  snoops to one line outstanding. A reset requester's transaction keeps its
  line busy until its snoops are answered, which keeps this true across
  resets.

With two ways and two lines no install ever needs a victim, so the upgrade
pin and the one-install rule show no error there, and their cases run at one
way. Likewise the victim rule and the own-install deadlock need one line per
cache, and the cross-node deadlock needs two.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Message model:

* Beats, ids and backpressure timing. A message is one step, and responses and
  acknowledges are taken whenever they are at the head of their channel.
* More than one fill buffer and more than one write per node. A node
  therefore has at most one hold, and the hold limit is only checked between
  one snoop-queue entry (no hold) and two (one hold).
* Service per line. With one fill buffer a node never has a Get queued
  ahead of a PutM while an install waits for a write-back entry, so the L2
  of the model takes the head of each request channel and only the PutM rule
  is modelled. Both cycles of `Per-line service and the PutM rule`_ need
  more fill buffers and write-back entries than the model has.
* The length of the hold counter and the progress bound in cycles. Expiry
  may happen at any step. The line-pipe model checks the part of the bound
  that P0 adds.
* A write waits for at most one older load. Release order, fences and the
  reservation of an LR/SC pair (an SC here always writes) are left out.
* Evictions at any time (a clean line dropped silently, or a dirty one
  written back). Every run in the table above sets ``ANY_EVICTION=false``,
  so a line leaves only for an install that needs a way. Only some case
  runs, each with its own rule switched off, allow them, by keeping the
  model's default of ``ANY_EVICTION=true`` or setting it.
* Resets in ``coherence_holds`` and ``coherence_atomics``. Resets beside
  holds and parked snoops are covered by ``coherence_resets`` and
  ``coherence_lone_hold``, at a cache of two lines.
* More than two nodes, more than two lines, L2 capacity and L2 evictions.
* More than one reset per run, and the reset's duration.
* Replacement policy. Any line that is not pinned or held may be the victim.

Line-pipe model:

* LR, SC and AMO read-modify-writes and the reservation. The held op is the
  committed store's drain, and the atomic hold window is checked only in the
  message model. The port rules for an atomic (it reads in P1 and writes in
  P4) are modelled only for installs and victim reads.
* The snoop queue and its answer slots. The model has one open snoop from
  the L2, which waits outside the pipe while its line is held, and in the
  storm run snoops to a line outside the model that need no state. A snoop
  phase therefore takes one snoop, where the design takes up to
  ``SNOOP_ENTRIES``.
* The bounds ``D_snoop`` and ``D_fill``. The liveness properties only ask
  that every snoop and fill can still finish, which would hold without snoop
  phases too. The order at P0 is modelled, but no check measures how long a
  snoop or an install waits. Only the held drain's wait is measured, by its
  hold.
* Liveness in the three-way, storm and victims runs, which set
  ``CHECK_PROGRESS=false``. The storm run still checks that every hold ends
  by its drain. The victims run does not, because there the hold can run out
  (see `Results`_).
* The load side of the design: the load queue's head load, which stays out
  of stage 1 when its bank access would meet a whole-line write in P4, the
  spacing of P4 writes while a split head load waits, and the head's
  priority between the load pipes. A load of the model may reach any bank in
  any cycle, which includes all the head does. The write spacing only adds
  idle cycles at P0.
* The marks that snoops and evictions set on loads, the load queue, the store
  queue and forwarding. A byte whose store is queued or parked counts as
  forwarded from the store queue and is not checked at stage 2.
* A second load pipe and bank conflicts between loads.
* Two banks. Every run has one bank, so the banks are one resource here.
* More than one set. Where the design refuses an op for its whole set (an
  install behind anything of its set, a snoop behind an install of its set),
  the model refuses it only for the lines involved, so it allows more orders
  than the design.
* More than one committed store at a time, write-combining and release order.
* Pseudo-LRU order (any open way may be the victim).
* Queues deeper than one entry. The design keeps four entries per bank, and
  a partial word waits for its read in its own write-queue entry instead of
  a read slot.
