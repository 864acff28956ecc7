Known issues
============

Every unit testbench in ``make test`` passes, and so did every top-level case of the last full
run but one. Three cases added by the review of spill and fill, run on their own, fail as well.
The list below holds the failing cases, the missed or unmeasured targets, the features not built
yet and the weaknesses found by tests or by reading the design. Failing cases that do not fail CI are listed,
with their reasons, in ``dv/tests/known_issues.txt``.

Failing case
------------

* ``table_fault``: when the write-back of a table line fails, the line is lost, and a later FREE
  of that sequence walks the old table in memory. It then decrements pages that the sequence no
  longer references, which the allocator's count assertion reports. This corrupts page counts
  on an error path. The fix is to let FREE of a sequence with a table fault release the sequence
  and its slot without walking the table, leaving its pages charged, and to state that in the
  specification.

Failing cases of spill and fill
-------------------------------

These cases come from the design review of spill and fill (rows R3-1 to R3-3) and fail against
the design as it stands.

* ``review_start_latency``: a tenant whose TREE arrives while four 64-row jobs stream at 500
  cycles of latency gets no spill. Its job waits for one of the four to retire, so its first array
  cycle comes tens of thousands of cycles after the doorbell, against 2,500. The same one-node TREE
  with a context free starts in time.
* ``review_spill_six``: six 64-row jobs over 512-token prefixes at 200 to 300 cycles of latency
  hang, and no TREE completes. The cause is not yet traced.
* ``review_par_changed_spilled``: a parent array made malformed while its job is spilled fails the
  job with MALFORMED_TREE at the next fill, after its copy of a shared partial page is committed,
  which the TREE attention section rules out.

Spill and fill
--------------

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
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.

Verification not done yet
-------------------------

* The 12 planted faults whose catching test is the top-level suite (front end, walk engine,
  completion unit, count-lane sharing) are not run in CI, and the table has no rows in the
  scheduler, KV write unit, block-table cache, page allocator or datapath, which landed after
  the draw.
* Design review cases without a covering test: DR-7, DR-13, R2-4 and R2-5 (see the design
  review table).
* Line and branch coverage, formal proofs, synthesis and layout have not been run on the whole
  design. Unit-level synthesis estimates were taken by hand and are not part of the project.
* The Murphi models were cut to 3 pages and a count limit of 2 to stay within five minutes, as
  the Protocol models document describes.
* ``make test`` takes longer than ten minutes, mostly the Verilator build of the whole design.
* The saturation of scores is checked by the datapath testbench alone. The golden script and the
  top-level reference model do not apply the rule yet, and no top-level case has a product or
  score beyond the FP32 range.
* Several faults in one cycle are checked in the register testbench with driven event counts.
  The count that the ring front end forms has no test of its own, and no top-level case makes two
  faults meet in one cycle.
* ``ARRAY_CYCLES`` is checked at the ports of the register block and the QK array. At the top
  level only ``review_start_latency`` reads it, for a job of one array-busy cycle.
* The wrap of the event counters and of ``ARRAY_CYCLES`` from ``0xFFFF_FFFF`` to 0 is not
  simulated.
