Measured results
================

Every figure below was printed by the make target named beside it. Simulation figures are taken
on the RTL with the macro simulation models, and targets are the specification's. A simulation
figure comes from the last run of ``bash .ci/run`` unless its row names another run. A figure
whose make target is ``make perf`` was printed by the same case in that run, since ``make test``
runs every case of ``make perf`` except the seven fairness cases at other settings. The Known
issues document lists every target that is missed.

The memory's R stalls, latencies and order of interleaved beats are drawn from the case's seed,
so a missed read-beat share or FORK latency and every start latency are also given over several
seeds. ``read_share_spread_beats``, ``fork_latency_500`` and ``sched_fill_newcomer`` were run over
seeds 1 to 8 on the RTL of this release, one case and seed at a time, with the command below for
each seed ``n`` and without ``SEED`` for the figure at the case's own seed. ``SEED`` replaces the
seed line of the case, and the harness log prints the seed it ran. Each run had a build folder
of its own (``TOP_BUILD``) and reused one build of the engine (``HARNESS``).

.. code-block:: text

   SEED=n COVERAGE=0 JOBS=2 bash dv/scripts/run_top.sh dv/tests/cases/read_share_spread_beats.cmd

``sched_start_latency``, ``sched_two_newcomers`` and ``sched_start_cold_table`` were run over
seeds 1 to 16 and ``sched_one_node_newcomer`` over seeds 1 to 32, on the same RTL and with the
engine built as by that command, by running its harness as ``run_top.sh`` does with
``+seed=n``. Their start latencies were read from the harness logs, and their outputs were not
scored. The same was done with copies of ``sched_two_newcomers`` and ``sched_one_node_newcomer``
that differ from the case in one or two of these ways: ``interleave=off rorder=ready`` added to
the ``mem`` line that sets 500 cycles (whole bursts in the order they fall due), each stream's
prefix written by four APPENDs of 384 tokens, or the wait before the first newcomer lengthened
from 20,000 cycles. The copies are not part of the project's cases.

Read-beat share
---------------

The share is that of cycles carrying a read beat, from the TREE's doorbell to its completion, for
a 64-row tree over an 8,192-token prefix with 10% random R-channel stalls. The target is at least
85%.

.. list-table::
   :header-rows: 1

   * - Case
     - Memory latency and return order
     - Measured
     - Make target
   * - ``target_read_beats``
     - 500 cycles, beats of due bursts interleaved
     - 87.4%
     - ``make perf``
   * - ``read_share_fixed_500``
     - 500 cycles, whole bursts in order
     - 88.1%
     - ``make perf``
   * - ``read_share_spread_bursts``
     - 300 to 700 cycles, whole bursts in the order they fall due
     - 84.9% (missed)
     - ``make perf``
   * - ``read_share_spread_beats``
     - 300 to 700 cycles, beats of due bursts interleaved
     - 79.4% to 80.6% over seeds 1 to 8, and 79.8% at the case's own seed (missed)
     - ``make perf``, and ``SEED=n`` as above

The read path testbench, with consumers that are always ready, gives these shares at 10% R
stalls. Only the figures at a fixed 500-cycle latency with bursts in order or interleaved are
asserted. The others are printed.

.. list-table::
   :header-rows: 1

   * - Latency
     - Bursts in request order
     - Beats of due bursts interleaved
     - Whole bursts in random order
     - Make target
   * - 500 cycles
     - 89.7% to 90.1%
     - 89.8% to 90.4%
     - 83.2% to 86.3%
     - ``make test-rd_path``
   * - 300 to 700 cycles
     - not run
     - 80.6% to 84.3%
     - 81.3% to 85.4%
     - ``make test-rd_path``

FORK latency
------------

FORK of a 32,768-token sequence is measured at the ports, from the descriptor's last R beat to
the completion's W beat. The target is at most 1,500 cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Conditions
     - Measured (cycles)
     - Make target
   * - ``fork_latency_quiet``
     - 500-cycle latency, 10% R stalls, no other tenant, alone and after a FORK and FREE chain
       through 16 sequence numbers
     - 1,358 and 1,365
     - ``make perf``
   * - ``fork_latency_500``
     - The same, beside 64-row TREEs over 2,048-token prefixes of three other tenants, whose
       256-token APPENDs are rung 4,000 cycles after the TREEs and 600 cycles ahead of the FORK
     - 1,917 to 2,194 over seeds 1 to 8, and 1,974 at the case's own seed (missed)
     - ``make perf``, and ``SEED=n`` as above
   * - ``fork_timing``
     - 20 to 60 cycles of latency, with table write-backs outstanding, and beside three APPENDs
       of the same tenant
     - 711 and 822
     - ``make perf``

The FORKs of ``fork_latency_500`` alone and after the chain took 1,358 to 1,370 cycles over seeds
1 to 8, and 1,361 and 1,364 at the case's own seed. The range beside traffic holds only for three
streaming jobs, the fourth context being free. No case times a FORK while every context streams a
64-row job.

Accuracy
--------

The target is that at least 99.9% of output elements lie within 2 BF16 ulps of the float64
golden values.

.. list-table::
   :header-rows: 1

   * - Scope
     - Measured
     - Make target
   * - Worst of the 94 top-level cases with scored outputs (``free_walk_tree_abort``)
     - 99.9830%
     - ``make test``
   * - Stream datapath, 64 query rows, 30 groups of 4 tokens with no bubble
     - at least 99.998%, 64 cycles per group
     - ``make test-datapath``
   * - ``yr_fp_exp2`` over [-150, 0]
     - at most 0.520 ulp
     - ``make test-fp_exp2``
   * - Reciprocal over [1, 65536]
     - at most 0.507 ulp
     - ``make test-fp_recip``

Fairness
--------

Sixteen tenants are backlogged at weights 1 to 4, and each tenant's share of array-busy cycles
must stay within 5% of its weight share over every 200,000-cycle window. ``sched_fairness`` runs
20 windows at the default ``STINT`` of 1,536 and ``QUANTUM`` of 256. Its seven companions
(``sched_fairness_stint*``) run the other settings, whose figures are in the Scheduler document
(Choosing STINT and QUANTUM).

.. list-table::
   :header-rows: 1

   * - Setting
     - Worst relative deviation
     - Make target
   * - ``STINT`` 1,536, ``QUANTUM`` 256 (tenant 4 at weight 1 took 4.86% of the array cycles
       against 2.5%, worst deviation 2.45 percentage points, arrays busy in 33.5% of the cycles)
     - 92.7% (missed)
     - ``make perf``
   * - ``STINT`` 1,536, ``QUANTUM`` 512, 1,024 and 2,048
     - 85.3%, 100.0% and 135.8% (missed)
     - ``make perf``
   * - ``STINT`` 0, ``QUANTUM`` 256, 512, 1,024 and 2,048
     - 43.9%, 48.6%, 78.4% and 135.8% (missed)
     - ``make perf``

At the default ``STINT`` a tenant had no array cycle in one window at ``QUANTUM`` 1,024. No
tenant went without service in any window at the other settings. The seven cases at other
settings were run with ``make perf``'s runner on the RTL of this release, beside a run of
``bash .ci/run``.

The share cases below check a share against the weight share in every 100,000-cycle window,
stepped by 10,000 cycles. For jobs of two query rows the share is of charged service (array
cycles times 64 / 2).

.. list-table::
   :header-rows: 1

   * - Case
     - Measured
     - Make target
   * - ``sched_short_jobs``, four tenants at weight 1, one of them with short jobs
     - worst relative excess over the weight share 0.0% against 5%. The short-job tenant took
       18.3% of the array cycles in the window reported, against a weight share of 25%
     - ``make test-top``
   * - ``sched_few_rows``, two tenants with two query rows beside two with 64
     - worst relative excess of the few-row tenants' charged service 1.9% against 5%
     - ``make test-top``
   * - ``sched_blocked_rings``, 64-row tree over 8,192 tokens beside three blocked rings
     - read beats in 87.9% of the cycles against 85%
     - ``make test-top``
   * - ``review_blocked_newcomers``, the same tree while TREEs wait behind a long APPEND and a
       full completion ring
     - read beats in 82.3% of the cycles against 85% (missed)
     - ``make test-top``
   * - Scheduler testbench, weights 1, 2 and 3 on three contexts
     - shares of 0.162 to 0.165, 0.330 to 0.332 and 0.504 to 0.508
     - ``make test-sched``

Start latency
-------------

A newly backlogged tenant must have its first array cycle within 2,500 cycles of its doorbell.
The measured cases run at 500 cycles of latency with 10% R stalls and the beats of due bursts
interleaved (the memory's default), and poll every 8 cycles or less, so each figure is an upper
bound. In the first three and in ``sched_one_node_newcomer``, four 64-row jobs over 1,536 tokens
hold the four contexts. In ``sched_fill_newcomer`` six 64-row jobs over 768 tokens share them,
and the newcomer rings as soon as a fill reads a save area.

.. list-table::
   :header-rows: 1

   * - Case
     - Measured (cycles)
     - Make target
   * - ``sched_start_latency``, three 64-row newcomers in turn
     - 1,988 to 5,476 over seeds 1 to 16, 33 of the 48 starts above 2,500 (the first newcomer
       2,332 to 3,312), and 2,832, 4,132 and 3,732 at the case's own seed (missed)
     - ``make perf``, and seeds as above
   * - ``sched_two_newcomers``, two newcomers rung 100 cycles apart, the first 20,000 cycles
       after the streams' doorbell writes
     - 2,592 to 3,048 for the first and 7,281 to 8,019 for the second over seeds 1 to 16, and
       2,802 and 7,397 at the case's own seed. Copies over seeds 1 to 16: 3,252 to 3,558 and
       7,597 to 7,983 with whole bursts in order, 2,586 to 3,072 and 7,321 to 7,955 with four
       APPENDs a prefix; with four APPENDs and the first rung 20,000 to 21,500 cycles after, in
       steps of 100 at the case's own seed, 2,586 to 3,162 and 7,457 to 8,081 (missed)
     - ``make perf``, and seeds as above
   * - ``sched_start_cold_table``, three newcomers whose first table line is not cached
     - 2,064 to 5,720 over seeds 1 to 16, 37 of the 48 starts above 2,500 (the first newcomer
       2,532 to 3,488), and 2,856, 3,392 and 2,860 at the case's own seed (missed)
     - ``make perf``, and seeds as above
   * - ``sched_fill_newcomer``, a 64-row newcomer rung as a fill starts
     - 4,644 to 4,892 over seeds 1 to 8, and 4,652 at the case's own seed (missed)
     - ``make perf``, and ``SEED=n`` as above
   * - ``sched_one_node_newcomer``, a newcomer of one node and one head, rung 20,000 cycles
       after the streams' doorbell writes
     - 1,848 to 2,284 over seeds 1 to 32, and 2,120 at the case's own seed. Copies: rung 20,000
       to 23,950 cycles after, in steps of 50 at seeds 1 and 106, 1,756 to 2,652; with whole
       bursts in order, 2,704 to 3,132 over seeds 1 to 16 and 106, and 1,992 to 3,136 rung
       20,100 to 23,900 cycles after, in steps of 100 at the case's own seed (missed)
     - ``make perf``, and seeds as above
   * - ``review_start_latency``, a one-node TREE at 500 cycles of latency without R stalls, first
       with no context busy and then with four 64-row jobs over 1,024 tokens streaming
     - ``ARRAY_CYCLES`` reads 1 when it is read 2,500 cycles after the doorbell, in both parts.
       The start is not timed
     - ``make test-top``

A one-node newcomer's start depends on when it rings against the streams and on the memory's
order: ``sched_one_node_newcomer`` passes at its own timing and order, and copies rung at some
other times or with whole bursts in order miss. Runs of the two-newcomer shapes at the engine's
ports outside these cases, with whole bursts in order, saw the second newcomer start up to 8,810
cycles after its doorbell, which no copy here reached. The figures over seeds and of the copies
come from the runs described at the top of this document.

The Known issues document gives the causes and the figures of a scheduler with a queue of
taken-over contexts, which was built and taken off again.

Synthesis
---------

The full-size ``yr_engine`` is synthesized for ASAP7 with the RVT cells of the slow corner and
timed there at 2.222 ns (450 MHz), with the constraints in ``syn/yr_engine.sdc``. Synthesis aims
at 92% of the period, because with ideal clocks the slice multipliers come out 100 to 170 ps later
than by the estimate of the layout. Every slack below is against 2.222 ns. The estimate of the
layout counts the buffer trees, wire loads and clock tree that layout builds, and ``make synth``
passes or fails on it. The timing with ideal clocks takes every net as the netlist drives it.

``make synth`` was last run on the RTL as it stands.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Make target
   * - Worst setup slack, estimate of the layout
     - +183 ps, met
     - ``make synth``
   * - Worst setup slack, ideal clocks and unbuffered nets
     - -126.1 ps in ``u_sched`` (``u_cpl.pub_tail_q`` through ``u_ring_fe.tree_pending_o`` to
       ``u_sched.u_job.primed_q``), 38 cells, of which one ``INVx1`` with 18 loads takes 498.5 ps.
       Eight endpoints miss, all in ``u_sched.u_job``, with a total of -296.5 ps
     - ``make synth``
   * - Cells
     - 3,174,308, of them 544,175 flops
     - ``make synth``
   * - RAM macros
     - 302
     - ``make synth``
   * - Area
     - 934,722 um\ :sup:`2`
     - ``make synth``
   * - Wall time and peak memory, three threads
     - 494 s, 10.5 GB
     - ``make synth``

The RAM wrappers map every array over 4,096 bits to the macro that needs the fewest tiles, and
among those to the one with the smallest outline with its halo.

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Units
   * - ``fakeram7_2048x39``
     - 65
     - ``yr_page_alloc`` (64), ``yr_kv_write`` (1)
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
   * - ``fakeregfile_32x46``
     - 12
     - ``yr_sched`` (12)

Layout
------

Each unit is placed and routed alone for ASAP7 with ``make pnr-unit``, from ``syn/config.mk`` and
``syn/yr_engine.sdc`` at 2.222 ns. The README says which units are laid out at which sizes. Slack
is taken after the final extraction at the slow (WC) and fast (BC) corners, over the paths
between registers, those to and from the ports, and those to the reset pins, whose recovery is
counted with setup and removal with hold. Cells after layout count the standard cells
of LEF class ``CORE``, including the buffers of timing and hold repair, and the area is that of
those cells and the macros. DRC gives the router's violations after detailed routing, and
Equivalence the check of the routed netlist against its RTL at the same sizes.

Reset from X simulates the routed netlist from unknown values with the cell models, every data input
at 0 and the reset held for eight cycles. It passes where every control output is known at the end
of reset and in each of the 32 cycles after it. ``syn/x_start_tb.py`` takes as control outputs those
whose names end in a valid, ready, interrupt, doorbell, halt, event, busy, hold, restart, fault,
error, written, last, credit, active, pending, live, job, lock, abort, loading, head, tail, used,
count, configuration, ring status or release word.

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
     - Make target
   * - ``yr_cpl``
     - full
     - 4,803
     - 7,732
     - 955.4
     - 0
     - +586.5
     - +38.2
     - +963.2
     - +37.9
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_cpl``
   * - ``yr_axi_wr``
     - full
     - 4,761
     - 7,488
     - 856.9
     - 0
     - +1011.8
     - +56.7
     - +1142.4
     - +34.9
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
     - +1094.6
     - +90.2
     - +1210.4
     - +41.9
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_count_share``
   * - ``yr_tree_mask``
     - full
     - 16,392
     - 17,933
     - 2,595.0
     - 0
     - +540.1
     - +52.1
     - +1197.1
     - +33.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_tree_mask``
   * - ``yr_kv_write``
     - full
     - 26,622
     - 32,233
     - 14,018.6
     - 5
     - +402.6
     - +35.9
     - +1005.1
     - +17.0
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_kv_write``
   * - ``yr_ring_fe``
     - full
     - 25,697
     - 42,855
     - 6,860.0
     - 8
     - +146.5
     - +16.1
     - +668.7
     - +22.7
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_ring_fe``
   * - ``yr_regs``
     - full
     - 30,392
     - 42,974
     - 5,890.9
     - 0
     - +520.1
     - +23.1
     - +1169.0
     - +28.7
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_regs``
   * - ``yr_fork_cow``
     - full
     - 38,408
     - 43,010
     - 7,237.1
     - 4
     - +547.5
     - +21.4
     - +1028.9
     - +18.1
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_fork_cow``
   * - ``yr_softmax``
     - full
     - 48,382
     - 50,880
     - 8,902.8
     - 8
     - +314.5
     - +45.2
     - +1071.4
     - +21.2
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_softmax``
   * - ``yr_kv_fetch``
     - full
     - 68,222
     - 78,151
     - 22,038.7
     - 4
     - +426.9
     - +43.1
     - +869.9
     - +11.2
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_kv_fetch``
   * - ``yr_seq_table``
     - reduced
     - 57,528
     - 63,036
     - 11,691.7
     - 1
     - +581.7
     - +59.9
     - +986.5
     - +30.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_seq_table``
   * - ``yr_page_alloc``
     - reduced
     - 84,021
     - 98,123
     - 121,883.7
     - 32
     - +318.9
     - +54.2
     - +874.9
     - +18.0
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_page_alloc``
   * - ``yr_sched``
     - reduced
     - 121,930
     - 234,834
     - 28,387.5
     - 12
     - +336.2
     - +8.7
     - +821.9
     - +10.7
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_sched``
   * - ``yr_qk_array_lane``
     - full
     - 1,464
     - 1,685
     - 209.9
     - 0
     - +638.5
     - +63.4
     - +1190.7
     - +40.1
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_qk_array_lane``
   * - ``yr_pv_array_lane``
     - full
     - 11,738
     - 12,289
     - 1,611.1
     - 0
     - +338.3
     - +54.4
     - +1012.1
     - +28.2
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_pv_array_lane``
   * - ``yr_adder_tree_4``
     - 4 inputs
     - 3,917
     - 4,165
     - 522.9
     - 0
     - +665.2
     - +67.3
     - +1216.3
     - +38.5
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_adder_tree_4``
   * - ``yr_adder_tree_128``
     - 128 inputs
     - 163,723
     - 174,497
     - 22,088.6
     - 0
     - +667.7
     - +51.0
     - +1138.3
     - +33.1
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_adder_tree_128``
   * - ``yr_qk_array_16``
     - 16 lanes
     - 179,710
     - 194,754
     - 32,544.8
     - 4
     - +366.1
     - +17.0
     - +955.6
     - +11.8
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_qk_array_16``
   * - ``yr_pv_array_8``
     - 8 lanes
     - 121,008
     - 127,901
     - 37,130.5
     - 40
     - +433.7
     - +53.1
     - +929.9
     - +18.2
     - 0
     - proved
     - passed
     - ``make pnr-unit PNR_TOP=yr_pv_array_8``

Every row comes from one run of plain ``make pnr`` on a clean checkout of the RTL and flow of
this release, after plain ``make synth``; that run passed every unit in 6,973 s.
The testbenches of the three reduced units pass at the reduced sizes with ``make test-reduced``.

These settings of the layout differ from the stock flow. Recovery and removal at the reset pins
are left untimed before the clock tree step, and are timed and repaired from it on. The ports are
timed against a
virtual clock that follows the arrival of the clock tree, because against the clock port itself
inputs with a 111 ps hold budget stood against a tree of about 300 ps. ``yr_fork_cow`` is placed
at 25% utilization with a 6 um halo, and its four register files are placed by hand in two
back-to-back pairs (``syn/fork_cow_macros.tcl``), because with the macro placer's arrangement the
router left 314 violations on M4. ``yr_sched`` takes a die sized for its 14,807 port bits and a
hold margin of 30 ps with a buffer cap of 100% of its cells. ``yr_pv_array_8`` is placed at 30%
utilization to leave perimeter for its 9,843 port bits. ``yr_kv_write`` repairs hold to a margin
of 20 ps, because without it the layout missed hold at BC by 1.2 ps on a register that drives a
RAM macro's write data through one inverter.

Reset check of the synthesized engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-x-start`` synthesizes the whole ``yr_engine`` at the reduced sizes and runs the reset
check on that netlist for 300 cycles after reset. The reduced set leaves the arrays, the softmax
and the read path at full size.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Make target
   * - Cells
     - 3,137,614, of them 537,779 registers
     - ``make synth-x-start``
   * - RAM macros
     - 266
     - ``make synth-x-start``
   * - Worst setup slack, estimate of the layout
     - +275 ps, met
     - ``make synth-x-start``
   * - Wall time of the target and peak memory of synthesis, three threads
     - 584 s, 10,152 MB
     - ``make synth-x-start``
   * - Reset check
     - passed. The eleven control outputs of both ports (valid, ready and ``m_axi_wlast_o``) were
       known at the end of reset and in each of the 300 cycles after it
     - ``make synth-x-start``

Gate-level runs
---------------

The gate-level targets run the top-level case ``two_tenant_step`` (tenants 3 and 12, one serving
step each, side by side) with one or more units replaced by their netlists. Each unit is
synthesized alone at full size with the script and constraints of ``make synth-units``, and
``syn/gls_netlist.py`` wraps its netlist in a module with the RTL's ports and parameters. The
cells are simulated without timing and the RAM macros with their simulation models. The case is
judged as in an RTL run, by the harness's checks against the reference model and by the scoring
of the TREE outputs.

.. list-table::
   :header-rows: 1

   * - Netlists
     - Cells
     - Result
     - Make target
   * - The twelve control units (``yr_regs``, ``yr_ring_fe``, ``yr_cpl``, ``yr_axi_wr``,
       ``yr_count_share``, ``yr_tree_mask``, ``yr_fork_cow``, ``yr_kv_write``,
       ``yr_seq_table``, ``yr_page_alloc``, ``yr_kv_fetch``, ``yr_sched``)
     - 509,109
     - passed after 66,621 cycles, 14 completions, 5,120 of 5,120 output elements within 2 ulps
     - ``make gls-top``
   * - ``yr_softmax`` alone
     - 48,382
     - passed after 66,621 cycles, 5,120 of 5,120 within 2 ulps (worst 0.5 ulp)
     - ``make gls-datapath``
   * - ``yr_qk_array`` alone
     - 950,641
     - passed after 66,621 cycles, 5,120 of 5,120 within 2 ulps (worst 0.5 ulp)
     - ``make gls-datapath``
   * - ``yr_pv_array`` alone
     - 1,667,057
     - passed after 66,621 cycles, 5,120 of 5,120 within 2 ulps (worst 0.5 ulp)
     - ``make gls-datapath``
   * - The whole engine from ``make synth``
     - 3,160,604
     - not run
     - ``make gls-engine``

``make gls-top`` and ``make gls-datapath`` were run on the RTL of this release. ``make
gls-datapath`` refuses a run where the free memory does not cover its synthesis and harness
build with 4 GB to spare (up to 14 GB for the PV array). It took 1,786 s, and the case on the PV
array's netlist peaked at 7.2 GB. ``make gls-engine`` needs about 20 GB of free memory for its
harness build, which was stopped at 16.2 GB and still growing.

To show that the case sees the gates, one cell was changed in a copy of a netlist. Replacing the
``BUFx2`` that drives bit 2 of the write strobe of ``yr_cpl`` by an ``INVx2`` failed the harness
at cycle 1,726. Replacing the ``INVx1`` that drives ``prob_o[88]`` of ``yr_softmax`` by a
``BUFx2`` passed the harness's checks but failed the scoring, with 66 of 5,120 elements within
2 ulps.

Formal proofs
-------------

``make formal`` runs fourteen proofs, five of them bounded. The properties, their depths and the
planted fault that each proof was shown to catch are in the Top-level verification document
(Formal proofs).

Coverage
--------

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Measured
     - Make target
   * - Lines
     - at least 90%
     - 99.26% (1,612 of 1,624 points)
     - ``make coverage``
   * - Branches
     - at least 90%
     - 99.37% (2,047 of 2,060 points)
     - ``make coverage``
   * - Cover points
     - every point hit or listed
     - every point hit or listed with its reason in ``dv/tests/coverage_exclusions.txt``
     - ``make coverage``

Planted faults
--------------

The planted-fault table has 89 rows. In the last CI run 76 of the 79 rows it then held were
killed, two are waived and one is proved equivalent, and the ten rows added since were each
killed by ``bash dv/mutants/run.sh``. The table, the waivers and the proof are in the Mutation
testing document.

Soak
----

``make soak`` runs each random generator on 20 seeds that CI does not run. The soak was run on the
design before the completion-first order. The three failing seeds now run in ``make test`` as
cases.

.. list-table::
   :header-rows: 1

   * - Generator
     - Seeds
     - Commands completed
     - Failures
     - Outcome
   * - ``random_mix``
     - 20
     - 5,558
     - 0
     -
   * - ``random_stress``
     - 20
     - 7,176
     - 1
     - Seed 5214, a fault of the reference model's grant rule under overlapping commands. Fixed,
       and run as the case ``random_stress_5214``
   * - ``random_errors`` with ``forks=25``
     - 20
     - 4,933
     - 2
     - Seed 5307, an ACCEPT completed ahead of an earlier TREE on its sequence. Fixed by the
       completion-first order, and run as the case ``random_errors_5307``. Seed 5312, a testbench
       fault on the draft rows of a TREE aborted before its writes with a failed FREE behind it.
       Fixed, and run as the case ``random_errors_5312``
   * - ``spill_mix_arrivals``
     - 20
     - 1,170
     - 0
     -
