Scheduler
=========

``yr_sched`` runs the TREE jobs. It holds one job per tenant and four job contexts, sets each job
up (parent array, query rows and ancestor masks), asks the KV write unit for the draft rows, issues
the job's pages to the KV fetch unit, finalizes the outputs, and retires and completes the job. It
also owns the sequence lock changes of a running job, and it tells the allocator and the walk
engine which tenant has a live job on which sequence.

When more jobs are live than there are contexts, a job between pages can lose its context to a
spill, which writes its accumulator rows and row statistics to its tenant's save area, and get a
context back by a fill, which reads them again, reloads the query rows and rebuilds the ancestor
masks from the job's own copy of its parent array. Any number of tenants up to 16 share the
stream this way.

Ports
-----

Every channel is a valid and ready handshake carrying a ``yr_pkg`` type, except the scratch
events, page refusals, ticket and finalize completions and tree-mask nodes, which have no ready
and are taken in the cycle they are valid.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``quantum_i``, ``stint_i``, ``weight_i``
     - in
     - 16, 16, 16 x 8
     - ``QUANTUM``, ``STINT`` and each tenant's ``WEIGHT``
   * - ``save_base_i``
     - in
     - 16 x ``addr_t``
     - ``SAVE_BASE`` per tenant
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - ``dispatch_t``
     - TREE dispatch from the ring front end, sequence already locked BUSY
   * - ``has_job_o``
     - out
     - 16
     - Tenant has a job, from the cycle after dispatch to the cycle after its retire is taken
   * - ``job_live_o``, ``job_seq_o``
     - out
     - 16, 16 x ``seq_t``
     - Tenant has a live job and its sequence, from the cycle after dispatch to the cycle after
       its retire is taken
   * - ``tree_pending_i``
     - in
     - 16
     - Tenant without a job has a TREE at its ring head that has not been found waiting on its
       sequence
   * - ``hold_o``
     - out
     - 1
     - Hold the stream to 9 read tags and the preempted contexts to 3 pages in flight
   * - ``seq_lock_i``
     - in
     - 512 x ``lock_e``
     - Lock flops of every sequence
   * - ``upd_valid_o``, ``upd_ready_i``, ``upd_o``
     - out, in, out
     - ``seq_upd_t``
     - Lock updates, always with ``write_lock`` and ``unless_draining`` set
   * - ``rd_req_*``, ``rd_word_*``
     - out, in
     - ``rd_req_t``, ``rd_word_t``
     - The ``RD_SETUP`` read client
   * - ``tm_*``
     - out, in
     - see ``yr_tree_mask``
     - Parent array to the tree-mask generator, ancestor rows and verdict back
   * - ``scratch_valid_o``, ``scratch_ready_i``, ``scratch_o``
     - out, in, out
     - ``scratch_req_t``
     - Reserve and write the draft rows of a job
   * - ``scratch_release_valid_o``, ``scratch_release_ready_i``, ``scratch_release_o``
     - out, in, out
     - ``scratch_req_t``
     - Release the draft rows of an aborted job
   * - ``scratch_rsp_valid_i``, ``scratch_rsp_i``
     - in
     - ``scratch_rsp_t``
     - SCRATCH_RESERVED, SCRATCH_WRITTEN and SCRATCH_RELEASED events, matched to a job by sequence
   * - ``scratch_abort_o``
     - out
     - one bit per tenant
     - The tenant's job has aborted
   * - ``page_valid_o``, ``page_ready_i``, ``page_o``
     - out, in, out
     - ``page_req_t``
     - Stream pages to the KV fetch unit
   * - ``page_fail_valid_i``, ``page_fail_i``
     - in
     - ``page_fail_t``
     - A page refused by the KV fetch unit
   * - ``ticket_done_valid_i``, ``ticket_done_i``
     - in
     - ``stream_done_t``
     - A page retired by the arrays, with its error flag
   * - ``fin_valid_o``, ``fin_ready_i``, ``fin_o``
     - out, in, out
     - ``fin_req_t``
     - Finalize a context into ``out``
   * - ``fin_done_valid_i``, ``fin_done_i``
     - in
     - ``stream_done_t``
     - Output rows written and acknowledged, with the error flag
   * - ``q_wr_*``, ``mask_wr_*``
     - out, in
     - ``q_wr_t``, ``mask_wr_t``
     - Query and mask rows of a context
   * - ``stat_rd_*``, ``stat_rsp_*``, ``acc_rd_*``, ``acc_rsp_*``
     - out, in
     - ``ctx_row_t``, ``row_stat_t``, 4,096 bits
     - Spill reads of a context's row statistics and accumulator rows
   * - ``stat_wr_*``, ``acc_wr_*``
     - out, in
     - ``stat_wr_t``, ``acc_wr_t``
     - Fill writes of row statistics and accumulator rows
   * - ``spill_req_*``, ``spill_beat_*``, ``spill_rsp_*``
     - out, in
     - ``wr_req_t``, ``wr_beat_t``, ``wr_rsp_t``
     - The ``WR_SPILL`` client of the AXI write port
   * - ``retire_valid_o``, ``retire_ready_i``, ``retire_o``
     - out, in, out
     - ``retire_t``
     - Job retire to the allocator (deferred-list splice)
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out, in, out
     - ``done_t``
     - TREE completion
   * - ``loading_o``
     - out
     - 4
     - Context claimed by a setup or fill whose query and mask rows are not all written yet
   * - ``release_ctx_o``, ``release_stat_o``, ``release_acc_o``
     - out
     - ``ctx_t``, 64, 64
     - Context being spilled, and for each row whether the spill has read its statistics and its
       accumulator row, all set when no spill runs
   * - ``spill_event_o``, ``fill_event_o``
     - out
     - 1, 1
     - One-cycle pulse for every spill and every fill started

Job states
----------

Each tenant's entry of the job table steps through the states below. A state that needs a shared
port (lock update, scratch request, release, finalize, retire, completion) asks for it, and the
port takes one job at a time by round robin, so the payload is held stable until the handshake.

.. list-table::
   :header-rows: 1

   * - State
     - The job waits for
     - Next
   * - ``J_FREE``
     - A dispatch
     - ``J_CTX``
   * - ``J_CTX``
     - A free context and the setup engine
     - ``J_SETUP``
   * - ``J_SETUP``
     - The end of setup
     - ``J_RESERVE``, or ``J_SETTLE`` on a failure
   * - ``J_RESERVE``, ``J_RESERVING``
     - The scratch request to be taken, then SCRATCH_RESERVED
     - ``J_START``, or ``J_SETTLE`` on a failed reservation
   * - ``J_START``
     - The stream start, one job a cycle
     - ``J_STREAM``, or ``J_DRAIN`` on an abort
   * - ``J_STREAM``
     - The last page to be issued and its context to have no ticket in flight, or a spill
     - ``J_FIN``, ``J_SPILL``, or ``J_DRAIN`` on an abort
   * - ``J_SPILL``
     - The end of its spill, which frees the context
     - ``J_SPILLED``, or ``J_DRAIN`` on an abort or a write error
   * - ``J_SPILLED``
     - A free context and the loader, as the next fill
     - ``J_FILL``, or ``J_DRAIN`` on an abort
   * - ``J_FILL``
     - The end of its fill
     - ``J_START``, or ``J_DRAIN`` on an abort or a read error
   * - ``J_FIN``, ``J_FINISHING``
     - The finalize request to be taken, then its completion
     - ``J_WRITTEN``, or ``J_DRAIN`` on an abort
   * - ``J_WRITTEN``
     - SCRATCH_WRITTEN and the READING update
     - ``J_DONE``, or ``J_DRAIN`` on an abort
   * - ``J_DRAIN``
     - No ticket in flight, SCRATCH_WRITTEN, and the READING update if one is due
     - ``J_LOCK``
   * - ``J_LOCK``, ``J_CHECK``
     - The BUSY update, then one cycle to read the lock
     - ``J_DONE`` if DRAINING, else ``J_RELEASE``
   * - ``J_RELEASE``, ``J_RELEASING``
     - The release request to be taken, then SCRATCH_RELEASED
     - ``J_DONE``
   * - ``J_SETTLE``
     - No primed page left to load on its context, and no ticket in flight
     - ``J_DONE``
   * - ``J_DONE``
     - The completion to be taken
     - ``J_UNLOCK``
   * - ``J_UNLOCK``
     - The IDLE update
     - ``J_RETIRE``
   * - ``J_RETIRE``
     - The retire to be taken
     - ``J_FREE``

``cmd_ready_o`` is high while the dispatched tenant's entry is ``J_FREE``, and low in reset and in
the first cycle after it. The ring front end does not dispatch a second TREE of a tenant while
``has_job_o`` is high, so a dispatch is normally taken at once.

Setup
-----

When a context is free and the loader is idle, one waiting job (round robin over tenants) claims
the lowest free context. A new job always goes before a fill. The loader runs one setup or fill
at a time.

The engine first reads the parent array as one burst of ``ceil(nodes / 32)`` beats at ``par``,
then the R = ``nodes x grp`` query rows at ``q + 256 r`` in bursts of up to 8 rows (64 beats) that
are cut at every 4 KiB boundary. The read client returns its words in request order. The parent
word goes to the tree-mask generator, whose parent ``n`` is byte ``n`` of the word, and is written
at the tenant's index into the parent store, which holds one word of 512 bits for each of the 16
jobs. This is the only read of ``par`` in the life of a job. Each query row
arrives as two words and is written to the context as one ``q_wr`` (word 0 holds dimensions 0 to
63 in the low half). The generator returns one node per cycle with no back-pressure, so each
node's ancestor row is kept in a 64 x 64 store, and rows ``n grp`` to ``n grp + grp - 1`` of the
context mask are written from it, one row per cycle.

Setup ends when every word has been taken, the generator has given its verdict and every query and
mask row has been written. A read error gives AXI_ERROR, which wins over MALFORMED_TREE because the
parent array is then meaningless. A failed setup has no side effect. The job completes with the
status, then sets the lock IDLE, retires and frees its context.

Draft rows
----------

After a good setup the job sends its scratch request (tenant, sequence, the entry read at
dispatch, ``kn``, ``vn`` and ``nodes``). Scratch events are registered on arrival and matched to
the live job of their sequence. SCRATCH_RESERVED with OK makes the job runnable. Any other status
(QUOTA_EXCEEDED or POOL_EMPTY) fails the job as a failed setup does. SCRATCH_WRITTEN with OK sets
the sequence READING, unless the job is already aborting, and SCRATCH_WRITTEN with an error aborts
the job.

The abort flag of every job goes to the KV write unit as well (``scratch_abort_o``). A job that
fails during its setup or reservation, for example on its primed first page, therefore makes its
draft reservation end with AXI_ERROR without a copy-on-write, and the job keeps the status of its
first failure. A refused reservation still gives QUOTA_EXCEEDED or POOL_EMPTY, which the
Interface specification orders before the failures of the job.

Page issue
----------

A runnable job issues its prefix pages, then its tree pages, in this order.

.. list-table::
   :header-rows: 1

   * - Page
     - ``tree``
     - ``block``
     - ``key_addr``, ``value_addr``
     - ``node_base``
     - ``tokens``
   * - Prefix ``b``, ``0 <= b < ceil(L / 16)``
     - 0
     - ``b``
     - 0
     - 0
     - 16, the last ``L - 16 b``
   * - Tree ``m``, ``0 <= m < ceil(nodes / 16)``
     - 1
     - 0
     - ``kn + 4096 m``, ``vn + 4096 m``
     - ``16 m``
     - 16, the last ``nodes - 16 m``

Every page also carries the context, tenant, sequence, table slot and ``rows_m1 = R - 1``.
``first`` is set on the job's first page and ``last`` on its last, which is always a tree page.
An empty prefix (L = 0) starts with tree page 0.

A page holds a ticket from the cycle it is loaded into the page register until a
``ticket_done`` or a ``page_fail`` names its context. The scheduler keeps a count per context and
loads a page only while these rules hold:

* at most 4 tickets are in flight over all contexts, and at most 3 while a tenant without a job
  has ``tree_pending_i`` set or a new job waits in ``J_CTX``, so that a ticket is free for the new
  job's first page,
* while ``hold_o`` is high, the context has fewer than 3 tickets in flight,
* the page register is empty and the previous page has been charged.

A new job's first page does not wait for a visit. In the cycle after the job claims its context,
the job starts the context's stream cursor as primed (``start_prime_o`` of ``yr_sched_job``), and
the issue unit loads that one page as soon as the page register is free and fewer than 4 tickets
are in flight, ahead of any page of the visit in progress. Its cost is charged to the new job's
tenant as for any page. A tenant whose deficit is below zero gets no such page: its first page
waits for its visit, as every later page does. Without this rule a tenant of one-page jobs would
be served at each claim whatever its deficit, and its deficit would fall without bound. The
setup, the reservation and the stream start then follow as usual,
and the stream start keeps the primed cursor (``start_keep_o``) instead of loading it again. A
job whose setup or reservation fails waits in ``J_SETTLE`` until the issue unit has dropped or
loaded the primed page (``primed_o`` of ``yr_sched_issue``) and that page's ticket is back, and
only then asks to unlock its sequence. The primed page can still be loaded in the first two cycles
after the failure, because the issue unit sees the job's state through a register. An earlier
unlock would let the next command of the sequence complete ahead of the failed TREE.
The primed page can also fail while the job waits in ``J_SETTLE``. The failure still sets the
job's abort flag, but the job keeps the status of its failed setup or reservation, because the
Interface specification orders MALFORMED_TREE, QUOTA_EXCEEDED and POOL_EMPTY before the failures
of the job's own transfers.
The primed page reaches the QK array before the job's query and mask rows are written, and the
array holds its ticket until they are (see the Datapath document). Its read bursts are marked
at their grant, and the read path keeps their words in its buffer while the context is loading
(see the Read path document). Without that, a word of the held page would wait at the read
path's shared output and block the setup's own words, and the engine would stop.

The scheduler therefore loads at most one page every three cycles, which is well above the rate of
the KV fetch unit.

Service order
-------------

Pages are shared by deficit round robin over tenants. Each tenant has a signed deficit in array
cycles, which saturates at its largest value and may go negative. A page costs the larger of its
array cycles and its read beats, ``max(R x ceil(tokens / 4), 16 x tokens)``, charged when the page
is loaded. A full page therefore costs 256 for any R up to 64.

A visit starts by adding ``WEIGHT x QUANTUM`` to the tenant's deficit (three cycles: pick,
multiply, add). It issues the tenant's pages while the deficit is positive and the job has pages
left, and then passes to the next tenant in index order that has a runnable job. A visit without
a stint therefore charges less than its carried deficit plus ``WEIGHT x QUANTUM`` plus the cost of
its last page, and ends with a deficit of 0 or below unless its job ran out of pages, aborted or
was interrupted. A visit that finds the page limits reached waits for a ticket to come back. When
the pick wraps around past the highest index, a round ends, and every tenant that had no job at
any time during that round gets a deficit of 0 and is marked newly backlogged. At reset every
tenant is newly backlogged.

A newly backlogged tenant whose job becomes runnable takes the next page decision: the current
visit is interrupted, the new tenant gets a visit of its own with its credit, and the interrupted
visit then resumes without new credit. The mark is cleared when the jump is taken, so a tenant
jumps at most once per round, and a tenant that sends short jobs back to back keeps its deficit
and its place in the round (DR-7).

A jump does not move the round. The issue unit keeps the round's place (``place_q``), the tenant
last picked in turn, and the pick after a jump goes on from it. A jump that comes between two
visits therefore passes over no tenant, and a tenant that stays ready is picked within
2 (N - 1) visits of other tenants, N being the number of tenants (``a_turn_bound``). While an
interrupted visit waits to resume, its tenant counts as the next visit (``next_tenant_o``), so the
spill-ahead rule keeps its context.

Stints
~~~~~~

A fill marks its tenant as due a stint. When the next visit of that tenant starts to serve, the
mark moves to the visit, and the visit then goes on while the deficit is positive or the cost
charged in the visit is below ``stint_i``. The deficit is charged for every page as usual, so a
stint that runs past the deficit leaves it negative, and the tenant's following visits end in
``V_WAIT`` with the credit added until the deficit is positive again. A newly backlogged tenant
that cuts into a stint saves the stint flag and the cost so far with the interrupted visit, and
the resumed visit takes them back. With ``stint_i`` at 0 the comparison never holds and every
visit ends with its deficit.

Between jobs
~~~~~~~~~~~~

``yr_sched_job`` flags a tenant as between jobs (``between_o``) from the cycle its job's last page
is issued until the job is done, and again while a new job waits in ``J_CTX``, sets up or waits
for its reservation. ``yr_sched`` adds the tenants without a job that have ``tree_pending_i`` set.
Unless the tenant is newly backlogged, the visit logic keeps such a tenant in the round. Its visit
is credited in ``V_ADD`` and leaves ``V_WAIT`` at once without waiting for the job, and the
deficit it keeps is the larger of its old deficit and one visit's credit whenever the credit
would take it above that.

Hold
----

``hold_o`` is a register. It is high in the cycle after any cycle in which a tenant without a job
has ``tree_pending_i`` set, a job is between claiming its context and the answer to its
reservation, or a job is in its fill. A job that waits for a free context does not count, because
it does not read yet. The
KV fetch unit then limits the stream to 9 read tags, and the scheduler loads a page of a context
only while that context has fewer than 3 tickets in flight.

Finalize and retire
-------------------

When a job's last page has been loaded and its context has no ticket in flight, the job sends
``fin`` (context, ``rows_m1``, ``out``) and waits for ``fin_done``. It then waits for
SCRATCH_WRITTEN and its READING update, and retires in this order:

#. The completion is sent (TREE, the descriptor's index and sequence, the status, length L).
#. Once it is taken, the lock is set IDLE. The sequence table drops the update if a FREE has made
   the sequence DRAINING, and the FREE then owns the sequence.
#. The retire is sent to the allocator, which splices the tenant's deferred pages.
#. In the cycle after the retire is taken, the context is free, and ``job_live_o`` and
   ``has_job_o`` fall, so a parked FREE of the sequence can finish.

The completion goes first so that no later command of the sequence can be dispatched, or a parked
FREE finish, before the completion unit holds the TREE's entry.

Aborts
------

A job aborts on the first of these events. Later events leave the status unchanged.

.. list-table::
   :header-rows: 1

   * - Event
     - Status
   * - ``page_fail`` of the job's context
     - the status it carries (FOREIGN_SEQUENCE or AXI_ERROR)
   * - ``ticket_done`` of the job's context with ``err``
     - AXI_ERROR
   * - ``fin_done`` of the job's context with ``err``
     - AXI_ERROR
   * - SCRATCH_WRITTEN with a status other than OK
     - that status

An aborting job issues no more pages. It waits until its context has no ticket in flight, any
finalize has finished, SCRATCH_WRITTEN has arrived and a READING update already due has been made,
so that no array and no draft-row write still uses the context or the scratch pages (DR-6). It then
sets the lock BUSY with ``unless_draining`` and reads the lock one cycle after the update is taken.

* If the lock is DRAINING, a FREE has already released the pages, so the job only retires, frees
  its context and completes with its status (DR-2).
* Otherwise the job sends its scratch request again on the release port. The KV write unit
  releases the draft pages wholly beyond L, keeps a committed copy-on-write page, sets S = 0 and
  answers SCRATCH_RELEASED. The job then sets the lock IDLE, retires and completes.

The BUSY update keeps a FREE from taking the sequence between the lock read and the release.

.. list-table:: Lock updates of a job
   :header-rows: 1

   * - Outcome
     - Updates, in order
   * - Completed
     - READING, IDLE
   * - Failed setup or reservation
     - IDLE
   * - Aborted after SCRATCH_WRITTEN with OK
     - READING, BUSY, IDLE
   * - Aborted before SCRATCH_WRITTEN, or by it
     - BUSY, IDLE
   * - Aborted while DRAINING
     - READING, BUSY (dropped by the table)

Spill and fill
--------------

``yr_sched_ctx`` decides which job gets a context and which context is spilled. The save-area
layout and the rules seen at the ports are given in the Interface document (Scheduling, Spill and
fill). This section covers how the scheduler follows them.

A spill is wanted when no context is free, no spill is running, and either a new job waits in
``J_CTX``, a tenant without a job has ``tree_pending_i`` set, or a fill is due. Which context goes
depends on the reason.

Without a new tenant the spill is a spill ahead. The fill due is the one chosen for the next claim
(below), and the victim is the context whose owner lies furthest ahead of the current visit's
tenant in round order, counted as ``owner - tenant`` modulo 16, among the contexts that meet all of
these rules:

* its job is in ``J_STREAM``, not aborting, and its last page has not been issued,
* it is not the context of the visit in progress or of the tenant being picked, and its tenant is
  neither the current visit's nor the next one's (``next_tenant_o`` of ``yr_sched_issue``),
* its tenant comes after the tenant to be filled, since pushing out a tenant that is served before
  the filled one gains nothing,
* its tenant is not newly backlogged, since such a tenant is about to jump,
* it has loaded a page since its job started or was filled (``paged_o`` of ``yr_sched_issue``),
  unless the visit logic waits in ``V_WAIT`` for the fill.

The last rule keeps a new job, or one just filled, from being spilled before its first visit.
Its escape keeps the round from waiting forever when every other resident job is in that state,
which can happen when a tenant in debt becomes due again after later tenants were filled.

The spill starts once that context has no ticket in flight. Its tenant is neither the current
visit's nor the next one's, so it loads no page meanwhile and its tickets come back within one
page latency. The victim of either kind and its owner are chosen one cycle ahead into registers,
and the spill start checks that the chosen context still meets the rules of its kind, so that the
choice reaches the spill's addresses and the saved cursor from a register. With four contexts and tenants served
in turn, the tenant whose visit has just ended is normally the victim, since its next visit is a
whole round away.

A new tenant does not wait for a visit to end. While the front end raises ``tree_pending_i`` for a
tenant without a job (see below), or while a new job waits in ``J_CTX``, any
drained context that is not the current visit's may be spilled, and one context is marked to
drain (``drain_o`` of ``yr_sched_ctx``) even if its visit has not ended and even while another
spill runs. The issue unit counts for each context the pages loaded since its last one
(``age_o``), and the mark goes to the context whose last page is oldest, because pages retire in
load order and its tickets come back first. The issue unit loads no page of a marked context. The
mark is dropped when a spill starts, when a context becomes free, or when no new tenant is
waiting.

In the cycle the spill starts, the context is parked in ``yr_sched_issue`` (no more pages) and its
stream cursor (next block, pages left, next tree page, first flag) is copied into the job table.
A job that has not issued a page is released at once without writing anything, and its fill
reads only the query rows and rebuilds the masks.

A new job waiting in ``J_CTX`` takes over the context being spilled, from the cycle after the
spill starts to the end of the spill, provided the loader is idle and no context is free. Waiting
one cycle keeps the spill start out of the claim logic.
The victim then no longer holds the context, and the end of its spill does not free it. The new
job's setup runs beside the spill, its first page is loaded in the cycles after the claim (see
Page issue), and its later pages follow its reservation without waiting for the spill. The QK
array's holds keep the spill's reads apart from the new job's updates, row by row (below).

The spill reads neither the query nor the mask rows, because a fill reloads them, so the new
job writes both at once. A context whose spill has not
read every row is not free for any other claim, even if the new job fails its setup and retires
in the meantime, and a fill never takes over a context, because it writes the statistics and
accumulator rows that the spill reads.

The front end raises ``tree_pending_i`` for a tenant without a job whose completion ring has room,
while a TREE is at its ring head. A descriptor still in fetch raises no hint, so a doorbell for
an APPEND or ACCEPT marks no context to drain. Once the front end has decoded the TREE and found
it waiting on its sequence (BUSY, READING or DRAINING), the hint stays down until the ring head
moves or a later decode of the same TREE gives another verdict. A TREE behind a long APPEND on its
sequence, or one whose completion ring is full, therefore holds no context drained and no stream.
Between the TREE's arrival at the head and its first decode the hint is up for a few cycles
before the front end knows whether the TREE can dispatch. A TREE that can dispatch is dispatched
at that decode, and the new job in ``J_CTX`` then keeps the drain mark.

The spill and the setup also report what the QK array needs for its takeover holds (see the
Datapath document). The setup sets ``loading_o`` of the context it writes from the cycle after
the claim until its query and mask rows are all written, and the QK array takes no ticket of that
context meanwhile. The spill keeps a release bitmap of two bits per row. At its start the bits of
rows at or above the victim's R are set, because those rows hold nothing of the victim, and the
others are clear. A row's statistics bit is set when the spill takes that row's statistics, and
its accumulator bit when the spill takes the accumulator row into its row register. Every bit is
set again when the spill returns to idle, and by reset, so a held row never waits for a read that
does not come. The spill never stops early on a write error or on an abort of the victim, so apart
from reset the end of the spill is the only release of rows it has not read. These holds are
what keeps a taken-over context safe, since the new job's query and mask rows and its pages no
longer wait for the spill. ``rows_read_o`` of ``yr_sched_spill`` is high while
a spill runs once it has taken every accumulator row, for the rule that frees a taken-over
context.

A taken-over context is therefore freed only when the spill has read its last row and the job
using it has ended. The victim's abort or spill error never frees it, because the victim gave the
context up at the takeover and only a holder's retire or spill end clears a context's busy flag.
Assertions check both halves: a context's busy flag falls only after its holder's retire or spill
end (``a_ctx_freed_by_holder``), and no claim other than a takeover meets a context the spill is
still reading (``a_claim_reading``). The scheduler testbench checks the second at the ports as
well.

``yr_sched_spill`` reads the R row statistics into flops (one row every three cycles), writes
them as ``ceil(R / 2)`` beats at ``SAVE_BASE + 32768``, and then writes the accumulator rows as
``16 R`` beats at ``SAVE_BASE``. Bursts are up to 64 beats and cut at 4 KiB boundaries. A burst
is requested only when all its beats can follow without a gap, as the write port requires. The
statistics are in flops, and the accumulator rows are read one ahead into a row register, which
keeps up because the victim's banks have no other user. Once a new job has taken the context
over, it shares those banks and the array's reads and writes go ahead of the spill's, so the next
row can come late. From the takeover on, a burst of the accumulator region therefore ends with
the row in the register (16 beats or fewer). Long bursts are kept otherwise, because the write
port has eight tags and 16-beat bursts would cap a spill at 128 beats per write latency. The
spill ends when every write response
has arrived. The context is then free, unless a new job has taken it over, and the job is
``J_SPILLED``, or aborts with AXI_ERROR if a response carried an error.

A fill is given to the first spilled job in round order from the current visit's tenant whose
next visit will stream, which ``yr_sched_issue`` flags (``serves_o``) when the deficit plus the
tenant's credit is positive. The credit of each tenant is refreshed one tenant a cycle from one
multiplier. The tenant that the visit logic waits for in ``V_WAIT`` always qualifies. No fill is
claimed while a new job waits for a context. While a tenant without a job has a TREE on its way,
the only fill claimed is that of the spilled tenant the visit logic waits for, because nothing
streams while the round waits.

The tenant of the next claim, a new job or a fill, is chosen one cycle ahead into a register, and
the claim checks only that the chosen job is still in ``J_CTX`` or ``J_SPILLED``. The chosen job's
rows, ``par``, ``q`` and ``SAVE_BASE`` are taken into registers with the choice, so the job states
reach the claim enable but not the addresses of the setup and the fill. A job's fields cannot
change while it waits for its claim. A claim uses ``SAVE_BASE`` as it was one cycle before, which
differs only where software changes it while a TREE runs, as the interface forbids. A new job
still goes before any fill, because the choice prefers it.

``yr_sched_load`` then runs the setup and ``yr_sched_fill`` on the one read client. For a fill the
setup issues no read of ``par``. It reads the job's word from the parent store in the cycle of
the claim and hands it to the tree-mask generator, which runs as at setup and gives the same
ancestor rows, so the mask rows of the new context equal those written at setup. A change of
``par`` after the setup therefore has no effect. The mask rows may be written before the first
query read is issued, because they no longer wait for any read. The setup then issues the query
bursts, and the fill's reads of the statistics and accumulator regions follow the setup's last
request. Words go to the setup until it has all of its own. The fill writes eight statistics rows
from each word and one accumulator row from every four words.

A read error in either part gives AXI_ERROR, and the job then aborts through ``J_DRAIN`` with its
new context. A fill fails with no other status. The tree was judged at setup, so the generator's
verdict at a fill is always OK, which an assertion checks, and it is not used. Otherwise the job
waits in ``J_START`` and the issue unit resumes its cursor.

The visit logic takes spilled jobs into the round (``owed_i`` of ``yr_sched_issue``). When it
picks a tenant whose job is away, it waits in ``V_WAIT`` until that job is resident again. A newly
backlogged tenant that becomes ready meanwhile interrupts the wait, as it interrupts a visit in
progress, and the waiting visit resumes after the jump without new credit, in ``V_WAIT`` again if
the job is still away. The visit is credited when it is picked, so a spilled tenant keeps its
deficit and its turn.

``spill_event_o`` pulses in the cycle after a spill starts and ``fill_event_o`` in the cycle
after a fill claims its context.

Budget
~~~~~~

A fill of a 64-row job reads 1,568 beats (512 of query rows, 1,024 of accumulator rows and 32
of statistics), and a spill writes 1,056 beats. The read path leaves the loader 4 tags, or 7 while
the stream is held, so a fill takes about 1,900 cycles at 250 cycles of latency and about 3,500
at 500 without the hold. Because the spill ahead runs beside the fill, the loader can start the
next fill as soon as the last one ends, and fills alone bound the rate at which tenants come back.

A visit that needed a fill streams at least ``STINT`` array cycles, by default 1,536, which is six
64-row pages and about one fill's read beats. Each fill therefore buys at least a fill's length of
streaming. At 200 to 300 cycles of latency six 64-row jobs on four contexts advance at about one
page every 600 cycles in ``review_spill_six`` (``bash dv/scripts/run_top.sh``) instead of one every
1,830, and at 282 to 341 cycles for each 256 of cost in the testbench's stint phase, whose stub
models serve the loader's reads and the pages apart, with no shared port. The stint leaves the
tenant with a negative deficit of up to ``STINT`` less its credit, which it repays by sitting out
later visits, so its share over a long run stays that of its weight to within a page, while its
share over a short window moves by up to one stint.

The fairness target cannot be met as a relative figure at page granularity. For one page to be
5% of a weight-1 tenant's service it needs about 20 separate visits in every 200,000-cycle window.
Sixteen tenants at about 20 visits each, of which at least 12 in 16 need a fill of about 1,570
read beats, need some 400,000 read beats of fills per window, twice what the port moves. A larger
``STINT`` or ``QUANTUM`` raises the throughput and lowers the number of visits per window, which
widens the spread per window. The target is kept and measured as written, and the miss is listed
in the Known issues document.

Choosing STINT and QUANTUM
~~~~~~~~~~~~~~~~~~~~~~~~~~

``STINT`` and ``QUANTUM`` trade the fairness within a window for the share of cycles in which the
arrays are busy. The table gives the figures of the 16-tenant fairness case (weights 1 to 4,
64-row jobs, 500 cycles of latency, 20 windows of 200,000 cycles) on the design as it stands:
``sched_fairness`` at the defaults from the last run of ``bash .ci/run``, and the seven
``sched_fairness_stint*`` cases of ``make perf``. The last column counts the windows in which a tenant had no array cycle.

.. list-table::
   :header-rows: 1

   * - ``STINT``
     - ``QUANTUM``
     - Worst relative deviation
     - Worst deviation (points)
     - Array busy
     - Starved windows
   * - 0
     - 256
     - 43.9%
     - 3.05
     - 18.2%
     - none
   * - 0
     - 512
     - 48.6%
     - 3.78
     - 29.7%
     - none
   * - 0
     - 1,024
     - 78.4%
     - 5.88
     - 40.8%
     - none
   * - 0
     - 2,048
     - 135.8%
     - 9.41
     - 46.6%
     - none
   * - 1,536
     - 256
     - 87.5%
     - 2.57
     - 34.4%
     - none
   * - 1,536
     - 512
     - 85.3%
     - 4.75
     - 35.8%
     - none
   * - 1,536
     - 1,024
     - 100.0%
     - 8.49
     - 42.3%
     - 1
   * - 1,536
     - 2,048
     - 135.8%
     - 9.41
     - 46.6%
     - none

Use ``STINT`` 0 with a ``QUANTUM`` of one page when the share of each tenant over short windows
matters most, because it gives the most visits per window at the cost of an array that is busy
in fewer than one cycle in five. The default ``STINT`` of 1,536 nearly doubles the busy share at
a one-page quantum. A ``QUANTUM`` of eight pages gives the highest busy share whatever ``STINT``
is, because every visit then streams longer than a stint, and the worst spread per window. The
figures come from one run each, and the relative deviation of a window moves by several points
between runs of one setting. At a quantum of four or eight pages a weight-1 tenant can go a whole
window without an array cycle, because each of its visits then streams that many pages and it
sits out the rounds that repay them.

For the start latency, a context is marked to drain as soon as a tenant without a job has a TREE
at its ring head and no context is free, and it is spilled once its pages are back. The new job
takes the context over as the spill starts, loads its first page in the next cycles and sets up
beside the spill. Its setup reads go ahead of the stream at the read path, and the first page's
words wait in the read buffer until the rows are written. The first array cycle therefore comes
at about the later of the setup's last query row and the first page's own reads, counted from the
takeover. In ``sched_start_latency`` (``bash dv/scripts/run_top.sh``) the first newcomer spent
about 536 cycles until its TREE was at the ring head, 565 in the drain, 1,470 in the setup and
450 more until its first array cycle, 3,024 in all against 2,500 (see the Known issues document).
A new job's setup goes ahead of any fill that has not started, but a fill that is already
running is not stopped, so the new job can wait up to one fill for the loader. A newcomer of
``sched_fill_newcomer`` rings as a fill starts and misses 2,500 cycles (see the Known issues
document, Start latency).

Reset
-----

Every job state, flag, context owner, ticket count, deficit, visit register, stream cursor of a
spilled job, spill and fill state and port valid is reset. A spill or fill in flight is abandoned,
and its writes and reads still outstanding at the AXI port are abandoned with the port. The job
table's fields, the setup buffers and the parent store are not, and they are read only for jobs
that were dispatched after reset. A word of the parent store is read only at a fill, and a job is
filled only after its own setup has written the word. ``cmd_ready_o`` and ``rd_word_ready_o`` are
low in reset and in the first cycle after it.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``yr_sched``
     - Dispatch decode, job fields, context owners, stream cursors of spilled jobs, hold
   * - ``yr_sched_job``
     - Job state machines, abort handling, scratch events, lock check, port requests
   * - ``yr_sched_ctx``
     - Context claim, fill choice, victim choice, spill and fill counters
   * - ``yr_sched_load``
     - Setup and fill on the one read client
   * - ``yr_sched_fill``
     - Save-area reads and the statistics and accumulator writes of a fill
   * - ``yr_sched_spill``
     - Statistics and accumulator reads of a victim and its save-area writes
   * - ``yr_sched_setup``
     - Setup reads, query row assembly, parent store, tree-mask hand-off, ancestor store and mask
       rows
   * - ``yr_sched_issue``
     - Stream cursor and ticket count per context, deficit round robin, page register
   * - ``yr_sched_port``
     - One shared request port with round-robin choice and a held payload

A synthesis of ``yr_sched`` alone at the ASAP7 slow corner (RVT cells, 2.222 ns clock, 600 ps
input and output delays) gives about 56,700 cells, 15,000 of them flops, and meets the clock by
an estimate of the layout. The flops are mostly the job table (16 jobs), the setup buffers (parent
word, half query row, query row register) and the 4 Kbit ancestor store, which the RAM wrapper
keeps in flops at that size. These figures were measured before the parent store was added.

The design as it stands was synthesized alone with ``make synth SYNTH_TOP=yr_sched``. The results
are below. Paths that start at an input port carry the port's input delay and latency of 444 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, registers, area
     - 122,698, 32,479, 19,049 um\ :sup:`2`, and twelve ``fakeregfile_32x46`` tiles
   * - Clock of 2,222 ps by the estimate of the layout
     - met with 218 ps to spare
   * - Worst slack with ideal clocks, total negative slack
     - +81.6 ps and 0, from the current row of the issue stage into its ``credit_q``, 34 cells
   * - Worst slack in ``yr_sched_job``, ``yr_sched_issue``, ``yr_sched_ctx`` and the top of the unit
     - +137.2 ps, +81.6 ps, +139.4 ps and +147.0 ps

Inside the whole engine, paths from the completion ring tail of ``yr_cpl`` through the ring front
end reach the job table, and there they miss with ideal clocks (Known issues).

An earlier run of the design with spills ahead and stints missed by 307.8 ps with ideal clocks
(total -1,696 ps), from the claim choice to ``ctx_busy_q``. A later run, before the claim
choice was kept one-hot and the job fields were registered with it, missed by 33.6 ps (total
-107.5 ps), in ``yr_sched_issue``, and by 28.5 ps from the claim choice to ``ctx_busy_q``.

The parent store (16 x 512 bits) is a ``yr_ram_1r1w``. At 8,192 bits it is above the wrapper's limit
of 4,096 bits for flops, so the wrapper places it as twelve ``fakeregfile_32x46`` tiles in one row,
with 16 of their 32 words used. By the outlines in ``yr_ram_pkg`` the tiles take 2,516 um\ :sup:`2`
with their halos. In flops the store would take 8,192 more flops, more than half as many again as
the unit has, at 2,389 um\ :sup:`2` by the outline of ``DFFHQNx1`` alone, before the write enables
and a 512-bit 16-to-1 read multiplexer. Flops are therefore not the smaller choice, and the
wrapper's tiles are kept. The layout settings list ``fakeregfile_32x46`` for them, and the Results
document counts the twelve tiles among the engine's macros. The store has one write, when a setup
takes the parent word, and one read, in the cycle a fill claims its context, and the loader never
does both at once.

Verification
------------

The unit testbench ``dv/unit/sched`` drives the scheduler with stub models of the ring front end,
the setup read client, the KV write unit, the KV fetch unit and arrays (a page latency, then a
serial array that takes ``cost / 16`` cycles per page and, like the QK array, takes no page of a
loading context and no row that a running spill has not yet read), the write port's spill client, the
sequence table's lock flops, the allocator and the completion unit. It uses the real tree-mask
generator and the real statistics and accumulator stores. The array stub reads and rewrites rows
of the page's context in the stores for every page, with values that depend on the old row, the
page, and the query and mask rows loaded into that context, and reads every row back at
finalize. The testbench's own model computes the same rows from the job's operands alone, so a
resumed job must end with exactly the rows of the same job run without a spill. Expected values come
from the testbench's own model: the query rows from the memory model, the mask rows from the
parent array, the page list from L and ``nodes``, and the lock updates and status from the error
plan of each job. It checks every page field, every query and mask row, ticket counts against the
limits (under hold too), finalize only of drained contexts, one owner per context, release only
when expected, the lock update sequence at retire, retire before completion, and ``has_job_o``,
``job_live_o``, ``job_seq_o`` and ``hold_o`` every cycle. A watchdog stops a run after 20,000
cycles without a handshake. A second check fails the run when jobs are live and for 12,000
cycles no job has changed state and no page has been loaded. It catches a round that stands still
while setup, spill and fill traffic keeps the handshake watchdog content.

Two formal proofs cover the rules that the testbench samples (the Formal proofs section of the
Top-level verification document). ``sched_own`` proves one owner per context and that no context
with a ticket in flight is spilled, claimed or finalized. ``sched_round`` proves on
``yr_sched_issue`` how many visits of other tenants and how many credited visits of its own a
ready tenant can wait before its next page. The same properties are assertions of the units, so
every run of ``make test-sched`` checks them too.

A model of the victim and stint rules runs through every phase. At each spill that is not for a
new tenant it takes the context owners, the job states and the round position (the current
visit, the next visit and the tenant to be filled) from the design and picks the victim by the
rule of the Spill and fill section in every cycle. The design registers its choice, so each spill
is compared with the model's choice of the cycle before. The run fails if the victims differ, or
if a job filled ahead is spilled ahead again before it has issued a page while the round does not
wait. After each fill, the first unbroken run of that job's pages must cost at least ``STINT``,
unless the job issued its last page, aborted or was spilled, or a new job's first page cut in. The
model counts fills and rounds (each time the visit moves to a lower tenant index) and prints them
for each phase.

A second model bounds the length of a visit that needed no fill, and reads only the ports and the
testbench's own jobs. It keeps an upper bound on each tenant's deficit, raised by ``WEIGHT x
QUANTUM`` wherever a visit may have started and lowered by the cost of every page, and a lower
bound after the tenant's last page (1 less the cost of that page, or of every page since the last
fill while a stint may still run). A tenant whose job has issued a page, has pages left and has
not aborted, and whose lower bound plus one credit is positive, is never passed over. While such a
tenant waits, two pages of another tenant in a row therefore belong to one visit, and the second
must be loaded with the upper bound still above 0 unless the visit may be a stint. When a run of
pages that does not start a job follows a visit whose job still has pages, that visit ended on its
deficit, and the upper bound falls to 0. Because a context marked to drain takes its tenant out of
the round, nothing is concluded across a cycle in which a tenant without a job has
``tree_pending_i`` set or a dispatched job has not started its setup. The count of pages checked
is printed with the rules of each phase, and a run that checks none fails.

.. list-table::
   :header-rows: 1

   * - Phase
     - Contents
   * - Directed
     - L = 100 with 23 nodes and 2 heads, an empty prefix with 64 nodes, one node with 64 heads
   * - Shapes
     - Prefixes of 0, 1, 15, 16, 17, 31, 33, 255 and 1,000 tokens with random trees
   * - Errors
     - Each malformed tree, a read error on the parent array and on a query row, both failed
       reservations, both page refusals, a ticket error, a finalize error and a draft-row error
   * - FREE of a READING job
     - Completes normally, then aborts by a read error and by a ticket error while DRAINING
   * - Random
     - 60 jobs on 12 tenants, 35% with an error, random back-pressure and ``tree_pending_i``
   * - Shares
     - Three tenants at weights 1, 2 and 3 with 2,048-token prefixes
   * - Short jobs
     - One tenant sends 4-page jobs back to back against a long job at the same weight
   * - Newly backlogged
     - A third tenant arrives while two long jobs stream with pages of 256 array cycles
   * - Jumps between visits
     - One tenant streams a 900-page job while three others send short jobs, each after an idle
       gap of 40 to 160 cycles, so that they keep coming back newly backlogged and many of their
       jumps fall between two visits. From the pages alone, at most 2 (N - 1) visits of other
       tenants may come between two visits of the long job, with N the tenants that have jobs,
       and at most two of one other tenant, one of them in turn. The phase fails if no jump came
       between visits
   * - Reset
     - Reset with eight jobs in every stage, then four jobs dispatched from the first cycle after
   * - Spill and fill
     - 40 jobs arriving at random on 10 tenants and 30 on 16 at random weights 1 to 4, with
       spill-write errors, fill-read
       errors, draft-row errors and FREEs that meet spilled jobs, every finalized context compared
       with the model. Each spill is checked to start with no ticket in flight and before the
       job's last page, to stay inside the tenant's save area and 4 KiB bursts, and to be written
       completely before its context is reused. A new job may take over a context while its
       spill runs, and the array stand-in holds each row of the new job's pages until the spill
       has read that row.
       Each fill may read only what a spill wrote, after every write response. Once a job is
       reserved its ``par`` is changed in memory, to a tree with a second root or to another
       valid tree. Any read that covers the ``par`` of a job already set up fails the run, every
       mask row of a fill is compared with the testbench's ancestor rows of the tree read at
       setup, and no page but a new job's first may be loaded before every query and mask row of
       the job's latest setup or fill. A fill's mask rows can come before its first read, so they are kept from
       the fill event and checked once that read names the job.
   * - Six jobs on four contexts
     - Six tenants each send one 64-row job (16 nodes, 4 heads) over 512 tokens at once, then four
       rounds of six jobs over 256 to 640 tokens arriving at random. Page, setup read and spill
       write response latencies are 200 to 300 cycles, and a page takes 256 array cycles
   * - Stints
     - Six tenants at random weights 1 to 4 send 64-row jobs over 512 tokens per unit of weight,
       at ``STINT`` 1,536, 0 and a random value from 256 to 4,096, with the latencies of the
       phase above. While all six stream, each tenant's charged service must lie within
       ``2 (STINT + 256) + (4 + WEIGHT) x QUANTUM`` of its weight share. The ``4 x QUANTUM``
       allows for a visit of credit kept from the previous phase, since no round runs to clear
       it while nothing is backlogged
   * - Reset in a spill or fill
     - Reset while a spill burst is open, and again while a fill's reads are outstanding, then six
       jobs
   * - Takeover left during its spill
     - Four long jobs hold the contexts, a job that fails its reservation takes one over, and a
       second new job waits. With one-row victims and write responses after 1,500 to 2,000
       cycles, the first job retires after the spill has read its rows and before the spill ends.
       With 64-row victims and responses after 300 to 500 cycles, it retires before the last row
       is read. The waiting job must claim within 8 cycles of a context becoming free while the
       loader is idle, and the phase fails if either order is not met
   * - One-page jobs
     - Three tenants send one-page jobs back to back beside a long job, and none may take more
       than 1.1 times the long job's cost in the same window

Run on the design before the parent store (which read ``par`` again at every fill), seed 1 of
the four-state run fails at cycle 5,288, on a fill's read of the ``par`` of a job already set up,
and then on that fill's mask rows.

``make test-sched`` runs seed 1 in the simulator with four states, seeds 1 to 3 in the simulator
from a random two-state start, and seeds 1 to 3 in Verilator, and all seven runs pass. The
16-tenant spill phase fails the first fill of a job planned without an error when no planned
fill-read error has been injected by then. In the same way it FREEs the sequence of the first
spilled job without an error when no FREE has met a spilled job, and fails the draft rows of the
first such job when no planned draft-row error has met a spilled job, so every run exercises all
three. The figures below are over six of the runs (the four-state run and the two-state run of
seed 1 give the same figures), made on the design with spills ahead and stints and the victim
chosen a cycle ahead.

.. list-table::
   :header-rows: 1

   * - Figure
     - Seeds 1 to 3
     - Checked
   * - Share of weight 1, 2, 3 tenants (weight share 0.167, 0.333, 0.500)
     - 0.163, 0.330, 0.508 in every run
     - within 5% of the weight share
   * - Short-job tenant against the long job, cost units in the same window
     - 10,240 against 17,408 in every run
     - at most 1.1 times the long job
   * - Newly backlogged tenant, reservation to first page
     - 92 to 117 cycles
     - at most 400 cycles (a page takes 256)
   * - Spills and fills in the two spill phases
     - 352 to 525 spills, 1,845 to 2,340 finalized rows compared per run
     - at least one spill and fill, one spill-write and one fill-read error, one draft-row
       failure and one FREE of a spilled job, events equal to the fills seen
   * - Contexts taken over by a new job while their spill ran
     - 63 to 82 per run
     - at least one per run
   * - Fills of jobs whose ``par`` was changed after setup
     - every fill (340 to 510 per run), 31 to 46 of them before the job's first page, with 0 to
       9 mask rows written before the fill's first read
     - at least one per run
   * - Spills ahead whose victim was checked against the model, and spills for a new tenant
     - 372 to 476, and 250 to 356, per run
     - every spill ahead, at least one of each kind in the spill phases
   * - Visits after a fill that took their stint, and those cut short by the job's end, an abort
       or a spill
     - 430 to 603, and 59 to 82, per run
     - every such visit, at least one in each stint phase with ``STINT`` above 0
   * - Pages checked against the deficit of their visit (all seven runs)
     - 772 to 949 per run, 331 to 334 of them before the spill phases and none with six jobs at
       once
     - every page that follows one of its own tenant while another tenant is due, at least one
       per run
   * - Six jobs at once, fills and rounds
     - 22 to 27 fills in 89 to 170 rounds
     - printed only
   * - Stint phases, cycles for each 256 of charged cost while all six stream
     - 282 to 341 at ``STINT`` 1,536, 437 to 592 at ``STINT`` 0, 266 to 316 at the random value
     - printed only, the shares are checked

The page latency of these phases is 200 to 300 cycles and a page takes 256 array cycles, so a
fill of a 64-row job takes about as long as six pages. At ``STINT`` 0 a visit of one to four
pages can need a fill of its own, and the stream then waits for the loader.

In every cycle the testbench also checks the outputs for the QK array's takeover holds. Every
query and mask row must be written while ``loading_o`` of its context is set. While a spill runs,
``release_ctx_o`` must name the context whose statistics it reads, no accumulator row may be
released before the spill has asked for it, the rows at or above the victim's R must be released
once the spill reads accumulator rows, and with no spill running every bit must be set. In the
seven runs of ``make test-sched`` on the design with the release bitmap these checks covered
2,338 to 3,064 spills per run, and a run with no spill fails.

With the first page loaded at the claim, the array stand-in also holds a page of a loading
context and each row that a running spill has not yet read, as the QK array does. The seven runs
of ``make test-sched`` on that design pass. Each loaded 255 or 256 first pages at the claim, 244
to 246 of them before the job's rows were written, and its rows waited 31,354 to 41,731 cycles in
all for a spill read. The release bitmap was checked over 690 to 822 spills per run, and the
newly backlogged tenant's first page came 98 to 117 cycles after its reservation (the stand-in's
setup is short, so the first page waits for a ticket rather than for the setup). A run fails if
no first page goes out before its job's rows are written.

The testbench also sees every claim as the rise of its context's ``loading_o`` bit. From each
spill start it counts the spill's accumulator row requests against the victim's R, and it fails a
fill, or a second claim after the takeover, that meets a context whose spill has rows left to
read. It compares every spill burst with its length by the rules above: 64 beats cut at the end
of its region and at a 4 KiB boundary, and for an accumulator burst first requested after the
cycle in which the takeover's ``loading_o`` bit rose, also cut at the end of the row in hand. A run
that checks no burst on either side of a takeover fails. In the seven runs of ``make test-sched``
(four on the simulator, three on Verilator) every check passed. Per run, 83 to 94 claims met a
spill with rows left to read, all of them takeovers, and 8,151 to 10,534 long and 3,706 to 4,157
short accumulator bursts were checked. In the phase in which a taken-over context is left during
its spill, the first job left with 59 rows still to read in the 64-row case and after the last
read in the one-row case, and the waiting job claimed 2 cycles after a context was free in both.
In the phase of one-page jobs, each short tenant took 38,656 to 39,424 cost units against the long
job's 143,616.

The planted faults below were run before spill and fill were added, and have not been run again
since.

Ten planted faults were each caught by the testbench: no hold limit, no total limit, no DRAINING
check, no READING update, finalize without drained tickets, credit without the weight, a jump that
is never used up, a wrong mask row count per node, aborts that do not stop the stream, and a wrong
token count on the last tree page.

The scheduler's rows of the planted-fault table (M52 in ``yr_sched_ctx``, M53 and M54 in
``yr_sched_spill``, and M58 in ``yr_sched_setup``, on the hand-off of the parent store at a fill)
were run on the design with the parent store by ``JOBS=1 bash dv/mutants/run.sh M52 M53 M54
M58``, and all four were killed by seed 1 of ``test-sched``: M52 and M53 by assertions of the
setup and the spill, M54 by an unexpected release, and M58 by the check of a fill's mask rows.
An earlier run of M52 to M54, on the design with the context takeover, killed them as well. That
run took one job and a time limit of 1,200 seconds (``MUTANT_TIMEOUT``), because the machine was
shared. The runner's default limit is now 1,800 seconds, because the unmodified copy's scheduler
test ran past the earlier 300 seconds in ``make test``.

With spill and fill built, the top-level harness was run on ``dr6_many_tenants``,
``spill_errors``, ``spill_ten_short``, ``target_read_beats``, ``serving_step``,
``tree_prefix_8192``, ``several_tenants``, ``random_mix``, ``reset_mid_traffic``,
``free_during_tree`` and ``dr2_free_tree_error``, which pass, with every TREE output of them
within 2 BF16 ulps of the golden values. ``spill_errors`` fails the first spill write of one
tenant and the first fill read of another, and checks that both jobs complete with AXI_ERROR,
that their tenants' page counts match the model, and that the six other jobs complete. In
``target_read_beats`` 87.1% of the cycles carry a read beat (target 85%). ``spill_ten_tenants``
failed on that design and passes since spills ahead and stints (below).

With the parent store built, one build of the top-level harness was run on
``review_par_changed_spilled``, ``review_spill_errors``, ``spill_axi_error``,
``spill_mix_errors``, ``spill_mix_reset``, ``spill_mix_shapes``, ``spill_ten_short`` and
``sched_start_latency``. ``spill_axi_error``, the three ``spill_mix`` cases and
``spill_ten_short`` pass. ``review_spill_errors`` passes once the job whose error was armed on a
second read of ``par`` is expected to complete with OK, because a fill no longer makes that read.
``sched_start_latency`` measures 3,344 cycles, the same figure as before the change, and still
misses 2,500. ``review_par_changed_spilled`` failed on that design on the progress watchdog of
design review R3-2, and the job whose ``par`` it changes completed with OK once the watchdog was
raised. It passes since spills ahead and stints (below).

With spills ahead, stints and service between jobs, and with ``STINT`` taken from its register at
its reset value, one build of the top-level harness was run on the cases below with ``JOBS=2 bash
dv/scripts/run_top.sh``. Every case that passes has all its TREE outputs scored against the golden
values.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Figure
   * - ``review_spill_six``
     - pass
     - six TREEs end 104,363 to 117,451 cycles after their submission (before: none within the
       300,000-cycle watchdog), 49,150 of 49,152 elements within 2 ulps, worst 11.33
   * - ``review_par_changed_spilled``
     - pass
     - six TREEs end 116,102 to 131,815 cycles after their submission, all with OK, 49,151 of
       49,152 elements within 2 ulps, worst 2.30
   * - ``spill_ten_tenants``
     - pass
     - ten TREEs (272 pages) end 128,853 to 170,839 cycles after their submission, about 630
       cycles a page (2,050 before)
   * - ``sched_few_rows``
     - pass
     - worst relative deviation 3.0% against 5% (5.04% before)
   * - ``sched_start_latency``
     - fail, listed
     - 3,140 cycles against 2,500 (3,092 before)
   * - ``sched_fairness``
     - fail, listed
     - worst relative deviation 82.5% against 5% (26.6% before), worst deviation 2.55 points, no
       starved window
   * - ``serving_step``, ``several_tenants``, ``spill_errors``, ``spill_mix_reset``,
       ``dr6_many_tenants``
     - pass
     -

After the victim choice was registered and the takeover moved to the cycle after the spill start,
one more build was run on ``spill_ten_tenants``, ``sched_start_latency``, ``review_spill_six``,
``review_par_changed_spilled``, ``spill_errors`` and ``spill_mix_reset``. All pass except
``sched_start_latency``, which measures 3,144 cycles. The TREEs of ``review_spill_six`` end 106,502
to 119,944 cycles after their submission, those of ``review_par_changed_spilled`` 112,310 to
132,997, and those of ``spill_ten_tenants`` 124,031 to 166,265. The golden scores are the same as
in the table above.
