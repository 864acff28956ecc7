Stream datapath
===============

The stream datapath computes masked attention for the rows of a TREE job, one group of four
tokens at a time. It consists of three units in a fixed-latency pipeline. ``yr_qk_array`` takes
the page tickets and K and V words from the KV fetch unit and computes four scores per query row.
``yr_softmax`` keeps the running maximum and sum of every row. ``yr_pv_array`` rescales and adds
to the row's FP32 accumulator, and at the end of a job it normalizes the rows and writes them to
memory as BF16. Each unit owns the per-context storage it reads, so that the scheduler can load,
spill and fill one context while the stream works on another.

.. list-table:: Units
   :header-rows: 1

   * - Module
     - Contents
   * - ``yr_qk_array``
     - Word intake and row issue (``yr_qk_array_issue``), K load buffer and K lane registers,
       512 BF16 multipliers in 128 lanes (``yr_qk_array_lane``), four 128-input FP32 adder
       trees (``yr_adder_tree``), the scale multipliers, and the Q and mask RAMs
       (``yr_ctx_ram``)
   * - ``yr_softmax``
     - Maximum tree, five exp2 pipelines, the reciprocal for finalize, the sum update and the
       row statistics RAMs (``yr_ctx_stat_store``)
   * - ``yr_pv_array``
     - Two V load slots and the V lane registers, 512 FP32-by-BF16 multipliers, the 128-wide
       accumulate stage in 128 lanes (``yr_pv_array_lane``), the accumulator banks
       (``yr_ctx_acc_store``) and the output writer (``yr_out_writer``)

Words and tickets
-----------------

A page ticket (``ticket_t``) precedes the words of each page. The words of a page come in groups
of up to four tokens. For a group of ``t`` tokens (four, except that the last group of a page may
be shorter) the stream carries ``2t`` K words, token 0 first with its lower half (dimensions 0 to
63) before its upper half, and then ``2t`` V words in the same order. A word is 1,024 bits with
dimension 0 in the lowest bits. ``word_is_v_i`` must match this order, and an assertion checks
it.

A word with ``err`` set is used like any other word. The error is reported with the page, in
``ticket_done_o.err``, when the page retires.

The K words of a group go to the K load buffer, and the V words are passed on to one of two V load
slots in the PV array. A group is ready for issue once all its K and V words have arrived. The K
load buffer is free again as soon as the group's first row has copied it to the lanes, so the next
group's words can arrive while the current group computes. The V rows stay in use until the
group's last row has left the PV multipliers, about 55 cycles after issue, which is why there are
two V load slots.

Row issue and group spacing
---------------------------

The issue stage sends one query row per cycle. A group of R rows (``rows_m1 + 1``) issues rows 0
to R - 1 on consecutive cycles. The statistics and the accumulator row of each query row are read
and written again one group later, so a group may start only after the previous group's update of
the same row has been written. The issue stage therefore follows three rules:

* A pass (a group, or a finalize pass) starts only on an even cycle.
* A pass starts at least ``GroupCycles`` cycles after the previous one. ``GroupCycles`` is
  computed by ``stream_group_cycles()`` in ``yr_pkg`` from the floating-point latencies and is 30
  cycles with the current ones.
* For an odd R, the cycle after the last row stays empty.

A group therefore takes the larger of R rounded up to even and 30 cycles. At R = 64 it takes 64
cycles with no empty cycle between groups, pages or tickets, as long as the words arrive in time.
That is 16 cycles per token.

The accumulator of each context is split into an even-row bank and an odd-row bank, each a
single-port RAM. A row is read 6 cycles after it enters the PV array and written 11 cycles after
the read. Because every row is issued on a cycle whose parity is that of the row number and the
read-to-write distance is odd, the read of one row and the write of an earlier row always fall in
different banks. ``pv_timing()`` inserts one register when the floating-point latencies would
make the distance even.

Finalize rows take a buffer row in the output writer each. The issue stage holds a credit for
each of the 64 buffer rows and sends a finalize row only when it has a credit and the cycle parity
matches the row number.

Takeover holds
--------------

A new job can take over a context while the spill of the previous job (the victim) still reads
it, so the QK array holds the new job's first page at two points. Because tickets flow in order
through the arrays, a held ticket or row also holds every page behind it.

* A ticket is not accepted while ``loading_i`` of its context is set. The scheduler sets the bit
  from the cycle after the context is claimed until the new job's query and mask rows are all
  written, because until then the context can still hold the victim's rows.
* A row of the first group of a job (``first`` set) on the context named by ``release_ctx_i`` is
  issued only once bit ``r`` of both ``release_stat_i`` and ``release_acc_i`` is set, and on a
  cycle of its own parity. The spill sets a row's bits when it has taken that row's statistics and
  its accumulator row.

The hold is placed at the issue of the row, not at the softmax or PV write, because every later
update of a row follows its issue in the pipeline. Holding row ``r`` therefore keeps the new job's
first softmax update and first PV write of that row behind the spill's reads. Later groups of the
job reach row ``r`` only after the first group has passed it, and release bits are never cleared
during a spill, so only the first group needs the check.

A held row stretches its pass. The group spacing is then counted from the last row of the held
pass instead of its start, so that every row still waits at least ``GroupCycles`` for its next
update. Outside a spill the release bits are all set and neither hold has an effect, and a fill
never takes over a context being spilled.

Pipeline depths
---------------

The depths below are counted in cycles from the cycle a row enters the unit, with the latencies
of ``yr_fp_pkg`` at the time of writing. Each unit computes its own stage numbers from those
latencies, so the figures move when the primitives change.

.. list-table:: Stage numbers
   :header-rows: 1

   * - Unit
     - Step
     - Stage
   * - QK
     - Q row and mask row read, K lanes loaded
     - 1
   * - QK
     - BF16 products start
     - 2
   * - QK
     - Adder trees start (7 levels)
     - 4
   * - QK
     - Scale multiply starts
     - 32
   * - QK
     - Masked scores leave
     - 38
   * - Softmax
     - Statistics read
     - 0
   * - Softmax
     - New maximum
     - 3
   * - Softmax
     - exp2 starts (five pipelines)
     - 8
   * - Softmax
     - Probabilities and alpha leave
     - 17
   * - Softmax
     - Statistics written
     - 29
   * - PV
     - Products start
     - 1
   * - PV
     - Accumulator read
     - 6
   * - PV
     - Sum of four products and rescaled accumulator meet
     - 13
   * - PV
     - Accumulator written, page retired one cycle later
     - 17
   * - PV
     - BF16 output row to the writer
     - 18

A row therefore reaches the accumulator 72 cycles after it is issued.

QK array
--------

Each query row is read from the context's Q RAM (64 rows of 2,048 bits) and multiplied by the
four K rows of the group in the lanes. The BF16 products are exact in FP32. Each token's 128
products are summed by a binary tree of FP32 adders, pairing neighbouring dimensions first. The
sum is multiplied by ``scale_i`` times log2(e), so that the softmax can use powers of two. The
product of the scale and log2(e) is formed once, by a multiplier whose output register holds it,
and ``scale_i`` must be stable while rows are in flight. The multipliers, the adders of the trees
and both scaling multipliers saturate to the largest finite FP32 value instead of overflowing, so
every score of finite inputs is finite. The softmax therefore never sees an infinite score except
a masked one.

Multipliers and trees of tokens beyond the group's size do not run. The masking rules are:

* A token beyond the group's ``t`` tokens is masked.
* In a tree page, token ``j`` of a group is node ``node_base + 4g + j`` (``g`` being the group in
  the page), and it is visible to row ``r`` only if bit ``node`` of mask row ``r`` of the context
  is set.
* A prefix token is visible to every row.

A masked score leaves the QK array as minus infinity, with its visible bit clear.

Online softmax
--------------

For each row the softmax reads ``m``, ``l`` and ``seen`` and computes, in FP32:

* ``m_new = max(m, s_0, ..., s_3)``
* ``alpha = exp2(m - m_new)``
* ``p_j = exp2(s_j - m_new)``
* ``l_new = l * alpha + ((p_0 + p_1) + (p_2 + p_3))``
* ``seen_new = seen`` or any visible token

It writes ``m_new``, ``l_new`` and ``seen_new`` back and passes ``alpha``, the four ``p`` and
``seen`` (as ``acc_read``) to the PV array. The special cases are handled as follows:

* In the first group of a job (``first`` in the ticket of the job's first page) the statistics
  are not read. A row that has not seen a visible token uses ``m`` = minus infinity and ``l`` = 0
  whatever the RAM holds.
* The argument of exp2 is forced to minus infinity for a masked token, so that its ``p`` is 0,
  and for ``alpha`` of a row without history, so that ``alpha`` is 0. No subtraction of two
  infinities ever reaches exp2, so a row that has seen only masked tokens never produces NaN.

PV array
--------

For each row the PV array computes, for all 128 dimensions at once,
``acc_new = acc * alpha + ((p_0 v_0 + p_1 v_1) + (p_2 v_2 + p_3 v_3))``, with ``p`` in FP32 and
``v`` in BF16. The product of a masked token is replaced by zero after the multiplier, so that a
NaN or other garbage in that token's V lane never reaches the sum. The accumulator is not read for
a row without history (``acc_read`` low), and zero is used instead. Rows of a job's first group
therefore never read an old accumulator.

The accumulator of each context is 64 rows of 4,096 bits, in two banks of 32 rows. After the
last row of a page's last group has been written, ``ticket_done_valid_o`` is asserted for one
cycle with the context and the page's error flag. The statistics of that row are written 4
cycles earlier, so a retired page has updated both.

The lanes take ``alpha`` and its valid from eight registered copies, one for each group of 16
lanes. The copies carry the ``keep`` attribute, so that synthesis does not merge them back into
one flop that drives the rescale multipliers of all 128 lanes.

Finalize
--------

A finalize request (``fin_req_t``) names the context, the rows and the output address, which must
be 256-byte aligned. Row ``r`` is written to ``out + 256 r``. The request runs as one more pass
through the three units:

* The softmax reads ``l`` and forms ``alpha = 1 / l`` with the reciprocal pipeline, and sets all
  ``p`` to 0.
* The PV array computes ``acc * alpha + 0``, rounds each element to BF16 with round to nearest
  even, and hands the row to the output writer instead of writing it back.
* A row that has never seen a visible token has ``l`` = 0. Its ``alpha`` is forced to 0 and its
  accumulator is not read, so its output is +0. This cannot happen in a valid job, where every
  row sees the prefix or at least its own node.

The output writer keeps 64 rows in a one-read one-write RAM. It forms bursts of up to eight rows
(64 beats) that never cross a 4 KiB boundary and never run past the job's last row, and it
requests a burst (client ``WR_OUT``, cookie = context) only when all its rows are in the buffer.
It reads rows ahead, so that from the cycle after the grant it presents a beat every cycle until
the last beat of the burst. The beats leave through a two-entry skid slice whose ready is a
register. The write port's ready comes late through its choice of client, and the slice keeps it
off the read decision and the RAM's read address. While the port holds W back, the slice keeps up
to two beats, and otherwise it passes one beat per cycle. When every burst of the job has its response,
``fin_done_valid_o`` is asserted for one cycle with the context and the OR of the responses'
error flags.

The RAM's read and write addresses are held in registers of their own beside the ring pointers.
Each drives the address pins of all 32 tiles, and those loads would otherwise sit on the compares
that decide reads and bursts. For the same reason the writer keeps, for each context, the upper
bits of the output address plus one, so that a burst's address takes a 6-bit add and a select.

Interface rules
---------------

The arrays rely on the scheduler for the following:

* A context may be finalized, spilled or filled only when it has no ticket in flight, that is,
  when every ticket sent for it has come back on ``ticket_done_valid_o``.
* A context must not be finalized again before its ``fin_done_valid_o``.
* ``ticket_done_valid_o`` and ``fin_done_valid_o`` are single-cycle reports with no ready. The
  scheduler must take them in the cycle they are asserted.
* ``rows_m1`` is the same in every ticket of a job and in its finalize request.
* A context must not be filled or finalized before its Q rows and, for tree pages, its mask rows
  have been written.
* ``loading_i`` of a context must be set whenever its query or mask rows are being written for a
  job whose tickets can arrive, and the release bits of the spilled context must all be set when
  its spill ends or is abandoned.

The scheduler ports of a unit share a RAM with the stream. The stream always wins, and a
scheduler request is held off (ready low) in any cycle in which the stream uses the same RAM
instance, so a misbehaving scheduler delays itself but never corrupts a running context.

Lane count
----------

Both arrays have a parameter ``LANES``, the number of dimensions they compute, one lane each. It
defaults to ``HEAD_DIM`` (128), and the product is built with that value. A smaller value is used
only to lay out an array whole at a reduced size. The QK array then has adder trees of ``LANES``
inputs, so its scores leave ``FP32_ADD_LAT`` cycles earlier for every level fewer, and Q rows of
``LANES`` BF16 values. The PV array then has accumulator rows of ``LANES`` FP32 values, and
``LANES`` must be a multiple of the eight copies of ``alpha``. The ports keep their widths. Input
dimensions above the lanes are ignored, and the accumulator port and the written rows give zeros
there.

Ports
-----

All ports are valid and ready handshakes except where the table says otherwise.

.. list-table:: yr_qk_array
   :header-rows: 1

   * - Port
     - Direction
     - Payload and use
   * - ``scale_i``
     - in
     - SOFTMAX_SCALE as FP32, held stable while rows are in flight
   * - ``ticket_*``
     - in
     - ``ticket_t``, one per page
   * - ``loading_i``
     - in
     - One bit per context, set while the context's query and mask rows are loaded, no handshake
   * - ``release_ctx_i``, ``release_stat_i``, ``release_acc_i``
     - in
     - Context being spilled and, per row, statistics and accumulator row read by the spill (all
       set when no spill runs), no handshake
   * - ``word_*``, ``word_is_v_i``
     - in
     - ``rd_word_t`` K and V words in group order
   * - ``fin_*``
     - in
     - ``fin_req_t`` finalize request
   * - ``q_wr_*``
     - in
     - ``q_wr_t`` Q row write (context, row, 2,048 bits)
   * - ``mask_wr_*``
     - in
     - ``mask_wr_t`` mask row write (context, row, 64 bits, node m in bit m)
   * - ``v_word_valid_o``, ``v_word_o``
     - out
     - ``v_word_t`` to the PV array, no ready
   * - ``v_release_valid_i``, ``v_release_slot_i``
     - in
     - V load slot freed by the PV array
   * - ``fin_job_valid_o``, ``fin_job_o``
     - out
     - ``fin_req_t`` to the PV array at the start of a finalize pass, no ready
   * - ``out_credit_i``
     - in
     - One output buffer row freed
   * - ``score_valid_o``, ``score_o``
     - out
     - ``score_row_t`` to the softmax, no ready
   * - ``busy_valid_o``, ``busy_tenant_o``
     - out
     - One query row of a page taken, with the tenant of its ticket, registered, no ready

.. list-table:: yr_softmax
   :header-rows: 1

   * - Port
     - Direction
     - Payload and use
   * - ``score_valid_i``, ``score_i``
     - in
     - ``score_row_t`` from the QK array
   * - ``prob_valid_o``, ``prob_o``
     - out
     - ``prob_row_t`` to the PV array, no ready
   * - ``stat_rd_*``
     - in
     - ``ctx_row_t`` statistics read request
   * - ``stat_rsp_*``
     - out
     - ``row_stat_t`` read response
   * - ``stat_wr_*``
     - in
     - ``stat_wr_t`` statistics write

.. list-table:: yr_pv_array
   :header-rows: 1

   * - Port
     - Direction
     - Payload and use
   * - ``prob_valid_i``, ``prob_i``
     - in
     - ``prob_row_t`` from the softmax
   * - ``v_word_*``, ``v_release_*``, ``fin_job_*``, ``out_credit_o``
     - in and out
     - Counterparts of the QK array ports
   * - ``ticket_done_valid_o``, ``ticket_done_o``
     - out
     - ``stream_done_t`` page retired, single-cycle report
   * - ``fin_done_valid_o``, ``fin_done_o``
     - out
     - ``stream_done_t`` finalize complete, single-cycle report
   * - ``out_req_*``, ``out_beat_*``, ``out_rsp_*``
     - out and in
     - ``wr_req_t``, ``wr_beat_t`` and ``wr_rsp_t`` of write client ``WR_OUT``
   * - ``acc_rd_*``, ``acc_rsp_*``
     - in and out
     - ``ctx_row_t`` accumulator read request and its 4,096-bit response
   * - ``acc_wr_*``
     - in
     - ``acc_wr_t`` accumulator row write

Verification
------------

Two unit testbenches cover the datapath. Each runs in the event simulator from four-state and
random two-state initial values and in Verilator, on seeds 1, 2 and 3.

``make test-softmax`` drives ``yr_softmax`` directly with random scores, masked tokens, rows that
are masked in every group, first groups and finalize passes on all four contexts, with the group
spacing of the issue stage. It moves a context to another one through the statistics ports in the
middle of a job. A C model of the recurrence in double precision gives every expected value. The
bounds are a relative error of 2^-16 on ``alpha`` and ``p``, 2^-14 on ``l`` and on ``1 / l``
(which carry rounding over many groups), an absolute floor of 2^-126, and exact ``m``, ``seen``,
``acc_read`` and row tags.

``make test-datapath`` connects the three units with a write-port model that grants at random and
returns responses out of order, and runs eight jobs against a C attention reference in double
precision over random BF16 Q, K and V:

* 1 row with a 1-token prefix and one node
* 46 rows (23 nodes, 2 heads per node) with a 15-token prefix and a random tree
* 64 rows (64 nodes) with a 16-token prefix and a random tree, with a K word error, and NaN in
  every K and V element of the last node, which only row 63 sees
* 64 rows (16 nodes, 4 heads per node) with a 17-token prefix, with an output write error
* two 64-row jobs with 64-token and 48-token prefixes, timed
* 32 rows and 63 rows, reset in the middle and then run again from the start

The first four jobs run at once with gaps in the word stream. The 46-row job is moved to another
context through the statistics and accumulator ports while the others stream. Output rows cross
4 KiB boundaries. The two timed jobs get their words without gaps, and the test checks that their
30 groups leave the QK array in exactly 64 cycles each. The rows that see the NaN node must come
out as NaN, and they are left out of the share.

Six more jobs check extreme inputs against the same reference, which applies the saturation rule
of the Interface specification:

* Q and K with a quarter of their elements at plus or minus 2^100, so that products and partial
  sums saturate and many scores tie at the saturated value
* Q of zero and V of plus or minus 2^127 in half the dimensions, whose sums of P times V
  overflow to infinities of the right sign, beside ordinary dimensions
* BF16 infinity in one element of a Q row, whose outputs are unspecified and skipped, beside rows
  that must be exact
* an ordinary job in the same stream
* two ordinary jobs after ``scale_i`` has been raised to 2^125, so that the scaling saturates

A last pair of jobs checks the takeover holds. A 32-row job (8 nodes, 4 heads per node) with a
20-token prefix takes over context 0 from a victim of 16 rows, and a 12-row job on context 1
streams behind it. The testbench sets ``loading_i`` of context 0 for 200 cycles before it writes
the new job's query and mask rows, and then releases the victim's 16 rows as a spill would,
statistics every three cycles and then one accumulator row every 16 cycles. It fails if the
first ticket is taken before the rows are loaded, if any row of the first group is issued before
its release, if the softmax or the PV array writes a statistics or accumulator row of the context
before its release, or if no row was held at all. Both jobs' outputs are checked against the reference
like the others.

The test fails unless some scores saturate, some outputs are infinite and some elements are
skipped as unspecified. Where a product or partial sum leaves the FP32 range, the reference
computes that score with the saturating FP32 tree and rounding of the engine, because scores that
tie in FP32 must tie in the reference too. Its sum of P times V becomes infinite once it leaves
the FP32 range, taken against the row's final maximum. That matches the engine's running sum
exactly only when the visible scores of a row are all equal, as in the job that reaches it. During the reset no port may be ready. Every
job's tickets carry a tenant of its own, and after each of the three streams the array-busy
cycles reported per tenant must equal the rows times the groups of that tenant's pages.

.. list-table:: Results of ``make test-datapath``
   :header-rows: 1

   * - Seed
     - Elements within 2 BF16 ulps
     - Worst error
     - Cycles per 64-row group
   * - 1
     - 75,135 of 75,136 (99.999%)
     - 11.2 ulps
     - 64
   * - 2
     - 75,136 of 75,136 (100%)
     - 0.72 ulp
     - 64
   * - 3
     - 75,135 of 75,136 (99.999%)
     - 4.6 ulps
     - 64

The figures are those of the Verilator runs on the design with the takeover holds, and the event
simulator gives the same shares. In every run the first group of the takeover job was held for
270 to 272 cycles and its first ticket was taken in the cycle its context stopped loading.
The counts include the 1,152 infinite outputs of the job with large V, which must be infinities
of the right sign, and leave out the 128 unspecified elements of the row with an infinite Q
element. The
requirement is at least 99.9% of the elements within 2 ulps of the float64 result. The elements
beyond 2 ulps are outputs close to zero, where the weighted V values cancel and the rounding
error of the FP32 sums exceeds 2 ulps of the small result.
