Memories
========

Every RAM of the block is an instance of the wrapper ``rft_ram_1r1w`` in
``rtl/ram/``. The wrapper builds a small array from flops and a large one from
ASAP7 register-file macros, so the units never instantiate a macro themselves
and the choice can change without touching them.

Wrapper
-------

``rft_ram_1r1w`` has one write port and one read port on one clock. It takes
the parameters ``DEPTH``, ``WIDTH`` and ``FORCE_MACRO`` (default 0). Addresses
are ``$clog2(DEPTH)`` bits wide.

.. list-table:: Ports of ``rft_ram_1r1w``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``wr_en``
     - in
     - 1
     - write ``wr_data`` to ``wr_addr`` at the clock edge
   * - ``wr_addr``
     - in
     - ``$clog2(DEPTH)``
     - write address
   * - ``wr_data``
     - in
     - ``WIDTH``
     - write data
   * - ``rd_en``
     - in
     - 1
     - read ``rd_addr`` at the clock edge
   * - ``rd_addr``
     - in
     - ``$clog2(DEPTH)``
     - read address
   * - ``rd_data``
     - out
     - ``WIDTH``
     - read data, one cycle after ``rd_en``

Behaviour
---------

A read returns its word in the cycle after the clock edge that samples
``rd_en``. The read data then holds until the next read, and it does not
change while ``rd_en`` is low.

When the wrapper reads the word that it writes in the same cycle, the read
returns the old word. The flop build and the macro models behave alike here, so
a unit may rely on it. For example, with ``mem[5] = A`` and a write of ``B`` to
address 5 in the cycle that reads address 5, ``rd_data`` shows ``A`` in the
next cycle, and a read of address 5 one cycle later returns ``B``.

The wrapper has no reset. The array and the read data hold no defined value
until they are written and read, in both builds, so a unit must not use
``rd_data`` before its first read, nor a word that it has not written. The
macro models in ``rtl/sim/`` show an unknown value in these cases in a
four-state simulation, which makes such a use visible in the tests.

An address at or above ``DEPTH`` is outside the array. It is not checked by
the wrapper, and reads of it return an undefined value.

Mapping rule
------------

An array of more than 4,096 bits (``DEPTH * WIDTH``), or any array with
``FORCE_MACRO = 1``, is built from macros. Every other array is built from
flops, with a read data register in front of the read mux. Arrays of exactly
4,096 bits stay in flops unless they set ``FORCE_MACRO``, which is why the
detector's retiming buffer does.

The wrapper tiles the array from one macro shape. It tries the three
register-file shapes, tiles the array in width and, where the array is deeper
than the macro, in depth, and picks the shape whose tiles have the least total
footprint (the first in the table on a tie). Unused bits of the last column are
written as zeros and never read. With several rows of tiles the upper address
bits select the row, only the row that an access addresses is enabled, and a
registered row number selects the read data. The wrapper stops elaboration
with an error for ``DEPTH`` below 2 and for a tiling of more than 32 macros.

The footprint of a macro is its outline grown by 2 um on every side, which is
the least keep-out that the layout leaves around a macro for its supply
straps and the cut rows. We count it because every macro costs that ring of
core area whatever its size, so a tiling of many small macros is dearer than
its macro area shows. The moments memory of the statistics engine (64 words
of 224 bits at four tracks) is the case where this decides. Ten
``fakeregfile_32x46`` in two rows have 824 um2 of macro area and 2,097 um2 of
footprint, while four ``fakeregfile_64x64`` in one row have 917 um2 and
1,582 um2, so the wrapper takes the four. The single row also needs no read
mux behind the macros, which would be the latest path of the layout build's
synthesis. Every other memory of the block gets the same shape as by macro
area alone.

.. list-table:: Macro shapes
   :header-rows: 1

   * - Macro
     - Words x bits
     - Outline (um)
     - Area (um2)
     - Footprint (um2)
   * - ``fakeregfile_128x64``
     - 128 x 64
     - 8.36 x 33.6
     - 275.188
     - 464.736
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 8.36 x 28.0
     - 229.324
     - 395.520
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 6.08 x 16.8
     - 82.413
     - 209.664

The platform's single-port macros (``fakeram`` and ``fakeram7``) are not used.
Every memory of the block takes one write and one read in the same cycle (the
traceback, for example, reads a survivor bank in the cycle in which the ACS
writes it), and a single-port macro of the same size is larger anyway
(``fakeram7_128x64`` has 343.985 um2 against 275.188 um2).

The memories of one lane map as follows.

.. list-table:: Memories of one lane
   :header-rows: 1

   * - Memory
     - Array
     - Macros
   * - Survivor Δ, four banks
     - 128 x 64 each
     - 4 x ``fakeregfile_128x64``
   * - Survivor decisions, y and flags
     - 128 x 108
     - 2 x ``fakeregfile_128x64``
   * - Segment ring
     - 120 x 64
     - 1 x ``fakeregfile_128x64``
   * - Codeword delay
     - 128 x 64
     - 1 x ``fakeregfile_128x64``
   * - Retiming buffer
     - 64 x 64, ``FORCE_MACRO = 1``
     - 1 x ``fakeregfile_64x64``
   * - Moments
     - 64 x 224
     - 4 x ``fakeregfile_64x64``

A lane thus holds 13 macros, eight of 128 x 64 and five of 64 x 64. Their
placement in the layout is described in :doc:`flow`.

Macro models
------------

The macros have a Liberty view and a LEF view in the platform and no Verilog
of ours in the shipped build. ``rtl/sim/`` holds our own cycle models of all
18 macros, listed in ``rtl/sim.f``, which only simulation reads. Synthesis
reads the macros' Liberty views and keeps them as black boxes, and the
elaboration check reads the models as trusted black boxes.

Each model has the macro's module and pin names. The register files have
separate read and write clocks (``rclk``, ``wclk``), enables (``ren_in``,
``wen_in``), addresses and a write mask (``wmask_in``, a set bit is written),
and the wrapper ties the clocks together and the mask high. The models of the
single-port macros, which no build uses, have ``clk``, ``ce_in``, ``we_in``,
``addr_in``, ``wd_in`` and ``rd_out``. All enables are active high. The models are cycle models without
delays. An unknown enable or address corrupts the read data and every word it
could have written.

The Liberty views of all macros give the same timing, which is 218 ps from
the clock to the read data, 50 ps setup and 50 ps hold on every input, and a
minimum clock period of 157 ps. A read data path from a macro therefore leaves about
2.7 ns of the 3.0 ns cycle to the logic behind it.
