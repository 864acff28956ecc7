Block-table cache
=================

``yr_bt_cache`` sits inside the sequence table and keeps recently used lines of the block tables.
A line is 16 page IDs (256 bits, one AXI beat). Line ``j`` of the table in slot ``s`` is at
``TABLE_BASE + 4096 s + 32 j``, and entry ``e`` of a line is in bits ``[16e+15:16e]``. Block
``i`` of a sequence is therefore entry ``i mod 16`` of line ``i / 16``. The cache holds 256 lines
in 64 sets of 4 ways, tagged by sequence and line index. It is write-back and write-allocate. An
evicted dirty line waits for its B in a write-back buffer of 16 entries, one per tenant, so that
a line whose write-back failed can hold up only its own tenant.

Its users are the KV fetch unit and the KV write unit (client ports, one each), the ring front
end (touches), the fork and copy-on-write engine (probes, walk and release signals), the read path
(fills) and the AXI write port (write-backs). The design is split over three files.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``yr_bt_cache``
     - Arbitration, the lookup pipeline, the line RAM, the miss register and the client responses
   * - ``yr_bt_cache_tags``
     - Tags, valid and dirty bits, replacement
   * - ``yr_bt_cache_wb``
     - Write-back buffer, its write client, ``wb_pending_o`` and the fault report

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``table_base_i``
     - in
     - 40
     - ``TABLE_BASE`` register
   * - ``seq_tenant_i``
     - in
     - 512 x 4
     - Tenant of every sequence, from the sequence table
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - N, N, N x ``bt_req_t``
     - Entry read or write per client (``NUM_CLIENTS`` = N)
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out, in, out
     - N, N, ``bt_rsp_t``
     - Response per client on a shared payload
   * - ``touch_valid_i``, ``touch_i``
     - in
     - 1, ``bt_touch_t``
     - Fill a line ahead of its first read, with no ready and no answer (sequence, slot, line)
   * - ``touch_fault_o``
     - out
     - 1
     - One-cycle pulse for a touch whose fill got an error
   * - ``probe_valid_i``, ``probe_ready_o``, ``probe_i``
     - in, out, in
     - 1, 1, ``bt_probe_req_t``
     - Probe or invalidation of one line
   * - ``probe_rsp_valid_o``, ``probe_rsp_o``
     - out
     - 1, ``bt_probe_rsp_t``
     - Probe answer, with no ready
   * - ``walk_active_i``, ``walk_seq_i``
     - in
     - 1, 9
     - A table walk of ``walk_seq_i`` is reading memory and merging
   * - ``wb_query_seq_i``, ``wb_pending_o``
     - in, out
     - 9, 1
     - Some write-back of ``wb_query_seq_i`` is buffered or awaits its B
   * - ``wb_fault_o``, ``wb_fault_seq_o``
     - out
     - 1, 9
     - One-cycle pulse for a write-back that got an error B
   * - ``busy_o``
     - out
     - 1
     - A touch is held, a miss is open, or a buffer entry is loading, waiting or awaiting its B.
       A line held for a walk or kept after a failed write does not count. The engine adds it to
       ``STATUS.IDLE``
   * - ``fill_req_valid_o``, ``fill_req_ready_i``, ``fill_req_o``
     - out, in, out
     - 1, 1, ``rd_req_t``
     - One-beat read of a line from the read path
   * - ``fill_word_valid_i``, ``fill_word_ready_o``, ``fill_word_i``
     - in, out, in
     - 1, 1, ``rd_word_t``
     - The line in ``data[255:0]``, with ``err`` for a failed read
   * - ``wb_req_valid_o``, ``wb_req_ready_i``, ``wb_req_o``
     - out, in, out
     - 1, 1, ``wr_req_t``
     - One-beat write of a line to the AXI write port, cookie = buffer entry
   * - ``wb_beat_valid_o``, ``wb_beat_ready_i``, ``wb_beat_o``
     - out, in, out
     - 1, 1, ``wr_beat_t``
     - The line, all strobes set, presented from the cycle after the request is taken
   * - ``wb_rsp_valid_i``, ``wb_rsp_i``
     - in
     - 1, ``wr_rsp_t``
     - B of a write-back with its cookie, with no ready

A ``bt_req_t`` names the sequence, its table slot and the block. A read returns the entry in
``rsp_o.page``. A write sets the entry to ``page`` and also gets one response, whose page is the
written value. ``no_fill`` tells the cache that no entry of the line has been written yet, so a
miss allocates the line without reading memory and the other 15 entries are undefined (the RAM
gets zeros). You must set ``no_fill`` only when that is true, and no other request of the same line
may be in flight at that time. ``rsp_o.err`` is set when the line could not be read (see Fills).

Organization
------------

Line data sits in one single-port RAM of 256 words of 256 bits (``yr_ram_1p``, mapped to
``fakeram7_256x256``), addressed by set and way. Tags, valid and dirty bits are flops. A line of
sequence ``q`` and index ``j`` lives in set ``j[5:0] xor q[5:0]``, so line 0 of different
sequences spreads over the sets. The tag holds the sequence, ``j[6]``, the table slot, which the
cache needs for the write-back address, and the tenant of the sequence, which names the buffer
entry that the line leaves through. The tenant is looked up when the miss starts. A line is read
only while its valid bit is set.

A miss takes an invalid way first, else the way named by the set's round-robin pointer. The
pointer moves past every way that is allocated.

Lookup
------

One operation enters the pipeline at most every other cycle. The lookup reads the set and
searches the write-back buffer, the next stage updates tags and reads the RAM, and the stage after
that writes the RAM, answers probes and loads responses. The gap between operations lets every
tag update and RAM write land before the next lookup, so nothing needs forwarding. A fill ready to
be installed goes first. Otherwise the client ports, the probe port and a held touch take turns
round robin.

Each client has at most one request in the cache. ``req_ready_o`` stays low from acceptance
until the response is taken, so responses follow request order per client. With no contention:

.. list-table::
   :header-rows: 1

   * - Operation accepted in cycle A
     - Answer
   * - Client read or write that hits
     - ``rsp_valid_o`` in cycle A + 4
   * - Probe
     - ``probe_rsp_valid_o`` in cycle A + 3
   * - Client miss
     - ``fill_req_valid_o`` in cycle A + 3, ``rsp_valid_o`` 5 cycles after the line arrives, or 6
       when the port is taken in that cycle

A write that hits reads the line, replaces the entry, writes it back one cycle later and sets the
dirty bit. Responses of different clients share ``rsp_o``. One that is not taken stays on the bus
until it is, and the other clients' responses wait behind it in their own registers.

Fills
-----

The cache keeps one miss at a time. Hits of other clients and probes go on while it is out. A
second miss waits in its client's register and is tried again when the miss register is free.
Miss handling follows these steps.

1. If the write-back buffer holds the line, its newest copy is taken from the buffer at once.
   Otherwise, with ``no_fill``, the line starts as zeros. Otherwise a one-beat read of the line is
   sent, and the beat comes back in ``fill_word_i.data[255:0]``.
2. The line is installed in the set with the entry written if the request is a write. A line taken
   from the buffer or memory is clean, a written line is dirty.
3. If the victim is dirty it moves to the buffer entry of its own tenant.

A dirty victim whose tenant's entry is in use is stuck, and the install takes one of these paths.
The writer's tenant is the tenant of the requested line.

.. list-table::
   :header-rows: 1

   * - Request
     - Writer's entry
     - Outcome
   * - Read
     - Any
     - Answered from the fetched line, nothing installed
   * - Write
     - Free
     - Written around the cache: the fetched line with the entry written goes into the writer's
       own entry and is written back from there, and the victim stays
   * - Write
     - Holds a failed line
     - Answered with ``err`` and not performed
   * - Write
     - In use, no failed line
     - Waits until that entry is free or has failed, then tries again

A write is therefore refused only while its own tenant holds a failed line, and waits only for
its own tenant's write-back. Reads never wait for the buffer. The refused write must not wait,
because a failed line leaves only when FREE invalidates it, and that FREE may itself wait for the
command that issued the write. A write around the cache is answered as soon as the line is in the
buffer, and a later request of the line is filled from the buffer or memory.

A read that returns an error answers with ``err`` set and installs nothing, and a write behind it
is not performed. A later request of the line reads memory again.

Touches
-------

The ring front end touches line 0 of a sequence's table when it decodes a TREE of that sequence
that can dispatch and whose prefix is not empty. A miss of the line is then filled while the new
job's setup is read, and the job's first page finds the line in the cache.

A touch is taken into a one-entry register in the cycle in which ``touch_valid_i`` is high. A
touch that arrives while the register is full is dropped. The held touch asks for a lookup only
while the miss register is free. At its lookup a present line ends the touch, and a missing line
starts a miss, which is filled from the write-back buffer or memory and installed as a clean
line as a read miss would be. No client is answered. A touch whose lookup meets a miss that
started in the cycle before stays held and asks again once the miss register is free, so a touch
never parks like a client. A failed fill installs nothing and pulses ``touch_fault_o`` in the
cycle after the word, also when the line was invalidated meanwhile. The sequence table passes the
pulse to ``FAULT_COUNT`` and sets no table fault, and the line is read again by the next request.

An invalidation probe of the touched sequence drops a held touch, whatever its line, so a touch
held across the FREE of its sequence can never install a line of a freed table. A touch whose
fill is out when its line is invalidated installs nothing, as for a client (see Probes and
invalidation).

While a touch's fill is out, a client miss of another line waits for it, as behind any other
miss. This costs the client at most one fill.

Write-back buffer
-----------------

Entry ``t`` holds the sequence, line index, slot, data and state of one line of tenant ``t``. A
tenant therefore has at most one write-back open at a time, and two copies of one line are never
in the buffer together. An entry is written to memory with a one-beat write whose cookie is the
entry index. One write is prepared at a time, and every entry waits for its own B. The entry
leaves the buffer when its B arrives, with two exceptions.

While ``walk_active_i`` is high, every entry of ``walk_seq_i`` stays, even after its B, until
``walk_active_i`` drops. A walk reads the table from memory early and merges each line with the
cache much later. If a write-back of that line lands in between, the walk holds the old line and
must find the new one here. Entries of other sequences leave at their B as usual.

A line written again while its first copy still waits for its B stays in the cache until that
B, because its tenant's entry is in use. Two writes to one address therefore never overlap, which
matters because writes on different IDs may complete in either order.

``wb_pending_o`` is high while any entry of ``wb_query_seq_i`` is in the buffer in any state. It
is registered, so it follows a change of the buffer or of ``wb_query_seq_i`` one cycle later. The
fork engine releases a sequence number and table slot only once it is low, so no old write-back
can land on a new table.

A B with ``err`` set pulses ``wb_fault_o`` in the next cycle with the sequence in
``wb_fault_seq_o``, and the sequence table sets the table fault of that sequence. Memory now holds
an older line than the one that failed, so the entry is kept as a failed line unless its line was
invalidated meanwhile. Probes and fills find it as they find any other newest copy, and FREE of
the sequence therefore walks the pages that the sequence really references. A failed line leaves
the buffer only when an invalidation drops its line, and it counts as pending in
``wb_pending_o`` until then. An error B on an entry whose line was invalidated frees it, as an
error-free B does.

While a tenant's entry holds a failed line, its dirty lines are stuck in the cache. Writes of other
tenants that meet them go around the cache, or wait for the writer's own entry, and the tenant's
own writes that meet them are refused. You should therefore free a sequence with a table fault soon. Until then every command of
the tenant that writes a table entry may fail with AXI_ERROR, and no command of another tenant
fails because of it.

Probes and invalidation
-----------------------

A probe returns the newest copy of its line: the cache line if present, else the newest buffer
entry, else ``hit = 0``, in which case memory holds the newest line. A probe does not change the
cache, so a walk can merge every line of a table while other traffic goes on. Probes are answered
in order, exactly one answer per probe.

An invalidation probe drops the line from the cache and discards its dirty data without a write.
``hit`` tells whether a line was dropped. The newest buffer entry of the line stops being the
newest, so probes no longer find it. A failed line leaves at once, and other entries drain to
their B. If the line is being fetched by the miss register at that time, the request is answered
but the line is not installed.

The fork engine frees a sequence with one invalidation per line index, then waits until
``wb_pending_o`` is low for it.

Reset
-----

Valid and dirty bits, replacement pointers, buffer states, the miss register, client and
response state are reset flops. Tags, line data and buffer data are not reset and are read only
under those bits. Every ready output is low while ``rst_ni`` is low and in the first cycle after
it, and a request presented then is accepted from the second cycle. After a reset the cache and
the buffer are empty, and write-backs in flight are forgotten together with the rest of the
engine.

Assertions
----------

The modules check these rules.

* Handshake payloads are stable while valid and not ready, on every port.
* A client is accepted only when it has nothing in the cache, and a response or probe answer is
  sent only when one is owed.
* Operations are spaced by a cycle, and the RAM never reads and writes in one cycle.
* A line is read from the RAM only while it is valid, and no two valid ways of a set carry the
  same tag.
* A buffer entry is allocated only when free, loaded only after its allocation, and a B comes only
  for an entry that was sent.
* No line is allocated while another entry holds it, and at most one entry per line is the newest.
* Only a write goes around the cache.
* A touch is never answered, never parks and never allocates a line with ``no_fill``, and it is
  issued only while the miss register is free.
* An entry that is present while ``walk_active_i`` names its sequence is still present in the next
  cycle.
* ``busy_o`` is high while a write-back request, beat or B is out.

Verification
------------

The unit testbench in ``dv/unit/bt_cache`` drives the cache with two clients, a walk engine and
the shared AXI memory model (``dv/common/yr_axi_mem.sv``) with random read and write latency,
back-pressure, B responses out of order and injected errors. Its reference model holds the newest
value of every written entry. Every read response and every merged walk line is checked against
it, and the merged line is the probe data on a hit and a memory snapshot otherwise. Every
sequence has a tenant, random for the random traffic, so that tenants share sequences. An error
response is accepted only when a failed fill of its line explains it or, for a write, when a
sequence of the writer's tenant has had a failed write-back and is not yet freed. A walk takes
some snapshots at its start and some just before each probe, so write-backs landing in between are
caught. A bus monitor checks that each write-back goes to a table slot that is held, that no two
write-backs of one line are open at once, that ``wb_pending_o`` is high while a write-back of the
queried sequence is open, and that each error B and each failed fill of a touch is followed by
exactly one pulse of its own fault output. In every phase the monitor also checks that
``busy_o`` is high in every cycle with a fill or a write-back out at the ports, and that it falls
within 12 cycles after the last one ends, unless a touch, a client access or a walk is under way.

.. list-table::
   :header-rows: 1

   * - Case
     - What is checked
   * - DR-10
     - A dirty line of ``q`` is evicted and its W held back. A walk probes it and gets the new line
       in 3 cycles before the B, and a client read of the line is filled from the buffer.
   * - Walk hold
     - With a walk of ``q`` active, memory gives the old line, the B of the new one arrives, and a
       probe 20 cycles later still returns the new line. A line of another sequence leaves at its
       B, and ``q``'s line leaves once the walk ends.
   * - Slot reuse
     - ``wb_pending_o`` is low before the eviction, high while the line is buffered and while its
       write awaits the B, low within 3 cycles after it. A dirty line dropped by invalidation is
       never written. The slot is then reused by a new table.
   * - Own entry
     - With AW held, a dirty eviction of tenant 0 takes its entry and no other. A second write of
       tenant 0 whose victim is tenant 0's dirty line waits for over 200 cycles while 20 hits of
       the other client and a probe complete, then finishes when AW is released.
   * - Write around
     - With tenant 0's entry open and AW held, a write of another tenant whose victim is tenant
       0's dirty line is answered without waiting and goes around the cache. A probe and a read
       return the new entry, and memory holds it after the B.
   * - Errors
     - An error B sets the fault for its sequence. The memory model undoes the refused write. The
       line is still found by a probe and by a fill, stays pending after a clean eviction, and is
       gone after FREE. Failed fills answer ``err`` for a read and for a write, and a line allocated
       with ``no_fill`` still works.
   * - Failed lines of eight tenants
     - One set is filled with dirty lines of four tenants, then eight tenants each get a failed
       write-back. A write of a tenant with no failed line whose victim is stuck is answered
       without ``err``, and a read in that set is answered from memory. A write of a second
       sequence of a failed tenant in that set is refused. Every failed line is found by a probe
       and by a fill, and the stuck dirty lines are intact. After the walk and FREE of that
       tenant's faulted table its write goes ahead.
   * - Invalidation during a fill
     - The read is answered, and the line is not in the cache afterwards.
   * - Touches
     - A touch of a missing line fills it (one fill, at the line's address) and a probe then finds
       it with the model's entries. A touch of a present line reads nothing. A touch during a
       client fill of the same line adds no fill. A touch of another line during a client fill
       waits and then fills. Of two touches in a row while a miss is out, only the first fills.
       An invalidation during a touch's fill keeps the line out, and an invalidation of the
       sequence drops a held touch. Touches during a walk of the same table leave every walked
       line equal to the model.
   * - Failed touches
     - A touch whose fill fails pulses ``touch_fault_o`` once and installs nothing, also when its
       line is invalidated during the fill. With only the touch's read failed, a read of the line
       waiting behind it reads memory again and gets the line. With that read failed as well, it
       answers ``err``, and the touch still reports once.
   * - Failed install with the next miss behind
     - The answer of a read whose fill fails is not taken until the next miss has sent its read.
       That miss comes from a new request of the other client, at each of eight offsets after the
       failed word, or from a held touch. The answer still carries ``err``, and the next miss
       returns its line.
   * - Second copy
     - A line written again while its first write awaits the B is not written before that B, is
       evicted after it, and memory ends with the newest copy.
   * - Random traffic
     - About 60,000 cycles of random reads and writes (``no_fill`` on fresh lines) over 12
       sequences, random walks and frees of sequences with slot reuse, touches of written lines
       of live tables, changing memory settings
       with stretches of full AW back-pressure, and a reset in the middle of traffic. A table with
       a failed write-back is read, walked and checked before it is freed. Every line of every
       table is checked at the end.

Each reset, alone after the directed cases and in mid-traffic, has a client request and a probe
waiting at the ports, which must not be accepted in reset and must be answered correctly after
it. The run fails if a coverage floor is missed (for example no blocked install, no entry held by
a walk, fewer than two faults, fewer than two writes around the cache, no refused write, fewer
than two walks of a faulted table, or fewer than ten touches that filled a line and ten that found
it present).

Results
~~~~~~~

``make test-bt_cache`` runs seed 1 in four states, seeds 1 to 3 from a random two-state start in
the event simulator, and seeds 1 to 3 in Verilator. All seven runs pass. Seed 1 in four states
gave these figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Seed 1
   * - Client responses (reads checked against the model)
     - 7,764 (3,038)
   * - Shortest client response
     - 4 cycles
   * - Probes (hits), longest probe answer
     - 15,695 (1,302), 3 cycles
   * - Walks (of a table with a failed write-back), frees, lines dropped by invalidation
     - 93 (7), 29, 341
   * - Write-backs, faults, B responses during a walk of their sequence
     - 560, 16, 22
   * - Installs that waited for their own tenant's entry, reads answered past a stuck victim
     - 15, 77
   * - Writes around the cache, writes refused for their own tenant's failed line
     - 42, 1
   * - Requests parked behind a miss, responses given while another client's miss was out
     - 703, 2,512
   * - Touches, touches that filled a line, touches that found it present, touch faults
     - 350, 26, 284, 4

To check that the testbench finds faults, 27 one-line changes of the RTL were each run on seeds
1 and 2: no hold, ``wb_pending_o`` that ignores sent or held entries, probes or fills that ignore
the buffer, no write ordering of two copies, lost dirty bits, evictions or invalidations, wrong
entry, victim line or fill address, missing fault pulses, held entries never released, every
entry held during any walk, no cancel of a fill on invalidation, and others. The testbench or an
assertion failed on every one of them. Those changes were made before failed lines were kept and
have not been repeated since. The checks of failed lines were seen to fail on the cache without
them (a walk and a read of a faulted table returned the old line). After each tenant got its own
entry, four more changes were run on seed 1 in four states, and each failed the testbench: a
write refused because another tenant's entry held a failed line, every tag naming tenant 0,
failed lines not kept, and a write around the cache that buffers the RAM's data instead of the
written line. The checks of failed touches fail on a cache whose ``touch_fault_o`` is tied low
(nine errors on seed 1 in four states). The check of a failed install with the next miss behind
passes on that cache as well, because the next miss starts at the earliest in the cycle after the
failed install has loaded its answer, and it fails on a copy that clears the miss error as the
next operation is accepted. No formal proof or coverage
measurement has been run on the cache yet. The Murphi model of the cache, with failed lines, is
described in the Protocol models document.
