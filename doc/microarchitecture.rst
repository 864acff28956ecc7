Microarchitecture
=================

The engine is built from twelve units around two shared paths to memory. Every read goes through
the read path inside the KV fetch unit, and every write through the AXI write port. Commands enter
through the ring front end, which checks them and hands each to the unit that owns it. TREE jobs
run on four resident contexts whose state sits beside the arrays that use it every cycle.

.. code-block:: text

                   s_axil                                         m_axi
                     |                                       (AR/R)   (AW/W/B)
                 yr_regs                                        |        |
                     |                                     yr_kv_fetch  yr_axi_wr
    doorbells --> yr_ring_fe --dispatch--+--> yr_kv_write     (rd_path)     ^
         ^           |                   +--> yr_fork_cow        |          |
         |       yr_seq_table <----------+--> yr_sched --tickets-+          |
       yr_cpl     (bt cache)                     |                          |
         ^                                 yr_tree_mask                     |
         |         yr_page_alloc              yr_qk_array -> yr_softmax -> yr_pv_array
         +--- done from every unit -----------------------------------------+

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Owns
   * - Register block
     - ``yr_regs``, ``yr_regs_write``, ``yr_regs_read``, ``yr_regs_pkg``
     - AXI4-Lite subordinate, configuration, doorbells, counters, debug page read
   * - Ring front end
     - ``yr_ring_fe``, ``yr_cpl``
     - Descriptor fetch, decode and checks, sequence locks at dispatch, table-slot bitmap,
       completion entries and MSI writes, completion-ring reservation
   * - Sequence table
     - ``yr_seq_table``, ``yr_bt_cache``
     - Live, lock and fault flops of 512 sequences, entry RAM, the block-table cache and its
       write-back buffer
   * - Page allocator
     - ``yr_page_alloc``
     - Count banks, free lists, reserve and limit, deferred lists
   * - Fork and copy-on-write
     - ``yr_fork_cow``
     - FORK and FREE table walks
   * - KV write
     - ``yr_kv_write``
     - APPEND, TREE draft rows, ACCEPT moves, copy-on-write page copies
   * - Tree-mask generator
     - ``yr_tree_mask``
     - Tree validation and the ancestor bitmap
   * - Scheduler
     - ``yr_sched``
     - Job table, contexts, DRR, spill and fill, page requests, setup and finalization
   * - KV fetch
     - ``yr_kv_fetch``, ``yr_rd_path``
     - Page gather, owner check, page tickets, all AXI reads, their access attributes and the
       reorder buffer
   * - Arrays
     - ``yr_qk_array``, ``yr_softmax``, ``yr_pv_array``
     - Scores, online softmax, accumulation, normalization, output rows, and the per-context Q,
       mask, statistics and accumulator storage
   * - AXI write port
     - ``yr_axi_wr``
     - Write tags, priority among write clients, B routing, access attributes of AW

Interfaces
----------

Every interface is a valid and ready handshake carrying a packed struct of ``yr_pkg``. A transfer
happens in a cycle where both are high. Responses return in request order per client.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Payload
     - Use
   * - ring front end
     - seq table
     - ``seq_t`` lookup, ``seq_entry_t`` response
     - Entry of each sequence a descriptor names
   * - any unit
     - seq table
     - ``seq_upd_t``
     - Create, lock, length and draft updates, release, fault. Flags select the fields written.
   * - ring front end
     - kv write, fork cow, scheduler
     - ``dispatch_t``
     - APPEND and ACCEPT, FORK and FREE, TREE, each with the entry read at dispatch
   * - every unit
     - completion unit
     - ``done_t``
     - One per command, after every write of the command has its B
   * - kv fetch, kv write
     - bt cache
     - ``bt_req_t``, ``bt_rsp_t``
     - Page of block i of a sequence, or write of that entry
   * - fork cow
     - bt cache
     - ``bt_probe_req_t``, ``bt_probe_rsp_t``
     - Merge a walked line with the cache and the write-back buffer, or invalidate it
   * - kv write, fork cow, kv fetch
     - page allocator
     - ``reserve_req_t``, ``alloc_req_t``, ``count_req_t`` on four lanes
     - Reservations, page takes, count updates and owner reads
   * - scheduler
     - kv fetch
     - ``page_req_t``
     - One stream page (prefix block or tree rows) of a context
   * - kv fetch
     - arrays
     - ``ticket_t`` and ``rd_word_t`` words
     - K and V words of each group of four tokens, in page order
   * - scheduler
     - kv write
     - ``scratch_req_t``, ``scratch_rsp_t``
     - Draft rows of a TREE job, their reservation and their release on abort
   * - scheduler
     - fork cow, page allocator, seq table
     - ``retire_t``
     - Job retire: deferred FREE completion, deferred-list splice, unlock
   * - units
     - read path
     - ``rd_req_t``, ``rd_word_t``
     - Six read clients (stream, setup and fill, descriptors, cache fills, walks, kv write)
   * - units
     - write port
     - ``wr_req_t``, ``wr_beat_t``, ``wr_rsp_t``
     - Six write clients (completions, spill, outputs, write-backs, walks, kv write)

Dispatch
--------

The front end decodes one descriptor at a time, taking the rings in turn and skipping a ring
whose head command waits on a sequence lock. Commands for the KV write unit and for the walk
engine pass through queues of four, so a long APPEND does not hold a later FORK of the same
tenant. The front end finishes SEQ_NEW and every command that fails its checks itself. The window
and table checks use ``WIN_BASE``, ``WIN_SIZE``, ``TABLE_BASE`` and ``TABLE_SLOTS`` as they stood
when the descriptor was read from the buffer, two cycles before the checks. The buffer's read data
is registered before the checks, so that they start from flops and not from the macro's output.
At its first verdict on a TREE that can dispatch and has a prefix, the front end touches line 0
of the sequence's block table in the cache, so that a miss of the line is filled while the new
job's setup is read. A failed read of the touched line raises ``FAULT_COUNT`` and fails no command.

Sequence state
--------------

The live, lock and fault bits of all 512 sequences are flops, so a reset leaves every sequence
free and no lock stuck. The other fields (tenant, L, S, table slot and list offset) sit in a RAM
that is read only for live sequences. The front end decides a dispatch with the lock flops of the
same cycle and writes BUSY in that cycle, so two commands of one tenant can never pass each other
on a sequence. A unit that changes L or S writes the whole entry, which it holds from dispatch,
so the RAM needs no read-modify-write.

Block-table cache
-----------------

The cache holds 256 lines of 16 page IDs (one beat each) in 64 sets of 4 ways, tagged by sequence
and line index, write-back and write-allocate. A write to a line that holds no valid entry yet
allocates it without a fill (``no_fill``). An evicted dirty line waits in the write-back buffer
until its B. A fill of a line in the buffer is served from it. A table walk (FORK, FREE) streams
the table from memory in 64-beat bursts and replaces each beat by the line from the cache or the
buffer. The walk keeps two probes in flight and takes their answers in order, so a line is merged
about every other cycle. Write-back buffer entries of the walked sequence are kept, even after
their B, until the walk has merged its last beat, because the memory may have returned the old
line. An entry whose write-back failed is kept until FREE invalidates its line, because memory
holds an older line than it does. FREE waits for the buffer to hold no entry of its sequence
before it releases the sequence number and slot.

Page sharing
------------

Block ``i`` of a sequence is allocated from free list ``(i + offset) mod 16``, where the offset
is set at SEQ_NEW and inherited at FORK. A walk of a sequence built by APPEND therefore sends each
of the four count banks one update per cycle and each single-port sub-bank one every four cycles.
A sequence that has pages of several origins can still send two updates to one sub-bank close
together, so the allocator arbitrates lanes per sub-bank and forwards back-to-back updates of one
page.

A FORK walk increments counts as its lines arrive, and undoes them if the walk fails. An overflow
or a failed read stops the walk from offering further groups of four, but the group already offered
stays on the lanes, unchanged, until the allocator has taken every request of it, as the handshake
requires. The undo then also covers the increments taken after the failure. A FREE walk decrements
nothing until the last line of the table has been merged without a failed beat, so a failed table
read leaves every count as it was. A FREE of a READING sequence is parked in the walk engine until
the sequence's job retires, whether its walk succeeded or failed, because the job's own unlock is
dropped while the sequence is DRAINING. A failed FREE then sets the lock to IDLE and completes with
AXI_ERROR. A TREE job that aborts while a FREE of its sequence runs leaves its draft pages to the
FREE, so if that FREE fails, the draft pages stay in the table until the next FREE.

A FORK or FREE of a sequence that holds no block (L + S = 0) has no line to walk and leaves the
walk in its first cycle. The child update of such a FORK, or the first invalidate probe of such a
FREE of a sequence that is not READING, is offered in the third cycle after the cycle in which the
command is taken.

Stream
------

A page of a TREE job is read as up to four bursts in pairs: the K rows of tokens 0 to 7, the V
rows of the same tokens, then the K and V rows of tokens 8 to 15. The read path hands the stream
the words of a pair K group, V group, so the arrays see the four K rows and four V rows of one
group together. A ticket leads each page
through the arrays. The scheduler counts tickets in flight per context and spills, fills or
finalizes a context only when its count is zero.

The arrays hold one group at a time, double-buffered. QK takes one query row a cycle, softmax
updates that row's statistics, and PV updates its accumulator, so a group takes R cycles for R
rows. At R = 64 that is 16 cycles per token, the same as the port. A group with fewer rows than
the softmax and accumulator read-modify-write latency is stretched to that latency.
