Known issues
============

Every unit testbench in ``make test`` passes, and every top-level case but one. The list below
holds that failing case, the missed or unmeasured targets, the features not built yet and the
weaknesses found by tests or by reading the design. Failing cases that do not fail CI are listed,
with their reasons, in ``dv/tests/known_issues.txt``.

Failing case
------------

* ``table_fault``: when the write-back of a table line fails, the line is lost, and a later FREE
  of that sequence walks the old table in memory. It then decrements pages that the sequence no
  longer references, which the allocator's count assertion reports. This corrupts page counts
  on an error path. The fix is to let FREE of a sequence with a table fault release the sequence
  and its slot without walking the table, leaving its pages charged, and to state that in the
  specification.

Features not built
------------------

* Spill and fill of job contexts are not built. A job of a fifth backlogged tenant waits until
  one of the four contexts is free, so a long job can delay other tenants' jobs without bound.
  The scheduler's spill ports and the save area are unused.
* For the same reason the fairness target (16 tenants at weights 1 to 4) and the start-latency
  target with all contexts busy have no test and no figure.

Targets not fully measured
--------------------------

* FORK of 32,768 tokens is measured at 20 to 60 cycles of memory latency only. At 500 cycles the
  reads of the table and the final write responses alone take about 1,000 cycles, so the
  1,500-cycle figure is open there.
* The read path alone reaches 85% of cycles with a read beat only when the memory returns the
  stream's bursts in order. With beats of all bursts interleaved it reaches 80% to 84%, and with
  whole bursts in random order 73% to 78%. The top-level case meets the target (87.2%) with the
  harness's memory model.

Synthesis
---------

Synthesis of the full-size design reaches 2.222 ns at the ASAP7 slow corner by the estimate of
the layout, as ``doc/results.rst`` records. These points remain.

* ``make synth`` needs about 9 GB of memory. On the shared machine two of its four full-size runs
  were stopped for lack of memory, one while it wrote the unit paths and one while mapping. Run it
  where 10 GB are free.
* ``make synth`` with its default settings stops before building anything, because the tag array
  of the block-table cache (``line_tag_q`` in ``yr_bt_cache_tags``, 256 lines of 20 bits, read
  four ways at once) holds 5,120 bits of flops outside the RAM wrappers, over the 4,096-bit
  limit that synthesis and the stock layout flow set on arrays built from flops. The figures were
  taken with ``make synth SYNTH_ARRAY_BITS=5120``, which lets only that array through, as no other array of flops is over 4,096 bits. The
  suggested fix is to keep the tags of each way in an array of its own (64 lines of 20 bits, 1,280
  bits each), which keeps the four-way read in one cycle. ``make synth-units`` fails on
  ``yr_seq_table`` for the same reason.
* The clock is met by an estimate of the layout that counts buffer trees on nets of high fan-out.
  Timed with ideal clocks and no such buffers, the netlist misses the clock in seven instances,
  by up to 1,388 ps. Layout has to confirm each of them:

  .. list-table::
     :header-rows: 1

     * - Instance
       - Slack (ps)
       - Start and end
       - Suggested change
     * - ``u_pv_array``
       - -1,388.5
       - ``u_out.wr_ptr_q[0]`` to ``u_out.rd_ptr_q[5]`` in ``yr_out_writer``, through two nets of
         some 40 loads each
       - copy the write pointer for the metadata writes, so that the planning compare reads a
         lightly loaded copy
     * - ``u_page_alloc``
       - -356.6
       - ``u_take.u_slot.out_q[0]`` to the chip enables of the free-list macros
       - not examined yet
     * - ``u_seq_table``
       - -276.9
       - ``u_ring_fe.cmd_q[289]`` to ``tenant_q[1176]``
       - not examined yet
     * - ``u_ring_fe``
       - -214.7
       - ``tenant_q[3]`` to ``format_bad_q``
       - none needed while the estimate keeps 86 ps
     * - ``u_qk_array``
       - -169.1
       - ``diff_s1_q[2]`` to ``sum_s2_q[27]`` of an adder in a ``g_token[3]`` tree
       - move the alignment shift of ``yr_fp32_add`` into its first stage, so that the second
         holds only the add
     * - ``u_softmax``
       - -110.4
       - the same adder stage in ``u_prob_sum``
       - as for ``u_qk_array``
     * - ``u_sched``
       - -81.0
       - ``u_issue.cur_q[2]`` to ``u_issue.credit_q[23]``, 36 cells
       - not examined

  None of these changes was made, because every path meets the clock by the estimate.
* The design holds 737 RAM macros, 512 of them ``fakeram_512x8`` in the page allocator's free
  lists and 164 ``fakeram7_64x256``. A floorplan for that many macros has not been tried, and a
  layout of the whole block will need one.
* ``yr_pv_array`` has not been synthesized alone. Its figures come from the full-size run only.

Weaknesses
----------

* If the cache refill read fails during the undo of an APPEND or the release of draft pages, the
  KV write unit cannot find that page and leaves it charged until reset.
* Two ring faults in the same cycle raise ``FAULT_COUNT`` by one.
* APPEND copies rows at about 43 cycles per token at 500 cycles of latency, because its copy
  buffer holds 256 beats.
* A score that overflows FP32 propagates infinity or NaN into the rows that see that token.
* The AXI4-Lite protection bits are not checked. Isolation of the doorbell pages relies on the
  interconnect.
* The tenant of a live job is marked live from the dispatch of its TREE, earlier than the
  models' rule (from its reservation), so pages it frees during job setup are deferred. This is
  safe and only holds pages longer.

Verification not done yet
-------------------------

* The 12 planted faults whose catching test is the top-level suite (front end, walk engine,
  completion unit, count-lane sharing) are not run in CI, and the table has no rows in the
  scheduler, KV write unit, block-table cache, page allocator or datapath, which landed after
  the draw.
* Design review cases without a covering test: DR-7, DR-12, DR-13, R2-4 and R2-5 (see the design
  review table).
* Line and branch coverage, formal proofs and layout have not been run on the whole design. The
  synthesized netlist has not been proved equal to the RTL, has not been simulated, and its hold
  times have not been checked, because synthesis does not time hold.
* The Murphi models were cut to 3 pages and a count limit of 2 to stay within five minutes, as
  the Protocol models document describes.
* ``make test`` takes longer than ten minutes, mostly the Verilator build of the whole design.
