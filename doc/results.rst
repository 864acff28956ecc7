Measured results
================

Every figure below was printed by the make target named beside it. The simulation figures were
taken on the RTL with the macro simulation models, and the synthesis figures on the netlist of
``make synth``. Targets are the specification's. The layout figures are those of ``make pnr``,
on units laid out alone.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Specification
     - Measured
     - Target that measured it
   * - Read-beat share, 64-row tree over an 8,192-token prefix, 500-cycle latency, 10% random
       R stalls
     - at least 85%
     - 87.3% of the cycles from doorbell to completion with the beats of due bursts
       interleaved in the last run of ``bash .ci/run`` (87.5% earlier), 87.9% with whole bursts
       in order. A stream limit of 14 tags while the other
       read clients were quiet gave 87.2% and 87.9%, and was removed (see Read path, Throughput)
     - ``make perf`` (cases ``target_read_beats``, ``read_share_fixed_500``)
   * - The same tree at 300 to 700 cycles of latency, 10% random R stalls
     - at least 85%
     - 85.5% with whole bursts in the order they fall due. 79.3% with the beats of due bursts
       interleaved, which misses the target (see Known issues). The removed 14-tag limit gave
       86.0% and 81.1%
     - ``make perf`` (cases ``read_share_spread_bursts``, ``read_share_spread_beats``)
   * - FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R stalls, at the
       ports (descriptor's last R beat to the completion's W beat)
     - at most 1,500 cycles
     - 1,359 cycles alone, 1,914 to 2,236 cycles beside TREE jobs and APPENDs of three other
       tenants in the recorded runs (missed, see the known issues), 1,356
       cycles after a FORK and FREE chain through 16
       sequence numbers, and not met by the other walk designs measured (see below)
     - ``make perf`` (case ``fork_latency_500``)
   * - FORK of a 32,768-token sequence at 20 to 60 cycles of memory latency
     - at most 1,500 cycles
     - 709 cycles at the ports with table write-backs outstanding, 816 cycles beside three
       APPENDs of the same tenant
     - ``make perf`` (case ``fork_timing``)
   * - FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R stalls, alone
       and after a FORK and FREE chain, with no other tenant
     - at most 1,500 cycles
     - 1,359 cycles alone and 1,366 after the chain, in a run of ``bash .ci/run`` on the design
       with the scheduler change. The same FORK beside three other tenants took 2,075 cycles in
       that run (``fork_latency_500``, missed)
     - ``make perf`` (case ``fork_latency_quiet``)
   * - Outputs within 2 BF16 ulps of float64
     - at least 99.9%
     - 99.9830% in the worst of the 94 cases with scored outputs (``free_walk_tree_abort``), in a
       run of ``bash .ci/run`` on the design with the scheduler change
     - ``make test``
   * - Fairness, 16 tenants at weights 1 to 4
     - within 5% of the weight share per 200,000-cycle window
     - worst relative deviation 81.0% at the default ``STINT`` of 1,536 and ``QUANTUM`` of 256
       (tenant 8 at weight 1, 4.52% of the array cycles against 2.5%), worst deviation 2.71
       percentage points, no tenant without service in any of the 20 windows, array busy in 33.4%
       of the cycles. 26.6% before stints. At ``STINT`` 0 the case gave 24.3% (18.4% busy). The
       other settings are in the Scheduler document (Choosing STINT and QUANTUM). Missed, see
       the known issues
     - ``make perf`` (cases ``sched_fairness`` and ``sched_fairness_stint*``)
   * - Start of a newly backlogged tenant, all four contexts busy, 500-cycle latency, 10% R
       stalls
     - within 2,500 cycles of its doorbell
     - 3,024, 2,116 and 2,036 cycles for three 64-row newcomers in turn (upper bound, polled
       every 8 cycles or less), and 2,796 and 4,611 cycles for two newcomers rung 100 cycles
       apart, in runs of ``bash dv/scripts/run_top.sh`` on the design that loads a new job's
       first page at its claim. 3,384, 5,684 and 5,576, and 3,432 and 5,163, in a run of
       ``bash .ci/run`` on the design before it, and 3,092 before the scheduler change. Missed,
       see the known issues
     - ``make perf`` (cases ``sched_start_latency``, ``sched_two_newcomers``)
   * - Start of a one-node TREE of a newly backlogged tenant, alone and with four 64-row jobs
       streaming, 500-cycle latency
     - ``ARRAY_CYCLES`` reads 1 at 2,500 cycles after its doorbell
     - met in both parts
     - ``make test-top`` (case ``review_start_latency``)

Scheduler shares
----------------

These cases check a share against the weight share in every 100,000-cycle window stepped by
10,000 cycles. The share is of array-busy cycles, and for jobs of two query rows of charged
service (array cycles times 64 / 2).

.. list-table::
   :header-rows: 1

   * - Case
     - Figure
     - Target that measured it
   * - ``sched_short_jobs`` (DR-7), four tenants at weight 1, one of them with short jobs
     - the short-job tenant takes 15.0% to 17.6% of the array cycles against a weight share of
       25%, the others 26.8% to 28.6%
     - ``make test-top``
   * - ``sched_few_rows`` (R2-5), two tenants with two query rows beside two with 64
     - worst relative excess of the few-row tenants' charged service 3.0% against 5% on the
       design with spills ahead and stints (a pass). 5.04% (26.26% of the service against 25%)
       in an earlier run of ``make test``, and 6.7%, 5.5% and 4.5% on earlier designs
     - ``make test-top``
   * - ``sched_blocked_rings`` (R2-4), 64-row tree over 8,192 tokens beside three blocked rings
     - read beats in 86.5% of the cycles against 85%
     - ``make test-top``

``sched_short_jobs`` was run on the design before the change that starts a spill at a new
tenant's doorbell, and ``sched_blocked_rings`` before spill and fill and ``ARRAY_CYCLES`` were
merged. None of the three
spills a context.

FORK designs at 500 cycles of latency
-------------------------------------

Three designs of the table walk were measured with the cases of ``make perf``, run through the
top-level runner on 3 jobs. The first is the one in the design. The other two hold the stream to
9 read tags while a FORK or FREE walk reads its table and were reverted, because each made a
figure worse. A version with eight 16-beat table bursts was replaced before it was measured,
because only 7 tags are left while the stream is held, so its last burst would have waited for
one of the walk's own tags and a second memory latency. All three passed ``fork_timing``, ``fork_during_cow``, ``count_overflow``,
``wb_walk_merge``, ``slot_reuse``, ``target_read_beats``, ``serving_step`` and ``random_mix``.

.. list-table::
   :header-rows: 1

   * - Table walk
     - FORK alone
     - After the FORK and FREE chain
     - Beside three other tenants
     - ``fork_timing``
     - Read-beat share
   * - Two probes in flight, two 64-beat table bursts (in the design)
     - 1,359
     - 1,365
     - 1,914
     - 709, 816
     - 87.2%
   * - Stream held during table reads, four 32-beat table bursts
     - 1,431
     - 1,427
     - 1,901
     - 709, 818
     - 87.2%
   * - Stream held during table reads, two 64-beat table bursts
     - 1,359
     - 1,382
     - 1,960
     - 709, 816
     - 87.2%

FORK figures are cycles at the ports of case ``fork_latency_500`` (target at most 1,500). The
read-beat share is that of ``target_read_beats``, in which no walk runs.

``fork_latency_quiet`` measures the first two of these FORKs with no other tenant, and it fails
above 1,500 cycles. One run of the case alone on the current design, with the harness of
``make test-top`` built without coverage, measured 1,356 cycles alone and 1,363 after the chain,
and passed after 830,132 cycles. ``make perf`` and ``make test-top`` run it as well.

Unit figures
------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Figure
     - Target that measured it
   * - Stream datapath
     - 64 cycles per group of 4 tokens at 64 query rows, no bubble over 30 groups, and
       at least 99.998% of outputs within 2 ulps
     - ``make test-datapath``
   * - exp2
     - at most 0.520 ulp over [-150, 0]
     - ``make test-fp_exp2``
   * - Reciprocal
     - at most 0.507 ulp over [1, 65536]
     - ``make test-fp_recip``
   * - Page allocator
     - 2,048 count increments in 517 cycles on four lanes
     - ``make test-page_alloc``
   * - Read path alone, 10% R stalls
     - At 500 cycles of latency, 89.7% to 90.1% with bursts returned in request order, 89.8% to
       90.4% with beats of all due bursts interleaved, 83.2% to 86.3% with whole bursts in random
       order. At 300 to 700 cycles, 80.6% to 84.3% interleaved and 81.3% to 85.4% with whole
       bursts in random order (the last three printed, not asserted)
     - ``make test-rd_path``
   * - Scheduler, weights 1, 2 and 3 on three contexts
     - shares of 0.162 to 0.165, 0.330 to 0.332 and 0.504 to 0.508
     - ``make test-sched``
   * - Protocol models
     - page sharing 1,333,110 states, block-table cache 822,722 states (with failed
       write-backs), no error
     - ``make model``
   * - Planted faults
     - 42 of the 43 rows with a unit testbench killed, M45 waived; M25 (waived) and M34 (proved
       equivalent) not run at the top level. M55 to M57, moved to the KV fetch testbench
       afterwards, killed by ``bash dv/mutants/run.sh M55 M56 M57``
     - ``bash dv/mutants/run.sh`` (the unit rows of ``make mutants``)

Synthesis
---------

The full-size ``yr_engine`` is synthesized for ASAP7 with the RVT cells of the slow corner and
timed there at 2.222 ns (450 MHz), with the constraints in ``syn/yr_engine.sdc``. Synthesis aims
at 92% of that period. Timed with ideal clocks, the slice multipliers come out 100 to 170 ps
later than by the estimate of the layout, so a build that only just meets the estimate misses
there, and the aim covers that. The period in the constraints is unchanged, and every slack below
is against 2.222 ns.

Synthesis times each path twice. The estimate of the layout counts the buffer trees that layout
builds on nets of high fan-out, wire loads and the clock tree, and is the figure that ``make
synth`` passes or fails on. The timing with ideal clocks takes every net as the netlist drives it,
before any buffering.

``make synth`` was run three times around the sixth pass below, which changed only the
scheduler: before the pass, during it (before a retire was freed from the dispatch and the job
flags were loaded without it), and on the design as it stands. Synthesis writes the same netlist
for the same design, but a small change of the design moves the figures by about 100 ps anywhere
in the engine, so the worse of the last two runs is the one to quote: 84 ps to spare by the
estimate and -83.1 ps with ideal clocks.

.. list-table::
   :header-rows: 1

   * - Figure
     - Design as it stands
     - During the sixth pass
     - Before the sixth pass
     - Target that measured it
   * - Worst setup slack, estimate of the layout
     - +171 ps, met
     - +84 ps, met
     - +197 ps, met
     - ``make synth``
   * - Worst setup slack, ideal clocks and unbuffered nets
     - -29.9 ps in ``u_pv_array`` (``u_axi_wr.w_client_q`` to ``u_out.rd_addr_q``), total
       -30.7 ps over two endpoints. Every other instance meets the clock
     - -83.1 ps in ``u_seq_table`` (``u_ring_fe.cmd_q`` to ``tenant_q``), total -23,738 ps over
       1,268 endpoints: 1,246 in ``u_seq_table``, 18 in ``u_sched`` and two each in
       ``u_qk_array`` and ``u_softmax``
     - -6.7 ps in ``u_sched`` (``u_issue.cur_q`` to ``u_issue.credit_q``), total -6.7 ps. Every
       other instance meets the clock
     - ``make synth``
   * - Cells
     - 3,166,122, of them 543,236 flops
     - 3,163,039, of them 543,236 flops
     - 3,160,604, of them 542,999 flops
     - ``make synth``
   * - RAM macros
     - 302
     - 302
     - 302
     - ``make synth``
   * - Area
     - 933,800 um\ :sup:`2` (macros 494,814, flops 162,055, other cells 276,931)
     - 932,978 um\ :sup:`2` (macros 494,814, flops 162,046, other cells 276,118)
     - 933,091 um\ :sup:`2` (macros 494,814, flops 161,988, other cells 276,289)
     - ``make synth``
   * - Wall time and peak memory, three threads
     - 12 minutes 41 seconds, 10.7 GB
     - 28 minutes 2 seconds, 11.3 GB
     - 25 minutes 2 seconds, 10.6 GB
     - ``make synth``

The latest path by the estimate runs from the ring front end's operand window (``win_low_q``) into
``format_bad_q`` in all three runs. In the run during the pass the front end's dispatch decision
came out slower, and the paths from its command register (``cmd_q``) through the decision missed,
into the sequence table's entries and into the scheduler's registers that a dispatch or a lock
update writes. In the run on the design as it
stands those paths meet (+253.4 ps in ``u_seq_table``), and the only misses are two bits of the PV
array output writer's read address, which the write port's client choice steers. That path had
+12.5 ps before the pass, and neither unit was changed. The scheduler's worst path, +24.5 ps, runs
from the completion unit's ring tail (``u_cpl.pub_tail_q``) through the front end's new-job hint
into the choice of a context to drain (``u_ctx.drain_ctx_q``), 51 cells.

After the fifth pass and before the scheduler's spill-ahead changes, the design met the estimate
with 306 ps to spare, and only ``u_sched`` missed with ideal clocks, by 83.4 ps.
The run before the fifth pass, with 757 RAM macros, missed the clock by 56 ps by the estimate of
the layout, on the path from the ring front end's descriptor buffer into ``format_bad_q``, and by
474 ps with ideal clocks, in ``u_sched``. It counted 3,135,865 cells, 535,588 of them flops, in
799,586 um\ :sup:`2`. The run before that met the clock with 111 ps to spare (3,045,455 cells,
783,101 um\ :sup:`2`).

The worst endpoint of each instance of the top level, timed by synthesis with ideal clocks and
unbuffered nets:

.. list-table::
   :header-rows: 1

   * - Instance
     - Before the sixth pass (ps)
     - During it (ps)
     - Design as it stands (ps)
     - Endpoint as it stands
   * - (top level)
     - +749.9
     - +719.2
     - +707.0
     - ``fault_seq_q[116]``
   * - ``u_axi_wr``
     - +1066.9
     - +954.2
     - +960.9
     - ``u_axi_wr.u_aw_slice.skid_q[9]``
   * - ``u_count_share``
     - +727.4
     - +796.4
     - +829.3
     - ``u_count_share.g_lane[1].g_shared.u_owner.count_q[3]``
   * - ``u_cpl``
     - +371.5
     - +245.7
     - +290.6
     - ``u_cpl.req_q[53]``
   * - ``u_fork_cow``
     - +464.1
     - +408.1
     - +398.1
     - ``u_fork_cow.table_q[39]``
   * - ``u_fork_queue``
     - +607.0
     - +346.5
     - +633.6
     - ``u_fork_queue.count_q[1]``
   * - ``u_kv_fetch``
     - +317.2
     - +175.9
     - +213.5
     - ``u_kv_fetch.u_rd_path.u_deliver.count_q[4][4]``
   * - ``u_kv_write``
     - +364.5
     - +196.5
     - +233.7
     - ``u_kv_write.u_cmd_ctx.value_q[38]``
   * - ``u_kvw_queue``
     - +669.9
     - +295.2
     - +557.9
     - ``u_kvw_queue.storage_q[1][396]``
   * - ``u_page_alloc``
     - +114.1
     - +174.3
     - +209.3
     - ``u_page_alloc.u_quota.used_q[168]``
   * - ``u_pv_array``
     - +12.5
     - +14.6
     - -29.9
     - ``u_pv_array.u_out.rd_addr_q[5]``
   * - ``u_qk_array``
     - +181.0
     - -28.5
     - +155.6
     - ``u_qk_array.g_token[3].u_scale_mul.high_high_s1_q[23]``
   * - ``u_regs``
     - +211.5
     - +313.7
     - +326.0
     - ``u_regs.u_write.reserve_room_q[20]``
   * - ``u_ring_fe``
     - +152.1
     - +52.7
     - +86.9
     - ``u_ring_fe.format_bad_q``
   * - ``u_rst_sync``
     - +1793.4
     - +1793.4
     - +1793.4
     - ``u_rst_sync.stage_q[0]`` (reset pin)
   * - ``u_sched``
     - -6.7
     - -50.2
     - +24.5
     - ``u_sched.u_ctx.drain_ctx_q[0]``
   * - ``u_seq_table``
     - +286.1
     - -83.1
     - +253.4
     - ``u_seq_table.tenant_q[1556]``
   * - ``u_softmax``
     - +143.8
     - -15.7
     - +139.8
     - ``u_softmax.g_power[2].u_exp2.high_low_s4_q[23]``
   * - ``u_tree_mask``
     - +582.0
     - +694.1
     - +698.8
     - ``u_tree_mask.ancestors_q[268]``

Runs on the design as it stands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures above were taken before the output writer's beats were passed through a skid slice
with a registered ready, and before the scheduler's later changes (the first page loaded at the
claim, the round's place kept across a jump, the first page held back while its tenant is in
debt, and spill bursts that end with each accumulator row). ``make synth`` was run twice on the
design as it stands, and the two runs gave the same figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Both runs
   * - Worst setup slack, estimate of the layout
     - +178 ps, met
   * - Worst setup slack, ideal clocks and unbuffered nets
     - +118.1 ps in ``u_pv_array`` (``valid_q`` to ``u_out.filled_q``), 12 cells. No endpoint
       misses
   * - Worst in ``u_sched``, ideal clocks
     - +205.4 ps (``u_regs`` tenant registers to ``u_ctx.victim_owner_q``), 44 cells
   * - Cells
     - 3,187,936, of them 543,584 flops
   * - RAM macros
     - 302
   * - Area
     - 935,787 um\ :sup:`2`
   * - Wall time and peak memory, three threads
     - About 12 minutes, 11.4 GB

The output writer's read address (``u_pv_array.u_out.rd_addr_q``) now meets by 147.7 ps. On the
way to this design, one run with the output writer's slice alone gave +77.9 ps with ideal clocks,
and two runs of the design before the cursor fix of the held first page gave +7.5 ps (from
``u_cpl.pub_tail_q`` to ``u_sched.u_job.primed_q``, 41 cells). Small changes of the RTL therefore
move the worst ideal-clock figure by more than 100 ps, although runs of one design agree.

RAM macros
     - 302
   * - Area
     - 934,231 um\ :sup:`2`
   * - Wall time and peak memory, three threads
     - About 10 minutes, 11.4 GB

The output writer's read address (``u_pv_array.u_out.rd_addr_q``) is not among the 5,000 worst
endpoints with ideal clocks, so it has more than 291.7 ps to spare. The worst endpoint of
``u_pv_array`` is now a slice multiplier, at +96.1 ps.

RAM macros
~~~~~~~~~~

The wrappers map every array over 4,096 bits to the macro that needs the fewest tiles, and among
those to the one with the smallest outline with its halo. Before the fifth pass they took the
smallest outline first, which put 520 tiles of ``fakeram_512x8`` into the page allocator and the
KV writer. Each macro needs its halo, its power connections and a channel for its pins, so a
floorplan of several hundred small tiles was not expected to place, and the deepest macro is
now taken even where two thirds of its columns stay unused.

.. list-table::
   :header-rows: 1

   * - Macro
     - Before
     - After
     - Units, after
     - Reason
   * - ``fakeram7_2048x39``
     - 0
     - 65
     - ``yr_page_alloc`` (64), ``yr_kv_write`` (1)
     - The only macro deeper than 512 words. The page allocator's 16 link RAMs and 16 count
       banks (4,096 x 12 each) take two tiles each instead of 16, and the KV writer's page list
       (2,048 x 16) one instead of eight. 12 or 16 of the 39 columns are used
   * - ``fakeram_512x8``
     - 520
     - 0
     - none
     - Replaced by ``fakeram7_2048x39``
   * - ``fakeram7_64x256``
     - 164
     - 164
     - ``yr_pv_array`` (128), ``yr_qk_array`` (32), ``yr_kv_write`` (4)
     - Arrays of 32 or 64 rows, which a deeper macro would tile with as many macros
   * - ``fakeram7_256x256``
     - 5
     - 5
     - ``yr_kv_fetch`` (4), ``yr_seq_table`` (1)
     - Arrays of 256 rows, one row of tiles
   * - ``fakeregfile_64x64``
     - 48
     - 48
     - ``yr_pv_array`` (32), ``yr_ring_fe`` (8), ``yr_softmax`` (8)
     - Two-port arrays of 64 rows
   * - ``fakeregfile_128x64``
     - 8
     - 8
     - ``yr_fork_cow`` (4), ``yr_seq_table`` (4)
     - Two-port arrays of 128 rows or more
   * - ``fakeregfile_32x46``
     - 12
     - 12
     - ``yr_sched`` (12)
     - Two-port parent words of 16 rows
   * - All
     - 757
     - 302
     -
     -

By the Liberty areas the macros take 494,814 um\ :sup:`2` against 366,249 before, 128,565
um\ :sup:`2` more. With the 2 um halo of the layout settings on every side their outlines cover
621,741 um\ :sup:`2` against 547,612 before, since the small tiles were mostly halo. The whole
design grew from 799,586 um\ :sup:`2` in the run before the fifth pass to 930,107 um\ :sup:`2` in
run 1. The logic outside the macros grew by 1,956 um\ :sup:`2` (0.45%), which includes the aim at
92% of the period, the flops of the fifth pass and every other change since that run.

The paths that missed the clock by most in the earlier runs were shortened in the RTL. No unit's
cycle behaviour changed, except that the ring front end now samples the operand window one cycle
before its checks (and, after the third pass below, the table settings too):

* The output writer of ``yr_pv_array`` keeps the RAM's read and write addresses in registers of
  their own, so that the ring pointers no longer drive the address pins of all 32 tiles. It decides
  reads from a registered flag instead of a pointer compare, and forms a burst's address with a
  6-bit add and a select.
* The page allocator's take path chooses its free list one-hot, without a rotation and an index
  add.
* The sequence table applies each update at every entry with that entry's own lock, so that the
  512-way lock mux no longer lies on the path into the flops.
* The ring front end takes the picked ring's operand window into flops in the cycle the descriptor
  is read from its buffer, and forms every ring's next descriptor address ahead of the fetch
  grant.

Each unit of the top level was also synthesized alone, from the same script and constraints, with
``make synth-units``. The port delays then fall on the unit's own ports. The four units above were
run with the default array limit after the changes. The other units' figures are from earlier
runs, and the run of ``yr_qk_array`` was stopped after its netlist and totals were written, while
it listed the worst endpoints. The first table gives the worst slack of the four units alone by
ideal clocks, from ``make synth-units`` before and after the changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack before, ideal clocks (ps)
     - Worst slack after, ideal clocks (ps)
     - Worst path after
   * - ``yr_pv_array``
     - -830.2 (``u_out.wr_ptr_q`` to ``u_out.rd_ptr_q``)
     - -342.9 (``u_out`` +34.6)
     - the alignment and add stage of a ``yr_fp32_add`` in a lane's sum of products
   * - ``yr_page_alloc``
     - -650.0
     - -190.5
     - ``u_take.u_slot.out_q`` to the address of a free list's link RAM
   * - ``yr_seq_table``
     - -137.0
     - +107.4
     - ``upd_valid_i`` to the write enable of ``u_fields``
   * - ``yr_ring_fe``
     - -127.3
     - -2.6
     - ``u_fetch.head_q`` to ``u_fetch.req_q``

A second pass changed two of the units after the full-size run that met the clock with 111 ps to
spare, so that run predates it:

* The sequence table decides the drop of each updater's request from that sequence's own lock
  beside the update arbiter, and enables the write of ``u_fields`` by an AND-OR of the grant with
  those decisions. The lock mux no longer follows the arbiter and the grant mux.
* The ring front end counts a consumed command in ``pending_q`` one cycle late, from a flop, so
  that the dispatch decision no longer runs on into the 16 counters. The ring picker and the tree
  hint add the late command back, so the room in each completion ring is judged as before.

Neither changes a unit's cycle behaviour at its ports. Both units were synthesized alone with
``make synth-units`` (``SYNTH_THREADS=2``) before and after, and the table below gives both runs.
The last table of this section gives every unit's latest run, after the second and third passes.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``yr_seq_table`` before
     - ``yr_seq_table`` after
     - ``yr_ring_fe`` before
     - ``yr_ring_fe`` after
   * - Path that was changed, ideal clocks (ps)
     - +107.4
     - +616.2
     - +53.1
     - +619.7
   * - Worst slack, ideal clocks (ps)
     - +107.4
     - +47.5
     - -2.6
     - -6.4
   * - Slack by the estimate (ps)
     - +3
     - +47
     - +41
     - +73
   * - Cells
     - 54,479
     - 57,880
     - 22,120
     - 22,329

The row of the changed path gives the worst endpoint at the write enable of ``u_fields`` in the
sequence table and at ``pending_q`` in the front end. A unit alone does not reproduce the
full-size path exactly. The sequence table's path starts at its update ports there, not at the
front end's ``cmd_q``, and before the change the front end's worst path into ``pending_q`` started
at ``tenant_q``. After the change the sequence table's worst path is ``table_base_i``
to ``u_cache.fill_addr_q``, and the front end's is ``table_base_i`` to ``format_bad_q``. Neither
was changed, and both moved only because synthesis builds a unit anew once any part of it
changes.

A third pass changed three units after that full-size run.

* The page allocator drives the address, enable and data pins of its link and count RAMs from
  flops. Each free list decides its RAM command a cycle ahead from its next state, keeps two
  entries after the head in flops and reads ahead whether or not a take pops the head, so that a
  take no longer steers the RAM in its own cycle. The count banks grant an update one cycle before
  they read the sub-bank. A count response now leaves 5 cycles after its request instead of 4,
  and each lane's response FIFO holds five entries. Takes, reservations and splices keep their
  timing.
* The deliver stage of the read path looks up each candidate's error flag and last-word beat
  count before the read pick, and forms its queue counts and pointers ahead of the pick. Its cycle
  behaviour is unchanged.
* The ring front end takes ``TABLE_BASE`` and ``TABLE_SLOTS`` into flops with the operand window,
  one cycle before its checks.

Each unit was synthesized alone with ``make synth-units`` (``SYNTH_THREADS=2``) on the design
before and after the change. The front end's figures before are those of the second pass.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``yr_page_alloc`` before
     - ``yr_page_alloc`` after
     - ``yr_kv_fetch`` before
     - ``yr_kv_fetch`` after
     - ``yr_ring_fe`` before
     - ``yr_ring_fe`` after
   * - Path that was changed, ideal clocks (ps)
     - -190.5
     - +462.6
     - -82.7
     - +39.0
     - -6.4
     - +72.6
   * - Worst slack, ideal clocks (ps)
     - -190.5
     - +0.9
     - -82.7
     - -17.0
     - -6.4
     - -7.7
   * - Slack by the estimate (ps)
     - +25
     - +7
     - +37
     - +61
     - +73
     - +46
   * - Cells
     - 77,250
     - 88,373
     - 63,680
     - 64,652
     - 22,329
     - 22,482

The changed path is the worst pin of the link and count RAMs in the page allocator (the link RAMs'
pins are no longer among the 5,000 worst endpoints, which end at +810.3 ps), ``pending_meta_q``
of the deliver stage in ``yr_kv_fetch`` and ``format_bad_q`` in the front end. After the change
the page allocator's worst path runs from ``u_count.port_done_q`` through the room check of a
lane's response FIFO into its request slot. The read path's runs from a client's queue pointer
through the read pick into the address pins of the reorder buffer, which the pick drives
directly. The front end's runs from the input ``sq_mask_i`` into ``u_fetch.req_q``, which was not
changed.

A fourth pass changed two floating-point primitives:

* ``yr_fp32_add`` aligns both operands in its first stage, each by its own exponent difference,
  beside the magnitude compare, and keeps the smaller one. Its second stage holds only the add,
  and its latency stays four cycles.
* ``yr_fp32_bf16_mul`` rounds in a stage of its own, so ``FP32_BF16_MUL_LAT`` is 4 and the PV
  lanes read, write and output each row one cycle later, as the Datapath document gives under
  Pipeline depths. The spacing of groups stays 30 cycles.

Both give the same results as before, bit for bit. The three units that use them were
synthesized alone with ``make synth-units`` after the change, and ``make synth`` was not rerun.
The figures before the change are those of the earlier runs of this section, except that
``yr_softmax`` by ideal clocks comes from a run of the unchanged unit made for this comparison.
The earlier run of ``yr_qk_array`` alone had stopped before it listed its worst endpoints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Estimate before
     - Estimate after
     - Worst slack before, ideal clocks (ps)
     - Worst slack after, ideal clocks (ps)
     - Changed stages after, ideal clocks
   * - ``yr_softmax``
     - +13 ps
     - +7 ps
     - -88.0 (adders -51.2)
     - -108.5, in an exp2 pipeline
     - adders +248.3 ps
   * - ``yr_qk_array``
     - +2 ps
     - +15 ps
     - not measured
     - -203.6, in the rounding stage of a ``yr_fp32_mul`` scale multiplier
     - adder trees -100.5 ps in the add stage, +287.7 ps in the alignment stage
   * - ``yr_pv_array``
     - -7 ps, missed
     - +4 ps
     - -342.9 (an adder's alignment and add stage)
     - -212.8, in the rounding stage of the ``yr_fp32_mul`` that rescales a lane's accumulator
     - none among the 5,000 worst endpoints, which all lie below +104.9 ps

The worst paths by ideal clocks now lie in primitives that were not changed: the rounding stage
of ``yr_fp32_mul`` (``prod_s3_q`` to ``product_q``) in all three units, the exp2 pipelines of
``yr_softmax``, and in ``yr_pv_array`` the first stage of the ``yr_fp32_bf16_mul`` multipliers
from ``v_lane_q`` (-112.3 ps). A variant of the adder that also took the complement of the
subtrahend in the first stage gave ``yr_pv_array`` alone +45 ps by the estimate and -175.6 ps by
ideal clocks, but made the first stage of the adder trees in ``yr_qk_array`` miss by 299.8 ps,
and was not kept.

A fifth pass shortened the paths that the run with 757 macros and the units alone showed, and
added the aim of synthesis at 92% of the period:

* ``yr_fp32_mul`` rounds in two stages of its own, so ``FP32_MUL_LAT`` is 5. The QK scale
  multipliers, the softmax's rescale of ``l`` and the PV lanes' rescale of the accumulator take
  their stages from it, and the group spacing stays 30 cycles.
* The PV array gives each group of 16 lanes its own kept copy of ``alpha`` and of the rescale
  valid.
* ``yr_fp_exp2`` registers its linear term as two slice products, and its latency stays 8.
* The ring front end registers the descriptor buffer's read data before its checks, which adds
  a cycle to every command decode.
* The read path drives the reorder buffer from a command register, so a read reaches the RAM a
  cycle after the pick.
* The page allocator's free lists take the splicing tenant's deferred list into flops a cycle
  ahead.
* Deep arrays take ``fakeram7_2048x39``, as the table of RAM macros above gives.

Results are the same as before, bit for bit. ``make test-rd_path`` gives a read-beat share of
89.69% with bursts in order and 90.35% with beats interleaved at 500 cycles of latency, within
the range of the earlier runs. The top-level cases ``serving_step``, ``tree_prefix_8192``,
``several_tenants`` and ``target_read_beats`` pass (``JOBS=2 bash dv/scripts/run_top.sh``). In
``target_read_beats`` the read beats fill 87.3% of the cycles from doorbell to completion (153,023
cycles). A copy of the same design without the reorder buffer's command register gave 87.4%
(152,843 cycles), so the register costs 0.1 point, and the target of 85% is still met. ``yr_softmax`` and ``yr_page_alloc`` were synthesized alone after
the change with ``make synth SYNTH_TOP=...`` (two threads):

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack by the estimate
     - Worst slack, ideal clocks (ps)
     - Worst path, ideal clocks
   * - ``yr_softmax``, aimed at the full period
     - +6 ps
     - -90.0
     - from the input ``score_i`` into a ``yr_fp32_max``, and -26.9 in an exp2 pipeline
   * - ``yr_softmax``, aimed at 96% of the period
     - +93 ps
     - -80.0
     - the slice products of an exp2 pipeline (``fine_s3_q`` to ``high_low_s4_q``)
   * - ``yr_softmax``, aimed at 92% of the period
     - +179 ps
     - +28.5
     - the same stage of an exp2 pipeline
   * - ``yr_page_alloc``, aimed at 92% of the period
     - +193 ps
     - +44.6
     - ``queue_read_q`` of a free list into its ``link_addr_q``

A sixth pass shortened the scheduler's paths from its claim and victim choices into the context
flags:

* The claim choice is also kept one-hot, which selects the job flags for the claim enable by an
  AND-OR, and in a kept binary copy for the compares with the visit. The binary register no longer
  drives the select pins of the load's fields.
* The chosen job's rows, ``par``, ``q`` and ``SAVE_BASE`` are taken into registers with the
  choice. The owners of the spill victim and of the context being handed over are taken into
  registers with those contexts.
* ``yr_sched_job`` keeps ``has_job_o`` and the flags that the claim and spill logic read (new
  job, spilled, streaming, in spill) in flops loaded from the next state. The last three are
  loaded without the dispatch, which cannot change them. A spill ends by its own condition
  instead of a compare of the next state.
* The spill start checks the chosen victim for both kinds of spill, and the new-job hint of the
  front end only selects between the two results.
* A retire frees its context without waiting for the dispatch decision, since a tenant in its
  retire takes no dispatch.

No port changes its cycle behaviour, except that a claim takes ``SAVE_BASE`` as it was one cycle
before, which the Scheduler document explains. An assertion beside each new register checks it
against the value it replaces. ``make test-sched`` passes, the planted faults M52, M65 and M66 of
``yr_sched_ctx`` are killed (``dv/mutants/run.sh``), and the top-level cases
``review_spill_six``, ``spill_ten_tenants``, ``spill_errors`` and ``several_tenants`` pass
(``JOBS=2 bash dv/scripts/run_top.sh``). ``sched_start_latency`` fails as listed in the known
issues, with the same first start latency of 3,384 cycles. ``yr_sched`` was synthesized alone
with ``make synth SYNTH_TOP=yr_sched`` before the pass and four times during it. The table gives
the last two runs. Run 2 was made before the flags were loaded without the dispatch, and run 3 on
the design as it stands.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - Run 2
     - Run 3
   * - Slack by the estimate
     - +219 ps
     - +258 ps
     - +203 ps
   * - Worst slack, ideal clocks (ps)
     - -33.6 (``u_issue.cur_q`` to ``u_issue.credit_q``)
     - +138.8 (``ctx_owner_q`` to ``u_ctx.drain_ctx_q``)
     - +14.8 (``ctx_owner_q`` to ``u_ctx.victim_owner_q``, 46 cells)
   * - Total negative slack, ideal clocks (ps)
     - -107.5
     - 0
     - 0
   * - Claim choice to ``ctx_busy_q``, ideal clocks (ps)
     - -28.5 (``u_ctx.choice_tenant_q``, 24 cells)
     - above +901.1, the last of the 5,000 worst endpoints
     - above +880.9, the last of the 5,000 worst endpoints
   * - Cells
     - 121,597
     - 121,482
     - 121,469
   * - Flops
     - 32,189
     - 32,434
     - 32,434
   * - Area (um\ :sup:`2`)
     - 18,860
     - 18,914
     - 18,901

The two earlier runs gave +186 ps by the estimate and +19.4 ps with ideal clocks before the job
fields were taken with the choice, and +223 ps and +42.6 ps after it. The worst path of run 3 is the choice of the victim ahead, the
furthest tenant in round order over the four contexts, which was not changed. The paths of the
whole engine after the pass are given at the top of this section.

In the table below the rows of ``yr_softmax`` and ``yr_page_alloc`` come from the runs after
the fifth pass, aimed at 92% of the period, the row of ``yr_sched`` from run 3 of the sixth
pass, and those of ``yr_qk_array`` and ``yr_pv_array`` from the runs after the fourth pass. The page allocator's area now holds 64 macros of
``fakeram7_2048x39``.

The latest run of each unit alone:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um\ :sup:`2`)
     - Slack by the estimate
   * - ``yr_regs``
     - 24,539
     - 6,177
     - 4,044
     - +75 ps
   * - ``yr_ring_fe``
     - 22,482
     - 2,743
     - 4,980
     - +46 ps
   * - ``yr_cpl``
     - 4,746
     - 881
     - 728
     - +32 ps
   * - ``yr_seq_table``
     - 57,880
     - 12,944
     - 12,264
     - +47 ps
   * - ``yr_page_alloc``
     - 82,439
     - 18,002
     - 227,526
     - +193 ps
   * - ``yr_count_share``
     - 479
     - 42
     - 50
     - +916 ps
   * - ``yr_fork_cow``
     - 35,384
     - 9,251
     - 6,436
     - +164 ps
   * - ``yr_kv_write``
     - 21,657
     - 5,571
     - 9,265
     - +48 ps
   * - ``yr_tree_mask``
     - 16,406
     - 4,624
     - 2,437
     - +16 ps
   * - ``yr_sched``
     - 121,469
     - 32,434
     - 18,901
     - +203 ps
   * - ``yr_kv_fetch``
     - 64,652
     - 17,569
     - 20,552
     - +61 ps
   * - ``yr_qk_array``
     - 947,898
     - 152,867
     - 174,923
     - +15 ps
   * - ``yr_pv_array``
     - 1,661,646
     - 258,309
     - 429,015
     - +4 ps
   * - ``yr_softmax``
     - 48,388
     - 8,542
     - 8,637
     - +179 ps
   * - ``yr_axi_wr``
     - 4,663
     - 940
     - 635
     - +515 ps

Layout
------

Each unit was placed and routed alone for ASAP7 with ``make pnr-unit``, on one or two cores, from
``syn/config.mk`` and ``syn/yr_engine.sdc`` at 2.222 ns (450 MHz). The README says which units
are laid out at which sizes. Slack is taken after the final extraction, at the slow corner (WC)
and the fast corner (BC), over the paths between registers and those to and from the ports.
Cells after layout count the standard cells of LEF class ``CORE``, which leaves out fill, tap,
tie and end cells, and include the buffers of timing and hold repair. The area is that of those
cells and the macros. DRC gives the router's violations after detailed routing. Equivalence gives
the result of the equivalence check of the routed netlist against its RTL at the same sizes, and
Reset from X that of the reset check described below the table. Each row gives the last run of
the target named in it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells by synthesis
     - Cells after layout
     - Area (um\ :sup:`2`)
     - Macros
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Reset from X
     - Target
   * - ``yr_cpl``
     - full
     - 4,800
     - 7,589
     - 945.1
     - 0
     - +490.8
     - +45.9
     - +940.6
     - +37.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_cpl``
   * - ``yr_axi_wr``
     - full
     - 4,761
     - 7,487
     - 856.8
     - 0
     - +1011.8
     - +65.4
     - +1142.4
     - +34.8
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_axi_wr``
   * - ``yr_count_share``
     - full
     - 479
     - 385
     - 44.0
     - 0
     - +1094.4
     - +90.3
     - +1210.1
     - +41.9
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_count_share``
   * - ``yr_tree_mask``
     - full
     - 16,392
     - 17,935
     - 2,594.8
     - 0
     - +528.7
     - +51.9
     - +1191.8
     - +33.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_tree_mask``
   * - ``yr_kv_write``
     - full
     - 27,064
     - 31,712
     - 13,951.5
     - 5
     - +410.5
     - +17.9
     - +1060.5
     - -1.2 (fails)
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_kv_write``
   * - ``yr_ring_fe``
     - full
     - 25,149
     - 39,268
     - 6,490.4
     - 8
     - +213.8
     - +22.5
     - +724.2
     - +34.8
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_ring_fe``
   * - ``yr_regs``
     - full
     - 28,211
     - 38,640
     - 5,403.1
     - 0
     - +534.9
     - +51.3
     - +1286.8
     - +30.7
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_regs``
   * - ``yr_fork_cow``
     - full
     - 38,011
     - 42,941
     - 7,220.2
     - 4
     - +505.4
     - +18.4
     - +1006.5
     - +27.6
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_fork_cow``
   * - ``yr_softmax``
     - full
     - 48,382
     - 50,875
     - 8,902.2
     - 8
     - +314.6
     - +45.8
     - +1071.6
     - +21.1
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_softmax``
   * - ``yr_kv_fetch``
     - full
     - 67,954
     - 76,827
     - 21,996.8
     - 4
     - +505.0
     - +41.1
     - +909.9
     - +8.2
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_kv_fetch``
   * - ``yr_seq_table``
     - reduced
     - 57,378
     - 62,387
     - 11,609.0
     - 1
     - +587.6
     - +56.3
     - +990.6
     - +33.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_seq_table``
   * - ``yr_page_alloc``
     - reduced
     - 72,061
     - 85,623
     - 120,852.1
     - 32
     - +476.6
     - +60.8
     - +946.4
     - +14.0
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_page_alloc``
   * - ``yr_qk_array_lane``
     - full
     - 1,464
     - 1,685
     - 209.9
     - 0
     - +638.5
     - +86.7
     - +1190.7
     - +40.1
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_qk_array_lane``
   * - ``yr_pv_array_lane``
     - full
     - 11,738
     - 12,296
     - 1,611.7
     - 0
     - +339.0
     - +62.2
     - +1014.1
     - +27.9
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_pv_array_lane``
   * - ``yr_adder_tree`` (``yr_adder_tree_4``)
     - 4 inputs
     - 3,917
     - 4,165
     - 522.9
     - 0
     - +665.2
     - +84.5
     - +1216.3
     - +38.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_adder_tree_4``
   * - ``yr_adder_tree`` (``yr_adder_tree_128``)
     - 128 inputs
     - 163,723
     - 174,504
     - 22,083.9
     - 0
     - +659.7
     - +51.4
     - +1134.0
     - +33.1
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_adder_tree_128``
   * - ``yr_qk_array`` (``yr_qk_array_16``)
     - 16 lanes
     - 179,613
     - 199,882
     - 32,911.1
     - 4
     - +384.4
     - +24.8
     - +890.9
     - +15.4
     - 0
     - ``make pnr-unit PNR_TOP=yr_qk_array_16``
   * - ``yr_pv_array`` (``yr_pv_array_8``)
     - 8 lanes
     - 121,008
     - 128,142
     - 37,150.5
     - 40
     - +443.2
     - +42.7
     - +934.4
     - +17.7
     - 0
     - ``make pnr-unit PNR_TOP=yr_pv_array_8``
   * - ``yr_sched``
     - reduced
     - 120,298
     - 256,184
     - 29,744.9
     - 12
     - +243.0
     - +40.4
     - +762.5
     - +4.4
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_sched``

The testbenches of the three reduced units pass at the reduced sizes with ``make
test-reduced``, seeds 1 to 3, each in four states and from a random two-state start.

The QK and PV arrays are laid out by their parts at full size and whole at fewer lanes.
``yr_qk_array_lane`` and ``yr_pv_array_lane`` are single lanes at full size. ``yr_adder_tree_128``
is the adder tree of the QK array at its own size (``INPUTS`` 128, ``SATURATE`` set), and
``yr_adder_tree_4`` is the same RTL with ``INPUTS`` at 4. Four inputs is the smallest tree with
both kinds of level: adders that sum two inputs, and an adder that sums the results of two smaller
trees. A larger tree only adds levels of the second kind. The 128-input layout took 47 minutes on
one core, and ``yr_sched`` 32 minutes on two, each at a peak of 3.4 GB or less.

The parameter ``LANES`` of ``yr_qk_array`` and ``yr_pv_array`` sets how many dimensions the array
computes, one lane each. It defaults to ``HEAD_DIM`` (128), which the product build uses.
``yr_qk_array_16`` is the whole QK array with 16 lanes and four adder trees of 16 inputs, and
``yr_pv_array_8`` the whole PV array with 8 lanes. These sizes keep the context rows in the
product's macro. A 16-lane Q row (256 bits) fills one ``fakeram7_64x256`` tile in each context,
where the full row takes eight, and an 8-lane accumulator row fills one tile in each of the eight
banks, where the full row takes sixteen. At fewer lanes the Q rows would move to
``fakeram_256x128`` and the accumulator rows to flops. The mask RAM stays in flops, as in the
product. The output writer of the PV array has no lane parameter and keeps its 32
``fakeregfile_64x64`` macros for 2,048-bit rows, whose dimensions above the lanes are written as
zeros. The ports keep the product's widths (4,643 bits on the QK array and 9,843 on the PV array),
so ``yr_pv_array_8`` is placed at 30% utilization to leave perimeter for its pins. 40% was not
tried. Synthesis keeps only the bits of the K and V load buffers that reach a lane.

Unlike the parts, these two layouts time the paths that cross an array, at their sizes:

* the broadcast of the Q row (``q_row_q``) and the four K rows (``k_lane_q``) to the QK lanes, and
  of the probabilities, the V rows (``v_lane_q``) and the multiply valids to the PV lanes
* the eight copies of ``alpha`` and its valid (``group_alpha``, ``group_scale_valid``), each of
  which drives the rescale multipliers of one PV lane here and of 16 at full size
* the gather of the products of the lanes into the four adder trees
* the control of each array: issue, the stage registers (``valid_q``, ``tag_q``, ``stage_q``), the
  mask, the scale multipliers, the context RAMs of the Q and mask rows, the accumulator store with
  its reads and writes, the output writer and the output registers

Both passed at the first attempt. Place and route took 35 minutes on one core for
``yr_qk_array_16`` at a peak of 2.9 GB, and 29 minutes for ``yr_pv_array_8`` at 2.4 GB. What they
leave out is the full-size extent of these paths: a fan-out to 128 lanes instead of 16 or 8, wires
across an array with eight or sixteen times as many lanes, seven levels of adders in each tree
instead of four, and Q and accumulator rows eight and sixteen tiles wide instead of one.
At full size these are timed by synthesis alone (``make synth``), on its estimate of their wires.

Five settings came from failed first attempts. The ports are timed against a virtual clock that
follows the arrival of the clock tree, because against the clock port itself ``yr_kv_write`` failed
hold by 85.3 ps at WC and 23.8 ps at BC, from inputs whose 111 ps hold budget stood against a tree
of about 300 ps. ``yr_fork_cow`` is placed at 25% utilization with a 6 um halo around its macros,
because at 40% and 2 um the router ended with 693 violations along the pin edges of its
register-file macros. Its four register files are also placed by hand
(``syn/fork_cow_macros.tcl``), as two back-to-back pairs in the middle of the core, so that every
pin edge faces open rows. With the macro placer's arrangement two pin edges faced each other
12.6 um apart, and the router ended with 314 violations on M4 at one of them. ``yr_sched`` needs a
die sized for its 14,637 port bits, and its first run stopped in pin placement. Its hold repair
aims at 30 ps and may add as many buffers as the unit has cells (``syn/hold_buffers.tcl``). With no
margin and the default cap of 20%, the routed layout of an earlier design (115,980 cells by
synthesis, before the spill victim was chosen a cycle ahead) missed hold by 20.7 ps at WC. The
Known issues document explains why the unit needs some 109,000 hold buffers.

Every unit but ``yr_kv_write`` passed ``make pnr-unit`` in its last run. ``yr_kv_write`` misses
hold at BC by 1.2 ps, as the known issues describe. ``make pnr-unit`` was run again on the current
RTL for every unit but ``yr_sched`` and ``yr_adder_tree_128``, in 173 to 436 s of wall time each
on two cores, at a peak of 2.2 GB or less. The RTL of ``yr_ring_fe``, ``yr_regs``,
``yr_kv_write`` and ``yr_kv_fetch`` had changed since their earlier layouts, and their rows give
the new runs. The other units gave the same figures again. The rows of ``yr_sched`` and
``yr_adder_tree_128`` come from earlier runs, which passed ``make pnr-unit`` and so both checks.
The two runs of ``yr_fork_cow`` on the same RTL, each synthesized to 38,011 cells, compare as
follows.

.. list-table::
   :header-rows: 1

   * - Macro placement
     - Cells after layout
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Reset from X
     - Wall time of ``make pnr-unit PNR_TOP=yr_fork_cow``
   * - Macro placer, two pin edges 12.6 um apart
     - 42,607
     - +547.8
     - +34.5
     - +1018.4
     - +13.6
     - 314 on M4
     - proved
     - passed
     - 374 s, 1,715 MB peak
   * - By hand, back-to-back pairs (``syn/fork_cow_macros.tcl``)
     - 42,941
     - +505.4
     - +18.4
     - +1006.5
     - +27.6
     - 0
     - proved
     - passed
     - 366 s and 368 s in two runs with the same figures, 1,690 MB peak at most

The reset check simulates the routed netlist from unknown values with the cell models, every data
input at 0 and the reset held for eight cycles. It passes where every valid, ready, doorbell,
halt and event output of the unit is known during reset and for 32 cycles after it. The units
have no interrupt wire, because completions are signalled by writes.

Reset check of the synthesized engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-x-start`` synthesizes the whole ``yr_engine`` at the reduced sizes and runs the same
reset check on that netlist for 300 cycles after reset. The reduced set leaves the arrays, the
softmax and the read path at full size, so the netlist is barely smaller than the full-size one.

.. list-table::
   :header-rows: 1

   * - Figure
     - Reduced sizes
     - Target that measured it
   * - Cells
     - 3,117,895, of them 536,043 registers (3,154,011 at full size)
     - ``make synth-x-start``
   * - RAM macros
     - 266 (302 at full size)
     - ``make synth-x-start``
   * - Area
     - 818,479 um\ :sup:`2`
     - ``make synth-x-start``
   * - Worst setup slack, estimate of the layout
     - +189 ps, met
     - ``make synth-x-start``
   * - Synthesis wall time and peak memory, three threads
     - 1,029 s (about 17 minutes), 10,659 MB
     - ``make synth-x-start``
   * - Reset check, simulator on two threads
     - Passed. The ten valid and ready outputs of both ports were known at the end of reset and in
       each of the 300 cycles after it. 22 s of wall time, 3,962 MB peak
     - ``make synth-x-start``

In a copy of the same testbench that also printed the state of some data outputs,
``s_axil_rdata_o`` stayed unknown through all 300 cycles, as its register is not reset and no
read was made. The netlist therefore did start from unknown values.

Top-level case on the synthesized control units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-top`` runs one top-level case on an engine whose control units are gate netlists.
Each unit of ``GLS_UNITS`` is synthesized alone at full size, the product's sizes, with the
script and constraints of ``make synth-units``. Its netlist then replaces the unit's RTL in the
build of the C++ harness of ``make test-top``, so the harness and the reference model apply
unchanged. The cells are simulated with the ASAP7 RVT models of the flow's platform folder,
without timing, and the RAM macros with their simulation models. The case is judged exactly as in
an RTL run, by the harness's own checks against the reference model and by the scoring of the
TREE outputs.

The netlist covers these units, with the units inside them:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - RAM macros
     - Synthesis wall time (s)
     - Peak memory (MB)
   * - ``yr_regs``
     - 28,211
     - 6,774
     - 0
     - 30.1
     - 244
   * - ``yr_ring_fe``
     - 25,344
     - 3,273
     - 8
     - 62.7
     - 342
   * - ``yr_cpl``
     - 4,800
     - 881
     - 0
     - 12.1
     - 99
   * - ``yr_axi_wr``
     - 4,761
     - 960
     - 0
     - 8.9
     - 99
   * - ``yr_count_share``
     - 479
     - 42
     - 0
     - 2.1
     - 75
   * - ``yr_tree_mask``
     - 16,392
     - 4,624
     - 0
     - 17.1
     - 161
   * - ``yr_fork_cow``
     - 38,011
     - 9,523
     - 4
     - 117.4
     - 364
   * - ``yr_kv_write``
     - 26,515
     - 6,945
     - 5
     - 25.1
     - 255
   * - ``yr_seq_table`` (with ``yr_bt_cache``)
     - 73,446
     - 16,235
     - 5
     - 57.4
     - 458
   * - ``yr_page_alloc``
     - 83,012
     - 18,002
     - 64
     - 103.2
     - 545
   * - ``yr_kv_fetch`` (with ``yr_rd_path``)
     - 67,668
     - 18,636
     - 4
     - 45.2
     - 438
   * - ``yr_sched``
     - 121,597
     - 32,189
     - 12
     - 125.7
     - 739
   * - Total
     - 490,236
     - 118,084
     - 102
     - 606.8
     -

Everything else stays in RTL: ``yr_qk_array``, ``yr_softmax``, ``yr_pv_array``, the
floating-point primitives inside them, and the parts of ``yr_engine`` itself (the reset
synchronizer, the two command FIFOs and the wiring between the units). Each unit met the clock by
the estimate of the layout. Synthesis ran on two threads on a machine shared with other builds (a
load average of 15 to 19 on eight cores).

``syn/gls_netlist.py`` renames each netlist and wraps it in a module with the RTL's ports and
parameters. The wrapper flattens the unpacked array ports of ``yr_axi_wr`` in the order synthesis
uses, element 0 in the top bits, which a three-element probe module confirmed. It stops the
elaboration with an error where an instance sets a parameter to a value other than the one
synthesized, and the script fails where the netlist's ports are not exactly those of the RTL. The
unit's RTL file is taken out of the file list, so a missing netlist cannot fall back to the RTL.

Case ``two_tenant_step`` gives tenants 3 and 12 one serving step each, side by side: SEQ_NEW,
APPEND of 37 and 45 tokens, FORK, TREE of 8 and 12 nodes, ACCEPT, FREE of the parent and, after
a wait, FREE of the child. The simulator built the harness (``make gls-top`` with
``GLS_JOBS=2``).

.. list-table::
   :header-rows: 1

   * - Build
     - Harness build
     - Case run
     - Result
   * - RTL, Verilator on one make job, without coverage (``dv/scripts/run_top.sh``)
     - 2,147 s wall, 1,891 MB peak
     - 220 s wall, 50 s user, 17 MB peak
     - PASS after 66,829 cycles, 14 completions, 5,120 of 5,120 output elements within 2 ulps
   * - Netlists of ``yr_regs`` and ``yr_cpl`` alone, simulator (trial of the build)
     - 274 s wall, 762 MB peak
     - 1,892 s wall, 197 MB peak
     - PASS after 66,829 cycles, 14 completions, 5,120 of 5,120 within 2 ulps
   * - Netlists of all twelve units (``make gls-top``)
     - 514 s wall, 316 s user, 3,555 MB peak
     - 121 s wall, 109 s user, 1,728 MB peak
     - PASS after 66,829 cycles, 14 completions, 5,120 of 5,120 within 2 ulps

To show that the case sees the gates, a deliberate test bug was planted in a copy of the
netlists (``make gls-top`` with ``BUILD`` naming a separate folder, one cell of the copied
netlist changed). The product's netlists were not changed.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - ``yr_cpl``: the ``BUFx2`` cell that drives ``wr_beat_o[3]`` (bit 2 of the write strobe)
       replaced by an ``INVx2``
     - Caught. The harness failed at cycle 1,726 with ``completion entry at 0x4001830000 written
       in part``

All runs were made on the shared machine, so the wall times are inflated. The trial with two
netlists ran while the RTL build and the unit syntheses shared the machine, and why it took 15
times as long as the run with all twelve was not looked into. Most of each run
(57,000 of its 66,829 cycles) is the harness's final check, which reads the count and owner of
every page through the debug registers.

Top-level case on the datapath units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-datapath`` runs the same case, ``two_tenant_step``, three times. Each run replaces one
of ``yr_softmax``, ``yr_qk_array`` and ``yr_pv_array`` by its netlist and keeps every other unit
in RTL, the twelve control units included. Together with ``make gls-top``, every unit of the top
level has therefore passed a top-level case as a netlist. Each run is a call of ``make gls-top``
with the one unit in ``GLS_UNITS`` and a run folder of its own, so you can also start a single
run, for example::

   make gls-top GLS_UNITS=yr_qk_array GLS_RUN_DIR=build/gls/yr_qk_array GLS_FREE_GB=11

The units are synthesized alone at full size with the script and constraints of ``make
synth-units``, and ``syn/gls_netlist.py`` wraps each netlist as above. None of the three has
parameters or unpacked array ports, so the wrapper only renames the netlist and keeps the RTL's
ports. The three netlists are not run together, because a harness build on 2.67 million cells
would come close to that of the whole engine below.

A run is refused where the free memory does not cover its synthesis and its harness build with
4 GB to spare:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - RAM macros
     - Synthesis wall time (s)
     - Synthesis peak (MB)
     - Free memory for synthesis (GB)
     - Free memory for the harness build (GB)
   * - ``yr_softmax``
     - 48,382
     - 8,542
     - 8
     - 7.3
     - 289
     - 5
     - 6
   * - ``yr_qk_array``
     - 950,449
     - 153,078
     - 32
     - 312.3
     - 5,828
     - 10
     - 11
   * - ``yr_pv_array``
     - 1,667,057
     - 259,531
     - 160
     - 364.9
     - 5,701
     - 10
     - 14

Synthesis ran on three threads, and each unit met the clock by the estimate of the layout, with
179, 188 and 190 ps to spare. The figures of this section come from single runs, each started as
in the example above. The results of the case:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Harness build
     - Case run
     - Result
   * - ``yr_softmax``
     - 61.6 s wall, 901 MB peak
     - 276.3 s wall, 167.6 s user, 215 MB peak
     - PASS after 66,576 cycles, 14 completions, 5,120 of 5,120 output elements within 2 ulps
       (worst 0.5 ulp)
   * - ``yr_qk_array``
     - 208.9 s wall, 5,967 MB peak
     - 529.8 s wall, 308.2 s user, 3,481 MB peak
     - PASS after 66,576 cycles, 14 completions, 5,120 of 5,120 within 2 ulps (worst 0.5 ulp)
   * - ``yr_pv_array``
     - 295.2 s wall, 9,304 MB peak
     - 575.6 s wall, 348.2 s user, 7,182 MB peak
     - PASS after 66,576 cycles, 14 completions, 5,120 of 5,120 within 2 ulps (worst 0.5 ulp)

The peaks are those of the largest process, as GNU time gives them. The harness build also runs
two C++ compiles and the build of the reference model beside it. Sampled every 2 s over all its
processes (proportional set size), the build peaked at 6.6 GB with the QK netlist and at 9.3 GB
with the PV netlist. The case now takes 66,576 cycles, against 66,829 in the runs of ``make
gls-top`` above, which were made on an earlier RTL. The RTL run was not repeated on the present
design.

The first run on the QK netlist was stopped in its case run when the shared machine's free
memory fell below 4 GB while the PV array was synthesized beside it, and the run was repeated
without it. The PV run's harness build overlapped the QK run's case run.

``make gls-datapath`` itself was then run on the same netlists, without synthesis, and needed
three calls on the shared machine. The first call passed the softmax run and was stopped in the
QK run's harness build when the free memory fell below 4 GB. The second call
(``GLS_DATAPATH_UNITS="yr_qk_array yr_pv_array"``) passed the QK run and refused the PV run with
``harness not built, 12 GB available, 14 GB needed``, so it ended with FAIL. The third call
(``GLS_DATAPATH_UNITS=yr_pv_array``) passed. Every run again took 66,576 cycles and put 5,120 of
5,120 elements within 2 ulps.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Harness build
     - Case run
   * - ``yr_softmax``
     - 63.2 s wall, 894 MB peak
     - 250.7 s wall, 177.4 s user, 216 MB peak
   * - ``yr_qk_array``
     - 178.3 s wall, 6,039 MB peak
     - 344.4 s wall, 285.0 s user, 3,499 MB peak
   * - ``yr_pv_array``
     - 256.2 s wall, 9,382 MB peak
     - 367.0 s wall, 339.2 s user, 7,175 MB peak

To show that the case sees the datapath's gates, a deliberate test bug was planted in a copy of
the softmax netlist, in the same way as for ``yr_cpl`` above. The product's netlist was not
changed, and no bug was planted in the QK or PV netlists.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - ``yr_softmax``: the ``INVx1`` cell that drives ``prob_o[88]`` (bit 24, an exponent bit, of
       probability 2 of the group) replaced by a ``BUFx2``
     - Caught. The harness's own checks passed after 66,576 cycles, and the scoring of the TREE
       outputs failed with 66 of 5,120 elements within 2 ulps (worst 835,800 ulps)

Whole engine's netlist
~~~~~~~~~~~~~~~~~~~~~~

``make gls-engine`` runs the same case on the whole engine's netlist at full size from ``make
synth``. It has not completed. ``make synth`` on three threads gave 3,160,604 cells, 542,999
registers and 302 RAM macros in 780 s of wall time at a peak of 10,475 MB. The simulator's
harness build on that netlist was stopped after 263 s, when it held 16.2 GB and was still
growing, because the shared machine had 6 GB left. It needs about 20 GB of free memory, and it was
not run again, because the shared machine had no more than 17.5 GB free while the datapath runs
were made. From the PV run, the harness build takes about 5.6 GB for each million cells of
netlist. The reduced netlist of ``make synth-x-start`` was not used, because the harness and the
reference model take the product's sizes and the reduced build packs block-table lines
differently.

Run time of the checks
----------------------

``bash .ci/run`` from a clean clone with an empty home directory took 32 minutes 10 seconds on
this machine of eight cores (217 minutes of processor time), against the aim of 30. The engine
build took 461 seconds of wall time beside the unit testbenches and the planted faults, and the
87 top-level cases then ran for about 19 minutes on eight jobs, 8,932 seconds of simulation in
all. The planted faults passed 16 minutes into the run. A run with lint and elaboration beside
the tests was slower and was not kept.

Parts of that run were timed again one at a time, on the same machine while other users kept it
busy (a load average of about 20 on eight cores). Wall times therefore vary, and the processor
time spent in user mode is the fairer figure.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall
     - User
   * - Engine build of ``make test-top`` on two make jobs, as then committed (Verilator ``-O2``,
       C++ ``-O1`` for the model and ``-Os`` for the harness). The model's slow code is now
       compiled at ``-O0``
     - 581 s
     - 829 s
   * - The same build with the model's fast code and the harness at ``-O2`` and the model's slow
       code at ``-O0``
     - stopped after 52 minutes
     - over 1,478 s
   * - Stand-alone checks of ``make test-top`` (memory model self-test, reference model over the
       87 cases, golden self-test), one core
     - 210 s
     - 103 s
   * - Verilator lint of ``make lint``
     - 181 s
     - 104 s
   * - slang lint of ``make lint``
     - 1.4 s
     - 0.6 s
   * - Case ``fork_latency_500`` alone on the committed build, as ``make test-top`` runs it
     - 1,818 s
     - 946 s

The ``-O2`` build was stopped with one of its two fast-code groups still compiling. That group
alone had then taken 1,478 s of processor time, more than the whole committed build, and the
top-level cases wait for the build, so the change was not kept. Its simulation speed was not
measured, and the three longest cases were not run on it. On the committed build
``fork_latency_500`` failed at its second FORK, 2,003 cycles at the ports against 1,500, as listed
in the known issues (where the range of the recorded runs is given), and its TREE outputs scored
within 2 ulps. A profile of ``fork_latency_500`` on the committed build (``perf record``, 25 s of
samples) put 96% of the time in the generated model and 4% in the C++ harness, so a higher level for
the harness alone would gain little.

The stand-alone checks now run beside the engine build instead of ahead of it, which takes their
103 s of one core off the path to the first case. Lint cannot be shortened by running its two
front ends at once, because slang takes about a second.

An earlier ``bash .ci/run`` from a clean clone with an empty home directory, on the design with the
parent-array copy, the split scheduler file and the third and fourth timing passes, passed in
33 minutes 17 seconds (1,997 s) on the same machine, with nothing else running. Its 95 top-level
cases took 10,000 seconds of simulation in all, against 8,932 for the 87 cases of the run
above, so the eight new cases outweigh what the runner change saved.
