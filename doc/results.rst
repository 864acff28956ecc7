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
     - 87.5% of the cycles from doorbell to completion with the beats of due bursts
       interleaved, 87.9% with whole bursts in order. A stream limit of 14 tags while the other
       read clients were quiet gave 87.2% and 87.9%, and was removed (see Read path, Throughput)
     - ``make perf`` (cases ``target_read_beats``, ``read_share_fixed_500``)
   * - The same tree at 300 to 700 cycles of latency, 10% random R stalls
     - at least 85%
     - 85.5% with whole bursts in the order they fall due. 79.3% with the beats of due bursts
       interleaved, which misses the target (see Known issues). The removed 14-tag limit gave
       86.0% and 81.1%
     - ``make perf`` (cases ``read_share_spread_bursts``, ``read_share_spread_beats``)
   * - FORK of a 32,768-token sequence
     - at most 1,500 cycles
     - 789 cycles with table write-backs outstanding, 965 cycles beside three APPENDs of the same
       tenant, each from doorbell to completion at 20 to 60 cycles of memory latency. Not
       measured at 500 cycles of latency.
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
   * - Read path alone, 10% R stalls
     - At 500 cycles of latency, 89.7% to 90.1% with bursts returned in request order, 89.8% to
       90.4% with beats of all due bursts interleaved, 83.2% to 86.3% with whole bursts in random
       order. At 300 to 700 cycles, 80.6% to 84.3% interleaved and 81.3% to 85.4% with whole
       bursts in random order (the last three printed, not asserted)
     - ``make test-rd_path``
   * - Scheduler, weights 1, 2 and 3 on three contexts
     - shares of 0.162 to 0.165, 0.330 to 0.332 and 0.504 to 0.508
     - ``make test-sched``
   * - Protocol models
     - page sharing 1,333,110 states, block-table cache 521,632 states, no error
     - ``make model``
   * - Planted faults
     - 18 of the 18 rows with a unit testbench killed
     - ``make mutants``
