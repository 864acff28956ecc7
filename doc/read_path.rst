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
delivery use the remaining cycles.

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
   * - ``stream_tags_o``
     - out
     - 5
     - Tags held by the stream
   * - ``m_axi_ar*``
     - out (ready in)
     - 4, 40, 8, 3, 2
     - AR channel: ID, address, length, size (32 bytes), burst (INCR)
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

The stream client (``RD_STREAM``) must issue its bursts in pairs: a K burst followed by a V burst
of the same length. A pair covers up to 8 token rows (64 beats each).

Tags and priorities
-------------------

A request is granted only when a tag is free. The lowest free tag is taken. The stream may hold at
most 12 tags, or 9 while ``hold_i`` is asserted. If ``hold_i`` rises while the stream holds more
than 9, the stream simply receives no tag until it is below 9 again. The other clients share
whatever tags are free, in the fixed priority ``RD_SETUP``, ``RD_DESC``, ``RD_CFILL``,
``RD_WALK``, ``RD_KVW``.

The stream and the other clients compete for a free tag as follows:

* When the stream is below its limit and no other client requests, the stream is granted.
* When both request in the same cycle, the other client is granted first.
* After another client is granted while the stream was waiting below its limit, the next grant
  goes to the stream if it is still waiting. The stream's turn is dropped if it reaches its limit
  or stops requesting.

The stream therefore waits for at most one grant to another client, and the other clients as a
group wait for at most one grant to the stream. Within the group the priority is strict, so a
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
10% of the cycles, 90% is the ceiling. 12 stream tags of 64 beats cover the latency only if the
memory returns the stream's bursts about in order. When it interleaves the beats of every due
burst, all of them finish late and hold their tags longer. When it returns whole bursts out of
order, the younger pairs wait in the buffer until the older one is delivered, and their tags stay
held meanwhile.

The throughput run of ``make test-rd_path`` has the stream alone issue 200 pairs of 64-beat bursts
with consumers always ready, and measures the share of cycles with an R beat from a warm-up of
1,000 cycles after the first beat until the last request is accepted. The test fails below 85%
when bursts return in order. The two other memory orders are measured and printed only.

.. list-table::
   :header-rows: 1

   * - Memory return order
     - Read-beat share, seeds 1 to 3, both simulators
     - Checked
   * - Whole bursts in AR order
     - 89.7% to 90.2%
     - at least 85%
   * - Beats of all due bursts interleaved at random
     - 80.3% to 84.4%
     - reported only
   * - Whole bursts in random order
     - 73.5% to 78.4%
     - reported only

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``yr_rd_path``
     - Top level and the reorder buffer (``yr_ram_1p``, 256 x 1,024 bits)
   * - ``yr_rd_path_issue``
     - Grant rule, tag pool, stream tag count, AR registers
   * - ``yr_rd_path_gather``
     - Registered R channel, per-tag beat counts, gather registers, staging register
   * - ``yr_rd_path_deliver``
     - Written-word counts and error flags per tag, per-client tag queues, stream chunk order,
       buffer reads, output queue, tag release

The block holds about 16,900 flops, three quarters of them in the gather registers. A synthesis of
the block alone at the ASAP7 slow corner meets the 2.222 ns clock, by an
estimate of the layout. The longest path runs from a client's queue pointer through the candidate
word and the read pick to the error flag of the word that is read.

Verification
------------

The testbench (``dv/unit/rd_path``) drives all six clients with random requests, stream pairs
included, against the AXI memory model of ``dv/common``. It runs phases with latency of 1 to 500
cycles, R stalls of 0 to 30%, interleaved and whole-burst returns, AR back-pressure, errors by
address range and by burst number, random consumer readiness and a toggling ``hold_i``. One phase
resets the block in mid-traffic and then requests on the stream and the setup client in the first
cycle after reset. The testbench checks every word of every client against the memory, in the
expected order, with its beat count, ``last``, ``err`` and ``stream_is_v_o``. It also checks the
grant rule above, the stream's tag count against ``stream_tags_o``, and that no ARID is reused
while outstanding. A watchdog ends the run after 20,000 cycles without progress, and the random
phases must reach each of these cases at least once: the stream at 12 tags, the stream at 9 tags
under hold, a stream grant by turn, all 16 tags busy, a word with an error and interleaved beats.

Assertions in the RTL check request and output handshakes, that only free tags are granted and
only busy tags freed, that every R beat names an outstanding tag, that RLAST comes exactly on the
burst's last beat, that no gather lane is written twice before its word is staged, that no read
meets a write on the RAM port, that no word is read before it is written, and the stream's tag
limit.
