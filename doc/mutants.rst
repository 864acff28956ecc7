Mutation testing
================

Mutation testing measures whether the testbenches notice a wrong line of RTL. A mutant is a
deliberate test bug: one line of the design changed by one small fault, planted in a copy of the
repository and never in the design itself. Each mutant names the test that must catch it. The
mutant is killed when that test fails on the copy and survives when it passes.

The mutants are kept in ``dv/mutants/table.tsv``, one row each. The table is drawn once by
``dv/mutants/draw.sh`` and committed before any mutant is run. Later draws only add rows. A row is
removed only when its mutant does not build or its line no longer exists.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - ``M01``, ``M02`` and so on, never reused
   * - ``file``, ``line``
     - The RTL file and the line number at the time of the draw
   * - ``unit``
     - Module of the file
   * - ``kind``
     - ``control`` or ``data``
   * - ``fault``
     - The operator that made the change
   * - ``old``, ``new``
     - The whole line before and after the change, without its indentation
   * - ``test``
     - The make target that must fail, ``test-<unit>`` or ``test-top``

Drawing mutants
---------------

``bash dv/mutants/draw.sh [N [FILE...]]`` draws N rows (30 by default) from the committed tree.
Every line of ``rtl/core``, ``rtl/common`` and ``rtl/fp`` is a candidate, or every line of the
given files when you name them, except in generated tables and packages. Comments, assertion
macros, code under ``ifndef SYNTHESIS``, module parameter lists, declarations, loop headers and the
reset condition itself are left out, because a fault there either does not build or changes no
behaviour that a test can see.

A line is ``control`` when it lies in an ``always_ff`` block with an asynchronous reset, or in any
other ``always_ff`` or ``always_comb`` block and holds a condition, a case, a counter step or a
handshake, state or pointer signal. Every other line is ``data``. The draw splits its rows between
the two kinds so that the whole table, with the new rows, holds as many ``control`` rows as
``data`` rows, or one ``control`` row more when the count is odd.

The candidates are shuffled by ``shuf`` with a fixed random source, so that a draw from the same
commit gives the same rows. The lines are taken in the shuffled order. Each line gets the first
operator in the list below that applies to it, starting one place further down the list for each
new row. A line to which no operator applies is passed over. Lines already in the table are never
drawn again.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change (first place on the line where it applies)
   * - ``equal``
     - ``==`` becomes ``!=``
   * - ``not_equal``
     - ``!=`` becomes ``==``
   * - ``compare``
     - ``<`` becomes ``<=``, else ``>`` becomes ``>=``, else ``>=`` becomes ``>``
   * - ``logic``
     - ``&&`` becomes ``||``, else ``||`` becomes ``&&``
   * - ``step``
     - ``+ 1`` becomes ``- 1`` and ``- 1`` becomes ``+ 1`` (also for ``1'b1`` and ``'d1``)
   * - ``constant``
     - ``1'b0`` and ``1'b1`` are swapped, else ``'0`` and ``'1``
   * - ``invert``
     - A ``~`` or ``!`` in front of a name or a parenthesis is dropped
   * - ``condition``
     - The condition of an ``if`` is forced to ``1'b1`` in odd rows and ``1'b0`` in even rows
   * - ``reset``
     - A constant assigned in a reset branch is flipped
   * - ``index``
     - A simple index ``[x]`` becomes ``[x + 1]``

The test of a row is the smallest unit testbench whose ``tb.f`` lists the file, counted in RTL
files. A file that no unit testbench compiles gets ``test-top``.

Running mutants
---------------

.. code-block:: sh

   bash dv/mutants/run.sh              # every row whose unit testbench exists
   bash dv/mutants/run.sh --top        # the same, plus the test-top rows
   bash dv/mutants/run.sh M04 M17      # chosen rows

``make mutants`` runs the second form, so that ``make test`` runs every row. A unit testbench
exists when a ``dv/unit/*/unit.mk`` in the repository lists it. The runner copies the tracked
files of the repository into ``build/mutants/base`` and runs each selected test there first, in
parallel. A test that fails without a mutant fails the whole run. Each mutant is then copied into
``build/mutants/<id>``, where the line is checked to still hold the old text and is replaced. If
the line has moved, the old text is used where it occurs exactly once in the file. The row's test
then runs in the copy as ``make test-<unit>-sim <unit>_SEEDS=1``, which is the simulator alone on
one seed, from a four-state and a random start. A ``test-top`` row runs the top-level runner on a
short list of cases (``serving_step``, ``decode_malformed``, ``decode_foreign``, ``slot_reuse``,
``several_tenants``, ``cq_flow_control``, ``random_stress``, ``random_mix``, ``fork_during_cow``,
``free_during_tree`` and ``fork_beside_stream``, or the list in ``MUTANT_TOP_CASES``), because
each such row builds the whole engine again. The unmodified copy runs the same list. The copies
run in parallel on ``nproc`` jobs. ``JOBS`` sets another number. ``MUTANT_TIMEOUT`` sets the time
limit of one unit test in seconds (1,800 by default, because the scheduler testbench's two
simulator runs take about 15 minutes on a loaded machine) and ``MUTANT_TOP_TIMEOUT`` that of a top-level
run (3,600 by default). The proofs of equivalence start at once, beside the tests, and
their results are read when the rows are judged. The output of a test is kept in ``test.log`` of
its copy.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - ``killed``
     - The test reached simulation and failed on a check, an assertion or the cycle watchdog
   * - ``survived``
     - The test passed
   * - ``not_built``
     - The test failed before the testbench printed its first line, so the mutant did not build
   * - ``not_run``
     - The test does not get as far as running on the unmodified copy
   * - ``timeout``
     - The test ran past ``MUTANT_TIMEOUT``
   * - ``gone``
     - The old text is no longer on one line of the file

Only ``killed`` counts as a kill. The runner prints one line per mutant and a count per result.
It exits with 1 when any selected mutant has another result, unless the mutant is waived in
``dv/mutants/waivers.txt`` or is proved equivalent. The waiver file holds at most two waivers,
one a line, as the row id followed by the reason. A line without a reason waives nothing.

A survivor is answered in one of three ways: a new check in a testbench that kills it, a proof
of equivalence, or one of the two waivers. A survivor that has none of these yet is listed, with
the reason, in ``dv/mutants/known_survivors.txt`` and in the Known issues document, as a failing
test would be. The runner reports it as a known issue and it does not fail the run, but it is
not a waiver and it still needs a test.

Proofs of equivalence
---------------------

A survivor with a folder ``dv/mutants/equiv/<id>`` is handed to ``bash dv/mutants/prove.sh
<id>``. The script plants the mutant in a copy of its file under ``build/mutants/equiv/<id>``,
renames the module with a ``_mutant`` suffix and runs the folder's Yosys script on the design
and the copy. The script flattens both, maps their memories to flops, pairs every signal of the
same name with ``equiv_make`` except those listed in ``blacklist.txt``, and proves all pairs at
once by induction (``equiv_induct``). The mutant counts as equivalent only when
``equiv_status -assert`` reports every pair proven. A proof that fails, stops or leaves a pair
unproven is not a pass.

A mutant may differ from the design only in an output that its interface leaves undefined,
such as the payload of a response that is not valid. The folder then holds a wrapper that masks
that output with its valid signal, and both the design and the copy are compared through it.

Results
-------

The table below holds the outcome of every row. The 43 rows with a unit test were run with
``JOBS=3 bash dv/mutants/run.sh``, which took 6 minutes 58 seconds on a machine shared with
seven other builds. That run killed 41 of them. M45 survived and is waived, and M40 ran past the
300-second limit, because every cycle of the mutant fails an assertion and the simulator slowed
down under the flood of messages. The simulator now stops a run at its 50th error, and M40 was
run again alone (``JOBS=3 bash dv/mutants/run.sh M40``).

``make mutants`` ran all 57 rows as part of ``bash .ci/run`` on a machine of eight cores, beside
the unit and top-level tests: 53 were killed, M25 and M45 survived and are waived, M34 survived and
its proof of equivalence held again, and M57 survived the ten top-level cases it then ran. The
whole run took 51 minutes, most of it the six builds of the engine (the top-level suite and five
top-level rows) and the longest top-level cases.

The KV fetch testbench was added after that run, and rows M55 to M57 were moved to it. ``JOBS=2
bash dv/mutants/run.sh M55 M56 M57`` killed all three in 9 seconds, each on a check of the
testbench within the first 40 cycles of the four-state run. Each was also killed from a random
start on seed 2, run by hand in its copy. M25 and M34 then moved to the ring front end and sequence
table testbenches, which now compile their files, so no row builds the engine. ``JOBS=2 bash
dv/mutants/run.sh M25 M34`` reported both as survivors, M25 waived and M34 proved equivalent.

Row M58 was not drawn. It was written by hand, in the table's format and committed before its
run, for the copy of the parent word that the scheduler setup keeps for every job, which no
drawn row reaches. It drops the hand-off of that copy to the tree-mask generator at a fill, so the
fill builds its masks from the parents handed over last. ``JOBS=1 bash dv/mutants/run.sh M52 M53
M54 M58`` killed all four rows in about 9 minutes, M58 at cycle 5,317 of the four-state run, on
the testbench's check of a fill's mask rows against the tree read at setup.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Kind
     - Fault
     - Test
     - Result
   * - M01
     - ``yr_ring_fe``
     - data
     - equal
     - ``test-ring_fe``
     - killed (commands acted on out of ring order)
   * - M02
     - ``yr_fork_cow``
     - control
     - condition
     - ``test-fork_cow``
     - killed (FREE of a READING sequence completed before its job)
   * - M03
     - ``yr_fork_cow``
     - control
     - logic
     - ``test-fork_cow``
     - killed (FORK completion length)
   * - M04
     - ``yr_fp32_add``
     - control
     - condition
     - ``test-fp32_add``
     - killed (unknown sum)
   * - M05
     - ``yr_fp32_mul``
     - control
     - reset
     - ``test-fp32_mul``
     - killed (latency check)
   * - M06
     - ``yr_cpl``
     - data
     - index
     - ``test-cpl``
     - killed (MSI data)
   * - M07
     - ``yr_ring_fe``
     - data
     - equal
     - ``test-ring_fe``
     - killed (commands acted on out of ring order)
   * - M08
     - ``yr_cpl``
     - control
     - constant
     - ``test-cpl``
     - killed (completion write compare)
   * - M09
     - ``yr_rd_path_issue``
     - control
     - index
     - ``test-rd_path``
     - killed (grant without a free tag)
   * - M10
     - ``yr_regs``
     - control
     - reset
     - ``test-regs``
     - killed (reset value read back)
   * - M11
     - ``yr_count_share``
     - data
     - index
     - ``test-fork_cow``
     - killed (arbiter accepted without a request)
   * - M12
     - ``yr_rd_path_issue``
     - control
     - logic
     - ``test-rd_path``
     - killed (progress watchdog)
   * - M13
     - ``yr_rd_path_issue``
     - control
     - constant
     - ``test-rd_path``
     - killed (stream granted ahead of a waiting client)
   * - M14
     - ``yr_count_share``
     - data
     - index
     - ``test-fork_cow``
     - killed (unknown lane response ready)
   * - M15
     - ``yr_regs``
     - control
     - index
     - ``test-regs``
     - killed (SPILL_COUNT read back)
   * - M16
     - ``yr_fp_exp2``
     - control
     - reset
     - ``test-fp_exp2``
     - killed (unknown result)
   * - M17
     - ``yr_ram_1r1w``
     - data
     - constant
     - ``test-common_ram``
     - killed (one-row tiled 1R1W read back)
   * - M18
     - ``yr_regs``
     - data
     - logic
     - ``test-regs``
     - killed (illegal CQ_BASE_HI accepted)
   * - M19
     - ``yr_fifo``
     - data
     - not_equal
     - ``test-common_fifo``
     - killed (pop_valid when empty)
   * - M20
     - ``yr_fp32_max``
     - data
     - equal
     - ``test-fp32_max``
     - killed (result compare)
   * - M21
     - ``yr_ring_fe``
     - data
     - not_equal
     - ``test-ring_fe``
     - killed (well-formed FREE refused)
   * - M22
     - ``yr_skid``
     - control
     - condition
     - ``test-common_skid``
     - killed (output valid lost)
   * - M23
     - ``yr_regs``
     - data
     - logic
     - ``test-regs``
     - killed (weight 0 accepted)
   * - M24
     - ``yr_fork_cow``
     - data
     - logic
     - ``test-fork_cow``
     - killed (child write outside the child table)
   * - M25
     - ``yr_ring_fe``
     - control
     - condition
     - ``test-ring_fe``
     - survives, waived
   * - M26
     - ``yr_fifo``
     - control
     - constant
     - ``test-common_fifo``
     - killed (count compare)
   * - M27
     - ``yr_arb_rr``
     - data
     - index
     - ``test-common_arb``
     - killed (grant compare)
   * - M28
     - ``yr_ring_fe``
     - control
     - condition
     - ``test-ring_fe``
     - killed (commands acted on out of ring order)
   * - M29
     - ``yr_rd_path_issue``
     - data
     - index
     - ``test-rd_path``
     - killed (stream passed over twice)
   * - M30
     - ``yr_rd_path_deliver``
     - data
     - index
     - ``test-rd_path``
     - killed (data compare)
   * - M31
     - ``yr_page_alloc_count``
     - control
     - index
     - ``test-page_alloc``
     - killed (pool over-commit assertion)
   * - M32
     - ``yr_page_alloc_quota``
     - control
     - condition
     - ``test-page_alloc``
     - killed (reservation status)
   * - M33
     - ``yr_page_alloc_take``
     - data
     - logic
     - ``test-page_alloc``
     - killed (take without reservation assertion)
   * - M34
     - ``yr_seq_table``
     - control
     - reset
     - ``test-seq_table``
     - survives, proved equivalent
   * - M35
     - ``yr_seq_table``
     - data
     - index
     - ``test-seq_table``
     - killed (lookup answer)
   * - M36
     - ``yr_seq_table``
     - data
     - invert
     - ``test-seq_table``
     - killed (flop view after updates)
   * - M37
     - ``yr_tree_mask``
     - data
     - equal
     - ``test-sched``
     - killed (unexpected scratch request)
   * - M38
     - ``yr_tree_mask``
     - control
     - condition
     - ``test-sched``
     - killed (mask row compare)
   * - M39
     - ``yr_tree_mask``
     - control
     - equal
     - ``test-sched``
     - killed (unexpected mask row)
   * - M40
     - ``yr_qk_array``
     - control
     - condition
     - ``test-datapath``
     - killed (unknown multiplier operands) on the second run, time-out on the first
   * - M41
     - ``yr_qk_array_issue``
     - data
     - equal
     - ``test-datapath``
     - killed (unknown read valid)
   * - M42
     - ``yr_out_writer``
     - data
     - step
     - ``test-datapath``
     - killed (beat missing in an output burst)
   * - M43
     - ``yr_axi_wr``
     - data
     - index
     - ``test-axi_wr``
     - killed (memory word compare)
   * - M44
     - ``yr_axi_wr``
     - control
     - index
     - ``test-axi_wr``
     - killed (response cookie not owed)
   * - M45
     - ``yr_axi_wr``
     - control
     - constant
     - ``test-axi_wr``
     - survived, waived
   * - M46
     - ``yr_kv_write_ctx``
     - control
     - constant
     - ``test-kv_write``
     - killed
   * - M47
     - ``yr_kv_write``
     - data
     - index
     - ``test-kv_write``
     - killed once the testbench presented an APPEND while another ran, survived before
   * - M48
     - ``yr_kv_write``
     - data
     - index
     - ``test-kv_write``
     - killed
   * - M49
     - ``yr_bt_cache``
     - control
     - equal
     - ``test-bt_cache``
     - killed
   * - M51
     - ``yr_bt_cache_wb``
     - data
     - index
     - ``test-bt_cache``
     - killed
   * - M52
     - ``yr_sched_ctx``
     - data
     - not_equal
     - ``test-sched``
     - killed
   * - M53
     - ``yr_sched_spill``
     - data
     - logic
     - ``test-sched``
     - killed
   * - M54
     - ``yr_sched_spill``
     - control
     - constant
     - ``test-sched``
     - killed
   * - M55
     - ``yr_kv_fetch``
     - data
     - equal
     - ``test-kv_fetch``
     - killed (table request with no page waiting)
   * - M56
     - ``yr_kv_fetch``
     - control
     - condition
     - ``test-kv_fetch``
     - killed (owner read of the wrong page)
   * - M57
     - ``yr_kv_fetch``
     - control
     - condition
     - ``test-kv_fetch``
     - killed (owner read withdrawn before the count port took it); survived the top-level
       cases
   * - M58
     - ``yr_sched_setup``
     - control
     - condition
     - ``test-sched``
     - killed (mask row of a fill that differs from the tree read at setup)
   * - M59
     - ``yr_fork_cow``
     - control
     - constant
     - ``test-fork_cow``
     - killed (page count decremented below zero)
   * - M60
     - ``yr_fork_cow``
     - data
     - equal
     - ``test-fork_cow``
     - killed (walk probe while ``walk_active_o`` is low), survived before that check
   * - M61
     - ``yr_fork_cow``
     - data
     - equal
     - ``test-fork_cow``
     - killed (FREE of a READING sequence completed before its job)
   * - M62
     - ``yr_fork_cow``
     - control
     - logic
     - ``test-fork_cow``
     - killed (progress watchdog)
   * - M63
     - ``yr_fork_cow``
     - data
     - invert
     - ``test-fork_cow``
     - killed (progress watchdog)
   * - M64
     - ``yr_fork_cow``
     - control
     - constant
     - ``test-fork_cow``
     - killed (first update or probe of an empty sequence's walk a cycle late), survived before
       that check
   * - M66
     - ``yr_sched_ctx``
     - data
     - not_equal
     - ``test-sched``
     - killed (a second claim of a context whose spill had rows left to read), survived before
       that check
   * - M67
     - ``yr_sched_spill``
     - control
     - condition
     - ``test-sched``
     - killed
   * - M68
     - ``yr_sched_spill``
     - control
     - constant
     - ``test-sched``
     - killed
   * - M69
     - ``yr_sched_issue``
     - data
     - logic
     - ``test-sched``
     - killed (page loaded with the deficit spent while another tenant was due), survived before
       that check
   * - M70
     - ``yr_qk_array_issue``
     - data
     - constant
     - ``test-datapath``
     - killed
   * - M71
     - ``yr_rd_path_issue``
     - data
     - constant
     - ``test-rd_path``
     - killed
   * - M72
     - ``yr_rd_path_issue``
     - data
     - constant
     - ``test-rd_path``
     - killed
   * - M73
     - ``yr_sched_job``
     - control
     - constant
     - ``test-sched``
     - killed
   * - M74
     - ``yr_sched_issue``
     - data
     - signal
     - ``test-sched``
     - killed (two visits in turn of one tenant between two visits of a tenant that stays ready)
   * - M76
     - ``yr_sched_spill``
     - control
     - condition
     - ``test-sched``
     - killed (a long accumulator burst after a takeover)
   * - M78
     - ``yr_sched_spill``
     - control
     - constant
     - ``test-sched``
     - killed (a short accumulator burst before any takeover)
   * - M80
     - ``yr_sched_job``
     - control
     - constant
     - ``test-sched``
     - killed (``a_unlock_drained``)
   * - M81
     - ``yr_sched_ctx``
     - control
     - constant
     - ``test-sched``
     - killed (no queued entry dropped in the phase whose queued victim aborts)
   * - M82
     - ``yr_sched_ctx``
     - data
     - constant
     - ``test-sched``
     - killed (a queued context's rows released for a 64-row victim)
   * - M83
     - ``yr_sched_ctx``
     - control
     - constant
     - ``test-sched``
     - killed (``a_push_queued``), survived before the dead check at the give-up was removed
   * - M84
     - ``yr_sched_ctx``
     - control
     - constant
     - ``test-sched``
     - killed (a long accumulator burst after a takeover)
   * - M85
     - ``yr_sched_ctx``
     - data
     - logic
     - ``test-sched``
     - killed (``a_held_pending``)
   * - M86
     - ``yr_sched_ctx``
     - control
     - condition
     - ``test-sched``
     - killed (a spill started ahead of a context given up earlier)
   * - M87
     - ``yr_sched_ctx``
     - data
     - logic
     - ``test-sched``
     - killed (a context queued for a victim without rows)
   * - M88
     - ``yr_sched_ctx``
     - control
     - constant
     - ``test-sched``
     - killed (a short accumulator burst before any takeover)
   * - M89
     - ``yr_sched_issue``
     - control
     - condition
     - ``test-sched``
     - killed (a page loaded over the cap)
   * - M90
     - ``yr_sched_issue``
     - control
     - constant
     - ``test-sched``
     - killed (a first page loaded while setup reads were left)
   * - M91
     - ``yr_sched_issue``
     - control
     - constant
     - ``test-sched``
     - killed (``a_deficit_floor``)
   * - M92
     - ``yr_sched_issue``
     - control
     - condition
     - ``test-sched``
     - killed (a stint cut short after a fill)
   * - M93
     - ``yr_sched_load``
     - control
     - constant
     - ``test-sched``
     - killed (a fill read offered during the pause)
   * - M94
     - ``yr_sched_job``
     - control
     - constant
     - ``test-sched``
     - killed (``a_spill_end_state``)

Rows M01 to M03, M06 to M08, M11, M14, M21, M24, M25 and M28 were drawn with the top-level suite
as their test. The front end, walk engine and completion unit testbenches now kill all of them
but M25, so their test column names those testbenches. The sequence table testbench kills M35
and M36 from the second draw. M25 and M34 survive every unit testbench and now name the front end
and sequence table testbenches too, because the waiver of M25 and the proof of M34 do not rest on
the test, and the top-level suite would build the engine again for each. M36 inverted the drop decision
on a line that no longer exists since the sequence table decides the drop of each updater's
request before the update arbiter. Its row now inverts the same decision on the new line, where
the sequence table testbench still kills it. Rows M55 to M57 also had the top-level suite as their test until the KV fetch
testbench was written, and now name that testbench.

Survivors
~~~~~~~~~

M17 survived its first run, because the RAM testbench had no tiled 1R1W RAM that is one macro
deep. The testbench now checks a 128x64 1R1W RAM, which maps to one register-file macro.

M57 survived the top-level cases, because it drops an owner read only when the count port refuses
the KV fetch unit in the cycle the read is first offered, which no top-level case produced. The KV
fetch testbench refuses owner reads for stretches of up to 120 cycles and checks that every
request stays offered, unchanged, until it is taken.

M60 survived its first run, because the walk engine testbench did not look at ``walk_active_o``.
The write-back buffer keeps the lines of the walked sequence only while that output is high, and
a walk holds the memory copy of each line from its read until the probe answer. The testbench now
requires ``walk_active_o`` high, naming the probed sequence, whenever a walk probe is offered or
answered, and that check kills M60.

M64 sets the lane hold flag in every idle cycle instead of clearing it. The flag is rewritten in
the first cycle of every command, and until then it can only keep the count updates from being
reported finished. That matters only for a FORK or FREE of a sequence that holds no block, which
the mutant ends one cycle later. The walk engine testbench walked no such sequence, so M64
survived. The Page sharing section of the Microarchitecture document now gives the cycle of the
first update or probe of such a walk, and the testbench walks an empty sequence in about one
command of twelve and checks that cycle, which kills M64.

M66 inverts the spill's test of rows still to read (``spill_reading`` in ``yr_sched_ctx``). It was
killed when it was drawn, and it survived on the design that holds back a first page while its
tenant is in debt, where it was listed as a survivor that only delays a claim. That reasoning was
wrong. The mutant changes two things:

* A taken-over context is freed by the retire of the new job that holds it, and that retire can
  come while the spill still has accumulator rows to read, for example when the new job fails its
  setup or reservation. The design keeps the context from every claim until the spill has asked
  for its last row. The mutant lets a second new job or a fill claim it at once, and a fill can
  then write statistics and accumulator rows that the spill has not yet read.
* From the spill's last row request to its last write response, the mutant keeps a context that
  is free from every claim, so a waiting job claims it only at the spill's end.

No check saw either. In the four-state run of seed 1, the first broke no result that the
testbench compares, and the second only delays a claim.
The scheduler testbench now sees each claim as the rise of its context's loading flag, counts the
spill's accumulator row requests from the spill start against the victim's R, and fails a fill,
or a claim after the takeover, that meets a context whose spill has rows left to read. A phase in
which a job that fails its reservation takes a context over while a second new job waits also
times that job's claim from the first cycle in which a context is free and the loader is idle,
against a bound of 8 cycles (the busy flag or the read count, the registered choice and the
loading flag take one cycle each). M66 fails the first check at cycle 24,312 of the four-state run
of seed 1, in the phase of 60 random jobs, and fails both in the new phase.

M69 lets every visit of the scheduler run until it has charged ``STINT``, not only a visit after
a fill. Long-run shares stay exact, and the scheduler testbench then bounded a visit after a fill
from below only, so M69 survived. The testbench now keeps its own bounds on each tenant's deficit
and checks that a visit without a fill loads no page once its deficit is spent, wherever another
tenant that cannot be passed over shows that two pages in a row belong to one visit (see the
Verification section of the Scheduler document). M69 fails that check in the weighted shares
phase, where a tenant of weight 3 loads a fourth page in one visit.

With both checks in place, ``JOBS=1 bash dv/mutants/run.sh`` on the 11 rows of the walk engine
testbench (M02, M03, M11, M14, M24 and M59 to M64) killed all of them in 21 seconds, and ``JOBS=2
bash dv/mutants/run.sh`` on the 12 rows of the scheduler testbench (M37 to M39, M52 to M54, M58
and M65 to M69) killed all of them in 3 minutes 56 seconds. M64 fell at cycle 1,980 of the
four-state run and M69 at cycle 104,076. The waivers stay at two, M25 and M45.

M25 and M45 are waived, with the reasons in ``dv/mutants/waivers.txt``. M25 loads the decoded
command in every cycle. Since the ring front end takes ``TABLE_BASE`` and ``TABLE_SLOTS`` with the
operand window at the descriptor read, every input of the decode is held from that read until
DECIDE, so the mutant is expected to equal the design. That was reasoned from the unit, not
proved. M45 forces the write port's beat valid during a
burst, which differs only for a client that breaks the port's rule of one beat per cycle.

M34 changes the reset value of the register that holds the sequence of the last lookup. That
register is read only into the lookup answer, which is valid only in the cycle after a lookup,
when both designs have loaded the same sequence. ``bash dv/mutants/prove.sh M34`` pairs the two
flattened sequence tables with the answer masked by its valid, the RAM macros and the
block-table cache kept as merged black boxes. The induction step held for all 5,758 pairs, in 16
minutes on the loaded machine. The script's first reading of the log took the pass for a
failure and was corrected afterwards, and the corrected script has been checked against that log
only, not run again from the start.

Later draws
~~~~~~~~~~~

Rows M31 to M45 were drawn with ``draw.sh 3`` from each of the units that landed after the first
draw: the page allocator, the sequence table, the tree-mask generator, the datapath and the
write port, in that order. Rows M46 to M57 were drawn the same way, after the changes to those
units had been merged, from the KV write unit, the block-table cache, the scheduler and the KV
fetch unit (``yr_kv_fetch.sv``, since the read path already had rows). Each draw was committed
before any of its rows ran. The rows of the KV fetch unit first had the top-level suite as their
test, because no unit testbench compiled that file then.

Rows M59 to M61 were drawn with ``draw.sh 3 rtl/core/yr_fork_cow.sv`` after the walk engine began
to hold offered count requests across an overflow. None of them landed on that logic, so rows
M62 to M64 were written by hand on the lines of the lane hold, with the faults that ``fault.pl``
gives for the ``logic``, ``invert`` and ``constant`` operators, and committed with the drawn rows
before any of them ran. ``JOBS=1 bash dv/mutants/run.sh M59 M60 M61 M62 M63 M64`` killed M59, M61,
M62 and M63 within a few seconds each. ``JOBS=1 bash dv/mutants/run.sh M60 M64``, run after the
``walk_active_o`` check was added, killed M60 and left M64.

Rows M65 to M68 were drawn with ``draw.sh 4 rtl/core/yr_sched_ctx.sv rtl/core/yr_sched_issue.sv
rtl/core/yr_sched_spill.sv rtl/core/yr_qk_array_issue.sv`` once spills ahead, stints and the
newcomer holds were merged. They fell on the victim's spill start and the takeover's wait in
``yr_sched_ctx`` and on the release bitmap's row count and statistics register in
``yr_sched_spill``. The draw reached neither the stint limit nor the QK array's hold, so M69 (the
stint limit of the visit logic) and M70 (the QK array's hold of a loading context's ticket) were
written by hand with the ``logic`` and ``constant`` faults of ``fault.pl``. All six were committed
before any of them ran. ``JOBS=3 bash dv/mutants/run.sh M52 M65 M66 M67 M68 M69 M70`` killed all
but M69, which the Survivors section covers.

M50 left the table, because the free-entry search of the write-back buffer that it changed is
gone with one entry per tenant. M52 was moved to the claim line that now holds its term (a new
job or a due fill), and M13 to the line of the read path's issue unit that clears the stream's
turn on a stream grant, whose text now occurs three times in the file. ``JOBS=2 bash
dv/mutants/run.sh M13`` killed it again.

Rows M71 to M73 were written by hand, with the ``constant`` fault of ``fault.pl``, on the logic
that loads a new job's first page at its claim: the read path's hold of that page's words while
its context loads (M71), the grant of a new job's setup reads ahead of the stream (M72), and the
scheduler's wait for the first page's ticket before a failed setup retires (M73). They were
committed before they ran. ``JOBS=1 bash dv/mutants/run.sh M71 M72 M73`` killed all three: M71
by the read path testbench's check that no stream word of a loading context leaves the buffer,
M72 by its check that no stream burst is granted while a new job's setup read waits, and M73 by
the scheduler testbench's check that no job retires with tickets in flight. The rows of the
edited files were moved to the lines where their text now stands.

Row M74 was written by hand on the visit logic's choice of the next tenant in turn, which
compares every tenant with the round's place (``place_q``). The fault compares with the tenant of
the current visit (``cur_q``) instead, so after a jump that comes between two visits the round goes
on after the jumper and passes over the tenants before it, as the design did before it kept the
round's place. No operator of ``fault.pl`` puts one signal in place of another, so the row's fault
is named ``signal``. ``JOBS=2 bash dv/mutants/run.sh M74`` killed it in 1 minute 42 seconds. The
four-state run of the scheduler testbench passed every phase before the one with jumps between
visits, and failed that phase 7 times from cycle 640,175 on its check that no other tenant starts
two visits in turn between two visits of tenant 13. At 4 of those pages the model of each visit's
deficit also failed, on a page of tenant 12 loaded with its deficit spent while tenant 13 was due.
``a_turn_bound`` did not fire, because its bound is 30 visits for 16 tenants.

Rows M75 to M79 were written by hand in the table's format, because ``draw.sh 6
rtl/core/yr_sched_issue.sv rtl/core/yr_sched_spill.sv`` reached none of the lines of the two
scheduler rules added since the last draw. M75 drops the debt test of a first page loaded at its
job's claim (``prime_ready`` in ``yr_sched_issue``). M76 never shortens an accumulator burst after
a takeover, and M77 never notes the takeover (``spill_shared_q``), which does the same from
``yr_sched_ctx``. M78 shortens every accumulator burst, and M79 sets the takeover flag at every
spill's start, which shortens the bursts of every spill. Faults of ``fault.pl`` were used where one
applies. M78 puts a constant in place of ``shared_i``, which no operator does. The scheduler
testbench now compares the length of every spill burst with the rule: 64 beats cut at the end of
its region and at a 4 KiB boundary, and for an accumulator burst first requested after a takeover
also cut at the end of the row in hand. M76 to M79 fail that check in the first spill phase,
from cycle 2,881. With the testbench as it was before that check, the four-state run of seed 1
passed with each of them, run by hand in a copy of the tree. M75 survived its first run, because
no phase had a tenant of one-page jobs. The testbench now has three tenants send one-page jobs
back to back beside a long job, and there the issue unit's ``a_deficit_floor`` assertion fails for M75 at cycle 1,905,606. The phase's own
check, that no short tenant takes more than 1.1 times the long job's cost, passes with and
without the fault.

With those checks in place, ``JOBS=3 bash dv/mutants/run.sh M66 M74 M75 M76 M77 M78 M79`` killed
all seven rows in 6 minutes 30 seconds. M74 now fails at cycle 610,791, on the same check as
before. ``dv/mutants/known_survivors.txt`` lists no row.

A job whose setup or reservation fails now waits in ``J_SETTLE`` for its primed page and that
page's ticket before it unlocks its sequence, and the retire no longer waits for tickets of its
own. Row M73 was therefore moved to the wait's condition, where its fault drops the ticket term,
and row M80 was written by hand with the same fault on the primed term. ``JOBS=1 bash
dv/mutants/run.sh M73 M80`` killed both. M73 failed the scheduler testbench's checks that no job
unlocks its sequence or retires with tickets in flight, and ``a_unlock_drained`` of
``yr_sched_job``. M80 failed only ``a_unlock_drained``, at four tenants, so a primed page loaded
after the unlock is caught by the unit's assertion and not by the testbench's model.

Rows M65, M75, M77 and M79 left the table when the spill queue was built, because their lines were
rewritten: the spill start became the queue's push (M87 now plants M65's fault there), the first
page's debt test gained the wait for setup reads (M91 plants M75's fault on the new line), and the
takeover flag became one flag per context (M84 and M88 plant the faults of M77 and M79). Rows M81
to M94 were written by hand on the lines of the queue, the cap, the first-page wait, the stint of
a new job and the fill's pause. ``JOBS=2 bash dv/mutants/run.sh M81 M82 M83 M84 M85 M86 M87 M88
M89 M90 M91 M92 M93 M94`` killed every row but M83, which let a context still owed to a spill be
chosen as a victim. The check at the give-up caught such a choice a cycle later, so the fault only
delayed a give-up. That check was dead logic and was removed, and ``JOBS=1 bash
dv/mutants/run.sh M83`` on the design without it killed M83 by ``a_push_queued``, a give-up of a
context that was already queued.

