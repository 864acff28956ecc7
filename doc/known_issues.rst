Known issues
============

Every unit testbench in ``make test`` passes. The top-level cases listed below fail. The list
holds those cases, the missed or unmeasured targets, the features not built yet and the
weaknesses found by tests or by reading the design. Failing cases that do not fail CI are listed,
with their reasons, in ``dv/tests/known_issues.txt``.

Failing cases
-------------

* ``axi_errors_walk`` (seed 79): a FORK whose table walk read gets SLVERR on the first beat of
  a three-beat burst must complete with AXI_ERROR and leave every count as it was. Instead the
  page allocator's count assertion fires, about 50 cycles after the failed read, for pages that
  were never allocated, so the walk appears to use the data of the failed beat.
* ``status_order`` (seed 75): a FORK whose walk read of the second table line fails (SLVERR on
  the middle beat) while the first line takes a count past 255 completes with COUNT_OVERFLOW.
  The Interface specification gives AXI_ERROR when both happen in one command.
* ``reset_mid_units`` (seed 78): after the reset during SEQ_NEW decode and after the reset during
  a FREE walk, the serving step that follows (APPEND, FORK, TREE on the child, ACCEPT, FREE of
  the parent) goes wrong at its TREE. The TREE completes with OK, but no pool page written while
  it ran holds the expected rows of the shared partial page, ACCEPT then leaves a wrong K row at
  position 37, and ``DBG_PAGE_INFO`` reads count 0 for a page that the model holds at count 1.
  The same step passes after the other three resets of the case and in ``reset_mid_traffic``,
  and it fails in the same way with a 4-cycle reset. Tenant 4's SEQ_NEW, APPEND and FORK run
  beside the TREE and allocate from the same fresh pool. The fault has not been narrowed further,
  and a fault of the harness's page matching is not ruled out.

Features not built
------------------

* Spill and fill of job contexts are not built. A job of a fifth backlogged tenant waits until
  one of the four contexts is free, so a long job can delay other tenants' jobs without bound.
  The scheduler's spill ports and the save area are unused.
* For the same reason the fairness target (16 tenants at weights 1 to 4) and the start-latency
  target with all contexts busy have no test and no figure.

Failing case and missed target
------------------------------

* ``fork_latency_500``: FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R
  stalls takes 1,359 cycles at the ports alone, but 1,914 beside TREE jobs and APPENDs of three
  other tenants, against 1,500. The 128 beats of the parent table are read as two 64-beat bursts,
  and the memory interleaves their beats at random with those of up to 12 stream bursts, so the
  table arrives over several hundred cycles instead of about 140. One change was made and
  measured (two walk probes in flight, which took the FORK alone from 1,597 to 1,359 cycles).
  A second attempt was not made in time. Shorter table bursts or a read priority for walks in
  the read path would raise the walk's share of the R channel, and probing the cache before the
  table arrives would take the probes off the path, at the cost of a second line store. After
  the chain of FORK and FREE through 16 sequence numbers the FORK takes 1,365 cycles.

Targets not fully measured
--------------------------

* The read path alone reaches 85% of cycles with a read beat only when the memory returns the
  stream's bursts in order. With beats of all bursts interleaved it reaches 80% to 84%, and with
  whole bursts in random order 73% to 78%. The top-level case meets the target (87.2%) with the
  harness's memory model.

Weaknesses
----------

* A table line whose write-back failed stays in the cache's write-back buffer until FREE of its
  sequence. While all eight entries hold such lines, every table write that must evict a modified
  line fails its command with AXI_ERROR, whichever tenant issued it. One tenant that never frees
  a faulted sequence can therefore make other tenants' APPEND and TREE commands fail. The cache
  unit test and the Murphi model cover this state, but no top-level case fills the buffer with
  failed lines.
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.

Verification not done yet
-------------------------

* Failed spill writes and fill reads have no row in the table of failed transfers and no case,
  because spill and fill are not built. A failed FREE walk read and a failed ACCEPT row move
  have no top-level case, and the outcome of a failed FREE walk read is not specified.
* Resets land in the middle of a unit only as closely as fixed waits after the descriptor fetch
  allow. The harness prints the reads and writes outstanding at each reset, but it does not
  check that the walk, write-back or copy was in progress at that cycle.
* When two running TREEs share an ``out`` range, a write there is charged to neither, so the
  check that a failed TREE leaves ``out`` untouched does not cover that case.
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
* The saturation of scores is checked by the datapath testbench alone. The golden script and the
  top-level reference model do not apply the rule yet, and no top-level case has a product or
  score beyond the FP32 range.
* Several faults in one cycle are checked in the register testbench with driven event counts.
  The count that the ring front end forms has no test of its own, and no top-level case makes two
  faults meet in one cycle.
* ``ARRAY_CYCLES`` is checked at the ports of the register block and the QK array, but no
  top-level case reads it.
* The wrap of the event counters and of ``ARRAY_CYCLES`` from ``0xFFFF_FFFF`` to 0 is not
  simulated.
