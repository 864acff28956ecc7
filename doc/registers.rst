Registers
=========

The engine is programmed through its AXI4-Lite subordinate port, which decodes 17 address bits
(128 KiB). The space holds one global block, one block of registers per tenant and one 4 KiB
doorbell page per tenant. Map the whole space to the host driver or hypervisor, and map each
tenant's doorbell page into that tenant's own address space, so that a tenant can ring its
doorbell but can change no setting. The block itself refuses unprivileged accesses outside the
doorbell pages, so a tenant whose accesses are unprivileged cannot reach the settings even where
the interconnect maps them.

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
   * - ``0x00000`` to ``0x00FFF``
     - Global block
   * - ``0x01000 + 0x100 t``
     - Registers of tenant ``t`` (0 to 15)
   * - ``0x02000`` to ``0x0FFFF``
     - Unmapped
   * - ``0x10000 + 0x1000 t``
     - Doorbell page of tenant ``t``

The header ``sw/yr_regs.h`` gives every offset, field mask and reset value below.

Access rules
~~~~~~~~~~~~

Every register is 32 bits wide. Address bits 1 and 0 are ignored, so a byte address selects the
word that contains it.

The global block and the tenant blocks accept only privileged accesses, those with bit 0 of
``AWPROT`` or ``ARPROT`` set. An unprivileged access there completes with SLVERR. A write then
has no effect, and a read returns 0. The doorbell pages accept any protection. Bits 1
(non-secure) and 2 (instruction) are ignored everywhere.

A write takes effect only when all four byte strobes are set. A write is refused when any of the
following holds:

* it is unprivileged and outside the doorbell pages,
* its strobes are not all set,
* the address is unmapped or the register is read-only,
* it sets a bit outside the register's fields (reserved bits must be written as 0),
* the value breaks the register's rule in the tables below,
* the register is locked, as the tables state.

A refused write returns SLVERR and changes nothing: no register, no doorbell and no pulse to the
engine. An accepted write returns OKAY. A read of an unmapped address, or an unprivileged read
outside the doorbell pages, returns 0 with SLVERR. Reserved bits read as 0.

The block serves one write and one read at a time, and holds ``AWREADY``, ``WREADY`` or ``ARREADY``
low until the response of the previous transfer on that channel has been taken. You can present
the address and the data of a write in either order or together. A read that you issue after the
B response of a write returns the written value. A read that overlaps a write of the same
register returns either the old or the new value.

Reset
~~~~~

While ``rst_ni`` is low every ready and valid of the port is low and no transfer is taken. Reset
returns every register to the value in the tables, clears the counters and abandons any
transfer in progress, so a write whose B response has not been sent leaves no trace and is never
answered. An address or data beat taken before the reset is discarded. The readys rise in the
cycle after the register block leaves reset. The block takes its reset from the engine's reset
synchronizer, so it leaves reset two clock edges after ``rst_ni`` rises, and no transfer is taken
in those two cycles either. An access that you present in any cycle after ``rst_ni`` rises is held
until the readys rise and is then served normally.

Global block
~~~~~~~~~~~~

Base addresses are 40 bits wide and are split over a ``_LO`` and a ``_HI`` register. ``_HI`` holds
address bits 39 to 32 in its bits 7 to 0.

.. list-table::
   :header-rows: 1
   :widths: 8 18 7 12 55

   * - Offset
     - Register
     - Access
     - Reset
     - Fields and rule
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x5944_5341``
     - Identifies the engine (``YDSA`` in ASCII).
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x0001_0000``
     - [31:16] major and [15:0] minor version of this register map.
   * - ``0x008``
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``. The engine requests descriptor reads only while it is 1. Reads requested
       before you clear it may still be issued on the port afterwards, and the descriptors they
       return are dropped and fetched again once ``ENABLE`` is 1.
   * - ``0x00C``
     - ``STATUS``
     - RO
     - 1
     - [0] ``IDLE``. It is 0 while a descriptor read is in flight or a fetched descriptor is
       held, while a command is in decode or dispatched and its completion entry or its MSI has
       not had its write response, while a TREE job has not retired, and while the block-table
       cache has a table line read or a write-back of an evicted line on the port, even a read
       ahead for a TREE that no longer needs it. Commands rung but not yet fetched do not count,
       whether their ring is off or halted, ``CTRL.ENABLE`` is 0 or their completion ring is
       full. No descriptor is held for a ring that is off or halted, or
       while ``CTRL.ENABLE`` is 0, but a full completion ring does not stop fetching.
   * - ``0x010``
     - ``POOL_BASE_LO``
     - RW
     - 0
     - [31:13] page pool base. The pool is 8 KiB aligned, so bits 12:0 must be 0. Locked while
       ``CTRL.ENABLE`` is 1.
   * - ``0x014``
     - ``POOL_BASE_HI``
     - RW
     - 0
     - [7:0] page pool base bits 39:32. Locked while ``CTRL.ENABLE`` is 1.
   * - ``0x018``
     - ``POOL_PAGES``
     - RW
     - ``0x1_0000``
     - [16:0] pages in the pool, from 1 to 65,536 and no less than the sum of ``RESERVE`` over all
       tenants. Locked while ``CTRL.ENABLE`` is 1. A write while ``USED`` is 0 for every tenant
       starts the pool over with pages 0 to ``POOL_PAGES`` - 1 free. A write below the present
       value is refused while any ``USED`` is nonzero.
   * - ``0x020``
     - ``TABLE_BASE_LO``
     - RW
     - 0
     - [31:12] block-table window base. The window is 4 KiB aligned, so bits 11:0 must be 0.
       Locked while ``CTRL.ENABLE`` is 1.
   * - ``0x024``
     - ``TABLE_BASE_HI``
     - RW
     - 0
     - [7:0] block-table window base bits 39:32. Locked while ``CTRL.ENABLE`` is 1.
   * - ``0x028``
     - ``TABLE_SLOTS``
     - RW
     - 0
     - [10:0] 4 KiB slots in the block-table window, 0 to 1,024. Locked while ``CTRL.ENABLE``
       is 1.
   * - ``0x030``
     - ``SOFTMAX_SCALE``
     - RW
     - ``0x3DB5_04F3``
     - FP32 factor applied to every score. The reset value is 1/sqrt(128). Infinity and NaN
       (exponent field 0xFF) are refused. A TREE job that is live during the write may use either
       value for each group of tokens, so write it only while no TREE job is live.
   * - ``0x034``
     - ``QUANTUM``
     - RW
     - ``0x100``
     - [15:0] array cycles added to a tenant's deficit per unit of ``WEIGHT`` on each visit,
       1 to 65,535.
   * - ``0x038``
     - ``STINT``
     - RW
     - ``0x600``
     - [15:0] least array cycles of a visit that needed a fill, 0 to 65,535. Cycles taken
       beyond the tenant's deficit are carried as a negative deficit. 0 gives visits of one
       quantum.
   * - ``0x040``
     - ``FAULT_COUNT``
     - RO
     - 0
     - Failed transfers that belong to no command: descriptor fetches, completion writes, MSI
       writes, block-table write-backs and table lines read ahead of a TREE.
   * - ``0x044``
     - ``CMD_COUNT``
     - RO
     - 0
     - Completion entries whose write succeeded.
   * - ``0x048``
     - ``ERROR_COUNT``
     - RO
     - 0
     - Completion entries whose write succeeded, with a status other than OK.
   * - ``0x04C``
     - ``AXI_ERROR_COUNT``
     - RO
     - 0
     - Bursts on the manager port with SLVERR or DECERR on any read beat or in the write
       response, each counted once.
   * - ``0x050``
     - ``SPILL_COUNT``
     - RO
     - 0
     - Job contexts spilled to a save area.
   * - ``0x054``
     - ``FILL_COUNT``
     - RO
     - 0
     - Job contexts filled from a save area.
   * - ``0x060``
     - ``DBG_PAGE``
     - RW
     - 0
     - [15:0] page ID. A write starts a read of that page's count and owner. The page must be
       below ``POOL_PAGES``, and the write is refused while the previous read is not done.
   * - ``0x064``
     - ``DBG_PAGE_INFO``
     - RO
     - 0
     - [7:0] ``COUNT``, [11:8] ``OWNER`` and [31] ``DONE`` of the last ``DBG_PAGE`` read.
   * - ``0x070``
     - ``ATTR_OPERAND``
     - RW
     - ``0x32``
     - [2:0] ``PROT``, [7:4] ``CACHE`` and [11:8] ``QOS`` of every access to tenant operands
       and KV pages. The reset value marks them unprivileged, non-secure data, with CACHE 0011
       and QOS 0.
   * - ``0x074``
     - ``ATTR_TABLE``
     - RW
     - ``0x33``
     - Fields as ``ATTR_OPERAND``, for block-table cache fills and write-backs, FORK and FREE
       table walk reads and FORK child table writes. The reset value marks them privileged,
       non-secure data, with CACHE 0011 and QOS 0.
   * - ``0x078``
     - ``ATTR_SAVE``
     - RW
     - ``0x33``
     - Fields as ``ATTR_OPERAND``, for spill writes and fill reads of the save areas. Reset as
       ``ATTR_TABLE``.
   * - ``0x07C``
     - ``ATTR_RING``
     - RW
     - ``0x33``
     - Fields as ``ATTR_OPERAND``, for descriptor reads. Reset as ``ATTR_TABLE``.
   * - ``0x080``
     - ``ATTR_CPL``
     - RW
     - ``0x33``
     - Fields as ``ATTR_OPERAND``, for completion and MSI writes. Reset as ``ATTR_TABLE``.
   * - ``0x084``
     - ``ATTR_URGENT``
     - RW
     - ``0x400``
     - [11:8] ``QOS`` of FORK and FREE table walk reads and of the ``par`` and ``q`` reads of a
       new job's setup, in place of their class's QOS. The reset value is 4.

The six counters are 32 bits wide, count up by one per event and wrap from ``0xFFFF_FFFF`` to 0.
Events that meet in one cycle are all counted in that cycle, so two faults in one cycle raise
``FAULT_COUNT`` by 2, and a failed read burst and a failed write burst raise ``AXI_ERROR_COUNT``
by 2.
They are read-only and only a reset clears them, so take the difference of two readings. Each
counter counts its events where the unit that owns them sees them, so a read sees an event some
edges after the port does. The table gives the first read that sees an event, as the number of
clock edges from the edge that sampled it at the port to the AR handshake of the read.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event at the port
     - First read that sees it
   * - ``AXI_ERROR_COUNT``
     - The failed read beat or write response
     - 1 edge later
   * - ``CMD_COUNT``, ``ERROR_COUNT``
     - The B response of the completion write
     - 4 edges later, and never before an entry written earlier, of any ring
   * - ``FAULT_COUNT``
     - The failed B response of an MSI write
     - 5 edges later
   * - ``FAULT_COUNT``
     - The failed B response of a completion write
     - 6 edges later, and never before an entry written earlier, of any ring
   * - ``FAULT_COUNT``
     - The failed beat of a descriptor read, or the failed B response of a table write-back
     - Later than the rows above by the time the read path or write port takes to pass the beat or
       response to the front end or the table cache, which grows with their load

Completion entries of all rings are counted, and pass ``CQ_TAIL``, in the order in which the
engine wrote them and one a clock edge, so an entry waits for the B response of every entry
written before it, whichever ring that entry belongs to, and an entry that waited is counted one
edge after the entry written before it.
``SPILL_COUNT`` and ``FILL_COUNT`` count events inside the engine, which have no single event at
the port.

To read a page's count, write its ID to ``DBG_PAGE`` and poll ``DBG_PAGE_INFO`` until ``DONE`` is
1. The write clears ``DBG_PAGE_INFO`` to 0, and ``COUNT`` and ``OWNER`` are valid once ``DONE`` is
set. The value is a snapshot and may be out of date as soon as it is read while the engine runs.

You can write the six ``ATTR`` registers at any time, also while the engine runs. The Access
attributes section of the Interface specification says which bursts take a new value.

Tenant blocks
~~~~~~~~~~~~~

Tenant ``t`` has the registers below at ``0x01000 + 0x100 t`` plus the offset. Offsets from
``0x6C`` to ``0xFC`` are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 8 18 7 8 59

   * - Offset
     - Register
     - Access
     - Reset
     - Fields and rule
   * - ``0x00``
     - ``SQ_BASE_LO``
     - RW
     - 0
     - [31:6] submission ring base. Bits 5:0 must be 0. Locked while ``RING_CTRL.ENABLE`` is 1.
   * - ``0x04``
     - ``SQ_BASE_HI``
     - RW
     - 0
     - [7:0] submission ring base bits 39:32. Locked while ``RING_CTRL.ENABLE`` is 1.
   * - ``0x08``
     - ``SQ_SIZE``
     - RW
     - 0
     - [12:0] submission ring entries, 0 or a power of two from 2 to 4,096. A write of a new
       size also sets ``SQ_TAIL`` to 0. Locked while ``RING_CTRL.ENABLE`` is 1.
   * - ``0x0C``
     - ``SQ_HEAD``
     - RO
     - 0
     - [11:0] next entry the engine fetches.
   * - ``0x10``
     - ``SQ_TAIL``
     - RO
     - 0
     - [11:0] submission tail last written to the doorbell page.
   * - ``0x14``
     - ``CQ_BASE_LO``
     - RW
     - 0
     - [31:4] completion ring base. Bits 3:0 must be 0. Locked while ``RING_CTRL.ENABLE`` is 1.
   * - ``0x18``
     - ``CQ_BASE_HI``
     - RW
     - 0
     - [7:0] completion ring base bits 39:32. Locked while ``RING_CTRL.ENABLE`` is 1.
   * - ``0x1C``
     - ``CQ_SIZE``
     - RW
     - 0
     - [12:0] completion ring entries, 0 or a power of two from 2 to 4,096. A write of a new
       size also sets ``CQ_HEAD`` to 0. Locked while ``RING_CTRL.ENABLE`` is 1.
   * - ``0x20``
     - ``CQ_HEAD``
     - RO
     - 0
     - [11:0] completion head last written to the doorbell page.
   * - ``0x24``
     - ``CQ_TAIL``
     - RO
     - 0
     - [11:0] next entry the engine writes.
   * - ``0x28``
     - ``MSI_ADDR_LO``
     - RW
     - 0
     - [31:2] address of the message-signalled write. Bits 1:0 must be 0. An address of 0
       turns the write off.
   * - ``0x2C``
     - ``MSI_ADDR_HI``
     - RW
     - 0
     - [7:0] MSI address bits 39:32.
   * - ``0x30``
     - ``MSI_DATA``
     - RW
     - 0
     - [31:0] data of the message-signalled write.
   * - ``0x34``
     - ``WEIGHT``
     - RW
     - 1
     - [7:0] scheduling weight, 1 to 255. Weight 0 is refused, so no tenant can be starved.
   * - ``0x38``
     - ``RESERVE``
     - RW
     - 0
     - [16:0] pages held available for the tenant. It must not exceed ``LIMIT``. With the new value
       in place, the sum over all tenants of the larger of ``USED`` and ``RESERVE`` must not
       exceed ``POOL_PAGES``.
   * - ``0x3C``
     - ``LIMIT``
     - RW
     - 0
     - [16:0] most pages that may be charged to the tenant, from ``RESERVE`` to 65,536.
   * - ``0x40``
     - ``USED``
     - RO
     - 0
     - [16:0] pages charged to the tenant.
   * - ``0x44``
     - ``SAVE_BASE_LO``
     - RW
     - 0
     - [31:8] base of the tenant's 33 KiB save area. Bits 7:0 must be 0.
   * - ``0x48``
     - ``SAVE_BASE_HI``
     - RW
     - 0
     - [7:0] save area base bits 39:32.
   * - ``0x4C``
     - ``WIN_BASE_LO``
     - RW
     - 0
     - [31:0] operand window base.
   * - ``0x50``
     - ``WIN_BASE_HI``
     - RW
     - 0
     - [7:0] operand window base bits 39:32.
   * - ``0x54``
     - ``WIN_SIZE_LO``
     - RW
     - 0
     - [31:0] operand window size in bytes.
   * - ``0x58``
     - ``WIN_SIZE_HI``
     - RW
     - 0
     - [7:0] operand window size bits 39:32.
   * - ``0x5C``
     - ``RING_CTRL``
     - RW
     - 0
     - [0] ``ENABLE`` turns the tenant's rings on. It can be set only while ``SQ_SIZE`` and
       ``CQ_SIZE`` are both nonzero. [1] ``CLEAR_HALT`` clears a halt when written as 1 and reads
       as 0.
   * - ``0x60``
     - ``RING_STATUS``
     - RO
     - 0
     - [0] ``HALTED``, [1] ``DESC_ERROR`` (descriptor fetch failed), [2] ``CPL_ERROR``
       (completion write failed), [3] ``MSI_ERROR`` (MSI write failed).
   * - ``0x64``
     - ``FAULT_SEQ``
     - RO
     - 0
     - [8:0] ``SEQ`` of the last sequence that took a table fault from a failed block-table
       write-back, [31] ``VALID`` once there has been one.
   * - ``0x68``
     - ``ARRAY_CYCLES``
     - RO
     - 0
     - Array-busy cycles of the tenant's jobs.

``LIMIT`` and ``RESERVE`` both reset to 0, so a tenant can allocate no page until you raise its
``LIMIT``. Raise ``LIMIT`` before ``RESERVE`` and lower ``RESERVE`` before ``LIMIT``. Because the
reserves, together with the pages that tenants hold beyond their reserves, can never add up to
more than the pool, a request that fits in a tenant's unused reserve always finds its pages.
``USED`` counts the pages that a tenant holds, has reserved for a command in flight or has on its
deferred lists. A ``RESERVE`` or ``POOL_PAGES`` write is checked against every reservation that
the engine decided before it, and the reservations decided after it see the new value.

Every operand range of a command must lie inside ``[WIN_BASE, WIN_BASE + WIN_SIZE)``. A window
of size 0 lets the tenant name no operand.

An array-busy cycle is a clock cycle in which the QK array takes one query row of a page into its
multipliers. The cycle is charged to the tenant named in the ticket of that page. Finalize passes,
cycles in which the array waits for words and the PV array's cycles are not counted. A page of
``g`` groups for a job of ``r`` query rows therefore adds ``g r`` to the tenant's count, whether
or not its reads failed. A job's first page goes out with its setup reads, so a TREE that fails
with MALFORMED_TREE, QUOTA_EXCEEDED or POOL_EMPTY can still add that page's cycles.
``ARRAY_CYCLES`` is 32 bits wide, wraps from ``0xFFFF_FFFF`` to 0 and is seen by a read from the
first edge after the busy cycle. The scheduler's fairness target is stated in array-busy cycles,
so you can measure each tenant's share by reading ``ARRAY_CYCLES`` of all tenants at the start
and end of a window.

A write of ``RING_CTRL`` with ``CLEAR_HALT`` set clears ``HALTED`` and the three error bits, and
the ring resumes fetching at ``SQ_HEAD``. Write ``0x3`` to clear a halt and keep the ring on.

Doorbell pages
~~~~~~~~~~~~~~

Each tenant's doorbell page is a 4 KiB page of its own at ``0x10000 + 0x1000 t``. Only the two
words below are mapped. Every other offset of the page reads 0 with SLVERR, and a write to it is
refused.

.. list-table::
   :header-rows: 1
   :widths: 8 18 7 8 59

   * - Offset
     - Register
     - Access
     - Reset
     - Fields and rule
   * - ``0x0``
     - ``SQ_TAIL``
     - RW
     - 0
     - [11:0] new submission tail. It must be below ``SQ_SIZE``, so the doorbell is refused
       while ``SQ_SIZE`` is 0. A read returns the last tail written.
   * - ``0x4``
     - ``CQ_HEAD``
     - RW
     - 0
     - [11:0] completions consumed up to this entry. It must be below ``CQ_SIZE``. A read
       returns the last head written.

Every accepted doorbell write notifies the engine, even when it repeats the previous value. A
doorbell write is accepted while the ring is disabled, and the engine acts on it when the ring
is enabled. The doorbell values also read back at ``SQ_TAIL`` and ``CQ_HEAD`` in the tenant block.

Rings
~~~~~

Submission entry ``i`` is the 64 bytes at ``SQ_BASE + 64 i``, and completion entry ``i`` the 16
bytes at ``CQ_BASE + 16 i``. On both rings the entries from head up to tail, modulo the size,
are the ones in use. Head equal to tail means the ring is empty, so a ring of N entries holds at
most N - 1.

You place descriptors at ``SQ_TAIL``, ``SQ_TAIL + 1`` and so on, and then write the new tail to
the doorbell page. The engine fetches from ``SQ_HEAD`` and advances it. The engine writes
completion entries at ``CQ_TAIL`` and advances it. The phase flag of a completion entry is 1 on
the first pass through the ring and toggles on every wrap, so you can find new entries by the
flag alone. After you have consumed entries, write the index of the next entry you will read to
``CQ_HEAD`` on the doorbell page.

To bring a ring up, program ``SQ_BASE``, ``SQ_SIZE``, ``CQ_BASE``, ``CQ_SIZE``, ``MSI_ADDR`` and
``MSI_DATA`` while ``RING_CTRL.ENABLE`` is 0, then set ``ENABLE``. A write that changes a ring's
size starts that ring over. Your index (``SQ_TAIL`` or ``CQ_HEAD``) becomes 0, and so does the
engine's index (``SQ_HEAD`` or ``CQ_TAIL``), with the phase flag back at 1 for the next pass. A
write of the size the ring already has changes neither index. To move or resize a ring, stop
ringing its doorbell, wait until ``SQ_HEAD`` equals ``SQ_TAIL`` and the completions of every
command have arrived, and then clear ``ENABLE``. A ring whose ``ENABLE`` is 0 fetches nothing, so
entries rung before you clear it would never be taken. Descriptor reads requested before you
clear ``ENABLE`` (also by a write of ``CLEAR_HALT`` alone) may still be issued on the port
afterwards; the descriptors they return are dropped and fetched again once the ring is on.

To bring the engine up after reset, program the pool and table registers, then set
``CTRL.ENABLE``. To change them later, clear ``CTRL.ENABLE`` and wait for ``STATUS.IDLE``. To
shrink the pool, free every sequence first, because a smaller ``POOL_PAGES`` is refused while any
page is charged.

Signals to the engine
~~~~~~~~~~~~~~~~~~~~~

Inside the engine the register block (``yr_regs``) drives the settings to the units and takes
their status. Its write channels, settings and doorbells are in ``yr_regs_write``, its read
channels and counters in ``yr_regs_read``, and the address map in ``yr_regs_pkg``. The settings are plain flop outputs, and a pulse is high for one cycle, in the
cycle in which the new value first appears on the settings.

.. list-table::
   :header-rows: 1
   :widths: 22 6 72

   * - Signal
     - Dir
     - Meaning
   * - ``cfg_o``
     - out
     - Global settings (``regs_cfg_t``): ``CTRL.ENABLE``, pool, table window, softmax scale and
       quantum.
   * - ``tenant_cfg_o[16]``
     - out
     - Settings of each tenant (``tenant_cfg_t``): ring enable, ring bases and sizes,
       ``SQ_TAIL``, ``CQ_HEAD``, MSI address and data, weight, reserve, limit, save area and
       operand window. Base addresses are full 40-bit byte addresses.
   * - ``sq_doorbell_o[16]``
     - out
     - Pulse for an accepted ``SQ_TAIL`` doorbell.
   * - ``cq_doorbell_o[16]``
     - out
     - Pulse for an accepted ``CQ_HEAD`` doorbell.
   * - ``clear_halt_o[16]``
     - out
     - Pulse for an accepted ``RING_CTRL`` write with ``CLEAR_HALT`` set.
   * - ``sq_head_i[16]``, ``cq_tail_i[16]``, ``used_i[16]``, ``ring_status_i[16]``,
       ``fault_seq_i[16]``
     - in
     - Values shown in ``SQ_HEAD``, ``CQ_TAIL``, ``USED``, ``RING_STATUS`` and ``FAULT_SEQ``.
       When a ring's size changes, its unit returns ``SQ_HEAD`` or ``CQ_TAIL`` to 0. ``used_i``
       also enters the checks of ``POOL_PAGES`` and ``RESERVE`` writes.
   * - ``idle_i``
     - in
     - Shown in ``STATUS.IDLE``.
   * - ``events_i``
     - in
     - Events of the cycle (``reg_events_t``), in counter order: ``fault`` (a count of up to
       4), ``cpl_written``, ``cpl_error``, ``axi_error`` (a count of up to 2), ``spill`` and
       ``fill``. Each value is added to its counter.
   * - ``busy_valid_i``, ``busy_tenant_i``
     - in
     - One array-busy cycle of the tenant given, counted in its ``ARRAY_CYCLES``. The tenant is
       read only while the valid is high.
   * - ``alloc_hold_o``, ``alloc_held_i``
     - out, in
     - Hold of the page allocator's reservations for a ``POOL_PAGES`` or ``RESERVE`` write that
       meets its other rules. The allocator raises ``alloc_held_i`` once no reservation is being
       decided, and ``used_i`` is sampled only then. The hold falls in the cycle after the new
       value first appears on the settings.
   * - ``pool_restart_o``
     - out
     - Pulse for an accepted ``POOL_PAGES`` write made while every ``used_i`` was 0.
   * - ``dbg_req_valid_o``, ``dbg_page_o``, ``dbg_req_ready_i``
     - out, in
     - Page count read started by ``DBG_PAGE``. The page is held until the request is taken.
   * - ``dbg_rsp_valid_i``, ``dbg_rsp_i``
     - in
     - Count and owner of the requested page (``count_rsp_t``), one cycle, after the request
       was taken and before any other request.
