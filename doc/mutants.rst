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
given files when you name them, except in generated tables and packages. Comments, assertion macros, code under ``ifndef SYNTHESIS``, module parameter lists,
declarations, loop headers and the reset condition itself are left out, because a fault there
either does not build or changes no behaviour that a test can see.

A line is ``control`` when it lies in an ``always_ff`` block with an asynchronous reset, or in any
other ``always_ff`` or ``always_comb`` block and holds a condition, a case, a counter step or a
handshake, state or pointer signal. Every other line is ``data``. The draw splits its rows between the two kinds so that the whole
table, with the new rows, holds as many ``control`` rows as ``data`` rows, or one ``control`` row
more when the count is odd.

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

``make mutants`` runs the first form. A unit testbench exists when a ``dv/unit/*/unit.mk`` in the
repository lists it. The runner copies the tracked files of the repository into
``build/mutants/base`` and runs each selected test there first. A test that fails without a
mutant fails the whole run. Each mutant is then copied into ``build/mutants/<id>``, where the
line is checked to still hold the old text and is replaced. If the line has moved, the old text is
used where it occurs exactly once in the file. The row's test then runs in the copy as ``make
test-<unit>-sim <unit>_SEEDS=1``, which is the simulator alone on one seed, from a four-state and
a random start. The copies run in parallel on ``nproc`` jobs. ``JOBS`` sets another number, and
``MUTANT_TIMEOUT`` sets the time limit of one test in seconds (300 by default). The output of a
test is kept in ``test.log`` of its copy.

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
``dv/mutants/waivers.txt``. That file holds at most two waivers, one a line, as the row id
followed by the reason. A line without a reason waives nothing.

A survivor is answered in one of three ways: a new check in the testbench that kills it, a proof
of equivalence, or one of the two waivers.

Results
-------

The results below were measured with ``bash dv/mutants/run.sh`` (the command behind
``make mutants``) on eight jobs, which took 27 seconds. All 18 selected mutants were killed. The
12 ``test-top`` rows are not run by ``make mutants``, because each needs its own build of the
whole design (five to ten minutes). M01 was run once by hand on a copy against the case
``serving_step`` alone, and a concurrent assertion stopped that run at cycle 1,744, so it counts
as killed by that case. The other 11 have not been run.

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
     - ``test-top``
     - killed (``serving_step``, by hand)
   * - M02
     - ``yr_fork_cow``
     - control
     - condition
     - ``test-top``
     - not run
   * - M03
     - ``yr_fork_cow``
     - control
     - logic
     - ``test-top``
     - not run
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
     - ``test-top``
     - not run
   * - M07
     - ``yr_ring_fe``
     - data
     - equal
     - ``test-top``
     - not run
   * - M08
     - ``yr_cpl``
     - control
     - constant
     - ``test-top``
     - not run
   * - M09
     - ``yr_rd_path_issue``
     - control
     - index
     - ``test-rd_path``
     - killed (ARID reused while outstanding)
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
     - ``test-top``
     - not run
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
     - ``test-top``
     - not run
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
     - killed (latency check)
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
     - ``test-top``
     - not run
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
     - ``test-top``
     - not run
   * - M25
     - ``yr_ring_fe``
     - control
     - condition
     - ``test-top``
     - not run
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
     - ``test-top``
     - not run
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

M17 survived its first run, because the RAM testbench had no tiled 1R1W RAM that is one macro
deep. The testbench now checks a 128x64 1R1W RAM, which maps to one register-file macro. No
mutant is waived.

The draw was taken before the page allocator, the scheduler and the stream datapath were
committed, so none of the rows lies in them. Rows for them are to be added by a later draw.
