Measured results
================

Every figure below was printed by the make target named beside it. The simulation figures were
taken on the RTL with the macro simulation models, and the synthesis figures on the netlist of
``make synth``. Targets are the specification's. Nothing has been placed or routed.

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
     - 87.5% of the cycles from doorbell to completion with the beats of due bursts
       interleaved, 87.9% with whole bursts in order. A stream limit of 14 tags while the other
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
     - 1,359 cycles alone, 1,914 cycles beside TREE jobs and APPENDs of three other tenants
       (missed, see the known issues), 1,365 cycles after a FORK and FREE chain through 16
       sequence numbers, and not met by the other walk designs measured (see below)
     - ``make perf`` (case ``fork_latency_500``)
   * - FORK of a 32,768-token sequence at 20 to 60 cycles of memory latency
     - at most 1,500 cycles
     - 709 cycles at the ports with table write-backs outstanding, 816 cycles beside three
       APPENDs of the same tenant
     - ``make perf`` (case ``fork_timing``)
   * - Outputs within 2 BF16 ulps of float64
     - at least 99.9%
     - 99.9954% in the worst case (``dr6_many_tenants``), 100% in 19 of the 22 cases with
       outputs, worst single element 4.9 ulps
     - ``make test-top``
   * - Fairness, 16 tenants at weights 1 to 4
     - within 5% of the weight share per 200,000-cycle window
     - worst relative deviation 28.3% (tenant 14 at weight 3, 5.38% of the array cycles against
       7.5%), worst deviation 2.12 percentage points, no tenant without service in any of the 20
       windows. 27.3% and 2.05 points before the context takeover. Missed, see the known issues
     - ``make perf`` (case ``sched_fairness``)
   * - Start of a newly backlogged tenant, all four contexts busy, 500-cycle latency, 10% R
       stalls
     - within 2,500 cycles of its doorbell
     - 3,344 cycles for a 64-row job (upper bound, polled every 8 cycles or less), against
       16,980 before a new job could take over a context being spilled. Missed, see the known
       issues
     - ``make perf`` (case ``sched_start_latency``)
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
     - the few-row tenants take 25.4% to 26.2% of the charged service against 25%, worst
       relative excess 4.7% against 5%
     - ``make test-top``
   * - ``sched_blocked_rings`` (R2-4), 64-row tree over 8,192 tokens beside three blocked rings
     - read beats in 86.5% of the cycles against 85%
     - ``make test-top``

The first two were run on the design before the change that starts a spill at a new tenant's
doorbell, and the third before spill and fill and ``ARRAY_CYCLES`` were merged. None of the three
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
     - 2,048 count increments in 516 cycles on four lanes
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
       equivalent) not run at the top level
     - ``bash dv/mutants/run.sh`` (the unit rows of ``make mutants``)

Synthesis
---------

The full-size ``yr_engine`` was synthesized for ASAP7 with the RVT cells of the slow corner and
timed there at 2.222 ns (450 MHz), with the constraints in ``syn/yr_engine.sdc``. ``make synth
SYNTH_ARRAY_BITS=5120`` took 20 minutes of wall time on three threads and 8.8 GB of memory, and
passed. Two earlier runs on the shared machine were stopped for lack of memory. Every full-size run
whose synthesis finished wrote the same netlist, byte for byte.

Synthesis times each path twice.
The estimate of the layout counts the buffer trees that layout builds on nets of high fan-out,
wire loads and the clock tree, and is the figure that ``make synth`` passes or fails on. The
timing with ideal clocks takes every net as the netlist drives it, before any buffering.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Target that measured it
   * - Worst setup slack, estimate of the layout
     - +86 ps, met (from ``tenant_q`` to ``format_bad_q`` in ``yr_ring_fe``)
     - ``make synth SYNTH_ARRAY_BITS=5120``
   * - Worst setup slack, ideal clocks and unbuffered nets
     - -1,388 ps, total -1,240,345 ps
     - ``make synth SYNTH_ARRAY_BITS=5120``
   * - Cells
     - 2,888,865, of them 486,387 flops
     - ``make synth SYNTH_ARRAY_BITS=5120``
   * - Area
     - 759,624 um\ :sup:`2` (macros 363,884, flops 144,631, other cells 251,109)
     - ``make synth SYNTH_ARRAY_BITS=5120``

``SYNTH_ARRAY_BITS=5120`` lets the 5,120-bit tag array of the block-table cache be built from
flops. With the default of 4,096 bits the run stops there (see the known issues).

The worst endpoint of each instance of the top level, timed by synthesis with ideal clocks and
unbuffered nets, is listed below. By the estimate of the layout every one of them meets the clock.
The negative figures come from nets that one small cell drives into tens of loads (the write
pointer of the output writer in ``yr_pv_array`` drives some 40 loads through one inverter), and
from the alignment and add stage of the FP32 adder, which synthesis builds as a ripple of full
adders where the estimate shows time to spare.

.. list-table::
   :header-rows: 1

   * - Instance
     - Slack (ps)
     - Endpoint
     - Cells on the path
   * - (top level)
     - +510.9
     - ``fault_seq_q[21]``
     - 20
   * - ``u_axi_wr``
     - +933.1
     - ``u_w_slice.out_q[77]``
     - 8
   * - ``u_count_share``
     - +537.3
     - ``g_lane[0].g_shared.u_owner.count_q[3]``
     - 22
   * - ``u_cpl``
     - +127.4
     - ``req_q[49]``
     - 38
   * - ``u_fork_cow``
     - +142.2
     - ``counts_out_q[7]``
     - 28
   * - ``u_fork_queue``
     - +137.8
     - ``storage_q[0][373]``
     - 26
   * - ``u_kv_fetch``
     - +20.1
     - ``u_rd_path.u_deliver.pending_meta_q[0]``
     - 39
   * - ``u_kv_write``
     - +126.5
     - ``u_cmd_ctx.g_path.u_path.bits_q[23]``
     - 32
   * - ``u_kvw_queue``
     - +387.6
     - ``storage_q[2][375]``
     - 27
   * - ``u_page_alloc``
     - -356.6
     - chip enable of a ``g_list[6]`` free-list macro, from ``u_take.u_slot.out_q[0]``
     - 37
   * - ``u_pv_array``
     - -1388.5
     - ``u_out.rd_ptr_q[5]``, from ``u_out.wr_ptr_q[0]``
     - 13
   * - ``u_qk_array``
     - -169.1
     - ``sum_s2_q[27]`` of an adder in a ``g_token[3]`` tree, from its ``diff_s1_q[2]``
     - 34
   * - ``u_regs``
     - +223.9
     - ``reserve_room_q[20]``
     - 29
   * - ``u_ring_fe``
     - -214.7
     - ``format_bad_q``, from ``tenant_q[3]``
     - 47
   * - ``u_rst_sync``
     - +1793.4
     - ``stage_q[0]`` (reset pin)
     - 0
   * - ``u_sched``
     - -81.0
     - ``u_issue.credit_q[23]``, from ``u_issue.cur_q[2]``
     - 36
   * - ``u_seq_table``
     - -276.9
     - ``tenant_q[1176]``, from ``u_ring_fe.cmd_q[289]``
     - 42
   * - ``u_softmax``
     - -110.4
     - ``u_prob_sum`` adder ``sum_s2_q[27]``, from its ``diff_s1_q[2]``
     - 37
   * - ``u_tree_mask``
     - +509.3
     - ``ancestors_q[855]``
     - 24

The RAM wrappers place 737 macros:

.. list-table::
   :header-rows: 1

   * - Macro
     - Instances
     - Units
   * - ``fakeram_512x8``
     - 512
     - ``yr_page_alloc`` (512)
   * - ``fakeram7_64x256``
     - 164
     - ``yr_pv_array`` (128), ``yr_qk_array`` (32), ``yr_kv_write`` (4)
   * - ``fakeram7_256x256``
     - 5
     - ``yr_kv_fetch`` (4), ``yr_seq_table`` (1)
   * - ``fakeregfile_64x64``
     - 48
     - ``yr_pv_array`` (32), ``yr_ring_fe`` (8), ``yr_softmax`` (8)
   * - ``fakeregfile_128x64``
     - 8
     - ``yr_fork_cow`` (4), ``yr_seq_table`` (4)

Each unit of the top level was also synthesized alone, from the same script and constraints, with
``make synth-units`` (``yr_seq_table`` with ``make synth SYNTH_TOP=yr_seq_table
SYNTH_ARRAY_BITS=5120``). The port delays then fall on the unit's own ports. ``yr_pv_array`` was
not run alone, and the run of ``yr_qk_array`` was stopped after its netlist and totals were
written, while it listed the worst endpoints.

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
     - 22,182
     - 2,605
     - 4,922
     - +36 ps
   * - ``yr_cpl``
     - 4,746
     - 881
     - 728
     - +32 ps
   * - ``yr_seq_table``
     - 55,638
     - 12,941
     - 11,975
     - +13 ps
   * - ``yr_page_alloc``
     - 78,395
     - 16,304
     - 100,134
     - +4 ps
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
     - 63,438
     - 15,036
     - 8,937
     - +2 ps
   * - ``yr_kv_fetch``
     - 64,021
     - 17,529
     - 20,425
     - +34 ps
   * - ``yr_qk_array``
     - 891,772
     - 152,624
     - 169,001
     - +2 ps
   * - ``yr_softmax``
     - 48,019
     - 8,451
     - 8,589
     - +13 ps
   * - ``yr_axi_wr``
     - 4,663
     - 940
     - 635
     - +515 ps
