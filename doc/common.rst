Common blocks
=============

The modules in ``rtl/common`` are shared by every unit. Each has ``clk_i`` and
``rst_ni`` first and carries its own assertions.

Queues and arbiters
-------------------

``yr_fifo`` is a flop FIFO of any ``DEPTH`` from 1 up. ``push_ready_o`` depends
only on the fill level, so a full FIFO refuses a push even in a cycle that pops.
``count_o`` gives the number of entries held.

``yr_skid`` is a two-entry register slice. Both ``in_ready_o`` and
``out_valid_o`` come straight from flops, and it passes one transfer per cycle
while both sides are ready.

Both show ready while they are in reset, although nothing is stored. Place them
behind logic that shares their reset, or gate the ready where a port must refuse
transfers in reset.

``yr_arb_prio`` grants the lowest requesting index. ``yr_arb_rr`` grants the
first request at or after its pointer, and moves the pointer past the winner
only in a cycle where you assert ``accept_i``. A grant that is not taken
therefore keeps its turn. You must assert ``accept_i`` only while some request
is present.

``yr_rst_sync`` asserts its output at once when ``rst_ni`` falls and releases it
on the second rising clock edge after ``rst_ni`` rises. It is the only place
where a reset is synchronized.

RAM wrappers
------------

Every RAM in the design is a ``yr_ram_1p`` or a ``yr_ram_1r1w``.

.. list-table:: ``yr_ram_1p`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``req_i``
     - in
     - 1
     - access in this cycle
   * - ``write_i``
     - in
     - 1
     - write when set, read otherwise
   * - ``addr_i``
     - in
     - clog2(DEPTH)
     - word address, below ``DEPTH``
   * - ``wdata_i``
     - in
     - WIDTH
     - whole word to write
   * - ``rdata_o``
     - out
     - WIDTH
     - word of the last read

.. list-table:: ``yr_ram_1r1w`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``write_i``
     - in
     - 1
     - write in this cycle
   * - ``waddr_i``, ``wdata_i``
     - in
     - clog2(DEPTH), WIDTH
     - write address and whole word
   * - ``read_i``
     - in
     - 1
     - read in this cycle
   * - ``raddr_i``
     - in
     - clog2(DEPTH)
     - read address
   * - ``rdata_o``
     - out
     - WIDTH
     - word of the last read

Read data appears ``LATENCY`` cycles after the read (1 by default, or 2) and
holds until the next read returns its data. A write, or a cycle without a read,
leaves ``rdata_o`` as it was. There is no write mask, because the one-port ASAP7
macros have none, so you must write whole words. In ``yr_ram_1r1w`` a read and a
write of the same address in one cycle return the old word. The arrays have no
reset and their contents after reset are undefined, so a write presented while
``rst_ni`` is low still lands.

An array of at most 4,096 bits is built from flops. A larger one is tiled onto
macros of one type, in columns that cover ``WIDTH`` and rows that cover
``DEPTH``. The upper address bits select the row, unused data bits of the last
column are tied low, and a register that holds the row of the last read drives
the output multiplexer.

Set ``LATENCY`` to 2 when the row multiplexer is deep or its rows are placed far
apart. The extra register sits after the multiplexer. At the slow corner,
synthesis estimated that a 65,536 x 16 array, when it was built from 128 rows
of ``fakeram_512x8``, meets the 2.222 ns clock at latency 1 with about 1.2 ns
to spare. That estimate is made before placement, so check the routed timing of
large arrays.

Macro choice
~~~~~~~~~~~~

``yr_ram_1p`` takes the macro type that needs the fewest macros, and among
those the one with the smallest total footprint, counting each macro's outline
from the PDK LEF plus a 2 um placement halo on every side. Deep arrays
therefore take ``fakeram7_2048x39`` even where most of its columns stay unused,
because several hundred small tiles would crowd the floorplan. It chooses among
these one-port macros:

``fakeram7_2048x39``, ``fakeram7_256x256``, ``fakeram7_64x256``,
``fakeram_256x128``, ``fakeram_256x64``, ``fakeram7_256x32``,
``fakeram7_128x64`` and ``fakeram_512x8``.

``yr_ram_1r1w`` chooses among ``fakeregfile_128x64``, ``fakeregfile_64x64`` and
``fakeregfile_32x46``, whose write mask is tied high. It takes the smallest
footprint first, and the fewest macros among equal footprints. The rule is coded in
``yr_ram_pkg``, and the table below shows what it gives for the sizes in the
design and in the unit test.

.. list-table:: Macro choice by size (depth x width)
   :header-rows: 1

   * - Wrapper
     - Size
     - Macro
     - Columns x rows
   * - 1p
     - 64 x 2,048
     - ``fakeram7_64x256``
     - 8 x 1
   * - 1p
     - 32 x 4,096 or 64 x 4,096
     - ``fakeram7_64x256``
     - 16 x 1
   * - 1p
     - 256 x 1,024
     - ``fakeram7_256x256``
     - 4 x 1
   * - 1p
     - 256 x 256
     - ``fakeram7_256x256``
     - 1 x 1
   * - 1p
     - 512 x 64
     - ``fakeram_256x64``
     - 1 x 2
   * - 1p
     - 1,024 x 64
     - ``fakeram7_2048x39``
     - 2 x 1
   * - 1p
     - 600 x 72
     - ``fakeram7_2048x39``
     - 2 x 1
   * - 1p
     - 2,048 x 16
     - ``fakeram7_2048x39``
     - 1 x 1
   * - 1p
     - 4,096 x 12
     - ``fakeram7_2048x39``
     - 1 x 2
   * - 1p
     - 65,536 x 16
     - ``fakeram7_2048x39``
     - 1 x 32
   * - 1r1w
     - 128 x 64
     - ``fakeregfile_128x64``
     - 1 x 1
   * - 1r1w
     - 200 x 70
     - ``fakeregfile_128x64``
     - 2 x 2
   * - 1r1w
     - 300 x 100
     - ``fakeregfile_128x64``
     - 2 x 3
   * - 1r1w
     - 64 x 128
     - ``fakeregfile_64x64``
     - 2 x 1

Macro models
~~~~~~~~~~~~

``rtl/macros`` holds simulation models of these macros with the module and pin
names of the PDK. They are listed in ``rtl/macros/yr_macros.f`` and are read
only by the simulators. Synthesis and the router take the macros as black boxes
from the PDK LEF and Liberty files. The models, and therefore the wrappers,
assume that a macro's output holds its value across writes and idle cycles and
that a register-file read of the address written on the same edge returns the
old word.

Tests
-----

The unit testbenches ``common_fifo``, ``common_skid``, ``common_arb``,
``common_ram`` and ``common_rst`` in ``dv/unit`` check these modules against
models in the testbench, with random traffic and a reset in mid-traffic.
``common_ram`` covers both wrappers in flops and tiled, at both latencies, and a
one-port array two macros deep (4,096 x 12), whose row select the other tiled
sizes no longer reach.
