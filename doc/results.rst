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
     - worst relative deviation 27.3% (tenant 14 at weight 3, 5.45% of the array cycles against
       7.5%), worst deviation 2.05 percentage points, no tenant without service in any of the 20
       windows. Missed, see the known issues
     - ``make perf`` (case ``sched_fairness``)
   * - Start of a newly backlogged tenant, all four contexts busy, 500-cycle latency, 10% R
       stalls
     - within 2,500 cycles of its doorbell
     - 16,496 cycles (upper bound, polled every 8 cycles or less). A busy context is spilled for
       the tenant, but the start is still late. Missed, see the known issues
     - ``make perf`` (case ``sched_start_latency``)

Scheduler shares
----------------

These cases check a share against the weight share in every 100,000-cycle window stepped by
10,000 cycles. The share is of array-busy cycles, and for jobs of two query rows of charged
service (array cycles times 64 / 2).

.. list-table::
   :header-rows: 1

   * - Case
     - Figure
     - Target that measured it
   * - ``sched_short_jobs`` (DR-7), four tenants at weight 1, one of them with short jobs
     - the short-job tenant takes 15.0% to 17.6% of the array cycles against a weight share of
       25%, the others 26.8% to 28.6%
     - ``make test-top``
   * - ``sched_few_rows`` (R2-5), two tenants with two query rows beside two with 64
     - the few-row tenants take 25.4% to 26.2% of the charged service against 25%, worst
       relative excess 4.7% against 5%
     - ``make test-top``
   * - ``sched_blocked_rings`` (R2-4), 64-row tree over 8,192 tokens beside three blocked rings
     - read beats in 86.5% of the cycles against 85%
     - ``make test-top``

The first two were run on the design before the change that starts a spill at a new tenant's
doorbell, and the third before spill and fill and ``ARRAY_CYCLES`` were merged. None of the three
spills a context.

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
     - page sharing 1,333,110 states, block-table cache 521,632 states, no error
     - ``make model``
   * - Planted faults
     - 18 of the 18 rows with a unit testbench killed
     - ``make mutants``
