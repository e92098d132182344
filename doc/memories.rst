Memories
========

Every RAM of the block is an instance of one of two wrappers in ``rtl/ram/``.
A wrapper builds a small array from flops and a large one from ASAP7 SRAM
macros, so the units never instantiate a macro themselves and the choice can
change without touching them.

Wrappers
--------

``rft_ram_1r1w`` has one write port and one read port. ``rft_ram_1rw`` has a
single port that reads or writes in a cycle. Both run on one clock and take the
parameters ``DEPTH``, ``WIDTH`` and ``FORCE_MACRO`` (default 0). Addresses are
``$clog2(DEPTH)`` bits wide.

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

.. list-table:: Ports of ``rft_ram_1rw``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``en``
     - in
     - 1
     - access at the clock edge
   * - ``we``
     - in
     - 1
     - with ``en``, write ``wdata`` to ``addr``; else read ``addr``
   * - ``addr``
     - in
     - ``$clog2(DEPTH)``
     - address
   * - ``wdata``
     - in
     - ``WIDTH``
     - write data
   * - ``rdata``
     - out
     - ``WIDTH``
     - read data, one cycle after a read

Behaviour
---------

A read returns its word in the cycle after the clock edge that samples
``rd_en`` (or ``en`` with ``we`` low). The read data then holds until the next
read. It does not change while the read enable is low, and in ``rft_ram_1rw``
it does not change in a write cycle either.

When ``rft_ram_1r1w`` reads the word that it writes in the same cycle, the read
returns the old word. The flop build and the macro models behave alike here, so
a unit may rely on it. For example, with ``mem[5] = A`` and a write of ``B`` to
address 5 in the cycle that reads address 5, ``rd_data`` shows ``A`` in the
next cycle, and a read of address 5 one cycle later returns ``B``.

The wrappers have no reset. The array and the read data hold no defined value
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

The wrapper tiles the array from one macro shape. It tries every shape of its
kind, tiles the array in width and, where the array is deeper than the macro,
in depth, and picks the shape whose tiles have the least total area (the first
in the table on a tie). Unused bits of the last column are written as zeros and
never read. With several rows of tiles the upper address bits select the row,
only the row that an access addresses is enabled, and a registered row number
selects the read data. The wrapper stops elaboration with an error for
``DEPTH`` below 2 and for a tiling of more than 32 macros.

.. list-table:: Macro shapes
   :header-rows: 1

   * - Wrapper
     - Macro
     - Words x bits
     - Area (um2)
   * - ``rft_ram_1r1w``
     - ``fakeregfile_128x64``
     - 128 x 64
     - 275.188
   * - ``rft_ram_1r1w``
     - ``fakeregfile_64x64``
     - 64 x 64
     - 229.324
   * - ``rft_ram_1r1w``
     - ``fakeregfile_32x46``
     - 32 x 46
     - 82.413
   * - ``rft_ram_1rw``
     - ``fakeram7_128x64``
     - 128 x 64
     - 343.985
   * - ``rft_ram_1rw``
     - ``fakeram7_2048x39``
     - 2048 x 39
     - 3353.857
   * - ``rft_ram_1rw``
     - ``fakeram7_256x256``
     - 256 x 256
     - 2751.883
   * - ``rft_ram_1rw``
     - ``fakeram7_256x32``
     - 256 x 32
     - 343.985
   * - ``rft_ram_1rw``
     - ``fakeram7_256x34``
     - 256 x 34
     - 365.484
   * - ``rft_ram_1rw``
     - ``fakeram7_64x21``
     - 64 x 21
     - 56.435
   * - ``rft_ram_1rw``
     - ``fakeram7_64x25``
     - 64 x 25
     - 67.185
   * - ``rft_ram_1rw``
     - ``fakeram7_64x256``
     - 64 x 256
     - 1517.411
   * - ``rft_ram_1rw``
     - ``fakeram7_64x28``
     - 64 x 28
     - 75.247
   * - ``rft_ram_1rw``
     - ``fakeram_256x128``
     - 256 x 128
     - 1375.941
   * - ``rft_ram_1rw``
     - ``fakeram_256x64``
     - 256 x 64
     - 687.971
   * - ``rft_ram_1rw``
     - ``fakeram_32x46``
     - 32 x 46
     - 61.810
   * - ``rft_ram_1rw``
     - ``fakeram_512x8``
     - 512 x 8
     - 171.993
   * - ``rft_ram_1rw``
     - ``fakeram_64x20``
     - 64 x 20
     - 53.748
   * - ``rft_ram_1rw``
     - ``fakeram_64x22``
     - 64 x 22
     - 59.122

The memories of the plan map as follows.

.. list-table:: Memories of one lane
   :header-rows: 1

   * - Memory
     - Wrapper and shape
     - Macros
   * - Survivor memory, four banks
     - ``rft_ram_1r1w``, 128 x 91 each
     - 8 x ``fakeregfile_128x64``
   * - Segment ring
     - ``rft_ram_1r1w``, 120 x 64
     - 1 x ``fakeregfile_128x64``
   * - Retiming buffer
     - ``rft_ram_1r1w``, 64 x 64, ``FORCE_MACRO = 1``
     - 1 x ``fakeregfile_64x64``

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
and the wrapper ties the clocks together and the mask high. The single-port
macros have ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and
``rd_out``. All enables are active high. The models are cycle models without
delays. An unknown enable or address corrupts the read data and every word it
could have written.

The Liberty views of all macros give the same timing, which is 218 ps from
the clock to the read data, 50 ps setup and 50 ps hold on every input, and a
minimum clock period of 157 ps. A read data path from a macro therefore leaves about
2.7 ns of the 3.0 ns cycle to the logic behind it.
