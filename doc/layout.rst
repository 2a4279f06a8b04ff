Saltpan-LSU layout
==================

Both shipped builds are laid out at 2.6 ns on ASAP7 in the stock OpenROAD
flow, from one ``syn/config.mk`` and one set of constraints
(``syn/constraints.sdc``). Each build is laid out whole. Its netlist keeps every
unit instance as a module with the ports of its RTL, and the layout keeps
those borders, so that the routed netlist can be proved unit by unit. In
the large build the load queue and the store queue also keep the modules
they instantiate (their parts) with the ports of their RTL, because each of
the two units is too large to prove in one job. Setup is signed off at the
slow corner (WC) and hold at the fast one (BC), after routing and extraction,
and the two other checks are held to zero as well. Every port delay counts
from the clock pin of one of our own flops at the conservative end of the
tree's spread at each corner (*Saltpan-LSU interface*, section Port timing).

Each figure of this page names the make target that printed it. The tool
that runs each step, and the notes for running it, are in *Tools*.

Port timing
-----------

The clock period is 2,600 ps, and ``syn/constraints.sdc`` gives every data
port 780 ps of maximum delay, 50 ps of minimum input delay and -50 ps of
minimum output delay, so outputs hold for 50 ps past the edge. The reset is
left out of the SDC's input delays because it is unbuffered before
placement.

Both scripts also give every input its transition and every output its load,
as *Saltpan-LSU interface*, section Port timing, states them.
``syn/constraints.sdc`` sets them for synthesis and the flow up to the tree,
and ``syn/boundary.tcl`` sets them again with its delays. The inputs get a
transition and no driving cell, so the input budget stays at our pin.

``syn/boundary.tcl`` takes over from clock-tree synthesis on. The registers
beyond our ports sit on a clock tree balanced with ours (*Saltpan-LSU
interface*, section Port timing), so a port delay should count from our own
tree's arrival at each corner, not from the bare edge. Before the tree
exists, the script sets the budget from the ideal edge with the reset
included. Once the tree exists, it takes every port delay from the clock pin
of one of our flops with ``-reference_pin``, at the conservative end of the
tree's spread:

.. list-table::
   :header-rows: 1

   * - Check
     - Reference flop
   * - Input setup
     - The flop that the clock reaches last at WC
   * - Output setup
     - The flop that the clock reaches first at WC
   * - Input hold
     - The flop that the clock reaches first at BC
   * - Output hold
     - The flop that the clock reaches last at BC

A reference pin's arrival is timed at every corner, so the neighbour's tree
follows ours through each repair. Which flops are first and last changes from
placement estimates to routed wires, so the script wraps
``estimate_parasitics`` and ``read_spef`` and picks the four flops again after
every estimate or extraction of the wires. Each choice is logged with the
tree's spread at both corners in ``reports/.../port_reference.log``, and the
flow log names the four flops. The SRAM macros' clock pins are left out of
the choice, because the neighbour's registers are flops. The final report
prints the worst port path of each signed-off check in full
(``6_setup_WC_input_path.rpt`` and the three like it), which shows the
reference flop that launches or captures it.

The ``-max`` and ``-min`` delay of each port name different reference pins,
and not every timer keeps both. OpenROAD's own timer keeps the last one set
for both delays, so it launches the input setup checks at the input hold
flop and captures the output setup checks at the output hold flop. Every port
setup check then gains up to the tree's spread, and nothing fails.
After each choice of the four flops, ``boundary.tcl`` therefore reads the
checks back from timed port paths. The arrival at an input must equal the
reference flop's arrival plus the maximum delay in the setup check at WC, and
plus the minimum delay in the hold check at BC. The required time at an
output must equal the reference flop's arrival less the maximum delay, one
period later, at WC and its arrival less the minimum delay at BC. Inputs must
match to 0.5 ps. At an output the timer captures with the pin's early arrival
at WC and its late arrival at BC, corrected by the reconvergence credit, while
the flops are chosen by the other arrival. The required time may therefore
differ from the expected one on the pessimistic side, in the large build by
11.6 ps in setup and 11.0 ps in hold after extraction (``make pnr
BUILD=large``). It must match to 0.5 ps on the optimistic side, where a capture at another flop
would show, and to 100 ps on the other, which only a capture without a
reference would miss. Where a check fails, the script stops the flow with an
error that lists it. Each reading is logged with the choice in
``port_reference.log``.

We keep the reference pins rather than numbers from the ideal edge because
a reference pin is timed at each corner. An SDC holds one number per delay,
so the two checks that are not signed off would be timed against the other
corner's tree. In the large build after extraction the clock reaches the
flops from 713.8 to 771.9 ps at WC and from 404.7 to 438.4 ps at BC
(``port_reference.log`` of ``make pnr BUILD=large``). With numbers taken at
BC for hold, the input hold check at WC would launch 309 ps before the
earliest flop at WC, and the output hold check at WC would capture 334 ps
before the latest.

Hold repair aims 20 ps past zero on every path (``HOLD_SLACK_MARGIN``), for
the drift of internal paths from estimated to extracted wires. The port paths
get 20 ps more, because the minimum delays of ``boundary.tcl`` (30 ps at the
inputs, -70 ps at the outputs) are stricter than the SDC's budget. We want
that margin because the neighbour's tree and wires are not ours and can
drift from them after extraction. Setup repair aims 100 ps past zero
(``SETUP_SLACK_MARGIN``), and hold repair keeps that much setup slack.

The store queue alone
---------------------

``make pnr BUILD=large PNR_UNIT=store_queue`` lays the store queue out alone
from the same config and constraints, with its five parts kept, as a smaller
run for work on that unit. Its ports get the whole design's port budget,
which is not what its neighbours inside the LSU give it, so its figures hold
for that layout alone. It was last run on commit f5bf499, whose store queue
is the one of this RTL, and met timing (setup +65.1 ps at WC, hold +4.2 ps
at BC) with every part proved. Now that the whole layout keeps the store
queue's parts, the sign-off no longer uses it.

Layout results
--------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - Setup at WC, worst slack after route
     - +78.9 ps, no failing endpoint
     - +157.0 ps, no failing endpoint
   * - Hold at BC, worst slack after route
     - +7.4 ps, no failing endpoint
     - +22.6 ps, no failing endpoint
   * - Hold at WC and setup at BC, worst slack
     - +42.5 ps and +632.8 ps
     - +35.2 ps and +622.1 ps
   * - Port paths, setup at WC (from inputs, to outputs)
     - +78.9 ps, +245.0 ps
     - +157.0 ps, +202.5 ps
   * - Port paths, hold at BC (from inputs, to outputs)
     - +63.5 ps, +7.4 ps
     - +40.4 ps, +33.0 ps
   * - Nets routed, router DRC violations
     - 663,791, 0
     - 441,262, 0
   * - Standard cells, macros
     - 675,371, 76 (27,327 um2)
     - 448,741, 32 (11,557 um2)
   * - Cells and macros, core
     - 112,858 um2, 49% of a 230,613 um2 core
     - 70,747 um2, 49% of a 144,234 um2 core
   * - Hold buffers after clock-tree synthesis, after global routing
     - 1,777, 9,940
     - 2,602, 5,676
   * - Power at WC and BC, the flow's default activity
     - 151.0 mW, 188.0 mW
     - 84.6 mW, 114.0 mW
   * - Clock tree latency at WC, at BC
     - 320.0 to 745.2 ps, 202.7 to 434.2 ps
     - 262.4 to 585.0 ps, 154.0 to 340.7 ps
   * - Clock buffers
     - 4,002
     - 2,416
   * - Units and parts with the ports of their RTL module, unit outputs without a driver
     - 24 of 24 (13 units and 11 parts), none
     - 13 of 13, none
   * - Unread unit and part inputs joined to their signal after the layout (``6_final_joined.v``)
     - 225
     - 2

The clock-tree builder gives each unit a buffer of its own at the unit's
clock port, but it skips a unit whose module holds a register marked
dont_touch. The border list marks a register that drives a unit output which
nothing reads (in the small build, one bit of the store queue's drain
output). That unit's registers then join the top's tree, and because the
module port must stay, the unit's whole subtree hangs on a single leaf net
of the top's tree, outside the balancing. In an earlier layout of the small
build this put the store queue's registers about 800 ps behind the rest, and
every input path failed. The tree step therefore lifts dont_touch from the
kept registers while the tree is built and sets it again right after
(``syn/clock_tree.tcl``), and stops the flow if a kept register is gone. In
the layouts above it released one register in the small build and none in
the large one.

All figures are printed by ``make pnr BUILD=large`` and ``make pnr
BUILD=small`` on commit 62a2dd3, whose inputs to the layout are those of
this revision. Both targets ran to their end, joins and checks included.

Joining unit inputs after the layout
------------------------------------

A unit input that nothing inside its unit reads has no wire and no gate
behind it, so the layout treats its net as dead. When the layout rebuilds
the driver side of such a net, the pin can stay on the old net, which then
has no driver, or on a net that now carries another value (for example,
when one inverter of a pair was removed). The unit ignores the pin, so this
changes nothing the chip does, but the proof of the top's own logic compares
every unit input pin and would be refused or fail.

``syn/border_joins.py`` repairs this in a copy of the routed netlist,
``6_final_joined.v``, which the equivalence targets use. For every input pin
of a unit instance that its unit does not read, it traces the pin's net in
the synthesized netlist, through buffers and pairs of inverters, to a top
input, a unit output or a gate of the top. It then finds the net of that
source in the routed top (a gate must be the same instance with the same
function, though it may have been resized). If the pin is not already on a
net with that source, the pin is joined to it. Only the top module's text
changes, and each join is printed. Inside a unit that keeps its parts, the
same is done for part input pins that their part does not read, in the
unit's module.

A unit output that nothing in the top reads can also be left without a
driver, when the layout buffers the part's output for the unit's own readers
and drops the unit port from the net. The script then joins the port to the
net that carries its value inside the unit. The large build's layout needed
this once (bit 225 of the store queue's drain output).

The script refuses, and ``make pnr`` fails without writing the file, when:

- a pin that its unit reads is on an undriven net,
- the signal of an unread pin cannot be traced to a source in the
  synthesized netlist, or
- the source has no driven net in the routed top.

A pin that its unit reads and that sits on a driven net is left to the
proofs, which catch a wrong connection. So is an unread pin whose source gate
the layout rebuilt under another name while keeping its output net, if the
pin is still on that net. The proof of the top's own logic compares the pin's
value, so a rebuilt gate of another function fails it.

The layout can also rebuild logic inside a unit so that it reads an input
that the unit's own netlist leaves unread, and drive that input from the top
with the signal the new logic needs. The chip still does what the RTL does,
but neither that unit nor the top's logic is then equal to its RTL alone.
``border_joins.py`` names each such pin, and the unit is proved together with
the top's logic instead (``glue+UNIT``, see Equivalence of the routed
netlists).

Equivalence of the routed netlists
----------------------------------

``make pnr-equiv-units`` proves each unit module of a routed netlist equal to its unit's RTL, and the top's own logic (``glue``) equal to the top's RTL with every unit as a box, each for every input sequence from any power-up state of the netlist. It reads ``6_final_joined.v``. In the large build the load queue and the store queue are proved as their parts (the store queue's forwarding select once per load pipe) and the rest of each unit with its parts as boxes (``lq_rest``, ``sq_rest``). Where the layout's own logic inside a unit reads an input that the unit's RTL does not read, that unit is proved together with the top's logic (``glue+UNIT``, see Joining unit inputs after the layout), which neither layout below needed. The equivalence checker proves each job on its own, and the jobs are joined by the argument of Joining the unit proofs, below. The cells of the jobs add up to 654,902 on the large build and 436,560 on the small build, on commit 62a2dd3. The search takes the stages of the layout's own synthesis as hints first, and those of each unit synthesized alone (``UNIT_EQ_HINTS``, from ``tools/unit_equiv.sh -S``) where the first set leaves a job undecided. The jobs ran three at a time with two threads each on the large build, and one at a time with three threads on the small build, beside another layout, proofs and simulations, so the times are those of a loaded eight-core machine.

.. list-table::
   :header-rows: 1

   * - Job
     - Large build
     - Small build
   * - top's own logic (glue)
     - 10,064 cells, 1 s, 160 MB, proved
     - 6,139 cells, 1 s, 185 MB, proved
   * - dispatch
     - 1,756 cells, 1 s, 145 MB, proved
     - 1,476 cells, 1 s, 147 MB, proved
   * - ordering unit
     - 2,033 cells, 6 s, 171 MB, proved
     - 2,025 cells, 3 s, 232 MB, proved
   * - dependence predictor
     - 74,561 cells, 657 s, 2,135 MB, proved
     - 76,612 cells, 497 s, 2,299 MB, proved
   * - load queue, whole
     - kept as parts, below
     - 48,830 cells, 15 s, 685 MB, proved
   * - load queue, wake-up part (``sp_load_queue_wait``)
     - 27,482 cells, 24 s, 640 MB, proved
     - in the whole unit
   * - load queue, violation part (``sp_load_queue_viol``)
     - 95,098 cells, 75 s, 944 MB, proved
     - in the whole unit
   * - load queue, replay part (``sp_load_queue_replay``)
     - 4,229 cells, 3 s, 179 MB, proved
     - in the whole unit
   * - load queue, performance part (``sp_load_queue_perf``)
     - 1,134 cells, 5 s, 150 MB, proved
     - in the whole unit
   * - load queue, the rest with its parts as boxes
     - 43,517 cells, 51 s, 675 MB, proved
     - in the whole unit
   * - store queue, whole
     - kept as parts, below
     - 29,495 cells, 29 s, 1,210 MB, proved
   * - store queue, data part (``sp_store_queue_data``)
     - 2,714 cells, 8 s, 294 MB, proved, with the stages of its own synthesis, after the layout's left it undecided
     - in the whole unit
   * - store queue, head part (``sp_store_queue_head``)
     - 2,170 cells, 6 s, 155 MB, proved
     - in the whole unit
   * - store queue, completion part (``sp_store_queue_cmpl``)
     - 5,051 cells, 34 s, 424 MB, proved
     - in the whole unit
   * - store queue, count part (``sp_store_queue_count``)
     - 666 cells, 1 s, 146 MB, proved
     - in the whole unit
   * - store queue, forwarding select of load pipe 0
     - 16,598 cells, 60 s, 1,534 MB, proved
     - in the whole unit
   * - store queue, forwarding select of load pipe 1
     - 16,263 cells, 50 s, 1,501 MB, proved
     - no second load pipe
   * - store queue, the rest with its parts as boxes
     - 79,924 cells, 386 s, 1,757 MB, proved
     - in the whole unit
   * - store-address pipe
     - 5,398 cells, 6 s, 558 MB, proved
     - 4,771 cells, 4 s, 453 MB, proved
   * - load pipe 0
     - 6,961 cells, 5 s, 585 MB, proved
     - 6,804 cells, 4 s, 487 MB, proved
   * - load pipe 1
     - 6,929 cells, 3 s, 598 MB, proved
     - no second load pipe
   * - DTLB
     - 35,810 cells, 18 s, 622 MB, proved
     - 30,113 cells, 8 s, 582 MB, proved
   * - data cache
     - 87,383 cells, 183 s, 1,365 MB, proved
     - 164,976 cells, 70 s, 1,893 MB, proved
   * - miss unit
     - 68,946 cells, 61 s, 988 MB, proved
     - 37,326 cells, 15 s, 651 MB, proved
   * - store drain
     - 35,726 cells, 30 s, 669 MB, proved
     - 17,818 cells, 8 s, 611 MB, proved
   * - atomics unit
     - 1,750 cells, 1 s, 148 MB, proved
     - 1,678 cells, 1 s, 145 MB, proved
   * - prefetcher
     - 22,739 cells, 42 s, 690 MB, proved
     - 8,497 cells, 4 s, 455 MB, proved

The load queue's pick logic (``sp_load_queue_pick``) is instantiated inside
the replay and violation parts, not by the load queue itself, so it is
proved inside those two parts. Each proof is from any power-up state,
without a reset.

Joining the unit proofs
-----------------------

The equivalence checker proves each job on its own and does not join them,
so we join them by hand. The netlist and the RTL are made of the same parts (the units, the
parts of a unit that keeps them with the rest of that unit, and the glue),
wired at the same pins. A unit proved with the glue (``glue+UNIT``) forms one part with it, and
its own pins inside that part are not compared. At power-up, each part's proof matches the netlist's state of that part
with a state of its RTL from which both give the same outputs for every input
sequence. No register belongs to two parts, so these states together form a
power-up state of the whole RTL. From there, by induction over the cycles,
each part sees the same inputs in both designs, so every pin carries the same
value in both. This rests on the following, which the checker does not check:

- The parts make up the whole netlist. The summary gives each candidate's
  cell count, and these must add up to the netlist's own count. This is
  compared by hand.
- The module proved for a unit is the one that its instance in the top uses.
  The script takes both from the same instance name.
- A unit's reference has the parameters that the top gives that instance.
  The script derives them from the build (*Tools*, section Unit by unit), and they are
  compared by hand with the parameter sets that the glue's reference lists
  for its boxes (``ref.v.boxes``).
- No value depends on itself within a cycle through a unit and the glue. The
  RTL has no combinational loop (``make elab``), and each part of the netlist
  computes the same function of its inputs and state as its RTL, so the
  netlist's parts put together have none either.
- The script copies each module of the netlist line by line and changes
  nothing but the module names of the glue's boxed instances.
- ``6_final_joined.v`` differs from ``6_final.v`` only in the top's
  connections of unit and part input pins that nothing inside their unit
  or part reads, and in the driver of unit outputs that nothing reads, as
  the printed joins and a ``diff`` show. Neither can change any other pin,
  so a statement about the joined netlist holds for ``6_final.v`` as well.

A unit is driven from free inputs, so its proof also covers inputs that the
top never gives. The argument is for proofs without a reset. With
``UNIT_EQ_RESET`` set, each proof holds only from the state after its reset,
and the join then also needs every part to see its reset asserted in the
same first cycle, which the scripts do not check.

To see that these jobs can fail, they were run on three deliberate test
faults. None of them is in a source or in a switch of the product.

.. list-table::
   :header-rows: 1

   * - Deliberate test fault
     - Job
     - Outcome
   * - One input of the atomics unit connected to the reset in the top, in a
       copy of a synthesized netlist
     - ``glue``
     - differs (exit 1)
   * - One AND gate of the dispatch unit made an OR gate, in a copy of a
       synthesized netlist
     - ``dispatch``
     - differs (exit 1)
   * - The ordering unit's module given as the dispatch unit's candidate
       (``-u dispatch=sp_ordering``)
     - ``dispatch``
     - refused for its ports (exit 3)

Synthesis and gate-level runs
-----------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - Synthesis of the large build, flat, at 2.6 ns against the slow corner, on the RTL before the present line-pipe order
     - 540,516 cells, 87,029 of them registers (101,339 um2). The layout estimate meets the clock with 98 ps to spare. Before any repair, with ideal clocks and fan-out wires, the worst endpoints are negative in twelve units (-370.8 ps in the prefetcher)
     - ``make synth``
   * - Gate-level runs of the synthesized netlist from unknown values (``target_lat4``, ``random`` with seed 1, and ``reset_mid`` with every output checked known after reset and the strict value checks), on this RTL
     - large build (543,690 cells) 3 of 3 passed, small build (365,305 cells) 3 of 3 passed
     - ``make gls``, ``make gls GLS_BUILD=small``
   * - Equivalence of each unit's own netlist, synthesized alone, with its RTL, large build, run on the RTL of release 1.0 and not since
     - all 13 units proved. The predictor needed a wall budget of 2,400 s and the store queue 7 GB
     - ``make unit-equiv``

