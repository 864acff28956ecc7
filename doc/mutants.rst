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
simulator runs are long) and ``MUTANT_TOP_TIMEOUT`` that of a top-level run (3,600 by default). The proofs of equivalence start at once, beside the tests, and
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

The table has 101 rows, M01 to M102 without M50, of which 57 are ``control`` and 44 ``data``. M25
and M45 survive and are waived, and M34 survives and is proved equivalent. Every other row was
killed in the last run of ``bash .ci/run``. ``dv/mutants/known_survivors.txt`` lists no row. The result column gives
the check that kills each row. A row marked as having survived before was answered with the new
check named there, and the Known issues document lists the gaps that remain in those checks.

==== =======================  =======  =========  ====================  ==============================
Id   Unit                     Kind     Fault      Test                  Result
==== =======================  =======  =========  ====================  ==============================
M01  ``yr_ring_fe``           data     equal      ``test-ring_fe``      killed (commands acted on out
                                                                        of ring order)
M02  ``yr_fork_cow``          control  condition  ``test-fork_cow``     killed (FREE of a READING
                                                                        sequence completed before its
                                                                        job)
M03  ``yr_fork_cow``          control  logic      ``test-fork_cow``     killed (FORK completion
                                                                        length)
M04  ``yr_fp32_add``          control  condition  ``test-fp32_add``     killed (unknown sum)
M05  ``yr_fp32_mul``          control  reset      ``test-fp32_mul``     killed (latency check)
M06  ``yr_cpl``               data     index      ``test-cpl``          killed (MSI data)
M07  ``yr_ring_fe``           data     equal      ``test-ring_fe``      killed (commands acted on out
                                                                        of ring order)
M08  ``yr_cpl``               control  constant   ``test-cpl``          killed (completion write
                                                                        compare)
M09  ``yr_rd_path_issue``     control  index      ``test-rd_path``      killed (grant without a free
                                                                        tag)
M10  ``yr_regs``              control  reset      ``test-regs``         killed (reset value read back)
M11  ``yr_count_share``       data     index      ``test-fork_cow``     killed (arbiter accepted
                                                                        without a request)
M12  ``yr_rd_path_issue``     control  logic      ``test-rd_path``      killed (progress watchdog)
M13  ``yr_rd_path_issue``     control  constant   ``test-rd_path``      killed (stream granted ahead
                                                                        of a waiting client)
M14  ``yr_count_share``       data     index      ``test-fork_cow``     killed (unknown lane response
                                                                        ready)
M15  ``yr_regs``              control  index      ``test-regs``         killed (SPILL_COUNT read back)
M16  ``yr_fp_exp2``           control  reset      ``test-fp_exp2``      killed (unknown result)
M17  ``yr_ram_1r1w``          data     constant   ``test-common_ram``   killed (one-row tiled 1R1W
                                                                        read back)
M18  ``yr_regs``              data     logic      ``test-regs``         killed (illegal CQ_BASE_HI
                                                                        accepted)
M19  ``yr_fifo``              data     not_equal  ``test-common_fifo``  killed (pop_valid when empty)
M20  ``yr_fp32_max``          data     equal      ``test-fp32_max``     killed (result compare)
M21  ``yr_ring_fe``           data     not_equal  ``test-ring_fe``      killed (well-formed FREE
                                                                        refused)
M22  ``yr_skid``              control  condition  ``test-common_skid``  killed (output valid lost)
M23  ``yr_regs``              data     logic      ``test-regs``         killed (weight 0 accepted)
M24  ``yr_fork_cow``          data     logic      ``test-fork_cow``     killed (child write outside
                                                                        the child table)
M25  ``yr_ring_fe``           control  condition  ``test-ring_fe``      survives, waived
M26  ``yr_fifo``              control  constant   ``test-common_fifo``  killed (count compare)
M27  ``yr_arb_rr``            data     index      ``test-common_arb``   killed (grant compare)
M28  ``yr_ring_fe``           control  condition  ``test-ring_fe``      killed (commands acted on out
                                                                        of ring order)
M29  ``yr_rd_path_issue``     data     index      ``test-rd_path``      killed (stream passed over
                                                                        twice)
M30  ``yr_rd_path_deliver``   data     index      ``test-rd_path``      killed (data compare)
M31  ``yr_page_alloc_count``  control  index      ``test-page_alloc``   killed (pool over-commit
                                                                        assertion)
M32  ``yr_page_alloc_quota``  control  condition  ``test-page_alloc``   killed (reservation status)
M33  ``yr_page_alloc_take``   data     logic      ``test-page_alloc``   killed (take without
                                                                        reservation assertion)
M34  ``yr_seq_table``         control  reset      ``test-seq_table``    survives, proved equivalent
M35  ``yr_seq_table``         data     index      ``test-seq_table``    killed (lookup answer)
M36  ``yr_seq_table``         data     invert     ``test-seq_table``    killed (flop view after
                                                                        updates)
M37  ``yr_tree_mask``         data     equal      ``test-sched``        killed (unexpected scratch
                                                                        request)
M38  ``yr_tree_mask``         control  condition  ``test-sched``        killed (mask row compare)
M39  ``yr_tree_mask``         control  equal      ``test-sched``        killed (unexpected mask row)
M40  ``yr_qk_array``          control  condition  ``test-datapath``     killed (unknown multiplier
                                                                        operands) on the second run,
                                                                        time-out on the first
M41  ``yr_qk_array_issue``    data     equal      ``test-datapath``     killed (unknown read valid)
M42  ``yr_out_writer``        data     step       ``test-datapath``     killed (beat missing in an
                                                                        output burst)
M43  ``yr_axi_wr``            data     index      ``test-axi_wr``       killed (memory word compare)
M44  ``yr_axi_wr``            control  index      ``test-axi_wr``       killed (response cookie not
                                                                        owed)
M45  ``yr_axi_wr``            control  constant   ``test-axi_wr``       survived, waived
M46  ``yr_kv_write_ctx``      control  constant   ``test-kv_write``     killed
M47  ``yr_kv_write``          data     index      ``test-kv_write``     killed once the testbench
                                                                        presented an APPEND while
                                                                        another ran, survived before
M48  ``yr_kv_write``          data     index      ``test-kv_write``     killed
M49  ``yr_bt_cache``          control  equal      ``test-bt_cache``     killed
M51  ``yr_bt_cache_wb``       data     index      ``test-bt_cache``     killed
M52  ``yr_sched_ctx``         data     not_equal  ``test-sched``        killed
M53  ``yr_sched_spill``       data     logic      ``test-sched``        killed
M54  ``yr_sched_spill``       control  constant   ``test-sched``        killed
M55  ``yr_kv_fetch``          data     equal      ``test-kv_fetch``     killed (table request with no
                                                                        page waiting)
M56  ``yr_kv_fetch``          control  condition  ``test-kv_fetch``     killed (owner read of the
                                                                        wrong page)
M57  ``yr_kv_fetch``          control  condition  ``test-kv_fetch``     killed (owner read withdrawn
                                                                        before the count port took
                                                                        it); survived the top-level
                                                                        cases
M58  ``yr_sched_setup``       control  condition  ``test-sched``        killed (mask row of a fill
                                                                        that differs from the tree
                                                                        read at setup)
M59  ``yr_fork_cow``          control  constant   ``test-fork_cow``     killed (page count decremented
                                                                        below zero)
M60  ``yr_fork_cow``          data     equal      ``test-fork_cow``     killed (walk probe while
                                                                        ``walk_active_o`` is low),
                                                                        survived before that check
M61  ``yr_fork_cow``          data     equal      ``test-fork_cow``     killed (FREE of a READING
                                                                        sequence completed before its
                                                                        job)
M62  ``yr_fork_cow``          control  logic      ``test-fork_cow``     killed (progress watchdog)
M63  ``yr_fork_cow``          data     invert     ``test-fork_cow``     killed (progress watchdog)
M64  ``yr_fork_cow``          control  constant   ``test-fork_cow``     killed (first update or probe
                                                                        of an empty sequence's walk a
                                                                        cycle late), survived before
                                                                        that check
M65  ``yr_sched_ctx``         data     logic      ``test-sched``        killed
M66  ``yr_sched_ctx``         data     not_equal  ``test-sched``        killed (a second claim of a
                                                                        context whose spill had rows
                                                                        left to read), survived before
                                                                        that check
M67  ``yr_sched_spill``       control  condition  ``test-sched``        killed
M68  ``yr_sched_spill``       control  constant   ``test-sched``        killed
M69  ``yr_sched_issue``       data     logic      ``test-sched``        killed (page loaded with the
                                                                        deficit spent while another
                                                                        tenant was due), survived
                                                                        before that check
M70  ``yr_qk_array_issue``    data     constant   ``test-datapath``     killed
M71  ``yr_rd_path_issue``     data     constant   ``test-rd_path``      killed
M72  ``yr_rd_path_issue``     data     constant   ``test-rd_path``      killed
M73  ``yr_sched_job``         control  constant   ``test-sched``        killed
M74  ``yr_sched_issue``       data     signal     ``test-sched``        killed (two visits in turn of
                                                                        one tenant between two visits
                                                                        of a tenant that stays ready)
M75  ``yr_sched_issue``       control  constant   ``test-sched``        killed (``a_deficit_floor`` in
                                                                        the one-page job phase),
                                                                        survived before that phase
M76  ``yr_sched_spill``       control  condition  ``test-sched``        killed (a long accumulator
                                                                        burst after a takeover)
M77  ``yr_sched_ctx``         control  constant   ``test-sched``        killed (a long accumulator
                                                                        burst after a takeover)
M78  ``yr_sched_spill``       control  constant   ``test-sched``        killed (a short accumulator
                                                                        burst before any takeover)
M79  ``yr_sched_ctx``         control  constant   ``test-sched``        killed (a short accumulator
                                                                        burst before any takeover)
M80  ``yr_sched_job``         control  constant   ``test-sched``        killed (``a_unlock_drained``)
M81  ``yr_rd_path_issue``     data     constant   ``test-rd_path``      killed
M82  ``yr_rd_path_issue``     data     logic      ``test-rd_path``      killed
M83  ``yr_rd_path_issue``     data     signal     ``test-rd_path``      killed
M84  ``yr_bt_cache``          control  equal      ``test-bt_cache``     killed
M85  ``yr_bt_cache``          control  constant   ``test-bt_cache``     killed
M86  ``yr_bt_cache``          control  condition  ``test-bt_cache``     killed
M87  ``yr_bt_cache``          control  condition  ``test-bt_cache``     killed
M88  ``yr_ring_fe``           data     not_equal  ``test-ring_fe``      killed
M89  ``yr_ring_fe``           data     invert     ``test-ring_fe``      killed
M90  ``yr_fork_cow``          control  constant   ``test-fork_cow``     killed
M91  ``yr_fork_cow``          control  constant   ``test-fork_cow``     killed
M92  ``yr_fork_cow``          control  not_equal  ``test-fork_cow``     killed
M93  ``yr_fork_cow``          control  condition  ``test-fork_cow``     killed
M94  ``yr_kv_write_seq``      data     constant   ``test-kv_write``     killed
M95  ``yr_kv_write_seq``      control  condition  ``test-kv_write``     killed
M96  ``yr_kv_write_seq``      control  condition  ``test-kv_write``     killed
M97  ``yr_sched_job``         control  condition  ``test-sched``        killed
M98  ``yr_sched_job``         control  constant   ``test-sched``        killed
M99  ``yr_sched_job``         control  constant   ``test-sched``        killed
M100 ``yr_kv_write``          control  constant   ``test-kv_write``     killed (abort of a granted draft
                                                                        reservation)
M101 ``yr_kv_write_ctx``      control  constant   ``test-kv_write``     killed (abort of a granted draft
                                                                        reservation)
M102 ``yr_qk_array_issue``    control  constant   ``test-datapath``     killed (array-busy cycles per
                                                                        tenant)
==== =======================  =======  =========  ====================  ==============================

Rows M01 to M03, M06 to M08, M11, M14, M21, M24, M25, M28 and M55 to M57 were drawn with the
top-level suite as their test, because no unit testbench compiled their files then. Their test
column now names the unit testbench that compiles the file, so that no row builds the whole
engine. M25 and M34 name the front end and sequence table testbenches as well, because the waiver
of M25 and the proof of M34 do not rest on the test. M57 survived the top-level cases, which never
refused an owner read in the cycle it was first offered, and is killed by the KV fetch testbench.

Waivers and equivalence
~~~~~~~~~~~~~~~~~~~~~~~

Two rows are waived, with the reasons in ``dv/mutants/waivers.txt``:

* M25 loads the decoded command in every cycle instead of in CHECK alone. Every input of the
  decode (the descriptor buffer's output, the tenant's operand window, ``TABLE_BASE`` and
  ``TABLE_SLOTS``) is held in flops from the descriptor read until DECIDE, and the ring head moves
  only after DECIDE, so the mutant gives the same command at DECIDE. This was reasoned from the
  unit and was not proved.
* M45 forces the write port's beat valid during a burst. The port requires a granted client to
  present a beat in every cycle until its last beat (``beats_after_grant_a``), so the mutant
  differs only for a client that breaks that rule, and such a test would fail the design as well.

M34 changes the reset value of the register that holds the sequence of the last lookup. That
register is read only into the lookup answer, which is valid only in the cycle after a lookup,
when both designs have loaded the same sequence. ``bash dv/mutants/prove.sh M34`` pairs the two
flattened sequence tables with the answer masked by its valid, and the RAM macros and the
block-table cache kept as merged black boxes. The induction step held for all 5,758 pairs. The
script's reading of the log was corrected after that run, and the corrected script has been
checked against that log only, not run again from the start.

Hand-written and moved rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M31 to M45 were drawn with ``draw.sh 3`` from each unit that landed after the first draw, and
rows M46 to M57 the same way from the units merged after that. Each draw was committed before any
of its rows ran. Where a later draw did not reach new logic, rows were written by hand in the
table's format, with the fault of a ``fault.pl`` operator where one applies, and committed before
they ran:

* M58, the hand-off of the parent copy kept by the scheduler setup to the tree-mask generator at a
  fill, which no drawn row reaches.
* M62 to M64, the lane hold of the walk engine, after ``draw.sh 3 rtl/core/yr_fork_cow.sv`` drew
  M59 to M61 elsewhere in the file.
* M69 and M70, the stint limit of the visit logic and the QK array's hold of a loading context's
  ticket, which the draw of M65 to M68 did not reach.
* M71 to M73, the logic that loads a new job's first page at its claim.
* M74, which compares the next tenant in turn with the current visit (``cur_q``) in place of the
  round's place (``place_q``). No operator puts one signal in place of another, so its fault is
  named ``signal``. ``a_turn_bound`` does not fire on it, because its bound is 30 visits for 16
  tenants.
* M75 to M79, the debt test of a first page and the shortened accumulator bursts after a
  takeover, which ``draw.sh 6`` on the issue unit and the spill engine did not reach. M78 puts a
  constant in place of ``shared_i``, which no operator does.
* M80, the primed term of the settle wait of a failed setup, beside M73 on its ticket term.
* M81 to M89, the read tag kept for descriptor fetches and the touch of a new TREE's first
  block-table line, of which a draw over their three files reached two lines.
* M90 to M99, the completion-first order of the walk engine, the KV write unit and the job table,
  which a draw over those files did not reach.
* M100 and M101, the abort input of the KV write unit, which releases the draft reservation of a
  TREE that fails between its grant and its switch.
* M102, the load of the QK array's busy tenant, whose line moved into the block with the reset
  when that output was given a reset value. The reset value itself holds no row: the output is
  read only while its valid is high, so another reset value changes nothing at the ports. A
  missing reset is found by the reset check of the routed netlist in ``make pnr`` alone.

M50 left the table, because the free-entry search of the write-back buffer that it changed is gone
with one entry per tenant. M13, M36, M52 and M73 were moved to the lines where their text or term
now stands, after the logic they changed was rewritten.
