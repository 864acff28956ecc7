Yarram-SDA interface specification
==================================

Yarram-SDA verifies draft token trees against paged BF16 key-value caches. Software on up to 16
tenants submits commands through one submission ring per tenant in device memory. The engine
reads them over its AXI4 manager port, keeps the sequences, block tables and page counts, runs the
attention jobs, and reports every command with a completion entry and a message-signalled write.
This document specifies what you see at the two ports. It is the reference for the reference model
and for every top-level test.

Ports
-----

The block has one clock and one reset. Every other port belongs to one of the two bus interfaces.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, synchronized on deassertion inside the block
   * - ``m_axi_aw{valid,ready}``, ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``,
       ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awprot``, ``m_axi_awcache``, ``m_axi_awqos``
     - out (ready in)
     - 3, 40, 8, 3, 2, 3, 4, 4
     - AXI4 write address
   * - ``m_axi_w{valid,ready}``, ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out (ready in)
     - 256, 32, 1
     - AXI4 write data
   * - ``m_axi_b{valid,ready}``, ``m_axi_bid``, ``m_axi_bresp``
     - in (ready out)
     - 3, 2
     - AXI4 write response
   * - ``m_axi_ar{valid,ready}``, ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``,
       ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arprot``, ``m_axi_arcache``, ``m_axi_arqos``
     - out (ready in)
     - 4, 40, 8, 3, 2, 3, 4, 4
     - AXI4 read address
   * - ``m_axi_r{valid,ready}``, ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in (ready out)
     - 4, 256, 2, 1
     - AXI4 read data
   * - ``s_axil_aw{valid,ready}``, ``s_axil_awaddr``, ``s_axil_awprot``
     - in (ready out)
     - 17, 3
     - AXI4-Lite write address
   * - ``s_axil_w{valid,ready}``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in (ready out)
     - 32, 4
     - AXI4-Lite write data
   * - ``s_axil_b{valid,ready}``, ``s_axil_bresp``
     - out (ready in)
     - 2
     - AXI4-Lite write response
   * - ``s_axil_ar{valid,ready}``, ``s_axil_araddr``, ``s_axil_arprot``
     - in (ready out)
     - 17, 3
     - AXI4-Lite read address
   * - ``s_axil_r{valid,ready}``, ``s_axil_rdata``, ``s_axil_rresp``
     - out (ready in)
     - 32, 2
     - AXI4-Lite read data

Every port name carries the house suffix ``_i`` or ``_o`` for its direction (for example
``m_axi_arvalid_o`` and ``m_axi_arready_i``).

The manager port issues INCR bursts of 1 to 64 beats of 32 bytes (``awsize`` and ``arsize`` are 5)
that never cross a 4 KiB boundary. Reads use 16 IDs and writes 8 IDs. Read ID 15 is kept for
descriptor reads, which may also use any other free read ID, and no other read uses it. A read ID
or a write ID is reused only after its last R beat or its B response. R beats of different IDs may interleave.
``m_axi_rready_o`` and ``m_axi_bready_o`` are held high outside reset, so the memory must accept
that its responses are never back-pressured. Write data follows the order of the write addresses.

Access attributes
~~~~~~~~~~~~~~~~~

Every burst on the manager port carries protection, cache and QoS attributes on ``awprot``,
``awcache`` and ``awqos`` or ``arprot``, ``arcache`` and ``arqos``. They are part of the address
payload and are stable while its valid is high. The engine sorts its accesses into five classes,
and each class takes its attributes from a register of its own, so that a memory firewall or an
interconnect can tell them apart.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Class
     - Register
     - Accesses
   * - OPERAND
     - ``ATTR_OPERAND``
     - Tenant operands and KV pages: APPEND ``k`` and ``v`` reads, page row writes and
       copy-on-write copies, ACCEPT row moves, TREE ``par`` and ``q`` reads at setup and at a
       fill, ``kn`` and ``vn`` reads for draft rows and for the stream's tree tokens, the
       stream's prefix page reads, and ``out`` writes
   * - TABLE
     - ``ATTR_TABLE``
     - Block-table cache fills and write-backs, FORK and FREE table walk reads, FORK child table
       writes
   * - SAVE
     - ``ATTR_SAVE``
     - Spill writes and the fill's reads of the save area
   * - RING
     - ``ATTR_RING``
     - Descriptor reads
   * - CPL
     - ``ATTR_CPL``
     - Completion writes and MSI writes

A burst carries the PROT and CACHE fields of its class. It carries the QOS field of its class as
well, except for three kinds of read, which carry the QOS field of ``ATTR_URGENT``: FORK table
walk reads, FREE table walk reads, and the ``par`` and ``q`` reads of a new job's setup. The
``par`` and ``q`` reads of a fill are not urgent. The reset values give table walks and job setup
a higher QoS than the stream, mark the engine's own structures privileged and tenant operands
unprivileged, and mark every access non-secure, data, bufferable and modifiable.

A burst takes the register values that are in effect in the first cycle of its address valid, and
keeps them until its handshake. A burst whose address valid rises before the AW handshake of an
AXI4-Lite write to one of these registers carries the old value, and one whose address valid
rises after that write's B response carries the new value. For a burst in between, either value
may appear. The registers can be written at any time.

The AXI4-Lite port serves the host driver and the tenants. Bit 0 of ``s_axil_awprot_i`` and
``s_axil_arprot_i`` marks a privileged access. The global block and the tenant blocks take only
privileged accesses, and the doorbell pages take accesses with any protection, so each tenant's
doorbell page can be mapped to that tenant alone. Bits 1 and 2 are ignored. An unprivileged access
to the global block or a tenant block completes with SLVERR, a write then has no effect and a read
returns 0. The registers are given in the Registers document.

Reset
-----

There is one clock domain, so a reset is a reset of the whole block. While ``rst_ni`` is low and
for the synchronizer's two cycles after it rises, no port accepts or starts a transfer: every
valid and ready output is low. A request that you present in the first cycle after ``rst_ni``
rises is held by you under the usual AXI rules and is taken once the synchronizer cycles are over.
A reset abandons every command, job and outstanding AXI transaction, so the interconnect and
memory on ``m_axi`` must be reset with the block, and no response to a burst issued before the
reset may reach the engine after it.

.. list-table::
   :header-rows: 1

   * - State
     - After reset
   * - Registers
     - Every register holds the reset value of the Registers document. ``CTRL.ENABLE`` is 0, the
       rings are disabled, ``SQ_HEAD``, ``CQ_TAIL``, ``RING_STATUS`` and ``FAULT_SEQ`` are 0,
       and every counter (``FAULT_COUNT``, ``CMD_COUNT``, ``ERROR_COUNT``,
       ``AXI_ERROR_COUNT``, ``SPILL_COUNT``, ``FILL_COUNT``) is 0.
   * - Register port
     - An access in progress is abandoned and never answered. An address or data beat taken
       before the reset is discarded.
   * - Ring front end
     - Fetched descriptors are dropped. Commands in flight get no completion entry and no
       message-signalled write.
   * - Sequences
     - Every sequence is free, unlocked and without a table fault, and every table slot is free.
   * - Block-table cache
     - The cache and its write-back buffer are empty. Write-backs in flight are forgotten, so a
       table line may never reach memory.
   * - Page pool
     - Every page is free, no page is charged (``USED`` is 0), and the deferred lists are empty.
   * - Scheduler and job contexts
     - Every job and context is abandoned, every deficit is 0 and every tenant counts as newly
       backlogged. Save areas are not read again.
   * - Copy, fork and write units, datapath
     - Every copy, walk, draft-row write and output write in flight is abandoned.
   * - Device memory
     - Not changed by the reset. Writes issued before it may or may not have reached memory, so
       the pages, block tables, ``out`` rows and completion entries of commands in flight are
       undefined.

The engine never relies on memory contents from before a reset: software rebuilds block tables,
save areas and rings, programs the registers and sets ``CTRL.ENABLE`` again.

Device memory layout
--------------------

The driver programs four kinds of areas, which must not overlap each other or any tenant's
operand window. The engine does not check this.

.. list-table::
   :header-rows: 1

   * - Area
     - Registers
     - Layout
   * - Page pool
     - ``POOL_BASE``, ``POOL_PAGES``
     - Page ``p`` (``p < POOL_PAGES``) is the 8 KiB at ``POOL_BASE + 8192 p``. Its first 4 KiB
       holds the K rows of its 16 token slots, the second 4 KiB the V rows. Slot ``s`` has its K
       row at offset ``256 s`` and its V row at ``4096 + 256 s``.
   * - Block-table window
     - ``TABLE_BASE``, ``TABLE_SLOTS``
     - ``TABLE_SLOTS`` slots of 4 KiB. A block table holds 2,048 little-endian 16-bit page IDs,
       entry ``i`` naming the page of tokens ``16 i`` to ``16 i + 15``.
   * - Save area
     - ``SAVE_BASE`` per tenant
     - 33 KiB that the engine uses while the tenant has a TREE job, laid out as described under
       Spill and fill.
   * - Rings
     - ``SQ_BASE``, ``CQ_BASE`` per tenant
     - Submission entries of 64 bytes and completion entries of 16 bytes.

A token row is 128 BF16 values (256 bytes), dimension 0 at the lowest address. The operands of
TREE and APPEND are contiguous row arrays in the tenant's operand window (``WIN_BASE``,
``WIN_SIZE``).

The content of a block table in memory is unspecified while its sequence is live, because the
engine keeps recently used lines in a write-back cache. The engine alone writes block tables.

Rings and completions
---------------------

Each tenant has a submission ring (``SQ_BASE``, ``SQ_SIZE``) and a completion ring (``CQ_BASE``,
``CQ_SIZE``). Software writes descriptors at the submission tail and then writes the new tail to
the tenant's doorbell. The engine fetches descriptors from its head, which it publishes in
``SQ_HEAD``. A ring is empty when head equals tail, so a ring of N entries holds at most N - 1.

The engine writes one completion entry per command at the completion tail (``CQ_TAIL``) and
advances it. Software reads entries and writes its new completion head to the doorbell page. The
phase flag of an entry is 1 during the first pass through the ring and toggles each time the tail
wraps, so software can find new entries without reading ``CQ_TAIL``. After the completion entry's
write response, the engine writes ``MSI_DATA`` (32 bits) to ``MSI_ADDR`` when ``MSI_ADDR`` is not 0,
as one beat whose strobes cover exactly those four bytes.

A command is dispatched only while its tenant's completion ring has a free entry for it: the free
entries (``CQ_SIZE - 1`` minus the entries not yet consumed by software) must exceed the number of
the tenant's commands already dispatched and not yet completed. Every dispatched command therefore
has a place for its status, and a tenant that never reads its completions stops only itself.

Descriptor format
~~~~~~~~~~~~~~~~~

A descriptor is 64 bytes, little endian. Fields not used by the opcode, and the reserved bytes,
must be zero.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - SEQ_NEW
     - APPEND
     - FORK
     - TREE
     - ACCEPT
     - FREE
   * - 0
     - opcode
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - 1
     - grp
     -
     -
     -
     - heads per node, 1 to 64
     -
     -
   * - 2 to 3
     - seq
     - seq
     - seq
     - parent seq
     - seq
     - seq
     - seq
   * - 4 to 5
     - arg
     - ten
     -
     - new seq
     -
     -
     -
   * - 6 to 7
     - count
     -
     - tok, 1 to 32,768
     -
     - nodes, 1 to 64
     -
     -
   * - 8 to 15
     - addr0
     - bt
     - k
     - bt of the new sequence
     - par
     - path bitmap
     -
   * - 16 to 23
     - addr1
     -
     - v
     -
     - q
     -
     -
   * - 24 to 31
     - addr2
     -
     -
     -
     - kn
     -
     -
   * - 32 to 39
     - addr3
     -
     -
     -
     - vn
     -
     -
   * - 40 to 47
     - addr4
     -
     -
     -
     - out
     -
     -
   * - 48 to 63
     - reserved
     -
     -
     -
     -
     -
     -

Addresses are 40 bits in 64-bit fields. The ACCEPT path is a 64-bit bitmap in which bit ``n``
selects draft node ``n``, so a path is always strictly ascending.

Completion format
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0 to 1
     - index
     - Ring slot of the descriptor (0 to ``SQ_SIZE - 1``)
   * - 2
     - status
     - See the status table
   * - 3
     - opcode
     - Opcode of the descriptor as read
   * - 4 to 5
     - seq
     - The descriptor's seq field as read
   * - 6 to 7
     - length
     - L of ``seq`` after the command, 0 when ``seq`` is not live afterwards or is owned by
       another tenant. A TREE reports the L it ran over.
   * - 8
     - flags
     - Bit 0 is the phase flag
   * - 9 to 15
     - reserved
     - 0

Statuses
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - The command took full effect
   * - 1
     - QUOTA_EXCEEDED
     - The pages needed would take the tenant over ``LIMIT``
   * - 2
     - POOL_EMPTY
     - The pages needed would leave too few free pages for the unused reserves of all tenants
   * - 3
     - FOREIGN_SEQUENCE
     - A sequence is not live or is owned by another tenant, or a page read by a job has an
       owner other than the job's tenant
   * - 4
     - MALFORMED_TREE
     - A parent index is not below its node, node 0 is not the root, or there is more than one root
   * - 5
     - COUNT_OVERFLOW
     - A page count would pass 255
   * - 6
     - AXI_ERROR
     - A read or write of the command returned SLVERR or DECERR, or the sequence has a table fault
   * - 7
     - MALFORMED_COMMAND
     - Bad opcode, field, alignment, window or table slot, length limit, pending draft rows or bad path

Commands
--------

A sequence has a length L (tokens committed) and a count S of pending draft rows, stored at
positions L to L + S - 1 after a TREE. Its block table names the pages that hold positions 0 to
L + S - 1. Every page has a reference count (the number of block-table entries that name it) and
an owner, the tenant that allocated it.

.. list-table::
   :header-rows: 1

   * - Command
     - Preconditions
     - Effect
   * - SEQ_NEW ten seq bt
     - ``ten`` is the ring's tenant, seq not live, ``bt`` a free table slot
     - seq live and owned by ``ten``, L = 0, S = 0, table at ``bt``
   * - APPEND seq tok k v
     - seq IDLE, S = 0, 1 <= tok, L + tok <= 32,768
     - Token rows ``k + 256 j`` and ``v + 256 j`` (j < tok) stored at positions L + j, L += tok
   * - FORK seq new bt
     - seq IDLE, S = 0, new not live, ``bt`` a free table slot
     - new live with the parent's table, L and owner, every page count + 1
   * - TREE seq nodes par q kn vn out grp
     - seq IDLE, S = 0, 1 <= nodes, 1 <= grp, nodes x grp <= 64, L + nodes <= 32,768, a valid tree
     - Draft rows stored at L to L + nodes - 1, attention outputs written to ``out``, S = nodes
   * - ACCEPT seq path
     - seq IDLE, every path node below S
     - Accepted rows moved down to L, L + 1, ..., L += path length, S = 0, pages wholly beyond
       L released
   * - FREE seq
     - seq IDLE or READING
     - Every page of positions 0 to L + S - 1 released once, seq no longer live

Checks at decode
~~~~~~~~~~~~~~~~

The front end checks each descriptor in this order, and the first failing check gives the status.

1. MALFORMED_COMMAND: unknown opcode; a nonzero reserved byte or unused field; an address with
   bits above 39 set; ``seq`` or ``new`` of 512 or more; ``ten`` of 16 or more; ``tok``,
   ``nodes`` or ``grp`` out of range; an operand not aligned (``k``, ``v``, ``q`` and ``out`` to 256 bytes,
   ``kn`` and ``vn`` to 4 KiB, ``par`` to 64 bytes, ``bt`` to 4 KiB); an operand range not wholly
   inside the tenant's window (APPEND ``k`` and ``v`` of ``256 tok`` bytes, TREE ``par`` of
   ``nodes`` bytes, ``kn`` and ``vn`` of ``256 nodes`` bytes, ``q`` and ``out`` of
   ``256 nodes grp`` bytes); an operand range that ends above 2^40, even in a window that reaches
   past it; a ``bt`` outside the table window.
2. FOREIGN_SEQUENCE: SEQ_NEW with ``ten`` not the ring's tenant; ``seq`` (the parent for FORK)
   not live or owned by another tenant, except for SEQ_NEW; SEQ_NEW ``seq`` or FORK ``new``
   live and owned by another tenant.
3. Waiting: the command waits at the head of its ring, without a status, while ``seq`` (or
   SEQ_NEW's ``seq``, or FORK's ``new``) is owned by this tenant and is BUSY, READING or
   DRAINING, with one exception: FREE proceeds on a READING sequence. A TREE also waits while
   the tenant has another TREE job. Other tenants are never held up by this. A command that
   leaves the wait is checked again from step 1, so a command queued behind FREE of its
   sequence fails with FOREIGN_SEQUENCE.
4. MALFORMED_COMMAND: SEQ_NEW ``seq`` or FORK ``new`` live (for FORK also ``new`` equal to
   ``seq``); a table slot already held by a live sequence, by one whose FREE has not completed
   or by the new sequence of a FORK in flight; S not 0 for APPEND, FORK and TREE; L + tok or
   L + nodes over 32,768; an ACCEPT path bit at or above S.
5. AXI_ERROR: the sequence has its table-fault flag set, for every command except FREE.
6. The unit's own checks, in the order in which it runs them:

   * APPEND: QUOTA_EXCEEDED, then POOL_EMPTY, then AXI_ERROR for a failed transfer. A command
     that fails its reservation makes no transfer.
   * TREE: AXI_ERROR for a failed read of the parent array or of a query row, then
     MALFORMED_TREE, then QUOTA_EXCEEDED, then POOL_EMPTY, then the first failure of the job
     (AXI_ERROR for a failed transfer, FOREIGN_SEQUENCE for a page owner mismatch).
   * FORK: COUNT_OVERFLOW or AXI_ERROR from the table walk.
   * ACCEPT and FREE: AXI_ERROR for a failed transfer.

Two failures inside one command whose order depends on memory timing, such as a count overflow
and a failed walk read in one FORK, or a page owner mismatch and a failed prefix read in one
TREE, give AXI_ERROR. A failed transfer is charged only when it happened, so a FORK whose walk
stops at an overflow before a read is issued completes with COUNT_OVERFLOW.

Sequence locks and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each tenant's descriptors are dispatched in ring order. A command may be dispatched before the
tenant's earlier commands complete, so completions can arrive out of submission order and carry
the ring slot. A sequence is IDLE, BUSY (a command is changing it), READING (its TREE job has
finished all writes and only reads) or DRAINING (freed while READING). Dispatch locks a
command's sequences BUSY (both for FORK), and completion unlocks them. A TREE sequence becomes
READING once its draft rows are written, and IDLE when the job retires. A job that has already
failed when its draft rows are written leaves the sequence BUSY and releases the draft rows
itself, so a FREE queued behind it waits for its completion.

The outcomes where commands meet are these.

* Two commands on one sequence from one tenant run in ring order, because the second waits.
* FREE of a READING sequence releases the pages at once (their counts drop now) and marks the
  sequence DRAINING. Its completion is written after the job retires, and only then are the
  sequence number and the table slot free again. A FREE of a READING sequence that fails also
  completes only after the job retires, and leaves the sequence IDLE.
* FREE completes, and releases its sequence number and table slot, only after every block-table
  write-back of that sequence has its write response. A SEQ_NEW or FORK that names the slot
  before FREE's completion fails with MALFORMED_COMMAND. A new sequence therefore never sees an
  old table line.
* FORK reads the parent's table while cache lines of the parent may be waiting for their
  write-back. The child table always equals the parent's table as of FORK's dispatch.
* Commands of different tenants are independent, except through the shared page pool, where the
  order of reservations between tenants is free.
* Commands of one tenant on different sequences may complete in any order.

A command's completion is accepted by the completion unit no later than the cycle in which any
of its sequences, table slots, pages, reservations or contexts is unlocked or released. The
engine takes the completion first and lets go of what the command holds afterwards, so a later
command of the tenant that waits for one of these can never complete ahead of it. The count
changes that are the command's own work (the decrements of FREE and ACCEPT, and the undo of a
failed command with the return of its unused reservation) come before the completion, as its
write-backs do. The completion unit writes completion entries in the order in which it accepts
them.

Ring order on one sequence holds for every command that reaches the wait of step 3 of the checks
at decode. It also holds for a command refused at step 2 because its sequence is not live or
belongs to another tenant, because no earlier command of the tenant can still hold that sequence.
The other refusals before the wait take no lock, and their completions may come before those of
earlier commands on the same sequence. These are a bad field (step 1), a SEQ_NEW whose ``ten`` is
not the ring's tenant, and a FORK whose ``new`` is live and owned by another tenant.

Page allocation
---------------

A command that needs pages reserves all of them in one step, before it changes anything. With
``used`` the pages charged to the tenant and n the pages needed, the grant requires
``used + n <= LIMIT``, else QUOTA_EXCEEDED. After the grant the free pages must still cover the
sum of every tenant's unused reserve ``max(0, RESERVE - used)``, the requester's own counted
after the grant, else POOL_EMPTY. A request that fits inside the tenant's own unused reserve
therefore always passes. Pages that the command reserved but did not use are returned when it
ends.

The pages a command needs are these. APPEND needs the new pages for positions L to L + tok - 1,
plus one when the partial last page (L not a multiple of 16) is shared (count above 1). TREE
needs the same for its ``nodes`` draft rows. FORK, ACCEPT and FREE need none.

A page is charged to its owner from allocation until it returns to the free pool. Block ``i`` of a
sequence is allocated from free list ``(i + offset) mod 16``, where a sequence's list offset is
its sequence number mod 16 at SEQ_NEW and is inherited by a FORK child. Which page ID is
allocated is otherwise free, and the reference model must not predict it.

A shared page is copied before it is written (copy-on-write). The valid rows of the old page are
copied to a new page owned by the writer's tenant, the block-table entry is switched only after
the copy's writes are acknowledged, and only then is the old page's count decremented. A
copy-on-write is committed at its switch: a command that fails afterwards keeps the private
copy, charged to the tenant.

A page whose count reaches zero returns to the free pool at once, unless its owner has a live
TREE job. It then waits on the owner's deferred list, still charged to the owner, until that job
retires. A FORK whose increment would take a count past 255 undoes the increments it made and
fails with COUNT_OVERFLOW.

Rules settled by the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Murphi models described in the Protocol models document fixed these rules, which the engine
follows and the reference model assumes.

* A tenant has a live job from the dispatch of its TREE until the job retires, which follows
  the acceptance of that TREE's completion. A page reaching zero is deferred exactly while its owner has a live
  job, and the deferred pages return to the pool, and leave the owner's charge, when the job ends
  by retirement or abort.
* A copy-on-write is decided when the pages are reserved. A page whose count is 1 is written in
  place, because its count cannot rise while the sequence is locked.
* A FORK that fails undoes exactly the increments that succeeded, so every count returns to its
  value before the FORK.
* An aborted TREE releases its draft pages only after its outstanding draft-row writes have their
  responses.
* FREE of a READING sequence releases the pages at once and completes when both its own table
  walk and the job have ended, in either order.
* A table walk and a cache fill always see the newest copy of a table line, whether it is in the
  cache, in the write-back buffer or in memory, and two write-backs of one line are never open
  at once. This holds after a failed write-back too, because the engine keeps the line until
  FREE of its sequence (see the table of traffic that belongs to no command).

Failed commands
~~~~~~~~~~~~~~~

A failed command leaves no change that software can see, with three exceptions. A copy-on-write
committed before the failure stays. An AXI_ERROR during a data copy may leave page contents
beyond the length undefined. A failed TREE may have added its first page's array-busy cycles to
``ARRAY_CYCLES`` (Registers). L, S, counts and charges are otherwise restored.

A TREE job aborted by an AXI error, a page owner mismatch or a failed scratch reservation frees
its context and its scratch pages wholly beyond L, keeps a committed copy-on-write page, sets
S = 0 and completes with the status. If the sequence is DRAINING, FREE owns its pages and the
abort frees only the context.

A TREE that fails with any status other than AXI_ERROR has written nothing to its ``out`` rows.
After AXI_ERROR the ``out`` rows are undefined, and the job has written nothing outside ``out``,
the draft positions of its sequence and its tenant's save area.

Failed transfers
~~~~~~~~~~~~~~~~

A read burst fails when any of its beats carries SLVERR or DECERR, whichever beat it is, and a
write burst fails when its B response does. The engine never retries a burst, and
``AXI_ERROR_COUNT`` counts each failed burst once. The table gives, for every kind of transfer,
the status, the command that gets it and what changes. "No change" means that L, S, the block
table, every count and every charge are as before the command.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Failed transfer
     - Status
     - Effect
   * - Descriptor read
     - none
     - The ring halts (``RING_STATUS`` bits 0 and 1) and ``FAULT_COUNT`` rises by one. The
       descriptor is not consumed and ``SQ_HEAD`` stays. The ring's commands in flight and
       other rings go on.
   * - Completion write
     - none, the entry is lost
     - The ring halts (``RING_STATUS`` bits 0 and 2) and ``FAULT_COUNT`` rises. The command's
       effect stands. ``CQ_TAIL`` still advances over the entry, whose content is undefined,
       no MSI is sent for it and ``ERROR_COUNT`` does not count it.
   * - MSI write
     - none
     - ``RING_STATUS`` bit 3 is set and ``FAULT_COUNT`` rises. The ring goes on.
   * - Block-table write-back
     - AXI_ERROR for later commands on the sequence, except FREE
     - The sequence's table-fault flag is set, ``FAULT_SEQ`` records it and ``FAULT_COUNT``
       rises. The command that caused the eviction is not affected. The engine keeps the line
       that failed and uses it instead of the older line in memory, so FREE releases exactly the
       pages that the sequence references.
   * - Cache fill (a table line read for a lookup)
     - AXI_ERROR, to the command whose lookup missed
     - No line is installed. APPEND, TREE and ACCEPT fail with no change, apart from a
       copy-on-write committed before the failure. A TREE that fails this way writes nothing
       to ``out``.
   * - Table line read ahead of a TREE (at its decode, for its first block)
     - none
     - No line is installed and ``FAULT_COUNT`` rises. The TREE's own lookup reads the line
       again, and only a failure of that read fails the TREE.
   * - Table walk read (FORK)
     - AXI_ERROR, to the FORK
     - The increments that were made are undone, the child is not live and its slot stays free.
   * - Table walk read (FREE)
     - AXI_ERROR, to the FREE
     - No change. FREE counts pages down only once its whole table has arrived, so a failed
       beat anywhere in the walk leaves every count as it was, also where the cache supplied
       the lines before it. The sequence stays live and keeps its table slot, and its
       table-fault flag is neither set nor cleared. You can issue FREE again. If the sequence
       was READING and its TREE job aborted before the FREE completed, the job left its draft
       pages to the FREE, so they stay in the table: S keeps the TREE's node count, the draft
       rows are undefined and the pages stay charged until a FREE succeeds. A job failure is
       not seen at the ports when it happens, so after a TREE that failed while its draft rows
       were written and a FREE queued behind it that fails, S is either the node count as
       above or 0 with the draft pages released. A FREE that succeeds later releases the same
       pages in both cases. While the table cannot be
       read, every page of the sequence stays charged to the tenant, because the engine learns
       the page IDs only from the table.
   * - Child-table write (FORK)
     - AXI_ERROR, to the FORK
     - As for a failed walk read. The child's table in memory is undefined. No table fault is
       set and ``FAULT_COUNT`` does not change.
   * - APPEND source read (``k`` or ``v``)
     - AXI_ERROR, to the APPEND
     - No change, apart from a committed copy-on-write. Rows at positions L and above are
       undefined.
   * - APPEND page write, copy-on-write read or write
     - AXI_ERROR, to the APPEND
     - As for a failed source read. A copy-on-write that fails before its switch leaves the
       shared page in place and returns the new page.
   * - TREE parent array or query read (setup)
     - AXI_ERROR, to the TREE, before every other check of the job
     - No change. The job makes no draft-row, stream or output transfer after the failure is
       known, and ``out`` is not written.
   * - TREE draft-row read (``kn`` or ``vn``) or write
     - AXI_ERROR, to the TREE
     - The job is aborted as Failed commands describes. S is 0 and the draft positions are
       undefined. ``out`` is undefined.
   * - TREE stream read (prefix rows of a page)
     - AXI_ERROR, to the TREE
     - As for a failed draft-row transfer.
   * - TREE output write
     - AXI_ERROR, to the TREE
     - As for a failed draft-row transfer. The job still waits for every write response
       before it completes.
   * - ACCEPT row move read or write
     - AXI_ERROR, to the ACCEPT
     - L and S are unchanged, no page is released and no count changes. The draft rows are
       undefined, and the rows below L are not written. An ACCEPT of the empty path then drops
       the draft rows, or FREE releases the sequence.

A halted ring fetches and dispatches nothing. Its commands in flight complete. Descriptor reads
that the engine requested before the halt may still be issued on the port, and the descriptors
they return are dropped. Writing ``RING_CTRL.CLEAR_HALT`` resumes fetching at ``SQ_HEAD``. ``FAULT_COUNT`` counts every fault
that the table names, also several in one cycle. The engine and the other tenants go on after
every failed transfer, and a failed transfer changes nothing of another command, another sequence
or another tenant.

The engine keeps at most one table line per tenant whose write-back failed, and releases it only at
FREE of its sequence. While a tenant has such a line, a command of that tenant whose table write
must evict a modified table line may complete with AXI_ERROR, and leaves no change beyond the
exceptions of Failed commands. A failed write-back never makes a command of another tenant fail.
More precisely, a command completes with AXI_ERROR because of a table write that was refused only
while a sequence of its own tenant has its table-fault flag set and has not completed a FREE.
Software should therefore free a sequence with a table fault soon.

TREE attention
--------------

A TREE job computes one output row for every query row ``r = n grp + h``, where ``n`` is the node
and ``h`` the head (``h < grp``). Its query row is at ``q + 256 r`` and its output at
``out + 256 r``. Node ``n`` has its K row at ``kn + 256 n`` and V row at ``vn + 256 n``, and its
parent ``par[n]`` (signed byte). Node 0 is the root with ``par[0] = -1`` and every other node has
``0 <= par[n] < n``. Any other entry fails the job with MALFORMED_TREE before it has any effect
beyond ``ARRAY_CYCLES`` (see Failed commands): a
negative entry of a node other than 0 is a second root, an entry of node 0 other than -1 means
node 0 is not the root, and an entry at or above its own node is a parent not below its node.
Only the first ``nodes`` bytes of ``par`` are read.

Row ``r`` attends to the prefix positions 0 to L - 1 of the sequence and to the tree nodes that
are ancestors of ``n`` or ``n`` itself. With K and V the BF16 rows of those tokens,

``s_j = (q_r . k_j) x SOFTMAX_SCALE``, ``out_r = sum_j softmax(s)_j v_j``,

rounded to BF16 with round to nearest even. Products of BF16 values are exact, sums and
probabilities are FP32, and the result must lie within 2 BF16 ulps of the same expression
computed in float64 for at least 99.9% of output elements. The Arithmetic document gives the
handling of zeros, infinities, NaN and subnormal numbers.

Scores are always finite. Every product of a Q and a K element, every FP32 addition of a score's
adder tree and the scaling of the score saturate to plus or minus the largest finite FP32 value
(``0x7F7F_FFFF``) instead of overflowing. The adder tree sums the dimensions of a half before the
two halves are added (dimension 0 with 1, then 0 and 1 with 2 and 3, and so on up to 0 to 63 with
64 to 127), each addition rounded to nearest even. The scaling multiplies the sum by
``SOFTMAX_SCALE`` times log2(e), both rounded to FP32, because the softmax uses powers of two. A
row whose products and partial sums all stay in the FP32 range has the score of the formula
above. Where one saturates, the expected score is that of this saturating FP32 tree and scaling,
and the output follows from it as above. When the products of a score all have one sign, this
score is the exact dot product clamped to the FP32 range, then scaled and clamped again, which is
how the golden values are computed.

The sum of P times V is an FP32 sum that follows IEEE 754, so it can overflow to infinity, and an
output whose value rounds above the BF16 range becomes a BF16 infinity of its sign. A row that
sees a BF16 infinity or NaN, in its Q row or in the K or V row of a visible token, has unspecified
outputs. Such inputs never hang the engine and never change the outputs of other rows or jobs.

The job also writes the nodes' K and V rows to positions L to L + nodes - 1 of the sequence, so
that ACCEPT can keep them. The job completes, and the sequence returns to IDLE with
S = nodes, after every output and draft-row write has its response.

ACCEPT with a path of c nodes ``p_0 < p_1 < ... < p_(c-1)`` copies the rows at position
``L + p_j`` to ``L + j`` for ascending j, then sets L to L + c and S to 0, and releases the pages
that hold no position below the new L. An empty path releases the draft rows only.

Scheduling
----------

The engine keeps four job contexts. A tenant with a TREE job is backlogged. Service is shared by
deficit round robin in array cycles at page granularity, and the round visits tenants in index
order. Each visit adds ``WEIGHT x QUANTUM`` to the tenant's deficit. A page costs the larger of its
array cycles (4 R for R query rows, counted per group of four tokens) and its read beats (16 per
token of K and V). The deficit may go negative and carries over between a tenant's jobs. It is
cleared only when the tenant has had no job for a whole round. A tenant that becomes backlogged
after such a round is served at the next page boundary, once per round, and charged for it, also
when the round is waiting for a spilled tenant to be filled.

A visit that needed a fill lasts at least ``STINT`` array cycles of charged cost, even where this
takes the deficit below zero. The tenant then sits out its later visits, which only credit it,
until its deficit is positive again, so over a long run its share follows its weight to within a
page. With ``STINT`` at 0 every visit ends once its deficit is spent. A visit ends before its stint
when the job has no page left or aborts. A newly backlogged tenant that cuts in interrupts the
stint, and the visit resumes after the new tenant's visit with the rest of it.

A backlogged tenant between two jobs keeps its place and its deficit in the round. This holds
while its job has issued its last page and is being finalized, and while its next TREE is being
dispatched, waits for a context, or is in setup or reservation. Its visits in that time are
credited and passed over at once, and the credit kept is bounded to one visit, ``WEIGHT x
QUANTUM`` or the deficit it already had if that is larger. Its next job then starts its first
visit with that deficit, so the time between its jobs is not service lost to it.

While a tenant without a job has a decoded TREE at the head of its ring that can dispatch now (its
sequence not BUSY and room in its completion ring), or a new job is in setup or fill, the running
stream is limited to 9 read IDs, a preempted job keeps at most 3 pages in flight, and no
look-ahead fill starts. The limit is dropped as soon as that TREE cannot dispatch. ACCEPT, APPEND
and other commands at the head of a ring do not count.

Spill and fill
~~~~~~~~~~~~~~

Every backlogged tenant takes part in the round, whether its job holds a context (resident) or
not (spilled). A spilled job keeps its deficit and its place in the round, and a visit that
reaches it waits until it has been filled. A resident job keeps its context between visits and
needs no fill.

Contexts are spilled ahead, never merely because a visit ended. While a spilled tenant is due and
no context is free, the engine spills one resident context as soon as the spill unit is idle, so
that a context is free for the next fill. The victim is the context whose tenant's next visit
lies furthest ahead of the current visit in round order. It is never the tenant of the current or
the next visit, its next visit comes after that of the tenant to be filled, and it has no page in
flight. The job of a newly backlogged tenant is kept until its first visit, and a job that has
streamed no page since it started or was filled is kept unless the round is waiting for the fill.
A job whose last page has been issued is never spilled. It is finalized and retires. Only a
context with no page in flight is spilled, filled or finalized.

The fill goes to the first spilled tenant in round order from the current visit whose next visit
will stream, which is one whose deficit plus one visit's credit is positive. It runs while the
other contexts stream. One spill and one fill run at a time. A job of a newly backlogged tenant
is given a context before any fill.

A tenant without a job whose TREE can dispatch is handled as follows.

* A context is marked to drain only while the TREE is decoded at the head of the ring and can
  dispatch now, and the mark is dropped as soon as it cannot. The marked context is the one whose
  last page is oldest, because it drains soonest. It issues no further page and is spilled once
  its pages in flight have retired. Another resident context that drains first may be spilled
  instead.
* The new job takes the context over as its spill starts. Its setup reads and its first page's
  reads are issued at once, so that their latency overlaps the spill, and a running fill does
  not delay them. The first page goes out at once only while the tenant's deficit is not below
  zero. Otherwise it waits for the tenant's visit.
* The new job's first page waits at the QK array's input until all its query and mask rows are
  written, since until then the context holds the victim's.
* A per-row release bitmap holds the new job's first softmax update of a row until the spill has
  read that row's statistics, and its first PV write of a row until the spill has read that
  accumulator row. Rows at or above the victim's R start released. Every bit is set when the
  spill ends or is abandoned (write error, abort or reset), so that no row waits for a read that
  never comes.
* A taken-over context is freed only when the spill has read its last row and the job using it
  has ended. An abort or error of the victim never frees it.
* Two new tenants within one spill each start once their query and mask rows are written. The
  softmax and PV updates of the second wait for the second spill.

A spill writes the job's state to its tenant's save area with ``SAVE_BASE`` as it reads at the
time of the spill. A fill reads it back and reads the R query rows at ``q`` again. The parent
array is read once, at the job's setup, and the engine keeps a copy of it with the job, from
which every fill rebuilds the ancestor masks. A tree is therefore judged once, at setup, and a
change of ``par`` after the job's setup has no effect on the job. Software must leave ``q``,
``kn`` and ``vn`` unchanged, and ``SAVE_BASE`` of the tenant unchanged, until the TREE completes.
A resumed job's outputs equal exactly those of the same job run without a spill.

.. list-table:: Save area, R = ``nodes x grp`` rows
   :header-rows: 1

   * - Offset
     - Size
     - Content
   * - ``512 r``, r < R
     - 512 bytes
     - Accumulator row r: 128 FP32 values, element d at ``512 r + 4 d``, little-endian
   * - ``32768 + 16 r``, r < R
     - 16 bytes
     - Row statistics of row r: running maximum m (FP32) at byte 0, running sum l (FP32) at
       byte 4, bit 0 of byte 8 set once the row has seen an unmasked token, bytes 9 to 15 zero
   * - ``32768 + 16 R``, R odd
     - 16 bytes
     - Zero, filling the last 32-byte beat

A spill writes the statistics first, then the accumulator rows in ascending order. Bursts are
incremental, of whole 32-byte beats, at most 64 beats long, and never cross a 4 KiB boundary. A
job spilled before it has issued any page writes nothing, and its fill reads only ``q``. The engine writes nothing outside the save area of the job's tenant, reads back only what
the same job wrote, and the save area's contents are undefined after the job completes.

``SPILL_COUNT`` increments once for every spill started and ``FILL_COUNT`` once for every fill
started, including those that later fail. Every fill follows a spill of the same job, so when no
job is live ``FILL_COUNT`` equals ``SPILL_COUNT`` less the number of jobs that ended while
spilled.

The interactions of spill and fill with other events are as follows.

* FREE of the sequence of a spilled job behaves as for a resident job. The pages' counts drop at
  once, the sequence becomes DRAINING, and the job stays live while it is spilled, so the pages
  whose count reaches zero stay on the tenant's deferred list until the job retires. The job is
  filled and runs as usual, and FREE completes after the job retires.
* A job that fails while spilled (its draft-row write fails) is not filled again. It releases its
  draft rows, unless a FREE has made the sequence DRAINING, and completes with its status.
* An error response on a spill write or on a fill read (save area or ``q``) fails the job
  with AXI_ERROR. Its draft rows and context are released as for any aborted TREE, no page is
  lost, and the other tenants' jobs go on. A fill fails with no other status.
* A reset during a spill or a fill abandons it with every other job. The save area is not read
  again.
* When a tenant becomes owed service just after a resident job has issued its last page, that job
  is finalized, not spilled, and the tenant takes its context after it retires or another context
  is freed, whichever comes first.

Text command format
-------------------

The test harness reads commands in the form below, one per line, with ``#`` starting a comment.
Numbers are decimal or hexadecimal with ``0x``, and ``_`` may separate digits. Keywords may be
separated by any amount of blank space.

.. code-block:: text

   SEQ_NEW ten=3 seq=17 bt=0x40_0010_0000
   APPEND  seq=17 tok=37 k=0x40_2000_0000 v=0x40_2100_0000
   FORK    seq=17 new=18
   TREE    seq=18 nodes=23 par=0x40_3000_0000 q=0x40_3001_0000 kn=0x40_3002_0000 vn=0x40_3003_0000 out=0x40_3004_0000 grp=2
   ACCEPT  seq=18 path=0,2,7,11
   FREE    seq=17

FORK's ``bt`` is optional, and the harness chooses a free table slot when it is missing. The
command goes to the ring of the tenant that owns ``seq`` (for SEQ_NEW, ``ten``), unless the line
gives ``ten=`` explicitly. ``path=`` with no nodes is the empty path. Harness settings (memory
latency, error injection, register values, operand data and resets) are described in the Command
files section of the Top-level verification document.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - Read-beat share
     - At least 85% of cycles carry a read beat during a 64-row tree over an 8,192-token prefix,
       with 500-cycle memory latency and 10% random R-channel stalls
   * - Fairness
     - With 16 tenants backlogged at weights 1 to 4, each tenant's share of array-busy cycles stays
       within 5% of its weight share over every 200,000-cycle window
   * - Start latency
     - A newly backlogged tenant starts within 2,500 cycles, counted from the B response of its
       doorbell write to the job's first array-busy cycle, which is seen as the first change of
       the tenant's ``ARRAY_CYCLES``
   * - FORK
     - Forking a 32,768-token sequence completes in at most 1,500 cycles, counted at the ports
       from the R handshake of the last beat of the FORK's descriptor to the W handshake of the
       beat that carries its completion entry, with 500 cycles of latency on reads and on write
       responses and 10% random R-channel stalls
   * - Accuracy
     - At least 99.9% of output elements within 2 BF16 ulps of a float64 result from the same
       inputs

Registers
---------

.. include:: registers.rst
   :start-line: 2
