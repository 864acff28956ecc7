Known issues
============

Every unit testbench in ``make test`` passes. Every top-level case that was run passes except
``fork_latency_500``. The list below holds that failing case, the missed or unmeasured targets, the features not built yet and the
weaknesses found by tests or by reading the design. Failing cases that do not fail CI are listed,
with their reasons, in ``dv/tests/known_issues.txt``.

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
  stalls takes 1,359 cycles at the ports alone and 1,365 after the chain of FORK and FREE through
  16 sequence numbers, but 1,914 beside TREE jobs and APPENDs of three other tenants, against
  1,500 (``make perf``). The 128 beats of the parent table are read as two 64-beat bursts, and the
  memory interleaves their beats at random with those of up to 12 stream bursts, so the table
  arrives over several hundred cycles instead of about 140. The count updates need the lines in
  table order at one line every four cycles, so a table that arrives late delays the whole walk.

  Three changes were measured. Two walk probes in flight took the FORK alone from 1,597 to 1,359
  cycles and were kept. Holding the stream to 9 read tags while a walk reads its table, with the
  table read as four 32-beat bursts, gave 1,901 cycles beside the other tenants but 1,431 alone
  and 1,427 after the chain, because the memory also interleaves the walk's own bursts and the
  first lines arrive later. The same hold with two 64-beat bursts gave 1,359 alone, 1,382 after
  the chain and 1,960 beside the other tenants. Both were reverted (see Measured results). A read
  priority for walk bursts in the read path, or probing the cache before the table arrives, which
  takes a second line store, has not been tried.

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
