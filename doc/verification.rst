Top-level verification
======================

The top-level testbench drives ``yr_engine`` at its two ports from a C++ harness around the
Verilator model of the engine. A ring driver plays software: it reads command files, builds
descriptors in device memory, rings the doorbells and collects the completions. Device memory is
a sparse C++ model of the whole 40-bit space behind an AXI4 subordinate with configurable
latency, stalls and error injection. Every completion is scored against a transaction-level
reference model written from the Interface specification and the Registers document, and every
TREE output is scored against float64 golden values.

====================================  =============================================================
File                                  Contents
====================================  =============================================================
``dv/top/testbench.{h,cpp}``          Clocking, reset, command files, ring driver, scoreboard and
                                      checkers (entry point in ``main.cpp``)
``dv/top/memory.{h,cpp}``             Sparse device memory and the AXI4 subordinate with its rule
                                      checks
``dv/top/lite_driver.{h,cpp}``        AXI4-Lite manager for registers (protection 1) and doorbells
                                      (protection 0)
``dv/top/ref_model.{h,cpp}``          Reference model of sequences, block tables, pages, charges
                                      and statuses
``dv/top/setup.{h,cpp}``              Default configuration and register programming
``dv/top/random_case.{h,cpp}``        Random command streams
``dv/top/error_checks.cpp``           Setup reads of a TREE, child-table writes and ``out`` rows of
                                      failed TREEs
``dv/top/testbench_sched.cpp``        Fairness and start-latency measurements, traffic triggers,
                                      repeated jobs and spill checks, with ``service.{h,cpp}``
``dv/top/tenant_counters.{h,cpp}``    ``ARRAY_CYCLES``, ``SPILL_COUNT`` and ``FILL_COUNT`` against
                                      the completed TREEs and the save-area traffic
``dv/top/testbench_port.cpp``         The ``port`` directives, with the ATTR registers as written
                                      in ``access_attributes.h``
``dv/top/testbench_limits.cpp``       Engine stop and start, ``POOL_PAGES`` and ``RESERVE`` writes,
                                      pool and window bounds, failed reads ahead of a TREE
``dv/top/yr_engine_checks.sv``        Concurrent handshake assertions, bound into ``yr_engine``
``dv/top/yr_order_checks.sv``         Ring order of completions on each sequence at the completion
                                      unit's inputs, bound into ``yr_engine`` built from RTL
``dv/top/cover/*.sv``                 Cover points, each bound into the unit it watches
``dv/top/memory_selftest.cpp``        Self-test of the memory model
``dv/top/ref_main.cpp``               The reference model run on its own
``dv/scripts/run_top.sh``             The runner
``dv/scripts/golden.py``              Golden values, scoring and the FP32 model
``dv/scripts/*_cases.py``             Generators of the scheduler, spill, speculative-decoding,
                                      attribute, ring and twin command files
``dv/scripts/sched_model.py``         Page-level model of the round that gives the expected spill
                                      and fill counts
``dv/scripts/coverage_report.py``     Coverage merge and report
``dv/tests/cases/*.cmd``              Command files, with the fairness cases of other settings in
                                      ``perf/``
``dv/tests/known_issues.txt``         Failing cases, each with its reason
``dv/tests/long_cases.txt``           The longest cases, which the runner starts first
``dv/tests/twins.txt``                Spill cases and their unspilled twins
``dv/tests/coverage_exclusions.txt``  Coverage exclusions and missed cover points, each with its
                                      reason
====================================  =============================================================

Running the tests
-----------------

``make test-top`` runs ``dv/scripts/run_top.sh``, which you can also run by hand with a list of
command files. It builds the engine with the testbench once under ``build/dv/top/obj``, runs every
case with the seed given in its file, or with ``SEED`` in its place where that is set, and scores
the TREE outputs of each run. The memory self-test and the stand-alone reference model are built
with the host compiler and run beside the engine build.

.. code-block:: sh

   bash dv/scripts/run_top.sh                                          # every case
   bash dv/scripts/run_top.sh dv/tests/cases/serving_step.cmd          # one case
   JOBS=4 bash dv/scripts/run_top.sh                                   # four cases at a time
   HARNESS=build/dv/top/obj/Vharness bash dv/scripts/run_top.sh        # reuse a build
   SEED=3 bash dv/scripts/run_top.sh dv/tests/cases/serving_step.cmd   # at seed 3

Each case prints one line with its wall time. A case listed in ``dv/tests/known_issues.txt`` that
fails is reported as XFAIL and does not fail the run, and a listed case that passes is reported
as XPASS. Any other failure makes the runner exit with 1. A top level that is missing or does not
build fails every case. A passing case's line ends with its count of elements more than 8 ulps
from float64.

The results of a case are placed in ``build/dv/top/run/<case>/``: ``sim.log`` with the harness
trace, ``golden.log`` with the scores, ``summary.txt`` and one dump per successful TREE
(``tree_NNNN.bin``, with the exact values in ``.exact.f64`` and ``.exact.bf16``). You can run
the harness directly:

.. code-block:: sh

   build/dv/top/obj/Vharness +case=dv/tests/cases/serving_step.cmd +out=DIR +seed=11 \
       +verilator+seed+11 +verilator+rand+reset+2
   python3 dv/scripts/golden.py score DIR --expect N
   build/dv/top/ref_model dv/tests/cases/serving_step.cmd

Add ``+keep_going=N`` to carry on past up to N failures.

Every flop of the engine starts from a random value chosen by the seed (``--x-initial unique``
and ``+verilator+rand+reset+2``), and reset gets a falling edge before the first clock. Every run
has a cycle watchdog (20 million cycles by default) and a progress watchdog that fails the run
when commands are in flight and none completes for 300,000 cycles. The Python scripts need
``numpy`` and ``ml_dtypes``.

Default configuration
---------------------

Configuration lines before the first command form the initial configuration. The harness then
resets the engine, reads ``ID``, ``CTRL`` and tenant 3's ``USED`` in the first cycles after reset,
and programs every register. The defaults make the serving step of the requirements legal as
written.

===========================  =====================================================================
Area or setting              Default
===========================  =====================================================================
Page pool                    ``POOL_BASE`` 0x44_0000_0000, ``POOL_PAGES`` 4,096
Block-table window           ``TABLE_BASE`` 0x40_0010_0000, ``TABLE_SLOTS`` 1,024 (up to
                             0x40_0050_0000)
Submission ring of tenant t  0x40_0100_0000 + 0x4_0000 t, 64 entries
Completion ring of tenant t  0x40_0180_0000 + 0x1_0000 t, 64 entries
MSI of tenant t              address 0x40_0000_0000 + 0x40 t, data 0x5A00 + t
Save area of tenant t        0x40_0200_0000 + 0x1_0000 t
Operand window of tenant t   0x40_2000_0000 + 0x2000_0000 ((t - 3) mod 16), 512 MiB, so tenant 3
                             has 0x40_2000_0000 to 0x40_4000_0000
Tenant settings              ``WEIGHT`` 1, ``RESERVE`` 0, ``LIMIT`` equal to ``POOL_PAGES``, rings
                             enabled
Engine settings              ``SOFTMAX_SCALE`` 1/sqrt(128), ``QUANTUM`` 0x100, ``CTRL.ENABLE`` 1
Memory                       read and write latency 1, no stalls, R interleaving and B reordering
                             on
===========================  =====================================================================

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
       window, on reads or writes, which the harness charges as for any other error rule.
       The stream is drawn from the case seed and the line number of the directive, so a copy
       of a case at another seed must keep the directive on the same line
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
   * - ``engine stop [timeout=N]``, ``engine start``
     - Clears ``CTRL.ENABLE`` and polls ``STATUS`` until ``IDLE`` is 1, failing after N cycles
       (100,000 by default). When ``IDLE`` reads 1, every command whose descriptor was read must
       have its completion entry and no burst may be open on the manager port. ``start`` sets
       ``CTRL.ENABLE`` again
   * - ``set POOL_PAGES value=N [resp=okay|slverr]``, ``set RESERVE ten=T value=N [resp=okay|slverr]``
     - Waits for a quiet engine, writes the register and reads it back. The response and the value
       read back follow the model's rule for the charges as they stand (see Reference model), and
       ``resp`` must agree with it. An accepted write changes the model's pool or reserve
   * - ``expect reads_ahead_failed=N``
     - Exactly N failed reads of a TREE's table line have been taken as reads ahead since the start
       of the run
   * - ``port read NAME|addr=A [ten=T] [prot=P] [expect=V] [mask=M] [resp=okay|slverr]``,
       ``port write NAME|addr=A value=V [ten=T] [strobe=S] [prot=P] [resp=okay|slverr]``
     - Register access by name or by any 17-bit address, with the strobes given (all four by
       default). AxPROT is 1 below the doorbell pages and 0 on them unless ``prot`` is given
   * - ``port counters``
     - Reads ``CMD_COUNT``, ``ERROR_COUNT`` and ``AXI_ERROR_COUNT`` while the engine runs. Each
       value must lie between the completion entries (all, and those not OK) and failed bursts
       counted three cycles before the directive and those counted at the response, and must not
       fall below the previous reading. The margin of three cycles is two more than the Registers
       document needs, because the harness does not see the AR handshake. A burst given an error
       counts in the upper bound from its failing beat on. Not allowed after a ``reset`` directive
   * - ``port busy``
     - Reads ``STATUS`` and requires ``IDLE`` to be 0. The case fails when no command whose
       descriptor was read before the directive is still without its completion entry at the
       response, because the check then cannot be made
   * - ``port idle [timeout=N] [quiet=N] [fetched=N] [untaken=N]``
     - With ``CTRL.ENABLE`` cleared by the case, reads ``CTRL`` and then ``STATUS`` every 0 to 8
       cycles until ``IDLE`` reads 1, and fails after N cycles (100,000 by default). At that
       reading no manager-port read or write may be outstanding, and every command behind
       ``SQ_HEAD`` of its ring must have its completion entry. From then on no read, write data or
       write response may appear on the manager port for ``quiet`` cycles (2,000 by default), and
       ``SQ_HEAD`` must not move, until the directive sets ``CTRL.ENABLE`` again. ``fetched``
       requires at least N commands whose descriptor was read and whose completion is missing when
       the directive starts, and ``untaken`` at least N commands still rung and not taken at the
       reading, so that a case which does not reach its condition fails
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
list offset, table-fault flag and block table. A block table is a list of page objects, each with
its owner, its reference count and the K and V rows of its 16 slots, so the model knows the
content of every position of every sequence. FORK shares page objects, a write to a shared
partial page creates a copy, and ACCEPT moves rows within the sequence. The model also keeps each
tenant's charge, the pages deferred while the tenant has a TREE in flight and the table slots in
use, and applies the grant rule of the Page allocation section.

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
the job aborts finds S = 0 instead, and the ports do not show which of the two happened. After a
failed FREE the harness therefore holds the draft rows as unsure. Pages of them count as leaving,
and the tenant's charge is not compared when its ring empties. The model drops the rows (S = 0,
pages wholly beyond L released at once) when another command takes one of those pages, or when a
later status on the sequence is allowed only with S = 0. Before a ``check`` and the final check
the harness reads the count of the first draft page wholly beyond L and drops the rows unless it
reads count 1 and the owner. ``free_walk_tree_abort`` arranges READING with a wait of 6,000
cycles, and ``free_walk_tree_early_abort`` a job that fails before its draft rows are written.
The stand-alone model takes a TREE expected to fail whose next command on the sequence is a FREE
expected to fail in the same way, and drops the rows when a later expected status needs S = 0.

An ACCEPT that fails with AXI_ERROR leaves L and S as they were and its draft rows undefined.
The harness then takes those rows as memory holds them, so that a later ACCEPT, TREE or final
check compares against the rows that the engine will use.

An operand range that runs past the 40-bit address space lies outside every window, whatever
``WIN_SIZE`` says. A write of ``POOL_PAGES`` is taken while ``CTRL.ENABLE`` is 0 when the value is
at least the sum of the reserves and, while any page is charged, no lower than the pool. A write
of ``RESERVE`` is taken when it is not above ``LIMIT`` and the sum over all tenants of
max(``USED``, ``RESERVE``), with the new value, stays within the pool. Deferred pages count as
used.

A TREE's own reads of its table line cannot be told at the ports from the read ahead at its
decode. A TREE that completes OK made no failed read, so each failed read of its table line while
it ran was a read ahead, which raises the expected ``FAULT_COUNT`` and is charged to no command.
After any other status each such read may or may not raise ``FAULT_COUNT``, and the final check
takes the range. A read made while a FORK or FREE of the sequence runs is left out, and one made
while another command on the sequence was fetched is judged as after a failure.

Commands are applied in the order their completions arrive. Commands on one sequence complete in
ring order, so their outcome is exact. A command that fails several checks gets the one status
that the order of checks in the Interface specification gives, and the model predicts exactly
that status. Commands that run at the same time can meet only through the pool, the tenant's
charge, a table slot or a count, and there the order is free. For these
the model takes every overlapping command once as before this one and once as after, which
bounds each tenant's charge. For a reservation it tries every charge of the requester between
its bounds, with the other tenants at either bound, and accepts every status found. A charge
inside the range can give POOL_EMPTY where the low bound gives OK and the high bound gives
QUOTA_EXCEEDED, so the two bounds alone are not enough. The harness then follows the
engine's status. A failed APPEND or TREE on a shared partial page may have committed its copy,
so the harness reads the counts of the copy and of the shared page through ``DBG_PAGE_INFO`` to
see which. The shared page decides where no other running command names a sequence that holds
it, and the copy decides otherwise. A page that another running command cannot free is never
taken for that copy, so the copy that a sibling sequence made of the same shared page is not
mistaken for it. ``summary.txt`` gives the number of completions checked for order and of failed
copies found committed and undone.

The following rules cover the cases in which the engine's order is free or its result undefined:

* The engine unlocks a sequence when a command completes inside it, so an ACCEPT queued behind a
  TREE can move rows before the TREE's completion entry reaches memory. While such an ACCEPT is
  in flight, each position it writes may hold the model's row or the row it moves there.
* A TREE that ends with AXI_ERROR while FREE of its sequence is pending, with that FREE's
  descriptor read, leaves its draft pages to the FREE. If the FREE's walk fails, the model puts
  the draft rows back with S equal to the node count and the pages charged.
* An ACCEPT that fails with AXI_ERROR leaves its draft rows undefined, so the harness takes those
  rows as memory holds them.
* An error response is charged to a command when the failed transfer lies in its operands, its
  sequence's pages, its table slot or its tenant's save area, and came while it ran. When no other
  running command could have made the transfer, the command must complete with AXI_ERROR unless it
  failed its reservation first. A failed read of a TREE's parent array or query rows gives
  AXI_ERROR ahead of the tree check and the reservation. A failed write of a table slot that a running FORK names and no
  live sequence holds is charged to that FORK. Failed transfers on rings, MSI writes and table
  write-backs follow the table of failed transfers.
* A command of a tenant with a table-faulted live sequence may also complete with AXI_ERROR,
  because its table writes that meet the tenant's stuck lines are refused.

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
   * - A command that passed the format and ownership checks completes after every earlier
       command of its ring that was dispatched on one of its sequences (both of FORK's). The
       model judges the earlier command as it stands before the later one is applied. An
       earlier command that failed at decode locked nothing and may complete later.
     - Every completion of a command that reached the sequence lock
   * - A copy that a failed APPEND or TREE made of its shared partial page is either committed
       (copy at count 1 and owned by the tenant, shared page one count lower) or wholly undone
       (copy at count 0, shared page's count as before), never committed by a command that failed
       before its reservation, and the model switches the block exactly when the engine did
     - Every failed APPEND or TREE whose partial last page was shared, by ``DBG_PAGE_INFO``
       of the copy and the shared page. A reading that another running command can move is
       left out. ``USED`` follows when the tenant has nothing in flight
   * - The same order where the completion unit accepts the outcomes. A command's sequences are
       its ``seq`` and, for FORK, ``new``. Commands refused before the lock wait are left out,
       as the Interface specification allows (``a_ring_order_on_sequence``). Every accepted
       outcome belongs to a command that decode let go (``a_completion_in_flight``).
     - Every cycle, as concurrent assertions in ``yr_order_checks.sv``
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
   * - No access to a page at or above ``POOL_PAGES`` after the pool was made smaller, and every
       operand access named by a running command whose range lies inside its tenant's window,
       which ends at the top of the 40-bit space
     - Every AR handshake and every write response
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
   * - Every output element more than 8 ulps from float64 within 1 ulp of the FP32 model of the
       arithmetic
     - End of the case, by ``golden.py``
   * - Every TREE of a case with an unspilled twin writes the twin's output bits for the same
       inputs
     - End of the case and its twin, by ``golden.py``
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
``golden.py`` computes every output row in float64 from the same BF16 inputs, over the prefix and
the row's ancestors, and compares. It clamps each score to the largest finite FP32 value before
and after the scaling, as the Interface specification states for scores with products of one
sign, and rounds an exact output beyond the largest BF16 value to infinity. Rows that see a BF16
infinity or NaN in their query, K or V rows have unspecified outputs and are left out of the
score, with their number printed. A case whose TREEs have only such rows passes with a message
that says so.

An output element is within 2 ulps when ``|got - exact| <= 2 ulp(exact)``, where
``ulp(x) = 2^(e - 7)`` for ``2^e <= |x| < 2^(e+1)`` and ``e >= -126``, and ``2^-133`` for
``|x| < 2^-126``. An exact NaN requires a NaN and an exact infinity the same infinity. The share
of elements within 2 ulps over all TREEs of a case must be at least 99.9%. The data directives
draw values from a normal distribution, so no operand is subnormal.

Far elements and the FP32 model
"""""""""""""""""""""""""""""""

Every element more than 8 ulps from float64 is compared with a float32 model of the arithmetic
that the Stream datapath and Arithmetic documents specify (``fp32_model`` in ``golden.py``). The
model forms the exact BF16 products, sums each score in adder-tree order, scales it by the FP32
product of the scale and log2(e), runs the online softmax group by group with FP32 maxima, sums
and probabilities, rescales and adds the accumulator in the specified order, and normalizes with
the rounded reciprocal and round to nearest even. It flushes subnormal results and saturates the
scores as the primitives do, and shares no code with the RTL or the harness. Its exp2 and
reciprocal are correctly rounded, where the primitives are within 0.6 ulp, so it can differ from
the engine by one BF16 ulp in rare elements. A far element more than 1 ulp from the model's value
fails the case. You can compare whole dumps with the model:

.. code-block:: sh

   python3 dv/scripts/golden.py model build/dv/top/run/spill_last_page/tree_*.bin

A far element comes from cancellation. When the weighted values of a row and dimension sum to
about 10^-7 of their summed magnitude, one FP32 rounding of the accumulator is already tens of
BF16 ulps of the result. ``golden.log`` gives that ratio for each far element. The table lists
the far elements of one run of the runner of ``make test-top``, without coverage, over the cases
of ``dv/tests/twins.txt``, their twins and ``fork_beside_stream``. Of the 1,151,488 output
elements of its 171 dumps, 1,151,478 had the model's bits and the other 10 lay 1 ulp from it.
Each far element had the model's bits, and each spilled job's output equalled its unspilled twin
bit for bit, so no spill, fill or row statistic is involved.

=========================  ===============  =====  ============  ======================================
Case                       Seq., row, dim.  Ulps   Cancellation  Spills, and the bit-for-bit comparison
=========================  ===============  =====  ============  ======================================
``fork_beside_stream``     40, 5, 86        37.17  1.6 x 10^7    none, the case has no spill
``spill_last_page``        301, 47, 124     31.92  9.4 x 10^6    spilled twice, equal to the twin
``spill_fill_abort_free``  504, 23, 25      27.08  4.4 x 10^6    not spilled, equal to the twin
``review_spill_six``       128, 2, 29       11.33  1.9 x 10^6    spilled six times, equal to the
                                                                 twin
``sched_victim_ends``      495, 49, 88      10.55  3.8 x 10^6    in the unspilled reference run,
                                                                 twin and repeats equal
``spill_mix_blocked``      400, 41, 124     8.60   2.4 x 10^7    spilled twice in its second run,
                                                                 both runs equal to the twin
=========================  ===============  =====  ============  ======================================

The cancellation is the sum of magnitudes over the sum, and the error is given in ulps of the
exact value.

Unspilled twins
"""""""""""""""

A saved and restored context must give the same bits as a context that stays resident. Each spill
case named in ``dv/tests/twins.txt`` therefore has a twin, written by
``dv/scripts/twin_cases.py``, that runs each of its successful TREEs alone, so that no context is
spilled (the twin checks that ``SPILL_COUNT`` and ``FILL_COUNT`` do not move). A twin keeps the
case's setup up to its first TREE and its data directives, each with the seed that the harness
draws for that line in the case, so the operands are the same. At scoring, every TREE of the case
whose inputs (prefix rows, operands, parent array, ``grp`` and scale) equal those of a TREE of the
twin must have the twin's output bits, and a case of which no TREE finds its twin fails. A TREE
whose prefix changed after the case's first TREE has no twin and is left out, as ``golden.log``
shows.

The runner adds the twin when you run a case without it, and starts the twin first. The case
waits after its own run until the twin has finished, so a twin never has a twin of its own.

Fairness and start latency
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both figures are taken at the register port from ``ARRAY_CYCLES``, which counts the cycles in
which the QK array takes a query row of one of the tenant's jobs.

For fairness the harness reads ``ARRAY_CYCLES`` of every measured tenant once per interval (10,000
cycles unless the case gives less), widening each 32-bit reading over its wrap. For every pair of
readings at least one window apart (200,000 cycles) it divides each tenant's increase by the sum
over the measured tenants and compares that share with the tenant's weight share. Windows
therefore start at every reading. The run prints one ``measure:`` line with the worst relative
deviation (``|share - weight share| / weight share``), its tenant and window, the worst deviation
in percentage points, the no-starvation result and the share of cycles with the array busy. A
tenant with no array cycle in a window fails the case, and so does a worst relative deviation
above 5%. The 16 readings of one round are about 5 cycles apart, so a window's end points differ
between tenants by less than 100 cycles.

A job with R < 64 query rows takes 4 R array cycles per page and is charged the larger of that and
256. With ``rows=`` the harness scales such a tenant's array cycles by ``max(4 R, 256) / 4 R``, so
that its share is the share of charged service.

For the start latency the harness reads the tenant's ``ARRAY_CYCLES``, rings the doorbell of its
TREE as the next transfer on the register port, and then reads ``ARRAY_CYCLES`` back to back until
it moves. The figure runs from the response of the first read to the response of the read that saw
the change. It is an upper bound on the time from the doorbell to the first array cycle, by at most
the poll interval, which the run prints beside it. The tenant must have had no job before.

Per-tenant counters
~~~~~~~~~~~~~~~~~~~

A TREE of R query rows over a prefix of L tokens with ``nodes`` draft nodes adds exactly
``R (ceil(L / 4) + ceil(nodes / 4))`` to its tenant's ``ARRAY_CYCLES``, whether or not it was
spilled. ``tally expect`` takes L from the model when the TREE completes. A TREE that completes
with OK must have added exactly that much, and one that fails anything from 0 to that much. A
tenant with a TREE still in flight is checked only from below, and a tenant with no TREE since
the mark must not have moved.

Every spill that writes anything writes the statistics beat at offset 32,768 of the save area,
and every fill that reads the save area reads it, so ``SPILL_COUNT`` and ``FILL_COUNT`` must have
moved at least as often. When no TREE was in flight at the mark, no more fills than spills may
have been counted, and when none is in flight at either end, the spills without a fill may be no
more than the TREEs that failed.

Every write burst to a save area is checked against the layout of the Spill and fill section as
it arrives: whole beats, the statistics first as ``ceil(R / 2)`` beats from offset 32,768 in one
burst or in ascending bursts cut only at 4 KiB boundaries, then the accumulator rows in ascending
order up to ``512 R`` bytes, before the next spill of the same job. Node 0 is visible to every row
on the job's first page, so every statistics record written must have its flag byte at 1, a
finite m, a positive finite l and zero bytes 9 to 15, and the record after an odd last row must
be zero.

Access attributes
~~~~~~~~~~~~~~~~~

The memory model records AxPROT, AxCACHE and AxQOS of every burst with the edge at which its
address valid rose. The harness sorts the burst into an access class by its address, with the
windows of the address checks, and compares the attributes with the class register.

=======  ================  =========================================================================
Class    QoS from          Burst
=======  ================  =========================================================================
RING     ``ATTR_RING``     Read of a submission ring
CPL      ``ATTR_CPL``      Write of a completion ring or an MSI address
SAVE     ``ATTR_SAVE``     Read or write of a tenant's save area
TABLE    ``ATTR_TABLE``    Write of a table slot, or a one-beat read of one (cache fill)
TABLE    ``ATTR_URGENT``   Read of a table slot longer than one beat (FORK or FREE walk)
TABLE    either            One-beat read of a table slot while a FORK or FREE of its sequence runs
OPERAND  ``ATTR_URGENT``   Read of ``par`` or ``q`` beats that the running TREE has not read before
                           (setup)
OPERAND  ``ATTR_OPERAND``  Read of ``par`` or ``q`` beats that the running TREE has read before
                           (fill)
OPERAND  ``ATTR_OPERAND``  Any other read or write of a pool page or of a running command's operands
=======  ================  =========================================================================

The harness follows every write to the ATTR registers. A burst must carry the PROT and CACHE
fields of a value that its class register may hold at the edge its valid rose, and the QOS field
of that value or of ``ATTR_URGENT`` as the table gives. A written value may appear from the
write's AW handshake on, and the old one until its B response, both edges included. A write
answered SLVERR changes nothing. After every reset the harness reads the six reset values back.

A burst that fits two rows of the table is accepted with either QoS and counted apart. This
happens when the ``par`` or ``q`` ranges of two running TREEs overlap, when one burst holds beats
read before and beats not read, and for a one-beat table read during a walk (the walk of a table
of one line reads a single beat). A setup read is charged to the oldest running TREE that has not
read those beats. A burst outside every class fails the case through the address checks. The last
line of every case gives the bursts of each class.

Spill and fill counts
~~~~~~~~~~~~~~~~~~~~~

``dv/scripts/sched_model.py`` follows the round page by page: the credit of every pick, stints,
spills ahead while tenants outnumber contexts, the furthest-next-visit victim, the fill of the
next tenant that is not resident, and a newcomer's takeover of the context with the oldest last
page. It draws the setup, spill, fill and finalize times and each TREE's arrival from ranges that
suit the case's latency. The rule leaves open whether a tenant still in debt after its credit
counts as a next visit, and whether a stint counts charged or array cycles, so the model runs
both readings of each and reports the lowest and highest counts over every run. A case that
checks ``SPILL_COUNT`` and ``FILL_COUNT`` against that range says so in its comment. Run it with
``python3 dv/scripts/sched_model.py`` (``--stint`` and ``--quantum`` change the settings).

Test plan
---------

Every case below runs in ``make test``, except the fairness cases of other settings, which only
``make perf`` runs. The cases that fail are listed with their reasons in
``dv/tests/known_issues.txt`` and in the Known issues document, and the measured targets are in
the Measured results document.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it covers
   * - ``serving_step``
     - The serving step of the requirements, as written
   * - ``two_tenant_step``
     - Serving steps of two tenants side by side, short enough for the netlist simulation
   * - ``append_sizes``
     - APPEND of 1, 15, 16, 17, 37 and 300 tokens, fresh and stacked on one sequence, with
       backpressure, then a TREE over the stacked sequence
   * - ``tree_shapes``
     - TREEs of 1 node, 23 nodes in groups of 2, 64 nodes and 16 nodes in groups of 4, as chains,
       stars and random trees, over prefixes of 0, 1, 15, 16 and 17 tokens
   * - ``tree_prefix_1000``, ``tree_prefix_8192``
     - The same shapes over prefixes of 1,000 and 8,192 tokens
   * - ``accept_paths``
     - ACCEPT of a 64-deep chain across page boundaries, of empty, random, single-node and full
       paths, and with nothing pending
   * - ``free_during_tree``
     - FREE of a READING sequence: counts drop at once, pages stay charged, the FREE completes
       after the TREE, and the sequence and slot are free afterwards
   * - ``dr2_free_tree_error``
     - DR-2: FREE during a READING TREE, then an error on a later prefix read, pool whole afterwards
   * - ``dr3_cow_error``
     - DR-3: APPEND with a copy-on-write and an error on a later row copy, while the sibling is
       freed and its page reallocated
   * - ``fork_during_cow``
     - FORK while the parent's copy-on-write is in flight, then writes to both sides
   * - ``reset_mid_traffic``
     - DR-4: resets during APPEND, TREE, FORK, FREE, ACCEPT and doorbell traffic, each followed by
       register reads in the first cycles after reset and a full serving step
   * - ``reset_mid_units``
     - Resets during SEQ_NEW decode, a FORK walk, waiting write-backs, a copy-on-write and a FREE
       walk, each followed by register reads in the first cycle after reset and a serving step
   * - ``dr5_deferral``
     - DR-5: one tenant frees and reallocates its reserve while another's long TREE runs
   * - ``weight_zero``
     - DR-5: a weight of 0 and a weight with reserved bits are refused and change nothing
   * - ``dr6_many_tenants``
     - DR-6: eight tenants with TREE jobs at a small quantum and long latency, every output scored
   * - ``reserve_dr9``
     - DR-9: multi-page requests at and across the reserve boundary, POOL_EMPTY and QUOTA_EXCEEDED
   * - ``fork_timing``
     - DR-8 and DR-10: FORK of a 32,768-token sequence against 1,500 cycles just after other tables
       were dirtied with slow write-backs, the same FORK beside three APPENDs, and the length limit
   * - ``fork_latency_500``
     - FORK of 32,768 tokens at 500 cycles of latency and 10% R stalls against 1,500 cycles: alone,
       beside TREEs and APPENDs of three other tenants, and after a FORK and FREE chain
   * - ``fork_latency_quiet``
     - The same FORK with no other tenant, alone and after the same chain
   * - ``undo_refill_error``
     - An APPEND that fails late, after other tenants' TREEs have evicted the first line of its
       table and every read of that table fails, so an undo through the cache would leak pages
   * - ``target_read_beats``
     - Read-beat share of a 64-row tree over 8,192 tokens at 500 cycles of latency and 10% R
       stalls, against 85%
   * - ``read_share_fixed_500``, ``read_share_spread_bursts``, ``read_share_spread_beats``
     - The same tree with whole bursts in order at 500 cycles, and at 300 to 700 cycles with whole
       bursts as they fall due or with interleaved beats
   * - ``count_overflow``
     - 255 sharers of a page, COUNT_OVERFLOW on the next FORK with nothing changed, and a
       copy-on-write from a page with 255 sharers
   * - ``cq_flow_control``
     - Completion-ring flow control with 15 of 16 entries unread and three APPENDs queued
   * - ``slot_reuse``
     - FREE then FORK naming the same table slot while write-backs are outstanding
   * - ``slot_number_reuse``
     - FREE then FORK onto the same sequence number and table slot while a write-back waits (R2-2)
   * - ``wb_walk_merge``
     - A FORK whose walk meets a line just evicted with a slow write-back (R2-1 of the Protocol
       models document)
   * - ``wb_twice``
     - Two write-backs of one table line open at once, with reordered responses
   * - ``table_fault``
     - A failed write-back: FAULT_SEQ, AXI_ERROR for later commands, FREE of the faulted sequence
       with every page count checked, and the slot and number used again
   * - ``wb_isolation``
     - Every table write of tenant 3 fails while tenants 0 to 4 work on sequences of the same
       cache set. The others complete OK with ``FAULT_SEQ`` 0, and every ``USED`` and count checks
   * - ``decode_malformed``
     - MALFORMED_COMMAND for opcodes, reserved bytes, unused fields, address width, numbers,
       alignment, operand windows (DR-1), slots in use, pending draft rows, length and path bits
   * - ``decode_foreign``
     - FOREIGN_SEQUENCE for every command, and its order against MALFORMED_COMMAND
   * - ``malformed_tree``
     - MALFORMED_TREE for each rule with nothing changed afterwards, also on a shared partial page
   * - ``status_order``
     - The decode order for FORK, pending draft rows before the unit's checks, and a failed walk
       read that meets a count overflow in one FORK
   * - ``format_limits``
     - Query-row and node limits, a reserve equal to the limit filled exactly, reserves that add up
       to the pool, the length limit, empty sequences, two-entry rings, and operands ending at 2^40
   * - ``ring_faults``
     - Failed descriptor fetch, completion write and MSI write, ``RING_STATUS``, clearing a halt and
       ``FAULT_COUNT``
   * - ``several_tenants``
     - Serving steps of eight tenants at once
   * - ``spec_cycle_tenants``
     - Three speculative-decoding rounds (TREE, ACCEPT, APPEND, FORK, copy-on-write, FREE) on four
       tenants, two on rings of 4 and 8 entries, with counts and ``USED`` after every round
   * - ``axi_ready_order``
     - The same rounds on three tenants with whole bursts as they fall due at 1 to 900 cycles,
       write responses in any order and heavy backpressure on every channel
   * - ``axi_write_handshakes``
     - The same rounds against a memory that takes a write address only after its first data beat,
       then one that takes write data only after its address
   * - ``mem_latency_1``, ``mem_latency_500``
     - One workload with single-cycle memory, and with latency 1 to 500, 30% R stalls, AR, AW and
       W backpressure and settings changed mid-run
   * - ``random_mix``
     - 300 random commands of four tenants with moderate latency and backpressure
   * - ``random_stress``
     - 400 random commands of eight tenants in a pool of 160 pages with reserves and limits, latency
       up to 400 cycles, heavy backpressure and stalled register responses
   * - ``random_errors``
     - The commands of ``random_mix`` with failed bursts on the pool and the table window
       (``errors=8``, seed 3011)
   * - ``axi_errors_rings``
     - Failed descriptor reads, completion writes and MSI writes of one tenant beside serving steps
       of two others, halts cleared, ``FAULT_COUNT``
   * - ``axi_errors_tables``
     - Failed walk reads on the first and a middle beat, child-table writes, cache fills for an
       APPEND and a TREE, and a write-back, each followed by serving steps
   * - ``axi_errors_walk``
     - Failed reads of a FORK's walk on the first and on a middle beat, then a serving step and a
       FORK of the same parent
   * - ``axi_errors_append``
     - Failed APPEND source reads, page writes and copy-on-write transfers, and QUOTA_EXCEEDED before
       POOL_EMPTY before AXI_ERROR
   * - ``axi_errors_tree``
     - Failed parent, query, draft-row, stream and output transfers, the order of the TREE checks,
       and ``out`` untouched on every failure but AXI_ERROR
   * - ``axi_errors_free_walk``
     - Failed FREE walk reads of a table shared with a child, with counts, ``USED`` and the counters
       after each, a second FREE, and a failed FREE of a READING sequence that completes after its TREE
   * - ``axi_errors_accept``
     - Failed ACCEPT row-move reads and writes on the first and a later burst, each followed by an
       ACCEPT of the empty path, then the path moved without errors
   * - ``random_errors_5307``, ``random_errors_5312``
     - ``random_errors`` at seeds 5307 and 5312 with a quarter of the commands forks
       (``forks=25``), taken from a long random run. The second ends a TREE with AXI_ERROR
       before its draft rows are written while a FREE of its sequence waits, and that FREE fails
   * - ``tree_fail_order``
     - TREEs that fail as MALFORMED_TREE, QUOTA_EXCEEDED and POOL_EMPTY, and with AXI_ERROR on
       the parent, query, draft-row, prefix and table reads and on a draft-row write, each with an
       APPEND or a FREE of the same sequence right behind it, completions in ring order
   * - ``tree_read_ahead_fail_once``, ``tree_read_ahead_fail_twice``
     - A TREE on a FORK child whose table line is not cached, with the first read of that line
       failed (OK, ``FAULT_COUNT`` one higher) or the first two (AXI_ERROR, one higher), at two
       memory latencies
   * - ``window_top_append``, ``window_top_tree``
     - APPEND ``k`` and ``v`` and TREE ``out``, ``q`` and ``kn`` ranges that run past the 40-bit
       address space in a window whose ``WIN_SIZE`` carries it past, refused with no access, and
       ranges that end exactly at the top
   * - ``pool_shrink_after_use``, ``pool_shrink_orders``
     - ``POOL_PAGES`` lowered from 16 to 4, 15 to 1, 16 to 5 and 5 to 1 after every page was used
       and freed in several orders, then pages given out only below the new value
   * - ``pool_lower_charged``
     - ``POOL_PAGES`` lowered while pages are charged (refused) and raised (taken and used up),
       then lowered with nothing charged
   * - ``reserve_raise_pool_held``
     - ``RESERVE`` raised while another tenant holds the pool (refused, the reserve stays 0), and
       raised once enough pages are free, after which the reserve is granted in full
   * - ``idle_while_commands_wait``
     - ``STATUS.IDLE`` read while a TREE output write, a FORK child-table write, an APPEND page
       write or an APPEND source read is held, then the engine stopped and started with nothing
       running
   * - ``idle_table_traffic``
     - A TREE's table line read ahead held until the TREE's own lookup waits on it, then the B of
       the modified line its fill evicts held past the TREE's completion with the engine off:
       ``STATUS.IDLE`` reads 0 until the release, and no traffic follows the reading of 1
   * - ``seq_new_after_fork_length``
     - FORK P to C and SEQ_NEW C behind one doorbell, the FORK's table write held until the
       SEQ_NEW is fetched, over twelve rounds of L (12, 9 and 20), memory latency and hold: the
       refused SEQ_NEW reports the forked length
   * - ``order_free_seq_new``
     - FREE then SEQ_NEW of the same number and table slot, behind held completion and MSI
       responses, and again with FREE's table write-back held and every AW blocked when it is
       released
   * - ``order_free_seq_new_busy``
     - FREE then SEQ_NEW of the same number and slot, with FREE's table write-back held and every
       AW blocked as another tenant's TREE finishes, so that the three completions meet
   * - ``order_failed_free_seq_new``
     - A FREE whose walk read fails, then SEQ_NEW of the same number (MALFORMED_COMMAND), behind
       held completion and MSI responses
   * - ``order_accept_tree``
     - ACCEPT then TREE then ACCEPT on one sequence behind held completion and MSI responses
   * - ``order_failed_tree_append``
     - A TREE that fails on a draft-row read after reserving a copy of a shared partial page, and
       a malformed TREE, each followed by APPEND on the sequence, behind held responses
   * - ``order_append_fork``
     - APPEND with a copy-on-write, then FORK of the same parent and APPEND on the child, behind
       held completion and MSI responses
   * - ``order_fork_free_child``
     - FORK then FREE of the child, twice, behind held responses and with tenant 5's completion
       ring kept full
   * - ``tree_abort_before_switch``
     - TREEs on sequences whose partial page is shared with a fork, failed by a held and then
       failed ``q`` or ``par`` read, a table read of a line pushed out of the cache (at once and
       held back), and the first page read or write, with page counts, ``USED`` and the pool
       checked after each
   * - ``tree_checks_first``
     - A TREE whose parent array is held while its first prefix read fails, with a malformed tree,
       a quota too small and a pool too small
   * - ``tree_fail_next``
     - Failing TREEs at 300 to 500 cycles of latency with an ACCEPT of the empty path behind each,
       and a malformed TREE over an empty sequence with a FORK and an ACCEPT behind it
   * - ``fork_cow_errors``
     - A forked sequence with a shared partial last page, and failures of every command on it, with
       every page count checked after each
   * - ``fork_tree_reads``
     - TREEs on forked sequences sharing a partial page that fail on the parent, query, ``kn`` and
       ``vn`` reads, with a FREE of the other child behind the last two
   * - ``fork_tree_refused``
     - TREEs on three children sharing a partial page that are refused before their copy-on-write,
       each with a FREE of the child behind it
   * - ``cow_table_errors``
     - Failed table reads of an APPEND and an ACCEPT of a forked sequence whose partial page is
       shared, with the FREE of a grandchild behind the ACCEPT
   * - ``tenants_fork_errors``
     - Six tenants run TREEs on forked sequences, with FREEs of both sides behind them, while the
       first spill write, a prefix read and a pool write fail
   * - ``takeover_fork_errors``
     - Two newcomers on forked sequences take contexts over from four long jobs and fail on a
       ``vn`` read and an output write
   * - ``spill_fork_free``
     - Four long jobs on forked children are spilled for two newcomers, the next query read of each
       fails, and both sequences of every long job are freed meanwhile
   * - ``free_walk_tree_abort``
     - A TREE whose prefix read fails while FREE of its READING sequence is pending and that FREE's
       walk read fails, in both orders. The draft pages stay in the sequence
   * - ``lite_protection``
     - Unprivileged accesses of the register blocks with every AxPROT, privileged ones with bits 1
       and 2 set, and doorbells rung with AxPROT 0, 1, 2 and 7
   * - ``lite_under_traffic``
     - Counter and busy reads, unmapped and read-only addresses, locked settings, reserved bits,
       partial strobes, ``port pair`` and ``CTRL.ENABLE`` cleared, all while three tenants work
   * - ``lite_write_order``
     - Register and doorbell writes with address and data skewed both ways by up to 8 cycles during
       serving steps, each write read back
   * - ``ring_resize``
     - Rings wrapped, resized and refused sizes, ``ENABLE`` refused with a size of 0, and a doorbell
       on a disabled ring, while another tenant streams
   * - ``attr_classes``
     - Distinct values in every ATTR register, then a FORK, five TREEs on four contexts, ACCEPT and
       FREE. Every class and the urgent QoS must be seen
   * - ``attr_changes``
     - 33 ATTR writes at random times during serving steps of five tenants, three refused with
       SLVERR, then FREE walks under the values that stood
   * - ``attr_cache_msb``
     - CACHE values with bit 7 set in the five class registers, read back, then a serving step
   * - ``extreme_scores``
     - Query and key rows near 3e18 whose scores saturate at both ends of the FP32 range, value rows
       near 1e30, and a scale of 8
   * - ``scale_edges``
     - ``SOFTMAX_SCALE`` of +0, -0, the smallest subnormal and normal, -1/sqrt(128) and 16, each
       used by a TREE, with ``ARRAY_CYCLES`` checked after each
   * - ``fork_beside_stream``
     - Twelve FORK and FREE walks of a 256-page sequence while another tenant's 64-row TREE streams,
       so that walks and page-owner checks meet on the count lanes
   * - ``review_start_latency``
     - R3-1: a one-node TREE of a new tenant at 500 cycles of latency, alone and beside four
       streaming jobs, its ``ARRAY_CYCLES`` read 2,500 cycles after the doorbell
   * - ``sched_start_latency``
     - DR-12: three newcomers one after the other beside four 64-row jobs over 1,536 tokens at 500
       cycles of latency, each start measured against 2,500 cycles
   * - ``sched_two_newcomers``
     - S-4: the resident jobs of ``sched_start_latency`` and two newcomers 100 cycles apart, each
       measured from its own doorbell against 2,500 cycles
   * - ``sched_one_node_newcomer``
     - The four 64-row jobs of ``sched_start_latency`` at 500 cycles of latency with 10% R stalls,
       and a newcomer whose TREE has one node of one head, its start measured against 2,500 cycles
   * - ``sched_fairness``
     - DR-13: 16 tenants at weights 1 to 4 repeating 64-row TREEs at 500 cycles of latency, shares
       measured over 400,000 cycles, every repeat equal to its first run bit for bit
   * - ``sched_fairness_stint*_quantum*``
     - The same at ``STINT`` 0 and 1,536 and ``QUANTUM`` of 1, 2, 4 and 8 pages (``make perf`` only)
   * - ``sched_short_jobs``
     - DR-7: a tenant of 16-token trees beside three of 512-token trees, checked against more than
       a quarter of the array cycles in any 100,000-cycle window
   * - ``sched_few_rows``
     - R2-5: two tenants of two-row trees beside two of 64-row trees, checked against more than
       their share of charged service
   * - ``sched_blocked_rings``
     - R2-4: a halted ring, a full completion ring and a TREE behind a long APPEND beside the tree of
       ``target_read_beats``, which must still reach 85%. The APPEND's reads count in the share
   * - ``sched_victim_ends``
     - A marked victim that ends before it is spilled, in four rounds. No spill or fill may be
       counted while the newcomer waits, and it must take the ended job's context
   * - ``sched_settings_backlogged``
     - ``QUANTUM``, ``STINT`` and two weights rewritten every 15,000 cycles while six tenants repeat
       TREEs, every repeat equal to its first run
   * - ``review_spill_six``
     - R3-2: six 64-row jobs over 512-token prefixes on four contexts
   * - ``review_spill_sixteen``
     - Sixteen tenants at weights 1 to 4 with one 64-row job each, every output scored
   * - ``review_spill_errors``
     - Errors on a spill's statistics burst, a save-area read and a fill's ``q`` read, and a rule on
       a second ``par`` read that must not fire, because a fill does not read ``par``
   * - ``review_free_spilled``
     - FREE of the sequences of two jobs that spill and fill, and the numbers used again
   * - ``review_par_changed_spilled``
     - R3-3: a parent array made malformed while its job is spilled. The job must complete with the
       tree it was given and read ``par`` once
   * - ``review_reset_spill``
     - Reset with six jobs spilling and filling, the counters read after it, then the same work
   * - ``free_walk_tree_early_abort``
     - A TREE that fails on its first prefix read while slow writes hold its draft rows back, and
       a FREE queued behind it whose walk read fails. The job releases its own draft rows, so the
       charge drops by the draft page and a new TREE on the sequence runs with S = 0
   * - ``review_takeover_empty_prefix``
     - S-1: three newcomers with empty prefixes take contexts over from four long jobs
   * - ``review_takeover_spill_error``, ``review_takeover_spill_error_rows``
     - S-1 and S-2: takeovers of a 64-row and a 16-row victim whose spills fail. The victim ends with
       AXI_ERROR and the newcomers with OK
   * - ``review_takeover_malformed``
     - S-1: a malformed newcomer takes a context over and a second newcomer follows
   * - ``review_takeover_rows_up``, ``review_takeover_rows_down``
     - S-2: 16-row victims taken over by 64-row newcomers, and 64-row victims by 16-row and one-row
       newcomers
   * - ``review_takeover_victim_abort``
     - S-6: two newcomers take contexts over within one spill, and the second victim aborts on a
       failed draft-row write before its spill starts. Two sets of four new jobs must then run with
       no spill
   * - ``review_takeover_queued_spill_error``
     - S-6: the same takeovers with SLVERR on the second victim's statistics write, then the same
       two sets of jobs
   * - ``review_takeover_victim_free``
     - S-6: the same takeovers with FREE of the second victim's sequence before its spill starts,
       then the same two sets of jobs
   * - ``review_blocked_newcomers``
     - S-3: TREEs waiting behind a long APPEND and a full completion ring cause no spill or fill and
       starve no streaming tenant, and the measured tree must reach 85% read beats
   * - ``spill_ten_tenants``
     - Ten tenants' TREE jobs on four contexts, spilled and filled while the others stream
   * - ``spill_ten_short``
     - Ten tenants' short TREE jobs on four contexts, every output scored
   * - ``spill_errors``
     - Errors on the first spill write of one tenant and the first fill read of another among eight.
       Both jobs end with AXI_ERROR and leak no page
   * - ``spill_axi_error``
     - SLVERR and DECERR on the first spill write and the first fill read, each in a round of five
       tenants, pool whole afterwards
   * - ``spill_errors_stint``
     - SLVERR on the first spill write and DECERR on the first fill read, then on a middle beat of a
       save-area read, at the default ``STINT``
   * - ``spill_fill_errors``
     - Eight tenants at ``STINT`` 0 with three victims in every round: errors on a fill's ``q`` read,
       a save-area read and a spill write. ``FILL_COUNT`` must trail ``SPILL_COUNT`` by one
   * - ``spill_fill_abort_free``
     - A job aborted in its first fill, and FREE of another spilled job's sequence fetched while that
       job's fill is held. The TREE and the FREE must both be pending 2,000 cycles later
   * - ``spill_free_abort``
     - FREE of a spilled job's sequence, a spilled job failed by a later ``kn`` read, and both on
       one job
   * - ``spill_reset``
     - A reset while a spill write is outstanding and again during a fill read, then a serving step
   * - ``spill_reset_takeover``
     - Resets during the spill of a victim taken over and during the newcomer's query reads, with
       every counter read as 0 after each
   * - ``spill_last_page``
     - A fifth tenant rung 0, 150 and 400 cycles after the victim reads its last prefix page.
       Outputs, counts and counters checked
   * - ``spill_par_rewritten``
     - The ``par`` arrays of two spilled jobs rewritten as a chain and a star. Outputs follow the
       trees read at setup and each TREE reads ``par`` once
   * - ``spill_par_resident``
     - The ``par`` arrays of four resident jobs made malformed in four ways after setup, then the
       jobs spilled. Outputs follow the trees read at setup
   * - ``spill_par_visits``
     - The ``par`` array of a job rewritten at three of its spills, each after a fill
   * - ``spill_mix_sequences``
     - Six spilling jobs over shared partial pages while their tenants APPEND, FORK, FREE and ACCEPT
       around them, then jobs on the forked sequences while their parents are freed
   * - ``spill_mix_arrivals``
     - Ten tenants at random weights with short and long jobs arriving at random over 15,000 cycles
   * - ``spill_mix_blocked``
     - A halted ring and a full completion ring beside four streaming jobs cause no spill or fill,
       then both resume
   * - ``spill_mix_errors``
     - A failed accumulator write of one spill and a failed accumulator read of another tenant's
       fill, beside other traffic and a failed MSI write
   * - ``spill_mix_reset``
     - Reset during a fill and a FORK walk, every counter read as 0, then the same work again
   * - ``spill_mix_halted``
     - Six jobs of 39 rows while one ring halts, another completion ring stops and weights change
   * - ``spill_mix_quantum``
     - Six short jobs at a ``QUANTUM`` of 16, so a weight-1 tenant needs 16 visits for one page
   * - ``spill_mix_save_moved``
     - Six jobs spill, every ``SAVE_BASE`` moves while no job is live, and they spill again into the
       new areas only
   * - ``spill_mix_shapes``
     - Spills of jobs of unusual shapes: empty prefixes, 63 rows, 33 nodes over 17 tokens
   * - ``spill_mix_save_unaligned``
     - Save areas 256 to 3,840 bytes past a 4 KiB boundary, so spill bursts are cut more often, with
       odd row counts
   * - ``spill_mix_ended``
     - Two jobs end while spilled after failed spill bursts and a third fails its fill.
       ``FILL_COUNT`` must trail ``SPILL_COUNT`` by exactly two
   * - ``spill_mix_free_errors``
     - FREE of two spilled jobs' sequences with a failed save-area read of one and a failed spill
       write of the other. No page stays charged
   * - ``spill_mix_draft_failure``
     - A draft-row write that fails while the job's spill runs. The job is not filled again, so
       ``FILL_COUNT`` must trail ``SPILL_COUNT`` by one
   * - ``*_resident``
     - The unspilled twins of the cases in ``dv/tests/twins.txt``, written by
       ``dv/scripts/twin_cases.py``

The runner also runs the memory model's self-test (legal random traffic with latency, stalls,
interleaving, reordering, error injection and held responses, and one breach of each rule), the
reference model alone over every case (its statuses against each ``expect``), and the golden
script's self-test.

Not covered at the ports
~~~~~~~~~~~~~~~~~~~~~~~~

These rules are inside the engine and are left to the unit testbenches and the assertions:

* Whether a spill or fill starts on a context with tickets in flight (DR-6).
* Whether a job at its last page is finalized or spilled. ``spill_last_page`` shows only that
  outputs, counts and counters stay right when a tenant becomes owed service near that page.
* A job that fails while spilled after a draft-row write fails, because the engine chooses the
  scratch pages.
* The free-list choice (block ``i`` from list ``(i + offset) mod 16``).

The start latency is seen at the ports through ``ARRAY_CYCLES``. A one-node TREE with an empty
prefix has exactly one array-busy cycle, so the register reads 1 once the job has started.

Unit testbenches of the control units
-------------------------------------

The ring front end, the walk engine, the completion unit, the sequence table and the KV fetch unit
each have a unit testbench in ``dv/unit``. Each one drives its unit at the unit's own ports,
predicts every result with its own model written from the Interface specification and the
Microarchitecture document, checks no internal signal, and runs in the simulator from a four-state
and from a random two-state start and in Verilator, on seeds 1 to 3. Run one with ``make
test-ring_fe``, ``make test-fork_cow``, ``make test-cpl``, ``make test-seq_table`` or ``make
test-kv_fetch``.

=============  ====================================================================================
Testbench      What it checks
=============  ====================================================================================
``ring_fe``    ``yr_ring_fe`` with ``yr_ring_fetch``. Four tenants' commands, one in twelve
               malformed, must be acted on in ring order, each as the ordered decode checks give
               for the table of the decision cycle. The commands between dispatch and retire never
               exceed the completion room. Two more phases fail descriptor reads and completion
               writes, which halt their rings until a ``CLEAR_HALT``, switch rings and the engine
               off for 1 to 900 cycles, and flush a ring twice while slow descriptor reads from
               before the flushes are still out. Every command must then be acted on exactly once,
               and the busy output must follow the reads and commands the unit has taken.
``fork_cow``   ``yr_fork_cow`` with ``yr_count_share``. FORK and FREE walks of 0 to 32,768 tokens
               with cache-only lines, stalls, read and write errors, counts at 255 and FREE of
               READING sequences. Child tables, counts, slot releases and the cycle of an empty
               walk's first update are checked, and a lane request must stay offered until taken.
``cpl``        ``yr_cpl``. Four sources deliver 4,500 outcomes over three phases of ring sizes,
               bases and MSI settings, with out-of-order responses and 4% errors. Every write is
               checked byte by byte.
``seq_table``  ``yr_seq_table`` with its cache idle. Four update ports and one lookup a cycle on 64
               sequences, with the drop of ``unless_draining`` updates on a DRAINING sequence.
``kv_fetch``   ``yr_kv_fetch`` with the read path. Pages of 1 to 16 tokens, table errors, foreign
               owners, stalls, a refusing count port and held tickets. Every request, refusal,
               ticket, AR and word is checked, and one phase resets the unit in mid-traffic.
=============  ====================================================================================

Only the top-level suite covers completion rings whose head and tail differ, ring resizing, table-faulted sequences and ``tree_pending_o``
in the front end, and full completion rings and ring-size changes with entries in flight in the
completion unit. The sequence table's cache has its own testbench. The stream's tag limit under
``hold_i`` is left to the read path testbench.

Planted faults
--------------

Whether the testbenches notice a wrong line of RTL is measured with planted faults, as the
Mutation testing document describes, and that document holds the table. ``make test`` runs every
planted fault against its test. The table has 101 rows (M01 to M102, without M50). Two are waived
(M25 and M45), one is proved equivalent (M34), and ``dv/mutants/known_survivors.txt`` lists none.
In the last run of ``bash .ci/run`` the other 98 were killed.

Formal proofs
-------------

The unit properties below are proved with SymbiYosys. Each proof reads the RTL of one unit with
Yosys's ``read_slang`` front end, together with a wrapper in ``formal/<unit>/``. The wrapper holds
reset in the first cycle, constrains the unit's inputs to what its neighbours may do, keeps shadow
state (counts of issued, delivered and retired items, and one beat, entry or chunk chosen freely
by the solver and followed through the unit) and states each property as an immediate assertion.
It also asserts helper invariants that tie the shadow state to the unit's registers, so that
k-induction closes. Yosys takes only immediate assertions or a clocked ``assert property`` of one
expression, so every property is written a second time as a concurrent assertion in the unit,
which runs in the simulator and in Verilator in ``make test``. The proofs' front end defines
``SYNTHESIS``, so the units' own concurrent assertions are not part of any proof.

.. code-block:: sh

   make formal

The target runs every ``formal/*/*.sby`` file, four at a time (``FORMAL_JOBS``), each under a
wall-clock limit of 520 s (``FORMAL_LIMIT``, with the SymbiYosys limit at 500 s), and prints one
line per proof with PASS or FAIL, its kind and its run time. A counterexample, an undecided
induction, an error or a time-out is a FAIL, and any FAIL makes the target exit with 1. Logs and
traces are placed in ``build/formal/<proof>/``.

An unbounded proof uses k-induction (``mode prove`` with the ``smtbmc`` engine). A bounded proof
(``mode bmc``) states its depth in its ``.sby`` file and shows only that no counterexample exists
within that many cycles from reset.

Sizes
~~~~~

A proof that needs smaller sizes lists them in a ``[sizes]`` section of its ``.sby`` file.
``formal/run.py`` then compiles a copy of ``yr_pkg`` with those constants in place of the package.
Every unit reads its sizes from the package, so the proved logic is the product's logic at the
smaller size. Module parameters are set by the wrapper. Wrappers also tie off payload bits that a
unit only passes through (AXI data above one bit, address bits above 4 KiB, write cookies and
access attributes). With ``COUNT_W`` set to 3, ``COUNT_MAX`` becomes 7, because the package gives
it as a constant cut to that width.

The ``sched_own`` proof reads its own versions of the scheduler's loader and spill engine from
``formal/sched_own/``. They have the ports of ``yr_sched_load`` and ``yr_sched_spill`` and drive
every output with a free value in every cycle, so the proof holds for any behaviour of those two
units. A change to the ports of either unit must be copied there.

Proved properties
~~~~~~~~~~~~~~~~~

Every proof in the table passed in the last run of ``bash .ci/run``. The k-induction proofs use
``smtbmc`` with Yices (``axi_wr`` and ``tree_mask``) or Bitwuzla, and the bounded proofs ABC ``bmc3``.
The depth of a k-induction proof is its induction length, and that of a bounded proof the number of
cycles from reset that it covers.

===============  ===========  =====  ==============================================================
Proof            Kind         Depth  Properties
===============  ===========  =====  ==============================================================
``axi_wr``       k-induction  10     ``yr_axi_wr`` at full size (6 clients, 8 tags). W never stalls
                                     inside a burst. No AW crosses 4 KiB. At most 8 writes are
                                     outstanding from grant to B, and no AW names a tag whose B is
                                     still due.
``rd_path``      bounded      14     ``yr_rd_path`` with 4 tags, 3 clients (the stream, setup and
                                     descriptor fetch, which keeps tag 3), 8-bit beats, 32-bit
                                     words and 64 words. Each client's words are delivered in issue
                                     order, the stream's K and V bursts in pair order. A chosen
                                     beat arrives exactly once, at its position. The last word of a
                                     burst has the burst's length. No grant or AR uses a tag whose
                                     burst is in flight or undelivered.
``tree_mask``    k-induction  12     ``yr_tree_mask`` with 8 nodes. For a tree well formed up to
                                     the current node, the bitmap equals the set reached by parent
                                     links, and every row kept for later nodes is right. The
                                     verdict is ``MALFORMED_TREE`` exactly when some node has a bad
                                     parent.
``cpl``          k-induction  4      ``yr_cpl`` with 2 tenants, 8-entry rings and 2 sources. Each
                                     ring's entries are written at consecutive positions with the
                                     right phase. The published tail counts the retired entries,
                                     and an entry is published only after its write response. The
                                     unit reports itself idle only with no entry or MSI left.
``ring_fe``      k-induction  6      ``yr_ring_fe`` with 2 tenants, 8-entry rings, 16 sequences and
                                     4 table slots. The used entries of a completion ring plus the
                                     commands in flight never exceed the ring's room, and a picked
                                     command keeps its room until it is consumed. The unit reports
                                     itself idle only with no command in flight.
``kv_move``      k-induction  2      ``yr_kv_write_move`` with 2 sources and a queue of 4 chunks. A
                                     chunk's write burst is requested only after every word of that
                                     chunk and every earlier chunk has arrived, and it has the
                                     chunk's length.
``page_quota``   k-induction  3      ``yr_page_alloc_quota`` with 4 tenants and 5-bit page counts.
                                     Each tenant's charge equals its unused reserve plus its taken
                                     and deferred pages, no grant takes a tenant past its limit,
                                     and no charge counter wraps. No reservation is accepted while
                                     held, and none is decided once the hold is answered.
``page_list``    bounded      12     ``yr_page_alloc_list`` with 2 tenants and 8 pages per list. No
                                     page is handed out while it is taken. The free list, the
                                     deferred lists, the release queue and the taken pages always
                                     hold exactly the pages handed out from the fresh range, and no
                                     length wraps. A chosen page is always in exactly one place,
                                     and leaves from the head exactly when it reaches it. No page
                                     handed out is at or above the pool size, also after a
                                     restart to a smaller pool.
``bt_wb``        k-induction  10     ``yr_bt_cache_wb`` with 4 entries and 16 sequences. A line
                                     loaded into a chosen entry stays there unchanged, as the
                                     newest and only copy of its line, until a B without error or a
                                     drop by the cache. A search finds it, and its write-back
                                     carries the line's address and data.
``page_alloc``   bounded      18     ``yr_page_alloc`` with its count, take, list and charge units,
                                     4 tenants, 2 lists of 2 pages, 3-bit counts, 1 update lane and
                                     the debug port. No page is taken while held, and every page
                                     released is held by its owner with a count of 0. Each list's
                                     pages are conserved. Every increment and decrement leaves the
                                     count, owner, overflow and release flag of the counting rule.
                                     Each page freed by a lane reaches its list. No page taken is
                                     at or above the pool size, also after a restart.
``page_charge``  bounded      18     The ``page_alloc`` design. Each tenant's charge equals its
                                     unused reserve plus its held and deferred pages and the pages
                                     freed in the cycle before, and never exceeds its limit. Its
                                     deferred count equals the pages waiting for it, plus the
                                     deferred pages freed in the cycle before.
``bt_cache``     bounded      32     ``yr_bt_cache`` with its tags and write-back buffer, 2 buffer
                                     entries, 4 sequences, 2 sets of 2 ways, 2 entries per line and
                                     1 client. A chosen line, with the entries the client has
                                     written, is always in the cache, in the newest buffer copy or
                                     in memory until a probe invalidates it. While cached, its RAM
                                     word holds those entries, and a clean line is also held by the
                                     newest buffer copy or by memory. A read returns the written
                                     entry.
``sched_own``    k-induction  6      ``yr_sched`` with ``yr_sched_job``, ``yr_sched_ctx`` and
                                     ``yr_sched_issue``, 16 tenants, 4 contexts, 16 sequences,
                                     2-bit weights and 4-bit ``QUANTUM`` and ``STINT``, with the
                                     loader and spill engine free. A busy context has exactly one
                                     owner, its recorded one, and a free context none. Owner and
                                     busy flag change only by a claim, and the flag falls only when
                                     the holder retires or ends its spill. A claim of a busy
                                     context is a takeover of a context whose spill has started. No
                                     spill, claim or finalize meets a context with a ticket in
                                     flight. Only a streaming, draining or primed job holds
                                     tickets, and a job that unlocks or retires has no ticket in
                                     flight and no primed page.
``sched_round``  k-induction  3      ``yr_sched_issue`` with 16 tenants, 2-bit weights, 6-bit
                                     ``QUANTUM`` and 8-bit ``STINT``. While a tenant stays ready,
                                     the other tenants start at most 2 (N - 1) visits before it is
                                     picked again (N tenants). Its deficit stays above -(``STINT``
                                     + 512), and it is credited at most ceil((``STINT`` + 512) /
                                     (``WEIGHT`` x ``QUANTUM``)) regular visits before its next
                                     page.
===============  ===========  =====  ==============================================================

The ``ring_fe`` proof lets software free only published entries. Software that takes an entry
by its phase bit can free it before the published tail moves, so the concurrent assertion also
accepts a head that runs ahead of that tail by up to the commands in flight, and the proof gives
nothing for that case.

The primed page of a new job goes out only while its tenant's deficit is not negative, so it
lowers the deficit by at most one page (256). A stint that starts after it can still charge
``STINT`` and one page more, which sets the floor of ``sched_round`` at -(``STINT`` + 512), as in
the unit's ``a_deficit_floor``. A cover run of the wrapper reaches a deficit below -(``STINT`` +
256) in 12 steps.

The ACCEPT argument of the KV write document combines the ``kv_move`` property with the rule that
rows move down in ascending order, which is a property of the command context and is not proved.

Assumptions
~~~~~~~~~~~

The proofs rest on these input constraints, each kept by the neighbouring unit and most checked by
the unit's own assertions:

* Requests hold their payload until taken, and clients offer their write beats once granted.
* Bursts are beat aligned and stay within 4 KiB, and the memory returns a burst's beats in order
  with ``RLAST`` on the last and answers only open tags.
* Ring sizes are powers of two and do not change, retires come only for commands in flight, and
  the host moves a completion ring's head only up to its tail.
* The read path returns a client's words in issue order.
* The page allocator's other parts take pages only against a reservation and free only taken
  pages. For ``page_list``, a page is released only while taken and into a queue with room, a take
  waits for a ready list and never meets a splice, a splice follows its announcement by one cycle,
  and the pool holds no more pages than the lists can name. The pool grows at any time and shrinks
  only at a restart, which comes while no page is taken or deferred and meets no take or release.
* For ``bt_wb``, the cache takes only a free entry for a line with no copy left in the buffer,
  loads the data one cycle after the tag and drops only the newest copy, and the write port
  answers each write once, after its beat.
* For ``page_alloc`` and ``page_charge``, a count update names a taken page whose count covers
  every decrement in flight. A restart comes while no page is taken or deferred and no take or
  update waits, for ``page_charge`` also while every charge is 0 and the reservations are held. ``page_charge`` also assumes that a take spends a reservation and a
  release returns only unused reserve, as ``page_quota`` proves. ``page_alloc`` leaves takes
  unconstrained and reaches its first release at step 9. Reads are not compared, because they may
  race a take or release.
* For ``bt_cache``, each sequence has its own table slot, ``no_fill`` is set for the chosen line
  only before its first write, a fill answers its own request once with memory's value, and memory
  takes a write-back's data at its B without error. Only written entries are compared, and the
  check pauses in the cycle in which an eviction's data or an install's RAM write is on its way.
  The undefined bits of out-of-range part selects are replaced with free values for ABC, which
  only widens what the solver may choose.
* For ``sched_own``, the arrays and the KV fetch unit report a page's outcome only for a context
  with a ticket in flight, the finalize unit completes only a finalize it was given, and the KV
  write path reports a job's draft rows written at most once, after its reservation. Every other
  input, and every output of the loader and spill engine, is free. Those outputs are driven by free
  values before the design is flattened, because left undriven they would be folded to constants.
* For ``sched_round``, ``WEIGHT``, ``QUANTUM`` and ``STINT`` are fixed after reset with every
  weight and ``QUANTUM`` above 0. The inputs of ``yr_sched_issue`` follow the job table and the
  arrays: a tenant with an active context or owed service is backlogged, a stream starts only on an
  idle context of a tenant with no other active context and outside its own visit, with 1 to 16
  tokens on its last pages, a context is parked only when drained and not visited, page outcomes
  name contexts with tickets, and a fill names a tenant with no active context that is neither
  visited nor interrupted. A tenant is ready when its job has a streaming context that is neither stopped nor
  marked to drain. A start that keeps the cursor names a context primed for the same tenant that
  has kept ``prime_ok_i`` high, and every other start finds its context without tickets and not
  primed, in the one context that its tenant's job holds. ``sched_own`` proves the first of these
  two rules (``start_kept``). The second rests on other ``sched_own`` properties
  (``claim_drained`` among them), because written as assertions of ``sched_own`` it did not close
  by induction at depth 6.

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

The concurrent forms of the proved properties run in these unit testbenches.

=======================  =========================  ================================================
Unit                     Make target                Assertions
=======================  =========================  ================================================
``yr_axi_wr``            ``test-axi_wr``            ``w_no_stall_in_burst_a``, ``aw_in_4k_a``,
                                                    ``writes_outstanding_a``, ``aw_tag_not_open_a``
``yr_rd_path``           ``test-rd_path``           ``a_word_of_issued_burst``,
                                                    ``a_burst_beats_in_order``,
                                                    ``a_ar_tag_not_open``
``yr_tree_mask``         ``test-sched``, top level  ``a_bitmap_is_closure``, ``a_malformed_refused``
``yr_cpl``               ``test-cpl``               ``a_entry_in_ring_order``,
                                                    ``a_tail_in_ring_order``,
                                                    ``a_published_after_write``
``yr_ring_fe``           ``test-ring_fe``           ``a_consume_within_room``
``yr_kv_write_move``     ``test-kv_write``          ``a_write_after_read``
``yr_page_alloc_list``   ``test-page_alloc``        ``held_over_fresh_a``, ``fresh_over_a``,
                                                    ``pop_queued_a``, ``pop_outside_pool_a``
``yr_page_alloc_quota``  ``test-page_alloc``        ``held_busy_a``, ``held_grant_a``
``yr_page_alloc``        ``test-page_alloc``        ``a_take_held``, ``a_release_held``,
                                                    ``a_release_per_list``, ``a_pages_conserved``,
                                                    ``a_over_limit``, ``a_count_wraps``
``yr_bt_cache_wb``       ``test-bt_cache``          ``a_line_kept``, ``a_line_found``
``yr_bt_cache``          ``test-bt_cache``          ``a_dirty_evicted``, ``a_drop_by_invalidate``,
                                                    ``a_stuck_victim_dirty``
``yr_sched``             ``test-sched``             ``a_ctx_one_owner``, ``a_ctx_two_owners``,
                                                    ``a_ctx_owned``, ``a_ctx_freed_by_holder``,
                                                    ``a_owner_by_claim``, ``a_busy_by_claim``,
                                                    ``a_claim_takeover``, ``a_fin_open_drained``
``yr_sched_ctx``         ``test-sched``             ``a_spill_drained``, ``a_claim_drained``
``yr_sched_job``         ``test-sched``             ``a_fin_drained``, ``a_state_holds_ctx``,
                                                    ``a_state_no_ctx``, ``a_fin_state_issued``
``yr_sched_issue``       ``test-sched``             ``a_turn_bound``, ``a_deficit_floor``,
                                                    ``a_credit_bound``, ``a_load_own_context``
=======================  =========================  ================================================

Each unit's assertions check its proved properties, with these differences:

* The free list does not know which pages are taken, so its assertions check a weaker form: the
  pages in its lists and release queue never exceed those handed out from the fresh range, the
  fresh range never passes the list's pages, and the head is never taken while the same page
  waits in the release queue.
* The page allocator marks each page it takes and clears the mark at the release, and reads only
  the marks of pages below their list's fresh counter, because the marks are not reset.
  ``a_count_wraps`` checks only that an overflow leaves the count at its maximum and a release at
  0, because the counting rule needs the references that the clients hold. ``a_over_limit``
  checks a growing charge only once the limit has stayed unchanged for seven cycles, because a
  grant uses the limit of six cycles before.
* The cache's assertions check only how a line leaves it: a valid dirty line is replaced only by
  an eviction into the write-back buffer, a line is dropped only by an invalidating probe, and an
  install that gives up on a victim whose tenant's buffer entry is busy leaves that victim valid
  and dirty. The line's data, and the address and data of a write-back, are compared in the
  proofs only.
* The scheduler's assertions check every tenant at once, where ``sched_round`` follows one chosen
  tenant. Because the testbench changes ``WEIGHT`` and ``STINT`` between phases, the deficit floor
  and the credit bound use the largest ``STINT`` seen since reset and the smallest credit since
  the tenant's last page. A fill that meets the tenant's interrupted visit suspends both checks of
  that tenant until its deficit is positive again.

Results
~~~~~~~

Every proof was run once against a planted fault in a copy of the tree, and each fault made its
proof fail, either with a counterexample at the step given or with an induction that failed. Where
the induction failed, the base case found no counterexample within its depth, and the proof ended
as FAIL because it was undecided. The failing property is given where the proof named it.

===============  =========  =======================================================================
Proof            Fails at   Planted fault
===============  =========  =======================================================================
``axi_wr``       step 7     W input held off two beats before the end of every burst
                            (``w_never_stalls_in_burst``)
``cpl``          induction  An entry published without waiting for its write response
``kv_move``      induction  A write burst started one word early
``page_quota``   induction  A grant allowed one page past the limit
``page_quota``   induction  A hold answered while a decision is under way (``held_idle``)
``rd_path``      step 5     Tag 1 granted even while busy (``tag_not_reused``)
``ring_fe``      induction  Room check of ``>=`` in place of ``>``
``tree_mask``    step 5     A parent equal to its own node accepted (``malformed_refused``)
``page_list``    step 7     A splice that leaves the tenant's deferred length in place
                            (``pages_conserved``)
``page_list``    step 6     A restart that leaves the fresh counter in place (``chosen_unborn``)
``bt_wb``        step 9     An entry freed by a B with an error (``line_kept``)
``page_alloc``   step 14    An increment at the largest count that adds one instead of reporting an
                            overflow (``count_exact``)
``page_charge``  step 16    Deferred frees reported to the charges as plain frees
                            (``deferred_exact``)
``bt_cache``     step 25    A dirty victim replaced without being evicted into the write-back
                            buffer (``line_below``)
``sched_own``    induction  A spill started without the check that its context has no ticket in
                            flight (``spill_drained``)
``sched_round``  induction  A jump that leaves its tenant newly backlogged
``sched_round``  induction  A stint that does not count the cost it charges (``stint_sum``)
``sched_round``  induction  A new job's first page loaded at its claim without the debt test
                            (``prime_paid``)
===============  =========  =======================================================================

Not proved
~~~~~~~~~~

These properties are proved only within a bound, or not at all, and beyond that only their unit
and top-level testbenches check them:

* Page allocator: ``page_alloc`` and ``page_charge`` hold only for 18 cycles from reset. The first
  release comes at step 9 and the first page taken back from the free list at step 11, so only a
  few cycles of reuse are covered. ABC ``pdr`` ran 15 minutes on each without a result. The free
  list alone (``page_list``) is bounded to 12 cycles, because step 13 took the solver more than
  seven minutes and ABC ``pdr`` proved none of its assertions within 500 s.
* Scheduler: ``sched_own`` leaves the loader and the spill engine free, so it says nothing of their
  own rules, such as the spill reading only the victim's rows or a fill writing only what a spill
  saved. The service bound is proved on ``yr_sched_issue`` alone with its inputs constrained, only
  while no interrupted tenant is filled, and in visits and credits rather than cycles.
* Block-table cache: ``bt_cache`` holds only for 32 cycles from reset. No trace of that length
  writes the chosen line, evicts it and has its write-back answered, so that step is covered by
  ``bt_wb`` alone. ABC ``pdr`` ran seven minutes on the cache proof without a result.
* ``rd_path`` is bounded to 14 cycles from reset, which covers a few short bursts of each client
  but not the stream's longer bursts or a full buffer. k-induction did not close within the time
  limit without many more helper invariants.
* At the full widths of ``WEIGHT``, ``QUANTUM`` and ``STINT``, ``sched_round`` did not finish
  within 420 s, so it is proved at the reduced widths of its table row.

Coverage
--------

Every Verilator run of ``make test`` counts line and branch coverage and the cover points. Each
run writes its own file (``build/unit/<unit>/coverage_<seed>.dat`` and
``build/dv/top/run/<case>/coverage.dat``), also when it fails. ``make coverage`` runs no
simulation. It merges those files with ``verilator_coverage`` and prints the figures. It fails
when the file of any case or seed is missing, when lines or branches are below 90%, or when a cover
point is missed without a reason in ``dv/tests/coverage_exclusions.txt``. The full report, with
the points not hit, is placed in ``build/coverage/report.txt``.

.. code-block:: sh

   make test       # writes the coverage files
   make coverage   # merges them and judges the figures

Set ``COVERAGE=0`` to build without coverage, as the planted-fault runs do. Coverage is counted in
Verilator only, because the simulator counts none.

The figures count Verilator's coverage points in every file under ``rtl/`` except the macro models
in ``rtl/macros``, which do not ship. A line point is a block of statements that run together, and
a branch point is one arm of an ``if``, a ``case`` item or a ``?:``. A point of a module with
several instances counts as hit when any instance hit it. The engine build of the top-level cases
leaves the floating-point primitives, the adder trees, the array lanes and the packages out of its
coverage (``dv/top/coverage.vlt``), because they run in every cycle and slow every case. The
points of the primitives, trees and lanes are counted in the ``fp_*`` and ``datapath`` unit
testbenches instead, so no point of the shipped RTL leaves the figures.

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
     - every point hit or listed with its reason
     - ``make coverage``

The figures come from the last run of ``bash .ci/run``, over the three seeds of every unit
testbench and every top-level case.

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
