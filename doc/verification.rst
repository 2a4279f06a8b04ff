Verification
============

The LSU is checked at the top by one testbench that drives every port of
``sp_lsu``, and the hardest units have testbenches of their own. Expected
values always come from a model written from the interface specification,
never from the design. Everything runs in Verilator with assertions on, from a
random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``).
``make test`` runs the whole suite on all four builds.

Top-level testbench
-------------------

The testbench in ``dv/tb`` has four parts.

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - Core model (``tb_core``)
     - Dispatches up to four micro-ops a cycle within the credits, issues load and store-address operands and store data with random delays and in random order on every pipe, retires in order through the retire pointer at the earliest cycle the interface allows in most cycles, flushes at random ages, answers every violation with a flush, replays flushed work, and skips a faulting op the way a trap handler would.
   * - Walker model (``tb_walker``)
     - Sv39 page tables with 4 KiB, 2 MiB and 1 GiB pages, invalid and permission-faulting PTEs and access faults, random latency and back-pressure.
   * - L2 model (``tb_l2``)
     - A MESI home with memory, per-line serialization, CompAck, PutM and PutAck, random latency and back-pressure on every channel it drives or receives. It grants S at random, as if another node shared the line, so that upgrades happen. It checks every message against the protocol.
   * - Reference model (``dv/model``, C over DPI-C)
     - Gives each load's legal value per byte in program order for one core, and the expected fault for each access. It keeps a per-core log of events so that a multi-core checker can sit beside it later.

Every load is checked at retirement against the reference model, and every
fault against the model's expected cause and address. The testbench also
checks that each issued load writes back exactly once and each store completes
exactly once, and that nothing writes back or completes for a flushed op after
the flush cycle. At the end of each test it waits for the stores to drain and
reads every touched byte back through the LSU, which catches a lost or
duplicated store. A watchdog fails the test when no micro-op retires for
20,000 cycles.

Tests
-----

Each top-level test runs on the large, small, min and max builds, as
``top_<test>_<build>``, except where the table names the builds. Random tests
carry their seed in the name.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random``, ``random_xlate``, ``random_hot``
     - Random mixes of sizes, alignments, line and page crossings, aliasing, flushes, misses and evictions, without and with translation, and on a few hot lines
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
   * - ``backpressure``
     - Back-pressure on every channel
   * - ``split_fault``
     - Page faults on either half of a split access
   * - ``cold_miss``, ``merge_miss``, ``evict_wb``, ``upgrade``, ``fb_exhaust``
     - Cold misses, secondary-miss merges, evictions with write-back, upgrades from S while misses fill the same set, fill-buffer exhaustion and back-to-back fills
   * - ``wc_coalesce``, ``bank_drain``
     - Write-combine coalescing, and stores draining under continuous loads to the same bank
   * - ``tlbi_walk``
     - A TLB invalidation accepted while a walk is in flight, then accesses to the page
   * - ``late_sta_head`` (min and small builds)
     - A store at the store queue head resolving its address after a younger load to the same bytes read the cache, at every queue position with both wrap values
   * - ``miss_sleep`` (min and large builds)
     - Hits on one pipe while a load waits 400 cycles for its fill. The pipe's issue ready may be low in at most 4 of 300 cycles, because a missing load sleeps until its fill instead of replaying.
   * - ``target_lat4``, ``target_lat5``, ``target_throughput``
     - The measured targets (below)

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
     - Hits and data, victims, pins, drain merges, bank conflicts, hot banks, the line-pipe hazards of the review, reset in mid-traffic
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
     - Not built yet: it needs the dependence predictor

Planted faults
--------------

``dv/mutants`` holds the one-line faults of the mutation check, each applied
to a copy of the RTL and run against the test named in its row. The table,
the draw and the run are described in ``dv/mutants/README.rst``.

Not covered yet
---------------

The snoop path, the ordering unit, the dependence predictor and the atomics
are not built, so the litmus tests, the multi-core axiomatic checker, the
Spike replays, the snoop corner case and the flush against a
store-conditional are not in the suite. Line and branch coverage, the formal
proofs in CI and the mutation run of the later units come with them.
