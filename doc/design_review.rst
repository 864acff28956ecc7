Design review
=============

The architecture of the engine was reviewed before any RTL was written. The reviewers worked
concrete cases through it, with operations meeting on the same state, full queues, errors and
resets in mid-operation, and recomputed its budgets. Every finding below came with a failing
case, and the architecture was changed for each. DR-1 to DR-13 are from that review, and R2-1 to
R2-6 are from a second review. The R3 rows come from the review of spill and fill, which had the
Interface specification, the Scheduler, Registers and Microarchitecture documents and the
top-level testbench, and not the RTL. Each row says whether its fix is built and its case
passes.

The S rows come from the reviews of the scheduler change, which had the scheduler documents.
S-1 to S-5 cover spills ahead of need, stints and the takeover of a context by a newcomer, and
S-6 to S-10 the start of new tenants (a queue of taken-over contexts, descriptor and setup reads
ahead of the stream and of fills). Their cases were written from the Interface specification,
without the RTL. The Outcome column gives each row's result in the last run of ``bash .ci/run``.

A case named below is a top-level command file in ``dv/tests/cases`` and runs under
``make test-top``. A unit is a testbench in ``dv/unit`` and runs under ``make test-<unit>``. A
case that still fails is listed in ``dv/tests/known_issues.txt`` and reported as XFAIL. The unit
testbenches named here pass.

.. list-table::
   :header-rows: 1
   :widths: 6 30 6 27 20 11

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Outcome
   * - DR-1
     - Tenant 3 submits a TREE whose ``kn`` or ``vn`` points at a page of tenant 5 (or an APPEND
       source, an ``out``, or a ``bt`` inside the pool or another table). The rows are read with
       no owner check, so tenant 5's V row appears in tenant 3's output. Two sequences given the
       same ``bt`` alias their tables and break the count invariant.
     - high
     - Privileged operand windows per tenant (``WIN_BASE``, ``WIN_SIZE``). Every operand range is
       checked at decode and fails with MALFORMED_COMMAND. A block table must take a free 4 KiB
       slot of the table window, tracked by a flop bitmap.
     - Case ``decode_malformed`` (operands just outside, straddling and just inside the window,
       ``bt`` outside the table window, SEQ_NEW and FORK on a slot in use), case
       ``decode_foreign``
     - Passes
   * - DR-2
     - A TREE is READING when FREE takes its scratch page X to zero, deferred. A later prefix
       read returns SLVERR and the abort releases X again, so X is double-freed and later given
       to two sequences.
     - high
     - On a DRAINING sequence the abort frees only the context. FREE owns the pages.
     - Case ``dr2_free_tree_error`` (invariants checked after both complete), case
       ``free_during_tree``
     - Passes
   * - DR-3
     - An APPEND on a shared partial page commits its copy-on-write (entry switched, old page
       count down to 1). FREE of the sibling takes the old page to zero and it is reallocated.
       The APPEND's next row copy gets DECERR, and a rollback would point the sequence at another
       tenant's page.
     - high
     - A copy-on-write is committed at its switch. A failed command keeps the private copy and
       returns only its unused reserved pages.
     - Case ``dr3_cow_error``
     - Passes
   * - DR-4
     - A reset in the middle of an APPEND leaves the sequence's lock bit BUSY in a RAM that is not
       reset, so a later SEQ_NEW on that sequence waits forever.
     - high
     - The live, lock and fault bits of every sequence, the cache valid and dirty bits, the list
       pointers and the job and context state are reset flops. RAM fields are read only where
       these bits allow.
     - Case ``reset_mid_traffic`` (a reset during every command type, register reads in the
       first cycles after it, then a full serving step on the same sequences), unit
       ``page_alloc`` (access in the first cycle after a reset in traffic)
     - Passes
   * - DR-5
     - Tenant 1's slow weight-1 TREE lives for millions of cycles. Tenant 2 frees 500 pages,
       which wait behind tenant 1's job, and tenant 2's next APPEND within its reserve gets
       POOL_EMPTY. At weight 0 the job never retires and no page is freed again.
     - high
     - Owner tags confine page reads to the owner's single job, so deferral is per tenant. Each
       tenant's deferred list stays charged to it and is spliced onto the free lists when its own
       job retires. Weight 0 is refused.
     - Case ``dr5_deferral``, case ``weight_zero``, unit ``page_alloc`` (deferral while a job is
       live, splice at retire)
     - Passes
   * - DR-6
     - With four contexts and a one-page quantum, the look-ahead spills the least recently served
       context while its last page is still in the arrays. The late PV updates land in the
       accumulators that the next tenant has filled.
     - high
     - Each context counts its page tickets in flight. Only a drained context is spilled, filled
       or finalized.
     - Cases ``dr6_many_tenants`` (eight tenants at a quantum of 16 with 300 to 500 cycles of
       latency, every output checked) and ``spill_ten_tenants``, unit ``sched`` (random arrivals
       on 10 and 16 tenants, every finalized context compared with the same job run alone), and
       assertions that no spill, fill or finalize starts on a context with tickets in flight
     - Passes
   * - DR-7
     - A weight-1 tenant sends short TREEs back to back. Each job makes it newly backlogged, so
       it jumps the round and takes a quantum every time, about half of the engine.
     - high
     - The jump is allowed once per round and charged to the deficit, which may go negative and
       carries over between jobs. Only a tenant idle for a whole round is newly backlogged.
     - Case ``sched_short_jobs`` (a weight-1 tenant repeating 64-row trees over 16 tokens beside
       three tenants on 512-token trees, its share of array cycles checked against a quarter in
       every 100,000-cycle window)
     - Passes
   * - DR-8
     - Interleaved decoding of four sequences puts every page of each in one count bank under a
       global allocation rotation, and a single-port bank cannot do a read-modify-write every
       cycle. FORK of 32,768 tokens then takes 2,000 to 3,500 cycles against 1,500.
     - high
     - Four banks of four single-port sub-banks and 16 free lists. Block i of a sequence comes
       from list (i + offset) mod 16, so a walk gives each sub-bank one update every four cycles.
     - Case ``fork_timing`` (a 32,768-token sequence built by APPENDs interleaved with three
       other sequences, at most 1,500 cycles), unit ``page_alloc`` (walks of 2,048 updates on
       four banks a cycle)
     - Passes. A FORK beside other tenants' traffic misses (``fork_latency_500``, listed)
   * - DR-9
     - Tenant 3 (reserve 8, holding 7) asks for 3 pages at once and gets them for being below its
       reserve. Tenant 5 (reserve 4, holding none) then gets POOL_EMPTY with 3 pages free.
     - high
     - n pages are granted only if used + n <= LIMIT and the free pages left still cover every
       tenant's unused reserve.
     - Case ``reserve_dr9``, unit ``page_alloc`` (the same reserve case)
     - Passes
   * - DR-10
     - FORK waits for the B of a write-back of the parent's table (about 500 cycles) before it
       walks, and misses 1,500 cycles.
     - high
     - Evicted dirty lines stay in a write-back buffer until their B. Walks and fills merge from
       it and never wait.
     - Partly: case ``fork_timing`` dirties table lines of three other sequences just before the
       FORK, but does not make sure that a line of the parent is in the write-back buffer then.
     - Passes, covered in part
   * - DR-11
     - The reorder buffer (a write and a read per beat) and the accumulator (a read and a write
       per cycle) each need two accesses a cycle, which the single-port ASAP7 macros cannot give.
       The port would run at half rate.
     - high
     - A reorder buffer of 256 words of 1,024 bits with a gather register per tag. The
       accumulator is split into even and odd row banks with an odd update latency.
     - Case ``target_read_beats`` (64-row tree over 8,192 tokens, 500-cycle latency, 10% R
       stalls, at least 85%), unit ``rd_path`` (the stream alone at 500-cycle latency and 10% R
       stalls, at least 85% with bursts returned in order), both on the macro models
     - Passes
   * - DR-12
     - A new tenant's ``par`` and Q reads queue behind the stream's 768 outstanding beats and the
       other tags, and its context waits for a spill. Its first array cycle comes about 2,500
       cycles after admission and 3,200 after its doorbell.
     - high
     - Measured from the doorbell. While a tenant without a job has a doorbell pending or a new
       job is in setup or fill, the stream is held to 9 tags, look-ahead fills stop and the
       preempted job keeps at most 3 pages in flight. Contexts are spilled as soon as their visit
       ends when tenants outnumber contexts, and a spill starts at a new tenant's doorbell when no
       context is free. A fill already running is not stopped (see the known issues).
     - Cases ``sched_start_latency`` (three newly backlogged tenants, one after the other, with all
       four contexts busy at 500-cycle latency and 10% R stalls, each timed from its doorbell to
       its first array cycle against 2,500 cycles, run by ``make perf``), which still fails (see
       the Measured results and Known issues documents), and ``review_start_latency``
       (see R3-1), which passes
     - Missed (``sched_start_latency``, listed)
   * - DR-13
     - The first architecture read "within 5% of its weight share" as 5 percentage points, which
       passes a weight-1 tenant that gets nothing in a window. Read as written, the target cannot
       be met with 16 tenants on four contexts, because each visit costs about 1,568 read beats of
       fill and a window holds only about five rounds.
     - high
     - The target is kept and measured as written. The quantum defaults to one 64-row page per
       weight unit, and a no-starvation check runs per window. A miss goes into the known issues
       with this arithmetic.
     - Case ``sched_fairness`` (16 tenants at weights 1 to 4 at 500-cycle latency and 10% R
       stalls, the worst relative deviation over every 200,000-cycle window stepped by 10,000
       cycles, and no window without service for any tenant), run by ``make perf``
     - Missed as the row predicts (``sched_fairness``, listed)
   * - R2-1
     - A FORK or FREE walk reads the table from memory and merges each beat with the cache and
       the write-back buffer. A beat read before a write-back landed is stale. When that
       write-back's B frees its buffer entry before the walk merges the beat, the walk keeps the
       stale entries.
     - high
     - Write-back buffer entries of the walked sequence are held until the walk has merged its
       last beat.
     - ``make model`` (the block-table cache model passes with the rule and finds the stale merge
       without it), unit ``bt_cache`` (a directed walk with the B arriving mid-walk), case
       ``wb_walk_merge`` (the steps of the Protocol models document at the top level)
     - Passes
   * - R2-2
     - After FREE, a write-back of the old sequence that is still buffered or waiting for its B
       lands in the table of a new sequence that took the same slot.
     - high
     - FREE completes, and releases its sequence number and table slot, only when no write-back
       of that sequence is buffered or waiting for its B.
     - Case ``slot_reuse`` (write responses of 300 to 500 cycles hold the FREE open while a FORK
       names the same slot), unit ``bt_cache`` (the pending flag through the buffer and the B),
       ``make model`` (the rule off gives the counterexample)
     - Passes
   * - R2-3
     - Dispatch checks only that the completion ring has a free entry. With one entry free,
       several commands of a tenant are dispatched, and their completions overwrite entries that
       software has not read.
     - high
     - A completion entry is reserved at dispatch. A tenant dispatches only while its free
       entries exceed its commands in flight.
     - Partly: case ``cq_flow_control`` holds dispatch with 15 of 16 entries unread, but its
       commands share one sequence, so only one is ever in flight. No case has commands on several
       sequences in flight against the last free entries.
     - Passes, covered in part
   * - R2-4
     - A tenant whose ring is halted, whose completion ring is full or whose TREE waits on a
       sequence lock counts as a tenant waiting to start. The stream stays at 9 tags for as long
       as that lasts.
     - high
     - The hold applies only while a dispatchable TREE is in fetch or a job is in setup or fill.
       Halted, completion-full and lock-waiting rings do not count.
     - Unit ``sched`` (the hold output against the rule in random traffic), case
       ``sched_blocked_rings`` (a halted ring, a full completion ring and a lock-waiting TREE
       beside the 8,192-token tree, which must still reach 85% of cycles with a read beat)
     - Passes
   * - R2-5
     - A page is charged 4R array cycles, so a job with one query row pays 4 cycles for a page
       that takes 256 read beats. Jobs with few rows take more than their weighted share of the
       port.
     - high
     - A page costs the larger of its array cycles and its read beats.
     - Unit ``sched`` (weighted shares), case ``sched_few_rows`` (two tenants with two query rows
       beside two with 64, the few-row tenants' share of charged service checked against their
       weight share in every 100,000-cycle window). The case passes at 3.0% against 5% on the
       design with spills ahead and stints (5.04% before). No page is undercharged and no
       context is spilled.
     - Passes
   * - R2-6
     - A chain of FORKs, each child numbered one below its parent and adding one page, keeps
       i + q constant, so every block of the last sequence comes from one list and sits in one
       count sub-bank. A FORK of it sends every count update to that one single-port sub-bank.
     - high
     - A list offset per sequence, set at SEQ_NEW and inherited at FORK. The allocator
       arbitrates the sub-bank collisions that remain.
     - Partly: unit ``page_alloc`` (collisions on one sub-bank from four lanes, a 2,048-page walk
       rotating from an offset). No case times a FORK of a sequence built by such a chain.
     - Passes, covered in part
   * - R3-1
     - Tenants 3 to 6 each stream a 64-row TREE over a 1,024-token prefix at 500 cycles of
       latency, so all four contexts are busy, when tenant 7 rings its doorbell for a one-node
       TREE with an empty prefix. A victim must have no page in flight and must not be the
       context of the current or the next visit. With one-page visits (weight 1, ``QUANTUM``
       256) and four tickets over all contexts, the other contexts each hold a ticket nearly all
       the time. No context is spilled, and the new job waits for a retire. Tenant 7's
       ``ARRAY_CYCLES`` reads 0 at 2,500 cycles after the doorbell (1 expected). In a run with
       seed 74 carried past that check, its TREE completes 66,030 cycles after the doorbell,
       after three of the four jobs. Even with a victim at once, the context is free only after
       the spill's last write response: 500
       cycles of descriptor fetch, 192 to read 64 statistics rows, 1,056 write beats and 500 to
       the last B, then at least 500 for ``par`` and 500 for the first page, 3,248 cycles in all
       against 2,500.
     - high
     - Choose the victim at the doorbell of a tenant without a job and stop its pages, so it
       drains within one page, instead of waiting for a context that happens to be drained.
       Let the new job claim the context when the spill starts, because setup writes only the
       query and mask rows, which a spill does not read, and hold its first page until the spill
       has read the last accumulator row. The start then comes at the later of the victim's drain
       and spill reads, counted from the doorbell (about 770 and 1,248), and the fetch, setup
       and first page (about 1,550), near 2,020 cycles. A context kept free for newcomers while
       tenants outnumber contexts also meets the target, at the cost of one streaming context.
       Built as proposed, with the victim chosen as the context whose last page is oldest, the
       new job's mask writes held as well as its first page, and the hold ended once the spill
       has read the new job's own R accumulator rows. The estimate leaves out the first page's
       500 cycles of read latency after the hold, so a 64-row newcomer still misses.
     - Case ``review_start_latency`` (the same one-node TREE alone passes the same check), which
       passes. Unit ``sched`` checks the hold and the claims of a context being spilled
     - Passes
   * - R3-2
     - Six tenants each send one 64-row TREE (16 nodes, 4 heads) over a 512-token prefix at 200
       to 300 cycles of read and write latency, nothing else running. No TREE completes and the
       progress watchdog stops the run 300,000 cycles after the submissions. The six jobs take
       about 50,000 array cycles in all. It hangs with seeds 74 and 77. Six tenants with
       256-token prefixes at 100 to 300 cycles (case ``review_free_spilled``) and sixteen tenants
       with 160 to 420 tokens (case ``review_spill_sixteen``) complete, so the hang is not simply
       a matter of more jobs than contexts.
     - high
     - A trace of the job table, the visit logic, the tickets and the context states with seed 74
       showed no deadlock. Every context is spilled as soon as its visit ends, so nearly every
       one-page visit waits for a fill of about 1,570 read beats (about 2,400 cycles here), and
       the six jobs advance together. The victim was the lowest drained context, so one tenant
       kept a context for the whole run while five took turns in three. With the watchdog raised
       the six TREEs complete correctly, the first 319,190 cycles after the submissions. A victim
       chosen as the context whose tenant comes last in round order was tried, and it shortened
       the run a little (the first TREE 314,479 cycles after the submissions), but together with
       the context takeover of R3-1 it made the scheduler testbench see a finalize it did not
       expect (seed 1), so it was not kept and the victim is still the lowest drained context.
       The scheduler testbench now
       fails a run in which jobs are live and none changes state or loads a page for 12,000
       cycles, and that check found a second fault: no fill was claimed while a tenant without a
       job had a TREE on its way, even the fill that the round waited for, so the round stood
       still as long as the hint lasted. That fill is now claimed. The case still failed with seeds
       74, 77 and 80. A victim whose tenant's next visit lies furthest ahead, waited for until it
       drains, brought the first TREE about 3.5% sooner with seeds 74 and 77, still past the
       watchdog, and was not merged. Fewer fills per page needed a change of the visit logic
       (see S-5).
     - Case ``review_spill_six``, which passes on the design with spills ahead and stints (see
       S-5). Phase "six jobs on
       four contexts" and the progress check of the scheduler testbench
     - Passes
   * - R3-3
     - A TREE runs on a fork whose last page is partial and shared, so its draft rows first copy
       that page and switch the table entry. While the job is spilled, software writes a second
       root into ``par``. The next fill fails the job with MALFORMED_TREE, as the Spill and fill
       section says, but the copy-on-write stays committed. The TREE attention section says that
       MALFORMED_TREE fails a job before it has any effect, and the model, which checked ``par``
       at dispatch, expects OK. The two sections cannot both hold.
     - medium
     - ``par`` is read once, at setup, and the engine keeps a copy of the parent word with the
       job (the parent store of ``yr_sched_setup``, one 512-bit word for each of the 16 jobs).
       Every fill rebuilds the ancestor masks from the copy and issues no read of ``par``, so a
       change of ``par`` after setup has no effect and a fill fails only with AXI_ERROR, as the
       Interface specification now states. Saving the 64 mask rows in the save area was the other
       fix considered. It was not built, because the save area is full at R = 64 (32,768 bytes of
       accumulator rows and 1,024 bytes of statistics slots in 33 KiB), so the statistics would
       have to be packed and the save-area layout changed, and because the QK array's context
       mask RAM has no read port for a spill. The copy keeps the layout and needs no such port.
     - Cases ``spill_par_rewritten`` (``par`` rewritten to other valid trees while the jobs are
       spilled), ``spill_par_resident`` (``par`` made malformed after setup, before the first
       spill) and ``spill_par_visits`` (``par`` rewritten at three spills of one job), each with
       every TREE allowed one read of its parent array. Case ``review_spill_errors``, whose error
       armed on a second read of one job's ``par`` must not fire. Case
       ``review_par_changed_spilled``, in which the changed job completes with OK and every
       output is scored.
       Phase "spill and fill" of the scheduler testbench, which changes ``par`` of every job after
       its reservation and fails a read of a job's ``par`` after its setup and a mask row at a
       fill that differs from its own model
     - Passes
   * - S-1
     - Newcomer N takes over the drained context of victim V and issues its first page at once.
       With no page ahead in the arrays, N's K data reaches the QK array at about 1,150 cycles
       while N's query bursts land from 1,150 to 1,750, so N's keys are scored against V's query
       and mask rows and N's ``out`` carries V's data. If V's spill then gets SLVERR and V aborts,
       the abort frees the context and a fill writes another tenant's rows over N's live rows. If
       N fails MALFORMED_TREE instead, a fill overwrites V's rows before the spill has read them.
     - high
     - N's first ticket waits at the QK array's input until all its query and mask rows are
       written. A context that has been taken over is freed only when the spill has read its last
       row and the job using it has ended. An abort or error of the victim never frees it.
     - Cases ``review_takeover_empty_prefix`` (newcomers of 16 nodes of 4 heads, 64 nodes and one
       node of 64 heads, each with an empty prefix, so that the first page is also the last),
       ``review_takeover_spill_error`` (SLVERR on the statistics burst of the victim's spill,
       then a second newcomer so that fills follow) and ``review_takeover_malformed`` (a newcomer
       with a second root, then another newcomer, the victim's outputs scored). Every output is
       scored against the golden values. The assertion that no QK of a job reads a query row it
       has not written belongs to the unit. All three pass on the design with the change.
     - Passes
   * - S-2
     - A 16-row victim is taken over by a 64-row newcomer. The spill reads rows 0 to 15 and ends,
       and N's first softmax update and PV write of row 16 wait for a read that never comes.
       Tickets pass through the arrays in order, so every other context's tickets wait behind N's
       first page and the engine stops. A spill that stops after a write error does the same.
     - high
     - A release bitmap per row. A bit is set when the spill reads that row, rows at or above the
       victim's R start set, and every bit is set when the spill ends or is abandoned (error,
       abort, reset).
     - Cases ``review_takeover_rows_up`` (16-row victims, newcomers of 64 rows),
       ``review_takeover_rows_down`` (64-row victims, newcomers of 16 rows and of one row),
       ``review_takeover_spill_error_rows`` (DECERR on the third burst of a 16-row victim's spill
       under a 64-row newcomer) and ``spill_reset_takeover`` (reset during the victim's spill
       writes and during the newcomer's query reads). A stop shows as the progress watchdog. The
       bound on the release bits after a spill's end belongs to the unit. All four pass on the
       design with the change.
     - Passes
   * - S-3
     - Tenant 3, with no TREE job, rings for an APPEND of 2,048 tokens and then a TREE on the same
       sequence. The sequence stays BUSY for about 88,000 cycles while the TREE waits at the ring
       head, and for all that time every stream is held to 9 tags and the marked victim issues no
       page. With tenant 3's completion ring full the wait has no end. ACCEPT or APPEND doorbells
       between TREEs also drain a victim for a command that needs no context.
     - high
     - A victim is marked, and the hold applied, only for a decoded TREE at its ring head that can
       dispatch now. Both are dropped as soon as it cannot.
     - Case ``review_blocked_newcomers``: four tenants stream (one 2,048-token tree measured
       against 85% of cycles with a read beat, three repeating 1,024-token trees) while tenant 4's
       TREE waits behind an APPEND of 2,048 tokens, tenant 5's behind a full completion ring, and
       tenant 6 rings for APPENDs and an ACCEPT. No spill or fill may be counted while they wait,
       and every streaming tenant must have array cycles in every 10,000-cycle window. It fails
       on the design with the change (6 spills while they wait and two tenants starved, then 1
       spill and no starved window once the front end's hint rule was added). With the hint
       only for a TREE at the ring head no spill or fill is counted while the TREEs wait and no
       window is starved, but the measured tree reads a beat in only 82.4% of its cycles against
       85%, so the case still fails (see the known issues).
     - Fix built. ``review_blocked_newcomers`` misses its read-beat share (listed)
   * - S-4
     - Four 64-row jobs are resident and tenants 5 and 6 ring 100 cycles apart. One spill runs at a
       time, so tenant 6's query rows arrive at about 3,800 cycles and it misses 2,500. If it takes
       a drained context early, its first ticket blocks every tenant's tickets until about 4,300.
       With the furthest-next-visit victim for a newcomer, the victim's last page retires about
       1,000 cycles later, which puts even one newcomer at 2,300 to 2,600.
     - medium
     - A newcomer's drain victim is the context whose last page is oldest. Each of two newcomers
       starts once its own query and mask rows are written, and only their softmax and PV updates
       wait for their spills, a bubble of the arrays of up to one spill. The budget is measured
       for one newcomer and for two within one spill.
     - Cases ``sched_start_latency`` (one newcomer at a time) and ``sched_two_newcomers`` (two
       newcomers 100 cycles apart, each start measured from its own doorbell against 2,500
       cycles), both at 500 cycles of latency and 10% R stalls with four 64-row jobs over
       1,536 tokens resident, every output scored, run by ``make perf``. Both fail on the design
       that loads a new job's first page at its claim (figures in the Measured results
       document)
     - Fix built. Both cases miss 2,500 cycles (listed)
   * - S-5
     - Six tenants, four contexts and one-page visits. With the contexts of the current and next
       visits kept and the fill one visit ahead, fills fall at visits 3, 4, 7, 8, 11 and 12,
       three per round of six where an unconstrained optimal cache needs two. With spills on
       demand each fill also waits about 1,250 cycles for its victim's spill reads, so a page
       still costs about 1,800 cycles and ``review_spill_six`` and ``spill_ten_tenants`` run past
       their watchdogs.
     - high
     - The spill unit, whenever it is idle while tenants outnumber contexts, spills the context
       whose tenant's next visit lies furthest ahead, so that every fill finds a free context. A
       visit that needed a fill buys a stint of at least ``STINT`` array cycles (1,536 by
       default), carried as a negative deficit, so that each fill buys at least a fill's length
       of streaming and long-run shares stay exact.
     - Cases ``review_spill_six``, ``review_par_changed_spilled`` and ``spill_ten_tenants`` with
       their watchdogs unchanged, and with ``SPILL_COUNT`` and ``FILL_COUNT`` checked against
       the page-level model of the round in ``dv/scripts/sched_model.py`` (24 to 42, 24 to 42
       and 30 to 51 of each), which pass on the design with the change (27, 30 and 44 of each).
       Case ``sched_fairness`` and its seven companions at ``STINT`` 0
       and 1,536 with ``QUANTUM`` of 256, 512, 1,024 and 2,048, run by ``make perf``, which
       prints the worst relative deviation, the worst deviation in percentage points, the
       no-starvation check and the share of cycles with the array busy for each.
     - Passes. ``sched_fairness`` misses as DR-13 predicts
   * - S-6
     - A spill of one context runs while a new job takes over a second, whose spill queues
       behind it. The second victim aborts before its spill starts, so that spill never reads a
       row. If a taken-over context were freed only when its spill had read its last row, it
       would stay busy after the new job retires, and four such events would leave no context.
     - high
     - A taken-over context is freed when its spill has read its last row or has been abandoned
       (write error, the victim's abort or FREE, reset), and the job using it has ended.
     - Cases ``review_takeover_victim_abort``, ``review_takeover_queued_spill_error`` and
       ``review_takeover_victim_free``, each followed by two sets of four jobs that need every
       context, with ``SPILL_COUNT`` and ``FILL_COUNT`` required not to move
     - Passes on the design without the spill queue, whose takeover waits for the spill to
       start. The queue is not built (known issues)
   * - S-7
     - Two new jobs decode 100 cycles apart. The first one's setup takes the loader's tags, and
       the second one's setup reads get tags only as the first one's free, so its last query
       bursts land about 2,780 cycles after its doorbell.
     - high
     - While a new job's setup is pending, first-page reads wait behind every pending setup read,
       and a setup may use the tags that the capped stream leaves.
     - Case ``sched_two_newcomers``
     - Not built. The case misses 2,500 cycles (listed)
   * - S-8
     - A fill of 25 bursts starts just before a new tenant's doorbell. The descriptor fetch ranks
       below the fill, so the new tenant's descriptor returns after about 3,900 cycles.
     - high
     - Descriptor fetches rank first and have a read tag kept for them. A running fill issues no
       further read while a tenant without a job has a doorbell pending or a new job's
       descriptor or setup reads are outstanding.
     - Read path and KV fetch testbenches (a descriptor fetch gets tag 15 while every other client
       holds all the tags it may, and is never passed over). Case ``sched_fill_newcomer``: six
       tenants with 64-row jobs on the four contexts at 500 cycles of latency and 10% R stalls,
       and a new tenant rung as soon as a fill reads a save area, its start measured against
       2,500 cycles, run by ``make perf``
     - The rank and the kept tag are built and pass. The fill's pause is not built, and
       ``sched_fill_newcomer`` misses 2,500 cycles at 4,644 to 4,892 over seeds 1 to 8 and 4,652 at its own seed (listed)
   * - S-9
     - The hold leaves nine stream tags and the bursts of pages already loaded ahead of the setup,
       and with a block-table miss for the first page the new job starts at about 2,630 cycles.
     - medium
     - The stream's tickets are capped from decode until the setup reads are issued, the setup
       issues its bursts at once, and the new job's first block-table line is looked up at
       decode.
     - Case ``sched_start_cold_table`` (three newcomers whose first table line is not cached),
       block-table cache testbench (touch on a miss, a hit, and racing a fill or a walk)
     - The touch at decode is built and passes its testbench. ``tree_fail_order`` arms one failed
       read of the line, which the touch takes, so its TREE completes OK where the case expects
       AXI_ERROR (listed). The cap is not built. The case misses 2,500 cycles (listed)
   * - S-10
     - Giving up a running fill for a new job costs the round a spill and a whole fill again,
       about 2,900 idle array cycles, to save the new job at most the 300-cycle drain.
     - medium
     - A running fill is never given up, and the new job takes the marked drain victim.
     - Cases ``sched_fairness`` and ``review_blocked_newcomers``, their array-busy shares
     - Built, since the design never gives a fill up. Both cases miss their targets as before
       (listed)
