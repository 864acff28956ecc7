Known issues
============

Every unit testbench in ``make test`` passes. The top-level cases listed below fail, and so do
the missed targets, the features not built yet and the weaknesses found by tests or by reading
the design. Failing cases that do not fail CI are listed, with their reasons, in
``dv/tests/known_issues.txt``.

Failing cases
-------------

* ``table_fault``: when the write-back of a table line fails, the line is lost, and a later FREE
  of that sequence walks the old table in memory. It then decrements pages that the sequence no
  longer references, which the allocator's count assertion reports. This corrupts page counts
  on an error path. The fix is to let FREE of a sequence with a table fault release the sequence
  and its slot without walking the table, leaving its pages charged, and to state that in the
  specification.
* ``sched_start_latency``: with four tenants' 64-row jobs in the four contexts, a fifth tenant's
  first array cycle comes 16,496 cycles after its doorbell against 2,500. A context is now
  spilled for it (before, none was, and it waited 104,535 cycles for a job to retire), but where
  the remaining time goes has not been traced. Reading ``yr_sched_issue`` shows one candidate: a
  visit that waits in ``V_WAIT`` for a spilled tenant's fill does not give way to a newly
  backlogged tenant, so the new job's first page can wait for a spill and a fill of another job.
  Whether this is where the time goes has not been checked by a run.
* ``sched_fairness``: the worst relative deviation over 20 windows of 200,000 cycles is 27.3%
  against 5% (tenant 14 at weight 3 got 5.45% of the array cycles against 7.5%), and the worst
  deviation 2.05 percentage points. No tenant went without service in any window. This is the
  miss that the design review predicted for the relative target (DR-13). With 16 tenants on four
  contexts nearly every visit costs a spill and a fill, about 1,568 read beats for one 64-row
  page of 256, so a window holds only a few rounds and one page more or less is a large part of
  a small share. The run stops at the missed target, so this case's drain, its last bit-for-bit
  comparisons, its golden scores and its final check were not run.

Spill and fill
--------------

* ``spill_ten_tenants`` fails on the 300,000-cycle progress watchdog, and this is slow progress
  rather than a livelock. Run from a copy of the case with only the hang watchdog raised to
  3,000,000 cycles, the ten TREEs (272 pages in all) are submitted at cycle 75,184, the first ends
  at cycle 496,350 and the last at 632,681, and every output is within 2 ulps of the golden
  values. That is about 2,050 cycles a page, a spill and a fill per one-page visit of a weight-1
  tenant, and because all ten jobs advance together the first one ends only near the end of the
  run. The case as written is therefore too long for the default watchdog. It needs either a
  longer hang watchdog, as ``sched_start_latency`` has, or shorter jobs, and that choice belongs
  to the case, which is unchanged. The run did not read ``SPILL_COUNT``.

* The fairness target (16 tenants at weights 1 to 4, every tenant within 5% of its weight share
  over every 200,000-cycle window) and the start-latency target with all four contexts busy have
  no measured figure from the scheduler's own tests. The arithmetic in the Scheduler document
  (Spill and fill, Budget) shows that with 16 backlogged tenants every visit needs a fill of about
  1,570 read beats, a window holds about 5.7 rounds, and one visit of a weight-1 tenant is then
  about 18% of its share, so the relative target is not expected to hold per window.
* A fill that is running when a new tenant's TREE arrives is not stopped. The new job's setup
  waits for it, up to about 2,000 cycles at 500 cycles of latency, which alone can exceed the
  2,500-cycle start-latency target.
* With more backlogged tenants than contexts a context is spilled at the end of every visit, so a
  job of a weight-1 tenant is spilled and filled once per page. Spill traffic (1,056 write beats
  per spill) has priority over output writes at the write port.
* The ancestor masks are rebuilt from ``par`` at every fill rather than saved, so ``par``, like
  ``q``, must stay unchanged until the TREE completes. A changed ``par`` that no longer validates
  fails the job with MALFORMED_TREE late, after its draft rows are written.

Targets not fully measured
--------------------------

* FORK of 32,768 tokens is measured at 20 to 60 cycles of memory latency only. At 500 cycles the
  reads of the table and the final write responses alone take about 1,000 cycles, so the
  1,500-cycle figure is open there.
* The read path alone reaches 85% of cycles with a read beat only when the memory returns the
  stream's bursts in order. With beats of all bursts interleaved it reaches 80% to 84%, and with
  whole bursts in random order 73% to 78%. The top-level case meets the target (87.2%) with the
  harness's memory model.

Weaknesses
----------

* If the cache refill read fails during the undo of an APPEND or the release of draft pages, the
  KV write unit cannot find that page and leaves it charged until reset.
* Two ring faults in the same cycle raise ``FAULT_COUNT`` by one.
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* A score that overflows FP32 propagates infinity or NaN into the rows that see that token.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.

Verification not done yet
-------------------------

* The 12 planted faults whose catching test is the top-level suite (front end, walk engine,
  completion unit, count-lane sharing) are not run in CI, and the table has no rows in the
  scheduler, KV write unit, block-table cache, page allocator or datapath, which landed after
  the draw.
* A job that fails while it is spilled (a draft-row write that fails before its fill) is not
  arranged by any top-level case, because the engine chooses the scratch pages.
* ``sched_short_jobs``, ``sched_few_rows`` and ``sched_blocked_rings`` were last run on designs
  from before the latest scheduler change (see the Measured results document).
* Line and branch coverage, formal proofs, synthesis and layout have not been run on the whole
  design. Unit-level synthesis estimates were taken by hand and are not part of the project.
* The Murphi models were cut to 3 pages and a count limit of 2 to stay within five minutes, as
  the Protocol models document describes.
* ``make test`` takes longer than ten minutes, mostly the Verilator build of the whole design.
