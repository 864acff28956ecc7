Known issues
============

Every unit testbench in ``make test`` passes, and every planted fault of the table is killed,
waived or proved equivalent (see the Mutation testing document). Sixteen top-level cases fail,
each on a missed target of the specification. They are listed with their reasons in
``dv/tests/known_issues.txt``, and they do not fail CI.

The random cases and the soak found three classes of fault, which are fixed and whose cases pass:
a completion reported ahead of an earlier command on its sequence, the reference model's grant
rule under overlapping commands, and the testbench's view of the draft rows of an aborted TREE
with a failed FREE behind it.

Failing cases
-------------

``fork_latency_500``
   FORK of a 32,768-token sequence at 500 cycles of latency takes 1,917 to 2,194 cycles at the
   ports over seeds 1 to 8 (1,974 at the case's own seed) beside 64-row TREEs and APPENDs of three
   other tenants, against 1,500. Alone it takes 1,358 and 1,365 cycles (``fork_latency_quiet``).
   The cause is given under Missed targets.

``read_share_spread_beats``
   The 64-row tree over an 8,192-token prefix reads a beat in 79.4% to 80.6% of its cycles over
   seeds 1 to 8 (79.8% at the case's own seed) at 300 to 700 cycles of latency with the beats of
   due bursts interleaved, against 85%. The cause is given under Missed targets.

``read_share_spread_bursts``
   The same tree with whole bursts returned in the order they fall due reads a beat in 84.9% of
   its cycles against 85%. It read 85.3% on the RTL before the front end's halt, idle and window
   repairs, which set a fetched descriptor's valid bit a cycle later and hold the allocator during
   POOL_PAGES and RESERVE writes. The cause of the drop was not traced.

``sched_start_latency``
   Three 64-row newcomers start 1,988 to 5,476 cycles after their doorbells over seeds 1 to 16
   (2,832, 4,132 and 3,732 at the case's own seed) against 2,500. The cause is given under
   Missed targets.

``sched_fairness``
   At the default ``STINT`` of 1,536 and ``QUANTUM`` of 256 the worst relative deviation over
   200,000-cycle windows is 92.7% against 5%, with the arrays busy in 33.5% of the cycles. This is
   the miss that design review DR-13 predicts, as explained under Missed targets.

``sched_two_newcomers``
   Two newcomers rung 100 cycles apart start 2,592 to 3,048 and 7,281 to 8,019 cycles after
   their doorbells over seeds 1 to 16 (2,802 and 7,397 at the case's own seed) against 2,500,
   and up to 3,558 and 8,081 in copies of the case with whole bursts in order, four APPENDs a
   prefix or a later ringing time (see the Measured results). Runs at the engine's ports outside
   the project's cases saw the second start up to 8,810 cycles after its doorbell. The second
   waits for the first one's spill before it can take a context over (design review S-4).

``review_blocked_newcomers``
   The measured tree reads a beat in 82.3% of its cycles against 85%, while TREEs of two other
   tenants wait behind a long APPEND and a full completion ring. No spill or fill was counted
   while they waited and no window was starved, so the shortfall is not the held stream. The
   share counts the APPEND's reads as well, and the shortfall was not traced (design review S-3).

``sched_fairness_stint0_quantum1`` to ``sched_fairness_stint1536_quantum8``
   These seven cases run ``sched_fairness`` at other settings of ``STINT`` and ``QUANTUM``, only
   in ``make perf``. Each misses 5% as DR-13 predicts. At ``STINT`` 0 the worst relative
   deviation is 43.9%, 48.6%, 78.4% and 135.8% at ``QUANTUM`` 256, 512, 1,024 and 2,048, and at
   the default ``STINT`` 85.3%, 100.0% and 135.8% at ``QUANTUM`` 512, 1,024 and 2,048. At the
   default ``STINT`` and ``QUANTUM`` 1,024 a weight-1 tenant had no array cycle in one window.

``sched_start_cold_table``
   Three newcomers whose first block-table line is not cached start 2,064 to 5,720 cycles after
   their doorbells over seeds 1 to 16 (2,856, 3,392 and 2,860 at the case's own seed) against
   2,500 (design review S-9). The first page's reads wait behind every pending setup read, so the
   table fill is not on the critical path.

``sched_fill_newcomer``
   A 64-row newcomer rung as soon as a fill reads a save area, with six tenants backlogged on the
   four contexts, starts 4,644 to 4,892 cycles after its doorbell over seeds 1 to 8 (4,652 at the
   case's own seed) against 2,500 (design review S-8). The cause is given under Missed targets.

Missed targets
--------------

Read-beat share with interleaved beats
   At 300 to 700 cycles of latency with interleaved beats each burst arrives over several hundred
   cycles, while the stream's words are delivered in request order. An arrived burst therefore
   waits for older ones, and because the arrays take a group of four tokens in the time the port
   needs to read it, the reorder buffer drains its backlog slowly. Its tags stay held meanwhile,
   so the 12 stream tags no longer cover the latency and the memory is left with no due burst. A
   straight-line estimate needs about 22 stream tags for 85%, more than the 16 IDs of the port.
   Meeting the target needs the arrays to take groups of different pages in any order, which
   changes the scheduler's page tickets. With whole bursts the same tree reaches 84.9%
   (``read_share_spread_bursts``, listed below).

FORK beside other traffic
   The 128 beats of the parent table are read as two 64-beat bursts, and the memory interleaves
   their beats with those of up to 12 stream bursts, so the table arrives over several hundred
   cycles instead of about 140. The count updates need the lines in table order at one line every
   four cycles, so a late table delays the whole walk. The figure ranges over 277 cycles between
   seeds, and a slowdown from the page allocator's count responses, which now leave a cycle
   later, is not ruled out. A read priority for walk bursts, or probing the cache before the table
   arrives, has not been tried.

Fairness
   For one page to be 5% of a weight-1 tenant's service it needs about 20 separate visits in
   every 200,000-cycle window. Sixteen tenants at about 20 visits each, with at least 12 visits in
   16 needing a fill of about 1,570 read beats, need some 400,000 read beats of fills per window,
   twice what the port moves (DR-13). Stints trade a larger deviation for fewer fills, because a
   weight-1 tenant that needed a fill streams six pages in one visit and then sits out about five
   rounds. Each fairness case stops at the missed target, so its drain, final comparisons,
   golden scores and final check are not run.

Start latency
   In a trace of the first newcomer of ``sched_start_latency`` its victim took 565 cycles to
   drain, the setup's 513 beats took 1,470 cycles behind the stream's issued bursts instead of the
   1,070 that the latency and the port allow, and the first page took 450 more cycles behind the
   pages already in the KV fetch unit. A second newcomer waits for the first one's spill, because
   one spill runs at a time and the takeover waits for the spill to start, and a running fill
   issues its reads while a new job waits. The kept descriptor tag leaves a 64-row setup (9
   bursts) one tag fewer beside the held stream. A one-node newcomer beside the same four streams
   misses the target as well: it starts 1,756 to 3,136 cycles after its doorbell, by when it
   rings against the streams and by the memory's order, and above 2,500 at 20,000 cycles after
   the streams' doorbell writes whenever whole bursts return in order (copies of
   ``sched_one_node_newcomer``, see the Measured results). The case itself passes at its own
   timing and seed.

   A running fill is never given up, and the one loader runs one setup or fill at a time, so a
   newcomer that rings as a fill starts can wait for the whole fill. In a copy of
   ``sched_fill_newcomer`` with read triggers added, run on an earlier RTL on which the case
   measured the same 4,784 cycles, the newcomer's descriptor was read 10 cycles after its
   doorbell, its first query row 2,944 cycles after it and its first page 2,959 cycles after it.
   Which part of that wait was the fill and which the victim's drain was not traced.

   A scheduler with a queue of taken-over contexts, a cap on the stream's tickets while a new job
   sets up, a pause of the running fill and a stint for a new job's first visit was built and
   tested, and then taken off again because ``review_takeover_victim_abort`` failed with it:
   ``SPILL_COUNT`` counted a queued spill that was dropped when its victim aborted. Reverting the
   commit that took it off brings it back. On that design ``sched_start_latency`` measured 2,444,
   2,096 and 4,380 cycles, ``sched_two_newcomers`` 2,760 and 6,355, ``sched_start_cold_table``
   2,512, 2,124 and 1,992, and ``sched_fill_newcomer`` 3,084, while the worst relative deviation
   of ``sched_fairness`` rose to 94.1% and its array-busy share fell to 32.6%. Two causes remained
   there. A second newcomer's first group is held at the QK array until its own spill, queued
   behind the first, has read its rows (about 5,000 cycles, one row a burst), and one loader runs
   one setup or fill at a time, so a dispatched job waits for a whole running fill.

CI run time
   The last run of ``bash .ci/run`` from a clean clone passed in 2,081 s on eight cores with no
   other job of its own beside it, over the aim of 30 minutes by 281 s. The top-level cases took
   1,509 s of that as wall time. An earlier run passed in 1,774 s, and another took 2,371 s to the
   end of ``make test`` while other jobs shared the machine, so the figure varies with the load.

Weaknesses
----------

Ring front end and completions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A command's own count changes, the return of a failed command's unused reservation and an
  aborted TREE's draft pages all come before its completion. Another command of the tenant on
  another sequence can be granted those pages and complete first, so software cannot take a
  completion as the moment its pages came back.
* A FORK refused at decode because ``new`` belongs to another tenant does not wait for earlier
  commands on its parent and may complete ahead of them, as the Interface specification allows.
* A TREE's ``par`` is read in whole 32-byte beats, so a parent array that ends less than 32 bytes
  before the end of the tenant's window is read up to 31 bytes past that end. The bytes beyond
  ``nodes`` are not used, but the read reaches memory outside the window.
* The front end touches a TREE's first table line at its first verdict on a TREE that can
  dispatch. A TREE that then waits has touched its line for nothing, and one decided again
  touches it again.
* The new-job hint rises for a TREE at the ring head before the first decode knows whether the
  TREE can dispatch, so a blocked TREE can mark a victim for a few cycles. No case was seen to
  spill for it.
* The hint ``tree_pending_i`` is combinational into the scheduler's drain choice. Registering it
  would cost a cycle of start latency, which already misses its target.

Sequence table and block-table cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Each tenant has one write-back buffer entry, so a second write that must evict one of its
  modified lines waits for the first B, and every miss of the cache waits behind it. No figure of
  ``make perf`` was measured with and without this rule.
* While a tenant holds a failed table line its modified lines stay in the cache, and a set full of
  them is of no use to other tenants. The cache testbench and the Murphi model cover this state,
  but no top-level case arranges it.
* A touch whose fill is out holds the cache's single miss register, so another tenant's stream
  lookup that misses waits for at most one fill. A touch that arrives while another is held is
  dropped, and no case counts how often that happens.

Page allocator and walk engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A TREE job stays live, and pages of its tenant that reach zero stay deferred, from the
  acceptance of its completion until its retire a few cycles later. The Murphi models end the job
  at the completion and were not run again with this order.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the models'
  rule, so pages it frees during job setup are deferred. This is safe and only holds pages longer.
* ``make elab`` warns that a read of the allocator's five-entry response FIFOs can pass the end of
  their storage. The pointers wrap after the fifth entry, so the read never does.

KV write
~~~~~~~~

* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* A TREE that aborts after a FREE of its READING sequence was dispatched leaves its draft pages to
  the FREE. If that FREE's table read fails, the sequence keeps the draft pages and S keeps the
  failed TREE's node count until a later FREE, as the Interface specification states. This also
  happens when the FREE failed before the job aborted, because such a FREE waits for the job to
  retire. ``free_walk_tree_abort`` shows this outcome.
* An abort that meets the table write that switches in a shared page's copy keeps the copy, which
  then counts as committed before the failure. Only the failed first page read of
  ``tree_abort_before_switch`` is seen at the ports to land between the copy and its switch.
  Planted faults M100 and M101 cover the abort input of the KV write unit. No planted fault
  covers the exit of a granted reservation on an error, or the rule that an aborted job keeps its
  first status over the AXI_ERROR of its cancelled reservation, and no test makes a page owner
  mismatch meet that rule.
* A failed setup does not set the job's abort flag. The job keeps the status of its failed setup,
  but other logic that reads the abort flag as the first failure was not reviewed for this case.

Scheduler
~~~~~~~~~

* A newcomer's drain victim can be the tenant whose visit a jump has interrupted. If that tenant
  is spilled and filled before it resumes, its deficit can fall by up to another ``STINT`` + 256
  for each such fill. The credit bound of ``sched_round`` assumes that this does not happen, and
  no test counts how often it does.
* While a newcomer waits for a spill no fill is claimed. In ``sched_two_newcomers`` no page but the
  newcomers' first pages went out for 14,653 cycles. A newcomer's context can also be the next
  spill's victim after one page, which throws its setup away.
* A fill that is running when a new TREE arrives is not stopped, and the new job's setup waits up
  to about 2,000 cycles for it. Stopping it would need the fill's outstanding read words dropped
  in order on the shared read client, and was not built.
* With more backlogged tenants than contexts the loader fills one context after another.
  ``review_spill_six`` ends its jobs at about 600 cycles a page, against 256 for the stream alone,
  and spill traffic (1,056 write beats per spill) has priority over output writes.
* A claim takes ``SAVE_BASE`` as it was one cycle before. Only software that changes
  ``SAVE_BASE`` while a TREE of the tenant runs, which the interface forbids, can see this.

Synthesis and layout
~~~~~~~~~~~~~~~~~~~~

* ``make synth`` meets by 183 ps by the estimate of the layout, but with ideal clocks the
  synthesized netlist misses by up to 126.1 ps at eight endpoints in ``u_sched.u_job``
  (``primed_q`` of tenants 12 and 13, and ``claim_req_q``, ``prime_due_q``, ``has_job_q``,
  ``spilled_q``, ``streaming_q`` and a ``state_q`` bit of tenant 13). Each of these paths starts
  at ``u_cpl.pub_tail_q``. By the RTL it runs through the completion ring room compare and
  ``tree_pending_o`` of ``u_ring_fe``. On the worst one an ``INVx1`` drives 18 loads (70.9 fF) and
  takes 498.5 ps, where the estimate counts the buffers that layout adds on such a net.
  Synthesis needs about 11 GB of free memory.
* A path that has logic in two units, such as the one above, is timed whole by synthesis alone.
  The unit layouts give every port a budget of 444.4 ps, and no check adds the budgets up along
  such a path.
* Synthesis aims at 92% of the period. Without the aim a build that just meets the estimate misses
  by up to 90 ps with ideal clocks. Layout of the whole engine has not confirmed either figure.
* The 65 deep macros (``fakeram7_2048x39``) use 12 or 16 of their 39 columns and cost 128,565
  um\ :sup:`2` of macro area over small tiles. No floorplan for the 302 macros has been tried.
* The reorder buffer's command register holds each read tag a cycle longer, which costs 0.1
  point of ``target_read_beats``. Freeing a tag at the pick failed the read path and KV fetch
  testbenches and was not kept.
* ``yr_kv_write`` passes its layout only with a hold margin of 20 ps. Without it, hold at BC
  missed by 1.2 ps into a ``fakeram7_64x256`` write-data pin. With it, hold at BC is +17.0 ps.
* ``yr_sched`` passes its layout only with many hold buffers: 121,930 cells by synthesis and
  234,834 after layout, of which 88,915 are hold buffers (76,691 from the clock tree step and
  12,224 from global routing). The port clock takes its early latency from BC and its late latency
  from WC, which makes port paths about 210 ps pessimistic. The stock flow keeps both corners in
  one timing mode, so they cannot be given latencies of their own. How many of the buffers pad
  port paths was not counted.
* The port clock's early latency is the soonest arrival of the clock tree at the registers, and
  its late latency the router's timer takes as the last early arrival rather than the last late
  one. Taken as the last late arrival, hold at the ``release_stat_o`` outputs of ``yr_sched``
  would miss at BC by 9.8 ps. Port timing stays a budget against a neighbour with a tree like this
  one, which the whole engine's clock tree may not match.
* At BC the fast cell library sets a minimum load on some outputs that many nets do not reach (for
  example 2,209 driver pins of ``yr_seq_table``), so those delays come from below the tables. No
  check judges minimum capacitance.
* ``yr_fork_cow`` routes without violations only with its four register files placed by hand.
  The script stops with an error on any other macro count, so a change of the unit's memory must
  be followed there.
* The whole ``yr_engine`` and the full-size QK and PV arrays are not laid out. The fan-out to 128
  lanes, the wires across a full-width array, the four 128-input adder trees behind the lane
  registers and the full width of the context rows are timed by synthesis alone. The part
  layouts time each part against the port budgets of the constraints.
* The array layouts at fewer lanes keep the product's ports, so most input bits above the lanes
  have no load, and 30 of the 32 output writer macros of ``yr_pv_array_8`` are written with
  constant zeros.
* The reduced sizes have selects three levels shallower and page identifiers two bits narrower,
  whose full-size depth is timed by synthesis alone. At those sizes the field RAM of
  ``yr_seq_table`` is built from flops rather than four ``fakeregfile_128x64``, and each RAM of
  ``yr_page_alloc`` is one ``fakeram7_2048x39`` deep rather than two, so no layout contains the
  four register files or the tile selects of those RAMs. The reduced build packs 14-bit page
  identifiers into table lines, so it serves layout and the unit testbenches only.
* The platform gives each RAM macro one Liberty view, at the typical corner (25 C, 0.7 V), so the
  layouts time setup and hold at macro pins against those figures at both WC and BC. This touches
  the ten layouts with macros. The tightest hold at BC of ``yr_page_alloc`` ends on a macro pin.
* No layout contains the top level of ``yr_engine`` itself: the reset synchronizer, the two
  dispatch queues, the record of each tenant's last table fault, the ring masks, the event sums
  and the idle flag (3,392 flops, about 14,500 cells when synthesized apart), the reset net to
  every unit and the wires between units. ``make synth`` times them with ideal clocks and
  estimated wires alone.
* Units with many port bits have dies sized by their pins (``yr_ring_fe`` at 6% utilization,
  ``yr_regs`` at 10%), so their layouts say little about their internal wires.
* The gate-level runs cover one case on one seed, with netlists of synthesis rather than layout,
  without timing, and with units synthesized alone. No run has all netlists at once or a control
  unit beside a datapath unit, and how the simulator starts the flops of the cell models was not
  examined. ``make gls-engine`` needs about 20 GB of free memory and has not run a case. The
  reduced netlist of ``make synth-x-start`` passed only the reset check, with every data input
  at 0.

Testbench and reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Where commands overlap, the reference model bounds each tenant's charge on its own, so a wrong
  POOL_EMPTY or QUOTA_EXCEEDED under heavy overlap can pass.
* The completion order checker matches an outcome to the oldest command in flight with the same
  ring slot and ``seq``, so a reorder between two such commands could be hidden. It is bound only
  in RTL builds.
* The order check judges an earlier command in flight on the model as it stands, so a status that
  the model allows only through uncertainty can make it take a command that failed at decode for a
  dispatched one. An earlier command that failed at decode is not ordered against later ones.
* When a TREE fails while its draft rows are written and the FREE behind it fails too, the
  testbench cannot tell whether the FREE found the sequence READING. It accepts any access to
  those pages until the outcome is decided, and ``free_walk_tree_early_abort`` checks it directly.
* The reference model follows a TREE that aborts with a FREE of its READING sequence pending only
  when that FREE's descriptor was read before the abort. No case arranges the other order.
* After a failed ACCEPT the model keeps the draft rows, which the Interface specification calls
  undefined. ``axi_errors_accept`` drops them with an ACCEPT of the empty path.
* The harness checks that a shared page's copy left by a failed command is committed or undone,
  but not when. Where another running command could take the returned copy the check is skipped,
  and a copy whose own write failed is caught only by the final count of every page.
* The attribute check tells a walk read from a cache fill by length, so a one-beat table read
  during a FORK or FREE is accepted with either QoS. In ``wb_isolation`` only one write-back of
  tenant 3 fails, because its buffer entry keeps the failed line.
* The FP32 model of ``golden.py`` rounds exp2 and the reciprocal correctly, where the primitives
  are within 0.6 ulp. A fault that moves fewer than 0.1% of elements by less than 8 ulps is caught
  only by an unspilled twin or ``repeats compare``. Eleven spill cases have a twin, and a TREE
  after an APPEND, FORK or ACCEPT on its sequence has none.
* In ``review_spill_six`` two of 49,152 elements lie beyond 2 ulps (worst 11.33 ulps). Both equal
  their unspilled twin and the FP32 model, so they are rounding of outputs that cancel to near zero
  (Top-level verification document, Far elements and the FP32 model).

Verification not done yet
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``make formal`` proves the reorder buffer only to 14 cycles, the free list to 12 cycles for 8
  pages and 2 tenants, the page allocator as a whole to 18 cycles and the block-table cache to 32
  cycles. A page is first reused at step 11, and the cache proof does not reach an answered
  write-back of an evicted line. ABC ``pdr`` and k-induction gave no result in 5 to 15 minutes,
  and no helper invariants have been written.
* The scheduler's proofs leave its loader and spill engine free, and prove the service bound only
  while no interrupted tenant is filled (Top-level verification document, Not proved).
* Formal proofs and layout have not been run on the whole design. The top-level cases count no
  coverage in the floating-point primitives, adder trees and array lanes, whose points come from
  their unit testbenches. The full-size netlist has not been proved equal to the RTL or
  simulated, and its hold is not timed.
* The Murphi models were cut to 3 pages and a count limit of 2 to run within five minutes.
* The access class is checked against each address only at the top level (Top-level
  verification document, Access attributes). The unit testbenches check only the class of each
  request.
* The assertions of S-1 and S-2 are not visible at the ports, and the top-level cases see them
  only through scored outputs and the watchdog.
* Eight spill cases get their spills from the victim rule at ``STINT`` 0 with a long visit, which
  outlasts the fill and spill in progress at the cases' latencies of 30 to 120 cycles, not by a
  rule. Four of them were not timed.
* Which context a newcomer marks is not visible at the ports, so ``sched_victim_ends`` shows it
  only indirectly.
* The scheduler testbench bounds a visit only after a page of its own tenant while another
  tenant is due, and does not bound a tenant that streams alone. It times the claim of a free
  context only for a new job after a takeover, and cannot tell a claim that meets a spill's last
  row request from one a cycle later. M75 and M80 are killed only by the assertions
  ``a_deficit_floor`` and ``a_unlock_drained``, because the testbench has no model of the deficit.
* The walk engine testbench does not time a parked FREE of an empty READING sequence.
* No top-level case makes a spill's long burst, requested before a takeover, wait for the write
  port past the new job's setup.
* ``dv/scripts/sched_model.py`` draws its times per page, so its ranges are not a bound over
  every timing.
* No case moves ``SAVE_BASE`` between two spills of one job, for which the specification states
  no outcome, or makes sure that a job is spilled before its first page.
* Resets land in the middle of a unit only as closely as fixed waits allow, and the harness does
  not check which operation was in progress.
* ``free_during_tree`` checks counts 2,000 cycles after the FREE is fetched, a wait chosen for
  the walk's one table read.
* When two running TREEs share an ``out`` range, a write there is charged to neither.
* No case makes a job fail for certain while it is spilled, because the engine chooses the
  moment of the spill. ``spill_mix_draft_failure`` does not arrange a draft-row failure between a
  spill's end and the next fill, and ``spill_fill_abort_free`` relies on the walk's table read at
  40 to 80 cycles.
* Two faults in one cycle are checked only in the register testbench. ``ARRAY_CYCLES`` of a
  failed TREE and ``SPILL_COUNT`` are checked within a range, and the wrap of the event counters
  is not simulated.
* The register driver overlaps a read with a write only in the same cycle. ``port counters``
  accepts a reading that misses the last two cycles of events, and ``FAULT_COUNT`` is read only
  at the end of a case.
* ``RREADY`` and ``BREADY`` are held high, so the memory cannot see R beats or B responses
  refused. No case writes ``DBG_PAGE`` while the previous read is not done.
* No directed case reproduces the reordering that ``random_errors`` found.
* The read path testbench prints, and does not check, its shares with whole bursts in random
  order and at 300 to 700 cycles of latency.
* ``sched_one_node_newcomer`` rings its one-node newcomer once, 20,000 cycles after the streams'
  doorbell writes, with the beats of due bursts interleaved, and passes (1,848 to 2,284 cycles
  over seeds 1 to 32). Copies of it rung later or with whole bursts in order miss the target (see
  Start latency), and no case of ``make test`` fails on that miss.
* No case times a FORK while every context streams a 64-row job. ``fork_latency_500`` has three
  streams beside it.
* The run time of ``fork_latency_quiet`` has not been measured.
