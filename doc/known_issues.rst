Known issues
============

Every unit testbench in ``make test`` passes, and every top-level case but two. The list below
holds those failing cases, the missed or unmeasured targets, the features not built yet and the
weaknesses found by tests or by reading the design. Failing cases that do not fail CI are listed,
with their reasons, in ``dv/tests/known_issues.txt``.

Failing cases
-------------

* ``table_fault``: when the write-back of a table line fails, the line is lost, and a later FREE
  of that sequence walks the old table in memory. It then decrements pages that the sequence no
  longer references, which the allocator's count assertion reports. This corrupts page counts
  on an error path. The fix is to let FREE of a sequence with a table fault release the sequence
  and its slot without walking the table, leaving its pages charged, and to state that in the
  specification.
* ``read_share_spread_beats``: the 64-row tree over an 8,192-token prefix reaches a read beat in
  79.3% of its cycles, below the 85% target, when the memory takes 300 to 700 cycles and
  interleaves the beats of every due burst (``make perf``). The same tree reaches 87.5% and 87.9%
  at a fixed 500-cycle latency and 85.5% at 300 to 700 cycles with whole bursts. Under interleaving
  each burst arrives over several hundred cycles, and the stream's words are delivered in request
  order. A burst that has arrived therefore waits for older ones, and because the arrays take a
  group of four tokens in the time the port needs to read it, the buffer drains its backlog only
  slowly. Its tags stay held meanwhile, so the 12 stream tags no longer cover the latency, and the
  memory is left with no due burst to return. Pacing the stream's grants (now built) lifted the
  read path alone at a fixed latency with interleaved beats from 80% to 84% to about 90%, but left
  this case where it was (79.6% before). Taking the groups of a page in the order their data
  completes is not expected to help, because the four bursts of a page arrive together under
  interleaving and the arrays take the pages of a job one at a time. Letting the stream hold 14
  tags while the other read clients were quiet reached 81.1% here, the best figure so far, but
  lowered the fixed-latency case with interleaved beats from 87.5% to 87.2%, so it was removed.
  With more bursts in flight, more are interleaved at once and each arrives more slowly. A tag
  was then held for about 1,100 cycles instead of 970, and a straight-line estimate from the two
  points needs about 22 stream tags for 85%, more than the 16 IDs of the port. Meeting the target
  here needs the arrays to take groups of different pages in any order, which changes the page
  tickets of the scheduler.

Features not built
------------------

* Spill and fill of job contexts are not built. A job of a fifth backlogged tenant waits until
  one of the four contexts is free, so a long job can delay other tenants' jobs without bound.
  The scheduler's spill ports and the save area are unused.
* For the same reason the fairness target (16 tenants at weights 1 to 4) and the start-latency
  target with all contexts busy have no test and no figure.

Targets not fully measured
--------------------------

* FORK of 32,768 tokens is measured at 20 to 60 cycles of memory latency only. At 500 cycles the
  reads of the table and the final write responses alone take about 1,000 cycles, so the
  1,500-cycle figure is open there.
* The read path alone, with consumers that are always ready, reaches 85% of cycles with a read
  beat at a fixed 500-cycle latency when bursts come back in order or interleaved (89.7% to
  90.4%). With whole bursts in random order it reaches 83.2% to 86.3%, and at 300 to 700 cycles of
  latency 80.6% to 85.4% (``make test-rd_path``). These orders are printed, not checked.

Weaknesses
----------

* If the cache refill read fails during the undo of an APPEND or the release of draft pages, the
  KV write unit cannot find that page and leaves it charged until reset.
* Two ring faults in the same cycle raise ``FAULT_COUNT`` by one.
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* A score that overflows FP32 propagates infinity or NaN into the rows that see that token.
* The AXI4-Lite protection bits are not checked. Isolation of the doorbell pages relies on the
  interconnect.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.

Verification not done yet
-------------------------

* The 12 planted faults whose catching test is the top-level suite (front end, walk engine,
  completion unit, count-lane sharing) are not run in CI, and the table has no rows in the
  scheduler, KV write unit, block-table cache, page allocator or datapath, which landed after
  the draw.
* Design review cases without a covering test: DR-7, DR-12, DR-13, R2-4 and R2-5 (see the design
  review table).
* Line and branch coverage, formal proofs, synthesis and layout have not been run on the whole
  design. Unit-level synthesis estimates were taken by hand and are not part of the project.
* The Murphi models were cut to 3 pages and a count limit of 2 to stay within five minutes, as
  the Protocol models document describes.
* ``make test`` takes longer than ten minutes, mostly the Verilator build of the whole design.
