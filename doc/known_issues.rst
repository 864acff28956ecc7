Known issues
============
Every unit testbench in ``make test`` passes. Every planted fault of the table is killed, waived
or proved equivalent in the last run of ``bash .ci/run`` (see the Mutation testing document).
Sixteen top-level cases fail. They are listed, with their reasons, in
``dv/tests/known_issues.txt`` and do not fail CI. This document gives those cases, the missed targets and the weaknesses found by tests or by
reading the design.

Failing cases
-------------

``random_errors`` (seed 3011), in which a SEQ_NEW completed OK ahead of the FREE of its sequence
queued before it, passes now that every unit hands a command's completion to the completion unit
before it unlocks or releases anything the command holds (Interface specification, Sequence locks
and ordering).

Two cases show a fault of the same order on the design before that change. They have not
been run on the design as it is.

* ``order_free_seq_new_busy``: a FREE waits for the write response of its sequence's evicted
  table line, which the case holds, and a SEQ_NEW of the same number and table slot waits behind
  it. The AW channel is blocked as another tenant's TREE finishes, and the held response is
  then released. The FREE completes OK at cycle 9,592 and the SEQ_NEW completes
  MALFORMED_COMMAND at cycle 9,593, where the model expects OK. The SEQ_NEW left its wait on the
  unlocked sequence and was checked again while the slot was still held, so the FREE released
  its sequence before its completion and its slot. The cause was not traced in the design.
  ``order_free_seq_new`` shows the same outcome with no response held, in its last FREE and
  SEQ_NEW (cycles 13,848 and 13,850).

Two faults of the design found by the cases of failed TREEs are fixed, and their cases pass.
``tree_fail_next``, an ACCEPT behind a TREE that fails as MALFORMED_TREE, completed before the
TREE, as ``format_limits`` and ``status_order`` did, until a failed setup waited for its first
page before it unlocked its sequence. The random seeds that showed that fault (``random_mix`` at
1004 and 1006, ``random_stress`` at 2001 and 2004) pass on the design as it is, in one run each
with ``bash dv/scripts/run_top.sh``. ``tree_checks_first`` holds back a TREE's parent array while
the first prefix read of its first page fails. The TREE completed with AXI_ERROR where the order
of checks gives MALFORMED_TREE, QUOTA_EXCEEDED or POOL_EMPTY, because the page's failure came
while the failed job waited for that page and was taken as its first failure. The job now keeps
the status of its failed setup or reservation (Scheduler document).

In the last run of ``bash .ci/run`` ``sched_start_latency`` measured 2,892, 2,040 and 2,044
cycles and ``sched_two_newcomers`` 2,766 and 7,569 cycles against 2,500. With the spill queue,
the stream's cap and the fill's pause (Start of new tenants, below) they measure 2,876, 2,016 and
4,548, and 2,322 and 5,981. The other figures given below for these two cases are from the
earlier runs.

``sched_fill_newcomer`` rings a new tenant's doorbell at a fill's first save-area read, with six
tenants backlogged on the four contexts at 500 cycles of latency. Its new tenant starts 4,704
cycles after the doorbell against 2,500, and every output is within 2 ulps. The new job's setup
waits in ``J_CTX`` until the fill has read everything, because the loader runs one setup or fill at
a time and a running fill is never given up. A second setup engine beside the fill, with the read
words routed in request order, would remove that wait.

With every unit handing over its completion first, ``bash dv/scripts/run_top.sh`` measured
3,096, 2,100 and 4,428 cycles for ``sched_start_latency`` and 2,994 and 7,417 cycles for
``sched_two_newcomers``, where the design before that change gave 2,892, 2,040 and 2,044 and
2,766 and 7,569 in the same runner. With the job table's old order put back, and the walk engine
and KV write unit left in the new one, ``sched_start_latency`` gave 3,096, 2,048 and 4,396, so
the job table is not the cause. The newcomers' own path does not pass through the changed logic,
and the shift of earlier completions may have moved the stream's phase at their doorbells, but
the cause is not traced.

``read_share_spread_beats``, ``sched_start_latency`` and ``sched_fairness`` are described below,
and the seven companions of ``sched_fairness`` at other settings of ``STINT`` and ``QUANTUM``
with that case. ``sched_two_newcomers`` and ``review_blocked_newcomers`` are described under
Cases of the scheduler change, and ``fork_latency_500`` under FORK beside other traffic.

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
* ``sched_start_latency``: with four tenants' 64-row jobs in the four contexts, the first of three
  newcomers (a 64-row job) has its first array cycle 3,024 cycles after its doorbell against
  2,500. The second and third start after 2,116 and 2,036 cycles. The run was made with ``bash
  dv/scripts/run_top.sh`` on the design that loads the first page at the claim. The last run of
  ``make test`` before this design measured 3,384, 5,684 and 5,576. A trace of the scheduler in
  that run, counted from the first newcomer's doorbell, shows where the time goes:

  .. list-table::
     :header-rows: 1

     * - Cycle
       - Event
     * - about 536
       - The TREE reaches the ring head, raises the hint and is dispatched 6 cycles later. A
         victim is marked to drain.
     * - about 1,101
       - The victim has drained (565 cycles). Its spill starts, the new job takes its context
         over, and its first page is loaded 12 cycles later.
     * - about 2,571
       - The query and mask rows are written (1,470 cycles of setup). The first page's words,
         kept in the read buffer until now, go to the arrays.
     * - 3,024
       - First array cycle.

  The setup reads are granted ahead of the stream, but the stream's bursts already issued before
  the takeover fall due first, so the 513 setup beats finish about 1,470 cycles after the claim
  instead of the 1,070 that 500 cycles of latency and the port's rate would allow. The 450
  cycles after the rows are written are the first page's own path, whose block-table lookup for
  the new sequence and K and V reads start only behind the pages already in the KV fetch unit.
  Marking the victim at the TREE's decode, as design review S-3 asks, costs about 530 cycles
  against the earlier design, which marked it while the descriptor was in fetch. That is the
  margin by which the first newcomer misses. The second newcomer (traced the same way) found a
  context free two cycles after its dispatch, the one that the spills ahead keep free for the
  next fill, so it waited for no drain, and its first array cycle came about 45 cycles after its
  rows were written. The third was not traced.
* ``sched_fairness``: at the default ``STINT`` of 1,536 and a one-page ``QUANTUM`` the worst
  relative deviation over 20 windows of 200,000 cycles is 87.5% against 5% (tenant 8 at weight 1
  got 4.69% of the array cycles against 2.5%), and the worst deviation is 2.57 percentage points,
  in the last run of ``bash .ci/run``. At ``STINT`` 0 (``sched_fairness_stint0_quantum1``) the
  case gives 44.4%. The other settings, run as the seven companions of the case, are in the
  Scheduler document (Choosing STINT and QUANTUM), and every one of them misses the target as
  well. At ``QUANTUM`` 1,024 with the default ``STINT``, and at 2,048 with ``STINT`` 0, one
  window each had a tenant without an array cycle. An earlier run of the design with spills ahead
  and stints gave 81.0% and 24.3%, the design before stints 26.6%, and earlier designs 28.3% and
  27.3%. The increase is the trade that
  stints make: a weight-1 tenant that needed a fill now streams six pages in one visit and then
  sits out about five rounds, so a window edge can move six pages of its service instead of one.
  This is the miss that the design review predicted for the relative target (DR-13). For one page
  to be 5% of a weight-1 tenant's service it needs about 20 separate visits in every window, and 16
  tenants at about 20 visits each, with at least 12 in 16 of them needing a fill of about 1,570
  read beats, need some 400,000 read beats of fills per window, twice what the port moves. The run
  stops at the missed target, so this case's drain, its last bit-for-bit comparisons, its golden
  scores and its final check were not run.

Cases of the scheduler change
-----------------------------

The figures in this paragraph come from one run of ``bash .ci/run`` on the design with every
part of the scheduler change merged (spills ahead, stints, service between jobs, the first-ticket
hold, the release bitmap and the ``STINT`` register). ``sched_start_latency`` measured its three
newcomers at 3,384, 5,684 and 5,576 cycles against 2,500, and ``sched_two_newcomers`` its two
newcomers at 3,432 and 5,163. The later newcomers of ``sched_start_latency`` are slower than on the design
with spills ahead alone (3,840 and 3,844), which was not traced. ``review_blocked_newcomers``
failed on the read-beat share of its measured tree (82.5% against 85%), which counts the blocked
APPEND's reads as well, and still does with the hint rule of S-3 built (82.4%). ``sched_fairness`` gave 81.0%, and its companions the figures of the
Scheduler document (Choosing STINT and QUANTUM), from 24.3% at ``STINT`` 0 with a one-page
quantum to 106.2% at eight pages. ``review_spill_errors`` lets the reference model decide the
status of tenant 8, whose fill the case can no longer count on, as it already did for tenant 5.

On the design that loads a new job's first page at its claim, with the hint only for a TREE at the
ring head (S-3), ``sched_start_latency`` measured 3,024, 2,116 and 2,036 cycles and
``sched_two_newcomers`` 2,796 and 4,611, in one run of each with ``bash dv/scripts/run_top.sh``. The
first newcomer of each still misses 2,500 (see Failing cases above). The second newcomer of
``sched_two_newcomers`` waits for the spill unit: its victim's spill starts only when the first
newcomer's spill ends, 2,066 cycles after the first started, and the new job takes that context over
in the next cycle. One spill runs at a time (Interface specification, Spill and fill), and a
newcomer that cannot take a context over has no setup to overlap. A running fill is not stopped for
a new job either (see Spill and fill below). The same build passed ``review_start_latency``,
``review_takeover_empty_prefix``, ``review_takeover_malformed``, ``review_takeover_rows_down``,
``review_takeover_rows_up``, ``review_takeover_spill_error``, ``review_takeover_spill_error_rows``,
``spill_reset_takeover``, ``sched_victim_ends``, ``spill_errors``, ``spill_mix_reset``,
``spill_mix_shapes``, ``several_tenants``, ``review_spill_six`` and ``spill_ten_tenants``, each with
its TREE outputs scored against the golden values.

The rise of the second newcomer of ``sched_two_newcomers`` from 4,611 to 7,569 cycles comes from
the spill unit, not from the round's place or the hold of a first page in debt. The table traces
the scheduler in that case, counted from the second newcomer's doorbell, in one run of
``bash dv/scripts/run_top.sh`` on the design as it is, and in one run on a variant whose spill kept
its bursts long until the new job had loaded, holding every accumulator row of the context
meanwhile.

.. list-table::
   :header-rows: 1

   * - Event
     - Design
     - Variant
   * - The TREE is at the ring head and raises the hint, and is dispatched 6 cycles later
     - 510
     - 510
   * - The first newcomer takes tenant 0's context over as its spill starts, and tenant 1's
       context is marked to drain for the second newcomer
     - 935
     - 935
   * - The first spill ends, and the second newcomer's victim is spilled and taken over
     - 5,979
     - 3,147
   * - The second newcomer's first page is loaded, its tenant's deficit being 0
     - 5,982
     - 3,150
   * - Its query and mask rows are written
     - 7,516
     - 4,709
   * - First array cycle (the measured figure, polled, in parentheses)
     - 7,558 (7,569)
     - 4,754 (4,767)

Tenant 1's last page had been loaded 1,310 cycles before the mark, so the second newcomer waited
for the spill unit and not for a drain. The first spill took 5,044 cycles, because from the
takeover on every burst of its accumulator region ends with the row in hand, and bursts of 16
beats on the write port's eight tags move about 128 beats per write latency. The second newcomer
was never in debt and waited for no visit. The variant's spill took 2,212 cycles, and what is left
there is one spill at a time and the setup, about 2,200 and 1,560 cycles, which together exceed
2,500. The variant was not adopted. It holds rows at or above the victim's R until the new job
has loaded, where the Interface specification releases them at the takeover, and its planted fault
(the hold removed) survived the scheduler testbench, whose array stand-in touches the banks too
lightly for a long burst to miss a row. Meeting 2,500 for a second newcomer needs two spills at
once or a takeover before a spill starts, as well as long bursts after a takeover.

These cases cover design review rows S-1 to S-5 and the corner cases of spills ahead, stints and
the newcomer takeover. They were written from the Interface specification and run
with ``JOBS=2 bash dv/scripts/run_top.sh ...`` and the seed in each file, on two designs: the
design with spills ahead, stints, the first-ticket hold and the release bitmap, in which ``STINT``
was still fixed at 1,536 and had no register, and the design before that change, which has the
register.

* ``sched_two_newcomers`` (seed 97): with four 64-row jobs resident at 500 cycles of latency, two
  newcomers rung 100 cycles apart started 3,474 and 4,813 cycles after their doorbells against
  2,500. The first newcomer took 3,510 cycles on the design before the change. In the same run of
  the design with the change, ``sched_start_latency`` measured its three single newcomers at
  3,140, 3,840 and 3,844 cycles. The design that loads the first page at the claim measures 2,796
  and 4,611 (above).
* ``review_blocked_newcomers`` (seed 96): while tenant 4's TREE waited behind an APPEND of 2,048
  tokens and tenant 5's behind a full completion ring, 6 spills and 5 fills were counted against
  none, and tenants 1 and 2 had no array cycle in several 10,000-cycle windows from cycle 102,287.
  On the design before the change it was 9 spills and 8 fills, and tenant 3 was starved. This is
  the failing case of S-3. A later build, which adds the front end's rule that a TREE found waiting
  on its sequence raises no hint, counted 1 spill and 1 fill while they waited and no starved
  window, and ``sched_two_newcomers`` measured the same 3,474 and 4,813 cycles there. The
  Scheduler document states that a doorbell of a jobless tenant for a command other than a TREE
  still raises the hint while its descriptor is in fetch, which tenant 6 of the case does, so
  that is the likely cause of the remaining spill. It was not traced. With the hint only for a
  TREE at the ring head, the case counted no spill and no fill while the TREEs waited and no
  starved window, but the measured tree still read a beat in 82.4% of its cycles against 85%, so
  the case stays listed. That shortfall was not traced.
* ``sched_fairness`` and its seven companions miss the relative target, as the arithmetic of
  DR-13 predicts. In the last run of ``bash .ci/run``, the worst relative deviation at the
  default ``STINT`` of 1,536 was 87.5%, 81.0%, 100.0% and 261.3% at ``QUANTUM`` 256, 512, 1,024
  and 2,048, and at ``STINT`` 0 it was 44.4%, 48.5%, 78.9% and 260.5% (figures in the Scheduler
  document, Choosing STINT and QUANTUM). At the default ``STINT`` a longer quantum keeps the
  array busier (34.4% to 47.0% of cycles) and lets the worst deviation in points grow (2.57 to
  9.81).

``review_spill_six``, ``review_par_changed_spilled`` and ``spill_ten_tenants`` pass on the design
with the change, well inside their watchdogs (234,602, 258,113 and 306,327 cycles in all), every
output within 2 ulps in 99.996% or more of elements. They counted 27, 30 and 44 spills and as
many fills, inside the ranges of the page-level model (24 to 42, 24 to 42 and 30 to 51). The
other new cases
pass on the design with the change: ``review_takeover_empty_prefix``,
``review_takeover_spill_error``, ``review_takeover_spill_error_rows``,
``review_takeover_malformed``, ``review_takeover_rows_up``, ``review_takeover_rows_down``,
``spill_reset_takeover``, ``sched_victim_ends``, ``spill_fill_abort_free`` and ``spill_errors_stint``. ``sched_settings_backlogged``
writes ``STINT`` and was run on neither design, because the one with the change has no ``STINT``
register and the other has no stints.

Descriptor tag and table touch
------------------------------

Descriptor fetches rank first at the read path and read tag 15 is kept for them (design review
S-8), and the front end touches line 0 of a new job's block table when it decodes the TREE (S-9).
The start cases of ``make perf`` were run on the design with both changes, on the design before
them, and on two builds that each left one change out. Both of those builds rank descriptor fetches
first. The figures are the start latencies in cycles from each newcomer's doorbell, against 2,500.

.. list-table::
   :header-rows: 1

   * - Case
     - Before
     - Touch, no kept tag
     - Kept tag, no touch
     - Both (built)
   * - ``sched_start_latency``
     - 2,892, 2,040, 2,044
     - 2,892, 2,040, 2,044
     - 3,120, 2,020, 4,324
     - 3,120, 2,020, 4,324
   * - ``sched_start_cold_table``
     - 2,712, 2,072, 2,108
     - 2,732, 2,040, 5,604
     - 2,820, 3,168, 3,232
     - 2,852, 3,620, 2,988
   * - ``sched_two_newcomers``
     - 2,766, 7,569
     - 2,766, 7,569
     - 2,802, 7,393
     - 2,802, 7,393

The read-beat share changed little. ``target_read_beats`` gave 87.3% before and 87.4%
after, and ``read_share_fixed_500`` 88.1% both times.

Ranking descriptor fetches first changed no figure here, since the build with the touch alone
gave the figures of the design before in two of the three cases. The kept tag leaves 15 tags to
the stream and the other clients, so a new job's setup shares 6 tags under the hold instead of 7,
and 9 instead of 10 while the stream is held for a loading first page. A 64-row setup has 9
bursts (``par`` and eight of Q), so it no longer has room beside any other client's burst at that
limit. A build that also lowered the stream's limits to 8 under the hold and 5 for a loading
first page, which gives the setup its tags back, did not restore the figures: 2,904, 2,088 and
5,432 cycles in ``sched_start_latency``, 2,948, 2,092 and 5,164 in ``sched_start_cold_table``, and
3,096 and 7,467 in ``sched_two_newcomers``. The later newcomers therefore start either at about
2,050 cycles or at 3,000 to 5,600, depending on the order of events rather than on the setup's
tags alone, and the long starts were not traced. The touch did not shorten the first newcomer's start in
``sched_start_cold_table`` (2,712 before, 2,732 with the touch alone). A first page's reads wait
behind every pending setup read, so a table-line fill of about 500 cycles already overlaps the
reads of Q, and the miss is not on the critical path of this design.
No case arranges the failing case of S-8, a new tenant ringing while a fill runs, so the benefit of
the kept tag is shown only by the read path and KV fetch testbenches.

Start of new tenants
--------------------

A new job now takes over a drained context while other spills run or wait, the spills run in the
order their contexts were given up, the stream holds at most ``SETUP_CAP`` tickets from the TREE's
hint until the new job's setup reads are issued, a first page waits behind those reads, a fill
pauses its reads while the hint is up, and a new job's first visit is a stint (Scheduler document).
The figures below come from one build of the top-level harness on that design, run with
``COVERAGE=0 JOBS=3 bash dv/scripts/run_top.sh`` (``sched_fill_newcomer`` and the cases of the
table with ``HARNESS`` set to that build).

.. list-table::
   :header-rows: 1

   * - Case
     - Before
     - With the spill queue
   * - ``sched_start_latency``
     - 2,892, 2,040 and 2,044 cycles
     - 2,876, 2,016 and 4,548 cycles
   * - ``sched_two_newcomers``
     - 2,766 and 7,569 cycles
     - 2,322 and 5,981 cycles
   * - ``sched_few_rows``, worst relative deviation, array busy
     - 1.1%, 42.9% (lowest window 41.4%)
     - 3.0%, 42.6% (lowest window 41.5%)
   * - ``sched_fill_newcomer`` (new)
     -
     - 3,460 cycles, every output within 2 ulps
   * - ``sched_fairness``, worst relative deviation, array busy, starved windows
     - 87.5%, 34.4% (lowest window 31.0%), none
     - 98.6%, 33.2% (lowest window 28.3%), none

Two figures got worse. The array-busy share of ``sched_fairness`` fell by 1.2 points (2.7 in
its lowest window) and its worst relative deviation rose, against design review S-10, which asks
for no lower share. ``sched_few_rows`` stays within its 5% target but its worst deviation rose
from 1.1% to 3.0%. Neither was traced. In both cases every tenant sends TREE after TREE, so every
job's first visit is now a stint, every decode caps the stream at one page until the new job's
setup reads are out, and every hint pauses a running fill. Each of the three can cost array
cycles or move a window's share, and runs with ``SETUP_CAP`` at 4 or the pause switched off would
tell them apart.

The target of 2,500 cycles is still missed, for these reasons, which were found by reading the
design against the measured figures. No cycle trace was taken of these runs.

* The second newcomer's first array cycle waits for its own spill. The QK array holds every row of
  a new job's first group until the spill that owes the row has read it, and the second context's
  spill starts only when the first one ends. After a takeover a spill writes one accumulator row
  per burst, which at 500 cycles of write latency takes about 5,000 cycles for 64 rows. The plan
  holds only the first softmax and PV update of a row, so that the QK array would start at once.
  That hold needs the softmax and PV pipelines to stall row by row and is not built.
* The loader runs one setup or one fill at a time. A new job dispatched while a fill runs waits in
  ``J_CTX`` until the fill's last read has returned, because a running fill is never given up. The
  pause covers only the cycles between the TREE's hint and its dispatch, a few cycles, so it frees
  tags for little more than the new job's descriptor and does not shorten the wait. This is the
  likely cause of the third newcomer of ``sched_start_latency`` (4,548 cycles) and of
  ``sched_fill_newcomer`` (3,460 cycles), which rings the new tenant's doorbell at a fill's first
  save-area read. Two setups, or a
  setup beside a fill, on the one read client need a second setup engine with its words routed in
  request order, and are not built. For the same reason a second new job's setup reads start only
  once the first job's rows are written, not beside them as design review S-7 asks.
* The first newcomer's time goes mostly to the descriptor fetch and decode (about 540 cycles),
  the victim's drain (about 560), the setup reads behind the stream's bursts already issued, and
  the first page's block-table lookup. The cap stops new stream pages from the hint on, but the
  bursts already issued still fall due first. Ranking the descriptor fetch first and looking the
  first table line up at decode are built on another branch and are not in these figures.

Spill and fill
--------------

* The new-job hint (``tree_pending_o`` of the front end) now rises only for a TREE at the ring
  head, as design review S-3 asks, and drops once a decode finds it waiting on its sequence. In
  the few cycles between the TREE's arrival at the head and its first decode the hint is up
  before the front end knows whether the TREE can dispatch, so a blocked TREE can mark a victim
  for those cycles. No case was seen to spill for it.
* A fill that is running when a new tenant's TREE arrives is not stopped, and the new job's setup
  waits for it, up to about 2,000 cycles at 500 cycles of latency, which alone can exceed the
  2,500-cycle start target. Stopping the fill and giving its context to the new job (whose setup
  overwrites every row it uses) was considered and not built: the fill's outstanding read words
  would have to be dropped in order on the shared read client, and the fill's and the setup's
  row writes, tree-mask run and parent-store hand-off cut off mid-way. None of the runs above
  traced a newcomer that met a running fill.
* The QK array's hold of a loading context's first ticket stops the engine if the ticket's read
  words reach the read path's shared output before the rows are written, because those words
  then block the setup's own words that the hold waits for. ``sched_start_latency``,
  ``sched_two_newcomers`` and ``review_blocked_newcomers`` ran into the watchdog that way on a
  build that loaded the first page at the claim without the read path's hold of the page's words
  (see the Read path document). With that hold they complete.
* With more backlogged tenants than contexts the loader fills one context after another, and a
  fill of a 64-row job buys a stint of about six pages. Six 64-row jobs over 512-token prefixes on
  four contexts at 200 to 300 cycles of latency (``review_spill_six``) now end 106,502 to 119,944
  cycles after their submission, about 600 cycles a page, against 256 for the stream alone. Spill
  traffic (1,056 write beats per spill) has priority over output writes at the write port.
* In the same run of ``review_spill_six`` two of the 49,152 output elements lie beyond 2 BF16 ulps
  of the golden values (worst 11.33 ulps, in the job of tenant 8), within the 99.9% target. The
  worst one has the bits of the FP32 model of the arithmetic, and every output of the case equals
  its unspilled twin bit for bit, so it is the rounding of an output that cancels to near zero
  (see Far elements and the FP32 model in the Top-level verification document).

FORK beside other traffic
-------------------------

* ``fork_latency_500``: FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R
  stalls takes 1,359 cycles at the ports alone and 1,365 after the chain of FORK and FREE through
  16 sequence numbers, but 1,914 to 2,236 beside TREE jobs and APPENDs of three other tenants in
  the recorded runs, against 1,500 (``make perf``). The 128 beats of the parent table are read as
  two 64-beat bursts, and the memory interleaves their beats at random with those of up to 12
  stream bursts, so the table arrives over several hundred cycles instead of about 140. The count
  updates need the lines in table order at one line every four cycles, so a table that arrives late
  delays the whole walk.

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

``make synth`` meets 2.222 ns at the ASAP7 slow corner on the design as it stands, in two runs
that gave the same figures: by 178 ps by the estimate of the layout, and by 118.1 ps with ideal
clocks, where no endpoint misses (see the Results document, Runs on the design as it stands). The
margin is thin against the way the figure moves with the RTL. Two runs of the design one change
earlier (the cursor fix of a first page held back by debt) met with ideal clocks by only 7.5 ps,
on a path from the completion unit's ring tail into the job table's prime flags, and earlier
designs missed:

* After the scheduler's sixth timing pass, two bits of the PV array output writer's read address
  (``u_pv_array.u_out.rd_addr_q``) missed by 29.9 ps, from the write port's client choice
  (``u_axi_wr.w_client_q``). The output writer's beats now pass a skid slice whose ready is a
  register, and that register meets by 147.7 ps.
* In a run during that pass, 1,268 endpoints missed, by up to 83.1 ps, almost all of them on
  paths from the front end's command register (``u_ring_fe.cmd_q``) through its dispatch
  decision into the sequence table's entries and the scheduler's registers that a dispatch
  writes. The front end was not changed, and these paths meet in the runs on the design as it
  stands.

``yr_sched`` alone met by 14.8 ps after the pass (``make synth SYNTH_TOP=yr_sched``), and was
not run alone since. Its worst path was the choice of the victim ahead (the furthest tenant in
round order over four contexts).

The front end's ``tree_pending_i`` hint is still combinational. It depends on ``has_job_o``, which
now comes from a flop of its own, and it only selects between two results at the end of the spill
start and goes on into the choice of a context to drain. In the run after the timing pass the
scheduler's worst path, at +24.5 ps, ran from the completion unit's ring tail through the front
end's room check and this hint into the drain choice. Registering the hint inside the scheduler would cut the path at one
cycle of start latency, which already misses its target, so it was not built.

A claim takes ``SAVE_BASE`` as it was in the cycle before the claim. Only software that changes
``SAVE_BASE`` while a TREE of the tenant runs, which the interface forbids, can see a difference.

These points remain:

* ``make synth`` needed 10.6 to 11.3 GB of memory at its peak in the last three runs and took
  13 to 28 minutes on three threads. Two earlier full-size runs were stopped for lack of memory on
  the shared machine, so run it where 12 GB are free.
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
  the 302 macros has not been tried.
* ``make elab`` warns that a read of the page allocator's five-entry response FIFOs can pass the
  end of their storage, since a 3-bit pointer can name eight entries. The pointers wrap after the
  fifth entry, so the read never passes it. A FIFO of eight entries would silence the warning at
  the cost of about 470 flops, and was not tried.

Layout
------

* ``yr_qk_array`` (947,898 cells at full size by ``make synth-units``) and ``yr_pv_array``
  (1,661,646) are laid out whole only at fewer lanes, and the whole ``yr_engine`` (3,117,895 cells
  even at the reduced sizes, by ``make synth-x-start``) is not laid out. ``yr_qk_array_16`` (16
  lanes) and ``yr_pv_array_8`` (8 lanes) pass every check and time the control, the context RAMs,
  the accumulator store and the broadcast and gather wires of each array at those sizes. The
  fan-out of the Q, K, V and probability rows to 128 lanes, the wires across an array of full
  width, the seven levels of a 128-input adder tree, and context rows eight and sixteen tiles
  wide are timed by synthesis alone. The part layouts of
  ``yr_qk_array_lane``, ``yr_pv_array_lane`` and ``yr_adder_tree`` (4 and 128 inputs) time each
  part at full size, but against the port budgets of the SDC.
* The two array layouts keep the product's ports. At fewer lanes most input bits of the dimensions
  above the lanes (Q rows, accumulator rows and the V words in the PV array) have no load, and the
  accumulator bits above the lanes leave the PV array as constant zeros, so those pins carry no
  path. The output writer of ``yr_pv_array_8`` keeps its full-size macros, of which 30 of the
  32 are written with constant zeros.
* ``yr_softmax`` and ``yr_kv_fetch`` are laid out at full size. The reduced set does not change
  the softmax and narrows only the page identifiers of the KV fetch, so neither has a reduced
  layout.
* The synthesized ``yr_engine`` at reduced sizes passes the reset check from unknown values
  (``make synth-x-start``), but it was not run on a top-level case. That check holds every data
  input at 0, so no transaction passes through the netlist. The harness and the reference model
  take the product's sizes, and the reduced build packs block-table lines differently, so the
  reduced netlist cannot run a case without a reduced harness. ``make gls-engine`` takes the
  whole engine's netlist at full size (3,160,604 cells by ``make synth``) instead, but its
  harness build was stopped at 16.2 GB, still growing, to keep the shared machine from running out
  of memory, so no case has run on it. It needs a machine with 20 GB or more to spare.
* ``make gls-top`` runs one case, ``two_tenant_step``, on the netlists of twelve control units
  synthesized alone at full size (490,236 cells, the units inside them included). It passes,
  after the same 66,829 cycles as the RTL.
  The arrays, ``yr_softmax``, the floating-point primitives and the parts of ``yr_engine``
  itself stay in RTL. ``make gls-datapath`` runs the same case three times, with the netlist of
  ``yr_softmax``, ``yr_qk_array`` or ``yr_pv_array`` alone, and all three pass. No run has the
  netlists of all units at once, or of a control unit beside a datapath unit. The netlists are
  those of synthesis, not of layout, the cells run without timing, and the units were
  synthesized alone, so the optimization across units that ``make synth`` applies to the whole
  engine is not simulated. Only one case with one seed has been run, and how the simulator starts
  the flops of the cell models was not examined.
* Synthesis of the reduced ``yr_engine`` for ``make synth-x-start`` peaked at 10,659 MB and took
  1,029 s on three threads, close to the 10.6 to 11.3 GB of the last full-size runs, so run it
  where 11 GB are free.
* The reduced sizes keep every path of the three reduced units, but the wide selects over the
  sequences have three levels fewer (64 ways instead of 512), and page counts and identifiers are
  two bits narrower. The full-size depth of those paths is timed by synthesis only.
* The reduced build packs 14-bit page identifiers into block-table lines, so its memory format is
  not that of the interface. It serves layout and the unit testbenches, not a product build.
* At the BC corner the router's timer passes by the ``A`` to ``Y`` arcs of ``XNOR2x1``,
  ``XNOR2x2``, ``XOR2x1`` and ``XOR2x2`` in the platform's fast library, which the linked cells
  lack. Hold at BC may therefore
  not be timed through those arcs. This was not looked into further.
* ``yr_sched`` passes ``make pnr-unit PNR_TOP=yr_sched`` only with about 109,000 hold buffers
  (97,496 after the clock tree and 11,478 on the global routes), which take it from 120,298
  cells by synthesis to 256,184 after layout. The worst failing paths lie between ports and
  registers, where the port clock is pessimistic, but how many of the buffers pad such paths was
  not counted. The virtual clock of the ports has one latency for both
  corners: the soonest arrival of the tree at BC (305 ps) as its early value and the last early
  arrival at WC (554 ps) as its late value. An input at WC is therefore launched about 250 ps
  before a neighbour with the same tree would launch it, and an output at BC is captured about
  250 ps later. Within one corner the tree's skew is only about 44 ps. After the clock tree, the
  worst hold path at WC ran from ``acc_rsp_i[1984]`` to ``u_ctx.u_spill.row_q[1984]``, 134 ps
  short. Taken against the WC arrivals alone (535 ps at the soonest), the figures of that report
  give the same path about 96 ps to spare.
* Giving each corner its own port clock latency needs a timing mode for each corner, which the
  router supports. The stock flow defines both corners in one mode at every step and re-reads the
  constraints there, and a probe on a routed lane found that the corners of that mode cannot be
  moved to modes of their own. So ``yr_sched`` takes a hold margin of 30 ps and a buffer cap of
  100% of its cells instead. Hold at BC ends with 4.4 ps to spare. ``yr_kv_write`` took 946 hold
  buffers on an earlier design, and how many of them this pessimism explains was not measured.
* ``yr_kv_write`` fails ``make pnr-unit PNR_TOP=yr_kv_write`` on the current RTL, which
  synthesizes to 27,064 cells against 26,515 for the layout that passed. Hold at BC misses by
  1.2 ps, and 17 hold violations remain. The worst runs from ``u_move.stage_data_q[268]``
  through one inverter to ``wd_in[12]`` of the ``fakeram7_64x256`` tile ``g_col[1]`` of
  ``u_move.u_ring``, whose library hold time is 50 ps. Setup is met (+410.5 ps at WC), the
  router left no violation, the routed netlist was proved equivalent and the reset check passed.
  No fix has been tried.
* ``yr_fork_cow`` passes ``make pnr-unit PNR_TOP=yr_fork_cow`` only with its four register files
  placed by hand (``syn/fork_cow_macros.tcl``). Each ``fakeregfile_128x64`` has all 210 signal
  pins on one M4 edge, 24 nm from the ends of its own M4 power rails. At 25% utilization and a
  6 um halo the macro placer put two pin edges face to face, 12.6 um apart, with one of the two
  macros against the left die edge. The router then dropped vias into the pins of that macro,
  and ended with 314 violations on M4 (105 end-of-line spacing, 105 metal spacing, 53 corner
  spacing and 51 end-of-line keep-out), every one of them between a pin's net and the macro's own
  VDD or VSS rail. That run met timing (+547.8 and +34.5 ps at WC, +1018.4 and +13.6 ps at BC)
  and passed the equivalence and reset checks. Placed as two back-to-back pairs in the middle of
  the core, with every pin edge facing open rows, the layout has no router violation, meets
  timing with +505.4 and +18.4 ps at WC and +1006.5 and +27.6 ps at BC, and passes both checks.
  Hold at WC has 16 ps less margin than before. The script fixes the arrangement for four macros
  and stops with an error on any other count, so a change in the unit's memory must be followed
  there. An earlier try with a 10 um halo and the macro placer ended with 21 violations on M5, V4
  and V5, and its final report stopped because the extraction found four nets touching other
  nets' metal.
* Before the spill victim was chosen a cycle ahead, ``yr_sched`` (115,980 cells by synthesis)
  failed its layout with no hold margin and the default buffer cap. Hold repair inserted 30,912
  and then 35,162 buffers, and the routed layout missed hold by 20.7 ps at WC. With a 30 ps
  margin alone, the design as it stands had 23,494 failing endpoints after the clock tree, and
  repair stopped at the cap of 20% with hold 134 ps short. That run was stopped before routing,
  and the committed settings raise the cap as well.
* Units with many port bits have dies sized by their pins, not by their cells (``yr_ring_fe`` at
  6% utilization, ``yr_regs`` at 10%). Their layouts say little about the wire lengths inside the
  block, where these ports are short nets to neighbouring units.

Run time of the checks
----------------------

* The last run of ``bash .ci/run`` from a clean clone took 43 minutes 39 seconds (2,619 s) on
  the machine of eight cores, against the aim of 30. The two before it took 57 and 66 minutes,
  and earlier runs with fewer long cases 28 to 35. In the last run the engine build took 521 s,
  and the 132 top-level cases then ran for 14,703 s of wall time in all, 1,863 s on eight jobs
  beside the unit testbenches and the planted faults (20,700 s for 121 cases before the change to
  the coverage counters below). The longest were ``fork_latency_500`` (794 s), the 16-tenant
  fairness cases (340 to 660 s each, 690,000 cycles), ``fork_latency_quiet`` and ``fork_timing``.
  The build and the cases' sum over eight jobs make up about 40 of the 44 minutes, so the run is
  bound by the sum of the cases, not by the longest one, and only a faster model shortens it.
  This is listed as a miss after two attempts (the order of the long cases, and the coverage
  counters below).
* Coverage is counted in every Verilator run of ``make test``. Counted over the whole engine it
  made the top-level model about 3.5 times slower (``serving_step`` 57.5 s of processor time
  against 16.4 s without coverage). Leaving the floating-point primitives and the array lanes out
  of the engine build's coverage brought that to about 1.6 times. Most of what remained were the
  counters of the ``yr_fp_pkg`` functions, which are inlined into every lane and incremented in
  each cycle, although a case's coverage file never held a point of a package. The packages and
  the macro models are now left out as well (``dv/top/coverage.vlt``).
* The table below gives the processor time of ``sched_fairness`` on three builds of the engine
  (Verilator ``-O2``, C++ ``-O1`` for the fast code and ``-O0`` for the slow code), run side by
  side on the shared machine, the first time at a load average of about 20 and the second at
  about 8. Over the first 30,000 cycles and over the whole case, the coverage file of the
  committed build held the same points with the same counts as before, but for the 33 points of
  the macro models, and the whole case ended with the same fairness figures.

  .. list-table::
     :header-rows: 1

     * - Run
       - With coverage, as before
       - With coverage, as now
       - Without coverage
     * - First 30,000 cycles, loaded
       - 48.2 s
       - 34.4 s
       - 31.7 s
     * - First 30,000 cycles, less loaded
       - 37.0 s
       - 21.3 s
       - 20.0 s
     * - Whole case, 690,183 cycles, loaded, not side by side
       - 1,021 s (2,762 s of wall time)
       - not run
       - 749 s (2,299 s of wall time)
     * - Whole case, 690,183 cycles, less loaded
       - 810 s (1,339 s of wall time)
       - 602 s (1,063 s of wall time)
       - not run
     * - Engine build on three make jobs
       - 765 s (596 s of wall time)
       - 854 s (932 s of wall time)
       - 746 s (934 s of wall time)

  A build with only the ``yr_fp_pkg`` counters left out took 37.0 s and 36.9 s over the first
  30,000 cycles beside 51.4 s and 51.5 s for the build as before, and 163 s against 228 s over
  the first 120,000 cycles, with the same coverage file in both.
* The estimate from that single case, 1.35 times faster cases and about 46 minutes for
  ``bash .ci/run``, was borne out by the run above (43 minutes 39 seconds). Nearly all of a case's time is the generated model
  (``perf record`` of ``sched_fairness`` put about 46% in the engine's flattened sequential code
  and 39% in the PV array lanes, and under 2% in the C++ harness), so what remains is the
  arrays and the control logic evaluated in every cycle.
* The slow code of each model (its construction and the registration of the coverage points) is
  compiled at ``-O0``, because at ``-O1`` the engine build with coverage had not finished after
  53 minutes on three make jobs. The fast code is still compiled at ``-O1``. A build of the fast
  code at ``-O2`` (in eight groups, as CI's eight jobs give) was started twice and stopped
  unfinished, the second time after about 23 minutes on three make jobs, so its speed and build time
  were not measured. Verilator
  ``--threads`` was not tried either. It would not lower the sum of the cases, which sets the
  run time.
* ``fork_latency_quiet`` builds its 32,768-token table at a latency of 1 to 4 cycles instead of
  20 to 60, so that it adds less than ``fork_latency_500`` to the run. Its run time has not been
  measured.

Weaknesses
----------

* A command's own count changes come before its completion, and so does the return of a failed
  command's unused reservation and an aborted TREE's draft pages. Another command of the tenant,
  on another sequence, can therefore be granted those pages and complete before the failed
  command's completion is accepted. Commands on different sequences may complete in any order, so
  no rule is broken, but software cannot take a completion as the moment its pages came back.
* A TREE job now stays live, and pages of its tenant that reach zero are still deferred, from the
  acceptance of its completion until its retire a few cycles later. The Murphi models of the
  Protocol models document end the job at the completion and were not run again with this order.
* The completion order checker of the top-level tests matches an accepted outcome to the oldest
  command in flight of its tenant with the same ring slot and ``seq`` field. Two such commands in
  flight at once (a ring slot reused while the earlier command on the same sequence is still
  running) could hide a reorder between them. The checker is bound only when the engine is built
  from RTL, so the runs on netlists rely on the harness's check of the completion ring.
* A FORK refused at decode because ``new`` belongs to another tenant does not wait for earlier
  commands on its parent and may complete ahead of them, as the Interface specification allows.

* No proof shows that the scheduler cannot deadlock when spills ahead, fills and several
  takeovers of queued contexts meet, and the bound on how long a context holds rows for its spill
  (``a_hold_bound``, four times ``SPILL_BOUND``) is checked only in simulation.
* The fill's pause follows only the front end's hint for a decoded TREE. No signal tells the
  scheduler that a doorbell is pending or that a descriptor is in fetch, so a fill does not pause
  for those. The pause lasts at most 1,024 cycles per fill, because the hint comes from outside.
* The stream's cap also follows the hint. A TREE whose hint stays up without a dispatch (the
  few cycles before its first decode) caps the stream for that time.
* A new job's first visit is a stint, so a tenant that sends jobs shorter than ``STINT`` back to
  back takes each of them whole in one visit and carries the excess as debt. Its share over a long
  run is unchanged, but its share within a window moves by up to one stint.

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
* The attribute check tells a table walk read from a cache fill by its length, but the walk of a
  table of one line reads one beat. A one-beat read of a table slot while a FORK or FREE of its
  sequence runs is therefore accepted with either QoS. A read of ``par`` or ``q`` counts as
  setup when its job has not read those beats before, and when two running TREEs share them the
  read is charged to the older job. In ``wb_isolation`` only one write-back of tenant 3 fails,
  although every table write of that tenant is refused, because its buffer entry keeps the failed
  line until a FREE and no later write-back of the tenant is sent.

* A newcomer's drain victim can be the tenant whose visit a jump has interrupted, because the
  drain victim is the context whose last page is oldest and the next visit is not kept from it
  (the spill-ahead rule does keep it, since an interrupted visit counts as the next one). If that
  tenant is spilled and filled before it resumes, the resumed visit starts a new stint, and its
  deficit can fall by up to another ``STINT`` + 256 for each such fill. The credit bound of
  ``sched_round`` assumes that no interrupted tenant is filled, and the scheduler's assertions
  stop checking that tenant until its deficit is positive again. No test counts how often this
  happens.

* While a newcomer waits for a spill, no fill is claimed, and the round can wait for a tenant
  whose context the first newcomer took over. In ``sched_two_newcomers`` no page but the two
  newcomers' first pages went out for 14,653 cycles. A newcomer's context can also be the next
  spill's victim after one page, which throws its setup away and costs it a fill later. Its first
  page is charged at the claim, so the jump that starts its first visit serves no page.
* A TREE whose tenant aborts after its draft reservation was granted, and before the copy of a
  shared page is switched in the table, is undone by the same path as an abort before the
  reservation. ``tree_abort_before_switch`` fails such TREEs on their setup, table, page read
  and page write transfers, but only the failed first page read is seen at the ports to land
  after the copy was written and before its switch, and the order of the reservation and the
  table lookup is not visible there. An abort that meets the switch's table write in
  flight keeps the copy, which then counts as committed before the failure. No planted fault
  covers the abort input of the KV write unit, the exit of a granted reservation on an error, or
  the rule that an aborted job keeps its first status over the AXI_ERROR of its cancelled
  reservation, and no test makes a page owner mismatch meet that rule.
* The top-level harness checks that a copy of a shared page left by a failed APPEND or TREE is
  either committed or wholly undone, but not when it was committed. Only the cases' own
  ``expect pages=`` lines catch a copy made after the failure, which is how
  ``axi_errors_tables`` found one. Where another running command names a sequence that holds
  the shared page, and an APPEND or TREE runs that could take the returned copy, neither
  reading is trusted and the check is skipped. A copy whose own write failed is never found,
  so only the final count of every page covers it.
* The order check judges an earlier command that is still in flight on the model as it stands,
  so a status that the model allows only through uncertainty (a table slot freed by a command
  running at the same time) can make it take a command that failed at decode for a dispatched
  one, or the reverse. An earlier command that failed at decode is not ordered against later
  commands, because the Interface specification does not order them.
* No directed case reproduces the reordering of ``random_errors``. The ``order_*`` cases hold
  completion, MSI and table write-back responses and block the AW channel, and the FREE and the
  SEQ_NEW behind it met at the completion unit within a cycle in several of them, but the
  completion unit took the FREE's entry first every time. ``order_free_seq_new_busy`` found a
  related fault instead.
* A failed setup does not set the job's abort flag. The job now keeps the status of its failed
  setup or reservation when its first page fails afterwards, but other logic that reads the abort
  flag as the first failure was not reviewed for the same case.
* The FP32 model of ``golden.py`` rounds exp2 and the reciprocal correctly, where the primitives
  are within 0.6 ulp, so it is not a bit-exact reference for every element. Only the elements
  more than 8 ulps from float64 are held to it, within 1 ulp. A data fault that moves fewer than
  0.1% of a case's elements by less than 8 ulps is caught only where the case has an unspilled
  twin or repeats its jobs with ``repeats compare``.
* Eleven spill cases have an unspilled twin (``dv/tests/twins.txt``). The others have none, and
  the twins cost run time. In one runner call with ``JOBS=3`` on a shared machine the eleven twins
  took 1,420 s of case time, beside 1,970 s for their cases and ``fork_beside_stream``. A twin keeps
  the setup before its case's first TREE, so a TREE that follows an APPEND, a FORK or an ACCEPT
  of a path on its sequence finds no twin and is not compared.
* Where commands overlap, the reference model bounds each tenant's charge on its own and accepts
  a reservation status that any charges within those bounds give, even a combination that no
  order of the overlapping commands can reach. A wrong POOL_EMPTY or QUOTA_EXCEEDED of the
  allocator under heavy overlap can therefore pass. Before this was widened to every charge of
  the requester between its bounds, ``random_stress_5214`` failed on a correct POOL_EMPTY (157 of
  160 pages charged, the requester at 30 of its limit of 40 asking for 6).

* A touch whose fill is out holds the cache's single miss register, so a stream lookup of another
  tenant that misses waits for it, at most one fill. A touch that arrives while another is held
  is dropped, and a touch's failed fill is not reported. No case counts how often either happens.
* The front end touches at its first verdict on a TREE that can dispatch. A TREE that then waits
  (the scheduler not ready, or a lock that changes) has touched its line for nothing, and one that
  is decided again touches it again.
* The rows of design review S-8 and S-9 are not yet in the Design review document.

Planted faults
--------------

No planted fault survives unanswered. The checks that kill some of the rows leave these gaps:

* The walk engine testbench times the completion or first probe of an empty sequence's walk only
  for a FORK and for a FREE of a sequence that is not READING. A parked FREE of an empty READING
  sequence is not timed.
* The scheduler testbench bounds a visit without a fill only at a page that follows a page of its
  own tenant while another tenant with pages left is known to be due. It concludes nothing while
  a tenant without a job waits to dispatch or a job waits for its setup, and nothing in a visit
  that may be a stint. A tenant that streams alone is not bounded from above.
* M75 (the first page at a claim sent whatever the tenant's deficit) and M80 (the settle wait
  of a failed setup not waiting for its first page) are killed only by the units' assertions
  (``a_deficit_floor`` and ``a_unlock_drained``), not by the scheduler testbench's models.
* The scheduler testbench times the claim of a free context only in the phase in which a
  taken-over context is left during its spill, and only for a new job. How soon a fill claims a
  free context is not checked. A claim that meets a spill in the cycle of its last row request is
  not told from one a cycle later, because the testbench sees a claim only by its loading flag.

Verification not done yet
-------------------------

* The access class that the engine names for each client is checked only at the top level,
  where the harness checks the attributes of every burst against the class of its address
  (Top-level verification document, Access attributes). The read path, KV fetch and write port
  testbenches check only that each burst carries the attributes of its request's class.
* The assertion of S-1 that no QK of a job reads a query row it has not written, and the bound of
  S-2 on the release bits after a spill's end, are not visible at the ports. The top-level cases
  see them only through scored outputs and the progress watchdog.
* ``spill_fill_errors``, ``spill_mix_ended``, ``spill_mix_save_unaligned``,
  ``spill_par_visits``, ``spill_par_rewritten``, ``spill_fill_abort_free``,
  ``spill_mix_draft_failure`` and ``spill_mix_errors`` get the spills they need from the victim
  rule, with ``STINT`` 0 and a visit of eight pages after that of each tenant they test. That such
  a visit outlasts the fill and the spill in progress at its start is not a rule of the
  specification but holds at the cases' memory latencies of 30 to 120 cycles. In runs with the
  cases' seeds and with seeds 11 and 12, the spill started at most about 1,300 cycles after the
  first page read of the long visit once every job had started (up to 2,300 cycles before that),
  and the long visits took 1,800 to 5,600 cycles from their first page read to their last. These
  times were not measured in ``spill_fill_abort_free``, ``spill_mix_draft_failure``,
  ``spill_mix_errors`` and ``spill_par_rewritten``.
* Which context a newcomer marks is not visible at the ports. ``sched_victim_ends`` shows only
  that no spill or fill was counted while the newcomer waited and that the newcomer read its
  query rows after the short job's output write was released, while the other three jobs were
  still held. That the short job's last page was the oldest follows from the round at one page a
  visit, with the short job started first and 12 pages shorter.
* The read-beat share of ``review_blocked_newcomers`` counts the APPEND's reads as well as the
  stream's, so it is a weak check of the hold.
* M75, which drops the debt test of a first page loaded at its claim, is caught only by the issue
  unit's ``a_deficit_floor`` assertion in the scheduler testbench's phase of one-page jobs. The
  testbench's own check in that phase, each short tenant's cost against the long job's, passes
  with the fault, because the short tenants take well under an equal share either way. The
  testbench has no model of the deficit that could tell when a first page must be held back.
* No top-level case makes a spill's long burst wait for the write port for longer than a new
  job's setup after a takeover. Such a burst was requested before the takeover and keeps its
  length, so its beats could then meet the new job's use of the accumulator banks.
* ``dv/scripts/sched_model.py`` follows the round at page granularity with one time per page and
  drawn times for setup, spill, fill and finalize. Its ranges come from those draws and both
  readings of the rule, not from a bound proved over every timing.

* The reference model follows a TREE that aborts while FREE of its READING sequence is pending
  only when that FREE's descriptor was read before the job aborted. A FREE still waiting for a
  BUSY sequence at that time would find S = 0, and the model would report the draft pages as
  kept. No case arranges that order.
* No case moves ``SAVE_BASE`` between two spills of one job. The Spill and fill section requires
  software to leave it unchanged until the TREE completes and states no outcome otherwise, not
  even that other tenants are unaffected, so there is nothing to check.
* No case makes sure that a job is spilled before its first page, whose fill reads only ``q``.
  Such spills write nothing and are seen only as ``SPILL_COUNT`` moving beyond the statistics
  writes seen at the port. In ``spill_fill_errors`` 19 spills were counted and 17 statistics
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
  completion writer, the ring front end's completion room, the KV write mover, the page
  allocator's charges, the block-table write-back buffer and the scheduler's context rules and
  round without a bound. Those of the reorder
  buffer hold only to a depth of 14 cycles and those of the page allocator's free list only to
  12 cycles, for one list of 8 pages and 2 tenants (the Formal proofs section of the Top-level
  verification document). No helper invariants were found that close the induction of either.
  Without them, ABC ``pdr`` proved none of the reorder buffer's assertions in about nine minutes,
  k-induction of depth 16 (smtbmc with Yices) did not finish within 600 s, and ABC ``pdr`` gave
  no result on the free list within five minutes.
* The page allocator as a whole, with its count, take, list and charge units, is proved only to
  18 cycles from reset (``page_alloc`` and ``page_charge``). Within that bound no page is taken
  twice or freed twice, no page is lost from its list, no reference count wraps and no charge
  passes its limit. The first page is taken back from the free list at step 11, so a fault that
  shows only after several rounds of reuse would not be found. ABC ``pdr`` ran 15 minutes on each
  of the two proofs without a result, and no helper invariants have been written for them.
* The block-table cache is proved only to 32 cycles (``bt_cache``). The proof does not reach a
  written line that has been evicted and whose write-back has been answered, so the step from the
  write-back buffer to memory rests on the ``bt_wb`` proof alone. ABC ``pdr`` ran for seven
  minutes on the cache without a result.
* The scheduler's proofs leave its loader and spill engine free and prove the service bound on
  the issue unit alone, only while no interrupted tenant is filled (see Weaknesses above, and the
  Not proved section of the Top-level verification document).
* Line and branch coverage, formal proofs and layout have not been run on the whole design. The
  synthesized netlist has not been proved equal to the RTL, has not been simulated, and its hold
  times have not been checked, because synthesis does not time hold.
* ``spill_mix_draft_failure`` makes the draft-row write fail while the job's spill runs, after
  its statistics burst. A draft-row failure that arrives after the spill has ended and before the
  next fill is not arranged for certain, because no rule bounds how soon that fill starts.
* In ``spill_fill_abort_free`` the FREE is fetched while tenant 0's fill waits for its first
  save-area read, and the data is released 2,000 cycles later. That the FREE's table walk has
  made the sequence DRAINING by then rests on the walk's one table read at 40 to 80 cycles, not
  on a rule.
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
