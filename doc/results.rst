Measured results
================

Every figure below was printed by the make target named beside it, on the RTL with the macro
simulation models. Targets are the specification's. Nothing has been synthesized, placed or
routed as part of these runs.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Specification
     - Measured
     - Target that measured it
   * - Read-beat share, 64-row tree over an 8,192-token prefix, 500-cycle latency, 10% random
       R stalls
     - at least 85%
     - 87.2% of the cycles from doorbell to completion
     - ``make perf`` (case ``target_read_beats``)
   * - FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R stalls, at the
       ports (descriptor's last R beat to the completion's W beat)
     - at most 1,500 cycles
     - 1,359 cycles alone, 1,914 cycles beside TREE jobs and APPENDs of three other tenants
       (missed, see the known issues), 1,365 cycles after a FORK and FREE chain through 16
       sequence numbers, and not met by the other walk designs measured (see below)
     - ``make perf`` (case ``fork_latency_500``)
   * - FORK of a 32,768-token sequence at 20 to 60 cycles of memory latency
     - at most 1,500 cycles
     - 709 cycles at the ports with table write-backs outstanding, 816 cycles beside three
       APPENDs of the same tenant
     - ``make perf`` (case ``fork_timing``)
   * - Outputs within 2 BF16 ulps of float64
     - at least 99.9%
     - 99.9954% in the worst case (``dr6_many_tenants``), 100% in 19 of the 22 cases with
       outputs, worst single element 4.9 ulps
     - ``make test-top``
   * - Fairness, 16 tenants at weights 1 to 4
     - within 5% of the weight share per 200,000-cycle window
     - not measured, because spill and fill are not built
     - none
   * - Start of a newly backlogged tenant
     - within 2,500 cycles of its doorbell
     - not measured at the top level
     - none

FORK designs at 500 cycles of latency
-------------------------------------

Three designs of the table walk were measured with the cases of ``make perf``, run through the
top-level runner on 3 jobs. The first is the one in the design. The other two hold the stream to
9 read tags while a FORK or FREE walk reads its table and were reverted, because each made a
figure worse. A version with eight 16-beat table bursts was replaced before it was measured,
because only 7 tags are left while the stream is held, so its last burst would have waited for
one of the walk's own tags and a second memory latency. All three passed ``fork_timing``, ``fork_during_cow``, ``count_overflow``,
``wb_walk_merge``, ``slot_reuse``, ``target_read_beats``, ``serving_step`` and ``random_mix``.

.. list-table::
   :header-rows: 1

   * - Table walk
     - FORK alone
     - After the FORK and FREE chain
     - Beside three other tenants
     - ``fork_timing``
     - Read-beat share
   * - Two probes in flight, two 64-beat table bursts (in the design)
     - 1,359
     - 1,365
     - 1,914
     - 709, 816
     - 87.2%
   * - Stream held during table reads, four 32-beat table bursts
     - 1,431
     - 1,427
     - 1,901
     - 709, 818
     - 87.2%
   * - Stream held during table reads, two 64-beat table bursts
     - 1,359
     - 1,382
     - 1,960
     - 709, 816
     - 87.2%

FORK figures are cycles at the ports of case ``fork_latency_500`` (target at most 1,500). The
read-beat share is that of ``target_read_beats``, in which no walk runs.

Unit figures
------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Figure
     - Target that measured it
   * - Stream datapath
     - 64 cycles per group of 4 tokens at 64 query rows, no bubble over 30 groups, and
       at least 99.998% of outputs within 2 ulps
     - ``make test-datapath``
   * - exp2
     - at most 0.520 ulp over [-150, 0]
     - ``make test-fp_exp2``
   * - Reciprocal
     - at most 0.507 ulp over [1, 65536]
     - ``make test-fp_recip``
   * - Page allocator
     - 2,048 count increments in 516 cycles on four lanes
     - ``make test-page_alloc``
   * - Read path alone, 500-cycle latency, 10% R stalls
     - 89.7% to 90.2% with bursts returned in request order, 80.3% to 84.4% with beats of all
       bursts interleaved, 73.5% to 78.4% with whole bursts in random order (the last two
       printed, not asserted)
     - ``make test-rd_path``
   * - Scheduler, weights 1, 2 and 3 on three contexts
     - shares of 0.162 to 0.165, 0.330 to 0.332 and 0.504 to 0.508
     - ``make test-sched``
   * - Protocol models
     - page sharing 1,333,110 states, block-table cache 822,722 states (with failed
       write-backs), no error
     - ``make model``
   * - Planted faults
     - 18 of the 18 rows with a unit testbench killed
     - ``make mutants``
