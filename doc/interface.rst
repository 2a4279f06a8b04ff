Saltpan-LSU interface
=====================

The LSU sits between the core's memory dispatch stage and the L2. The core
dispatches memory micro-ops in program order, issues their operands in any
order, and retires them through a retire pointer. The LSU executes loads out of
order, forwards bytes from older stores, and writes committed stores into the
L1 data cache, which it keeps coherent with the L2 as a MESI request node.
Everything on this page is seen at the ports of ``sp_lsu``. Types and widths
are in ``sp_lsu_pkg``.

Clock, reset and parameters
---------------------------

The block has one clock and one synchronous active-low reset. All ports are
sampled and driven on the rising edge of the clock.

.. list-table:: Clock and reset
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - Core clock
   * - ``i_rst_n``
     - 1
     - Synchronous reset, active low

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Legal range
     - Meaning
   * - ``LD_PIPES``
     - 1 to 2
     - Load pipes, each with its own issue and writeback port
   * - ``LQ_ENTRIES``
     - 16 to 96
     - Load queue entries
   * - ``SQ_ENTRIES``
     - 12 to 64
     - Store queue entries
   * - ``FILL_BUFFERS``
     - 4 to 16
     - Outstanding line fills and ownership requests
   * - ``L1_KIB``
     - 16 to 64, power of two
     - L1 data cache size in KiB
   * - ``L1_WAYS``
     - 2 to 8, power of two
     - L1 associativity
   * - ``WC_ENTRIES``
     - 2 to 8
     - Write-combine entries of the store drain
   * - ``WB_ENTRIES``
     - 2 to 4
     - Write-back buffer entries
   * - ``BAR_ENTRIES``
     - 2 to 8
     - Barrier table entries, one per fence in flight (4 in every build)
   * - ``HOLD_CYCLES``
     - 16 to 256
     - Length of the hold window of a reserved line, and the longest hold of a line fetched for a drain or an atomic (64 in every build)
   * - ``SNOOP_ENTRIES``
     - 2 to 8
     - Snoop-queue entries, for snoops taken but not yet in the cache pipeline
   * - ``PF_ENTRIES``
     - 4 to 32
     - Stride-table entries of the prefetcher, one per load PC tracked
   * - ``PF_DEPTH``
     - 2 to 16, power of two
     - Steps the prefetcher runs ahead of a stream
   * - ``PF_FB_MAX``
     - 1 to ``FILL_BUFFERS`` - 1
     - Fill buffers that prefetches may hold at once
   * - ``PF_FB_FREE``
     - 1 to ``FILL_BUFFERS`` - ``PF_FB_MAX``
     - Fill buffers that a prefetch leaves free for demand misses
   * - ``PF_QUEUE``
     - 2 to 8
     - Prefetch-queue entries, lines waiting for an idle load-pipe slot

The Makefile builds four parameter sets of the same top.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Load pipes
     - LQ
     - SQ
     - Fill buffers
     - L1
     - Ways
     - WC
     - WB
     - Snoops
   * - large
     - 2
     - 72
     - 56
     - 16
     - 64 KiB
     - 4
     - 8
     - 4
     - 4
   * - small
     - 1
     - 24
     - 16
     - 8
     - 32 KiB
     - 4
     - 4
     - 2
     - 4
   * - min
     - 1
     - 16
     - 12
     - 4
     - 16 KiB
     - 2
     - 2
     - 2
     - 2
   * - max
     - 2
     - 96
     - 64
     - 16
     - 64 KiB
     - 8
     - 8
     - 4
     - 8

The prefetcher's parameters of the four builds:

.. list-table:: Prefetcher parameters of the builds
   :header-rows: 1

   * - Build
     - ``PF_ENTRIES``
     - ``PF_DEPTH``
     - ``PF_FB_MAX``
     - ``PF_FB_FREE``
     - ``PF_QUEUE``
   * - large
     - 16
     - 8
     - 8
     - 2
     - 4
   * - small
     - 8
     - 4
     - 4
     - 1
     - 2
   * - min
     - 4
     - 2
     - 1
     - 1
     - 2
   * - max
     - 32
     - 16
     - 8
     - 2
     - 8

Fixed sizes: 64-byte lines in eight 8-byte banks, 39-bit virtual and 40-bit
physical addresses, 64-bit data, a 48-entry DTLB, four walks in flight, and
9-bit ages.

Port timing
~~~~~~~~~~~

The clock period is 2,600 ps (384 MHz). The registers on both sides of every
port are clocked from one tree, balanced so that the core clock reaches the
neighbour's registers within the same spread of arrival times as ours. Every
port delay therefore counts from the clock's arrival at a register, not from
the clock pin of the block. The budget below is what the neighbour gives and
may rely on.

.. list-table:: Port budget
   :header-rows: 1

   * - Direction
     - Maximum
     - Minimum
   * - Inputs, including ``i_rst_n``
     - Valid 780 ps after the clock reaches the neighbour's register
     - Stable until 50 ps after that edge
   * - Outputs
     - Valid 780 ps before the next clock edge reaches the neighbour's
       register
     - Previous value held until 50 ps after the clock reaches the
       neighbour's register

Some outputs have a path from an input within the cycle, and so get what is
left of the period between the two budgets, 1,040 ps. Every such path starts
at ``i_rst_n``, which gates the completion slots (every bit of ``o_cmpl``)
and the walker request (``o_ptw_req_valid`` and ``o_ptw_req_vpn``) after
their registers, so that the valids and payloads are zero in reset, and
drives ``o_rst_status`` without a register. The snoop ready
(``o_l2_snp_ready``) is decoded from registers of the snoop queue, and every
other ready and credit output comes straight from a register.

Every port is also timed with the electrical environment of a neighbouring
unit inside the core:

.. list-table:: Port environment
   :header-rows: 1

   * - Group
     - Input transition
     - Load
   * - Inputs, including ``i_rst_n``
     - 30 ps in setup checks, 15 ps in hold checks
     - our own pins and wires only
   * - Outputs
     - none
     - 6 fF
   * - ``i_clk``
     - none, the root of the clock tree
     - none

The inputs are switched as if by a mid-size buffer (BUFx4) of the
neighbour's register stage through a short wire, which gives these
transitions into about 6 fF at the slow corner (WC) and at the fast corner
(BC). We give a transition rather than a driving cell because the input
budget is measured at our pin, and a driving cell would add its own delay to
it. An output drives a few gate inputs of about 0.5 fF each and some 20 um
of wire at about 0.17 fF/um, which is 6 fF in all.

When the layout is timed, the neighbour's registers are taken at the
conservative end of our own tree's spread at each corner. For setup at the
slow corner the latest of our flops launches the inputs and the earliest
captures the outputs, and for hold at the fast corner it is the other way
round. The spread is taken from the budget, so a path from an input straight
to an output is checked against 1,040 ps less the spread at the slow
corner. Hold is checked against limits 20 ps stricter than the budget (input
data arriving 30 ps after the edge, outputs held 70 ps). The maximum and
the minimum delay of a port therefore count from different registers, and a
timer that keeps only one of the two references per port would time one
check against the wrong edge. The layout stops when its timer does that
(*Saltpan-LSU layout*, section Port timing).

Reset
~~~~~

Reset empties every queue, the DTLB, the fill buffers, the write-back buffer
and the cache (every line invalid). No RAM content is read before it is
written again, so the arrays are not cleared.

``o_rst_status`` is high while ``i_rst_n`` is low and in the first cycle after
it rises. Ready, credit and valid outputs are registered, so they take their
reset values at the first clock edge that samples ``i_rst_n`` low. From the
cycle after that edge until ``o_rst_status`` falls, every ready output is low,
every credit output reads zero, and no valid output is asserted. The first
transfer on any inbound channel can therefore happen in the second cycle after
``i_rst_n`` rises. From that cycle the credits show every load queue, store
queue and barrier entry free, unless ``i_flush_valid`` was high in the cycle
before, which keeps them at zero for one more cycle. Both tails read zero from
the first edge in reset until the first dispatch, and ``o_amo_busy`` is low
from that edge on. Two valids are also gated by ``i_rst_n`` itself, so they
fall in the cycle that reset is asserted, before the first edge:
``o_cmpl[j].valid`` and ``o_ptw_req_valid``. ``o_rst_status`` rises in that
cycle too.

A transfer in a cycle in which ``o_rst_status`` is high has no effect, on
any channel and for either side. This matters in the cycle in which
``i_rst_n`` falls, because registered readies and valids can still be high
then. A load issue, store address, store data, invalidation, walker response,
L2 response or snoop accepted in that cycle is lost with the rest of the
LSU's state, and the core, the walker and the L2 must ignore a writeback,
violation, walker request, L2 request or acknowledge that is valid in that
cycle.

Payload outputs are known from the first edge in reset on and stay known.
While its valid is low, a payload shows the value in the table below. A
writeback or completion without a fault carries zero cause and tval, and a
writeback with a fault carries zero data.

.. list-table:: Payloads while their valid is low
   :header-rows: 1

   * - Outputs
     - Value
   * - ``o_wb_lq_idx``, ``o_wb_age``, ``o_wb_rd``, ``o_wb_data``, ``o_wb_fault``, ``o_wb_cause``, ``o_wb_tval``
     - Zero
   * - Every field of ``o_cmpl[j]``
     - Zero
   * - ``o_ptw_req_id``, ``o_ptw_req_vpn``
     - Zero. Before the first edge that samples ``i_rst_n`` low, the id can still show the last request's slot.
   * - ``o_viol_age``
     - Zero
   * - ``o_l2_req_op``, ``o_l2_req_line``, ``o_l2_req_id``, ``o_l2_req_data``, ``o_l2_req_last``
     - Known, with no meaning. After reset they show a GetS of line zero with id 0, zero data and last set.
   * - ``o_l2_ack_op``, ``o_l2_ack_id``, ``o_l2_ack_data``, ``o_l2_ack_last``
     - A CompAck with zero data and last set. The id is 0 after reset, and later a fill buffer number with no meaning.

The LSU has one reset domain, so a reset of the LSU is a reset of the node
alone while the L2, the walker and other nodes keep running. It forgets every
outstanding L2 and walker transaction and every dirty line. The L2 and the
walker must drop this node's transactions and directory state while they see
``o_rst_status``. Software that needs the data of dirty lines must clean the
L1 before it resets the LSU.

A reset needs to last only one cycle, because one rising edge with
``i_rst_n`` low sets every control register to its reset value. The LSU
forgets every op it holds, including committed stores that have not drained,
and reports no writeback, completion or violation for any of them. The core
must therefore drop every op that it dispatched before the reset. It may go on
from any age afterwards. The retire pointer is then, as always, the age of the
oldest unretired instruction, and the first op dispatched is at or younger
than it.

Software view
-------------

The LSU has no register that software can read or write, and no address
space of its own, so no register header is shipped with it. Software reaches
it only through the core. The address-translation and status registers of
the core drive the translation control port, and the core turns fence,
address-translation fence and atomic instructions into micro-ops and
invalidations on the ports below.

Ages and queue positions
------------------------

Every micro-op carries a 9-bit age, an 8-bit ROB index and a wrap bit. Age
``a`` is older than ``b`` when the wrap bits are equal and
``a[7:0] < b[7:0]``, or when they differ and ``a[7:0] > b[7:0]``. At most 256
micro-ops are unretired, so the compare is exact for everything the core can
still flush or retire.

Load and store queue positions are ``{wrap, index}``. The index runs from 0 to
the queue size minus one, and the wrap bit flips when it passes the end. The
LSU orders loads against stores by queue position, never by age, because a
committed store can wait for its drain for longer than the ages take to wrap.

Port summary
------------

.. list-table::
   :header-rows: 1

   * - Group
     - Direction
     - Handshake
   * - Dispatch
     - in
     - valid per slot, bounded by credits
   * - Queue credits
     - out
     - registered levels
   * - Load issue, per load pipe
     - in
     - valid and registered ready
   * - Store-address issue
     - in
     - valid and registered ready
   * - Store data
     - in
     - valid and registered ready
   * - Load writeback, per load pipe
     - out
     - valid, always accepted
   * - Completion
     - out
     - valid, always accepted, two per cycle
   * - Commit
     - in
     - level (retire pointer)
   * - Flush
     - in
     - valid
   * - Violation
     - out
     - valid, registered
   * - Atomic busy
     - out
     - registered level
   * - Translation control
     - in
     - level
   * - TLB invalidate
     - in
     - valid and registered ready
   * - Walker request and response
     - out and in
     - valid and ready each
   * - L2 request, response, snoop, acknowledge
     - out, in, in, out
     - valid and ready each
   * - Reset status
     - out
     - level
   * - Prefetch enable
     - in
     - level
   * - Prefetch events
     - out
     - registered pulses

On every valid/ready channel a transfer takes place in a cycle in which valid
and ready are both high at the rising edge. The LSU keeps valid and payload
of its walker request, L2 request and L2 acknowledge unchanged until the
transfer. Outside reset and the cycle after it, the core, the walker and the
L2 must drive every valid and ready input of the LSU (``i_flush_valid``,
``i_ld_valid``, ``i_sta_valid``, ``i_std_valid``, ``i_tlbi_valid``, the
walker's and the L2's) to a known value, because the LSU's assertions treat
an unknown value there as an error.

Encoded fields use these values (``sp_lsu_pkg``):

.. list-table:: Encodings
   :header-rows: 1

   * - Field
     - Values
   * - ``kind``
     - LOAD 0, STORE 1, LR 2, SC 3, AMO 4, FENCE 5
   * - ``size``
     - 1 byte 0, 2 bytes 1, 4 bytes 2, 8 bytes 3
   * - ``ord``
     - none 0, acquire RCpc 1, acquire RCsc 2, release RCpc 3, release RCsc 4, acquire and release 5
   * - ``amo_op``
     - SWAP 0, ADD 1, XOR 2, AND 3, OR 4, MIN 5, MAX 6, MINU 7, MAXU 8
   * - ``pred``, ``succ``
     - bit 1 R, bit 0 W
   * - ``i_xlate.priv``
     - U 0, S 1, M 3
   * - ``i_tlbi_kind``
     - ALL 0, ASID 1, ADDR 2, ADDR_ASID 3
   * - ``i_ptw_rsp_size``
     - 4 KiB 0, 2 MiB 1, 1 GiB 2
   * - ``i_ptw_rsp_perm``
     - bit 7 to bit 0: D, A, G, U, X, W, R, V
   * - ``o_l2_req_op``
     - GetS 0, GetM 1, Upgrade 2, PutM 3
   * - ``i_l2_rsp_op``
     - Data 0, UpgradeAck 1, PutAck 2
   * - ``i_l2_rsp_state``
     - I 0, S 1, E 2, M 3
   * - ``i_l2_snp_op``
     - SnpShared 0, SnpUnique 1
   * - ``o_l2_ack_op``
     - CompAck 0, SnoopAck 1, SnoopAckData 2

Values that the table does not list must not be driven. The LSU's assertions
catch an unlisted ``kind`` and a class that the kind does not take (see
Dispatch and credits). The other unlisted values have no defined outcome, and
the assertions do not look for them: ``ord`` 6 or 7 on LR, SC or AMO,
``amo_op`` 9 to 15, ``size`` 0 or 1 on LR, SC or AMO, privilege 2, walk size 3
and response opcode 3. Opcode 3 is caught only when it carries a write-back
id.

Fields of ``i_disp_op[k]``, ``i_xlate`` and ``o_cmpl[j]`` are packed in the
order of their tables below, first field in the most significant bits. In
every packed array port, element 0 is in the least significant bits. For
example, slot k of ``i_disp_op`` (73 bits) takes bits 73k+72 to 73k, and
completion slot j (54 bits) takes bits 54j+53 to 54j of ``o_cmpl``.

Dispatch and credits
--------------------

.. list-table:: Dispatch
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_disp_valid``
     - 4
     - Slot valid. Valid slots are packed from slot 0.
   * - ``i_disp_op[k].kind``
     - 3
     - LOAD, STORE, LR, SC, AMO or FENCE
   * - ``i_disp_op[k].size``
     - 2
     - 1, 2, 4 or 8 bytes
   * - ``i_disp_op[k].sign``
     - 1
     - Sign-extend the loaded value
   * - ``i_disp_op[k].ord``
     - 3
     - Ordering class: none, acquire RCpc, acquire RCsc, release RCpc, release RCsc, or both
   * - ``i_disp_op[k].pred``, ``.succ``
     - 2 each
     - Fence predecessor and successor sets (R, W)
   * - ``i_disp_op[k].amo_op``
     - 4
     - AMO operation
   * - ``i_disp_op[k].age``
     - 9
     - Age of the micro-op
   * - ``i_disp_op[k].rd``
     - 8
     - Destination register tag, returned on writeback
   * - ``i_disp_op[k].pc``
     - 39
     - Program counter, for the dependence predictor

Slots are in program order and ages increase strictly across slots and cycles.
A load takes one load queue entry and a store takes one store queue entry. The
k-th load of a dispatch group (counting from 0) gets load queue index
``o_lq_tail + k`` modulo ``LQ_ENTRIES``, and stores are numbered the same way
from ``o_sq_tail``. The core uses these indices on the issue and data ports.

A fence takes a barrier entry and no queue entry. It records the two queue
tails, so the loads and stores dispatched before it are its older accesses.
The core dispatches at most ``o_bar_free`` fences in a cycle. LR, SC and AMO
each take one store queue entry and no load queue entry, numbered with the
stores of their group, and count against ``o_sq_free``.

Loads and stores carry their ordering class, fences their predecessor and
successor sets. A load's class is none or an acquire class, a store's is none
or a release class, and a fence's is none. LR, SC and AMO take any class,
including the one that is both acquire and release, which is reserved for
them. *Saltpan-LSU memory model* gives what each class and set orders, and the
sections below give how the LSU keeps it.

.. list-table:: Queue credits (all registered)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_lq_free``
     - 7
     - Free load queue entries
   * - ``o_sq_free``
     - 7
     - Free store queue entries
   * - ``o_lq_tail``
     - 8
     - Position the next load gets
   * - ``o_sq_tail``
     - 7
     - Position the next store gets
   * - ``o_bar_free``
     - 4
     - Free barrier entries

The core dispatches at most ``o_lq_free`` loads and ``o_sq_free`` stores in a
cycle. It does not dispatch in a cycle in which it flushes. The credits read
zero in reset, in the cycle after reset, and in the cycle after a flush.

The credits and tails in cycle T+1 already count every op dispatched in cycle
T, so the core can dispatch in every cycle against the values it sees. An
entry that frees shows in the credit a cycle or more later, which can make a
credit understate the free entries but never overstate them. A fence's barrier
entry counts as free from the cycle after its completion is on ``o_cmpl``.
After a flush in cycle T, each tail in cycle T+1 is the position of the oldest
entry that the flush removed from its queue, or stays as it was when the flush
removed none. The credits are back from cycle T+2.

A micro-op dispatched in cycle T can be issued on the load issue, store-address
or store data port from cycle T+1.

Load issue and writeback
------------------------

.. list-table:: Load issue, one set per load pipe
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_ld_valid[p]``
     - 1
     - Issue request
   * - ``o_ld_ready[p]``
     - 1
     - Registered. Low in reset and the cycle after it, while the pipe replays a load from the load queue, in the cycle the pipe handles the second half of a split access, and on pipe 0 in the cycle after the atomics unit offers a result
   * - ``i_ld_lq_idx[p]``
     - 7
     - Load queue index of the load
   * - ``i_ld_base[p]``
     - 64
     - Base register value
   * - ``i_ld_offset[p]``
     - 12
     - Signed offset

A load is issued when valid and ready are high in the same cycle. Each
dispatched load is issued exactly once, on either pipe. From then on the LSU
owns it and writes it back exactly once, unless a flush removes it first.

The address is ``base + sign-extended offset``. With translation on, bits 63
to 39 of the address must all equal bit 38, or the load raises a load page
fault. With translation off, bits 63 to 40 must be zero, or the load raises a
load access fault, and the physical address is bits 39 to 0.

An access that crosses an 8-byte boundary is split into two halves, each with
its own translation and bank access. The bank of a half is bits 5 to 3 of its
address.

The load pipe never stalls, so a load accepted in cycle N is in stage s in
cycle N+s, and its second half one cycle behind it. It looks up the DTLB in
stage 1 and reads the cache and the store queue in stage 2 (cycles N+1 and
N+2). A load that the queue replays goes through the same stages again from
the cycle in which it re-enters stage 0, which the ports do not show.

.. list-table:: Load writeback, one set per load pipe
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_wb_valid[p]``
     - 1
     - Writeback. The core always accepts it.
   * - ``o_wb_lq_idx[p]``
     - 7
     - Load queue index
   * - ``o_wb_age[p]``
     - 9
     - Age of the load
   * - ``o_wb_rd[p]``
     - 8
     - Destination register tag
   * - ``o_wb_data[p]``
     - 64
     - Loaded value, sign- or zero-extended. Zero with a fault.
   * - ``o_wb_fault[p]``
     - 1
     - The load faulted and made no access
   * - ``o_wb_cause[p]``
     - 4
     - Load access fault (5) or load page fault (13), and for LR, SC and AMO the causes of their section. Zero without a fault.
   * - ``o_wb_tval[p]``
     - 39
     - Bits 38 to 0 of the address of the first byte of the faulting half, virtual with translation on and untranslated with it off. Zero without a fault.

A load's writeback can come from either pipe's port, in any order with other
loads.

Load-to-use is counted from the cycle in which the load is accepted on the
issue port to the cycle in which ``o_wb_valid`` is high for it. A load
accepted in cycle N that is aligned within 8 bytes, hits the DTLB and the L1,
and overlaps no older store in the store queue writes back in cycle N+4. When
some of its bytes come from older stores, any number of them merged with cache
bytes, it writes back in cycle N+5. That figure holds when every such store
had its address accepted with a DTLB hit no later than cycle N-1 (N-2 for a
store that crosses an 8-byte boundary), and its data accepted no later than
cycle N+2.
A hit that meets an older forwarded load at the writeback register of its pipe
writes back one cycle later, and so does each hit that follows it down the
pipe one cycle apart. The slip ends at the first cycle in which the pipe takes
no load, or takes one that does not write back from the pipe, such as a miss.
Split accesses, misses and replayed loads write back later.

Apart from these figures, the fence latency, the wait of a store half for a
walk slot and the bound of Forward progress, the LSU guarantees no time from
the last event that a load, a store or a drain waits on to its writeback,
completion or write into the L1. A testbench watchdog must choose its own
limits.

Each byte of a load's value is the byte of the youngest store of this core that
is older than the load and writes that byte, or, when no such store is still in
the store queue, a value the L1 coherently holds for it.

Store-address issue and store data
----------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_sta_valid``, ``o_sta_ready``
     - 1 each
     - Store-address issue. Ready is registered.
   * - ``i_sta_sq_idx``
     - 6
     - Store queue index
   * - ``i_sta_base``, ``i_sta_offset``
     - 64, 12
     - Address operands, as for loads
   * - ``i_std_valid``, ``o_std_ready``
     - 1 each
     - Store data. Ready is registered, and high except in reset and the cycle after it.
   * - ``i_std_sq_idx``
     - 6
     - Store queue index
   * - ``i_std_data``
     - 64
     - Store data in the low 1, 2, 4 or 8 bytes. The bytes above the store's size are ignored.

Each store gets exactly one address issue and one data transfer, in either
order. The address checks and faults are those of loads, with store access
fault (7) and store page fault (15).

The core can issue one store address a cycle. A store that misses the DTLB does
not hold the port. It waits for its walk in one of four parking slots, and the
stores issued after it translate, complete and forward to younger loads in the
meantime. ``o_sta_ready`` falls for the following reasons only.

.. list-table:: Store-address issue
   :header-rows: 1

   * - Case
     - Outcome
   * - Reset
     - Ready is low in reset and in the cycle after it.
   * - Hit in the DTLB, or translation off
     - The store queue takes the address in the second cycle after the issue, and the violation search follows one cycle later.
   * - Store that crosses an 8-byte boundary
     - The two halves take the pipe in consecutive cycles, and ready is low in the cycle of the second half.
   * - Miss in the DTLB
     - The half parks until the walk it waits on ends, then translates again. Ready stays high while at least one parking slot is free, or two while stage 0 holds a store that has not parked yet.
   * - Miss with no walk slot free for it
     - The half parks and waits for a walk slot, which is kept for it when it frees (see below). It then translates again and opens its walk.
   * - A parked half can return
     - Ready is low for one cycle, and the parked half takes the pipe.
   * - Every parking slot taken
     - Ready stays low until a parked store gets past translation.
   * - Flush
     - Parked halves at or younger than the flush age are removed with the rest of the pipe. The flush does not lower ready, and the slots it frees count from the next cycle.

The load pipes and the store-address pipe share the four walk slots. A store
half that misses when no slot is free for it waits for one, and such halves
are served in the order in which they began to wait. While halves wait, a
slot that frees is kept for them. A load, or a store half that is not
waiting, opens a new walk only while more slots are free than halves are
waiting, and the k-th waiting half in that order (counting from 1) opens its
walk once at least k slots are free. A load that misses meanwhile waits as it
does when every slot is busy.

This bounds the wait. Let n be one more than the number of store halves
already waiting when a half finds no slot, so n is 4 at most. The half opens
its walk no later than 6 cycles after the n-th walk slot to free from that
lookup on, and its request then goes to the walker port like any other, the
lowest unsent slot first. A slot frees in the second cycle
after the walker's response for it. If every walk is answered within ``T``
cycles of the lookup that opened it, the half therefore opens its walk within
``n * (T + 2) + 6`` cycles of its lookup, which is in the cycle after its
issue (the cycle after that for a second half). For example, a walker that
keeps its request ready high and answers each request within ``L`` cycles of
taking it gives ``T = L + 4``, because up to three other requests go first,
and with ``L = 20`` and three halves already waiting the bound is 110 cycles.
A flush that removes a waiting half only lowers n for the halves behind it.

Completion, commit and flush
----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_cmpl[j].valid``
     - 1
     - Completion, two slots per cycle, registered
   * - ``o_cmpl[j].age``
     - 9
     - Age of the store or fence
   * - ``o_cmpl[j].fault``, ``.cause``, ``.tval``
     - 1, 4, 39
     - Fault report. The tval is bits 38 to 0 of the address of the first byte of the faulting half, as for ``o_wb_tval``. Cause and tval are zero without a fault, and a fence never faults.
   * - ``i_retire_age``
     - 9
     - Age of the oldest unretired instruction
   * - ``i_flush_valid``
     - 1
     - Flush
   * - ``i_flush_age``
     - 9
     - Every uncommitted micro-op at or younger than this age is removed

A store completes exactly once, when its address and data are known and the
violation search for its address is done, or with a fault. A violation that a
store's search finds is reported no later than the cycle in which that store
completes, so a core that retires the store at once still flushes the load.
Completions of different stores come in any order.

A fence completes exactly once, also on ``o_cmpl``, when its predecessor set
is met. R is met when every older load, LR and AMO has performed, and W when
every older store has been committed and drained into the L1. A fence with R
in its successor set first re-executes every younger performed load that a
snoop or an eviction has marked (see Violations), and completes no earlier
than the cycle in which such a load is reported. A fence whose predecessor set
is already met when it is dispatched completes within 6 cycles of its
dispatch. Fences complete in program order among themselves, and their entries
are freed as they complete.

The retire pointer only moves forward. Every micro-op older than it is
retired. The core retires a store from the cycle in which ``o_cmpl`` reports
it, and a load from the second cycle after its writeback. That gap leaves room
for the same-address and acquire checks, which run when an older load writes
back. A retired store is committed. It will be written to the L1 and is never
flushed.

A flush in cycle T removes every uncommitted load, store, pending fence and
pipe operation at or younger than the flush age. The flush age is never older
than the retire pointer. From cycle T+1 there is no writeback, completion or
violation for a removed micro-op. In cycle T itself the core ignores any
writeback, completion or violation at or younger than the flush age. A
violation in cycle T for a load older than the flush age stands, and the core
must still flush at its age, because the load is not necessarily reported
again.

Exclusives and atomics
----------------------

LR, SC and AMO are sized word or doubleword (``size`` 2 or 3) and must be
aligned to their size. Each gets exactly one address issue on the
store-address port. SC and AMO also get exactly one transfer on the store data
port, with the value in the low 4 or 8 bytes, and LR gets none. ``amo_op`` is used
by AMO only and ``sign`` is ignored.

The LSU performs such an op only when ``i_retire_age`` equals its age, every
older store has drained into the L1, and its address (and data, for SC and
AMO) is known. The core therefore keeps the retire pointer on the op until its
writeback. The op never appears on ``o_cmpl``. Its one report is a writeback on
the port of load pipe 0 (``o_wb_*[0]``) with its age and destination tag, and
with ``o_wb_lq_idx[0]`` zero. A word result is sign-extended to 64 bits.

.. list-table::
   :header-rows: 1

   * - Op
     - Effect
     - Writeback data
   * - LR
     - Reads the word with the line in E or M, fetching ownership first when needed. Sets the reservation on the op's 64-byte line and opens the hold window.
     - The value read
   * - SC
     - Succeeds when the reservation is set on the SC's line and the line is still in E or M. It then writes the value. A failed SC writes nothing and asks for no ownership. Either way the reservation is cleared and the hold window closes.
     - 0 on success, 1 on failure
   * - AMO
     - Reads the word with the line in E or M, computes, and writes the result, all in one pass of the cache pipeline. SWAP writes the operand, ADD the sum, XOR, AND and OR the bitwise result, MIN and MAX the signed and MINU and MAXU the unsigned minimum or maximum of the old value and the operand. The reservation is left as it is.
     - The old value

The reservation is cleared by every SC that performs, replaced by every LR
that performs, and cleared by a snoop that takes away or downgrades the
reserved line, by an eviction of that line, by a flush that removes an LR or
SC while the retire pointer is on it (unless that op has faulted), and by
reset. A flush that removes younger LR or SC ops leaves the reservation alone,
and so does a plain store of this core.

During the hold window, which covers the ``HOLD_CYCLES`` cycles that follow
the LR's commit point, a snoop to the reserved line waits before it is
answered. The window ends early at the commit point of any SC, when the
reservation is cleared, and when a later LR or AMO of this node installs a
line that it fetched for ownership, because the node keeps one atomic hold. A
later LR starts a new window on its own line. An AMO that finds its line in E
or M leaves the window open, and the end of the window leaves the reservation
set. Snoops to other lines are taken and answered meanwhile. When the window
ends the snoop goes ahead, takes or downgrades the line and clears the
reservation, so a waiting node is never held for longer than the window. A
shorter hold covers an op that had to fetch ownership. From the install of its
line until it performs, and never longer than ``HOLD_CYCLES``, snoops to that
line wait the same way, so that a node that obtains a contended line always
performs its op before losing it. A drain that fetched ownership holds its
line the same way until its first write of the line. A held line, and the
reserved line while the window is open, is never chosen as a victim.

The commit point of an op is the cycle in which it performs, which is the
write into the L1 for a successful SC or an AMO, and the read for an LR or a
failed SC. A flush that removes the op (its age at or older than the op's)
arriving in or before that cycle cancels it. Nothing is written and there is
no writeback. A cancelled LR or SC clears the reservation unless it faulted,
and a cancelled AMO leaves it as it is. For SC and AMO, ``o_amo_busy`` is high
from the cycle after the commit point until the retire pointer has passed the
op, as section Reset status and atomic busy gives it. While it is high the
core must not flush at or older than the op's age, and a flush at or older
than an SC or AMO in a cycle in which ``o_amo_busy`` is low cancels it. An LR
that has performed can still be flushed, and is then simply not written back.

The commit point is not seen at the ports. The op's writeback comes no earlier
than the third cycle after it, and one cycle later for each load that pipe 0
writes back first. Only loads that pipe 0 has taken by the first cycle in
which the result is offered can go first, because the pipe takes no new load
after that cycle until the result has left.

A younger load that overlaps any byte of an older LR, SC or AMO never forwards
from it and waits until the op has performed, then reads the cache. A younger
load that executed before the op's address was known is found by the op's
address search and reported as for stores. When an LR, SC or AMO performs,
every younger performed load that a snoop or an eviction has marked
re-executes, as for an acquire load, whatever the op's class, and the op's
writeback comes no earlier than the cycle in which such a load is reported.
For a fence's predecessor set an LR or AMO counts as a load that performs when
the op performs (an op that faults counts as performed at its writeback), and
an LR, SC or AMO also counts as a store that drains when it performs. An
RCsc acquire load waits for an older LR, SC or AMO with a release class to
perform, as for an RCsc release store.

Forward progress
----------------

Several nodes can run atomics or drain stores to one line at the same time.
The L2 serializes them, one transaction per line, and every node that gets
the line in E or M keeps it until its own op has written. Each transaction
therefore moves the line on by exactly one op, and a node that asks for the
line waits only for the transactions ahead of it.

The guarantee rests on two kinds of hold, and every open hold has a counter
of its own:

- A fill that a drain, an LR or an AMO fetched for ownership (GetM or
  Upgrade) holds its line from its install in E or M until the op that
  needed it has performed, and never longer than ``HOLD_CYCLES``. For a drain
  the op is the first drain write of that line, for an atomic the op itself.
- An LR opens the hold window of ``HOLD_CYCLES`` when it performs (see
  Exclusives and atomics), which ends early at the SC.

While a line is held, a snoop to it waits at the node and is answered when
the hold ends.

A node keeps at most ``SNOOP_ENTRIES - 1`` holds open, the LR window or atomic
hold included, and at most two of them for drains. A drain's fill that
installs while no hold is free gets no hold, and the bound below does not
cover that drain. With two or three snoop-queue entries an atomic hold can
open while the drain holds already use every free hold, and one drain hold
then ends in the next cycle, which the bound does not cover either. While a
hold is open and the op it waits for is ready, that op goes ahead of snoops in
the line pipe, so a hold normally ends a few cycles after the install. The
counters bound it when the op is late, for example behind a flush or older
drains. Holds in two nodes can never wait on each other for longer than their
counters.

The bound assumes an L2 that keeps the protocol rules and also:

- serves the ownership requests for one line in the order it accepted them,
  so that a request accepted later never opens its transaction first,
- opens the next transaction on a line, and sends its snoops, within ``L_S``
  cycles of the CompAck that closed the previous one,
- sends the last beat of a response within ``L_R`` cycles of the last snoop
  answer of its transaction (or of the request, when it snoops nobody),
- takes every acknowledge beat within ``L_A`` cycles of its valid, and every
  request within ``L_Q`` cycles,
- serves each node's requests per line and answers a PutM without waiting
  for a transaction (*L2 protocol*, section Rules the L2 keeps).

Take ``N`` nodes that each have at most one ownership request for line X
outstanding. A drain or atomic of one of them that needs ownership of X
performs within

.. code-block:: text

   B_own = N * T
   T     = L_S + W + D_snoop + L_R + D_fill
   W     = HOLD_CYCLES          when no node runs LR on X
         = 2 * HOLD_CYCLES      otherwise
   D_snoop = 5 * (F + 2) + 2 * (F + Q - 1) + 15 + 3 * (Q + A) * (1 + L_A)
   D_fill  = 5 * (F + Q + 2) + 5 * (F + Q - 1) + 9 + 3 * F * (1 + L_A)

cycles of the L2 accepting its request, where the terms are:

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - ``N``
     - Nodes with an ownership request for X (the requester included)
   * - ``T``
     - Most cycles one transaction on X takes, from the CompAck that closed
       the previous one to its own CompAck
   * - ``W``
     - Most cycles a snoop to X waits for a hold at the node that owns X.
       An LR that fetched X holds it until the LR performs and then for its
       window, two counters in a row.
   * - ``D_snoop``
     - The owner's own cycles for the snoop, from its acceptance or the end
       of the hold to the acceptance of its answer's last beat
   * - ``D_fill``
     - The requester's own cycles, from the acceptance of the response's last
       beat to the acceptance of its CompAck
   * - ``F``
     - ``FILL_BUFFERS``
   * - ``Q``
     - ``SNOOP_ENTRIES``, the snoop-queue depth
   * - ``A``
     - The node's answer slots for snoops in the cache pipeline or waiting to
       be answered (4)
   * - ``L_S``, ``L_R``, ``L_A``, ``L_Q``
     - The L2's snoop latency, response latency, and longest waits on the
       acknowledge and request channels, as above

``D_snoop`` and ``D_fill`` come from the line pipe, where P0 takes installs
ahead of snoops, and ahead of drains and atomics of their own set. While an
unheld snoop waits, or a drain or atomic is kept out by an install of its
set, P0 counts the installs it takes. Once ``F`` of them have passed, the
waiting ops enter as one group before the next install: at most ``Q``
snoops, and the drain and the atomic that were kept out before the group
began. The count then starts again, so two groups are at least ``F``
installs apart. A snoop therefore waits behind at most ``F`` installs and
enters with its group, or, when it comes after the group's ``Q`` snoops,
behind that group's drain and atomic and then ``F`` installs. An install
waits behind at most ``F`` installs and one group. No order of P0 could keep
``D_fill`` without the group, and without the drain and atomic of the group
an install of a busy set could keep a drain or atomic out for good. Once
``F`` installs have passed a waiting snoop of set X, ``D_snoop`` makes the
snoop go ahead of the next install of X, and that install, which can itself
have ``F`` installs ahead of it, then waits for the snoop as well.

.. list-table:: Terms of ``D_snoop`` and ``D_fill``
   :header-rows: 1

   * - Term
     - Counts
   * - ``5 * F``
     - The installs ahead, each of which keeps an op of its set out of P0 for
       up to five cycles
   * - ``5 * 2``
     - The drain and the atomic of one group, each of which keeps its set out
       of P0 for up to five cycles, as an install does
   * - ``5 * Q``
     - In ``D_fill`` only, one group of at most ``Q`` snoops, five cycles
       each. A snoop keeps its set busy as long as an install does, and the
       snoops of a group need answer slots, so they need not enter back to
       back.
   * - ``2 * (F + Q - 1)``
     - In ``D_snoop``, the held ops, which go first, two cycles each
       because they keep only their own line busy. At most ``Q - 1`` holds
       are open when the wait begins, and each install ahead can open one
       more.
   * - ``5 * (F + Q - 1)``
     - In ``D_fill``, the same held ops, five cycles each, because a held op
       also goes ahead of installs of its own set and keeps that set busy as
       an install does
   * - ``9``
     - A bubble and at most four queued bank writes of the op's line (two
       cycles each)
   * - ``15``
     - In ``D_snoop``, the same nine cycles and six from P0 to the answer
   * - ``3 * F * (1 + L_A)``
     - The CompAck's wait on the acknowledge channel
   * - ``3 * (Q + A) * (1 + L_A)``
     - The snoop answer's wait on the acknowledge channel

A snoop also waits for the ``Q - 1`` older snoops of the queue, and for a free
answer slot. The acknowledge channel lets snoop answers and CompAcks take
turns. After a snoop answer a waiting CompAck is loaded next, and after a
CompAck a waiting snoop answer. A snoop answer takes two beats and a CompAck
one, and the CompAcks take turns among the fill buffers. A CompAck therefore
waits for at most ``F - 1`` other CompAcks and one snoop answer before each
CompAck, its own included, which is ``3 * F`` beats with the one in the
acknowledge register counted among them. A snoop's answer waits for at most
``Q + A`` answers, its own included (those of the snoops in the queue and
those that hold answer slots), and for one CompAck before each of them, which
is ``3 * (Q + A)`` beats. Each beat is taken within ``1 + L_A`` cycles.

The bound leaves out three waits:

- An install whose dirty victim finds every write-back entry busy waits for
  a free entry, that is for a PutM to pass the request arbiter and for its
  PutAck. The L2's PutM rule keeps this wait finite, but ``D_fill`` has no
  term for it.
- An install whose victim is held by another hold of the node waits for that
  hold to end.
- ``N`` counts only the nodes with an ownership request for X. A GetS of
  another node that the L2 takes ahead of the GetM adds one more transaction
  on X.

The contention tests (``amo_contend``, ``lr_sc_contend``, ``amo_storm`` and
``store_line``) run the L2 model with fair service, in which the requests for
one line are served in arrival order, and check the bound as written above.

The time between two ops of one node that both need X is at most
``E + B_own``, where ``E`` is the node's time from the first op performing to
the L2 accepting the second op's request. ``E`` depends on the core, because
the second op must reach the retire pointer (for an atomic) or retire and
commit (for a store) first. From the cycle an atomic is at the retire pointer
with its operands known, the LSU adds ``12 + 5 * (F + Q) + 3 * L_Q`` cycles
at most: two cycles in the atomics unit, the line-pipe pass that finds X
missing, which waits behind at most ``F`` installs and the snoops of one
group, the fill buffer and the request register. The request register must
hold what it carries until the L2 takes it, so the atomic's request can wait
there for a Get, or the two beats of a PutM, loaded just before it.

The atomic finds a free fill buffer in the cycle of that pass's answer,
however many younger loads miss. Loads and prefetches never take the last
free buffer (see Where requests meet), the drain and the atomics unit go
ahead of loads for free buffers, and the drain asks for none while the atomic
waits, since every store older than the atomic has drained and no younger one
has retired. The buffer's request then goes to the request register ahead of
any other waiting request.

The term holds once the fill buffers that the node's earlier drains and
atomics took have freed. A drain's or a performed atomic's buffer frees when
its CompAck is taken, at most ``3 * F * (1 + L_A)`` cycles after its install
(the acknowledge term of ``D_fill``). The buffer of an atomic that a flush
cancelled stays busy for its whole transaction and its install. An atomic
that starts while no other buffer is free waits for such a buffer to free,
and then for one more pass of the line pipe. The term also leaves out an
atomic whose line already has a fill buffer of a load. The atomic shares
that buffer and its GetS, and then asks for ownership with Upgrade if the
line came in S.

An atomic ownership request that finds a fill buffer of its line installed but
still waiting to send CompAck is refused. This happens when a load's fill
brought the line in S, or when another install evicted the line again before
that CompAck. The op goes down the line pipe again, once every five cycles
while P0 takes it, and the first request it makes after that CompAck is taken
like any other. The refusal adds no transaction. While no other request
waits for the request channel, the op's request is valid on it within 7
cycles of the cycle in which the CompAck is accepted, plus the cycles that its
last pass waits at P0 behind installs, snoops and held ops. Of the 7 cycles,
up to 5 run to the cycle in which the miss unit takes the request, and the
fill buffer and the request register add 2. The atomics unit's testbench
(``make run-unit_atomic_refused``) holds the CompAck back for as long as the
``D_fill`` acknowledge term ``3 * F * (1 + L_A)`` allows, with ``L_A`` up to
24, and checks that the miss unit takes the request within the CompAck's wait
on the acknowledge channel, plus 6 cycles and the waits at P0, of the first
refusal. ``make run-top_atomic_refused_min`` measures at most 5 cycles from
the CompAck's acceptance to the miss unit taking the request, besides the
waits at P0.

An Upgrade pins the way of its line from the cycle the miss unit takes the
request until its install, and at most ``L1_WAYS - 1`` ways of one set are
pinned so. A drain or atomic whose Upgrade would pin the last open way of its
set is refused by the cache in the cycle of its answer. The request never
reaches the miss unit, pins nothing, and the op goes down the line pipe again,
as after a refusal by the miss unit. The cache counts the pins at P2, and the
answers of a drain in P3 and an atomic in P3 or P4 count as pins whether or
not they are taken, so an Upgrade may be refused that would have left one way
open. An install therefore always finds a way that no Upgrade pins, and waits
only for a hold, which its counter ends. The refusal adds no transaction and
no term to ``B_own``, but it adds to ``E``, because the refused op makes its
request once one of the Upgrades that pin its set ends, each within its own
line's remaining ``B_own`` and ``D_fill``, plus one pass of the line pipe.
That wait is argued here, not measured by a test.

The turns keep both acknowledge terms free of the L2's snoop traffic. Once
``L_A`` is six cycles or more, a snoop to another line is answered while each
beat waits, so if snoop answers always went first, a steady stream of such
snoops could hold a CompAck back for as long as the stream lasts. With the
turns, at most one answer goes ahead of each CompAck however many snoops
arrive.

For example, the min build (``F`` = 4, ``Q`` = 2) with ``N`` = 4,
``HOLD_CYCLES`` = 64, AMOs only, ``L_S`` = 20, ``L_R`` = 30 and an L2 that
never holds ready low (``L_A`` = 0) gives ``D_snoop`` = 73, ``D_fill`` = 86,
``T`` = 273 and ``B_own`` = 1,092 cycles. With LR/SC loops ``T`` is 337 and
``B_own`` is 1,348.

Violations
----------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_viol_valid``
     - 1
     - Registered. A load must re-execute.
   * - ``o_viol_age``
     - 9
     - Age of the oldest such load

When a store's address resolves, the LSU searches the load queue for younger
loads that overlap it, have already executed, and took an overlapping byte from
the cache or from a store older than this one. The oldest of them is reported.
The core answers with a flush at that age before the load retires. The check is
conservative, so a load that would have read the right value can still be
reported, which costs only the flush. The same load can be reported more than
once, and the core ignores a report for a load it has already flushed.

The same port reports loads that must re-execute for the memory model. A
snoop that takes away or downgrades a line, and the eviction of a line, mark
every performed, uncommitted load of that line, including loads in load-pipe
stages 2 to 4 in that cycle. Then:

- when a load performs, every younger performed marked load of the same line
  re-executes (same-address order),
- when a load with an acquire class performs, every younger performed marked
  load re-executes,
- when a fence with R in its successor set has met its predecessor set, every
  younger performed marked load re-executes.

An unmarked load read a value that was still current when the older access
performed, so it stands. Of all the loads that must re-execute in a cycle,
the oldest is reported, and the core's flush at its age removes the others.

A load that crosses an 8-byte boundary is marked by a snoop or an eviction of
the line of either half, and the mark then holds for the whole load. In the
same-address rule it is a load of the line of each half, on both sides of the
compare. For example, an 8-byte load at 0x1003c reads lines 0x10000 and
0x10040. When it performs, younger performed marked loads of either line
re-execute, and when it is itself marked, it re-executes when an older load of
either line performs. The lines are physical, so the two halves of a load that
crosses a page can lie on unrelated lines.

A snoop or an eviction marks the loads in the cycle in which it changes the
line's state, and a snoop's answer can be valid on the acknowledge channel
from the next cycle on. A load in stage 2 in that cycle is still marked, and
a load whose stage 2 comes later sees the new state. When a load writes back
in cycle W, a load that the same-address or acquire rule finds is reported in
cycle W+1, or an older load is reported then.

A clean eviction is not seen at the ports, so a testbench cannot predict
every mark. It must accept a report of a performed, unretired load wherever a
rule above could have found that load marked, and can require a report only
where a snoop that it sent changed the load's line.

Two further rules hold loads back instead of re-executing them. A load with
an RCsc acquire class does not perform while an older store with an RCsc
release class is undrained. A load that the dependence predictor links to an
older store whose address is not yet known waits until that address is
known. Neither changes a load's value, only its timing.

Translation
-----------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_xlate.en``
     - 1
     - Translation enable (Sv39)
   * - ``i_xlate.asid``
     - 16
     - Current address space
   * - ``i_xlate.priv``
     - 2
     - Privilege of the accesses (U, S or M)
   * - ``i_xlate.sum``, ``i_xlate.mxr``
     - 1 each
     - Supervisor access to user pages, loads from executable pages
   * - ``i_tlbi_valid``, ``o_tlbi_ready``
     - 1 each
     - TLB invalidate. Ready is registered, and high except in reset and the cycle after it.
   * - ``i_tlbi_kind``
     - 2
     - ALL, ASID, ADDR or ADDR_ASID
   * - ``i_tlbi_asid``, ``i_tlbi_va``
     - 16, 39
     - Address space and virtual address to match

Translation is on when ``en`` is set and the privilege is not M. Pages are
4 KiB, 2 MiB or 1 GiB, tagged with an ASID unless global.

The walker request carries no ASID. The walker walks each request in the
address space that ``i_xlate`` shows when it takes the request. The
translation control inputs change only while no memory micro-op is in flight
in the LSU and no walk is outstanding. Note that a flush does not cancel a
walk, so a walk can outlive the accesses that wait for it, and that prefetch
walks open without any micro-op. ``i_pf_enable`` low keeps prefetch walks from
opening (see Stride prefetcher, section Mode changes).

A load needs R, or X when MXR is set. A store needs W and D. Every access
needs A. A user page needs privilege U, or privilege S with SUM set, and a
supervisor page faults at privilege U. A PTE with V clear, or with W set and R
clear, is a page fault.

An invalidation removes every matching entry. ALL matches every entry, ASID
matches the non-global entries of that ASID, ADDR matches every entry that
maps the address, and ADDR_ASID matches the entries that map the address and
are global or of that ASID. From the cycle after the invalidation is accepted,
no lookup uses a removed entry. Every walk whose request the walker has taken
by the cycle in which an invalidation is accepted is discarded when its
response returns. A walk whose request is still waiting at the walker port
stays, because the walker reads the page tables after the invalidation. A
response is installed in the cycle after the walker port accepts it, so a
response accepted in the cycle of the invalidation or in the cycle before it
is discarded as well. An earlier response is installed, and the invalidation
removes it if it matches. The accesses that waited for a discarded walk walk
again, so a translation read before the invalidation is never used after it.

A walk is opened per 4 KiB virtual page and ASID, so misses to two 4 KiB pages
of one larger page can open two walks. The entry that a walk installs is
tagged with the ASID that ``i_xlate`` showed when the walk was opened. An
install overwrites an entry of the same page and size that is global like it,
or that is not global and has the same ASID, so the page keeps one entry.
Software must invalidate a mapping before it changes it, because a lookup that
matches two entries has no defined result.

.. list-table:: Walker
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_ptw_req_valid``, ``i_ptw_req_ready``
     - 1 each
     - Walk request
   * - ``o_ptw_req_id``
     - 2
     - Walk slot, 0 to 3
   * - ``o_ptw_req_vpn``
     - 27
     - Virtual page number, bits 38 to 12 of the virtual address. Zero while valid is low.
   * - ``i_ptw_rsp_valid``, ``o_ptw_rsp_ready``
     - 1 each
     - Walk response. Ready is registered, and high except in reset and the cycle after it.
   * - ``i_ptw_rsp_id``
     - 2
     - Slot of the request it answers
   * - ``i_ptw_rsp_ppn``
     - 28
     - Physical page number, bits 39 to 12 of the physical address. The low 9 or 18 bits are ignored for 2 MiB and 1 GiB pages.
   * - ``i_ptw_rsp_size``
     - 2
     - 4 KiB, 2 MiB or 1 GiB
   * - ``i_ptw_rsp_perm``
     - 8
     - PTE bits D, A, G, U, X, W, R, V
   * - ``i_ptw_rsp_fault``
     - 1
     - Access fault during the walk

The walker answers each request exactly once. A walk that ends in an access
fault installs a 4 KiB fault entry, and a PTE that faults is installed at the
page size the walker returns, so the retried access raises the fault. The
walker must return the size of the level at which the walk ended, also for an
invalid PTE. An invalidation removes fault entries like any other.

Walks can also come from the prefetcher (see Stride prefetcher). The walker
sees an ordinary request and answers it like any other. Such a walk is opened
only while at least two of the four walk slots are free, so a prefetch never
takes the last two slots from demand accesses. Its response installs a
translation like any other, and an access fault installs nothing and raises
no exception anywhere.

Stride prefetcher
-----------------

The prefetcher watches the loads of each PC and, once it has seen a steady
stride, brings the lines ahead of the stream into the L1. A prefetch uses only
load-pipe slots that no load wants and a budget of fill buffers, so it never
delays a load and never changes the value a load returns or any ordering rule
of this page. What it changes is which lines are in the L1, and it adds GetS
requests on the L2 request channel and walk requests on the walker port.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_pf_enable``
     - 1
     - Prefetcher enable, sampled like the translation control. The shipped builds run with it high.
   * - ``o_pf_fill``
     - 1
     - Registered. High for one cycle for every GetS of a prefetch that the L2 request channel accepts.
   * - ``o_pf_use``
     - ``LD_PIPES``
     - Registered. Bit p is high for one cycle when a load on pipe p is the first demand use of a prefetched line: it merged into the line's fill buffer while the prefetch was outstanding, or it hit the line in the L1 for the first time since the prefetch installed it.

Both event outputs are zero in reset and in the cycle after it. Between them
they count the prefetches sent and the prefetches that loads used.

Training
~~~~~~~~

Every load that leaves the load pipe's stage 3 with a TLB hit and no fault
trains the stride table, whether it hit the L1 or missed it. A replayed load
trains again each time it passes. LR, SC, AMO and stores never train. The
table has ``PF_ENTRIES`` entries, tagged by a hash of the load's PC. A load
whose PC has no entry takes one (the least recently allocated) only if it
missed the L1, which means it allocated or merged into a fill buffer, so loads
that always hit never take entries.

An entry keeps the last virtual address and age it trained on, a stride of up
to 32 KiB either way and a 2-bit confidence. It trains only on a load younger
than the last one it trained on, while that one is still unretired. Once the
retire pointer passes it or a flush removes it, any load counts as younger.
Loads that execute out of order or replay therefore never train an entry
backwards. A delta equal to the stride raises the confidence, and any other
delta lowers it and replaces the stride when the confidence is zero. A delta
of zero or beyond 32 KiB never becomes a stride. Two loads of one entry that
train in one cycle, one per pipe, are applied in age order.

Frontier and issue
~~~~~~~~~~~~~~~~~~

At confidence two or more, an entry keeps its frontier up to ``PF_DEPTH``
steps ahead of its last trained address. A step is the stride, or one line in
the stride's direction when the stride is under a line, so every step names a
new line. After every trained load whose address is not within ``PF_DEPTH``
steps behind the frontier, the frontier restarts one step ahead of that load.
This catches a demand stream that overtakes its frontier and a stream that
jumps back to the start of its buffer. For example, a PC that reads a buffer
at +8 sets its frontier eight lines ahead in the large build, and when it
starts the buffer again the frontier follows it back.

Each cycle one entry that is behind its depth, chosen round robin, moves its
frontier one step and puts that line into the prefetch queue of
``PF_QUEUE`` entries, unless the queue already holds it. An entry that moved
waits one cycle before it can move again. With translation off, the frontier
never leaves the 4 KiB page of the entry's last trained address, because
physical addresses past a buffer may not be memory.

The queue offers a line to load stage 0 of a pipe in a cycle in which that
stage takes no replay, no issue from the core and no second half of a split
access. The line goes down the pipe as a probe, which looks up the DTLB with
the permission checks of a load and the tag copy of the L1, and checks the
fill buffers and the write-back buffer. It reads no data bank, so it causes
no bank conflict, and it writes nothing into the load queue, reports nothing
and writes nothing back.

A probe ends without any request or exception when the page has no read
permission for a load, when the line is in the L1, in a fill buffer or in the
write-back buffer, or when a fill buffer is allocated for it. A miss allocates
a fill buffer and sends GetS only while fewer than ``PF_FB_MAX`` fill buffers
hold prefetches and at least ``PF_FB_FREE`` others stay free for loads. A TLB
miss opens a walk only while at least two walk slots are free. The entry's
frontier waits at that line until the walk ends, and if the walk ends in an
access fault, it waits until the entry's loads reach that page. A queue
entry stays until its probe ends, so a probe that finds no free fill buffer,
no walk slot or no tag port is sent again later and never lost.

What a prefetch may and may never do
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A prefetch sends GetS only, and the L2 serves it like a load miss: the
response grants S or E, the node sends CompAck after the install, and snoops
meet the fill and the line as for any other. The line is installed like a
load's. A clean prefetched line is dropped silently when it is evicted. No
prefetch sends GetM, Upgrade or PutM.

A prefetch never sends GetS for a line that the node holds in the L1, in a
fill buffer or in the write-back buffer, never holds more than ``PF_FB_MAX``
fill buffers, and never takes a fill buffer while fewer than ``PF_FB_FREE``
would stay free. With translation off it never asks for a line outside the
4 KiB page of the last trained address of its entry.

A load that misses on a line whose prefetch is outstanding merges into that
fill buffer and waits for it as for any other, and the buffer no longer counts
as a prefetch. A line installed for a prefetch carries a prefetched bit in the
cache, which the first demand hit, an eviction and an invalidating snoop
clear.

Mode changes
~~~~~~~~~~~~

A change of ``i_xlate.asid``, ``i_xlate.priv`` or ``i_xlate.en``, and an
accepted TLB invalidation of kind ALL or of kind ASID for the current ASID,
empty the queue and clear the table. A probe that was in a load pipe at the
change is dropped before it can open a walk or take a fill buffer, so from the
cycle of the change on no probe takes a fill buffer or opens a walk. A GetS or
walk request that a probe opened earlier still leaves, later if its channel is
not ready. When ``i_pf_enable`` falls, the queue is emptied and nothing new
issues, while training goes on. A probe in a pipe in the first cycle in which
``i_pf_enable`` is low may still take a fill buffer in that cycle, and its
GetS then leaves as usual. From the next cycle on, no probe takes a fill
buffer or opens a walk until the enable rises again. A flush removes nothing
from the prefetcher, and a reset clears it.

L2 channels
-----------

The L2 side is a MESI request node with four channels. The messages, the
per-line rules and every race with its answer are in *L2 protocol*. The
field widths are listed here.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Meaning
   * - Request (out)
     - ``o_l2_req_valid``, ``i_l2_req_ready``, ``o_l2_req_op`` (2), ``o_l2_req_line`` (34), ``o_l2_req_id`` (5), ``o_l2_req_data`` (256), ``o_l2_req_last``
     - GetS, GetM, Upgrade, PutM. PutM carries two beats, the others one beat with last set.
   * - Response (in)
     - ``i_l2_rsp_valid``, ``o_l2_rsp_ready``, ``i_l2_rsp_op`` (2), ``i_l2_rsp_id`` (5), ``i_l2_rsp_state`` (2), ``i_l2_rsp_data`` (256), ``i_l2_rsp_last``
     - Data (two beats, low half first, granted S, E or M), UpgradeAck, PutAck
   * - Snoop (in)
     - ``i_l2_snp_valid``, ``o_l2_snp_ready``, ``i_l2_snp_op`` (1), ``i_l2_snp_line`` (34), ``i_l2_snp_id`` (4)
     - SnpShared, SnpUnique
   * - Acknowledge (out)
     - ``o_l2_ack_valid``, ``i_l2_ack_ready``, ``o_l2_ack_op`` (2), ``o_l2_ack_id`` (5), ``o_l2_ack_data`` (256), ``o_l2_ack_last``
     - CompAck, SnoopAck, SnoopAckData (two beats)

Signals listed without a width are one bit. Both line fields carry bits 39 to
6 of the physical address. Transaction ids 0 to 15 name a fill buffer (GetS,
GetM, Upgrade, their responses and the CompAck). Id 16 + n names write-back
entry n (PutM and its PutAck). A snoop answer carries the snoop id in
``o_l2_ack_id[3:0]``, and bit 4 is zero.

Data carries the granted state on both beats, S or E for a GetS and M for a
GetM or an Upgrade, and the LSU's assertions flag any other grant. The state
field is ignored on UpgradeAck, which grants M, and on PutAck.
``o_l2_rsp_ready`` is low only in reset and the cycle after, because responses
must never wait behind requests.

The L2 must keep the rules of *L2 protocol*, section Rules the L2 keeps. In
short, it serves each node's requests per line, answers a PutM without
waiting for any transaction (only for the answer to a snoop of that line to
the node), sends no PutAck for a line while a snoop of that line to the node
is outstanding, and never holds ``i_l2_req_ready`` low to wait for a snoop
answer or a CompAck. An install whose dirty victim finds every write-back
entry busy waits for a PutAck, so an L2 that served each node's requests
strictly in order could deadlock two nodes.

``o_l2_snp_ready`` is low in reset and the cycle after it, and while every
snoop-queue entry is taken. An entry frees when its snoop enters the cache
pipeline, so the node can have more snoops outstanding than it has entries. A
snoop to a line under a hold stays in its entry until the hold ends, and
snoops to other lines pass it. Snoops to one line are answered in the order
they arrived. Answers to different lines can leave in any order, so the L2
matches each answer to its snoop by snoop id. The L2 has at most 16 snoops
outstanding to one node and does not reuse a snoop id until it has taken
the answer of the snoop that used it. At reset the node forgets every
snoop it has taken and not answered, parked or not.

Reset status and atomic busy
----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_rst_status``
     - 1
     - High in reset and in the cycle after it
   * - ``o_amo_busy``
     - 1
     - Registered. High from the cycle after an SC or AMO passes its commit point through the first cycle in which ``i_retire_age`` is past it

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Store data arrives in the cycle a load matches that store in the store queue
     - The load waits for that store's data and is woken by it. The wait is a level, checked when the load goes to sleep and every cycle after, so the data written in that same cycle wakes it.
   * - A fill is installed, or a walk answered, while a load that needs it is between stage 2 and its sleep
     - As above. The load sees the installed line or the free walk slot and replays at once.
   * - Two load pipes want the same bank in one cycle
     - Pipe 1 shares pipe 0's read when both loads read the same virtual 8-byte word. Otherwise the pipe whose load is the oldest that has not retired (the head of the load queue) keeps the bank, or pipe 0 when neither holds the head, and the other pipe's load replays. A pipe 0 load that a flush removes in stage 1 still takes its bank in that cycle, so pipe 1 can replay behind it even for the same word, unless pipe 1 holds the head. Loads win over line-pipe bank writes until a bank's write queue is full. A load that loses its bank so replays, unless older stores supply every byte it needs.
   * - A load wants its bank in a cycle in which the line pipe reads or writes a whole line
     - The line pipe takes all eight banks and the load replays, as above. Whole lines are read for an install's dirty victim, for an atomic, and for a snoop that hits a line in M. A snoop that misses or hits a clean line takes no bank. Whole lines are written by installs and atomics. The head of the load queue is kept out of the writes. Its replay does not enter the load pipe in a cycle in which its bank request, or that of its second half, would meet one, and stage 0 then stays empty for that cycle, because ``o_ld_ready`` is already low while the pipe replays. While a split head waits for two free cycles in a row, the line pipe keeps its writes three cycles apart, which leaves it such a pair.
   * - Both load pipes write back, or both completion slots are valid, in one cycle
     - Order free. Each report carries its own index or age, and all of them are taken.
   * - Both load pipes issue the same load queue index in one cycle
     - Not allowed. Each dispatched load is issued exactly once.
   * - A store's address is written into the store queue in the cycle a younger load to the same bytes looks up the store queue
     - The load either sees the address and forwards from the store or waits for its data, or is found by the store's search one cycle later and reported as below. It is never missed by both.
   * - A store's address resolves after a younger load to the same bytes has executed
     - The load is reported on the violation port if it took any overlapping byte from the cache or from a store older than the resolving one. A load that forwarded every overlapping byte from a store younger than the resolving one is left alone.
   * - The address issue and the data transfer of one store meet in one cycle, or the data arrives while the address is in the store-address pipe
     - Order free. Both are kept, and the store completes once both are known and its violation search is done.
   * - Two older stores and the cache supply different bytes of one load
     - The load gets, per byte, the youngest older store with that byte, else the cache. It waits only for a store whose byte it needs and whose data is missing.
   * - A committed store is still in the store queue while the retire pointer passes 256 or more younger micro-ops
     - Order between it and later loads is by queue position, so it still forwards to younger loads and a flush never removes it.
   * - A committed store drains into the L1 in the cycle a younger load of the same bytes reads them
     - The load never sees the bytes as they were before the store. Each half of the store keeps forwarding until its bytes are readable from the cache by a load in stage 2.
   * - A line-crossing store has drained one half and not the other
     - Each half stops forwarding once its own bytes are readable from the cache. A younger store to the same bytes that has drained is seen through the cache, not hidden by the older half.
   * - A TLB invalidation is accepted while a walk that the walker has taken is in flight
     - The walk's response is discarded, and the accesses that waited for it walk again. So is a response that the walker port accepts in the cycle of the invalidation or the cycle before it. A parked store leaves its slot when the discarded response frees the walk slot, misses and parks on a new walk.
   * - A load or a prefetch misses while only one fill buffer is free
     - It takes no buffer and waits as when every buffer is busy. Loads and prefetches never take the last free fill buffer, which is kept for the drain and the atomics unit, so loads hold at most ``FILL_BUFFERS - 1`` buffers. The drain and the atomics unit also go ahead of loads for free buffers in any cycle, so a load never takes a buffer in a cycle in which one of them is refused (see Forward progress).
   * - The oldest load that has not retired (the head of the load queue) misses while no fill buffer is free for loads, and then a buffer frees
     - From the second cycle after the cycle in which its miss is refused, and until it takes a buffer or waits for something else, no other load and no prefetch takes a fill buffer unless at least three are free, so the last buffer free for loads is kept for it. A buffer that frees in the cycle right after that refusal can still go to another load. A drain or an atomic, which are older than every load, may still take it first.
   * - The oldest load that has not retired misses the DTLB while no walk slot is free for it, and then a slot frees
     - From the second cycle after the lookup that finds no slot for it, and until it opens its walk or waits for something else, no other load and no prefetch probe opens a walk unless at least two more slots are free than store halves wait for one, so the last slot that the waiting halves leave free is kept for it. With no half waiting, another load needs two free slots. Waiting store halves keep their turn ahead of it.
   * - Accesses miss the DTLB on a page whose walk is in flight, or several pipes miss one page in one cycle
     - They wait on that one walk, so the walker sees one request for the 4 KiB page and ASID. A walk that an invalidation has discarded does not count, and a miss after the invalidation opens a new walk for the page.
   * - Younger stores resolve while an older store waits for its walk
     - Each store is written, searched and completed as its own address resolves. The parked store searches the load queue when its address is written, like any other.
   * - A flush removes every access that waits for a walk
     - The walk is not cancelled. The walker must still answer it, the response is installed in the DTLB, and the walk slot frees as usual.
   * - A TLB invalidation is accepted in the cycle a lookup matches an entry that it removes
     - The lookup of that cycle can still use the entry. No lookup from the next cycle on does.
   * - Dispatch and flush in one cycle
     - Not allowed. The core does not dispatch in a flush cycle.
   * - The retire pointer moves past a store in the cycle in which ``o_cmpl`` reports it
     - Allowed. A violation that the store's search found is on ``o_viol`` in that cycle or earlier, and the core flushes the load as usual.
   * - The retire pointer moves past a store in the cycle of a flush
     - The store is committed and stays. The flush age is never older than the retire pointer of the same cycle, so a flush never removes an op that the retire pointer has passed.
   * - A load issue, store address or store data is accepted in the cycle of a flush that removes its op
     - The transfer goes with the op. The load makes no access and writes nothing back, and no completion is reported for the store. A transfer for an op that an earlier flush removed is not allowed.
   * - A flush in the cycle of an SC or AMO commit point
     - The op is cancelled when the flush age is at or older than its age. Nothing is written and there is no writeback. A cancelled SC clears the reservation, and a cancelled AMO leaves it. A flush one cycle later is not allowed, because ``o_amo_busy`` is then high and the op stands. A flush one cycle earlier cancels it too.
   * - A release store or a fence meets undrained older stores
     - A release store drains only after every older store has drained, and no younger store drains or merges into an older write-combine entry before the release's predecessors have drained. A fence completes when its predecessor set is met.
   * - An acquire load, an LR or AMO with the acquire bit, or an SC with an acquire class performs while younger loads have already performed
     - Every younger performed load that a snoop or an eviction has marked re-executes, so no access younger than the acquire keeps a value read before it. LR, SC and AMO do this whatever their class.
   * - A snoop or an eviction takes a line in the cycle a load reads it
     - The load is marked, also in load-pipe stages 2 to 4, and re-executes when a rule of Violations asks for it.
   * - A snoop reaches a line that is reserved by an LR, while the hold window is open
     - The snoop waits until the window ends (see Exclusives and atomics), and is then answered as usual. An SC to the reserved line whose commit point falls inside the window is never blocked by it and succeeds.
   * - A younger load overlaps an older LR, SC or AMO
     - The load waits until the op performs, then reads the cache, and never takes the SC's data or the AMO's operand. A load that already executed when the op's address resolves is reported on the violation port.
   * - An LR, SC or AMO result and loads of load pipe 0 are ready to write back
     - They leave one at a time through pipe 0's port, in an order that is free. While the result is offered, pipe 0 takes no replay, and ``o_ld_ready[0]`` is low in the cycle after, so loads are delayed, never lost.
   * - Several nodes run LR/SC loops or AMOs, or drain stores, on one line
     - A node that gets the line in E or M performs its op before a snoop can take the line away, so every node makes progress within the bound of Forward progress. An SC fails when a snoop or an eviction has cleared the reservation since its LR. Neither can happen to the reserved line while the window is open. After the window both can, and an eviction is not seen at the ports, so a testbench must accept either result for an SC whose commit point can lie after the window.
   * - Fences fill the barrier table behind an undrained store
     - The core dispatches a fence only while ``o_bar_free`` is above zero, so a fence is never lost. Dispatch of further fences waits until an entry frees.
   * - Two misses to one line in one node (loads, a drain or an atomic), in one cycle or in different cycles
     - One fill buffer is taken and one request sent. The other misses wait on that buffer and go again once its line is installed, and a drain or atomic that then finds the line in S asks for ownership with Upgrade. The node sends no second GetS, GetM or Upgrade for a line before the response to the first.
   * - A snoop meets a fill, an eviction, a write-back or a drain to the same line
     - As the table "Races and their answers" of *L2 protocol* gives it. A SnoopAckData carries every byte that this node wrote into the line before the snoop took it. Whether a drain that meets the snoop writes first is free, unless the line is held for that drain, which then writes first. A snoop that changes a line's state marks the loads of that line (see Violations).
   * - Two snoops to one line meet in the node
     - The later one waits until the earlier one has left the cache pipeline, and their answers leave in arrival order.
   * - Snoops to different lines meet in the node, one of them to a held line
     - Order free. The others pass the held one, and their answers can leave before it.
   * - A snoop answer and a CompAck are ready in one cycle
     - They take turns on the acknowledge channel, so a waiting CompAck goes after at most one snoop answer (see Forward progress).
   * - Several fill buffers are ready to send CompAck
     - They take turns, so each waits for at most ``FILL_BUFFERS - 1`` other CompAcks and one snoop answer before each of them (see Forward progress).
   * - Requests of several fill buffers and write-back entries are ready in one cycle
     - Order free, except that the request of the atomics unit goes ahead of every other waiting request. A PutM's two beats leave back to back, and the per-line rules of *L2 protocol* hold.
   * - Two committed stores to the same line
     - They become visible in program order, at once when they merged into one entry. A store merges only into the youngest open write-combine entry of its line, and a new entry of a line drains after every older entry of that line. Stores to different lines can become visible out of program order, as far as *Saltpan-LSU memory model* allows. A release store, or a fence with W in its predecessor set, placed between them keeps them in order.
   * - Reset is asserted while transfers, walks and L2 transactions are in progress
     - A transfer in any cycle in which ``o_rst_status`` is high has no effect on either side (see Reset). The LSU forgets every op, walk and L2 transaction. The walker and the L2 drop this node's, and a snoop that the node had taken and not answered counts as answered without data (*L2 protocol*, section Reset of one node).
   * - A prefetch probe and a load want load stage 0 of a pipe in one cycle
     - The load goes. A probe enters only a stage that takes no replay, no issue and no second half, so it never costs a load its slot or its bank.
   * - A load misses on a line whose prefetch is outstanding
     - The load merges into the prefetch's fill buffer and is woken by its install. No second GetS is sent, the buffer stops counting as a prefetch, and ``o_pf_use`` reports the use.
   * - A snoop meets a line that a prefetch is fetching or has installed
     - As for a load's fill. An invalidating snoop also clears the line's prefetched bit, so a later demand hit on a line fetched again is not a prefetch use.
   * - A mode change or ``i_pf_enable`` falling while probes are in the load pipes
     - See Stride prefetcher, section Mode changes. No probe takes a fill buffer or opens a walk from the cycle of a mode change on.
   * - An access is offered in the first cycle after reset
     - It is not taken. Every ready is low and every credit zero until ``o_rst_status`` falls, so the first transfer can happen in the second cycle after ``i_rst_n`` rises. That transfer is served like any other.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Page fault on a load or store
     - Writeback or completion with the fault and the virtual address of the faulting half. No memory access. The core flushes when the op reaches retirement.
   * - Walker access fault
     - Load access fault (5) or store access fault (7), reported as above
   * - Address bits out of range
     - Page fault with translation on, access fault with translation off
   * - Split access whose first half faults
     - The op faults with the first half's address, and the second half makes no access
   * - Split access whose second half faults
     - The op faults with the second half's address (the next 8-byte boundary), and neither half writes back data
   * - Split access whose second half misses the DTLB
     - A load waits for the walk and replays both halves. A store writes its first half's address and parks the second half alone.
   * - Misaligned LR, SC or AMO
     - Writeback with the fault when the op reaches the retire pointer, load address misaligned (4) for LR and store address misaligned (6) for SC and AMO, and the virtual address. No access.
   * - Page or access fault on LR, SC or AMO
     - Writeback with the fault when the op reaches the retire pointer. LR checks load permissions and raises load faults (5, 13), SC and AMO check store permissions and raise store faults (7, 15). No access, and the reservation is left as it is.
