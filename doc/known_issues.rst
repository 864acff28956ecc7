Known issues
============
Every unit testbench in ``make test`` passes, and every planted fault of the table is killed,
waived or proved equivalent. The top-level cases listed below fail. The list holds those cases,
the missed targets and the weaknesses found by tests or by reading the design. Failing cases that
do not fail CI are listed, with their reasons, in ``dv/tests/known_issues.txt``.

Failing cases
-------------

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
* ``sched_start_latency``: with four tenants' 64-row jobs in the four contexts, a fifth tenant's
  64-row job has its first array cycle 3,092 cycles after its doorbell against 2,500, in the last
  run of ``make test`` (``make test-top``). It was 3,344 before fills stopped reading the parent
  array, and 16,980 before the new job could take over a context being spilled. A trace of the
  AXI port in the run that measured 3,344, counted from the doorbell, shows where the time goes:

  .. list-table::
     :header-rows: 1

     * - Cycle
       - Event
     * - 33
       - Descriptor read. The TREE is seen in fetch and a victim is marked to drain.
     * - 642
       - The victim has drained. Its spill starts, the new job takes its context over and reads
         ``par`` and its 64 query rows (data in by about 1,750).
     * - 834 to 2,205
       - The spill writes 32 statistics beats and 1,024 accumulator beats. The last accumulator
         row is read at about 2,250, which ends the hold of the mask writes and the first page.
     * - 2,466
       - First read of the new job's first page, after its setup, reservation and jump.
     * - 3,344
       - First array cycle, 500 cycles of latency later and behind one page of another context.

  The spill's reads of 64 rows cannot end before about 1,250 cycles after it starts (64
  statistics rows at one every three cycles, then 1,008 beats written before the last row is
  taken), and the first page then needs its full read latency, so with the victim drained after
  about 600 cycles the start cannot come before about 2,400 even with the setup and reservation
  done early and no page ahead in the arrays. Two smaller steps were found but not built: end the
  mask-write hold after the spill's first phase (the mask rows are read there or not at all), so
  that setup and reservation finish before the hold ends, and load no page of another context
  in the few hundred cycles before the new job's first page. Meeting 2,500 with margin needs the
  arrays to hold the new job's first group until the spill has read each row, so that the first
  page's read latency overlaps the spill, or a context kept free while tenants outnumber
  contexts (design review R3-1). Before the context takeover the victim's drain took about 1,000
  cycles (3,688 cycles in all), and choosing the context whose last page is oldest brought it to
  about 600.
* ``sched_few_rows`` (design review R2-5): the two tenants with two query rows take up to 26.26%
  of the charged service against a weight share of 25%, a worst relative excess of 5.04% against
  5%, in the last run of ``make test`` (``make test-top``). No context is spilled, filled or taken over in this case. The excess
  follows from the service rule. A tenant takes part in the round only while its job has a page
  to issue, so the cycles from a job's last page to its next job's first page are service lost to
  its tenant. A traced run showed a 64-row tenant losing about 4,400 to 5,200 cycles at each job
  end (its last tickets, finalize and the setup of 64 query rows) and a two-row tenant about 2,400
  to 2,600, and the 64-row jobs are the shorter ones (36 pages against 65). A 100,000-cycle window
  with three job ends of each 64-row tenant and one of each two-row tenant then gives the two-row
  tenants about 26.3% (26.38% measured in that run). The figure moves with small shifts of timing,
  which change where the 64-row tenants' job ends fall against each other and against the windows.
  It was 4.5% on the design before the context takeover, 5.5% after it, 6.7% once the PV lanes
  took one cycle more, and 5.04% once fills stopped reading the parent array. Counting a job in setup as owed, or crediting its skipped visits, would
  change the service rule of the Interface specification, and a tenant's next TREE cannot be set up
  while its previous job finalizes, because a tenant has one job at a time. None of these was
  tried.
* ``sched_fairness``: the worst relative deviation over 20 windows of 200,000 cycles is 26.6%
  against 5% (tenant 14 at weight 3 got 5.51% of the array cycles against 7.5%), and the worst
  deviation 2.12 percentage points, in the last run of ``make test`` (``make test-top``). No
  tenant went without service in any window. Earlier designs gave 28.3% and 27.3%. The
  takeover and the visit that gives way in ``V_WAIT`` do not change it beyond the spread between
  runs. This is the miss that the design review predicted for the relative target (DR-13), and
  the arithmetic that limits it is as follows. With 16 tenants on four contexts at least 12 of
  every 16 visits need a fill, and the one loader runs one fill at a time, about 1,570 read
  beats and 2,000 cycles or more for a 64-row job at 500 cycles of latency. A round therefore
  takes about 35,000 cycles whatever the quantum, and a tenant's service in a window moves by one
  visit when a window edge shifts, which is about one round in 200,000 cycles, or 15% to 18% of
  its share, and more when a spill or a jump moves a visit across the edge. Visits of several
  pages with the deficit carried hide the fills behind the stream but lengthen the round by the
  same time, so the step per window grows. A visit order that alternates the direction of the
  round keeps the last four tenants of one round resident for the first visits of the next and
  saves at most 4 fills in 16, which leaves the step near 13%. Meeting 5% needs a round of about
  10,000 cycles, so fills three to four times faster than the read path gives the loader. Neither
  the alternating order nor a larger quantum was built and measured. The run stops at the missed
  target, so this case's drain, its last bit-for-bit comparisons, its golden scores and its
  final check were not run.

Failing cases of spill and fill
-------------------------------

These cases come from the design review of spill and fill and fail against the design as it
stands, both on the slow progress of row R3-2. ``review_start_latency`` (R3-1) passes since a new
job takes over a context as its spill starts.

* ``review_spill_six``: six 64-row jobs over 512-token prefixes at 200 to 300 cycles of latency
  make slow progress, and no TREE completes within the 300,000-cycle progress watchdog. It is not
  a deadlock. Run from a copy of the case with only the hang watchdog raised to 3,000,000 cycles,
  the design before the changes below completed all six TREEs with every output within 2 ulps,
  the first 319,190 cycles after the submissions and the last 362,007 cycles after them. With
  tenants outnumbering contexts, every context is spilled as soon as its visit ends, so nearly
  every one-page visit (256 read beats) waits for a fill of about 1,570 read beats, about 2,400
  cycles at this latency, and the six jobs advance together. Letting the fill that the round waits for
  past a pending TREE, and a victim taken last in round order, shortened this only a little (the
  first TREE 314,479 cycles after the submissions, the last 355,371), and the victim rule was not
  kept because with the context takeover the scheduler testbench saw an unexpected finalize. The case still fails
  with seeds 74, 77 and 80. A second form of that victim rule was then built on a branch: the
  victim is the context whose tenant's next visit lies furthest ahead in round order, the tenant
  of the ended visit counting as furthest, and the spill waits for that context to drain. The
  scheduler testbench passed with it (seed 1 in the simulator, seeds 1 to 3 in Verilator). With
  the hang watchdog raised, the first and last TREEs came 324,503 and 355,438 cycles after the
  submissions with seed 74 (335,991 and 369,074 without it) and 313,610 and 353,868 with seed 77
  (324,948 and 386,270), about 3.5% sooner and still past the watchdog. It was not merged,
  because its effect on ``sched_fairness`` and ``sched_few_rows`` was not measured. Fewer fills
  per page need a change of the visit logic, such as carrying a spilled tenant's deficit until
  its visit covers its fill, which the Spill and fill section does not allow as written and which
  was not built. See design review R3-2.
* ``review_par_changed_spilled`` runs the same six 64-row jobs on four contexts at 200 to 300
  cycles of latency, and fails on the same watchdog: no TREE completes within 300,000 cycles of
  the submissions. Its own point (R3-3) now holds. A fill rebuilds the masks from the job's copy
  of its parent array, so the parent array made malformed at cycle 76,523 is never read again
  and the job does not fail with MALFORMED_TREE. Run from a copy of the case with only the hang
  watchdog raised to 3,000,000 cycles, all six TREEs completed with OK, the changed job last at
  cycle 569,807, and 49,151 of the 49,152 output elements were within 2 ulps of the golden values
  (worst 2.30 ulps). The harness does not count fills per tenant, so how often that job was
  filled after the change was not measured.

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
  to the case, which is unchanged. The run did not read ``SPILL_COUNT``. The trace of
  ``review_spill_six`` shows where such cycles go, one fill of about 1,570 read beats for each
  one-page visit, with the loader busy all the time. ``spill_ten_tenants`` itself was not traced.

* A fill that is running when a new tenant's TREE arrives is not stopped. The new job's setup
  waits for it, up to about 2,000 cycles at 500 cycles of latency, which alone can exceed the
  2,500-cycle start-latency target.
* With more backlogged tenants than contexts a context is spilled at the end of every visit, so a
  job of a weight-1 tenant is spilled and filled once per page. Spill traffic (1,056 write beats
  per spill) has priority over output writes at the write port.

FORK beside other traffic
-------------------------

* ``fork_latency_500``: FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R
  stalls takes 1,359 cycles at the ports alone and 1,365 after the chain of FORK and FREE through
  16 sequence numbers, but 1,914 beside TREE jobs and APPENDs of three other tenants, against
  1,500 (``make perf``). The last run of ``make test``, on the design with the scheduler's and
  the walk's latest changes, measured 2,116 beside the other tenants. The 128 beats of the parent table are read as two 64-beat bursts, and the
  memory interleaves their beats at random with those of up to 12 stream bursts, so the table
  arrives over several hundred cycles instead of about 140. The count updates need the lines in
  table order at one line every four cycles, so a table that arrives late delays the whole walk.

  The page allocator's count responses now come a cycle later (see the Synthesis section). The
  case was run with its own seed on the design just before that change and after it, with
  ``bash dv/scripts/run_top.sh``. The FORK alone took 1,359 cycles in both runs, and 1,367 and
  1,357 after the chain. Beside the other tenants it took 2,003 cycles before and 2,236 after.
  That figure moved by about 200 cycles between earlier runs of one design as well, but a
  slowdown from the later count responses is not ruled out. Other seeds were not run.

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

* The read path alone, with consumers that are always ready, reaches 85% of cycles with a read
  beat at a fixed 500-cycle latency when bursts come back in order or interleaved (89.7% to
  90.4%). With whole bursts in random order it reaches 83.2% to 86.3%, and at 300 to 700 cycles of
  latency 80.6% to 85.4% (``make test-rd_path``). These orders are printed, not checked.

Synthesis
---------

``make synth`` meets 2.222 ns at the ASAP7 slow corner by the estimate of the layout. The worse
of the last two designs had 20 ps to spare, on the page allocator's splice path, which was then
shortened. The design as it stands has 306 ps to spare in three runs. Timed with ideal clocks,
every instance meets the clock but ``u_sched``, which misses by 83.4 ps (234.1 ps on the earlier
design) on paths from a job state flop of ``u_job``. Those paths belong to the scheduler and are
not changed here. These points remain.

* ``make synth`` needs about 8.3 GB of memory at its peak and took 6 to 16 minutes on three
  threads. Two earlier full-size runs were stopped for lack of memory on the shared machine, so
  run it where 10 GB are free.
* Synthesis aims at 92% of the period, which leaves about 178 ps of every path unused by the
  estimate. Without the aim, a build only just meets the estimate and then misses by up to 90 ps
  with ideal clocks (``yr_softmax`` alone, -90.0 ps into a maximum unit and -26.9 ps in an exp2
  pipeline). Layout has not confirmed either figure.
* The reorder buffer's command register delays every read by a cycle, which holds each tag a
  cycle longer. In ``target_read_beats`` the read beats fill 87.3% of the cycles against 87.4%
  without the register (the target is 85%). Freeing a tag when its last word is picked, before
  the word is delivered, would win the cycle back, but changes what ``stream_tags_o`` counts,
  and both the read path and the KV fetch testbenches failed on it. It was not kept.
* The design holds 302 RAM macros, 65 of them ``fakeram7_2048x39`` and 164
  ``fakeram7_64x256``. The deep macros cost 128,565 um\ :sup:`2` of macro area over the 520
  small tiles they replace, because only 12 or 16 of their 39 columns are used. A floorplan for
  the 302 macros has not been tried. The layout settings in ``syn/config.mk`` still list
  ``fakeram_512x8`` and not ``fakeram7_2048x39`` among the macros.
* ``make elab`` warns that a read of the page allocator's five-entry response FIFOs can pass the
  end of their storage, since a 3-bit pointer can name eight entries. The pointers wrap after the
  fifth entry, so the read never passes it. A FIFO of eight entries would silence the warning at
  the cost of about 470 flops, and was not tried.

Layout
------

* ``yr_qk_array`` (947,898 cells at full size by ``make synth-units``) and ``yr_pv_array``
  (1,661,646) are not laid out, nor is the whole ``yr_engine`` (3,117,895 cells even at the
  reduced sizes, by ``make synth-x-start``). The reduced size set does not change the arrays, and
  each of them is more than five times the largest layout made here (``yr_sched``, 174,794 cells
  after layout), so no attempt was made. The arrays are sized by the 128 dimensions and the four
  tokens of a group, which are tied to the row format (256-byte rows, 1,024-bit reorder words),
  so a reduced set for them needs changes to the read path and the arrays beyond a choice of
  package constants.
* ``yr_softmax`` and ``yr_kv_fetch`` are laid out at full size. The reduced set does not change
  the softmax and narrows only the page identifiers of the KV fetch, so neither has a reduced
  layout.
* The synthesized ``yr_engine`` at reduced sizes passes the reset check from unknown values
  (``make synth-x-start``), but it was not run on a top-level case. That check holds every data
  input at 0, so no transaction passes through the netlist. Building the C++ harness of the
  top-level cases on a netlist of 3.1 million cells was out of reach of the time and was not
  tried, and the harness and the reference model also take the product's sizes.
* Synthesis of the reduced ``yr_engine`` for ``make synth-x-start`` peaked at 10,659 MB and took
  1,029 s on three threads, above the 8.3 GB of the full-size runs, so run it where 11 GB are
  free.
* The reduced sizes keep every path of the three reduced units, but the wide selects over the
  sequences have three levels fewer (64 ways instead of 512), and page counts and identifiers are
  two bits narrower. The full-size depth of those paths is timed by synthesis only.
* The reduced build packs 14-bit page identifiers into block-table lines, so its memory format is
  not that of the interface. It serves layout and the unit testbenches, not a product build.
* At the BC corner the router's timer passes by the ``A`` to ``Y`` arcs of ``XNOR2x1``,
  ``XNOR2x2``, ``XOR2x1`` and ``XOR2x2`` in the platform's fast library, which the linked cells
  lack. Hold at BC may therefore
  not be timed through those arcs. This was not looked into further.
* On the design before the last merge, ``yr_sched`` grew from 116,402 cells by synthesis to
  174,794 after layout, mostly by 33,614 hold buffers, and ``yr_kv_write`` took 946. In
  ``yr_sched`` the worst endpoint during hold repair was first the ``valid_o`` flop of a job port and later bits of the wide output ports
  (``q_wr_o``, ``acc_wr_o``). The port clock follows the tree with one latency for both corners,
  while the tree differs by corner, and the router warns that port checks then read worse than
  they are. Some of these buffers may therefore guard against a pessimism of the constraints
  rather than of the design. How many was not measured, and timing each corner against its own
  latency was not tried.
* ``yr_fork_cow`` fails ``make pnr-unit PNR_TOP=yr_fork_cow`` on the design as merged, which
  is 664 cells smaller by synthesis than the one that passed. With the settings of
  ``syn/config.mk`` (25% utilization, 6 um halo) the macro placer put one register-file macro
  against the left die edge, and the router ended with 314 violations on M4, all along that
  macro's pin edge between signal nets and the power straps. Timing was met (+547.8 and +34.5 ps
  at WC, +1018.4 and +13.6 ps at BC), and the routed netlist passed the equivalence and reset
  checks. A second attempt with a 10 um halo placed the macros away from the edges and ended with
  21 violations (2 of them shorts) on M5, V4 and V5. Its final report then stopped because the
  extraction found four nets touching other nets' metal, so it gave no timing figures. The
  committed settings are those of the first attempt.
* ``yr_sched`` fails ``make pnr-unit PNR_TOP=yr_sched`` on the design as merged. Hold misses by
  20.7 ps at WC and is met by 0.7 ps at BC, while setup is met (+229.5 ps at WC). Hold repair
  found 19,144 failing endpoints, inserted 30,912 buffers in one step and 35,162 in a later one,
  and then stopped with violations left, so the unit grew from 115,980 cells by synthesis to
  206,283. The routed netlist passed the equivalence and reset checks. No second attempt was
  made. The pessimism of the single port-clock latency described above may account for part of
  this.
* Units with many port bits have dies sized by their pins, not by their cells (``yr_ring_fe`` at
  6% utilization, ``yr_regs`` at 10%). Their layouts say little about the wire lengths inside the
  block, where these ports are short nets to neighbouring units.

Run time of the checks
----------------------

* ``bash .ci/run`` took 33 minutes 17 seconds on this machine of eight cores in its last run,
  against the aim of 30 (32 minutes 10 seconds before eight top-level cases were added and the
  runner moved its stand-alone checks beside the engine build). Most of the run is simulation of
  the 95 top-level cases, 10,000 seconds on eight jobs after the engine build, and 96% of a
  case's time is spent in the generated model.
  Compiling the model at ``-O2`` instead of ``-O1`` cost more than the whole ``-O1`` build
  before it had finished, so it was dropped without a measure of its simulation speed.
  Verilator's own default (``-Os`` for the fast code and ``-O0`` for the slow code) was not
  tried.

Weaknesses
----------

* The block-table cache gives each tenant one write-back buffer entry, so a tenant has one table
  write-back open at a time. A second write of the tenant that must evict one of its modified
  lines waits for the first B (about one write latency), or until the walk ends while a FORK or
  FREE walks the sequence of that entry. Every miss of the cache, also another tenant's, waits
  behind it, because the cache keeps one miss at a time. Evictions of table lines are rare beside
  the stream, and no figure of ``make perf`` was measured with and without this rule.
* While a tenant holds a failed table line, its modified lines stay in the cache. A set full of
  them is of no use to other tenants, whose writes there go around the cache and whose reads
  there are not installed. Software is expected to free a faulted sequence soon. The cache unit
  test and the Murphi model cover this state, but no top-level case arranges it.
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* A command that fails at decode while another command on its sequence is finishing can report
  the sequence length from a few cycles before that command finished.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.
* A TREE job that aborts after a FREE of its READING sequence was dispatched, and before that FREE
  completes, leaves its draft pages to the FREE. If the FREE's table read fails, the sequence
  keeps the draft pages in its table and S keeps the failed TREE's node count, as the Interface
  specification states, until a later FREE. A TREE that fails is otherwise left with S = 0.
  Because a failed FREE of a READING sequence now waits for the job to retire, this also happens
  when the FREE failed before the job aborted. The job could wait until the FREE has decided its
  walk and release its own draft pages when the walk fails, but that has not been built.
  ``free_walk_tree_abort`` shows this outcome at the ports, with the walk's failure before the
  job's and with both about together, and the reference model follows it.

Verification not done yet
-------------------------

* No testbench checks the access class that the engine names for each read and write client, or
  that the scheduler's loader marks a new job's setup reads urgent and its fill reads SAVE. The
  read path, KV fetch and write port testbenches drive classes of their own and check only that
  each burst carries the attributes of its request's class. The top-level checks of the
  attributes have not been written yet.
* The reference model follows a TREE that aborts while FREE of its READING sequence is pending
  only when that FREE's descriptor was read before the job aborted. A FREE still waiting for a
  BUSY sequence at that time would find S = 0, and the model would report the draft pages as
  kept. No case arranges that order.
* No case moves ``SAVE_BASE`` between two spills of one job. The Spill and fill section requires
  software to leave it unchanged until the TREE completes and states no outcome otherwise, not
  even that other tenants are unaffected, so there is nothing to check.
* No case makes sure that a job is spilled before its first page, whose fill reads only ``q``.
  Such spills write nothing and are seen only as ``SPILL_COUNT`` moving beyond the statistics
  writes seen at the port. In ``spill_fill_errors`` 57 spills were counted and 55 statistics
  writes seen, so two spills wrote nothing, but which jobs they were is not visible.
* After a failed ACCEPT the reference model keeps the draft rows it knows, where the Interface
  specification calls them undefined. A case that accepts a path again before a new TREE would
  therefore report rows that differ from the model. ``axi_errors_accept`` drops the draft rows
  with an ACCEPT of the empty path after each failure.

* Resets land in the middle of a unit only as closely as fixed waits after the descriptor fetch
  allow. The harness prints the reads and writes outstanding at each reset, but it does not
  check that the walk, write-back or copy was in progress at that cycle.
* ``free_during_tree`` checks the counts 2,000 cycles after the FREE is fetched, because its
  table walk alone takes one read at 400 to 500 cycles of latency. The check came 500 cycles after
  the fetch before, which passed only while the walk's table read was issued at once, and failed
  once the stream held more read tags.
* When two running TREEs share an ``out`` range, a write there is charged to neither, so the
  check that a failed TREE leaves ``out`` untouched does not cover that case.
* ``make formal`` proves the properties of the AXI write port, the tree-mask generator, the
  completion writer, the ring front end's completion room, the KV write mover and the page
  allocator's charges without a bound, and those of the reorder buffer only to a depth of 14
  cycles (the Formal proofs section of the Top-level verification document). The page allocator's free
  lists and reference counts, the scheduler and the block-table cache have no proof.
* Line and branch coverage, formal proofs and layout have not been run on the whole design. The
  synthesized netlist has not been proved equal to the RTL, has not been simulated, and its hold
  times have not been checked, because synthesis does not time hold.
* A job that fails while it is spilled (a draft-row write that fails before its fill) is not
  arranged for certain by any top-level case, because the engine chooses the scratch pages and
  the moment of the spill. ``spill_mix_draft_failure`` fails a lone job's first draft-row write
  with a late response while four more jobs arrive, but with seed 89 that job was not left
  unfilled (two spills and two fills were counted), so the rule that such a job is not filled
  again was not exercised.
* The Murphi models were cut to 3 pages and a count limit of 2 to stay within five minutes, as
  the Protocol models document describes.
* Several faults in one cycle are checked in the register testbench with driven event counts.
  The count that the ring front end forms has no test of its own, and no top-level case makes two
  faults meet in one cycle.
* ``ARRAY_CYCLES`` is checked exactly at the top level only by the ``spill_mix_*`` cases, with
  ``tally expect``. For a failed TREE the check is only a range from 0 to the full job, because
  the specification does not say how many pages an aborted job has issued.
* ``SPILL_COUNT`` is checked from below only. A spill of a job that has issued no page writes
  nothing, so the port cannot show it, and the count may be higher than the spills seen.
* The wrap of the event counters and of ``ARRAY_CYCLES`` from ``0xFFFF_FFFF`` to 0 is not
  simulated.
* The register driver overlaps a read with a write only when both are presented in the same
  cycle (``port pair`` in ``lite_under_traffic``). A read that starts while an earlier write
  waits for its response, or the other way round, is not arranged.
* ``port counters`` accepts a counter reading that leaves out events issued in the last two
  cycles before the read could have started, because the harness does not see the cycle of the
  AR handshake. ``FAULT_COUNT`` is read only at the end of a case.
* ``RREADY`` and ``BREADY`` are held high by the engine, so the memory can delay R beats and B
  responses but cannot see them refused. A ``DBG_PAGE`` write while the previous read is not
  done is not arranged by any case.
