Top-level verification
======================

The top-level testbench drives ``yr_engine`` at its two ports from a C++ harness around the
Verilator model of the engine. Software is played by a ring driver that reads command files,
builds descriptors in device memory, rings the doorbells and collects the completions. Device
memory is a sparse C++ model of the whole 40-bit space behind an AXI4 subordinate with
configurable latency, stalls and error injection. Every completion is scored against a
transaction-level reference model written from the Interface specification and the Registers
document, and every TREE output is scored against float64 golden values computed by
``dv/scripts/golden.py``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/memory.{h,cpp}``
     - Sparse device memory and the AXI4 subordinate with its rule checks
   * - ``dv/top/lite_driver.{h,cpp}``
     - AXI4-Lite manager for registers and doorbells, privileged (protection 1) for the register
       blocks and unprivileged (protection 0) for the doorbell pages
   * - ``dv/top/ref_model.{h,cpp}``
     - Reference model of sequences, block tables, pages, charges and statuses
   * - ``dv/top/testbench.{h,cpp}``
     - Clocking, reset, command files, ring driver, scoreboard and checkers
   * - ``dv/top/error_checks.cpp``
     - Checks of the error paths: setup reads of a TREE, child-table writes and ``out`` rows of
       failed TREEs
   * - ``dv/top/setup.{h,cpp}``
     - Default configuration and register programming
   * - ``dv/top/random_case.{h,cpp}``
     - Random command streams
   * - ``dv/top/testbench_sched.cpp``, ``dv/top/service.{h,cpp}``
     - Fairness and start-latency measurements, traffic triggers, repeated jobs and the spill
       checks
   * - ``dv/top/tenant_counters.{h,cpp}``
     - ``ARRAY_CYCLES``, ``SPILL_COUNT`` and ``FILL_COUNT`` against the completed TREEs and the
       save-area traffic
   * - ``dv/top/yr_engine_checks.sv``
     - Concurrent handshake assertions, bound into ``yr_engine``
   * - ``dv/top/cover/*.sv``
     - Cover points, each module bound into the unit it watches
   * - ``dv/scripts/coverage_report.py``, ``dv/tests/coverage_exclusions.txt``
     - Merge and report of the coverage files, and the exclusions with their reasons
   * - ``dv/top/main.cpp``
     - Simulator entry point
   * - ``dv/top/memory_selftest.cpp``, ``dv/top/ref_main.cpp``
     - Self-test of the memory model, and the reference model run on its own
   * - ``dv/scripts/golden.py``, ``dv/scripts/run_top.sh``
     - Golden values and scoring, and the runner
   * - ``dv/scripts/sched_cases.py``
     - Writes the scheduler and spill command files (``sched_*.cmd``, ``spill_*.cmd``) and the
       cases of the scheduler change (``review_takeover_*``, ``review_blocked_newcomers``)
   * - ``dv/scripts/sched_model.py``
     - Page-level model of the round, stints, spills ahead and the victim rule, which gives the
       spill and fill counts of ``review_spill_six``, ``review_par_changed_spilled`` and
       ``spill_ten_tenants``
   * - ``dv/scripts/spec_cases.py``
     - Writes the command files of repeated speculative-decoding cycles
       (``spec_cycle_tenants``, ``axi_ready_order``, ``axi_write_handshakes``)
   * - ``dv/top/testbench_port.cpp``
     - The ``port`` directives: raw register accesses, register checks under traffic and ring
       changes
   * - ``dv/scripts/spill_mix_cases.py``
     - Writes the command files of spill and fill meeting other traffic (``spill_mix_*.cmd``)
   * - ``dv/scripts/spill_par_cases.py``
     - Writes the command files of parent arrays changed after setup (``spill_par_*.cmd``) and of
       failed fills (``spill_fill_errors``)
   * - ``dv/top/access_attributes.h``
     - The ATTR registers as written on the register port, for the attribute check
   * - ``dv/scripts/attr_cases.py``
     - Writes the command files of the access attribute cases (``attr_classes``,
       ``attr_changes``)
   * - ``dv/tests/cases/*.cmd``, ``dv/tests/known_issues.txt``
     - Command files and the known-issues list
   * - ``dv/tests/long_cases.txt``
     - The longest cases, which the runner starts first

Running the tests
-----------------

``make test-top`` runs ``dv/scripts/run_top.sh``, which you can also run by hand with a list of
command files. It builds the engine with the testbench once under ``build/dv/top/obj``, runs every
case with the seed given in its file, and scores the TREE outputs of each run. The memory
self-test and the stand-alone reference model are built with the host compiler and run beside the
engine build, and their results are printed after the cases.

.. code-block:: sh

   bash dv/scripts/run_top.sh                                   # every case
   bash dv/scripts/run_top.sh dv/tests/cases/serving_step.cmd   # one case
   JOBS=4 bash dv/scripts/run_top.sh                            # four cases at a time
   HARNESS=build/dv/top/obj/Vharness bash dv/scripts/run_top.sh # reuse a build

Each case prints one line with its wall time in seconds, and the runner then prints the sum of
those times beside the wall time of all the cases, which tells you how well the jobs were kept
busy. The cases named in ``dv/tests/long_cases.txt`` start first, longest first, so that a
parallel run does not end on one of them. A case that is listed in ``dv/tests/known_issues.txt`` and fails is
reported as XFAIL and does not fail the run, a listed case that passes is reported as XPASS, and
any other failure makes the runner exit with 1. The list holds one case a line, its name followed
by the reason. A top level that is missing or does not build fails every case.

The results of a case are placed in ``build/dv/top/run/<case>/``: ``sim.log`` with the harness
trace, ``golden.log`` with the scores, ``summary.txt`` and one dump per successful TREE
(``tree_NNNN.bin``, with the exact values beside it in ``.exact.f64`` and ``.exact.bf16``).
You can run the harness directly:

.. code-block:: sh

   build/dv/top/obj/Vharness +case=dv/tests/cases/serving_step.cmd +out=DIR +seed=11 \
       +verilator+seed+11 +verilator+rand+reset+2
   python3 dv/scripts/golden.py score DIR --expect N
   build/dv/top/ref_model dv/tests/cases/serving_step.cmd

Add ``+keep_going=N`` to carry on past up to N failures, so that one run shows several faults.
A watchdog always ends the run.

Every flop of the engine starts from a random value chosen by the seed (``--x-initial unique``
and ``+verilator+rand+reset+2``), and the reset gets a falling edge before the first clock. Every
run has a cycle watchdog (20 million cycles by default) and a progress watchdog that fails the
run when commands are in flight and none completes for 300,000 cycles.

The Python scripts need ``numpy`` and ``ml_dtypes``.

Default configuration
---------------------

Configuration lines before the first command form the initial configuration. The harness then
resets the engine, reads ``ID``, ``CTRL`` and tenant 3's ``USED`` in the first cycles after reset,
and programs every register. The defaults below make the serving step of the requirements legal
as written.

.. list-table::
   :header-rows: 1

   * - Area or setting
     - Default
   * - Page pool
     - ``POOL_BASE`` 0x44_0000_0000, ``POOL_PAGES`` 4,096
   * - Block-table window
     - ``TABLE_BASE`` 0x40_0010_0000, ``TABLE_SLOTS`` 1,024 (up to 0x40_0050_0000)
   * - Submission ring of tenant t
     - 0x40_0100_0000 + 0x4_0000 t, 64 entries
   * - Completion ring of tenant t
     - 0x40_0180_0000 + 0x1_0000 t, 64 entries
   * - MSI of tenant t
     - address 0x40_0000_0000 + 0x40 t, data 0x5A00 + t
   * - Save area of tenant t
     - 0x40_0200_0000 + 0x1_0000 t
   * - Operand window of tenant t
     - 0x40_2000_0000 + 0x2000_0000 ((t - 3) mod 16), 512 MiB, so tenant 3 has
       0x40_2000_0000 to 0x40_4000_0000
   * - Tenant settings
     - ``WEIGHT`` 1, ``RESERVE`` 0, ``LIMIT`` equal to ``POOL_PAGES``, rings enabled
   * - Engine settings
     - ``SOFTMAX_SCALE`` 1/sqrt(128), ``QUANTUM`` 0x100, ``CTRL.ENABLE`` 1
   * - Memory
     - read and write latency 1, no stalls, R interleaving and B reordering on

Command files
-------------

Commands follow the text format of the Interface specification. A command goes to the ring of
the tenant that owns its sequence at submission (for SEQ_NEW, ``ten``), unless the line gives
``ten=``. The harness adds a few fields so that negative tests can be written.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``bt=``
     - Optional on SEQ_NEW and FORK. When it is missing the harness picks the lowest table slot
       that no live sequence holds and no command in flight names.
   * - ``ring=``
     - Submits to this tenant's ring whatever the other fields say (SEQ_NEW with a foreign
       ``ten``).
   * - ``expect=STATUS``
     - The status that the completion must carry, by name. The model must allow it too.
   * - ``opcode=``, ``grp=``, ``arg=``, ``count=``, ``addr0=`` to ``addr4=``, ``byteN=``
     - Raw descriptor fields, applied last, for fields that a command does not use, bad
       opcodes and reserved bytes.
   * - ``loop=N``
     - On a TREE: submit the TREE and an ACCEPT of the empty path N times, and the pair once
       more whenever one of these ACCEPTs completes, until ``loop stop``. The stand-alone
       reference model runs the pair once.

Directives are lower-case lines. Numbers are decimal or hexadecimal with ``0x`` and may contain
``_``. A range is written ``LOW..HIGH``.

.. list-table::
   :header-rows: 1

   * - Directive
     - Effect
   * - ``seed N``
     - Seed of the run: operand data, memory randomness and the random initial state
   * - ``pool base= pages=``, ``table base= slots=``
     - Pool and table window, only before the first command
   * - ``tenant T reserve= limit= weight= win=BASE:SIZE save= sq= cq= msi=on|off enable=on|off``
     - Tenant settings. Ring sizes, MSI and enable only before the first command, the rest at
       any time (``LIMIT`` and ``RESERVE`` are written in the order the Registers document asks).
       The harness checks save-area traffic against the new ``save`` base at once, so move it
       only while the tenant has no TREE
   * - ``scale bits=``, ``quantum value=``, ``stint value=``
     - ``SOFTMAX_SCALE`` as FP32 bits, ``QUANTUM`` and ``STINT``. ``STINT`` is written only by a
       case that sets it, and a reset then writes it again with the other registers
   * - ``mem read=MIN..MAX write=MIN..MAX rstall= arstall= awstall= wstall= interleave=on|off
       rorder=issue|ready reorder=on|off awwait=data|none wwait=address|none``
     - Memory latency in cycles, R-channel stall and AR, AW and W backpressure in percent, at
       any time. With ``interleave=on`` every R beat comes from a due burst picked at random.
       With ``interleave=off`` a burst runs to its end once started, and the next one is the
       oldest due burst (``rorder=issue``, the default) or the one that became due first
       (``rorder=ready``). With ``reorder=on`` the B response of a random due write comes next,
       and with ``reorder=off`` the oldest. With ``awwait=data`` the memory raises AWREADY only
       while it holds a W beat whose address has not arrived, and with ``wwait=address`` it
       raises WREADY only while it holds an address whose data has not all arrived. Both are
       legal AXI4 subordinates, and a manager that waits for AWREADY before WVALID stalls
       against the first. The two cannot be set together.
   * - ``error [read|write|both] range=LOW..HIGH count=N resp=slverr|decerr
       beat=first|middle|all``, ``error clear``
     - Error response on every burst overlapping the range, or with ``count`` on the Nth such
       burst only. On a read burst ``beat`` puts the error on the first beat only, on beat
       ``beats / 2`` only, or on every beat (the default), and the other beats carry data with
       OKAY. A write burst has one B response.
   * - ``data addr= rows= [seed=] [scale=] [sign=positive|negative]``
     - Rows of 128 BF16 values from a normal distribution, by seed (by default from the case
       seed and the line number), times ``scale``, with every value of the given sign when
       ``sign`` is present
   * - ``parents addr= list=P0,P1,...`` or ``parents addr= nodes= shape=chain|star|random``
     - A parent array, given or shaped (a random tree draws each parent below its node). The
       model keeps the array as it was when the TREE was submitted, so a later write changes
       only memory
   * - ``parent reads=once``
     - From now on a TREE fails the case when a second read burst reaches its parent array
       while it runs
   * - ``random count=N tenants=A,B,... seqs=LOW..HIGH [maxtok=M] [bad=P] [waits=P] [forks=P]
       [errors=P]``
     - N random commands on the given sequences, each sequence kept by one of the tenants, with
       fresh operands from the upper half of the tenant's window, APPENDs of up to M tokens, P
       percent of bad operands or parent arrays and P percent of waits between commands. ``forks``
       sets the percentage of draws on a live sequence that give a FORK (15 by default, at most
       35), taken from those that give a FREE. With ``errors`` each command is preceded, with that
       chance, by one error rule with a count of 1 to 6 on the page pool or the block-table
       window, on reads or writes, which the harness charges as for any other error rule
   * - ``wait``, ``wait ten=T``, ``wait cycles=N``, ``wait fetched ten=T``
     - Wait until every command has completed and the engine is quiet, until tenant T's have,
       for N cycles, or until ``SQ_HEAD`` of tenant T reaches its tail
   * - ``expect status=STATUS``
     - Expected status of the next command
   * - ``expect pending=N ten=T``
     - Tenant T has exactly N commands without a completion
   * - ``expect seq=S pages=C``
     - Every page of sequence S reads count C through ``DBG_PAGE_INFO``
   * - ``reg read NAME [ten=T] [expect=V|model] [mask=M] [prot=P] [resp=okay|slverr]``,
       ``reg write NAME value=V [ten=T] [prot=P] [resp=okay|slverr]``
     - Register access by the names of ``sw/yr_regs.h``. ``expect=model`` on ``USED`` compares
       with the model. ``prot`` gives AxPROT in place of the driver's choice (1 for the register
       blocks, 0 for the doorbell pages).
   * - ``attr seen=CLASS,CLASS,...``
     - At the end of the case, every listed class (``OPERAND``, ``TABLE``, ``SAVE``, ``RING``,
       ``CPL`` or ``URGENT``) must have been seen on at least one burst. ``URGENT`` counts the
       bursts that only the QoS of ``ATTR_URGENT`` explains.
   * - ``cq hold ten=T``, ``cq release ten=T``
     - Software stops and resumes consuming tenant T's completions. The harness still sees the
       entries arrive.
   * - ``measure [max_cycles=N] [min_read_share=P]``
     - Reports the next command's cycles from its doorbell response to its completion, the share
       of those cycles that carry a read beat, and its cycles at the ports as the Performance
       targets section of the interface specification defines them (from the R handshake of the
       descriptor's last beat to the W handshake of the completion entry's beat). The case fails,
       after every measured command has reported, if the cycles at the ports exceed N or the
       share is below P percent
   * - ``reset [cycles=N]``
     - Asserts reset now for N cycles whatever is in flight, then rebuilds the rings and
       programs the registers from the first cycle after reset
   * - ``check``
     - Waits for a quiet engine, then reads ``USED`` and the pages of every tenant
   * - ``lite stall=P``, ``lite doorbell_prot=P``, ``lite awdelay=N wdelay=N``,
       ``watchdog cycles= hang=``
     - Random BREADY and RREADY stalls on the register port, the AxPROT of doorbell writes, the
       cycles (each drawn from 0 to N) by which every register write raises AWVALID and WVALID
       after it starts, whatever the readys do, and the watchdog limits
   * - ``loop stop``
     - Stops submitting repeated TREE and ACCEPT pairs
   * - ``repeats compare``
     - From now on a successful TREE whose inputs (prefix rows, operands, ``grp`` and scale)
       equal those of an earlier TREE is compared with that TREE's output bit for bit and is
       not dumped. The first run of each input is dumped and scored as usual.
   * - ``fairness start tenants=LIST [interval=] [window=] [target=] [upper=LIST]
       [report=LIST] [rows=T:R,...]``, ``fairness stop``
     - Share measurement (see below). ``upper`` tenants are checked only for taking more than
       their weight share, ``report`` tenants only for starvation, and ``rows`` gives the query
       rows of a tenant whose jobs have fewer than 64
   * - ``measure start [max_cycles=N]``
     - Start latency of the next TREE (see below). A start above N cycles fails the case at its
       end, so that every start reports. Several measurements can run at once, each polled on its
       own
   * - ``wait read|write range=LOW..HIGH[,LOW..HIGH...] [timeout=N]``, ``wait read seq=S block=B|last``
     - Waits for the next read burst (AR handshake) or write burst (last W beat) that overlaps
       the range or the pool page of block B of sequence S, and fails after N cycles (2,000,000
       by default). With several ranges it waits until a burst has overlapped each of them, in
       any order
   * - ``hold read|write range=LOW..HIGH [count=N]``, ``hold release [range=LOW..HIGH]``
     - The memory keeps back the R beats of the Nth read burst, or the B response of the Nth
       write burst, that overlaps the range (the first by default) until a release. A released
       burst is then answered after a fresh latency. A release also drops the rules of its range
       that have not fired, and it fails the case when it finds no burst held
   * - ``counters mark``, ``counters expect spills=moved|zero|N|LOW..HIGH
       fills=moved|zero|N|LOW..HIGH [unfilled=N|LOW..HIGH]``
     - Reads ``SPILL_COUNT`` and ``FILL_COUNT`` and checks their change since the mark, against
       a count or a range where the case has a model of the victim rule.
       ``unfilled`` gives how many more spills than fills there must be, the number of jobs that
       ended while spilled (a failed spill write ends its job so). A range is for a failed job
       that may or may not have been spilled when it failed
   * - ``expect errors=N``
     - Exactly N bursts have had an injected error response since the start of the run
   * - ``port read NAME|addr=A [ten=T] [prot=P] [expect=V] [mask=M] [resp=okay|slverr]``,
       ``port write NAME|addr=A value=V [ten=T] [strobe=S] [prot=P] [resp=okay|slverr]``
     - Register access by name or by any 17-bit address, with the strobes given (all four by
       default). AxPROT is 1 below the doorbell pages and 0 on them unless ``prot`` is given
   * - ``port counters``
     - Reads ``CMD_COUNT``, ``ERROR_COUNT`` and ``AXI_ERROR_COUNT`` while the engine runs. Each
       value must lie between a lower bound, taken when the directive runs, and an upper bound,
       taken at the response, and must not fall below the previous reading. The bounds count
       the completion entries (all, and those with a status other than OK) whose write
       response was issued, and the failed bursts. The lower bound counts only entries issued at
       least three cycles before the directive, two more than the read rule of the Registers
       document needs, because the harness does not see the edge of the AR handshake. The upper
       bound of ``AXI_ERROR_COUNT`` counts every burst given an error, also one whose failing
       beat has been delivered before its last. Not allowed after a ``reset`` directive
   * - ``port busy``
     - Reads ``STATUS`` and requires ``IDLE`` to be 0. The case fails when no command whose
       descriptor was read before the directive is still without its completion entry at the
       response, because the check then cannot be made
   * - ``port doorbell ten=T``
     - Rings tenant T's submission doorbell again with the tail it holds, which must add no
       command
   * - ``port pair write=NAME|waddr=A value=V read=NAME|raddr=A [ten=T] [wresp=] [rresp=]
       [expect=V1,V2,...]``
     - A register write and a register read presented in the same cycle. The read must return
       one of the listed values (for a read of the written register, the old value or the new)
   * - ``port ring ten=T [sq=N] [cq=M]``
     - On a tenant with nothing in flight: clears ``RING_CTRL.ENABLE``, checks ``SQ_HEAD``,
       writes both sizes, checks that ``SQ_HEAD``, ``SQ_TAIL``, ``CQ_HEAD`` and ``CQ_TAIL`` are 0
       for a ring whose size changed and unchanged otherwise, clears the changed rings in memory
       and sets ``ENABLE`` again
   * - ``tally mark``, ``tally expect [spilled=T1,T2,...]``, ``tally zero``
     - Reads ``ARRAY_CYCLES`` of every tenant, ``SPILL_COUNT`` and ``FILL_COUNT``. ``expect``
       checks their change since the mark (see Per-tenant counters below), and with ``spilled``
       also that each listed tenant has written spill statistics since the mark. ``zero`` checks
       that all 18 read 0, as they must after a reset

At the end of every case the harness waits for the last completions and their MSI writes, then
runs the final check.

Reference model
---------------

The model holds, for each of the 512 sequences, whether it is live, its owner, L, S, table slot,
list offset, table-fault flag and block table. A block table is a list of page objects, and each
page object carries its owner, its reference count and the K and V rows of its 16 slots, so the
model knows the content of every position of every sequence. FORK shares page objects, a write to
a shared partial page creates a copy, and ACCEPT moves rows within the sequence. The model also
keeps each tenant's charge, deferred pages while the tenant has a TREE in flight, and the table
slots in use, and applies the grant rule of the Page allocation section.

The engine picks page IDs freely, so the model never predicts them. It learns them instead:
after a command that wrote rows completes, each new page object is matched with a pool page
written during the command whose K and V rows equal the model's rows for that block. The match
also checks the data. A page ID is trusted only while the model's page object is alive, and two
live page objects may not share one ID. The engine unlocks a sequence when a command completes
inside it, so an ACCEPT queued behind a TREE can move its first rows before the TREE's completion
entry reaches memory. While such an ACCEPT is in flight, each position that it writes may hold
either the model's row or the row that the ACCEPT moves there.

A TREE that ends with AXI_ERROR while FREE of its sequence is pending, with that FREE's
descriptor read, has left its draft pages to the FREE. The model keeps the job until the FREE
ends. When the FREE succeeds it releases every page as usual, and when its walk fails the model
puts the draft rows back, with S equal to the node count and the pages charged, and learns
their page IDs from the rows that the job wrote. A FREE still waiting for a BUSY sequence when
the job aborts would find S = 0, which this rule does not follow. ``free_walk_tree_abort``
arranges READING with a wait of 6,000 cycles. The stand-alone model takes a TREE expected to
fail whose next command on the sequence is a FREE expected to fail in the same way.

An ACCEPT that fails with AXI_ERROR leaves L and S as they were and its draft rows undefined.
The harness then takes those rows as memory holds them, so that a later ACCEPT, TREE or final
check compares against the rows that the engine will use.

Commands are applied in the order their completions arrive. Commands on one sequence complete in
ring order, so their outcome is exact. A command that fails several checks gets the one status
that the order of checks in the Interface specification gives, and the model predicts exactly
that status. Commands that run at the same time can meet only through the pool, the tenant's
charge, a table slot or a count, and there the order is free. For these
the model computes the status twice, once with every overlapping command taken as before this
one and once as after, and accepts the statuses in between. The harness then follows the
engine's status. A failed APPEND or TREE on a shared partial page may have committed its copy,
so the harness reads the old page's count through ``DBG_PAGE_INFO`` to see which. A page
that another running command cannot free is never taken for that copy, so the copy that a
sibling sequence made of the same shared page is not mistaken for it.

An error response is charged to a command when the failed transfer lies in the command's
operands, its sequence's pages, its table slot or its tenant's save area, and the transfer came
while the command ran. When no other running command could have made the transfer, the command
must complete with AXI_ERROR, unless it failed its reservation first (it then made no transfer).
A failed read of a TREE's parent array or query rows gives AXI_ERROR before the tree check and
the reservation. A failed write of a table slot that a running FORK names and no live sequence
holds is the FORK's child table and is charged to it. Failed transfers on rings, MSI writes and
table write-backs follow the table of failed transfers. A command of a tenant that has a live
sequence with a table fault may also complete with AXI_ERROR, because its table writes that meet
the tenant's stuck lines are refused.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - When
   * - AXI4 rules on the manager port: INCR bursts of 32-byte beats, at most 64 beats, no 4 KiB
       crossing, a read ID reused only after its last beat, one write outstanding per ID, WLAST
       on beat AWLEN only, no strobe below an unaligned start, payload held while valid waits
     - Every transfer, in the memory model
   * - No valid or ready output in reset and in the two synchronizer cycles after it, and
       RREADY and BREADY high from two cycles after the synchronizer cycles. The memory model
       holds AWREADY, WREADY and ARREADY high from the first cycle after reset and the register
       driver presents its first access in that cycle, so a transfer taken early is seen.
     - Every cycle, in the memory model and the register driver
   * - Handshake assertions of both ports, burst shape, reset quiet, RREADY and BREADY under
       responses (``yr_engine_checks.sv``)
     - Every cycle, as concurrent assertions
   * - Completion entry: ring slot of a command in flight, opcode, seq, length, phase, reserved
       bytes, status allowed by the model and by ``expect``
     - Every completion
   * - Completions of one sequence in ring order
     - Every completion of a command that reached the sequence lock
   * - Completion writes in tail order, never more than ``CQ_SIZE - 1`` entries unread, one MSI
       with ``MSI_DATA`` on four lanes after each entry, none for a lost entry
     - Every completion write and MSI write
   * - Every read lies in a submission ring, a table slot held or named by a command, the save
       area of a tenant with a TREE, a pool page of a running command's sequence below
       L + S (plus the TREE's nodes), a page that a running command wrote, or a running
       command's operands
     - Every AR handshake
   * - Every write lies in a completion ring, an MSI address, a table slot, a save area, a
       running TREE's ``out`` range or a pool page, and a pool write never touches a position
       below L or a page shared with another sequence
     - Every write response
   * - Rows written by APPEND, TREE and ACCEPT equal the model's rows
     - Every completion that wrote rows, and every row of every live sequence at the end
   * - No write to ``out`` by a TREE that completes with a status other than OK or AXI_ERROR
     - Every TREE completion
   * - The model's counts equal its block-table references, and its charges its pages
     - Every completion
   * - ``USED`` of the tenant and ``DBG_PAGE_INFO`` count and owner of up to 48 of its pages
     - Every completion that leaves its tenant with nothing in flight, and at ``check``
   * - Count and owner of every pool page (free pages read count 0), ``USED`` of every tenant,
       ``FAULT_COUNT``, ``CMD_COUNT``, ``ERROR_COUNT``, ``AXI_ERROR_COUNT``, and
       ``STATUS.IDLE`` within 20,000 cycles
     - End of the case (every page when the pool has at most 8,192 pages)
   * - TREE outputs within 2 BF16 ulps of float64 for at least 99.9% of elements
     - End of the case, by ``golden.py``
   * - A TREE repeated on the same inputs writes the same output bits as its first run
     - Every completion after ``repeats compare``
   * - A read of a save area covers only beats that the tenant's current job wrote there and
       whose write response has arrived
     - Every AR handshake on a save area
   * - PROT, CACHE and QOS of the burst's access class (see Access attributes below), held
       while the address valid waits
     - Every AR handshake and every write response

Accuracy
~~~~~~~~

For each successful TREE the harness dumps the query rows, the K and V rows of the prefix as the
model holds them, the node rows, the parent array, ``grp``, the scale and the engine's output.
``golden.py`` computes every output row in float64 from the same BF16 inputs, over the prefix
and the row's ancestors, and compares.

The golden script clamps each score to the largest finite FP32 value before and after the
scaling, as the Interface specification states for scores with products of one sign, and rounds
an exact output beyond the largest BF16 value to infinity. Rows that see a BF16 infinity or NaN in
their query, K or V rows have unspecified outputs and are left out of the score, with their number
printed. A case whose TREEs have only such rows passes the score with a message that says so
(``decode_malformed`` appends a row from the top of the window, which no data directive writes,
and runs a TREE over it).

An output element is within 2 ulps when ``|got - exact| <= 2 ulp(exact)``, where
``ulp(x) = 2^(e - 7)`` for ``2^e <= |x| < 2^(e+1)`` and ``e >= -126``, and ``2^-133`` for
``|x| < 2^-126``. An exact NaN requires a NaN and an exact infinity the same infinity. The share
of elements within 2 ulps over all TREEs of a case must be at least 99.9%. The data directives
draw values from a normal distribution, so no operand is subnormal.

Fairness and start latency
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both figures are taken at the register port from ``ARRAY_CYCLES`` of the Registers document,
which counts the cycles in which the QK array takes a query row of one of the tenant's jobs.

For fairness the harness reads ``ARRAY_CYCLES`` of every measured tenant once per interval (10,000
cycles unless the case gives less), widening each 32-bit reading over its wrap. For every pair of
readings that are at least one window apart (200,000 cycles) it takes each tenant's increase,
divides it by the sum over the measured tenants, and compares that share with the tenant's weight
share (its ``WEIGHT`` over the sum of the measured tenants' weights). Windows therefore start at
every reading, so they are stepped by the interval. The run prints each tenant's lowest and
highest share, and one ``measure:`` line with the worst relative deviation
(``|share - weight share| / weight share``), the tenant and window where it occurred, and beside
it the worst deviation in percentage points, the result of the no-starvation check and the share
of cycles with the array busy (the sum of the tenants' increases over the cycles between the
first and last readings, and the lowest such share of any window). A tenant with no array cycle
in a window fails the case, and so does a worst relative deviation above the target (5%). The 16 readings of one round
are taken one after the other, about 5 cycles apart, so a window's end points differ between
tenants by less than 100 cycles.

A job with R < 64 query rows takes 4 R array cycles per page and is charged the larger of that
and 256, as the Interface specification states. With ``rows=`` the harness scales such a tenant's
array cycles by ``max(4 R, 256) / 4 R``, so that its share is the share of charged service.

For the start latency the harness reads the tenant's ``ARRAY_CYCLES``, rings the doorbell of its
TREE as the next transfer on the register port, and then reads ``ARRAY_CYCLES`` back to back until
it moves. The figure runs from the response of the first read to the response of the read that
saw the change. It is an upper bound on the time from the doorbell to the first array cycle, by
at most the poll interval, which the run prints beside it (about 5 to 10 cycles on an otherwise
quiet register port). The tenant must have had no job before, so that it is newly backlogged.

Per-tenant counters
~~~~~~~~~~~~~~~~~~~

The Registers document defines an array-busy cycle per query row and group of four tokens, so a
TREE of R query rows over a prefix of L tokens with ``nodes`` draft nodes adds exactly
``R (ceil(L / 4) + ceil(nodes / 4))`` to its tenant's ``ARRAY_CYCLES``, whether or not it was
spilled on the way. ``tally expect`` takes L from the model when the TREE completes. A TREE that
completes with OK must have added exactly that much, and one that fails may have added anything
from 0 to that much. A tenant with a TREE still in flight is checked only from below, and a
tenant with no TREE since the mark must not have moved.

The same directive checks the spill and fill counters against the port. Every spill that writes
anything writes the statistics beat at offset 32,768 of the save area, and every fill that reads
the save area reads it, so ``SPILL_COUNT`` and ``FILL_COUNT`` must have moved at least as often.
When no TREE was in flight at the mark, no more fills than spills may have been counted, and when
none is in flight at either end, the spills without a fill may be no more than the TREEs that
failed.

Every write burst to a save area is also checked against the layout of the Spill and fill
section as it arrives: whole beats, the statistics first as ``ceil(R / 2)`` beats from offset
32,768 in one burst, or in ascending bursts cut only at 4 KiB boundaries, then the accumulator
rows in ascending order up to ``512 R`` bytes, before the next spill of the same job. A spill comes only after pages have been issued, and node 0, the
root, is visible to every row on the job's first page, so every statistics record written must
have its flag byte at 1, a finite m, a positive finite l and zero bytes 9 to 15, and the record
after an odd last row must be zero.

Access attributes
~~~~~~~~~~~~~~~~~

The memory model records AxPROT, AxCACHE and AxQOS of every burst, together with the edge at
which its address valid rose. The harness then sorts the burst into an access class by its
address, with the windows that the address checks use, and compares the attributes with the
class register.

.. list-table::
   :header-rows: 1
   :widths: 56 14 30

   * - Burst
     - Class
     - QoS from
   * - Read of a submission ring
     - RING
     - ``ATTR_RING``
   * - Write of a completion ring or an MSI address
     - CPL
     - ``ATTR_CPL``
   * - Read or write of a tenant's save area
     - SAVE
     - ``ATTR_SAVE``
   * - Write of a table slot, or a one-beat read of one (cache fill)
     - TABLE
     - ``ATTR_TABLE``
   * - Read of a table slot longer than one beat (FORK or FREE walk)
     - TABLE
     - ``ATTR_URGENT``
   * - One-beat read of a table slot while a FORK or FREE of its sequence runs (fill or walk)
     - TABLE
     - Either
   * - Read of ``par`` or ``q`` beats that the running TREE has not read before (setup)
     - OPERAND
     - ``ATTR_URGENT``
   * - Read of ``par`` or ``q`` beats that the running TREE has read before (fill)
     - OPERAND
     - ``ATTR_OPERAND``
   * - Any other read or write of a pool page or of a running command's operands
     - OPERAND
     - ``ATTR_OPERAND``

The harness follows every write to the ATTR registers on the register port. A burst must carry
the PROT and CACHE fields of one value that its class register may hold at the edge its valid
rose, and the QOS field of that value or of ``ATTR_URGENT`` as the table gives. A written value
may appear from the write's AW handshake on, and the old one until its B response, both edges
included. A write answered SLVERR changes nothing. After every reset the harness reads the six
reset values back.

A burst that fits two rows of the table is accepted with either QoS and counted apart in the
summary. This happens when the ``par`` or ``q`` ranges of two running TREEs overlap, when one
burst holds beats read before and beats not read, and for a one-beat table read during a walk. A
walk streams the table in bursts of up to 64 beats, but the walk of a table of one line reads a
single beat, which looks like a fill. A setup read is charged to the oldest running TREE that
has not read those beats, because a tenant sets up one job at a time. A burst outside every class
fails the case through the address checks. The first ten mismatches are printed in full, and the
case ends with their total. The last line of every case gives the bursts of each class.

Spill and fill counts
~~~~~~~~~~~~~~~~~~~~~

``dv/scripts/sched_model.py`` follows the round page by page: the credit of every pick, pages
charged as the Interface specification states, stints, spills ahead while tenants outnumber
contexts, the furthest-next-visit victim (never the current or the next visit), the fill of the
next tenant that is not resident, and the takeover of the context with the oldest last page by a
newcomer. Timing enters only through the order of events, so the model draws the setup, spill,
fill and finalize times and the arrival of each TREE from ranges that suit the case's latency.
The rule leaves open whether a tenant that is still in debt after its credit counts as a next
visit, and whether a stint counts charged or array cycles. The model runs both readings of each
and reports the lowest and highest counts over every run. A case checks ``SPILL_COUNT`` and
``FILL_COUNT`` against that range and says so in its comment. Run it with
``python3 dv/scripts/sched_model.py`` (``--stint`` and ``--quantum`` change the settings).

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it covers
   * - ``serving_step``
     - The serving step of the requirements, as written
   * - ``append_sizes``
     - APPEND of 1, 15, 16, 17, 37 and 300 tokens on fresh sequences and stacked on one, with
       backpressure, then a TREE over the stacked sequence
   * - ``tree_shapes``
     - TREE with 1 node, 23 nodes in groups of 2, 64 nodes, 16 nodes in groups of 4, chains,
       stars and random trees over prefixes of 0, 1, 15, 16 and 17 tokens
   * - ``tree_prefix_1000``, ``tree_prefix_8192``
     - The same shapes over prefixes of 1,000 and 8,192 tokens
   * - ``accept_paths``
     - ACCEPT of a 64-deep chain across page boundaries, empty, random, single-node and full
       paths, and ACCEPT with nothing pending
   * - ``free_during_tree``
     - FREE of a READING sequence: counts drop at once, pages stay charged, the FREE completes
       after the TREE, and the sequence and slot are free afterwards
   * - ``dr2_free_tree_error``
     - DR-2: FREE during a READING TREE, then an error on a later prefix read, pool whole
       afterwards
   * - ``dr3_cow_error``
     - DR-3: APPEND with a copy-on-write, an error on a later row copy, and the sibling freed
       and its page reallocated in between
   * - ``fork_during_cow``
     - FORK while the parent's copy-on-write is in flight, and writes to both sides afterwards
   * - ``reset_mid_traffic``
     - DR-4: resets during APPEND, TREE, FORK and FREE, ACCEPT and doorbell traffic, each
       followed by a full serving step on the same sequence numbers, with register reads in the
       first cycles after reset
   * - ``dr5_deferral``
     - DR-5: one tenant frees and reallocates its reserve while another's long TREE runs
   * - ``weight_zero``
     - DR-5: weight 0 and a weight with reserved bits are refused and change nothing
   * - ``dr6_many_tenants``
     - DR-6: eight tenants with TREE jobs at a small quantum and long latency, every output
       scored
   * - ``reserve_dr9``
     - DR-9: multi-page requests at and across the reserve boundary, POOL_EMPTY and
       QUOTA_EXCEEDED
   * - ``fork_timing``
     - DR-8 and DR-10: a 32,768-token sequence built among three others, other tables dirtied
       with slow write-backs just before the FORK, the FORK measured against 1,500 cycles, the
       same FORK measured beside three APPENDs for information, and the length limit
   * - ``fork_latency_500``
     - FORK of a 32,768-token sequence at 500 cycles of memory latency and 10% R stalls, measured
       at the ports against 1,500 cycles three times: alone, beside TREE jobs and APPENDs of
       three other tenants, and after a chain of FORK and FREE through 16 sequence numbers
   * - ``fork_latency_quiet``
     - The same FORK measured against 1,500 cycles with no other tenant: alone, and after the
       same chain. It guards the figures that ``fork_latency_500`` measures before its failing
       FORK beside the other tenants
   * - ``undo_refill_error``
     - An APPEND that fails late, after TREE jobs of seven other tenants have evicted the first
       line of its table, with every read of that table failing, so that an undo through the
       cache would leave pages charged
   * - ``target_read_beats``
     - Read-beat share of a 64-row tree over 8,192 tokens at 500-cycle latency and 10% R stalls
       against 85%
   * - ``read_share_fixed_500``, ``read_share_spread_bursts``, ``read_share_spread_beats``
     - The same tree and target with whole bursts in order at 500 cycles, and at 300 to 700
       cycles with whole bursts as they fall due or with interleaved beats
   * - ``count_overflow``
     - 255 sharers of a page, COUNT_OVERFLOW on the next FORK with nothing changed, and a
       copy-on-write from a page with 255 sharers
   * - ``cq_flow_control``
     - Completion-ring flow control with 15 of 16 entries unread and three APPENDs queued
   * - ``slot_reuse``
     - FREE then FORK naming the same table slot while write-backs are outstanding
   * - ``decode_malformed``
     - MALFORMED_COMMAND for opcodes, reserved bytes, unused fields, address width, numbers,
       alignment, operand windows just outside, straddling and inside (DR-1), table slots in
       use, pending draft rows, the length limit and path bits
   * - ``decode_foreign``
     - FOREIGN_SEQUENCE for every command and its order against MALFORMED_COMMAND
   * - ``malformed_tree``
     - MALFORMED_TREE for each rule, nothing changed afterwards, also on a shared partial page
   * - ``ring_faults``
     - Failed descriptor fetch, completion write and MSI write, ``RING_STATUS``, clearing a
       halt and ``FAULT_COUNT``
   * - ``several_tenants``
     - Serving steps of eight tenants at once
   * - ``wb_walk_merge``
     - A FORK whose table walk meets a line just evicted with a slow write-back (the R2-1
       counterexample of the Protocol models document)
   * - ``slot_number_reuse``
     - FREE then FORK onto the same sequence number and table slot while a write-back waits
       (R2-2)
   * - ``wb_twice``
     - Two write-backs of one table line open at once, with reordered responses
   * - ``table_fault``
     - A failed write-back: FAULT_SEQ, AXI_ERROR for later commands, FREE of the faulted
       sequence with every page count checked, and the slot and number used again
   * - ``wb_isolation``
     - Every table write of tenant 3 fails and tenant 3 never frees, while tenants 0, 1, 2 and 4
       append, fork, run trees, accept and free on sequences of the same cache set. Every
       command of theirs must complete OK, their ``FAULT_SEQ`` stays 0, and ``USED`` and the page
       counts of all five tenants check out at the end
   * - ``attr_classes``
     - Distinct values in every ATTR register, then FORK, five TREEs on four contexts (so a
       spill and a fill), ACCEPT and FREE. Every class and the urgent QoS must be seen
   * - ``attr_changes``
     - 33 ATTR writes at random times during two rounds of serving steps of five tenants, three
       writes with reserved bits refused with SLVERR, then FREE walks under the values that stood
   * - ``attr_cache_msb``
     - CACHE values with bit 7 set in the five class registers, read back, then a serving step
       under them
   * - ``random_mix``
     - 300 random commands of four tenants with moderate latency and backpressure
   * - ``random_stress``
     - 400 random commands of eight tenants in a pool of 160 pages with reserves and limits,
       latency up to 400 cycles, heavy backpressure and stalled register responses
   * - ``random_errors``
     - The commands of ``random_mix`` with failed bursts on the page pool and the block-table
       window (``errors=8``, seed 3011)
   * - ``tree_fail_order``
     - TREEs that fail as MALFORMED_TREE, QUOTA_EXCEEDED and POOL_EMPTY, and with AXI_ERROR on
       the parent, query, draft-row, prefix and table reads and on a draft-row write, each with an
       APPEND or a FREE of the same sequence right behind it, completions in ring order
   * - ``tree_checks_first``
     - A TREE whose parent array is held back while the first prefix read of its first page
       fails, with a malformed tree, a quota too small and a pool too small for its draft rows
   * - ``tree_fail_next``
     - TREEs that fail as MALFORMED_TREE, QUOTA_EXCEEDED and AXI_ERROR (parent read) at 300 to
       500 cycles of read latency, each with an ACCEPT of the empty path right behind it, and a
       malformed TREE over an empty sequence, held at its parent read, with a FORK and an ACCEPT
       behind it
   * - ``fork_cow_errors``
     - A forked sequence whose partial last page is shared: TREEs that fail on a prefix read, a
       draft-row write and an output write, an APPEND that fails on a source read, FORKs that fail
       on the walk and the child-table write, a failed and a repeated FREE and a failed ACCEPT,
       with every page count checked after each
   * - ``fork_tree_reads``
     - TREEs on forked sequences sharing a partial page that fail on the parent, query, ``kn``
       and ``vn`` reads, with a FREE of the other child behind the last two
   * - ``fork_tree_refused``
     - TREEs on three children sharing a partial page that fail as MALFORMED_TREE,
       QUOTA_EXCEEDED and POOL_EMPTY before their copy-on-write, each with a FREE of the child
       behind it, and the count of the shared pages after each
   * - ``cow_table_errors``
     - Failed table reads of an APPEND and an ACCEPT of a forked sequence whose partial page is
       shared, with the FREE of a grandchild behind the ACCEPT
   * - ``tenants_fork_errors``
     - Six tenants run TREEs on forked sequences at once, with FREEs of each parent and child
       behind them, while the first spill write, a prefix read and a pool write fail
   * - ``takeover_fork_errors``
     - Two newcomers on forked sequences take contexts over from four long jobs. The first fails
       on its ``vn`` read and the second on an output write, with FREEs behind them
   * - ``spill_fork_free``
     - Four long jobs on forked children are spilled for two newcomers, the next query read of
       each (made only by a fill) fails, and both sequences of every long job are freed meanwhile
   * - ``mem_latency_1``, ``mem_latency_500``
     - One workload with single-cycle memory, and with latency 1 to 500, 30% R stalls, AR, AW
       and W backpressure and a change of settings mid-run
   * - ``axi_errors_rings``
     - Failed descriptor reads (SLVERR on the first beat, DECERR on the middle beat), completion
       writes and MSI writes of one tenant beside serving steps of two others, halts cleared,
       ``FAULT_COUNT``
   * - ``axi_errors_tables``
     - Failed table walk reads on the first and a middle beat, child-table writes, cache fills
       for an APPEND and a TREE, and a write-back, each followed by serving steps
   * - ``axi_errors_append``
     - Failed APPEND source reads, page writes and copy-on-write reads and writes, and
       QUOTA_EXCEEDED before POOL_EMPTY before AXI_ERROR
   * - ``axi_errors_tree``
     - Failed parent and query reads (also against a malformed tree), draft-row reads and writes,
       stream reads and output writes, MALFORMED_TREE before QUOTA_EXCEEDED before POOL_EMPTY,
       ``out`` untouched on every failure but AXI_ERROR
   * - ``axi_errors_free_walk``
     - Failed FREE walk reads (SLVERR and DECERR on the first and on a middle beat) of a table
       shared with a child, with the page counts, ``USED``, ``AXI_ERROR_COUNT`` and
       ``FAULT_COUNT`` read after each, the slot still held and the sequence still usable, a
       second FREE, a failed FREE of a READING sequence that completes after its TREE, and
       serving steps of tenants 3 and 4
   * - ``axi_errors_accept``
     - Failed ACCEPT row move reads and writes, SLVERR and DECERR on the first and on a later
       burst, with the page counts, ``USED`` and ``AXI_ERROR_COUNT`` read after each, each
       followed by an ACCEPT of the empty path, then the path moved without errors and serving
       steps of tenants 3 and 4
   * - ``status_order``
     - The decode order for FORK (format, ownership, sequence state), pending draft rows before
       the unit's checks, and a failed walk read that meets a count overflow in one FORK
   * - ``lite_protection``
     - Unprivileged reads and writes of the register blocks with every AxPROT, privileged ones
       with bits 1 and 2 set, and doorbells rung with AxPROT 0, 1, 2 and 7
   * - ``extreme_scores``
     - Query and key rows near 3e18 of one sign whose scores saturate at both ends of the FP32
       range, value rows near 1e30, and a scale of 8
   * - ``fork_beside_stream``
     - Twelve FORK and FREE walks of a 256-page sequence while another tenant's 64-row TREE
       streams, so that walks and the stream's page-owner checks meet on the count lanes
   * - ``reset_mid_units``
     - Resets during SEQ_NEW decode, a FORK walk, write-backs waiting for their responses, a
       copy-on-write and a FREE walk, each followed by register reads in the first cycle after
       reset and a full serving step
   * - ``review_start_latency``
     - A one-node TREE of a new tenant at 500-cycle latency, alone and with four 64-row jobs
       streaming, its ``ARRAY_CYCLES`` read 2,500 cycles after the doorbell (R3-1)
   * - ``review_spill_six``
     - Six 64-row jobs over 512-token prefixes on four contexts (R3-2)
   * - ``review_spill_sixteen``
     - Sixteen tenants at weights 1 to 4 with one 64-row job each, every output scored
   * - ``review_spill_errors``
     - Error responses on a spill's statistics burst, on a save-area read, and on a fill's read
       of ``q``, beside jobs without errors. A rule on a second read of tenant 7's ``par`` must
       not fire, because a fill does not read ``par``, so that job ends with OK. A rule on an
       accumulator burst of tenant 5 is armed but did not fire with seed 73 on the design before
       that change, because that job was never spilled.
   * - ``review_free_spilled``
     - FREE of the sequences of two jobs that spill and fill, and the numbers used again
   * - ``review_par_changed_spilled``
     - A parent array made malformed while its job, which copied a shared partial page, is
       spilled. The job must complete with OK and the outputs of the tree it was given, and
       read ``par`` once (R3-3)
   * - ``review_reset_spill``
     - Reset with six jobs spilling and filling at 300 to 500 cycles of latency, the spill and
       fill counters read after it, then the same work again
   * - ``sched_fairness``
     - DR-13: 16 tenants at weights 1 to 4 (four of each), each repeating a 64-row TREE over a
       256-token prefix and an ACCEPT of the empty path at 500-cycle latency and 10% R stalls,
       measured over 400,000 cycles after a warm-up of 100,000, with ``SPILL_COUNT`` and
       ``FILL_COUNT`` moving and equal at the end. Each job is first run alone, four at a time,
       and every repeat must equal that run bit for bit
   * - ``sched_start_latency``
     - DR-12: four tenants on 64-row trees over 1,536 tokens at 500-cycle latency and 10% R
       stalls, then the TREEs of three newly backlogged tenants one after the other, each
       measured against 2,500 cycles
   * - ``sched_short_jobs``
     - DR-7: three tenants repeating 64-row trees over 512 tokens and one repeating 64-row trees
       over 16 tokens, all at weight 1, the short-job tenant checked against taking more than a
       quarter of the array cycles in any 100,000-cycle window, no spill or fill with four
       tenants
   * - ``sched_few_rows``
     - R2-5: two tenants repeating trees of two query rows over 1,024 tokens beside two
       repeating 64-row trees over 512 tokens, the few-row tenants checked against taking more
       than their share of charged service, no spill or fill
   * - ``sched_blocked_rings``
     - R2-4: a halted ring (failed fetch of its TREE) and a ring whose completion ring is full
       with a TREE queued, for the whole run of the read-beat target tree of
       ``target_read_beats``, which must still reach 85%, and a TREE waiting on its sequence
       behind an APPEND of 1,024 tokens for part of it. The APPEND's own reads count in the
       share, so the lock-waiting ring is the weakest of the three checks
   * - ``spill_free_abort``
     - Seven tenants on four contexts: FREE of a spilled job's sequence (counts drop, pages wait
       for the job), a spilled job failed by DECERR on a later read of its ``kn`` rows, and both
       on one job. The failing read may come from the draft-row copy while the job is still
       spilled, so zero to two jobs may end while spilled
   * - ``spill_axi_error``
     - SLVERR and DECERR on the first spill write and on the first fill read, each in a round of
       five tenants: that job completes with AXI_ERROR, the others with OK, and the pool is
       whole afterwards
   * - ``spill_fill_errors``
     - Eight tenants on four contexts at 40 to 80 cycles with ``STINT`` 0. Tenants 0, 2 and 4
       stream one page a visit and tenants 1, 3 and 5 eight pages, so each of the three is
       spilled in every round during the long visit that follows its own, when it is the resident
       whose next visit lies furthest ahead. DECERR on a middle beat of the ``q`` read of tenant
       0's fill, armed once the job has been spilled, SLVERR on the save-area read of tenant 2's
       fill after a fill and a spill, and SLVERR on the first write of tenant 4's spill after a
       fill, so that job ends while spilled. The three jobs end with AXI_ERROR, the other five
       with OK, exactly three error responses are given, and ``FILL_COUNT`` must have moved by one
       less than ``SPILL_COUNT``
   * - ``spill_par_rewritten``
     - Six 64-row jobs on four contexts with ``STINT`` 0. Tenants 0 and 2 stream one page a visit
       and tenants 1 and 3 eight, so tenants 0 and 2 are spilled in every round as in
       ``spill_fill_errors``. While tenant 0's job is spilled its ``par`` becomes a chain, and
       while tenant 2's is spilled a star. Every job ends with OK, every output is scored against
       the trees read at setup, each TREE reads ``par`` once, and both tenants must have written
       spill statistics
   * - ``spill_par_resident``
     - Four 64-row jobs hold the four contexts. After their setup, and with no spill counted,
       each ``par`` is made malformed in a different way (a second root, node 0 not the root, a
       parent at its own node, a negative parent), then two more tenants make them spill. Every
       job ends with OK and its outputs are scored against the trees read at setup
   * - ``spill_par_visits``
     - Six jobs on four contexts with ``STINT`` 0. Tenant 0's 32-row job streams one page a visit
       and tenant 1 eight pages, so tenant 0 is spilled in every round as in
       ``spill_fill_errors``. Its ``par`` is rewritten at three of its job's spills, each after
       the fill before it: a chain, a malformed array and a star. Every job ends with OK, with its
       outputs scored and one read of ``par``
   * - ``free_walk_tree_abort``
     - A TREE whose prefix read fails while FREE of its READING sequence is pending, and that
       FREE's walk read fails, first in that order and then with both failures about together.
       Both end with AXI_ERROR. The sequence keeps the draft pages, S keeps the node count (a new
       TREE gets MALFORMED_COMMAND), every page reads count 1 and ``USED`` counts the draft pages,
       against fixed values and the model. An ACCEPT of the empty path then drops them and a
       second FREE releases the rest
   * - ``spill_reset``
     - A reset while a spill write is outstanding and again while a fill read is outstanding,
       register reads in the first cycles after each, then a serving step on the same sequence
       numbers
   * - ``spill_last_page``
     - A fifth tenant's doorbell 0, 150 and 400 cycles after the victim's read of its last
       prefix page, so that the victim has its last pages in flight when the tenant becomes
       owed service. Outputs, counts and counters checked
   * - ``review_takeover_empty_prefix``
     - S-1: four 64-row jobs over 1,536 tokens hold the contexts at 500-cycle latency and 10% R
       stalls, then three newcomers with empty prefixes take over contexts one after the other
       (16 nodes of 4 heads, 64 nodes, one node of 64 heads), so that each has no page ahead of
       its first. Every output is scored and ``ARRAY_CYCLES`` must match the completed TREEs
   * - ``review_takeover_spill_error``, ``review_takeover_spill_error_rows``
     - S-1 and S-2: a 64-row newcomer takes over the context of a 64-row victim whose spill gets
       SLVERR on its statistics burst, and of a 16-row victim whose spill gets DECERR on its third
       burst. The victim ends with AXI_ERROR while spilled, the newcomer and a second newcomer
       with OK
   * - ``review_takeover_malformed``
     - S-1: a newcomer whose parent array has a second root takes over a context and ends with
       MALFORMED_TREE, and a second newcomer follows. Every other job ends with OK and its outputs
       are scored, the victim's among them
   * - ``review_takeover_rows_up``, ``review_takeover_rows_down``
     - S-2: 16-row victims taken over by newcomers of 64 rows, and 64-row victims taken over by
       newcomers of 16 rows and of one row, every output scored
   * - ``review_blocked_newcomers``
     - S-3: four tenants stream while one TREE waits behind an APPEND of 2,048 tokens on its
       sequence, one waits behind a full completion ring and a sixth tenant rings for APPENDs and
       an ACCEPT. While they wait no spill or fill may be counted and every streaming tenant must
       have array cycles in every 10,000-cycle window, and the 2,048-token tree must reach 85% of
       cycles with a read beat
   * - ``sched_two_newcomers``
     - S-4: the resident jobs of ``sched_start_latency``, then two newcomers 100 cycles apart,
       each start measured from its own doorbell against 2,500 cycles, every output scored
   * - ``sched_victim_ends``
     - Four rounds, one for each of tenants 0 to 3 as the victim. That tenant's job of five pages
       starts first and three 17-page jobs of the other tenants follow, all at one page a visit,
       so the short job issues its last page before the others. The first output write of every
       job is held. Once all four have written outputs, none may be spilled and the short job's
       last page is the oldest, so a newcomer marks it. No spill or fill may be counted while the
       newcomer waits. The short job's write is then released, and the newcomer must read its
       query rows while the other three are still held, so it has taken the context of the job
       that ended while marked. Every repeat is compared bit for bit with its first run and
       ``ARRAY_CYCLES`` must match each round's TREEs
   * - ``spill_fill_abort_free``
     - Six tenants on four contexts with ``STINT`` 0. Tenants 0 and 2 stream one page a visit and
       tenants 1 and 3 eight, so tenants 0 and 2 are spilled in every round as in
       ``spill_fill_errors``. SLVERR on a middle beat of the second read of tenant 2's save area
       aborts that job in its first fill. The first read of tenant 0's save area is held, and FREE
       of its sequence is rung and fetched while the fill waits for it. Both the TREE and the FREE
       must still be pending 2,000 cycles later. The aborted job ends with AXI_ERROR, the others
       and the FREE with OK, both tenants must have written spill statistics, and ``FILL_COUNT``
       must have moved as much as ``SPILL_COUNT``
   * - ``spill_errors_stint``
     - Six jobs on four contexts at the default ``STINT``: SLVERR on the first spill write and
       DECERR on the first fill read, then DECERR on a middle beat of the third save-area read
   * - ``sched_settings_backlogged``
     - Six tenants repeat 64-row trees over 256 tokens while ``QUANTUM`` (1 to 65,535),
       ``STINT`` (0 to 65,535) and two tenants' ``WEIGHT`` are written every 15,000 cycles. Every
       repeat equals its first run bit for bit and ``ARRAY_CYCLES`` matches the completed TREEs
   * - ``spill_reset_takeover``
     - A reset during the spill writes of a victim whose context a newcomer has taken over, and
       again during the newcomer's query reads, every counter read as 0 after each, then a
       serving step on the same sequence numbers
   * - ``sched_fairness_stint*_quantum*``
     - The 16 tenants of ``sched_fairness`` at ``STINT`` 0 and 1,536 and ``QUANTUM`` of 1, 2, 4
       and 8 pages (``sched_fairness`` is 1,536 and one page), run by ``make perf``
   * - ``spec_cycle_tenants``
     - Three speculative-decoding rounds on each of four tenants at once, two of them on rings
       of 4 and 8 entries that wrap several times. A round is a TREE over
       a random tree (1 to 64 nodes, up to 64 query rows), an ACCEPT of a root-to-node chain
       (now and then cut short or empty), an APPEND of 1 to 3 tokens, a FORK for a second
       beam, the first write to the shared partial page (an APPEND to the beam, or the draft
       rows of a TREE on either beam, which then gets its ACCEPT), and a FREE of one beam. After the FORK of the first round every page of each
       tenant reads count 2, and after every round count 1, with ``USED`` against the model
   * - ``axi_ready_order``
     - The same rounds on three tenants with whole read bursts returned in the order they fall
       due (``rorder=ready``) at 1 to 900 cycles, write responses in any order, 20% R stalls,
       25% AR, AW and W backpressure and register responses stalled, raised to 300 to 900
       cycles and 40% to 50% for the last of three rounds
   * - ``axi_write_handshakes``
     - The same rounds on two tenants against a memory that takes a write address only after
       its first data beat (``awwait=data``), then one that takes write data only after its
       address (``wwait=address``)
   * - ``format_limits``
     - One node with 64 heads, two with 32, four with 16 and 66 query rows refused. A tenant
       whose reserve equals its limit fills it exactly, then a TREE, an APPEND and a write to a
       forked partial page each need one page more and get QUOTA_EXCEEDED, and a TREE that
       needs the last page of the limit passes. Reserves that add up to the pool, so that a
       tenant gets its own reserve and not one page more. APPEND of 32,768 tokens refused for
       the length limit, the pool and the limit. FORK, TREE, ACCEPT and FREE of empty
       sequences. A tenant whose rings hold two entries. Tenant 15 with sequence 511 in the last
       table slot, no MSI writes and an operand window that ends exactly at 2^40: APPEND rows
       and TREE outputs that end at 2^40 pass, and ranges that cross it by one row are refused
   * - ``lite_under_traffic``
     - While three tenants append and stream: ``port counters`` and ``port busy`` several
       times, byte addresses inside a word, every unmapped range of the map, writes to
       read-only registers, locked settings, values that break a rule, reserved bits, partial
       and empty strobes, a reserve sum one above the pool and exactly at it, weight and quantum
       changed, writes and reads presented together (``port pair``), repeated doorbells, and
       ``CTRL.ENABLE`` cleared with commands queued, which must stay unfetched until it is set
       again
   * - ``lite_write_order``
     - Register and doorbell writes with the address ahead of the data by up to 8 cycles, the
       data ahead of the address, and both drawn at random with stalled responses, during
       serving steps of two tenants, each write read back
   * - ``ring_resize``
     - A tenant's rings wrapped at 8 and 4 entries, sizes locked while enabled, sizes 1, 3,
       4,097, 6,144 and 8,192 refused, ``ENABLE`` refused with a size of 0, then the rings
       resized to 16 and 32 entries, written again with the same sizes and resized to 2, with
       commands after each change, and a doorbell rung while the ring is disabled, all while
       another tenant streams
   * - ``scale_edges``
     - ``SOFTMAX_SCALE`` of +0, -0, the smallest subnormal, the smallest normal, -1/sqrt(128)
       and 16, each read back and used by a 64-row TREE over a 96-token prefix, and
       ``ARRAY_CYCLES`` after each TREE against 1,792 cycles a TREE (28 groups of four tokens
       for 64 rows)
   * - ``spill_mix_sequences``
     - Six tenants on four contexts, each job over a partial last page shared with a sibling.
       While the jobs spill and fill, their tenants APPEND to the sibling, start, APPEND and
       FORK other sequences, FREE the sibling, ACCEPT behind the job and FORK the accepted
       sequence. A second round runs jobs on the forked sequences while their parents are
       freed. Counters, outputs, counts and charges checked after each round
   * - ``spill_mix_arrivals``
     - Ten tenants at random weights of 1 to 4 with one to three jobs each, short (1 to 6
       nodes) and long (12 to 32 nodes), over prefixes of up to 250 tokens, arriving at random
       over 15,000 cycles, each followed by an ACCEPT of two nodes
   * - ``spill_mix_blocked``
     - A halted ring (failed TREE descriptor read) and a full completion ring with a TREE
       queued beside four streaming jobs, which must cause no spill or fill. Both rings then
       resume beside the four tenants' next jobs, and all six jobs complete
   * - ``spill_mix_errors``
     - Six tenants on four contexts with ``STINT`` 0. Tenants 2 and 3 stream eight pages a visit
       and the others one, so tenant 1 is spilled during tenant 2's visit and tenant 2 during
       tenant 3's. Tenant 1's spill gets SLVERR on an accumulator write and tenant 2's fill
       DECERR on the middle beat of an accumulator read, beside FORK, APPEND and FREE of two
       other tenants and a failed MSI write. Both jobs end with AXI_ERROR and the other four
       with OK, both tenants must have written spill statistics, ``FILL_COUNT`` must have moved by
       one less than ``SPILL_COUNT``, and ``FAULT_COUNT`` must count only the MSI write
   * - ``spill_mix_reset``
     - Reset while a fill reads the save area and a FORK walk runs, every per-tenant and spill
       counter read as 0 after it, then the same jobs and FORK again with the counters checked
   * - ``spill_mix_halted``
     - Six jobs of 39 query rows (an odd count) at weights 1 to 4. While they spill, one tenant's
       next descriptor read fails and another stops reading its two-entry completion ring, and
       three weights change. Both jobs must still complete, with their rings stopped
   * - ``spill_mix_quantum``
     - Six short jobs at a ``QUANTUM`` of 16, so that a weight-1 tenant needs 16 visits for one
       page
   * - ``spill_mix_save_moved``
     - Six jobs spill, then every tenant's ``SAVE_BASE`` moves to a new area with a new high
       byte while no job is live, and the same jobs spill again into the new areas only
   * - ``spill_mix_shapes``
     - Two long jobs, then six of unusual shapes on the same four contexts: 64 nodes and one node
       of 64 heads over empty prefixes, 63 query rows (an odd count) in two shapes, 33 nodes over
       17 tokens and 64 nodes over 100 tokens
   * - ``spill_mix_save_unaligned``
     - Six jobs of 64, 63, 1, 39, 5 and 64 query rows whose save areas start 256 to 3,840 bytes
       past a 4 KiB boundary, so that the statistics and the accumulator rows of a spill are cut
       into more bursts. With ``STINT`` 0 and every weight at 8, each visit streams eight pages
       and each job has a whole visit left after its first, so it is spilled during the next
       tenant's visit. A seventh tenant follows the sixth and starts first, so that no job of the
       six streams alone. Every tenant must have written spill statistics, the record after an odd
       last row must be zero, and every job ends with OK
   * - ``spill_mix_ended``
     - Eight tenants on four contexts, with tenants 0, 2 and 4 spilled in every round as in
       ``spill_fill_errors``. Tenant 0's first spill fails on its statistics burst and tenant 2's
       spill after a fill on an accumulator burst, so both jobs end while spilled, and the fill of
       tenant 4's job fails on its query rows. ``FILL_COUNT`` must have moved by exactly two less
       than ``SPILL_COUNT``
   * - ``spill_mix_free_errors``
     - Seven tenants on four contexts. FREE of tenant 0's sequence once its job has been
       spilled, then DECERR on the job's next save-area read, and SLVERR on an accumulator write
       of tenant 1's spill with FREE of its sequence just after. Both jobs end with AXI_ERROR,
       both FREEs with OK, both tenants are left with no page charged, and ``FILL_COUNT`` must
       have moved by one less than ``SPILL_COUNT``
   * - ``spill_mix_draft_failure``
     - Five tenants on four contexts with ``STINT`` 0. Tenant 0 streams one page a visit and
       tenant 1 after it eight, so tenant 0 is spilled for the fifth tenant's new job or at the
       latest during tenant 1's visit. Tenant 0's first
       draft-row write gets SLVERR, and its response is held until the statistics burst of that
       job's spill has been written, while the spill still has at least 512 accumulator beats to
       write. The job ends with AXI_ERROR and is not filled again, so ``FILL_COUNT`` must have
       moved by exactly one less than ``SPILL_COUNT``. Tenant 0 must have written spill
       statistics, and the other four jobs end with OK

The runner also runs the memory model's self-test (legal random traffic with latency, stalls,
interleaving and reordering, error injection, a held read and a held write response, and one
hand-made breach of each rule), the reference model alone over every case (its statuses against
each ``expect``), and the golden script's self-test.

Results
~~~~~~~

The whole list was run on 8 jobs against an earlier top level, from building the engine to the
last score, in about 15 minutes, of which building the engine from a clean ``build/`` takes up
to 10. Every case passed then except ``table_fault``, with the figures below. Since the failed
table lines were kept, the undo pages recorded and the walk given two probes in flight, these
cases were run again on 2 and 3 jobs and passed: ``table_fault``, ``undo_refill_error``,
``wb_twice``, ``wb_walk_merge``, ``slot_reuse``, ``slot_number_reuse``, ``fork_during_cow``,
``count_overflow``, ``dr3_cow_error``, ``append_sizes``, ``accept_paths``, ``serving_step``,
``random_mix``, ``random_stress`` and ``fork_timing``. ``fork_latency_500`` fails on its second FORK (see the known
issues). The other cases were not run again. Two walk designs that hold the stream during table
reads were each run on 3 jobs with ``fork_latency_500``, ``fork_timing``, ``fork_during_cow``,
``count_overflow``, ``wb_walk_merge``, ``slot_reuse``, ``target_read_beats``, ``serving_step`` and
``random_mix``. Every case passed but ``fork_latency_500``, and both designs were reverted (see
Measured results). The design as it stands is the one measured before them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - FORK of 32,768 tokens, write-backs of other tables outstanding
     - 1,500 cycles
     - 789 cycles
   * - The same FORK beside three APPENDs
     - none
     - 965 cycles
   * - Read-beat share, 64-row tree over 8,192 tokens, 500-cycle latency, 10% R stalls
     - 85%
     - 87.2%
   * - Output elements within 2 ulps, worst case (``dr6_many_tenants``)
     - 99.9%
     - 99.995% (3 of 65,536 elements beyond, the worst at 4.1 ulps)
   * - Output elements within 2 ulps, ``random_mix`` and ``random_stress``
     - 99.9%
     - 100% and 99.9995% (the worst at 4.9 ulps)

The error-path, order, protection, saturation and reset cases were added later and run with the
rest of the list on 3 jobs (``JOBS=3 bash dv/scripts/run_top.sh``, reusing one build), against a
top level that includes the protection check of the register block. ``axi_errors_rings``,
``axi_errors_tables``, ``axi_errors_append``, ``axi_errors_tree`` and ``lite_protection`` pass.
``extreme_scores`` failed in that run and was listed as a known issue with the cause seen. It is
no longer listed. The figures above
were not measured again in that run. ``axi_errors_walk``, ``status_order`` and
``reset_mid_units`` failed in that run and pass since the walk stops its increments at a failed
read and the harness accepts rows already moved by a queued ACCEPT.
``axi_errors_free_walk`` and ``axi_errors_accept`` were added when the walk engine began to park
a failed FREE of a READING sequence until its job retires. Against that top level they passed,
and so did ``axi_errors_rings``, ``axi_errors_tables``, ``axi_errors_append``,
``axi_errors_tree``, ``axi_errors_walk``, ``table_fault``, ``wb_twice``, ``wb_walk_merge``,
``free_during_tree``, ``fork_during_cow``, ``serving_step``, ``dr2_free_tree_error``,
``spill_free_abort``, ``review_free_spilled``, ``random_mix``, ``reset_mid_units``,
``slot_number_reuse``, ``status_order``, ``dr5_deferral`` and ``fork_beside_stream`` (on 2 jobs,
reusing one build).
The other cases were not run again. Against the top level before that change,
``axi_errors_free_walk`` failed where the FREE of the READING sequence completed before its TREE.
The scheduler and spill cases are long, because a fair share needs many rounds at 500 cycles of
latency. Their lengths in cycles were: ``sched_fairness`` 689,777 to the end of its measurement, ``sched_few_rows``
597,541, ``sched_short_jobs`` 535,019, ``sched_blocked_rings`` 392,625 and the spill cases
130,000 to 220,000 each. On a machine shared with other builds the harness ran at 500 to 2,000
cycles a second, so ``sched_short_jobs`` and ``sched_few_rows`` took 18 minutes each with five
runs side by side, and ``sched_blocked_rings`` 5.5 minutes with two. ``sched_fairness`` reached the end of its
measurement after 16 minutes beside one other run. A case stops at its first failure, so a
missed fairness target ends the run there, before the drain and the final check.

On the design with spill and fill and the drain mark, ``dr6_many_tenants``, ``spill_axi_error``,
``serving_step``, ``several_tenants``, ``random_mix``, ``reset_mid_traffic``,
``free_during_tree``, ``dr2_free_tree_error``, ``target_read_beats`` (87.1% of the cycles with a
read beat), ``spill_errors``, ``spill_ten_short``, ``spill_free_abort``, ``spill_reset``,
``spill_last_page``, ``tree_prefix_8192`` and ``sched_blocked_rings`` (86.9% with the rings
blocked) pass, and ``sched_start_latency`` fails (see the known issues). ``dr6_many_tenants``
ends at cycle 347,649 and its first TREE at cycle 203,080, against 199,594 and 45,401 without
the drain mark. The case does not read ``SPILL_COUNT``, so the cause of the slower run is not
measured. ``sched_fairness``, ``sched_short_jobs`` and ``sched_few_rows`` have not been run on
that design, and the other top-level cases have not been run again since the scheduler
measurements were added to the harness.

The cases of repeated speculative-decoding rounds, AXI behaviour, the register port and the
format limits were run on 2 jobs with one build of the engine
(``HARNESS=build/dv/top/obj/Vharness JOBS=2 bash dv/scripts/run_top.sh``, the runner of
``make test-top``), each with the seed in its file, together with ``serving_step``,
``lite_protection`` and ``cq_flow_control`` against the changed register driver. All pass. On a
machine shared with other builds each took 25 to 160 seconds.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Completions
     - TREE outputs within 2 ulps
   * - ``spec_cycle_tenants``
     - 90,814
     - 102
     - 99.9992% of 23 TREEs (worst 5.5 ulps)
   * - ``axi_ready_order``
     - 109,526
     - 76
     - 100% of 17 TREEs
   * - ``axi_write_handshakes``
     - 72,172
     - 68
     - 100% of 16 TREEs
   * - ``format_limits``
     - 88,519
     - 67
     - 100% of 7 TREEs
   * - ``lite_under_traffic``
     - 63,446
     - 19
     - 99.9959% of 3 TREEs (worst 4.4 ulps)
   * - ``lite_write_order``
     - 24,301
     - 12
     - 100% of 2 TREEs
   * - ``ring_resize``
     - 49,871
     - 33
     - 100% of 5 TREEs
   * - ``scale_edges``
     - 37,568
     - 16
     - 100% of 7 TREEs

No failure of the engine was found by these cases. Two further runs, not kept as cases, also
passed: a serving step at 3,000 to 5,000 cycles of read latency with whole bursts as they fall
due, and the same step with 90% stalls on R, AR, AW and W and on the register responses.

The ``spill_mix_*`` cases were added later and run on the design as it stands, one or two at a
time from one build, and all ten pass with every output within 2 BF16 ulps. The table gives their
lengths and the spills and fills counted. ``spill_mix_draft_failure`` and ``spill_mix_errors`` have
been rewritten since, and their results are given below with those of the other rewritten cases.
On the shared machine each took 70 to 280 seconds, more than the minute they were written for.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Spills and fills
   * - ``spill_mix_sequences``
     - 122,440
     - 5 and 5, then 17 and 17
   * - ``spill_mix_arrivals``
     - 120,675
     - 16 and 16
   * - ``spill_mix_blocked``
     - 134,871
     - 0 and 0 while the rings were blocked, then 17 and 17
   * - ``spill_mix_errors``
     - 93,930
     - 6 and 5
   * - ``spill_mix_reset``
     - 117,330
     - 10 and 10 after the reset
   * - ``spill_mix_halted``
     - 91,578
     - 8 and 8
   * - ``spill_mix_quantum``
     - 61,767
     - 4 and 4
   * - ``spill_mix_save_moved``
     - 151,776
     - 28 and 28, then 25 and 25 into the moved areas
   * - ``spill_mix_shapes``
     - 113,230
     - 17 and 17

On the design in which a new job takes over a context being spilled, ``review_start_latency``,
``serving_step``, ``weight_zero``, ``spill_last_page``, ``spill_free_abort``,
``review_free_spilled`` and ``spill_ten_short`` pass, and ``sched_start_latency`` (3,344 cycles)
and ``sched_fairness`` (28.3%) fail as listed in the known issues. ``random_mix``,
``sched_blocked_rings`` and ``sched_short_jobs`` were not run on that design.

``sched_few_rows`` was run with the runner of ``make test-top`` on the design of that time (5.5%,
a failure), on the design just before the context takeover (4.5%, a pass with no spill or fill)
and on the design before the fill that the round waits for could pass a pending TREE
(4.5% again, a pass), each from its own build. The current design was also run from a build with an
added trace of the scheduler's events, which is not kept in the repository, and gave the same
figure. The case passes at 3.0% against 5% on the design with spills ahead and stints (5.04%
before, see the Scheduler document).

The cases of the parent array kept from setup, of failed fills, of the TREE abort beside a failed
FREE walk, of unaligned save areas and of jobs that end while spilled were run on 2 jobs from one
Verilator model of the design whose fills still read ``par``, with the harness rebuilt beside it
as it changed (``HARNESS=build/dv/top/obj/Vharness JOBS=2 bash dv/scripts/run_top.sh ...``), each
with the seed in its file. Against the changed harness (one read of ``par``, the draft rows kept beside a
failed FREE walk, statistics bursts cut at 4 KiB boundaries) ``spill_mix_halted``,
``spill_mix_shapes``, ``spill_axi_error``, ``spill_free_abort``, ``dr2_free_tree_error``,
``axi_errors_free_walk`` and ``free_during_tree`` were run again in the same way and pass. The other
cases were not run again. The three ``spill_par_*`` cases, ``review_par_changed_spilled`` and
``review_spill_errors`` failed on that design, because its fills read ``par``. They pass since
fills rebuild the masks from the parent store (see the Scheduler document).

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Cycles
     - Spills and fills
   * - ``free_walk_tree_abort``
     - pass
     - 67,462
     - none
   * - ``spill_fill_errors``
     - pass
     - 163,603
     - 57 and 56
   * - ``spill_mix_save_unaligned``
     - pass
     - 132,822
     - 40 and 40, every tenant spilled 4 to 8 times with statistics
   * - ``spill_mix_ended``
     - pass
     - 103,341
     - 16 and 14
   * - ``spill_mix_free_errors``
     - pass
     - 136,076
     - 44 and 43
   * - ``spill_par_rewritten``, ``spill_par_resident``, ``spill_par_visits``
     - fail
     - 24,632, 36,042 and 25,336
     - stopped at the first fill's read of ``par``
   * - ``review_par_changed_spilled``
     - fail
     - 72,314
     - stopped at a fill's read of ``par``
   * - ``review_spill_errors``
     - fail
     - 123,285
     - tenant 7 ended with AXI_ERROR

Each passing case was also run once from a copy with one expectation made wrong (``USED`` of
127 pages written as 126, ``unfilled`` lowered by one, a tenant with no job added to
``spilled``), and each copy failed at that check. The copies were not kept.

The cases of the scheduler change were run on 2 jobs from one build of the design with spills
ahead, stints, the first-ticket hold and the release bitmap (``STINT`` fixed at 1,536, with no
register yet), each with the seed in its file. The table gives the cases that pass, without
``sched_victim_ends`` and ``spill_fill_abort_free``, which have been rewritten since. The failures
of ``sched_two_newcomers``, ``review_blocked_newcomers`` and ``sched_start_latency`` are in the
known issues. ``sched_settings_backlogged`` and the fairness companions at ``STINT`` 0 were not
run, because that design has no ``STINT`` register.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Spills and fills since the last mark
     - TREE outputs within 2 ulps
   * - ``review_spill_six``
     - 234,602
     - 27 and 27 (model 24 to 42)
     - 99.996%
   * - ``review_par_changed_spilled``
     - 258,113
     - 30 and 30 (model 24 to 42)
     - 99.998%
   * - ``spill_ten_tenants``
     - 306,327
     - 44 and 44 (model 30 to 51)
     - 100%
   * - ``review_takeover_empty_prefix``
     - 328,577
     - 9 and 9
     - 99.998%
   * - ``review_takeover_spill_error``
     - 297,373
     - 6 and 5
     - 99.998%
   * - ``review_takeover_spill_error_rows``
     - 281,645
     - 5 and 4
     - 100%
   * - ``review_takeover_malformed``
     - 315,212
     - 6 and 6
     - 100%
   * - ``review_takeover_rows_up``
     - 306,853
     - 8 and 8
     - 100%
   * - ``review_takeover_rows_down``
     - 323,065
     - 8 and 8
     - 99.997%
   * - ``spill_errors_stint``
     - 291,221
     - 18 and 18 in the second round
     - 100%
   * - ``spill_reset_takeover``
     - 330,539
     - read as 0 after each reset
     - 100%

``sched_victim_ends``, ``spill_fill_abort_free`` and ``spill_mix_draft_failure`` were later
rewritten so that each forces what it tests, with held memory responses and the long visits of
``spill_fill_errors``. Each was run on the design as it stands with ``JOBS=2 bash
dv/scripts/run_top.sh``, with the seed in its file and again with seeds 11, 12 and 13 from copies
that differ only in the seed. The copies were not kept. Every run passes, and the table gives the
figures of each.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Cycles
     - Spills and fills since the last mark
     - TREE outputs within 2 ulps
   * - ``sched_victim_ends``
     - 98
     - 276,945
     - 0 and 0 in each of the four rounds
     - 99.9986%
   * - ``sched_victim_ends``
     - 11
     - 276,485
     - 0 and 0 in each of the four rounds
     - 99.9986%
   * - ``sched_victim_ends``
     - 12
     - 276,903
     - 0 and 0 in each of the four rounds
     - 99.9986%
   * - ``sched_victim_ends``
     - 13
     - 277,176
     - 0 and 0 in each of the four rounds
     - 100%
   * - ``spill_fill_abort_free``
     - 99
     - 122,167
     - 11 and 11
     - 99.994%
   * - ``spill_fill_abort_free``
     - 11
     - 122,125
     - 11 and 11
     - 100%
   * - ``spill_fill_abort_free``
     - 12
     - 122,120
     - 11 and 11
     - 100%
   * - ``spill_fill_abort_free``
     - 13
     - 123,815
     - 12 and 12
     - 100%
   * - ``spill_mix_draft_failure``
     - 89
     - 97,745
     - 1 and 0
     - 100%
   * - ``spill_mix_draft_failure``
     - 11
     - 98,121
     - 2 and 1
     - 100%
   * - ``spill_mix_draft_failure``
     - 12
     - 98,233
     - 2 and 1
     - 100%
   * - ``spill_mix_draft_failure``
     - 13
     - 98,087
     - 2 and 1
     - 100%

The earlier versions took 302,117, 224,535 and 75,704 cycles. The final read of all 4,096 pages
takes about 57,000 of the cycles of ``spill_mix_draft_failure``. With two cases running at a time,
``sched_victim_ends`` took 207 to 338 seconds, ``spill_fill_abort_free`` 87 to 143 and
``spill_mix_draft_failure`` 80 to 129. Four runs have one output element beyond 2 ulps, at 10.6,
4.9 and 226.9 ulps in ``sched_victim_ends`` with seeds 98, 11 and 12 and at 27.1 ulps in
``spill_fill_abort_free`` with seed 99. The three of ``sched_victim_ends`` were traced. Each comes
from a job that had a context of its own before any spill of the case, and every later repeat of
the same job matched it bit for bit. Each is a sum that cancels. In the worst (seed 12, row 29,
column 49) the positive and negative products add to +0.4239 and -0.4239 and leave 2.3e-8, so the
engine's error of 2.6e-8 is under one FP32 ulp of the partial sums, against 2 BF16 ulps of
2.3e-10. A float32 model of the specified arithmetic gives the same three values. The element of
``spill_fill_abort_free`` was not traced.

``spill_mix_errors`` was rewritten in the same way after a new job's first page came to be loaded
at its claim, because it had relied on the round's timing to spill tenant 1 and fill tenant 2. On
the design as it stands the earlier version passes with seeds 84 and 13, but with seeds 11 and 12
no accumulator row of tenant 2's save area is read and only two of the three errors are
injected. The case now gets its spills from the long visits of tenants 2 and 3. It was run on the
design as it stands with ``JOBS=3 COVERAGE=0 bash dv/scripts/run_top.sh``, with the seed in its
file and with seeds 11, 12 and 13 from copies that differ only in the seed. Every run passes with the
accumulator write of tenant 1's first spill and the accumulator read of tenant 2's first fill
failed. A copy with ``unfilled`` lowered to 0 fails at that check.

.. list-table::
   :header-rows: 1

   * - Seed
     - Cycles
     - Spills and fills since the last mark
     - TREE outputs within 2 ulps
   * - 84
     - 129,270
     - 4 and 3
     - 100%
   * - 11
     - 129,337
     - 4 and 3
     - 99.995%
   * - 12
     - 130,459
     - 5 and 4
     - 100%
   * - 13
     - 132,750
     - 4 and 3
     - 99.995%

Three of the runs took 120 to 129 seconds side by side and the fourth 54 seconds alone. The two
elements beyond 2 ulps, at 2.31 and 4.72 ulps with seeds 11 and 13, were not traced.

The fairness cases of ``make perf`` at the default ``STINT`` were run the same way, with
``JOBS=2 HARNESS=build/dv/top/obj/Vharness bash dv/scripts/run_top.sh``. Each measures 400,000
cycles after its warm-up. All four miss the relative target and pass the no-starvation check.
These figures come from an earlier build. Those of the merged design, from a later run of
``bash .ci/run`` with all eight fairness cases, are in the Scheduler document (Choosing STINT and
QUANTUM).

.. list-table::
   :header-rows: 1

   * - Case (``QUANTUM``)
     - Worst relative deviation
     - Worst deviation (points)
     - Array busy (lowest window)
   * - ``sched_fairness`` (256)
     - 82.5% (tenant 8)
     - 2.55
     - 33.5% (31.7%)
   * - ``sched_fairness_stint1536_quantum2`` (512)
     - 66.7% (tenant 12)
     - 3.89
     - 37.7% (36.8%)
   * - ``sched_fairness_stint1536_quantum4`` (1,024)
     - 58.1% (tenant 3)
     - 5.81
     - 47.7% (43.6%)
   * - ``sched_fairness_stint1536_quantum8`` (2,048)
     - 105.2% (tenant 9)
     - 7.50
     - 54.9% (49.4%)

The figures of the page-level model in the case comments come from
``python3 dv/scripts/sched_model.py`` and ``--stint 0``.

Not covered at the ports
~~~~~~~~~~~~~~~~~~~~~~~~

The fairness target, a spill at a job's last page and the assertion that no context is spilled
with tickets in flight (DR-6) are inside the engine and are left to the unit testbenches. The
start latency is seen at the ports through ``ARRAY_CYCLES``: a one-node TREE with an empty prefix
has exactly one array-busy cycle, its first, so the register reads 1 once the job has started. The free-list choice
(block ``i`` from list ``(i + offset) mod 16``) is not visible at the ports.

Unit testbenches of the control units
-------------------------------------

The ring front end, the walk engine, the completion unit, the sequence table and the KV fetch unit
each have a unit testbench in ``dv/unit``, in the same form as the other unit testbenches. Each one
drives its unit at the unit's own ports, predicts every result with a model of its own written from
the Interface specification and the Microarchitecture document, and runs in the simulator from a
four-state and from a random two-state start and in Verilator, on seeds 1 to 3. Run one with ``make
test-ring_fe``, ``make test-fork_cow``, ``make test-cpl``, ``make test-seq_table`` or ``make
test-kv_fetch``. The testbenches use the ports as they are on ``main`` and check no internal signal,
so a change inside a unit does not break their checks. The KV fetch testbench reads the full flags
of the unit's two queues, only to count that its phases filled them.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Testbench
     - What it checks
   * - ``ring_fe``
     - ``yr_ring_fe`` with ``yr_ring_fetch``. Four tenants fill 16-entry rings with mostly
       well-formed commands on their own sequences, and about one descriptor in twelve carries a
       format fault. The testbench plays the descriptor reads, the sequence table and the three
       executing units. Every command must be acted on in ring order, and each action (dispatch
       to the right unit, or a completion with its status and length) must match the decode
       checks of the Interface specification applied in their order to the table as it stood in
       the cycle of the decision. Dispatched fields, the lock update and the FORK child update
       are compared with the descriptor. The completion rings of tenants 0 and 1 have room for
       one and three commands. The commands that have left the front end and not yet retired
       must never exceed that room, and ring 0 must be filled at least once.
   * - ``fork_cow``
     - ``yr_fork_cow`` with ``yr_count_share``. FORK and FREE walks over tables of 0 to 32,768
       tokens, with about 30% of the lines held only in the cache (and stale in memory), random
       stalls on every port, planted read errors (from a random line of the table on, so that a
       FORK has counted the lines before it), write errors and counts at 255, FREE of READING
       sequences whose job retires later, and two single-lane clients counting their own pages on
       lanes 0 and 1. The testbench plays memory, the cache probes and the page allocator lanes. It
       checks child tables line by line, every page count whenever nothing is in flight, the table
       updates, completions and slot releases, that all 128 lines are invalidated and write-backs
       are done before a FREE releases its sequence, and that a FREE of a READING sequence
       completes only after its job, also when its walk read fails (a third of those walks fail,
       and a run with none fails). Every lane request must stay offered, unchanged, until it is
       taken. While a FORK that will overflow runs, the lanes refuse three cycles in four, so that
       increments are still offered when the overflow returns. Until that has happened, a count at
       255 is planted only in tables of more than two groups of four pages, and one is made when
       none is live. A run in which no increment is taken after an overflow fails. About one
       command in twelve walks an empty sequence, made as SEQ_NEW leaves it, and the child update
       of such a FORK, or the first probe of such a FREE of a sequence that is not READING, must
       come in exactly the cycle that the Page sharing section of the Microarchitecture document
       gives. A run that times no such walk fails.
   * - ``cpl``
     - ``yr_cpl``. Four sources deliver 4,500 outcomes over three phases with new ring sizes (2
       to 32 entries), bases and MSI settings. Write responses return out of order after random
       delays, 4% with an error. The testbench checks every completion and MSI write byte by
       byte under its strobes, the phase flag, ``CQ_TAIL`` in issue order, the retire, written
       and error pulses.
   * - ``seq_table``
     - ``yr_seq_table`` with its block-table cache left idle. Four update ports and one lookup
       a cycle on 64 sequences, each port owning its own sequences. The flop views are checked
       every cycle, and every lookup answer against the flops of the answer cycle and the fields
       of the lookup cycle. Updates marked ``unless_draining`` are dropped on a DRAINING
       sequence.
   * - ``kv_fetch``
     - ``yr_kv_fetch`` with the read path, against the AXI memory model of ``dv/common``. Prefix
       and tree pages of 1 to 16 tokens, table answers with ``err``, owner reads answered with
       another tenant, random stalls on every port, a count port that refuses for stretches of
       up to 120 cycles, tickets held back for up to 1,500 cycles, the five other read clients
       and a toggling ``hold_i``. The testbench plays the block-table cache and the count port.
       Its model resolves each page and checks every table request and owner read, every
       refusal with its context and status, every ticket, the stream's ARs in order with address
       and length, and every word of the stream and of the other clients against memory, in
       pair order with ``err`` and ``word_is_v_o``. Every request must stay offered, unchanged,
       until it is taken. One phase resets the unit in mid-traffic and offers a page in the
       first cycle after reset. The stream's tag limit under ``hold_i`` is left to the read path
       testbench.

A command that fails at decode does not wait for a command in flight on its sequence, so its
completion may report the length read by its lookup a few cycles before that command finished.
The front end testbench therefore also accepts the length from before a change made within the
last 12 cycles, and counts how often it did.

These testbenches leave out the following, which only the top-level suite covers: descriptor
fetch errors, halts and ``CLEAR_HALT``, completion rings whose head and tail differ, ring
resizing, sequences with the table-fault flag and ``tree_pending_o`` in the front end; completion
rings that fill up and ring-size changes with entries in flight in the completion unit; and every
port of the sequence table's cache, which has its own testbench.

Planted faults
--------------

Whether these testbenches and the others notice a wrong line of RTL is measured with planted
faults, as the Mutation testing document describes. ``make test`` runs every planted fault
against its test.
The table has 79 rows (M01 to M80, without M50). Two are waived (M25 and M45), one is proved
equivalent (M34), and ``dv/mutants/known_survivors.txt`` lists none. In the last run of
``bash .ci/run`` the other 76 were killed.
Whether a spill or fill starts on a context with tickets in flight (DR-6) is not visible at the
ports. The scheduler's assertion covers it. ``spill_last_page`` shows only that outputs, counts
and counters stay right when a tenant becomes owed service near the victim's last page, not
whether the engine finalized or spilled it. A job that fails while spilled (a draft-row write
that fails before the job is filled again) is not arranged by any case, because the scratch pages
are chosen by the engine. The free-list choice (block ``i`` from list ``(i + offset) mod 16``) is
not visible at the ports.

Formal proofs
-------------

The unit properties below are proved with SymbiYosys. Each proof reads the RTL of one unit with
Yosys's ``read_slang`` front end, together with a wrapper in ``formal/<unit>/``. The wrapper holds
reset in the first cycle, constrains the unit's inputs to what its neighbours may do, keeps shadow
state (counts of issued, delivered and retired items, and one beat, entry or chunk chosen freely
by the solver and followed through the unit) and states each property as an immediate assertion.
Yosys takes only immediate assertions or a clocked ``assert property`` of one expression, so every
property is written a second time as a concurrent assertion in the unit, which runs in the
simulator and in Verilator in ``make test``. The wrappers also assert helper invariants that tie
the shadow state to the unit's registers, so that k-induction closes.

You run the proofs with::

   make formal

It runs every ``formal/*/*.sby`` file, four at a time (``FORMAL_JOBS``), each under a wall-clock
limit of 520 s (``FORMAL_LIMIT``, with SymbiYosys's own limit at 500 s), and prints one line per proof with PASS or FAIL, its kind and
its run time. A counterexample, an undecided induction, an error or a time-out is a FAIL, and any
FAIL makes the target exit with 1. The logs and traces are placed in ``build/formal/<proof>/``.

An unbounded proof uses k-induction (``mode prove`` with the ``smtbmc`` engine). A bounded proof
(``mode bmc``) states its depth in its ``.sby`` file and only shows that no counterexample exists
within that many cycles from reset.

Sizes
~~~~~

A proof that needs smaller sizes lists them in a ``[sizes]`` section of its ``.sby`` file.
``formal/run.py`` then writes a copy of ``yr_pkg`` with those constants into the build folder and
compiles it in place of the package. The product's package is not changed, and every unit reads
its sizes from the package, so the proved logic is the product's logic at the smaller size. Module
parameters (the number of sources of ``yr_cpl`` and ``yr_kv_write_move``, the queue depth of
the mover, and the two clients of ``yr_bt_cache``, of which the proof drives one) are set by the
wrapper. Wrappers also tie off payload bits that a unit only passes
through (AXI data above one bit, address bits above 4 KiB, write cookies, access attributes).

The ``sched_own`` proof reads its own versions of the scheduler's loader and spill engine from
``formal/sched_own/``. They have the ports of ``yr_sched_load`` and ``yr_sched_spill`` and leave
every output undriven, which the proof takes as a free value in every cycle, so the proof holds
for any behaviour of those two units, except that the spill engine is busy only from a start that
the queue gives it to its end, ends only while busy, and is idle in the cycle after its end. A
change to the ports of either unit must be copied there.

No proof shows that the scheduler cannot deadlock when spills ahead, fills and two or more
takeovers of queued contexts meet. A liveness proof of ``yr_sched`` with its loader and spill
engine did not fit in the time given to this change. That case is covered by simulation: the
scheduler testbench's phases of three and four new tenants queued behind a spill, one with a
queued victim that aborts, run beside spills ahead and fills, and the random spill phases, all
under its progress check (no job changes state and no page is loaded for 12,000 cycles fails the
run), and the top-level cases ``sched_two_newcomers`` and ``sched_fill_newcomer``. The bound on how
long a context can hold rows for its spill (``a_hold_bound`` of ``yr_sched_ctx``) is checked only
in simulation.

Proved properties
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Property
     - Kind
     - Sizes
   * - ``axi_wr``
     - ``yr_axi_wr``
     - W never stalls inside a burst. No AW crosses 4 KiB. At most 8 writes are outstanding
       from grant to B, and no AW names a tag whose B is still due.
     - unbounded
     - full size (6 clients, 8 tags)
   * - ``rd_path``
     - ``yr_rd_path``
     - Each client's words are delivered in issue order, the stream's K and V bursts in pair
       order. A freely chosen beat of a chosen burst arrives exactly once, at its position, and
       no other word carries it. The last word of a burst has the burst's length. No grant or AR
       uses a tag whose burst is still in flight or undelivered.
     - bounded, depth 14
     - 4 tags, 2 clients, 8-bit beats, 32-bit words, 64 words
   * - ``tree_mask``
     - ``yr_tree_mask``
     - For a tree well formed up to the current node, the bitmap equals the set reached by
       following parent links. Every row kept for later nodes is right. The verdict is
       ``MALFORMED_TREE`` exactly when some node of the tree has a bad parent.
     - unbounded
     - 8 nodes
   * - ``cpl``
     - ``yr_cpl``
     - Each ring's entries are written at consecutive positions with the right phase. The
       published tail counts the retired entries, and an entry is published only after its
       write response.
     - unbounded
     - 2 tenants, 8-entry rings, 2 sources
   * - ``ring_fe``
     - ``yr_ring_fe``
     - The entries used in a completion ring plus the commands in flight never exceed the
       ring's room, and a picked command keeps its room until it is consumed. The proof lets
       software free only published entries. Software that takes an entry by its phase bit can
       free it before its write response moves the published tail, so the concurrent assertion in
       the unit also accepts a head that runs ahead of that tail by up to the commands in flight,
       for which the proof gives nothing
     - unbounded
     - 2 tenants, 8-entry rings, 16 sequences, 4 table slots
   * - ``kv_move``
     - ``yr_kv_write_move``
     - A chunk's write burst is requested only after every word of that chunk and of every
       earlier chunk has arrived, and it has the chunk's length.
     - unbounded
     - 2 sources, queue of 4 chunks
   * - ``page_quota``
     - ``yr_page_alloc_quota``
     - Each tenant's charge equals its unused reserve plus its taken and deferred pages, no
       grant takes a tenant past its limit, and no charge counter wraps.
     - unbounded
     - 4 tenants, 5-bit page counts
   * - ``page_list``
     - ``yr_page_alloc_list``
     - No page is handed out, from the linked list or the fresh range, while it is taken. The
       pages in the free list, the deferred lists and the release queue plus the taken pages
       always equal the pages handed out from the fresh range, and no length wraps. A freely
       chosen page is always in exactly one place (not yet handed out, taken, queued, at a
       followed position of the free list or of one tenant's deferred list), and it is handed
       out from the head exactly when it reaches the front of the free list.
     - bounded, depth 12
     - 2 tenants, 8 pages per list
   * - ``bt_wb``
     - ``yr_bt_cache_wb``
     - A line loaded into a freely chosen buffer entry stays there, unchanged, as the newest
       copy of its line and the only entry of that line, until a B without error or a drop by
       the cache. A search for the line finds that entry, and its write-back request and beat
       carry the line's address and data. A line whose write failed therefore stays buffered.
     - unbounded
     - 4 entries, 16 sequences
   * - ``page_alloc``
     - ``yr_page_alloc`` with its count, take, list and charge units
     - No page is taken while it is held, and every page released is held by the tenant that
       owns it and has a count of 0, so no page is freed twice. The pages in each list's free
       list, deferred lists and release queue plus the pages taken from it equal the pages its
       fresh range has handed out. Every increment and decrement leaves the count, owner,
       overflow and release flag that the counting rule gives, so no count wraps. Each page
       freed by a lane reaches its list.
     - bounded, depth 18
     - 4 tenants, 2 lists of 2 pages, 3-bit counts, 1 update lane and the debug port
   * - ``page_charge``
     - ``yr_page_alloc`` with its count, take, list and charge units
     - Each tenant's charge equals its unused reserve plus its held pages, its deferred pages and
       the pages freed in the cycle before, and no charge exceeds the tenant's limit. Its
       deferred count equals the pages that wait for it in the deferred lists and release
       queues, plus the deferred pages freed in the cycle before.
     - bounded, depth 18
     - as ``page_alloc``
   * - ``bt_cache``
     - ``yr_bt_cache`` with its tags and write-back buffer
     - A freely chosen line, with the entries the client has written, is always in the cache, in
       the newest copy in the write-back buffer or in memory, until a probe invalidates it. While
       the line is cached, its RAM word holds those entries, and a clean line is also held by the
       buffer's newest copy or by memory. A read of the line returns the written entry.
     - bounded, depth 32
     - 2 buffer entries, 4 sequences, 2 sets of 2 ways, 2 entries per line, 1 client
   * - ``sched_own``
     - ``yr_sched`` with ``yr_sched_job``, ``yr_sched_ctx`` and ``yr_sched_issue``
     - A busy context is held by exactly one job, the context's recorded owner, and a free context
       by none. A context's owner and busy flag change only by a claim, and the busy flag falls
       only when the holder retires or ends its spill. A claim of a busy context is a new job's
       takeover of a context that was given up and whose owner is in its spill. Every entry of
       the spill queue belongs to a victim in its spill, no two entries and not the running spill
       share a victim, and a queued context not yet taken over is still held by its victim. No spill
       starts, no context is claimed for a setup or a fill, and no finalize is requested or open
       while its context has a ticket in flight. Tickets are held only by a streaming or draining
       job, or by a new job whose first page was loaded at its claim, from its setup until its
       stream starts or, after a failed setup or reservation, until it asks to unlock its
       sequence. A job that unlocks or retires holds a context with no ticket in flight and no
       primed page.
     - unbounded
     - 16 tenants, 4 contexts, 16 sequences, 2-bit weights, 4-bit ``QUANTUM`` and ``STINT``,
       loader and spill engine free
   * - ``sched_round``
     - ``yr_sched_issue``
     - While a tenant stays ready, the other tenants start at most 2 (N - 1) visits before it is
       picked again (N tenants, at most one regular visit and one jump each). The tenant's deficit
       stays above
       -(``STINT`` + 512), and it is credited at most ceil((``STINT`` + 512) / (``WEIGHT`` x
       ``QUANTUM``)) regular visits before its next page is loaded.
     - unbounded
     - 16 tenants, 2-bit weights, 6-bit ``QUANTUM``, 8-bit ``STINT``

The proofs rest on these input constraints, each of which the neighbouring unit keeps and most of
which the unit checks with its own assertions: requests hold their payload until taken, clients
offer their write beats once granted, bursts are beat aligned and stay within 4 KiB, the memory
returns a burst's beats in order with ``RLAST`` on the last and answers only open tags, ring sizes
are powers of two and do not change, retires come only for commands in flight, the host moves the
head of a completion ring only up to its tail, the read path returns a client's words in issue
order, and the page allocator's other parts take pages only against a reservation and free only
taken pages. The free list proof also assumes that a page is released only while taken and only
into a queue with room, that a take waits for a ready list and never meets a splice, that a splice
follows its announcement by one cycle, and that the pool holds no more pages than the lists can
name.

The write-back buffer proof assumes that the cache takes only a free entry and only for a line
with no copy left in the buffer, loads the data one cycle after the tag, drops only the newest
copy, and that the write port answers each write once, after its beat.

The page allocator proofs assume that a count update names a page that is taken and whose count
covers every decrement in flight, an increment counting as one more, and that requests hold
until they are accepted. The ``page_charge`` proof also assumes that a take spends a reservation
and that a release returns only unused reserve, as ``page_quota`` does. The take path does not
read the charges, so ``page_alloc`` leaves takes unconstrained and reaches its first release at
step 9. The reference count is followed in the wrapper and compared where the count unit applies
an update. A read is not compared, because it may race a take or a release of its page. With
``COUNT_W`` set to 3, ``COUNT_MAX`` becomes 7, because the package gives it as a constant that
is cut to that width.

The cache proof follows one line from reset, with memory holding an arbitrary value at its
address. It assumes that each sequence has its own table slot, that ``no_fill`` is set for the
chosen line only before its first write, that a fill answers its own request once with one beat
and returns memory's value for that address, and that the write port answers each write once,
after its beat. Memory takes a write-back's data at its B without error. Only written entries
are compared, because ``no_fill`` leaves the others undefined. The check pauses in the cycle in
which an eviction's data or an install's RAM write is still on its way.
Before ABC reads the cache model, the undefined bits of its out-of-range part selects are
replaced with free values, which the AIGER writer needs and which only widens what the solver
may choose.

The ``sched_own`` proof leaves every input of ``yr_sched`` free except two: the arrays and the KV
fetch unit report a page's outcome only for a context with a ticket in flight, and the finalize
unit completes only a finalize it was given. Dispatches, locks, scratch events, ``tree_pending_i``
and every handshake are free, and so are all outputs of the loader and the spill engine.

A tenant is ready when its job has a context that is streaming and neither stopped nor marked to
drain. The ``sched_round`` proof keeps ``WEIGHT``, ``QUANTUM`` and ``STINT`` fixed after reset
with every weight and ``QUANTUM`` above 0, and constrains the inputs of ``yr_sched_issue`` to what
the job table and the arrays do: a tenant with an active context or owed service is backlogged, a
stream starts only on an idle context, for a tenant with no other active context and outside that
tenant's own visit, with 1 to 16 tokens on its last pages, a context is parked only when drained
and not visited, page outcomes name contexts with tickets, and a fill names a tenant with no
active context that is neither visited nor interrupted. The ``sched_own`` proof shows that a
visited tenant's job is never starting a stream. The issue unit keeps the round's place across a
jump, so the proof needs no assumption about the pick after a jump, and the concurrent assertion
checks every window.

A new job's first page, loaded at its claim and charged outside the visits, is part of the
proof. The wrapper leaves ``start_prime_i``, ``start_keep_i`` and ``prime_ok_i`` free and follows
each context from its prime start for as long as ``prime_ok_i`` stays high, which is how long the
job table keeps the job in setup. It constrains the starts as the job table and the claim logic
make them:

* A start that keeps the cursor is never a prime start. It names a context that was primed for
  the same tenant and has kept ``prime_ok_i`` high since, including the cycle of the start.
* Every other start, the prime start included, finds its context without tickets and not
  primed, and every start of a tenant goes to the one context that its job holds.

``sched_own`` proves the first rule in the whole scheduler (``start_kept``, together with the
property that a primed job in setup keeps its context's ``prime_ok_i`` high). The second rests on
other properties of ``sched_own``: a claim finds its context without tickets and inactive
(``claim_drained``), a primed context belongs to a job in setup or in its unlock, and a start
names the context that ``ctx_q`` holds for its tenant, which has one owner. The second rule was
also written as assertions of ``sched_own``. They held in its base case, but its induction at
depth 6 failed on them, and the one helper invariant tried did not close it, so they are not
part of the proof. ``prime_ok_i`` is otherwise free, because a drop only cancels a page not yet
loaded.

The primed page goes out only while its tenant's deficit is not negative, so it lowers the
deficit by at most one page (256). A stint that starts after it can still charge ``STINT`` and
one page more, so the floor is -(``STINT`` + 512), as in the unit's ``a_deficit_floor``. A cover
run of the wrapper reaches a deficit below -(``STINT`` + 256) in 12 steps: a new job's primed
page is charged at a deficit of 0, and the tenant's jump then starts a stint and loads a full
page. The helper invariants of the stint allow for that page, so the stint and resume sums and
the deficit of a filled tenant that waits to resume are at least -256 instead of positive.

The ``sched_own`` proof assumes that the KV write path reports a job's draft rows written at most
once, and only after its reservation was accepted. The loader and spill engine outputs are driven
by free values before the design is flattened, because left undriven they were folded to
constants, which let a job step from setup straight to retirement in an earlier version of the
proof. The proofs' front end defines ``SYNTHESIS``, so the units' own concurrent assertions are
not part of any proof, and each proof states its properties in its wrapper.

The ACCEPT argument of the KV write document combines the ``kv_move`` property with the rule that
rows move down in ascending order, which is a property of the command context and is not proved
here.

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Assertions
     - Testbench
   * - ``yr_axi_wr``
     - ``w_no_stall_in_burst_a``, ``aw_in_4k_a``, ``writes_outstanding_a``,
       ``aw_tag_not_open_a``
     - ``make test-axi_wr``
   * - ``yr_rd_path``
     - ``a_word_of_issued_burst``, ``a_burst_beats_in_order``, ``a_ar_tag_not_open``
     - ``make test-rd_path``
   * - ``yr_tree_mask``
     - ``a_bitmap_is_closure``, ``a_malformed_refused``
     - ``make test-sched`` and the top-level cases
   * - ``yr_cpl``
     - ``a_entry_in_ring_order``, ``a_tail_in_ring_order``, ``a_published_after_write``
     - ``make test-cpl``
   * - ``yr_ring_fe``
     - ``a_consume_within_room``
     - ``make test-ring_fe``
   * - ``yr_kv_write_move``
     - ``a_write_after_read``
     - ``make test-kv_write``
   * - ``yr_page_alloc_list``
     - ``held_over_fresh_a``, ``fresh_over_a``, ``pop_queued_a``
     - ``make test-page_alloc``
   * - ``yr_bt_cache_wb``
     - ``a_line_kept``, ``a_line_found``
     - ``make test-bt_cache``
   * - ``yr_page_alloc``
     - ``a_take_held``, ``a_release_held``, ``a_release_per_list``, ``a_pages_conserved``,
       ``a_over_limit``, ``a_count_wraps``
     - ``make test-page_alloc``
   * - ``yr_bt_cache``
     - ``a_dirty_evicted``, ``a_drop_by_invalidate``, ``a_stuck_victim_dirty``
     - ``make test-bt_cache``
   * - ``yr_sched``
     - ``a_ctx_one_owner``, ``a_ctx_two_owners``, ``a_ctx_owned``, ``a_ctx_freed_by_holder``,
       ``a_owner_by_claim``, ``a_busy_by_claim``, ``a_claim_takeover``, ``a_fin_open_drained``
     - ``make test-sched``
   * - ``yr_sched_ctx``
     - ``a_spill_drained``, ``a_claim_drained``
     - ``make test-sched``
   * - ``yr_sched_job``
     - ``a_fin_drained``, ``a_state_holds_ctx``, ``a_state_no_ctx``, ``a_fin_state_issued``
     - ``make test-sched``
   * - ``yr_sched_issue``
     - ``a_turn_bound``, ``a_deficit_floor``, ``a_credit_bound``, ``a_load_own_context``
     - ``make test-sched``

The free list does not know which pages are taken, so its assertions check a weaker form of the
proved properties. The pages held in its lists and release queue never exceed the pages handed
out from the fresh range, the fresh range never passes the list's pages, and the head is never
taken while the same page waits in the release queue. The proof states the full form in its
wrapper, where the taken pages are followed.

The page allocator marks each page it takes and clears the mark at the release, with the owner
beside it. The marks are not reset, so only those of pages below their list's fresh counter are
read. Its assertions check the take, release and conservation properties in full. The counting
rule needs the references that the clients hold, so ``a_count_wraps`` checks only that an
overflow leaves the count at its maximum and a release at 0. ``a_over_limit`` checks a charge
that grows only once the tenant's limit has stayed unchanged for seven cycles, because a grant
uses the limit of six cycles before.

The cache's assertions check how a line leaves it: a valid dirty line is replaced only by an
eviction into the write-back buffer, a line is dropped only by an invalidating probe, and an
install that gives up on a victim whose tenant's buffer entry is busy leaves that victim valid
and dirty. The data of the line is compared in the proof only, because it needs the memory
model of the wrapper.

The scheduler's assertions check every tenant at once, where the ``sched_round`` proof follows
one tenant chosen freely. Because the testbench changes ``WEIGHT`` and ``STINT`` between phases,
the deficit floor and the credit bound use the largest ``STINT`` seen since reset and the smallest
credit of the tenant since its last page. A fill that meets the tenant's interrupted visit
suspends both checks of that tenant until its deficit is positive again (see the Known issues
document).

The write-back buffer's assertions check that an unwritten line is kept and found. The address
and data of its write-back are checked in the proof's wrapper only, because the buffer forms both
directly from the entry.

Results
~~~~~~~

The figures below are from one run of ``make formal`` with four jobs on a machine of eight cores
that other builds were also using. The whole target took 4 minutes 48 seconds. A second run from
an empty ``build/formal`` on a less loaded machine passed all seven in 2 minutes 34 seconds, the
longest proof being ``kv_move`` at 153 s. Run alone, the
``axi_wr`` proof took 46 s, so the times can grow more than sixfold with the load, and the limit
leaves room for that.

With the ``page_list`` and ``bt_wb`` proofs added, one run of ``make formal`` with a single job
(``FORMAL_JOBS=1``) passed all nine in 131 s, and the times of the two new proofs in the table
are from that run. A second run with two jobs passed all nine in 115 s. The ``page_list`` proof
stops at depth 12 because the solver took more than seven minutes for step 13. An unbounded
attempt with ABC ``pdr`` proved none of its assertions within 500 s.

With the ``page_alloc``, ``page_charge`` and ``bt_cache`` proofs added, one run of ``make formal``
with two jobs passed all twelve in 436 s, on the machine of eight cores at a load average of
about 18 from other builds. The times of the three new proofs in the table are from that run.
Run alone earlier, with fewer other builds on the machine, ``page_charge`` took 48 s and
``bt_cache`` 71 s. Each further step roughly doubles the solver's time, which set the depths.

The two scheduler proofs were written beside those three. One run of ``make formal`` with two
jobs (``FORMAL_JOBS=2``) on a tree with the scheduler proofs and without those three passed all
eleven proofs in 231 s. At the full widths of ``WEIGHT``, ``QUANTUM`` and ``STINT``, ``sched_round``
did not finish within 420 s. With 4 tenants and Yices in place of Bitwuzla it did not finish
within 500 s, and ABC ``pdr`` on the visit count alone had not finished after 7 minutes. Without
the assumption on the pick after a jump, ABC ``bmc3`` found a trace of 44 steps in which tenant 1
of 4 stayed ready while the other tenants started 10 visits. The issue unit now keeps the round's
place across a jump, and both scheduler proofs were repaired for it and for the first page loaded
at a claim. Once ``sched_round`` left that page free, the two proofs were run again with
``python3 formal/run.py``, two jobs and those two proofs alone, and the table gives the times of
that run.

The times in the table come from the runs named above. In the last run of ``bash .ci/run`` from a
clean clone, ``make formal`` with eight jobs passed all fourteen proofs in 99 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Kind
     - Engine
     - Time
   * - ``axi_wr``
     - PASS
     - unbounded, k-induction of depth 10
     - smtbmc, Yices
     - 288 s
   * - ``cpl``
     - PASS
     - unbounded, k-induction of depth 4
     - smtbmc, Bitwuzla
     - 40 s
   * - ``kv_move``
     - PASS
     - unbounded, k-induction of depth 2
     - smtbmc, Bitwuzla
     - 284 s
   * - ``page_quota``
     - PASS
     - unbounded, k-induction of depth 3
     - smtbmc, Bitwuzla
     - 198 s
   * - ``rd_path``
     - PASS
     - bounded, depth 14
     - ABC ``bmc3``
     - 68 s
   * - ``ring_fe``
     - PASS
     - unbounded, k-induction of depth 6
     - smtbmc, Bitwuzla
     - 13 s
   * - ``tree_mask``
     - PASS
     - unbounded, k-induction of depth 12
     - smtbmc, Yices
     - 78 s
   * - ``page_list``
     - PASS
     - bounded, depth 12
     - ABC ``bmc3``
     - 8 s
   * - ``bt_wb``
     - PASS
     - unbounded, k-induction of depth 10
     - smtbmc, Bitwuzla
     - 18 s
   * - ``page_alloc``
     - PASS
     - bounded, depth 18
     - ABC ``bmc3``
     - 75 s
   * - ``page_charge``
     - PASS
     - bounded, depth 18
     - ABC ``bmc3``
     - 47 s
   * - ``bt_cache``
     - PASS
     - bounded, depth 32
     - ABC ``bmc3``
     - 146 s
   * - ``sched_own``
     - PASS
     - unbounded, k-induction of depth 6
     - smtbmc, Bitwuzla
     - 144 s
   * - ``sched_round``
     - PASS
     - unbounded, k-induction of depth 3
     - smtbmc, Bitwuzla
     - 117 s

Every proof was also run once against a planted fault in a copy of the tree, to see that it can
fail. Each fault made its proof fail. Where the induction failed, the base case had found no
counterexample within its depth, and the proof ended as FAIL because it was undecided.

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
     - Outcome
   * - ``axi_wr``
     - W input held off two beats before the end of every burst
     - counterexample at step 7 (``w_never_stalls_in_burst``)
   * - ``cpl``
     - an entry published without waiting for its write response
     - induction fails
   * - ``kv_move``
     - a write burst started one word early
     - induction fails
   * - ``page_quota``
     - a grant allowed one page past the limit
     - induction fails
   * - ``rd_path``
     - tag 1 granted even while busy
     - counterexample at step 5 (``tag_not_reused``)
   * - ``ring_fe``
     - room check of ``>=`` in place of ``>``
     - induction fails
   * - ``tree_mask``
     - a parent equal to its own node accepted
     - counterexample at step 5 (``malformed_refused``)
   * - ``page_list``
     - a splice that leaves the tenant's deferred length in place
     - counterexample at step 7 (``pages_conserved``)
   * - ``bt_wb``
     - an entry freed by a B with an error
     - counterexample at step 9 (``line_kept``)
   * - ``page_alloc``
     - an increment at the largest count that adds one instead of reporting an overflow
     - counterexample at step 14 (``count_exact``)
   * - ``page_charge``
     - deferred frees reported to the charges as plain frees
     - counterexample at step 16 (``deferred_exact``)
   * - ``bt_cache``
     - a dirty victim replaced without being evicted into the write-back buffer
     - counterexample at step 25 (``line_below``)
   * - ``sched_own``
     - a spill started without the check that its context has no ticket in flight
     - induction fails (``spill_drained``)
   * - ``sched_round``
     - a jump that leaves its tenant newly backlogged
     - induction fails
   * - ``sched_round``
     - a stint that does not count the cost it charges
     - induction fails (``stint_sum``)
   * - ``sched_round``
     - a new job's first page loaded at its claim without the debt test
     - induction fails (``prime_paid``)

Not proved
~~~~~~~~~~

These properties are proved only within a bound, or not at all, and beyond that only their unit
and top-level testbenches check them:

* Page allocator: the properties of the allocator as a whole (``page_alloc`` and
  ``page_charge``) hold only for 18 cycles from reset. The first release comes at step 9 and the
  first page taken back from the free list at step 11, so only a few cycles of reuse are
  covered. ABC ``pdr`` ran 15 minutes on each of the two proofs without a result. The free
  list alone (``page_list``) is bounded to 12 cycles.
* Scheduler: the ``sched_own`` proof leaves the loader and the spill engine free, so it says
  nothing of their own rules, such as the spill reading only the victim's rows or a fill writing
  only what a spill saved. The service bound is proved on ``yr_sched_issue`` alone with its
  inputs constrained, not on the whole scheduler, and only while no interrupted tenant is filled.
  The bound counts visits and credits, not cycles, because the time a visit takes depends on the
  page latency and the loader.
* Block-table cache: ``bt_cache`` holds only for 32 cycles from reset. No trace of that length
  writes the chosen line, evicts it and has its write-back answered (a check for such a state
  found none within 31 cycles), so the step from the buffer to memory is covered by the
  unbounded ``bt_wb`` proof and not by this one. ABC ``pdr`` ran seven minutes on the cache
  proof without a result.
* The ``rd_path`` proof is bounded to 14 cycles from reset, which covers a few short bursts of
  each client but not the stream's longer bursts or a full buffer. k-induction did not close
  within the time limit without many more helper invariants, and deeper bounds took several
  minutes.

Coverage
--------

Every Verilator run of ``make test`` counts line and branch coverage and the cover points below.
The unit testbenches and the top-level harness are built with ``--coverage-line`` and
``--coverage-user``, and each run writes its own file (``build/unit/<unit>/coverage_<seed>.dat``
and ``build/dv/top/run/<case>/coverage.dat``), also when the run fails. ``make coverage`` runs no
simulation. It merges those files with ``verilator_coverage`` and prints the figures, so CI runs
the suite once. It fails when a file of any case or seed is missing, when lines or branches are
below 90%, or when a cover point is missed without a reason in
``dv/tests/coverage_exclusions.txt``. The full report, with the points not hit, is placed in
``build/coverage/report.txt``.

.. code-block:: sh

   make test       # writes the coverage files
   make coverage   # merges them and judges the figures

Set ``COVERAGE=0`` to build without coverage, as the planted-fault runs do. Coverage is counted
in Verilator only, because the simulator counts none.

The figures count Verilator's coverage points in the shipped RTL, every file under ``rtl/`` except
the macro models in ``rtl/macros``, which do not ship. A line point is a block of statements that
run together, and a branch point is one arm of an ``if``, a ``case`` item or a ``?:``. A point of
a module with several instances counts as hit when any instance hit it.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Measured
     - Make target
   * - Lines
     - at least 90%
     - 99.18% (1,565 of 1,578 points)
     - ``make coverage``
   * - Branches
     - at least 90%
     - 99.40% (1,996 of 2,008 points)
     - ``make coverage``
   * - Cover points
     - every point hit or listed
     - every point hit or listed with its reason in ``dv/tests/coverage_exclusions.txt``
     - ``make coverage``

The figures come from ``make coverage`` in the last run of ``bash .ci/run``, over the three seeds
of every unit testbench and the 132 top-level cases. Cover points: 76 of 79 hit, and the other
three listed. The engine
build of the top-level cases leaves the floating-point primitives (``rtl/fp``), the adder trees
and the lanes of the two arrays out of its coverage (``dv/top/coverage.vlt``), because they run
in every cycle and made each case about three times slower. Their points are counted in the
``fp_*`` and ``datapath`` unit testbenches, which build them with coverage, so no point of the
shipped RTL leaves the figures.

The same build also leaves out the packages (``rtl/pkg`` and ``yr_ram_pkg``) and the macro
models. A case's coverage file never held a point of a package, and the report skips the macro
models, yet the package functions that are inlined into every lane kept their counters. Without
them a case's coverage file loses only the points of the macro models, every other point keeping
its count, and the model runs about 1.35 times faster over the whole of ``sched_fairness``.

Exclusions
~~~~~~~~~~

The exclusions and the missed cover points are listed with their reasons in
``dv/tests/coverage_exclusions.txt``:

.. literalinclude:: ../dv/tests/coverage_exclusions.txt
   :language: text

Cover points
~~~~~~~~~~~~

The cover points are written as ``cover property`` statements in ``dv/top/cover``. Each file
holds a small module that is bound into the unit it watches, so the design is not changed. The
names below are the cover labels that the report prints.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover points
     - Event
   * - ``c_<opcode>_<status>``
     - A completion of each opcode with each status that the Checks at decode section of the
       Interface specification allows, as the completion unit takes it (29 points)
   * - ``c_read_error_<client>``
     - A read word with an error response delivered to each of the six read clients
   * - ``c_write_error_<client>``
     - A failed write response to each of the six write clients
   * - ``c_count_255``, ``c_count_overflow``
     - A page count raised to 255, and an increment refused at 255
   * - ``c_reserve_grant``, ``c_limit_refused``, ``c_pool_empty``, ``c_pool_held_for_reserves``
     - A reservation within the tenant's ``RESERVE``, a refusal at ``LIMIT``, and POOL_EMPTY, also
       while free pages are held for other tenants' reserves
   * - ``c_completion_ring_full``
     - A command held at the head of its ring because its completion ring is full
   * - ``c_write_back_full``, ``c_write_back_all_failed``
     - No free entry in the write-back buffer, and every entry holding a failed line
   * - ``c_cow_append``, ``c_cow_tree``, ``c_cow_accept``
     - A copy-on-write of a shared page by APPEND, by a TREE's draft rows and by ACCEPT
   * - ``c_jump``, ``c_jump_resume``, ``c_second_job_no_jump``
     - A newly backlogged tenant served ahead of its turn, the visit it interrupted resumed, and a
       tenant's second job in one round that gets no jump
   * - ``c_hold``
     - A visit that stops issuing because the hold limits it to three pages in flight
   * - ``c_deficit_carried``
     - A tenant's new job that starts with the deficit left by its last job
   * - ``c_weight_zero_refused``
     - A ``WEIGHT`` write of 0 refused
   * - ``c_victim_ahead``, ``c_victim_newcomer``, ``c_victim_no_page``
     - A spill ahead of the furthest-next-visit victim, a spill of the drain victim of a new
       tenant, and a spill of a job that has issued no page
   * - ``c_takeover_at_start``, ``c_takeover_in_spill``
     - A new job that takes over a context in the cycle its spill starts, and while it runs
   * - ``c_fill_ahead``, ``c_finalize_not_spill``
     - A fill started while another visit streams, and a job waiting for a context while a
       resident job that has issued its last page is finalized instead of spilled
   * - ``c_free_while_spilled``, ``c_fail_while_spilled``
     - FREE of the sequence of a spilled job, and a job that fails while spilled
   * - ``c_spill_write_error``, ``c_fill_read_error``
     - An error response on a spill write, and a fill that ends with AXI_ERROR
   * - ``c_reset_in_spill``, ``c_reset_in_fill``
     - A reset while a spill or a fill runs

The scheduler's cover points (``c_jump`` to ``c_deficit_carried`` and ``c_victim_ahead`` to
``c_reset_in_fill``) read signals inside ``yr_sched``, ``yr_sched_issue`` and ``yr_sched_ctx``.
When those units change, a renamed signal stops the build of the harness, and the bindings in
``dv/top/cover`` must then be pointed at the new names.
