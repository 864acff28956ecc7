Protocol models
===============

Two Murphi models check the page-sharing protocol and the block-table cache at the smallest
sizes at which requests collide. ``model/page_share.m`` is a message model of the commands that
share pages. ``model/bt_cache.m`` is a cycle model of the block-table cache with its write-back
buffer, fills and table walks. Rumur turns each model into a C verifier that visits every
reachable state, checks the invariants in each, and proves that from each state every command
in flight can still finish.

Each model holds a constant for every rule whose alternative fails, most of them rules that the
reviews added. With a constant set to false the model runs the rejected alternative and finds
its failure, so you can see that the model reaches the case and that the rule removes it.

Running the models
------------------

``make model`` calls ``model/run.sh``, which needs the Debian package ``rumur``. The script
generates each verifier under ``build/model/``, compiles it with ``cc -O2 -mcx16``, runs it with
a limit of 300 seconds (variable ``LIMIT``) and prints one PASS or FAIL line per model. A model
fails when it finds an error, when one of its cover points is never reached, or when it runs out
of time. Each log, with its error trace, is kept beside the verifier.

``model/run.sh broken`` (or ``BROKEN=1 model/run.sh``) builds one copy of a model per rejected
rule, with that constant set to false, and passes only if every copy finds a counterexample.

These results were measured on the 8-core build machine while other jobs shared it. The
``bt_cache`` rows come from a run with the verifiers held to two cores, after each tenant got its
own write-back entry.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``page_share``
     - 1,333,110
     - 6,189,060
     - 94 s to 181 s
     - no error, every cover point reached
   * - ``bt_cache``
     - 617,269
     - 3,300,533
     - 131 s
     - no error, every cover point reached
   * - ``page_share`` with ``KEEP_COMMITTED_COW`` false
     - 26,781
     - 87,811
     - 1 s
     - allocator update of a page not in use
   * - ``page_share`` with ``DRAINING_ABORT_KEEPS_PAGES`` false
     - 19,519
     - 62,601
     - under 1 s
     - counts no longer equal references
   * - ``bt_cache`` with ``HOLD_WALKED_WRITEBACKS`` false
     - 7,070
     - 18,732
     - 1 s
     - a walk merges an old table line
   * - ``bt_cache`` with ``FREE_WAITS_FOR_WRITEBACKS`` false
     - 23,908
     - 71,006
     - 1 s
     - a tenant's entry holds a line of a sequence that a FREE released
   * - ``bt_cache`` with ``WRITE_AROUND`` false
     - 21,267
     - 62,745
     - 1 s
     - an update fails for another tenant's failed line
   * - ``bt_cache`` with ``KEEP_FAILED_WRITEBACKS`` false
     - 587
     - 1,412
     - under 1 s
     - an update is lost

The verifier runs on all cores, and the state counts of the broken copies vary a little from
run to run because the threads find the first error in a different order. Close to half of
the time of a passing run goes into the liveness proof, which runs on one core.

Page-sharing model
------------------

The model holds the sequence table (lock state, tenant, L, S and the block table of each
sequence), the page allocator (state, count, owner tag and written rows of each page, and one
live bit per tenant), the fork and copy-on-write engine, memory, and one TREE job per tenant.
Commands are dispatched by the front end whenever the lock states allow, in any order and on any
sequences, so every ring order of both tenants is covered. Each command then moves through its
sub-steps by messages between its requester (a command context in the fork and copy-on-write
engine, or a job) and the allocator or memory.

.. list-table::
   :header-rows: 1

   * - Request
     - Served by
     - Responses
   * - ``RESERVE`` (a fresh page at a page boundary, otherwise a sharing test of the partial
       last page)
     - allocator
     - ``GRANT`` with a page, a copy-on-write page or none, ``NO_PAGE``
   * - ``COPY`` (valid rows of the shared page into the new page)
     - memory
     - ``COPY_ACK``, ``COPY_ERR``
   * - ``ROW_WRITE`` (APPEND row or TREE scratch row)
     - memory
     - ``ROW_ACK``, ``ROW_ERR``
   * - ``INC`` (FORK walk)
     - allocator
     - ``INC_OK``, ``INC_OVF``
   * - ``DEC`` (FREE walk, FORK undo, old page after a switch, released pages)
     - allocator
     - ``DEC_DONE``
   * - ``SPLICE`` (job retire or abort)
     - allocator
     - ``SPLICED``

A command context has one lane per block, so the increments of a FORK and the decrements of a
FREE are all in flight at once and are served in any order. A job has one lane. The job's prefix
reads are separate steps that interleave with everything else, and each one checks the page it
reads. Errors can be injected on every copy, every row write and every prefix read. A response
that its requester does not expect in its current phase, and a request that meets a page in the
wrong state, stop the model with an error.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Tenants, sequences, pages
     - 2, 3, 3
   * - Tokens per page, blocks per sequence, longest sequence
     - 2, 2, 3 tokens
   * - Count limit
     - 2 (an increment of a page at 2 overflows, so the third sharer fails)
   * - APPEND, TREE, ACCEPT
     - 1 token, 1 node, the empty path or node 0
   * - TREE jobs
     - at most one per tenant

The model checks these properties in every state:

* Every page's count equals its table references plus what work in flight holds (a granted page
  not yet entered, a FORK increment not yet committed, a decrement not yet served).
* The free, deferred and referenced pages partition the pool. A deferred page has count zero and
  its owner has a live job.
* Every page that a live sequence references is owned by that sequence's tenant and is not free.
  A running job's prefix pages are its own tenant's and are not free.
* Every row below a sequence's length has been written.
* A copy-on-write page is referenced only after its copy is acknowledged.
* From every state, every command and job can still complete (a liveness property, which also
  rules out deadlock).

Each step also checks, where it happens, that a write never lands on a row below the length of
a sequence that references the page, that a copy reads only written rows, that an entry switches
only after its copy has landed, and that a job reads only written rows of its own tenant's pages
that are not free. Cover points make sure that the model reaches each collision of interest: a
FORK undo after an overflow, a FORK increment of a page that a copy-on-write is leaving, FREE of
a READING sequence waiting for its job, a job reading a deferred page, a job aborting on a
DRAINING sequence, an APPEND row write failing after its copy committed and the old page was
freed, a page freed at once while another tenant's job is live, and a pool-empty reservation.

The model leaves out the following.

* Page contents are one written bit per row. Allocation clears every row, and the checks above
  catch a stale or overwritten row where the write or the free happens. Rows beyond every length
  are never read, so a failed write is modelled as not landing.
* A response is taken by its requester in the step that serves the request. The requester's
  next action depends only on the response and on its own locked sequence.
* Dispatch by the front end and the updates of the sequence table (locks, entry switch, L and S)
  are single steps of the unit that makes them rather than messages.
* An APPEND issues its row write only after the old page's decrement is served, and a TREE job
  becomes runnable only after it. The hardware may overlap these.
* Reserve and limit quotas (only an empty pool refuses a page), operand windows and the
  ownership check at decode, malformed commands and trees, the scheduler and context spills, the
  TREE's reads of ``kn`` and ``vn``, outputs, completions, reset, the table-slot bitmap, the
  free-list banks and the block-table cache.
* APPENDs of several tokens, trees of several nodes and ACCEPT compaction.
* With a count limit of 2 and three sequences, a FORK that meets a sibling's copy-on-write always
  overflows, so the model shows the undo racing the copy's decrement but never a FORK committing
  during the copy. A run with ``COUNT_MAX`` 3 and sequences of up to 4 tokens reached that case,
  explored 3,114,057 states in 285 s and found no error, but its overflow cover point cannot be
  reached, so it is not part of ``make model``.
* Larger sizes run past the limit. With 4 pages and sequences of up to 4 tokens the model had
  passed 9.7 million states after ten minutes without finishing. With 3 pages and sequences of
  up to 4 tokens it explored 2,913,046 states in 235 s without an error.

Block-table cache model
-----------------------

The model holds the cache ways (valid, dirty, tag and data), the write-back buffer, the table
lines in memory, two client registers (stream lookups and entry updates), the miss register and
the walk engine. Each firing of the clock rule is one cycle of the cache port. In each cycle a fill ready
to install goes first. Otherwise one of the walk's merges, a FREE probe and the two clients
takes the port, in any order, which covers the round-robin arbitration. A client that misses
takes the miss register, picks any victim outside the walked sequence and moves a dirty victim
into its tenant's buffer entry. A miss whose line is in the buffer is filled from the newest
entry at once. A second miss waits in its client register. Each sequence belongs to one of two
tenants, chosen at SEQ_NEW, and a FORK child belongs to its parent's tenant.

Memory and the commands run between clock edges in any order. A buffered write lands in memory
at one step and its B arrives at a later one, so a read issued while a write is outstanding
returns either the old or the new line. A fill samples memory when its data returns. A walk
reads the table beat by beat, and each beat is merged some cycles later when the walk gets the
port, taking the cache line, else the newest buffer entry, else the beat. A FORK walk writes each
merged line to the child table straight to memory, and the child becomes live when every such
write has completed. A FREE walk is followed by one invalidation probe per line and then by the
release of the sequence.

A write-back may also fail, in which case memory keeps its line. The newest copy of a line that
failed stays in its tenant's entry as a failed line until an invalidation probe drops it. A
dirty way whose tenant's entry is in use is stuck. A miss may meet any stuck way, as the cache's
replacement pointer may name it. A lookup that meets one is answered without installing. An
update that meets one goes around the cache into its own tenant's entry when that entry is free,
is refused when that entry holds a failed line, and waits otherwise.

Data is one bit per copy of a line (cache way, buffer entry, memory, fill and walk beat). A copy
is fresh when it holds every entry written to its line since the sequence was created. An update
clears the bit of every other copy. SEQ_NEW and the start of a FORK set every copy of the new
sequence fresh, because the leftovers of the old sequence lie beyond its length.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Sequences (each tied to its own table slot), lines per table
     - 2, 2
   * - Cache
     - 1 set of 2 ways
   * - Tenants, write-back buffer
     - 2, one entry per tenant
   * - Clients, miss register, walk engine
     - 2, 1, 1

The model checks these properties:

* A lookup, an update and a walk merge each get a fresh line (error statements).
* No update is lost. For every live sequence and line, the cache copy if there is one, else the
  newest buffer entry, else memory, is fresh.
* A line is held by at most one way, and a tenant's entry holds only a line of its own
  sequences.
* An update is refused only while its own tenant's entry holds a failed line (error statement).
* The same hold after failed write-backs, through the walk of FREE that follows them.
* From every state, every request, walk and FREE can still complete.

Cover points make sure that a FORK merges a parent line from the buffer before its B, that a
walk reads a beat while a write-back of its line is outstanding, that a B arrives during a walk
of its sequence, that FREE waits for a write-back, that fills are served from the buffer, that a
failed write-back is kept and merged by a FREE walk, that a lookup is answered past a stuck
victim, that an update goes around the cache past a failed line and that an update is refused
for its own tenant's failed line.

The model leaves out the following.

* The 64-set, 4-way geometry, 16 tenants, the two-cycle lookup pipeline and the set index hash.
  Every tag meets in one set here, which is the worst case for evictions.
* The fill of a line that goes around the cache, or of a lookup past a stuck victim, is read in
  the step that decides it. No write-back of that line can be open then, because it would sit in
  the entry of the same tenant.
* AXI errors on fills and walks, the table-fault flag (updates of a faulted sequence go on in the
  model), the no-fill allocation, reset and the client response handshakes.
* A child table write lands and returns its B in one step.
* A sequence is tied to one table slot, so a freed slot is always reused under the same number.
  The rule that covers this case also covers a new number on the old slot.
* Lookups of a sequence under FREE stop at the walk's last merge instead of at its job's
  retirement.
* Tables of 3 lines run past the limit. With ``LINES`` 3 the model explored 7,560,114 states in
  737 s, found no error and reached every cover point, but it is not part of ``make model``.

Rules for the specification
---------------------------

Writing the models required these decisions. Each is a rule that the specification must state
and the RTL must follow.

Page sharing
~~~~~~~~~~~~

1. The allocator makes the sharing test of a copy-on-write in the step that grants the
   reservation. APPEND and TREE send the partial last page with their reservation, and a copy is
   reserved only when its count is above 1. A count of 1 cannot rise while the sequence is
   locked, so an in-place write is safe. A count that falls below 2 after the test costs an
   unneeded copy and nothing else.
2. A FORK issues the increments of all its pages without waiting. It starts its undo only after
   every increment has answered, and it decrements exactly the pages whose increments succeeded.
   An increment that overflows leaves the count unchanged. An undo decrement never reaches zero,
   because the parent still holds the page.
3. The allocator holds one live bit per tenant. The bit is set when the tenant's TREE is granted
   its scratch reservation and cleared in the same step that splices the tenant's deferred list.
   A decrement to zero defers the page exactly when its owner's live bit is set. The job slot is
   released only after the splice, so no decrement can fall between the splice and the end of
   the job and strand a page on the deferred list.
4. Every end of a job that was granted its reservation splices the deferred list: retirement,
   abort, and abort on a DRAINING sequence. A TREE refused with POOL_EMPTY sets no live bit and
   splices nothing.
5. An aborting job releases its scratch page only after its outstanding scratch write has
   answered, so that a late write never lands on a page that was given to another sequence.
6. FREE of a READING sequence marks it DRAINING at dispatch and issues its decrements at once. It
   completes when both its walk has finished and the job has ended, in either order.

Block-table cache
~~~~~~~~~~~~~~~~~

7. A write-back buffer entry of a sequence under walk is held, even after its B, until the walk
   has merged its last beat (R2-1).
8. FREE completes, and releases its sequence number and table slot, only when no write-back of
   that sequence is buffered or awaiting its B (R2-2).
9. Each tenant has one write-back buffer entry, and a dirty line leaves the cache only through
   its own tenant's entry. Two copies of one line are therefore never in the buffer together,
   and two writes to one address never overlap.
10. A walk merge takes the cache line, else the newest buffer entry (one held after its B
    included), else the memory beat. A fill of a buffered line takes the newest entry in the
    same way.
11. The invalidation probes of a FREE start after the walk's last merge and after the last
    lookup of the sequence has been answered. A probe drops a dirty line without writing it.
    An early version of the model let a probe run while a lookup of the sequence still waited
    at its client port. That lookup was answered after a FORK had reused the slot, with the old
    line.
12. A write-back that fails leaves memory with an older line, so the newest copy stays in its
    tenant's entry as a failed line until the invalidation of a FREE drops it. With
    ``KEEP_FAILED_WRITEBACKS`` false the entry leaves at its error B and the model finds a lost
    update. A failed line leaves only at a FREE that may wait for a command still writing, so a
    write must not wait for it. A lookup that meets a stuck victim is answered without
    installing its line. An update that meets one goes around the cache through its own
    tenant's entry, and is refused only when that entry holds a failed line. With
    ``WRITE_AROUND`` false an update is refused whenever its victim's entry holds a failed line,
    and the model finds one tenant's failed line failing another tenant's update.

Counterexamples
---------------

Each counterexample below is a directed test. The steps are written as commands and memory
settings of the top-level command files. Steps in one group are submitted without a ``wait``
between them, so that they meet in flight.

Copy-on-write rolled back after the old page was freed (DR-3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``KEEP_COMMITTED_COW`` false the failed APPEND increments the old page again after it was
freed.

1. ``SEQ_NEW ten=3 seq=14``, then ``APPEND seq=14 tok=20`` so that the last page P is partial,
   then ``FORK seq=14 new=15`` (P now has count 2), then ``wait``.
2. Slow memory (``mem read=200..300 write=100..200``) and a DECERR on a later source read of the
   next APPEND.
3. ``APPEND seq=14 tok=40 expect=AXI_ERROR`` copies P to a new page C, switches the entry and
   takes P down to 1. Its later row copy fails.
4. In the same group, ``FREE seq=15`` takes P to zero, and ``SEQ_NEW`` and ``APPEND`` of another
   sequence take P from the pool.
5. ``check``. Sequence 14 must keep C with count 1 and its old length.

Case ``dr3_cow_error`` follows these steps.

Scratch page released twice (DR-2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``DRAINING_ABORT_KEEPS_PAGES`` false the scratch page gets two decrements against a count
of 1.

1. ``SEQ_NEW ten=3 seq=12`` and an ``APPEND``, so that the scratch rows of the TREE reach into a
   fresh page X.
2. Slow reads (``mem read=400..500``), then ``TREE seq=12`` with its prefix reads still to come
   when the scratch rows are acknowledged.
3. ``FREE seq=12`` once the sequence is READING. It takes every page, X included, to zero and
   onto the tenant's deferred list.
4. A read error on a later prefix read (``error read range=<pool> count=1``). The job aborts.
5. ``check``. ``USED`` must return to 0, and a new sequence must get the same pages.

Case ``dr2_free_tree_error`` follows these steps.

Walk merges an old line after the write-back left the buffer (R2-1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``HOLD_WALKED_WRITEBACKS`` false the walk reads the line from memory before the write-back
lands, the B frees the buffer entry, and the merge then finds neither a cache line nor a buffer
entry and takes the old beat.

1. ``SEQ_NEW seq=5`` and an ``APPEND`` that allocates a page, so that table line 0 of sequence 5
   is dirty in the cache.
2. ``mem write=100..200 read=400..500``. A read issued after the write-back is then answered
   from memory before the write-back commits, and its data returns after the B.
3. APPENDs to other sequences whose line 0 falls in the same set (sequence numbers equal to 5
   modulo 64, for example 69, 133, 197 and 261), until the line of sequence 5 is evicted.
4. ``FORK seq=5 new=6`` at once (a ``FREE seq=5`` meets the same case).
5. ``TREE`` on sequence 6 and ``check``. The child table must hold the page of step 1.

Case ``wb_walk_merge`` follows these steps.

Old write-back found by the reused sequence (R2-2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``FREE_WAITS_FOR_WRITEBACKS`` false FREE completes while a write-back of the freed
sequence is still in the buffer. A FORK reuses the number and slot, and the old entry becomes
the newest buffered copy of a line of the new table.

1. ``SEQ_NEW seq=90 bt=S`` and an ``APPEND`` so that a table line is dirty, and a second
   sequence 91 with a few tokens.
2. ``mem write=300..500`` so that the write-back waits long for its B, then evict the line of
   sequence 90 as in the previous case.
3. ``FREE seq=90``, then at once ``FORK seq=91 new=90 bt=S``.
4. ``TREE`` and ``APPEND`` on sequence 90, then ``check``. A fill of the line must not come from
   the old entry, and the old write must not land on the new table.

Case ``slot_reuse`` reuses the slot under a new number, which covers the late write. Reusing the
number as in step 3 also covers the fill from the old entry.

Update refused for another tenant's failed line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``WRITE_AROUND`` false an update of one tenant is refused because a modified line of
another tenant cannot leave the cache.

1. ``SEQ_NEW ten=1`` for sequences 5, 69, 133 and 197 and ``SEQ_NEW ten=2 seq=261``. Line 0 of
   each table falls in one set, because the sequence numbers are equal modulo 64.
2. A write error on the table slot of sequence 5, and an ``APPEND`` that allocates a page on each
   of the four sequences of tenant 1, so that their line 0 is modified.
3. APPENDs of tenant 1 on further sequences of that set, until the write-back of line 0 of
   sequence 5 has failed and the set again holds only modified lines of tenant 1. The engine
   picks the victims, so the number of APPENDs is not fixed.
4. ``APPEND seq=261`` that allocates a page. It must complete with OK, while an ``APPEND`` of
   tenant 1 that allocates a page in that set completes with AXI_ERROR.

The ``bt_cache`` unit test covers this as its case of failed lines of eight tenants. No top-level
case covers it yet.
