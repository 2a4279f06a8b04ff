Saltpan-LSU design
==================

Saltpan-LSU executes the memory micro-ops of one core out of order. Loads run
as soon as their address is known, take bytes from older stores still in the
store queue or from the L1, and are re-executed when a later discovery shows
that they read a value they were not allowed to read. Stores wait in the store
queue until they retire, then drain through write-combine entries into the L1
under M or E ownership. The whole block runs on one core clock with a target of
384 MHz (2.6 ns) in ASAP7. The port rules are in *Saltpan-LSU interface* and
the L2 messages in *L2 protocol*.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Dispatch
     - ``sp_dispatch``
     - Up to four micro-ops a cycle into the queues, tails and credits, flush rollback
   * - Load pipes
     - ``sp_load_pipe``
     - One or two five-stage pipes: address, translation, cache and store-queue lookup, writeback
   * - Store-address pipe
     - ``sp_sta_pipe``
     - Address, translation, store-queue address write, violation search
   * - Data TLB
     - ``sp_dtlb``
     - 48 entries, a lookup port per pipe, four walks in flight, invalidation
   * - Load queue
     - ``sp_load_queue``
     - Load state, replay select, sleep and wake-up, violation search, frees at retire
   * - Store queue
     - ``sp_store_queue``
     - Address and data halves, per-byte forwarding select, completion, commit, hand-over to the drain
   * - Data cache
     - ``sp_dcache``
     - Tags, data banks, MESI state, bank arbitration, and the line pipe
   * - Miss handling
     - ``sp_miss_unit``
     - Fill buffers, write-back buffer, snoop answers, the L2 channels
   * - Store drain
     - ``sp_store_drain``
     - Write-combine entries, ownership requests, drain writes into the line pipe
   * - Ordering unit
     - ``sp_ordering``
     - Barrier table of fences with their counters, fence completion
   * - Dependence predictor
     - ``sp_mdp``
     - Store sets: 1,024-entry SSIT, LFST, training, periodic clearing
   * - Exclusives and atomics
     - ``sp_atomic``
     - Reservation monitor, SC, AMOs in L1
   * - Stride prefetcher
     - ``sp_prefetch``
     - Stride table by PC hash, frontier advance, prefetch queue, probes into idle load-pipe slots

Larger units are split into modules that carry the unit's name as a prefix
(for example ``sp_load_queue_pick`` and ``sp_dcache_line_pipe``), and the
address generator that the pipes share is ``sp_agen``.

Shared code sits in ``sp_lsu_pkg`` (types sized for the largest legal
parameters, so no type depends on a top-level parameter), ``sp_ram_1rw`` (the
RAM wrapper, which maps arrays over 4,096 bits to ASAP7 macros and keeps
smaller ones in flops), and small FIFOs and arbiters.
``sp_fifo`` keeps ``DEPTH`` entries in flops. ``o_rdata`` shows the head while
``o_empty`` is low, and ``o_count`` the entries. A push when full without a pop,
and a pop when empty, are not allowed.

Order by queue position
-----------------------

At dispatch every load records the store queue tail, and every store the load
queue tail. A store is older than a load exactly when its store queue position
is older than the position the load recorded. Ages are compared only for flush
and retire, and only on uncommitted entries. We do it this way because a
committed store can sit in the store queue, waiting for ownership, while the
core retires hundreds of younger instructions. Its age would then wrap and look
younger than loads that follow it. Its queue position cannot wrap while it is
still in the queue.

Load pipe
---------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Pick the load queue's replay candidate or the core's issue. Add base and offset. Detect a crossing of an 8-byte boundary and split it into two halves that take stage 0 in consecutive cycles.
   * - 1
     - DTLB lookup. Bank request from address bits 5:3. Tag-copy and data-bank macro addresses from the translated set index.
   * - 2
     - Macro outputs, tag compare against the MESI state flops, way select. Store queue match request. Write the physical word address and the executed flag into the load queue.
   * - 3
     - Store queue select, first level. A hit with no store match is aligned and extended into the writeback register. A miss asks the miss unit for a fill buffer.
   * - 4
     - Store queue select, second level, byte merge with the cache word, writeback of forwarded loads. The load's outcome is reported to the load queue.

A load accepted in cycle N is in stage 3 in cycle N+3 and its data is on the
writeback port in N+4. Forwarded loads leave from stage 4 and reach the port in
N+5. Stages 3 and 4 of a pipe share its one writeback register, so a hit in
stage 3 that meets a forwarded load in stage 4 moves to stage 4 and leaves one
cycle later.

A load that cannot finish goes back to sleep in the load queue with a reason
and an id. Every wait is a level the queue checks when the load goes to sleep
and in every cycle after, never an event, so a wake-up that happens during the
load's trip down the pipe cannot be missed.

.. list-table:: Replay reasons
   :header-rows: 1

   * - Reason
     - Wakes when
   * - Bank conflict, writeback path busy
     - Next cycle
   * - DTLB miss
     - The walk slot it waits on is free
   * - Walk slots full
     - A walk slot is free for it, or two while the head load keeps one
   * - Cache miss
     - The fill buffer it waits on has installed its line
   * - Fill buffers full
     - Two fill buffers are free, or three while the head load keeps one
   * - Store data missing for a needed byte
     - That store's data is written
   * - Predicted dependence
     - That store's address is known, or the store has left the queue
   * - RCsc acquire behind an undrained RCsc release
     - The store queue head has passed the release
   * - An older LR, SC or AMO covers a needed byte
     - The store queue head has passed that op

Store-address pipe and store queue
----------------------------------

The store-address pipe has the same first stages as a load pipe. Stage 2
writes the physical word addresses and byte masks into the store queue, where
loads in their stage 2 see them from the next cycle. In stage 3, one cycle
later, the store searches the load queue for younger loads that have already
executed and overlap it. A load sets its executed flag in the same cycle it
matches the store queue, so every load either sees the store or is seen by it.

Stage 0 of both pipes uses one address generator. It adds base and offset,
and next to that full add it forms the address of the second 8-byte word and
the byte masks of both words from the low three bits alone. The second half of
a split access then starts from a register, not from another adder, because
a second adder between the issue operands and that register does not fit in
the clock period.

Each store queue entry holds up to two word addresses with a byte mask each
(two only for a store that crosses an 8-byte boundary) and the data aligned to
those words. The forwarding select works per byte of the load's half. Stage 2
forms, for each byte, the vector of entries that are older than the load, have
a known address, write that byte, and have not drained that half. Stage 3
picks the youngest within each group of eight entries. Stage 4 picks across
the groups and muxes the data. Bytes with no match come from the cache.

A store completes once its address and data are known and its violation
search is done. It commits when the retire pointer passes it, and from then on
it is older than every load in flight. Committed stores go to the drain in
order, two a cycle. Each half stays in the store queue, still forwarding, until
the drain reports that its bytes are readable from the data arrays. Then that
half is marked drained. The entry is freed when both halves are drained.

A store whose lookup misses the DTLB parks instead of blocking the port. There
are four parking slots, as many as walks can be in flight. A slot keeps the
half as it left stage 1, the walk slot it waits on, and whether it found no
walk slot at all. When that walk slot frees (for a store that found none, when
a slot is free for it, as below), the slot wakes. Issue ready then drops for
one cycle and the parked half goes through stage 0 again. It keeps its parking
slot while in flight. It frees the slot when its last half gets past
translation, or parks again in the same slot when it misses again. A half 0
that hits passes the slot on to its half 1. Take a store A that misses on page
P, followed by B and C on pages in the TLB. A parks in cycle 1. B and C are
written into the store queue in cycles 3 and 4 and forward to younger loads
from then on. When the walk for P ends, A takes the next free cycle of stage 0
and is written two cycles later.

Issue ready is registered, so it has to cover the two stores that can still
reach stage 1 without a slot: the one in stage 0 and the one the core may
issue next. Ready stays high while one slot is free, or two while stage 0
holds a store that has no slot yet. A flush frees slots by age, like the
stages. An invalidation needs nothing of its own, because a discarded walk
frees its walk slot like any other, and the parked store misses again and
opens a new walk.

Without help, a store that found no walk slot could wait forever, because the
load pipes look up the DTLB in the same cycle and can take every slot that
frees. We therefore queue such halves. A 4 by 4 matrix of "waited first" bits
orders the parked halves that found no slot, and each of them has a rank, the
number of waiting halves ahead of it. Every DTLB port gets a count of free
slots that it must leave: the load ports, and any store lookup that is not a
waiting half, leave as many as halves are waiting, and a waiting half leaves
its rank. A waiting half wakes once more slots are free than its rank, goes
back through stage 0 ahead of the other awake slots, and always finds its
slot. A half that finds no slot again keeps its place in the line. For
example, with all four slots busy, store A misses and waits with rank 0, and
store B then waits with rank 1. When slot 2 frees, loads see one free slot and
two halves waiting, so they leave it alone, and A takes it three cycles later.
When the next slot frees, B takes it the same way. Loads that miss meanwhile
sleep on a full table and retry when any slot is free, so they can replay
while a slot is kept (the few cycles until the waiting half takes it).

Data cache and the line pipe
----------------------------

The L1 is physically indexed and tagged, with 64-byte lines in eight banks of
eight bytes. Each bank keeps all ways, so a load reads one bank word per way
and selects in stage 2. Tags are kept in one copy per load pipe plus one for
the line pipe, and fills write every copy. MESI state and pseudo-LRU bits are
in flops and reset to invalid, so the cache is empty one cycle after reset
without clearing any RAM.

The line pipe is the only writer of tags, state and data.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - Select a held op that is ready, then an install or a snoop in the order given below, then an atomic, then a drain. Choose an install's victim. Refuse an install while anything of its set is in P1 to P4 or in a bank write queue, and any other op while its line or an install of its set is. Keep drains and atomics out of the set of an offered install that has an open way, until the group phase that they are owed. Put a drain's words into the bank write queues. Take nothing while P3 holds a line write, because its tag write in P4 would meet the tag read of P1. Take no snoop while P1 holds an op that writes the arrays in P4 (an install that writes its line, or an atomic), because the snoop's read in P3 would meet that write. Take no install with a dirty victim and no atomic while P2 holds a snoop, because their read in P1 would meet the snoop's read in P3.
   * - P1
     - Read the line-pipe tag copy. Read the victim's way for a dirty victim, or the whole line of every way for an atomic.
   * - P2
     - Read the MESI state and compare tags. Confirm or drop the drain's queued words. Decide the atomic's outcome. Count the set's pins.
   * - P3
     - Answer the drain. Run the AMO ALU. Hand a dirty victim to the write-back buffer. Read the hit way's line for a snoop that hit a line in M.
   * - P4
     - Write the state, tag and line of an install, the state of a drain or a snoop, and the word of an atomic. Answer the atomic, or the snoop with the line from the bank outputs. Send marks.

Two installs to one set are never in the line pipe together. A free way has no
line to compare, so comparing lines alone would let both installs pick the
same invalid way.

An install and a snoop of one set keep each other out of P0 while the other
is in P1 to P4. With priority alone, fills of a busy set that become ready
every five cycles would keep a snoop out for good, and snoops to other lines
of the set would do the same to an install. Drains and atomics stay out of
the set of an offered install that has an open way, so that a stream of them
cannot keep the install out, and the same fills would keep them out for good
too. P0 therefore orders installs against the ops that wait behind them in
phases. Outside a group phase installs go first, and an unheld snoop is not
taken while an install with an open way is offered, even while that install
waits for its set. A drain or atomic that such an install keeps out is owed a
place in the next group. A counter counts the installs that P0 takes while an
unheld snoop waits in the snoop queue, with or without an answer slot, or
while a drain or atomic is kept out or owed. When it reaches
``FILL_BUFFERS`` a group phase begins. In it P0 takes no install while the
offered snoop is unheld and has an answer slot, or while the owed drain or
atomic is offered, and the owed ops are no longer kept out of the install's
set. The ops of the group take P0 in the usual order, so the waiting snoops
enter back to back, then the atomic and the drain. The phase ends when the
owed ops have entered and either ``SNOOP_ENTRIES`` snoops have entered in it
or no unheld snoop waits, and the counter starts again from zero. A drain or
atomic kept out during a phase is owed a place only in the next group, so
that a stream of drains cannot hold the phase open. The owed drain also goes
ahead of a snoop to its own line, which is then a snoop that came after its
group's snoops and waits for the next group anyway. The counter is one for
all waiting ops, so installs that enter while an older snoop is offered count
for the younger ones too. A snoop defers only to an install that has an open
way, because pins can last longer than a snoop may wait. Only installs ahead
of it and one group can keep an install out. For example, in the min build,
with fills of set 0x98 ready back to back, SnpUniques to two lines of that
set waiting and a drain to a third line of the set, P0 takes four installs
five cycles apart, then the two snoops back to back five cycles after the
last install, then the drain, and the next install five cycles after the
drain.

Each bank is arbitrated on its own in every cycle. A whole-line access of the
line pipe takes all eight banks and wins. These are the reads of P1 (a dirty
victim's way, or every way for an atomic), the read of P3 for a snoop that
hit a line in M, and the writes of P4 (an install's line or an atomic's
word). A bank write queue that must go comes next, then the loads, then the
queue's other reads and writes. A queue must go when it is full, when an op
refused at P0 waits on it, or after 15 cycles without its bank. When both
load pipes want one bank, pipe 1 shares pipe 0's read only if both loads have
the same virtual word and the same set. Otherwise the pipe that carries the
load queue's head load keeps the bank, or pipe 0 when neither does, and the
other load replays. The set is compared too because a load that a flush
removes in stage 1 makes no TLB lookup but still asks for its bank, so its
set can be any value.

The head load is also kept out of whole-line writes, because installs can
come without end and in step with its replays, and each refusal would cost it
a whole trip through the pipe. The line pipe announces its P4 writes one
cycle ahead from P3, and two cycles ahead from P2, where an atomic counts
because it has not yet decided whether it writes. Stage 0 does not pick the
head's replay in a cycle in which its bank request in stage 1 would meet an
announced write, and for a split load both halves' cycles must be free. The
stage then stays empty for that cycle. The core's issue cannot take it,
because its ready is registered and low while a replay waits. While a split
head waits for two free cycles in a row, P0 takes no install and no atomic
while P1 or P2 holds an op that writes the line, which keeps the P4 writes
three cycles apart. Installs every second cycle would otherwise never leave
it such a pair.

Drain data never travels down the line pipe. At P0 a drain puts one word into
the write queue of every bank it touches. A queue has four entries, and the
drain is taken only when every queue it needs has room, so a whole-line
access that holds every bank can never make a queue overflow behind it. P2
confirms the words, with their way, when the drain found its line in E or M,
and drops them otherwise. Because the macros have no write mask, a word that
covers only part of its bank word first reads that bank word (from the drain's
P1 on), merges its bytes in, and then writes the whole word. A read that
loses its bank to a load waits in its queue entry, so the line pipe keeps
issuing.

Miss handling
-------------

A load miss takes a fill buffer and sends GetS. A later load to the same line
merges into that buffer and sleeps on its id. The drain sends GetM for an
absent line and Upgrade for a line in S. The fill buffer collects two 256-bit
beats in flops, asks the line pipe to install the line, and sends CompAck once
the line is installed. The ready buffers take turns in one install register.

Loads and prefetches never take the last free fill buffer, which is left to
the drain and the atomics unit. The retire pointer can wait for either of
them, while younger loads keep missing and reach the miss unit up to twice a
cycle. The atomics unit asks for a buffer only in the cycle of its line-pipe
answer, so without a buffer of its own it could find every buffer taken at
each pass. The cost is one buffer fewer for loads, 15 of 16 on the large
build. The atomics unit's buffer also sends its request ahead of the others,
so GetS requests of younger loads that wait for the channel do not hold it
back.
A refused install keeps its place in the register unless the line pipe
reports that no way of its set is open (every way pinned by an Upgrade or
held). The miss unit then offers the next ready buffer, because the install
that releases the pins may wait behind it. Giving up the place on any other
refusal would let later fills of a busy set go first again and again.

The miss unit loads the install register only while every install in flight,
this one included, has a free write-back entry for its victim, so an offered
install never waits for an entry. This matters because snoops wait behind an
offered install with an open way. An install that waited for an entry would
hold them back, while the PutAck that frees the entry can wait for the answer
to one of those snoops (*L2 protocol*, section Rules the L2 keeps).

An Upgrade's install goes into the way of the shared
copy. Any other install takes an invalid way if there is one, else the
pseudo-LRU way, else the lowest way that may go. A way with an Upgrade in
flight or a held line is never chosen, and the way of a line of the oldest
load is chosen only when no other way may go. Dirty victims go to the write-back
buffer and leave as PutM. Clean victims are dropped silently. No Get goes out
for a line that is still in the write-back buffer before its PutAck.

The drain asks the miss unit for ownership in the same cycle the line pipe
tells it that the line is absent or shared. A load's fill of that line that
had its data but was not yet installed still holds its fill buffer then,
because the install cannot enter the line pipe while the drain is in it. The
request merges with that buffer, and the drain tries again after the install.
Asking later could find the buffer already freed and send a second Get for a
line the node holds. A request the miss unit cannot take sends the drain back
for a new lookup.

A drain or an atomic that P3 or P4 sends off for an Upgrade pins its way
until it comes back, because the miss unit pins the way only from the cycle
after it takes the request. A refused request pins nothing, because no Upgrade
is in flight. Otherwise the retries would keep the way pinned for good. For
example, in a two-way set whose lines are both shared, two drains refused for
want of a fill buffer would pin both ways, while every buffer waited to
install a fill into that set.

Taken Upgrades never pin every way of a set either. The line pipe counts the
set's pins at P2 from the pin registers, with the answers of the drain in P3
and the atomic in P3 or P4 counted whether or not they are taken, and a drain
or atomic whose Upgrade would take the last open way is refused at P3 or P4
(the request to the miss unit is masked in the top). Without this, two nodes
that each pinned every way of a set for Upgrades, while each loaded the other
node's lines of that set, would each wait for installs that could not find a
way, and each node's Upgrades would wait at the L2 for the other node's
CompAcks.

The load queue registers the line of its head load, one per half, from the
second cycle after the load's first trip with a physical address until it is
done or flushed. The
victim choice learns the way of such a line when P4 writes its tag, forgets it
when a snoop invalidates the line or the head moves on, and keeps that way
from installs. Without this, a load woken by its fill could lose its bank to
the next install, and by the time it replayed, a later install into a two-way
set had evicted the line again, so the oldest load could miss for good.
Every load becomes the oldest in turn. The pin gives way when every other way of the set is pinned, so an install
never waits on a load, and a load can still lose its line only while
Upgrades, holds or atomics close every other way of its set. A line that was
already present when its load became the head, or that was installed in the
two cycles before the pin, is kept only from its next install.

The head load also keeps the last fill buffer free for loads and the last
free walk slot. When it goes to sleep because no fill buffer was free for
loads, or because no walk slot was free for it, the load queue raises a registered flag for that
resource in the cycle after the report and holds it until the load's next
report, so the flag covers the wake-up and the replay up to the request it
protects. A replay of the head that loses its bank reports a sleep with no
reason before it has asked for a buffer, so such a report keeps the head's
buffer wait and its flag. The head can still lose its bank to a whole-line
read or to a bank write queue that must go, so without this the flag would
drop and a younger load could take the buffer in the cycles before the next
replay. A walk slot is refused in stage 1, three cycles before the report,
so the top registers that refusal and the walk flag rises from it, in the
second cycle after the refusal. Each
load pipe compares the index of its load in stage 1 and in stage 3 with the
registered head index and sends the result with its lookup and its miss
request. While the buffer flag is up, the miss unit lets another load take a
buffer only if three are free for it and for the loads ranked ahead of it in
the same cycle, one for the head and the one that loads leave to the drain
and the atomics unit. A load on the line that the head asks for in the same
cycle is not held back, because the head shares its answer. Prefetches leave
``PF_FB_FREE`` buffers, and two while the flag is up, and drains and atomics,
which are older than every load, may still take the head's buffer. While the walk flag is up, a load port that
carries another load or a probe leaves one more free walk slot than the
waiting store halves need.

Take the large build with loads in the 15 fill buffers they may use and the
head asleep for want of one. A buffer frees, and the head wakes. A younger
load that reaches stage 3 before the head's replay finds two buffers free, is
refused and sleeps as if none were free for it, and the head takes the buffer
when its replay gets there.
Without the flag the younger load would take it, and this could repeat for as
long as younger loads kept missing, until the load queue was full. For the
other loads, the rows Walk slots full and Fill buffers full of the replay
table ask for one more free while the flag is up, so a refused load sleeps until then
or until the flag drops, and does not replay against the kept one.

The head needs no such help to keep its DTLB entry between the install of its
walk and its replay. An install takes an invalid entry or the round-robin
victim, at most one a cycle, and the victim pointer moves only when it is
used. The walk slot frees with the install, and the head, as the oldest
ready load, is the first replay candidate of its pipe, so it looks the page up
again about four cycles later. An entry installed as the victim is replaced
only after 47 further victim installs. An entry installed into an invalid
entry just ahead of the pointer, after an invalidation, can be replaced within
those four cycles. The load then walks again, and the TLB is full by then, so
the new entry is the victim and stays. A split head whose halves lie on two
pages waits for the second walk with the first page installed. With the TLB
full it loses that entry only if 47 other walks end during the second one. If
an invalidation has just freed the entry at the victim pointer, the first
page can land there and be replaced by the next walk to end. The head then
walks once more, and as the TLB is full by then the entry stays.

Whole-line accesses cannot keep the head from its bank for good. While the
head waits, every op that can make a line M (a drain of a committed store, an
ownership fill for a drain or an atomic, or an atomic) is older than the
head, so only a finite number of lines become M. Each whole-line read of a
dirty snoop or a dirty victim takes one of them out of M again, and the
atomics, whose reads are the only other whole-line reads, are older than the
head as well. Only a finite number of whole-line reads can therefore refuse
the head. Installs can come without end, but their writes never meet the
head's bank requests, and a load of the other pipe never takes the head's
bank. Loads other than the head have none of these guarantees and make
progress by becoming the head in turn.

Snoops
------

Snoops wait in the miss unit's snoop queue of ``SNOOP_ENTRIES`` entries (four
in the large and small builds, two in min, eight in max). Every cycle the
queue picks its oldest entry whose line has no hold and no older entry of the
same line, and presents it to P0 from a register in the next cycle. From then
on P0 sees the snoop as waiting (``queued``), and it may take the snoop once
an answer slot is also free (``valid``). An entry frees when P0 takes its
snoop, so the snoop port is ready while any entry is free. At P0 a snoop
waits like any other op for queued words of its line and for installs of its
set, so the line it reads is current. Snoops to different lines go down the
line pipe back to back, one per cycle when nothing outranks them.

SnpShared leaves the line in S and SnpUnique in I. A snoop reads only the
line-pipe tag copy in P1 and compares in P2. Only when it hits a line in M
does it read data, the whole line of the hit way in P3, and the P4 answer
takes that line straight from the bank outputs. A snoop that misses or hits a
clean line takes no bank, so loads keep their banks beside a stream of such
snoops. The P4 answer says whether the cache held the line. When it did not,
the miss unit looks in the write-back buffer in the same cycle. A hit there is answered with that entry's data and marks its PutM
stale, and a miss is answered with SnoopAck. A snoop for a line that only a
fill buffer without data holds therefore gets SnoopAck too. The ids of the
snoops in P1 to P4 follow them in a four-stage delay line, because the pipe
never stalls.

.. list-table:: Snoop registers of the miss unit
   :header-rows: 1

   * - Register
     - Entries
     - Holds
   * - Snoop queue
     - ``SNOOP_ENTRIES``
     - Line, SnpShared or SnpUnique, snoop id, older entries, older entries
       of the same line
   * - Presented entry
     - 1
     - One-hot pointer to the entry P0 sees
   * - Delay line
     - 4
     - Snoop id and line of the snoops in P1 to P4
   * - Answer slots
     - 4
     - Snoop id, whether data goes back, the line's data

Every snoop that P0 takes holds an answer slot until the last beat of its
answer has left. There are four slots, one for each of P1 to P4, and P0 takes a
snoop only while one is free. The acknowledge register takes an answer in the
P4 cycle that brings it. A freed slot then brings its next answer to the
channel six cycles later, which keeps a burst of snoops within one idle cycle
between answers. Snoop answers and CompAcks take turns on the acknowledge
channel. After a snoop answer a waiting CompAck goes next, and after a CompAck
a waiting snoop answer. We do this because the L2 can keep the answer slots
busy with snoops to other lines for as long as it likes, and a CompAck that
always yielded could then wait without bound. The two beats of a SnoopAckData
are never split. Answers leave in the order their snoops left P4, so answers to
different lines can leave in another order than the snoops arrived, and the L2
matches them by snoop id. Reset empties the queue and the answer slots, so the
node forgets every snoop it has not answered, parked or not.

A snoop to a held line parks in its entry and never enters the line pipe while
the hold lasts. The snoops behind it pass it, and it is answered from the
line's state when the hold ends. For example, take a node whose LR window is
open on X while Y and Z are dirty. Snoops for X, Y and Z arrive in that order.
X parks, Y and Z go down the pipe and leave with SnoopAckData, and X follows
once the window closes. Snoops to one line keep their order, because an entry
waits for every older entry of its line and P0 refuses a snoop whose line is
still in P1 to P4.

Holds
-----

A fill that the drain or the atomics unit fetched with GetM or Upgrade holds
its line from its install until the op that needed it has written, so that a
snoop cannot take the line back before the op it was fetched for. The fill
buffer remembers that the drain asked for it and passes a hold bit with the
install. At P4 an install with that bit, in E or M, opens an entry of the line
pipe's drain holds. The entry closes when a drain write of the line passes
P4, when a snoop or an eviction changes the line, or after ``HOLD_CYCLES``
cycles. The atomics unit keeps a hold of its own (see `Exclusives and
atomics`_).

A node keeps at most ``SNOOP_ENTRIES - 1`` holds, the atomic hold included,
so a snoop to a line without a hold always finds a free queue entry. There
are two drain-hold entries, or one in a build with two snoop-queue entries.
An install opens no hold when the limit is reached. The atomic hold does not
wait for room, so when it opens on top of a full set of drain holds, which
only builds with two or three snoop-queue entries allow, one drain hold ends
in the next cycle. The miss unit compares every queue entry with the lines of
the drain holds and the atomic hold to find the parked ones.

While a hold is open and its op waits at P0, the op goes first, ahead of
snoops and of every install, those of its own set included, because the
snoop to its line waits in any case. Each hold lets exactly one op go first,
so installs wait for at most one op per hold. Behind installs of its own set
a held op could otherwise wait until its counter ends and lose its line to
the snoop. The counters make every hold end, so two nodes that each hold a line
the other wants still make progress.

Memory ordering
---------------

A load performs when its value is written back. A store performs when its bytes
are written into the L1 under M or E. Loads may execute speculatively past
anything, and the load queue makes that safe by re-executing a load whose value
could have been wrong. *Saltpan-LSU memory model* gives the rules, and
*Saltpan-LSU interface* the outcome at the ports.

Marks. In the P4 cycle in which a snoop takes away or downgrades a line, or an
install evicts it, the cache sends the line's address to the load queue and
the load pipes. Every performed load of that line is marked, and so is a load
in stages 2 to 4, which carries its mark into the queue with its report. The
mark says that the value the load read may no longer be current.

Three searches use the marks. When a load writes back, the queue looks for
younger performed marked loads of the same line, which would otherwise see an
older value than the older load (same-address order). When the load has an
acquire class, every younger performed marked load counts. When a fence with
R in its successor set is ready to complete, the ordering unit asks the queue
for every marked load from the fence's queue position on. The hits of all
searches and of the store-address search meet in one oldest-first pick,
because the core's flush at the oldest removes the rest. For example, with
``ld.aq x`` followed by ``ld y``, the load of y may hit early. If another node
then writes y, the SnpUnique marks it, and when ``ld.aq x`` writes back the
load of y is reported and runs again.

A split load takes part in the same-address search with the line of each
half. The writeback port carries both lines, which are the same unless the
load crosses a line, and every entry compares the line of each executed half
with both of them. That makes four 34-bit compares per entry and load pipe,
all in parallel and ahead of the oldest-first pick. Half 0's line comes from
stage 4 when half 1 writes back from stage 3. When half 1 writes back from
stage 4, half 0 has just left it, so the writeback logic keeps stage 4's line
for one cycle. We keep one mark per load, so a load marked through
one half also re-executes for an older load of its other line. That costs a
re-execution now and then and saves a second mark bit per entry.

An RCsc acquire load records at dispatch the youngest older RCsc release store
and sleeps at issue until the store queue head has passed it, which is when
that store and everything older has drained.

Fences. The ordering unit keeps a table of fences in age order, with
``BAR_ENTRIES`` entries and a registered credit. Each entry starts four
counters at dispatch from the queues' totals (older loads not yet performed,
older LR and AMO ops not yet performed, older stores not yet committed, older
stores not yet drained) and counts them down with the perform, commit and
drain events that follow, so no search over the queues is needed. An LR or AMO
reads, so it counts as a load for R, and it also counts as a store for W, as
do SC ops, because it holds a store queue entry. The store queue keeps a bit
per entry for an LR or AMO whose read is still open and a total of them, and
the atomics unit clears the bit when the op performs, or when it writes back a
fault. An atomic performs only at the retire pointer, so its event always
belongs to an op older than every fence in the table, and the counter needs no
position. A fence in the same dispatch group counts the LR and AMO ops in the
slots ahead of it. The counters work one cycle late, from registered perform
events and store-queue totals, and a new fence's counters start in the cycle
after its dispatch. We derive the commits and drains of a cycle from the
change in the store totals instead of the queue's own event counts, because
those come late in the cycle. A store event always belongs to an older store,
because a younger store cannot commit before the fence retires. Load events
carry their queue position, because younger loads perform early. The oldest
entry completes once its predecessor set is met, after its re-execution
request if its successor set has R. Successor W needs nothing, because younger
stores drain only after they retire.

Releases. A release store drains only after every older store has drained,
and it closes every open write-combine entry, so no younger store can merge
into an entry older than the release. Stores younger than the release wait in
the drain until the release's predecessors have drained, and may then merge
into the release's own entry.

Same-address stores reach the cache in program order. A committed store merges
only into the youngest open write-combine entry of its line, or opens a new one
that drains after every older entry of that line.

Dependence predictor
--------------------

The store-set predictor sits beside dispatch. A hash of each op's PC reads the
1,024-entry store-set table, which is in flops with one read port per dispatch
slot, because a lookup that lost a port would miss the same load in every loop
iteration. Training borrows the ports of slots 2 and 3 in the cycle after a
violation, so an op dispatched there in that cycle gets no prediction. The
violating load is never among them, because the core flushes it and dispatches
nothing in the flush cycle or the one after. A store with a set writes its
queue position into the last-fetched-store table, and a load with a set takes
the position found there, or that of an older store of its set in the same
dispatch group, as a predicted dependence. The load then waits until that
store's address is known and forwards or replays as any load. An entry is
dropped when its store's address resolves or a flush removes the store. A
store-address violation trains the predictor with the load's PC and the store's
queue index, so the two join one set, and the whole table is forgotten every
65,536 cycles.

Exclusives and atomics
----------------------

LR, SC and AMO travel as store queue entries. Their address comes through the
store-address pipe, so they fault like stores (LR with load permissions and
causes) and start the same violation search, but they never forward. A
younger load that needs one of their bytes sleeps until the entry leaves the
queue. The atomics unit watches the head of the store queue. When the head is
an LR, SC or AMO whose address and data are known and whose age is the retire
pointer, every older store has drained and every older load has retired, so
the op can perform at once and nothing older can still move.

The unit sends the op down the line pipe, where it sits between snoops and
drains in priority. P1 reads the line, P2 checks that the line is in E or M
and, for an SC, that the reservation matches, P3 runs the AMO ALU, and P4
writes the new word. For an LR or AMO, a miss or a line in S comes back
without effect, and the unit asks the miss unit for GetM or Upgrade as the
drain does, then sends the op again once the fill is installed. From that
install until the op's P4 the line is held, so a snoop from another node
cannot take the line between our fill and our op. Without this two nodes
doing AMOs on one line could pass it back and forth for ever. An SC never
asks for ownership. It fails in P2, or before it is sent when the reservation
is already gone.

The reservation is one register with a line address. An LR sets it and opens
the hold window, a counter of ``HOLD_CYCLES``. While the window is open the
line is held, so a snoop to it parks in its snoop-queue entry. The window
closes at the SC, when the reservation is cleared, or when the counter runs
out, and the waiting snoop then goes ahead. The unit has one hold register,
so a later LR or AMO that fetches its own line replaces the window with that
line's fetch hold, while the reservation stays. A snoop or an eviction clears
the reservation through the same mark that the load queue sees. The
reservation and the holds live in ``sp_atomic_resv``, a small block under
``sp_atomic``, which runs the op itself.

The P4 cycle is the commit point. The unit keeps a kill bit for the op in
flight that a flush at or older than its age sets, and the line pipe drops the
write when the bit is set in the P4 cycle. For an SC or AMO, ``o_amo_busy`` is
high from the next cycle, and the core must not flush the op. After P4 the
unit asks the load queue to re-execute younger marked loads, as for an acquire
load, then hands the result to load pipe 0's writeback register, which stops
taking new loads until the result is on the port. An LR that has performed can
still be flushed while it offers its result, so the register drops a result
whose op the flush of that cycle removes, as it drops the writebacks of the
load stages. The store queue frees the entry once the retire pointer has moved
past the op, so the entry is never reused while the core can still see the op
as unretired. A flush that removes the LR or SC at the retire pointer clears
the reservation even when the op has not reached the head yet (the entry ahead
of it can still be freeing), and the store queue reports that case to the
unit.

Stride prefetcher
-----------------

The prefetcher learns a stride per load PC and keeps a frontier of lines
ahead of each stream. It has three parts: the stride table
(``sp_prefetch_table``), a small queue of lines (``sp_prefetch_queue``), and
the probe path through the load pipes, the DTLB, the tag copies and the miss
unit. Nothing in it is on a load's own path, so the load-to-use latency and
the throughput of the load pipes are those without it.

The load queue keeps a 12-bit hash of each load's PC from dispatch, and the
load pipe hands every demand load that leaves stage 3 with a translation to
the table, with its address, age and whether it took or merged into a fill
buffer. Training takes two cycles. Stage A finds the entry by hash and forms
the deltas, and stage B updates stride, confidence and frontier. When both
pipes bring a load of one entry in one cycle, stage B applies them in age
order, so a stream that runs two loads a cycle keeps its stride. An entry
keeps the age of the load it last trained on and ignores an older load until
the retire pointer or a flush has passed that age. A new PC takes an entry
only when its load missed, first a free one and else the one at a
replacement pointer.

The frontier is kept as a lead over the last trained address, and the window
module (``sp_prefetch_window``) decides for each trained load whether it is
still within ``PF_DEPTH`` steps behind the frontier or the frontier restarts
one step ahead of it. The advance is the path that would not fit in a cycle
if it were done in one go (pick among 32 entries, mux, 39-bit add, compare),
so each entry keeps its next frontier line and its steps ahead in registers,
the round-robin pick uses registered eligibility, and an entry that advanced
rests for a cycle. The picked line goes into the queue unless the queue
already holds it. With translation off, an entry stops at the end of the
4 KiB page of its last address.

The queue offers its lines to the pipes from registered state, a distinct
entry to each pipe. Stage 0 takes an offer only when it has no replay, no core
issue and no second half, so a probe rides on the replay adder's idle slot and
never takes a load's place. In stage 1 it looks up the DTLB with a load's read
checks and its pipe's tag copy, without a bank. In stage 3 it asks the miss
unit for the line as a prefetch and reports how it ended: done (hit, fill
buffer or write-back match, no read permission, or a buffer taken), retry (no
buffer within the budget, no walk slot, tag copy lost) or walk (wait until
that walk slot is free). A queue entry stays until its probe is done. A
probe makes no load-queue event, no writeback and no training, and a flush
does not touch it.

The miss unit marks a fill buffer taken by a prefetch. A prefetch allocates
only while fewer than ``PF_FB_MAX`` buffers are marked and ``PF_FB_FREE``
others stay free, and every demand request of the cycle ranks ahead of it. A
demand load that merges into a marked buffer clears the mark. The install
passes the mark into a prefetched bit beside the MESI state, which the first
demand hit, an eviction and an invalidating snoop clear. These two points,
the merge and the first hit, make ``o_pf_use``.

The DTLB opens a walk for a probe only while two of its four slots are free.
A walk that only probes wait on installs nothing when it faults, and every
walk end goes to the queue with its slot and whether it faulted. A queue
entry that waits for a walk holds back the table entry that made it, and a
fault drops the queue entry and stops that table entry until its demand
loads reach the faulted page.

An epoch moves on every mode change (ASID, privilege, translation enable, an
invalidation of all entries or of the current ASID) and when the enable
falls. The table and queue are cleared on a mode change, and the pipes drop a
probe of an old epoch, or any probe in the cycle of the change, before it can
open a walk or take a fill buffer.

Outputs after reset
-------------------

Every output of the LSU is known from the first clock edge that samples
``i_rst_n`` low and stays known, so that a gate-level run of the core from
unknown values sees none coming from us. Resets are synchronous, so before
that edge the outputs are unknown, except ``o_rst_status``, ``o_cmpl`` and the
walker request's valid and VPN, which ``i_rst_n`` forces directly. The
unknown-value checks of the testbench start at that edge (*Verification*,
section Unknown-value checks).

Valids, readies and credits come from reset registers, and the snoop ready is
decoded from the snoop queue's valid bits and the miss unit's reset-done
register. Each payload is made known in the cheaper of two ways: a reset on
the registers that drive it, which adds a gate to their D path, or an AND with
its valid at the port, which adds a gate to a path that has most of the cycle
to spare.

.. list-table::
   :header-rows: 1

   * - Port
     - How it is known
   * - Load writeback
     - Gated with valid and with the fault bit (cause and tval pass with a fault, data without one), which gives the values of *Saltpan-LSU interface*, section Reset. The registers are load-enabled and fed by the end of the load pipe, so a reset would cost as many gates, on the load pipe's own path.
   * - Completion
     - Gated with valid, and cause and tval with the fault. The register takes an unused entry's fields whenever a slot is empty, so a reset alone would not keep an idle slot known. Only its valids are reset, which keeps the reset off the payload's D path at the end of the pick.
   * - Walker request
     - The VPN is gated with valid. The id comes from reset registers and is zero while the valid is low.
   * - L2 request
     - After reset the request register names fill buffer zero. The opcode and line are read from the fill buffer or write-back entry that it names, so the fill buffers' line and opcode registers are reset (576 flops in the large build). The id and last come from reset registers, and the data is zero while the register names a fill buffer.
   * - L2 acknowledge
     - Already from reset registers
