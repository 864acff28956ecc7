Read path
=========

Every AXI read of the engine goes through ``yr_rd_path``, which sits inside the KV fetch unit. It
owns the AR and R channels of the manager port and serves six read clients. A read is issued only
when one of 16 tags is free, and the tag is sent as ARID. Each tag owns a 64-beat slot of the
reorder buffer, so the data of a burst always has a place to land. RREADY is therefore held high
outside reset, and beats of different IDs may interleave freely.

The reorder buffer is a single-port RAM of 256 words of 1,024 bits (four beats). Tag ``t`` owns
words ``16t`` to ``16t + 15``, and beat ``b`` of its burst lands in lane ``b mod 4`` of word
``16t + b / 4``. Each tag has a gather register that collects the beats of the current word. A
word is complete on its fourth beat or on the last beat of the burst. It then moves to a staging
register and is written in the next cycle. Writes take priority over reads, and at most one beat
arrives per cycle, so the staging register always drains before the next word completes. Reads for
delivery use the remaining cycles. Every command reaches the buffer through a register, so a read
that is picked in one cycle drives the RAM in the next, and its word is ready one cycle after
that. Writes pass the same register, so the rule that a read never meets a write still holds at
the RAM. The output queue holds two words, and a read is picked only while the words in it and the
two reads in flight leave a place for it.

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
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - 6, 6
     - Request handshake, one bit per client (``rd_client_e``)
   * - ``req_i``
     - in
     - 6 x ``rd_req_t``
     - Burst address and length in beats minus one
   * - ``req_sel_i``
     - in
     - 6 x ``access_sel_t``
     - Access class of the request and its urgent flag, held with ``req_i``
   * - ``word_o``
     - out
     - ``rd_word_t``
     - Response word, shared by all clients
   * - ``stream_is_v_o``
     - out
     - 1
     - The stream's word is a V word (valid with ``word_valid_o[RD_STREAM]``)
   * - ``word_valid_o``, ``word_ready_i``
     - out, in
     - 6, 6
     - Response handshake, one bit per client, at most one valid bit set
   * - ``hold_i``
     - in
     - 1
     - Limit the stream to 9 tags instead of 12
   * - ``stream_held_i``, ``stream_ctx_i``
     - in
     - 1, ``ctx_t``
     - The stream request is part of a first page whose context is loading, and that context
   * - ``loading_i``
     - in
     - 4
     - Contexts whose query and mask rows are being loaded
   * - ``stream_tags_o``
     - out
     - 5
     - Tags held by the stream
   * - ``attr_cfg_i``
     - in
     - ``axi_attr_cfg_t``
     - PROT, CACHE and QOS of each access class, and the urgent QOS, from the registers
   * - ``m_axi_ar*``
     - out (ready in)
     - 4, 40, 8, 3, 2, 3, 4, 4
     - AR channel: ID, address, length, size (32 bytes), burst (INCR), prot, cache, QoS
   * - ``m_axi_r*``
     - in (ready out)
     - 4, 256, 2, 1
     - R channel: ID, data, response, last

Requests
--------

A request names a 32-byte aligned address and a length of 1 to 64 beats. The burst must not cross
a 4 KiB boundary, and assertions check both rules. A request is accepted in a cycle where
``req_valid_i`` and ``req_ready_o`` of its client are both high, and its AR appears on the bus in
the next cycle if the AR channel is free. At most one request is accepted per cycle. The AR outputs
come straight from flops with a skid register behind them, so ARREADY never reaches
``req_ready_o`` combinationally.

Each request names its access class and whether it is urgent in ``req_sel_i``. The KV fetch unit
names the stream's own requests OPERAND and not urgent, and the engine names the class of the
other clients, taking the loader's from its own output. The AR register carries the class to the
bus. ``yr_axi_attr`` looks the class up in ``attr_cfg_i`` in the first cycle of ARVALID, replaces
the QOS field with the urgent QOS for an urgent request, and holds the result until the
handshake, because a register write may land while the address waits.

The stream client (``RD_STREAM``) must issue its bursts in pairs: a K burst followed by a V burst
of the same length. A pair covers up to 8 token rows (64 beats each).

Tags and priorities
-------------------

A request is granted only when a tag is free. Tag 15 (``RD_DESC_TAG``) is kept for descriptor
fetches, and the other 15 tags are shared. A descriptor fetch takes the kept tag while it is free
and otherwise the lowest free shared tag. Every other client takes the lowest free shared tag and
never the kept one. The stream may hold at most 12 tags, or 9 while ``hold_i`` is asserted. If
``hold_i`` rises while the stream holds more than 9, the stream simply receives no tag until it is
below 9 again. The other clients share whatever shared tags are free, in the fixed priority
``RD_DESC``, ``RD_SETUP``, ``RD_CFILL``, ``RD_WALK``, ``RD_KVW``.

A descriptor fetch is granted in the first cycle in which it requests, the kept tag is free and
the AR skid register is empty, whatever the other clients hold. A new tenant's descriptor
therefore never waits for the tags of a fill, a setup or the stream. With the stream at 12 tags
the other clients, the setup of a new job included, share 3 tags, and under ``hold_i`` they share
6.

The stream is also paced by an issue credit. The credit is 128 beats after reset, grows by one
beat per cycle up to 128 and falls by the length of every stream burst when it is granted. The
stream may be granted only while the credit holds at least 64 beats. It can therefore send a pair
at once and then, on average, one beat per cycle, which is all that the R channel can return.
Without the credit, bursts that are granted together fall due together. A memory that
interleaves the beats of all due bursts then finishes them together, their tags free together,
and the R channel idles until the next clump falls due.

In the rules below the stream is waiting when it requests, is below its limit and holds enough
credit. The stream and the other clients compete for a free tag as follows:

* When the stream is waiting and no other client requests, the stream is granted.
* When both request in the same cycle, the other client is granted first.
* After another client is granted while the stream was waiting, the next grant goes to the
  stream if it is still waiting. The stream's turn is dropped as soon as it is no longer waiting.
* A request of ``RD_SETUP`` with the urgent flag (the ``par`` and ``q`` reads of a new job) is
  granted ahead of the stream even on the stream's turn, which the stream keeps.
* A descriptor fetch is granted ahead of every other request, the stream's turn included, which
  the stream keeps.

The stream therefore waits for at most one grant to another client, apart from a new job's
setup reads and descriptor fetches, and the other clients as a group wait for at most one grant to
the stream. Within the group the priority is strict, so a
lower-priority client can be held off for as long as a higher-priority client keeps requesting.

A tag is freed when the last word of its burst is taken by its client. ``stream_tags_o`` counts
the stream's tags from grant to that point.

Delivery order
--------------

Every client receives the words of its own bursts only, in the order in which its requests were
accepted. A word is delivered only after it has been written to the buffer. Words of different
clients are independent, and a fast client is not held back by a slow burst of another client
except through the shared output described below.

The stream gets its words per pair in chunks of up to 8 words (32 beats, four token rows), so
that the K and V rows of one group of four tokens arrive together. The order is K chunk 0, V chunk
0, K chunk 1, V chunk 1. ``stream_is_v_o`` tells you which half a word belongs to.

.. list-table::
   :header-rows: 1

   * - Pair length
     - Stream words in delivery order
   * - 64 beats (16 words each)
     - K 0-7, V 0-7, K 8-15, V 8-15
   * - 40 beats (10 words each)
     - K 0-7, V 0-7, K 8-9, V 8-9
   * - 24 beats (6 words each)
     - K 0-5, V 0-5

The other clients get their words in plain burst order.

A word carries up to four beats. Beat 0 of the word is in ``data[255:0]``. ``beats_m1`` gives the
number of valid beats minus one, which is 3 for every word but possibly the last of a burst.
``last`` marks the final word of a burst.

The response port is shared, so one word is offered at a time and at most one more waits behind
it. A
client must therefore never make ``word_ready_i`` depend on a word of another read client,
because a word that is not taken blocks all others. Clients whose ready was high in the previous
cycle are served first, and a client that raises ready only when it sees a valid word is still
served when no other client waits.

A stream burst granted with ``stream_held_i`` set is noted with its context. No word of it is
read from the buffer while ``loading_i`` of that context is set, and the stream's later bursts
wait behind it, while the other clients are served as usual. The KV fetch unit sets the flag for
the bursts of a new job's first page, which the scheduler issues before the job's query rows are
loaded and whose ticket the QK array holds until then. A word of that page at the shared output
would otherwise block the setup's query words, which the hold waits for.

Errors
------

``err`` is set on a word when any of its beats returned a response other than OKAY. The path never
drops, retries or shortens a burst on an error. Every beat still lands in its slot, every word is
delivered and the tag is freed as usual. What an error means is decided by the client.

Reset
-----

A reset abandons every request, tag and outstanding burst, so the memory behind the port must be
reset with the block. ``req_ready_o``, ``word_valid_o`` and ``m_axi_arvalid_o`` are low during
reset. RREADY and the request ready outputs stay low in the first cycle after reset too, and a
request presented in that cycle is accepted in the next one.

Throughput
----------

The requirements ask for at least 85% of cycles to carry a read beat during a long TREE job, with
500-cycle memory latency and 10% random R-channel stalls. Because the memory holds back a beat on
10% of the cycles, 90% is the ceiling. The 12 stream tags hold 768 beats, so a tag may be held
for about 850 cycles on average from grant to release if the port is to stay busy. With 500 cycles
of latency that leaves about 350 cycles for the burst to arrive and be delivered.

Three things stretch that time. A memory that interleaves the beats of every due burst makes each
burst arrive over several hundred cycles. Words are delivered in request order, so a burst that
has arrived waits behind an older one that has not. At the top level the arrays take a group of
four tokens in exactly the time the port needs to read it (64 cycles at 64 query rows), so a
backlog in the buffer drains only slowly, and its tags stay held meanwhile. The issue credit
removes the clumps that a fixed latency and an interleaving memory would otherwise form. It does
not help when the latency itself is spread.

The throughput runs of ``make test-rd_path`` have the stream alone issue 200 pairs of 64-beat
bursts with the consumers always ready, and measure the share of cycles with an R beat from a
warm-up of 1,000 cycles after the first beat until the last request is accepted. At a fixed
500-cycle latency the test fails below 85% for bursts in order and for interleaved beats. The
other orders are measured and printed only.

.. list-table::
   :header-rows: 1

   * - Latency
     - Memory return order
     - Read-beat share, seeds 1 to 3, both simulators
     - Checked
   * - 500 cycles
     - Whole bursts in AR order
     - 89.7% to 90.1%
     - at least 85%
   * - 500 cycles
     - Beats of all due bursts interleaved at random
     - 89.8% to 90.4%
     - at least 85%
   * - 500 cycles
     - Whole due bursts in random order
     - 83.2% to 86.3%
     - reported only
   * - 300 to 700 cycles
     - Beats of all due bursts interleaved at random
     - 80.6% to 84.3%
     - reported only
   * - 300 to 700 cycles
     - Whole due bursts in random order
     - 81.3% to 85.4%
     - reported only

The top-level figures, with the arrays as the consumer, are in the Measured results document.

Two changes were measured at the top level against a 64-row tree over an 8,192-token prefix with
10% random R stalls (``make perf``). The first, the issue credit above, is built. The second let
the stream hold up to 14 tags while no other read client had a request waiting or a burst in
flight and ``hold_i`` was low, still 9 under ``hold_i`` and 12 otherwise, so two tags always stayed
free for the other clients. The reorder buffer has a slot for every tag, so it needed no change.
The second change was removed again, because it lowered one figure, failed one top-level case and
left the spread case below target.

.. list-table::
   :header-rows: 1

   * - Latency
     - Memory return order
     - Issue credit, 12 tags (built)
     - 14 tags while alone (removed)
   * - 500 cycles
     - Beats of due bursts interleaved (``target_read_beats``)
     - 87.5%
     - 87.2%
   * - 500 cycles
     - Whole bursts in AR order (``read_share_fixed_500``)
     - 87.9%
     - 87.9%
   * - 300 to 700 cycles
     - Whole bursts as they fall due (``read_share_spread_bursts``)
     - 85.5%
     - 86.0%
   * - 300 to 700 cycles
     - Beats of due bursts interleaved (``read_share_spread_beats``)
     - 79.3%
     - 81.1%

In the read path testbench alone (seeds 1 to 3, both simulators) the 14-tag rule raised the
share at 300 to 700 cycles with interleaved beats to 86.9% to 89.0% and with whole bursts in
random order to 84.0% to 85.9%. At 500 cycles the three orders gave 89.9% to 90.2%, 89.7% to
90.3% and 82.2% to 85.7%, within the spread of the seeds.

With the 14-tag rule, ``make lint`` and ``make test-rd_path`` passed, and Verilator passed
seeds 4 to 7 as well. Of the top-level cases that stream, ``serving_step``, ``tree_shapes``,
``tree_prefix_1000``, ``tree_prefix_8192``, ``target_read_beats``, ``several_tenants``,
``dr6_many_tenants``, ``random_mix`` and ``dr2_free_tree_error`` passed, and
``free_during_tree`` failed. In that case page 12 of the freed sequence still had a count of 1
when the counts were read, 500 cycles after the FREE was fetched. The same case passes with the
12-tag limit. FORK timing was unchanged (789
and 965 cycles).

With read tag 15 kept for descriptor fetches, ``target_read_beats`` gave 87.4% and
``read_share_fixed_500`` 88.1% (``make perf``), against 87.3% and 88.1% on the design before
that change. The stream's 12 tags are unchanged, but a new job's setup now shares one tag fewer,
which lengthens some starts of new tenants (Known issues document, Failing cases).

The two extra tags gained little at the top level because the time for which a tag is held grows
with the number of tags. If the stream holds all of its tags, a tag is held for 768 / 0.793, or
about 970 cycles, with 12 tags and 896 / 0.811, or about 1,100 cycles, with 14. More bursts in
flight means more bursts interleaved at once, so each of them arrives more slowly. Carried on in a
straight line, the two points call for about 22 stream tags to reach 85%, which is more than the
16 IDs of the port.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``yr_rd_path``
     - Top level, the reorder buffer (``yr_ram_1p``, 256 x 1,024 bits) and its command register
   * - ``yr_rd_path_issue``
     - Grant rule, tag pool, stream tag count, AR registers
   * - ``yr_rd_path_gather``
     - Registered R channel, per-tag beat counts, gather registers, staging register
   * - ``yr_rd_path_deliver``
     - Written-word counts and error flags per tag, per-client tag queues, stream chunk order,
       buffer reads, output queue, tag release

The block holds about 16,900 flops, three quarters of them in the gather registers. A synthesis of
the block alone at the ASAP7 slow corner meets the 2.222 ns clock, by an
estimate of the layout. Every client's candidate looks up its own error flag and last-word beat
count by its tag, and the read pick only selects among them. The queue counts and pointers are
formed in the same way, the pick selecting among sums formed ahead of it. The read pick ends at
the command register of the reorder buffer, not at the address pins of its four macros. The issue
credit was added later. The issue stage alone was then synthesized again at the ASAP7 slow corner
with 0.444 ns of delay at every port, and meets 2.222 ns with about 0.46 ns to spare by the layout
estimate, as it did without the credit. The block alone has not been synthesized again. In the
full-size synthesis with the command register, the worst endpoint of the KV fetch unit, which
holds the read path, has 199.0 ps to spare with ideal clocks (``make synth``).

Verification
------------

The testbench (``dv/unit/rd_path``) drives all six clients with random requests, stream pairs
included, against the AXI memory model of ``dv/common``. It runs phases with latency of 1 to 500
cycles, R stalls of 0 to 30%, interleaved and whole-burst returns, AR back-pressure, errors by
address range and by burst number, random consumer readiness and a toggling ``hold_i``, with random loading contexts and a random
held flag and context on the stream's requests. One phase
resets the block in mid-traffic and then requests on the stream and the setup client in the first
cycle after reset. The testbench checks every word of every client against the memory, in the
expected order, with its beat count, ``last``, ``err`` and ``stream_is_v_o``. It also checks the
grant rule above against its own copy of the issue credit, the stream's tag count against
``stream_tags_o``, and that no ARID is reused while outstanding. The throughput runs add latency
spread over 300 to 700 cycles, with interleaved beats and with whole bursts in random order. A
watchdog ends the run after 20,000 cycles without progress, and the random phases must reach each
of these cases at least once: the stream at 12 tags, the stream at 9 tags under hold, a stream
grant by turn, all 16 tags busy, a word with an error, interleaved beats, the stream held back
by its credit, an urgent setup read granted over the stream's turn, and the stream's next word
kept for a loading context. It fails the run if a stream word is read from the buffer while its
burst's context is loading. The grant check also fails a grant of the kept tag to any client
but the descriptor fetch, a descriptor fetch that is not granted while its kept tag is free and
the skid register empty, and any grant over a waiting descriptor fetch. The random phases must
grant a descriptor fetch over a waiting client and on the kept tag with all 15 shared tags busy.
A directed phase (kept tag) lets the stream take its 12 tags and three other clients the
remaining shared tags, holds their words, and then requires the descriptor's AR on ID 15 within
three cycles of its request. Every request also gets a random class and urgent flag, and the attribute settings
change every 1 to 60 cycles. In every cycle of ARVALID the testbench compares PROT, CACHE and QOS
with its own lookup of the request's class in the settings of the burst's first ARVALID cycle.
The random phases must change the settings at least once under a waiting AR and issue an urgent
burst.

Assertions in the RTL check request and output handshakes, that only free tags are granted and only
busy tags freed, that only a descriptor fetch takes the kept tag, that a descriptor fetch is
granted the kept tag whenever it is free and is never passed over, that every R beat names an outstanding tag, that RLAST comes exactly on the
burst's last beat, that no gather lane is written twice before its word is staged, that no read
meets a write on the RAM port, that no word is read before it is written, the stream's tag limit,
and that the stream is granted only with a full burst of credit.
