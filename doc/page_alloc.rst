Page allocator
==============

``yr_page_alloc`` owns the page pool. It keeps a reference count and an owner tenant for every
page, hands out free pages, charges each page to a tenant, and holds back pages freed while their
owner has a TREE job running. Its users are the KV write unit (reservations and takes), the fork
and copy-on-write engine (count updates on four lanes), the scheduler (job state and retires) and
the register block (settings, charges and the debug read).

Page IDs below ``POOL_PAGES`` are in the pool. Bits [3:0] of a page ID select one of 16 sub-banks,
grouped as four banks by bits [1:0], and bits [15:4] select the entry within the sub-bank. Each
sub-bank is a single-port RAM of 4,096 words that hold the 8-bit count and the 4-bit owner. There
is one free list per sub-bank, so list ``l`` holds exactly the pages whose bits [3:0] equal ``l``.
Each list is linked through a link RAM of its own (4,096 words of 12 bits), so pushes and pops on
one list never touch the RAM of another.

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
   * - ``pool_pages_i``
     - in
     - 17
     - ``POOL_PAGES`` register, 1 to 65,536
   * - ``restart_i``
     - in
     - 1
     - Start the pool over at ``pool_pages_i``
   * - ``hold_i``, ``held_o``
     - in, out
     - 1, 1
     - Hold the reservations, and no reservation being decided
   * - ``reserve_i``, ``limit_i``
     - in
     - 16 x 17
     - ``RESERVE`` and ``LIMIT`` registers per tenant
   * - ``used_o``, ``deferred_o``
     - out
     - 16 x 17
     - Pages charged to each tenant, and the part of them on its deferred lists
   * - ``free_pages_o``
     - out
     - 17
     - Pages of the pool that are not handed out (reserved pages included)
   * - ``job_live_i``
     - in
     - 16
     - Tenant has a live TREE job
   * - ``retire_valid_i``, ``retire_ready_o``, ``retire_tenant_i``
     - in, out, in
     - 1, 1, 4
     - Job retire of a tenant
   * - ``reserve_valid_i``, ``reserve_ready_o``, ``reserve_req_i``
     - in, out, in
     - 1, 1, ``reserve_req_t``
     - Reserve or release ``pages`` for ``tenant``
   * - ``reserve_rsp_valid_o``, ``reserve_rsp_ready_i``, ``reserve_rsp_o``
     - out, in, out
     - 1, 1, ``reserve_rsp_t``
     - Status: OK, QUOTA_EXCEEDED or POOL_EMPTY
   * - ``take_valid_i``, ``take_ready_o``, ``take_req_i``
     - in, out, in
     - 1, 1, ``alloc_req_t``
     - Take one reserved page for ``tenant`` from ``list``
   * - ``take_rsp_valid_o``, ``take_rsp_ready_i``, ``take_rsp_o``
     - out, in, out
     - 1, 1, 16
     - Page ID taken
   * - ``count_valid_i``, ``count_ready_o``, ``count_req_i``
     - in, out, in
     - 4, 4, 4 x ``count_req_t``
     - Count update lanes: INC, DEC or READ of a page
   * - ``count_rsp_valid_o``, ``count_rsp_ready_i``, ``count_rsp_o``
     - out, in, out
     - 4, 4, 4 x ``count_rsp_t``
     - New count, owner and the overflow, released and deferred flags, per lane
   * - ``debug_valid_i``, ``debug_ready_o``, ``debug_page_i``
     - in, out, in
     - 1, 1, 16
     - Debug read of a page
   * - ``debug_rsp_valid_o``, ``debug_rsp_ready_i``, ``debug_rsp_o``
     - out, in, out
     - 1, 1, ``count_rsp_t``
     - Count and owner of the page read

Every channel is a valid and ready handshake, and every response channel can be held back with its
ready. Responses on a channel come back in request order.

Reservations
------------

A command reserves all the pages it needs with one request (``RSV_RESERVE``, tenant ``t``,
``n`` pages). With ``used`` the pages charged to each tenant, the request is granted when both of
these hold:

1. ``used[t] + n <= LIMIT[t]``, else the answer is QUOTA_EXCEEDED.
2. After the grant, the pages charged to nobody (``POOL_PAGES`` minus the sum of ``used``) still
   cover the unused reserve of every tenant, ``max(0, RESERVE - used)`` summed over all 16
   tenants with the requester's own taken after the grant. Otherwise the answer is POOL_EMPTY.

A request that fits inside the tenant's own unused reserve therefore always passes, provided the
reserves add up to no more than ``POOL_PAGES``. A granted request is charged at once, so ``used``
counts reserved pages, taken pages and pages on the tenant's deferred lists. Reserved pages that a
command did not take are handed back with a release request (``RSV_RELEASE``), which is always
answered OK and must not name more pages than the tenant has reserved and not yet taken.

The rule is evaluated as the sum of ``max(used, RESERVE)`` over all tenants against
``POOL_PAGES``, which is the same condition. The register block refuses a ``RESERVE`` write that
would take that sum over ``POOL_PAGES``, so the sum stays within the pool and a request inside a
tenant's unused reserve passes. That sum is formed in a pipeline from the charges of
the cycle after the request is accepted, so one request is decided at a time. A reservation is
answered 6 cycles after it is accepted and a release 2 cycles after, when nothing is held back.
Pages freed while a decision is under way count for the next request, so the answer is the one
the rule gives at some point between acceptance and answer. The settings are registered, and a
change of ``RESERVE`` or ``LIMIT`` applies to requests accepted from the next cycle on.

While ``hold_i`` is high no reservation or release is accepted. ``held_o`` rises in the cycle
after one in which ``hold_i`` was high and no decision was under way, and it stays high as long
as ``hold_i``. From then until ``hold_i`` falls, ``used_o`` can only fall. The register block
holds the reservations this way while it checks a ``POOL_PAGES`` or ``RESERVE`` write against
``used_o``, and keeps the hold until the cycle after the new value reaches the allocator.

Takes and the choice of list
----------------------------

A take asks for one page for tenant ``t`` from list ``l`` and charges nothing new, since the page
was reserved. The page comes from list ``l`` if that list has a free page, and otherwise from the
first list after it (in the order ``l + 1``, ``l + 2`` and so on, modulo 16) that has one. A take
that finds no page waits, which can only happen for a few cycles while a freed page is on its way
to its list. You must take only pages you have reserved.

You choose the list so that a table walk spreads its updates over the banks. Block ``i`` of a
sequence is taken from list ``(i + offset) mod 16`` (``alloc_list`` in ``yr_pkg``). A sequence
gets its offset at SEQ_NEW as its sequence number mod 16, and a FORK child inherits its parent's
offset. A child that took a fresh offset would place its own pages out of step with the pages it
shares with its parent, and repeated forks could then gather the pages of one sequence in one
sub-bank. With the offset inherited, a walk that sends block ``4j + k`` on lane ``k`` in cycle
``j`` gives each bank one update per cycle and each sub-bank one every four cycles.

A take writes count 1 and the owner into the page's sub-bank. Until every page of a list has been
handed out once, its pages come from a fresh counter per list, so neither the lists nor the counts
need an initialization sweep. Recycled pages are preferred while the list's next link is known.
Each list keeps its head and the two entries after it in flops, and reads the link of the last
known entry ahead whether or not a take pops the head in that cycle. Takes therefore run at one
per cycle on rotating lists and on a single list alike. A take is answered 2 cycles after it is
accepted.

The link RAM is driven from flops. Each list decides the RAM's command for the next cycle from
its own next state, and the only logic in front of the address pins selects the read data of the
last cycle when a read ahead follows another. A take never steers the RAM in its own cycle, which
keeps the take decision off the address and enable pins of the 16 tiles.

Count updates
-------------

Each lane carries INC, DEC or READ of one page. INC at 255 reports ``overflow`` and leaves the
count at 255. DEC that takes the count to zero reports ``released``, and the page leaves its
owner's holdings (see the next section). READ returns the count and owner unchanged. You must
send INC and DEC only for pages that are handed out, and never DEC a count of zero. Assertions
check both.

The lanes reach the 16 sub-banks through a crossbar with a round-robin arbiter per sub-bank, and a
lane waits while its sub-bank is taken. An update is granted in one cycle, reads its sub-bank in
the next from flops that hold the grant, and writes the new value back in the cycle after. The
outcomes where updates meet are these.

* Updates on different sub-banks proceed together, four per cycle.
* An update on the page whose write-back is under way in its sub-bank starts at once and takes the
  written value by forwarding, so a stream on one page runs at one update per cycle.
* An update on another page of a sub-bank that is writing back waits one cycle, so a stream on
  one sub-bank runs at one update every two cycles.
* A sub-bank with a count initialization from a take pending serves it first.
* Updates on one lane apply in lane order. Updates on different lanes apply in the order the
  arbiters grant them, so you must wait for a response before you depend on its order against
  another lane.

A response leaves the lane 5 cycles after its request is accepted when nothing is held back.
Each lane has a response FIFO of five entries and accepts requests only while they fit, so a
held response stalls only its own lane.

Deferral and splice
-------------------

When a DEC releases a page, the page goes back to its free list and ``used`` of its owner drops by
one, unless the owner has a live job. In that case the page goes onto the owner's deferred list
for that free list, stays charged to the owner, and the response carries ``deferred``. There are
16 deferred lists per tenant, one per free list, each with a head, a tail and a length in flops.

A retire of tenant ``t`` accepted in cycle R is spliced in cycle R + 1. Each of the tenant's 16
deferred lists is appended to its free list with one link write, and ``used[t]`` drops by the
pages on them. ``used_o`` shows the change from cycle R + 2 and ``free_pages_o`` from R + 3. A
release decided in cycle R or R + 1 is not deferred, and a deferred page that still waits for its
list at the splice is freed with the others, so no page can be left behind. ``job_live_i[t]``
must be low from cycle R + 1 until the tenant's next job starts.

A freed page waits in a queue of four entries per list until the list's link RAM is free. The
list's reads ahead use that RAM first, and a DEC on a sub-bank starts only while its queue has
room.

Debug reads
-----------

The debug port is served as a fifth lane that only reads. The arbiters rotate over all five
requesters, so a debug read waits at most a few updates. A page never handed out since reset or
the last restart reads as count 0 and owner 0, and a freed page keeps its last owner.

Reset
-----

Every list pointer, fresh counter, length, charge, deferred-list pointer and queue is a reset
flop. The count and link RAMs are never cleared and are read only for pages handed out since
reset. Every ready output is low while ``rst_ni`` is low and rises in the first cycle after it,
when every page is fresh again.

Restart
-------

``restart_i`` is registered together with ``pool_pages_i``. The cycle after, every list returns to
its state after reset, with its fresh counter, free list, deferred lists, release queue and link
RAM command cleared, so every page below the new ``pool_pages_i`` is fresh and no page at or above
it is handed out. The register block sends a restart only for a ``POOL_PAGES`` write made while
every ``used`` is 0 and the reservations are held. A page off the free lists is then either
reserved, referenced or deferred, which are all charged, or freed and still waiting in a release
queue, and the restart makes the waiting pages fresh with the others. No take, update or release
may meet the restart, and assertions check this and that no charge is left. ``pool_pages_i`` may
rise without a restart, which adds fresh pages above the old size, and falls only with one.

Verification
------------

The unit testbench in ``dv/unit/page_alloc`` checks every response against a reference model
written from the rules above: the grant rule, the list rule, the counts with their flags, the
charges and the free total. It runs pools of 64, 100, 256, 512, 4,096 and 65,536 pages, each
after a reset, and ends each with a partition check that frees everything and hands the whole pool
out once, so every page must come back exactly once. It covers the DR-9 case (tenant 3 with
reserve 8 holding 7 asks for 3 and gets POOL_EMPTY, and tenant 5 with reserve 4 then gets its 4),
the limit, releases, random traffic with back-pressure and jobs starting and retiring, a retire
during a release walk, splices while takes keep the link RAM busy and while takes wait for the
spliced list, a count reaching 255 sharers with overflow, collisions of four lanes on one
sub-bank, and a reset in the middle of traffic with requests in the first cycle after it. It
holds the reservations with one decision under way and another waiting, shrinks a pool of 16
freed pages to 4 and takes from lists above the new size, grows the pool to 64 with pages charged,
and restarts 30 times at other sizes (16 to 15, 15 to 1, 16 to 5, 5 to 1, then random) as soon as
the last page is freed.
Assertions in each free list recompute the link RAM's command from the present state and check
it against the command that was decided a cycle ahead, and check that the list never knows more
entries than it holds.

With seed 1 the testbench measured these figures in the simulator's four-state run of ``make
test-page_alloc``.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - Walk of 2,048 INCs, four lanes, lists rotating
     - 517
   * - Walk of 2,048 DECs, the same pages
     - 517
   * - 4,096 takes on rotating lists
     - 4,098
   * - 256 takes from one list of recycled pages
     - 258
   * - Splice of 2,048 deferred pages, from the retire request to ``free_pages_o``
     - 4
   * - 3,000 random updates from four lanes on six pages of one sub-bank
     - 3,449
