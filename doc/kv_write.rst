KV write and commit
===================

``yr_kv_write`` writes token rows into the page pool. It runs APPEND, the draft rows of a TREE job
and their release, and ACCEPT. It reserves and takes pages from the page allocator, writes block
table entries through the block-table cache, moves rows with its own read and write clients, and
updates the sequence table when a command ends.

The unit has three engines that run side by side:

* The command context runs APPEND and ACCEPT, one command at a time.
* The scratch context reserves the pages of a TREE job's draft rows, including any copy-on-write,
  and releases them when the job is aborted. It takes one job at a time.
* The draft copier copies the draft rows of reserved jobs. It queues up to four jobs and copies
  one at a time.

The engines share the reservation, take and count ports of the allocator, the cache client and
the sequence-table update port. Each port is granted round robin per request, and a granted
request stays on the port until it is taken. All row copies pass through one mover, which takes
copy chunks from the three engines round robin and owns the read client ``RD_KVW`` and the write
client ``WR_KVW``.

.. code-block:: text

   dispatch --> command context ---+                       +--> reserve, take, count lane 0
                                   +-- port sharing -------+--> block-table cache client
   scheduler -> scratch context ---+                       +--> sequence-table update
                   |  reserved jobs
                   v
                draft copier
   (all three) --- copy chunks --> mover --> RD_KVW read client, WR_KVW write client

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``pool_base_i``
     - in
     - ``addr_t``
     - ``POOL_BASE``, 8 KiB aligned
   * - ``cmd_valid_i``, ``cmd_i``, ``cmd_ready_o``
     - in, in, out
     - ``dispatch_t``
     - APPEND or ACCEPT with the sequence entry read at dispatch, sequence locked BUSY
   * - ``scratch_valid_i``, ``scratch_i``, ``scratch_ready_o``
     - in, in, out
     - ``scratch_req_t``
     - Draft rows of a TREE job (``key_addr`` is kn, ``value_addr`` is vn)
   * - ``scratch_release_valid_i``, ``scratch_release_i``, ``scratch_release_ready_o``
     - in, in, out
     - ``scratch_req_t``
     - Release of an aborted job's draft rows
   * - ``scratch_rsp_valid_o``, ``scratch_rsp_o``
     - out
     - ``scratch_rsp_t``
     - RESERVED, WRITTEN and RELEASED events, one cycle each, never held back
   * - ``scratch_abort_i``
     - in
     - one bit per tenant
     - The tenant's TREE job has failed, so its draft reservation must not go on
   * - ``upd_*``
     - out, out, in
     - ``seq_upd_t``
     - Sequence-table update
   * - ``bt_req_*``, ``bt_rsp_*``
     - out, in
     - ``bt_req_t``, ``bt_rsp_t``
     - Block-table cache client, one response per request in order
   * - ``rsv_*``, ``take_*``, ``cnt_*``
     - out, in
     - ``reserve_req_t``, ``alloc_req_t``, ``count_req_t`` and their responses
     - Reservations, page takes, and count reads and decrements on one count lane
   * - ``rd_req_*``, ``rd_word_*``
     - out, in
     - ``rd_req_t``, ``rd_word_t``
     - Read client ``RD_KVW``
   * - ``wr_req_*``, ``wr_beat_*``, ``wr_rsp_*``
     - out, in
     - ``wr_req_t``, ``wr_beat_t``, ``wr_rsp_t``
     - Write client ``WR_KVW``
   * - ``done_valid_o``, ``done_o``, ``done_ready_i``
     - out, out, in
     - ``done_t``
     - Outcome of APPEND and ACCEPT

Every response input is accepted as soon as it arrives, so the response ready outputs are high
outside reset. All ready and valid outputs are low during reset, and a command presented in reset
is taken in the first cycle after it.

Pages and rows
--------------

Position ``p`` of a sequence lies in block ``p / 16`` at slot ``p mod 16``. With ``page`` the
block's entry in the block table, its K row starts at ``POOL_BASE + 8192 page + 256 slot`` and
its V row 4,096 bytes higher. A row is eight beats.

APPEND of ``tok`` rows and TREE draft rows of ``nodes`` rows both write positions ``L`` to
``L + N - 1``, with ``N`` the row count. They need these pages:

* one new page for every block from ``ceil(L / 16)`` to ``ceil((L + N) / 16) - 1``,
* and one more when ``L`` is not a multiple of 16 and the partial last page is shared.

The page of the partial block is read from the cache and its count with a count READ. A count
above 1 means that the page is shared. New block ``b`` is taken from free list
``(b + list_offset) mod 16``, and the copy of a shared page from the list of its own block. A
table entry is written with ``no_fill`` when ``b mod 16`` is 0, because no entry of that cache
line is in use yet.

Row copies are cut into chunks of at most eight rows (64 beats) that lie in one half of one page,
K chunks before V chunks for each page. The source of a chunk is read in one burst, or in two when
it crosses a 4 KiB boundary. The destination never crosses one, because a chunk stays inside one
4 KiB half of a page. Each chunk is written with one burst.

APPEND
------

An APPEND runs these steps in order:

1. Read the page of the partial block and its count, if ``L`` is not a multiple of 16.
2. Reserve all ``n`` pages with one request. QUOTA_EXCEEDED or POOL_EMPTY ends the command at
   once with that status, the length ``L`` and the sequence unlocked, and nothing else changes.
3. Copy the partial page if it is shared (see the next section).
4. For each block from the first to the last, take a new page (except for the partial block),
   write its table entry, wait for the cache's answer and pass the block's row run to the mover.
   The source rows are ``k + 256 j`` and ``v + 256 j`` for position ``L + j``. The context runs
   one page ahead of the mover, so takes and table writes overlap the copies.
5. Wait for the write response of every chunk and for every table response.
6. Release the reserved pages that were not taken, which is none after a success.
7. Report OK with ``L + tok``, and once the report is taken, update the sequence with ``L + tok``
   and IDLE.

Copy-on-write
-------------

A shared partial page is copied before any row is written into it:

1. Take a new page.
2. Copy rows ``0`` to ``(L mod 16) - 1`` of K and of V from the old page to the new one.
3. Wait for the write responses of that copy.
4. Write the new page into the table entry of the block (the switch).
5. Decrement the old page.

Other commands see the old page until the switch, and its rows below ``L`` never change, so a job
that reads it meanwhile reads valid data. The copy is committed at the switch. A failure after
it keeps the private copy, which stays charged to the tenant. A failure before it decrements the
new page, so the copy is undone. The count of the old page may fall to 1 between the count read
and the copy (its sibling is freed), and the copy is then made anyway, which is harmless.

TREE draft rows
---------------

The scheduler sends ``scratch_req_t`` once the tree is valid. The scratch context reserves the
pages as APPEND does, makes the copy-on-write if needed, takes every new page and writes its
table entry, waits for the table responses, and updates the sequence with ``S = nodes`` (fields
only, the lock belongs to the scheduler). It then reports SCRATCH_RESERVED and hands the job to
the draft copier. The copier copies row ``n`` from ``kn + 256 n`` and ``vn + 256 n`` to position
``L + n`` and reports SCRATCH_WRITTEN once every write has its response. The RESERVED event of a
job always comes before its WRITTEN event.

A refused reservation is reported as SCRATCH_RESERVED with QUOTA_EXCEEDED or POOL_EMPTY, and
nothing has changed. A failed copy-on-write is reported as SCRATCH_RESERVED with AXI_ERROR, after
its new page is decremented and the reservation released, so nothing has changed either. No
WRITTEN event follows a RESERVED event that is not OK.

A TREE job can fail before its reservation has finished, for example when the table lookup of
its first page, made at the claim, fails. The scheduler then raises ``scratch_abort_i`` for the
tenant, and the scratch context treats the job as if a copy had failed. The reservation is
still made, because a refused one must report QUOTA_EXCEEDED or POOL_EMPTY. A granted one is
released at once and reported as SCRATCH_RESERVED with AXI_ERROR. A copy-on-write not yet
switched is undone, and pages already taken are returned. A copy switched before the abort is
seen stays, as the Interface specification allows for a copy committed before the failure.

A release (``scratch_release_i``, an aborted job with the entry of its dispatch) decrements the
recorded pages of blocks ``ceil(L / 16)`` to ``ceil((L + nodes) / 16) - 1``, updates the sequence with
``S = 0`` and reports SCRATCH_RELEASED. The copy-on-write page of block ``L / 16`` is below that
range and stays. Every reserved page is taken before RESERVED is reported, so a release has no
reservation left to return. The update is dropped by the sequence table if the sequence is
DRAINING, but the scheduler does not release such a sequence.

ACCEPT
------

ACCEPT with path bits ``p_0 < p_1 < ... < p_(c-1)`` and ``S`` draft rows runs these steps:

1. Read the pages of blocks ``L / 16`` to ``(L + S - 1) / 16`` (at most five) from the cache.
2. For ascending ``j``, copy the row at ``L + p_j`` to ``L + j``. Leading rows with ``p_j = j``
   are already in place and are skipped. Rows that are consecutive in both source and destination
   and do not start a new page are gathered into one run.
3. Wait for the write response of every chunk.
4. Decrement the pages of blocks ``ceil((L + c) / 16)`` to ``ceil((L + S) / 16) - 1``.
5. Report OK with ``L + c``, and once the report is taken, update the sequence with ``L + c``,
   ``S = 0`` and IDLE.

The decrements come before the update, so that the counts already match the table when the
sequence is unlocked. A command's report always goes before its update, so that no later command
of the sequence can complete ahead of it. The draft-row context keeps the opposite order, because
the scheduler must not act on draft rows before ``S`` is written. An empty path runs only steps 1, 4 and 5, and ``S = 0`` runs only step 5.

Moving rows down in ascending order never overwrites a row before it is read. The destination of
row ``j`` is ``L + j``, and the source of every later row ``i > j`` is ``L + p_i`` with
``p_i >= i > j``, so a write never lands on a later source. The sources of earlier rows are read
before it, because the mover issues reads in chunk order, the read path delivers the client's
words in issue order, and a chunk's write burst is requested only after all of its own words have
arrived. When row ``j``'s data is complete, every earlier read has therefore returned. Within one
run the same holds, because the whole source run is read before its write starts.

Row copies
----------

The mover accepts a chunk only when its ring buffer has room for every word of it and its write
queue has a free entry. The ring is a single-port RAM of 64 words of 1,024 bits (256 beats) behind
``yr_ram_1p``, with a staging register for the word that arrives. A word is written into the ring
in a cycle where the write side does not read it, and ``rd_word_ready_o`` falls only in a cycle
where the staging register is full and the ring is read. The write side reads a word at most once
every four cycles while it streams, and twice in a row when it starts a chunk.

A chunk's write burst is requested only when all of its words are in the ring, and its beats are
then presented in every cycle until the last. The burst cookie names the engine, so each engine
counts its own chunks from acceptance to write response. A read word with an error and a write
response with an error both set the engine's error flag. The chunk is written even when its read
failed, which can leave undefined data only in rows beyond the length.

Failures
--------

.. list-table::
   :header-rows: 1

   * - Failure
     - Outcome
   * - Reservation refused
     - APPEND ends with QUOTA_EXCEEDED or POOL_EMPTY and ``L``. TREE reports SCRATCH_RESERVED
       with that status. Nothing changes.
   * - Cache error on the lookup of the partial page
     - APPEND ends with AXI_ERROR, TREE reports SCRATCH_RESERVED with AXI_ERROR. Nothing changes.
   * - Read or write error in a copy-on-write, or an error on its switch
     - The new page is decremented and the reservation released. APPEND ends with AXI_ERROR,
       TREE reports SCRATCH_RESERVED with AXI_ERROR.
   * - Read or write error in an APPEND row copy
     - The context stops at the next page and waits for every chunk in flight. It decrements the
       new pages (read back five at a time from the record of the pages it took), releases the
       pages not taken,
       unlocks the sequence and reports AXI_ERROR with ``L``. A committed copy-on-write page
       stays. Table entries beyond ``L`` are left as they are.
   * - Cache error on a new page's table entry
     - The cache has not written the entry, so that page is decremented directly and is left out
       of the recorded pages. The rest is as for a copy error. A TREE reports SCRATCH_RESERVED with
       AXI_ERROR after its new pages are decremented.
   * - Error in a draft-row copy
     - SCRATCH_WRITTEN with AXI_ERROR. The pages stay until the scheduler's release.
   * - Cache error on an ACCEPT lookup
     - No row moves. The sequence is unlocked with ``L`` and ``S`` unchanged and AXI_ERROR.
   * - Read or write error in an ACCEPT move
     - No page is decremented. The sequence is unlocked with ``L`` and ``S`` unchanged and
       AXI_ERROR. The draft rows may hold undefined data.
   * - Cache error during an undo or a release
     - Cannot occur, because neither reads the table. The pages come from the record described
       below.

Neither an undo nor a release reads its pages back through the cache, because a refill of an
evicted line may fail and would leave a page charged. The command context writes every page that
an APPEND takes into a RAM of 2,048 page IDs, at the page's offset from the first new block, and
the undo reads them back from there. The scratch context keeps the pages of each tenant's last
draft reservation (up to five) in a table indexed by tenant, written when RESERVED is reported
with OK. A tenant has at most one TREE job, and the release of that job's draft rows comes before
its next reservation, so the release finds its own pages there.

Concurrency and latency
-----------------------

APPEND and ACCEPT run one at a time, and a second command waits on ``cmd_ready_o`` until the
first has reported. Draft-row reservations and releases also run one at a time, taken in turn when
both wait. A reservation never waits for row copies of an APPEND or of an earlier draft job,
because those belong to the other engines. It waits only for port grants, which come within a
request of the other context, and for the cache, which serves one request of this client at a
time. A cache request that misses and fills from memory can therefore hold a reservation back by
one memory latency. When four reserved jobs already wait for the draft copier, the scratch
context waits after its RESERVED event until one of them is copied. A reservation with a copy-on-write takes two memory round trips plus the copy
itself, and the next reservation waits for it.

The unit testbench measured these figures with seeds 1 to 3.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - Acceptance to SCRATCH_RESERVED of a 40-row job beside a 300-token APPEND, memory latency
       20 cycles
     - 33
   * - The same with a random latency of 50 to 300 cycles, R stalls and back-pressure
     - 54 to 64
   * - APPEND of 300 tokens, memory latency 20 cycles
     - about 5,300 (17.7 per token, against 16 for the port)
   * - APPEND of 300 tokens, memory latency 500 cycles
     - about 12,800 (42.6 per token)

At long latency the 256 beats of the ring limit the reads in flight.

Reset
-----

Every state machine, counter, pointer, queue and flag is reset. The ring, the staging register,
the beat register and the job fields are datapath and are not. A reset abandons every command and
copy in flight, so the page allocator, the sequence table and the memory must be reset with it.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``yr_kv_write``
     - Top level, command and scratch inputs, outcome and event outputs, port sharing
   * - ``yr_kv_write_ctx``
     - One context (command or scratch): job registers, window lookups and decrements,
       reservation and page bookkeeping, copy-on-write state, the row cursor
   * - ``yr_kv_write_seq``
     - The context's next step, its requests to the cache, the allocator and the row runs, and the
       final update and report
   * - ``yr_kv_write_keep``
     - Record of the pages an APPEND took, or of each tenant's draft pages
   * - ``yr_kv_write_path``
     - ACCEPT path walk: lowest path bit, skipped leading rows, run gathering
   * - ``yr_kv_write_draft``
     - Draft copier and its queue of reserved jobs
   * - ``yr_kv_write_run``
     - Row run to K and V chunks with their pool addresses
   * - ``yr_kv_write_move``
     - Chunk arbitration, source read split, ring buffer, write bursts, per-engine counts and
       errors
   * - ``yr_kv_write_share``
     - Round-robin request port with held grants and in-order response routing

Assertions check that every request, chunk, burst, beat, event and completion that the unit
drives holds its payload while it waits, that every read and write burst stays within 4 KiB, that
no page is taken beyond the reservation and no release exceeds it, that no response arrives for a
request not outstanding, that the ring neither overruns nor underruns, and that an ACCEPT run only
moves rows down and stays inside one page.

A synthesis of the unit alone at the ASAP7 slow corner with RVT cells gave about 20,200 cells, of
which 5,600 are registers, and meets the 2.222 ns clock by an estimate of the layout, with about
0.8 ns to spare in a build for speed. The unit has not been placed and routed on its own.

Verification
------------

The testbench in ``dv/unit/kv_write`` connects the unit to the real read path, write port and AXI
memory model, and to models of the page allocator, the block-table cache and the sequence table
written from the interface specification. It checks every completion and event, every row of
every live sequence against the rows it was written from, every page count against the number of
table references, every tenant's charge against the pages it holds, the free list of each new
page and the use of ``no_fill``. It runs these cases once with a fast memory and again with a
random latency of 50 to 300 cycles, 10% R stalls, 20% back-pressure on AW, W and AR and random
delays on every model port:

* APPEND of 1, 15, 16, 17, 37 and 300 tokens on one sequence, and of 37 on a fresh one.
* APPEND on a shared partial page, then on the same page once it is private.
* TREE draft rows with a copy-on-write, then ACCEPT of the path 0, 2, 7, 11.
* ACCEPT of a 63-row chain moved down one place across four page boundaries, of a 64-deep chain in
  place, of an empty path, and of a path with runs and gaps. Release of draft rows.
* QUOTA_EXCEEDED and POOL_EMPTY for APPEND and TREE (fast memory only).
* A failed source read during APPEND, a committed copy-on-write followed by a failed row copy
  (DR-3), failed draft-row writes followed by a release, a failed copy-on-write read in a TREE, a
  failed cache lookup during ACCEPT, and a failed table entry write in an APPEND and in a TREE.
* An APPEND undone while every cache read of its second new block fails, and a release of draft
  pages while reads of two of them fail, then an APPEND on the same sequence (slow memory only).
* A 40-row reservation beside a 300-token APPEND, with its latency checked against 300 cycles.

It then runs an APPEND of 300 tokens at a memory latency of 500 cycles, resets the unit in the
middle of another APPEND, and presents a new APPEND in the first cycle after the reset.

.. list-table::
   :header-rows: 1

   * - Run (``make test-kv_write``)
     - Result
   * - Event simulator, four-state, seed 1
     - PASS
   * - Event simulator, random two-state start of ``yr_kv_write``, seeds 1 to 3
     - PASS
   * - Verilator, seeds 1 to 3
     - PASS

Each run compares about 533,000 beats in about 111,000 cycles. On the design before the pages were
recorded, the two cases with failed reads left pages charged and the run failed. The top-level
case ``undo_refill_error`` makes the cache refill of an undone APPEND fail at the ports.

Limitations
-----------

* The ring of 256 beats limits APPEND to about 43 cycles per token at a memory latency of 500
  cycles.
* One draft-row reservation with a copy-on-write delays the reservations queued behind it by its
  copy.
