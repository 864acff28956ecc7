Known issues
============

Every unit testbench in ``make test`` passes, and every planted fault of the table is killed,
waived or proved equivalent except M57 (below). The top-level cases listed below fail. The list holds those cases, the missed targets and the
weaknesses found by tests or by reading the design. Failing cases that do not fail CI are listed,
with their reasons, in ``dv/tests/known_issues.txt``.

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
  64-row job has its first array cycle 3,344 cycles after its doorbell against 2,500 (16,980
  before the new job could take over a context being spilled). A trace of the AXI port in that
  run, counted from the doorbell, shows where the time goes:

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
* ``sched_fairness``: the worst relative deviation over 20 windows of 200,000 cycles is 28.3%
  against 5% (tenant 14 at weight 3 got 5.38% of the array cycles against 7.5%), and the worst
  deviation 2.12 percentage points. No tenant went without service in any window. The best figure
  so far is 27.3%, measured before a new job could take over a context being spilled. The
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

These cases come from the design review of spill and fill (rows R3-2 and R3-3) and fail against
the design as it stands. ``review_start_latency`` (R3-1) passes since a new job takes over a
context as its spill starts.

* ``review_spill_six``: six 64-row jobs over 512-token prefixes at 200 to 300 cycles of latency
  hang, and no TREE completes within the 300,000-cycle progress watchdog. This is a hang of the
  scheduler with more jobs than contexts, and it is still there after the scheduler's last
  change. Its cause has not been traced. Six jobs over 256-token prefixes and sixteen jobs over
  160 to 420 tokens complete (``review_free_spilled``, ``review_spill_sixteen``).
* ``review_par_changed_spilled``: a parent array made malformed while its job is spilled fails the
  job with MALFORMED_TREE at the next fill, after its copy of a shared partial page is committed,
  which the TREE attention section rules out.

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

* A fill that is running when a new tenant's TREE arrives is not stopped. The new job's setup
  waits for it, up to about 2,000 cycles at 500 cycles of latency, which alone can exceed the
  2,500-cycle start-latency target.
* With more backlogged tenants than contexts a context is spilled at the end of every visit, so a
  job of a weight-1 tenant is spilled and filled once per page. Spill traffic (1,056 write beats
  per spill) has priority over output writes at the write port.
* The ancestor masks are rebuilt from ``par`` at every fill rather than saved, so ``par``, like
  ``q``, must stay unchanged until the TREE completes. A changed ``par`` that no longer validates
  fails the job with MALFORMED_TREE late, after its draft rows are written.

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

Synthesis of the full-size design reaches 2.222 ns at the ASAP7 slow corner by the estimate of
the layout, as ``doc/results.rst`` records. These points remain.

* ``make synth`` needs about 9 GB of memory. On the shared machine two of its four full-size runs
  were stopped for lack of memory, one while it wrote the unit paths and one while mapping. Run it
  where 10 GB are free.
* The figures were taken with ``make synth SYNTH_ARRAY_BITS=5120``, because the tag array of the
  block-table cache then held 5,120 bits of flops, over the 4,096-bit limit that synthesis and
  the stock layout flow set on arrays built from flops. The tags of each way are now kept in an
  array of their own (64 lines of 20 bits), and the cache testbench passes with that change, but
  ``make synth`` with its default settings has not been run again since.
* The clock is met by an estimate of the layout that counts buffer trees on nets of high fan-out.
  Timed with ideal clocks and no such buffers, the netlist misses the clock in seven instances,
  by up to 1,388 ps. Layout has to confirm each of them:

  .. list-table::
     :header-rows: 1

     * - Instance
       - Slack (ps)
       - Start and end
       - Suggested change
     * - ``u_pv_array``
       - -1,388.5
       - ``u_out.wr_ptr_q[0]`` to ``u_out.rd_ptr_q[5]`` in ``yr_out_writer``, through two nets of
         some 40 loads each
       - copy the write pointer for the metadata writes, so that the planning compare reads a
         lightly loaded copy
     * - ``u_page_alloc``
       - -356.6
       - ``u_take.u_slot.out_q[0]`` to the chip enables of the free-list macros
       - not examined yet
     * - ``u_seq_table``
       - -276.9
       - ``u_ring_fe.cmd_q[289]`` to ``tenant_q[1176]``
       - not examined yet
     * - ``u_ring_fe``
       - -214.7
       - ``tenant_q[3]`` to ``format_bad_q``
       - none needed while the estimate keeps 86 ps
     * - ``u_qk_array``
       - -169.1
       - ``diff_s1_q[2]`` to ``sum_s2_q[27]`` of an adder in a ``g_token[3]`` tree
       - move the alignment shift of ``yr_fp32_add`` into its first stage, so that the second
         holds only the add
     * - ``u_softmax``
       - -110.4
       - the same adder stage in ``u_prob_sum``
       - as for ``u_qk_array``
     * - ``u_sched``
       - -81.0
       - ``u_issue.cur_q[2]`` to ``u_issue.credit_q[23]``, 36 cells
       - not examined

  None of these changes was made, because every path meets the clock by the estimate.
* The design holds 737 RAM macros, 512 of them ``fakeram_512x8`` in the page allocator's free
  lists and 164 ``fakeram7_64x256``. A floorplan for that many macros has not been tried, and a
  layout of the whole block will need one.
* ``yr_pv_array`` has not been synthesized alone. Its figures come from the full-size run only.

Weaknesses
----------

* Planted fault M57 survives. It lets the KV fetch unit leave its page-owner check without the
  count port's handshake, which drops the request only when that port refuses the unit in that
  cycle. No top-level case has produced such a refusal, including ``fork_beside_stream``, which
  was written to make FORK and FREE walks meet the stream on the count lanes, and no unit
  testbench compiles ``yr_kv_fetch``. It is listed in ``dv/mutants/known_survivors.txt`` and does
  not fail ``make mutants``. A unit testbench of the KV fetch unit with a stalling count port
  would catch it.
* A table line whose write-back failed stays in the cache's write-back buffer until FREE of its
  sequence. While all eight entries hold such lines, every table write that must evict a modified
  line fails its command with AXI_ERROR, whichever tenant issued it. One tenant that never frees
  a faulted sequence can therefore make other tenants' APPEND and TREE commands fail. The cache
  unit test and the Murphi model cover this state, but no top-level case fills the buffer with
  failed lines.
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* A FORK whose count update overflows withdraws the lane requests that the page allocator has
  not taken yet, and the count-lane sharing then issues the stale request of the walk on a
  shared lane, so a page count can change that no table names. The page allocator's handshake
  forbids a withdrawn request. The walk engine testbench shows it with ``+overflow_stall`` (for
  example seed 2) and otherwise keeps the lanes ready while such a FORK runs. The top-level suite
  has not hit it.
* A command that fails at decode while another command on its sequence is finishing can report
  the sequence length from a few cycles before that command finished.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.

Verification not done yet
-------------------------

* Resets land in the middle of a unit only as closely as fixed waits after the descriptor fetch
  allow. The harness prints the reads and writes outstanding at each reset, but it does not
  check that the walk, write-back or copy was in progress at that cycle.
* ``free_during_tree`` checks the counts 2,000 cycles after the FREE is fetched, because its
  table walk alone takes one read at 400 to 500 cycles of latency. The check came 500 cycles after
  the fetch before, which passed only while the walk's table read was issued at once, and failed
  once the stream held more read tags.
* When two running TREEs share an ``out`` range, a write there is charged to neither, so the
  check that a failed TREE leaves ``out`` untouched does not cover that case.
* Line and branch coverage, formal proofs and layout have not been run on the whole design. The
  synthesized netlist has not been proved equal to the RTL, has not been simulated, and its hold
  times have not been checked, because synthesis does not time hold.
* A job that fails while it is spilled (a draft-row write that fails before its fill) is not
  arranged by any top-level case, because the engine chooses the scratch pages.
* The Murphi models were cut to 3 pages and a count limit of 2 to stay within five minutes, as
  the Protocol models document describes.
* Several faults in one cycle are checked in the register testbench with driven event counts.
  The count that the ring front end forms has no test of its own, and no top-level case makes two
  faults meet in one cycle.
* ``ARRAY_CYCLES`` is checked at the ports of the register block and the QK array. At the top
  level only ``review_start_latency`` reads it, for a job of one array-busy cycle.
* The wrap of the event counters and of ``ARRAY_CYCLES`` from ``0xFFFF_FFFF`` to 0 is not
  simulated.
