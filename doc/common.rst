Shared RTL
==========

Every unit builds its memories, clock gates, error-correcting codes and
rounding from the same small set of modules in ``rtl/common``. The RAM
wrappers hide whether an array is built from flops or from ASAP7 fakeram
macros, and they gate the clock of whatever they contain, so you get the same
ports, latency and power behaviour at every size. All modules are plain
Verilog-2005 and include nothing but ``bmcd_ram_macros.vh`` or
``bmcd_secded.vh`` from the same folder.

Clock gate
----------

``bmcd_clock_gate`` is the only place where a latch is allowed. When
``BMCD_ASAP7_CELLS`` is defined it instantiates ``ICGx1_ASAP7_75t_R``.
Otherwise it is a latch that is transparent while ``clk`` is low, followed by
an AND gate, which is the behaviour of the cell.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Free-running clock
   * - ``enable``
     - in
     - Pass the next rising edge of ``clk``
   * - ``test_enable``
     - in
     - Pass every edge (tie low, there is no scan)
   * - ``gated_clk``
     - out
     - ``clk`` while the enable sampled at the last rising edge is high

``enable`` must meet setup to the rising edge of ``clk`` like any flop input.
It can change at any time while ``clk`` is high without a glitch on
``gated_clk``. Flops on ``gated_clk`` sample data launched from ``clk`` as if
they were on ``clk``, because both the cell and the model add no delay in
simulation and the cell is balanced in clock-tree synthesis.

One-port RAM
------------

``bmcd_ram_sp`` performs one read or one write per cycle.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``DEPTH``
     - 64
     - Words
   * - ``WIDTH``
     - 32
     - Bits per word
   * - ``OUTPUT_REG``
     - 1
     - Register the read data once more before it leaves the wrapper
   * - ``MACRO``
     - -1
     - Macro index from the table below, or -1 to let the wrapper choose
   * - ``ADDR_W``
     - ceil(log2 ``DEPTH``)
     - Address width, leave at the default

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Clock
   * - ``rst_n``
     - in
     - Synchronous reset, active low
   * - ``enable``
     - in
     - Access in this cycle
   * - ``write``
     - in
     - The access is a write (only sampled with ``enable``)
   * - ``address``
     - in
     - Word address, below ``DEPTH``
   * - ``write_data``
     - in
     - Data of a write
   * - ``read_data``
     - out
     - Data of the last access

An access in cycle *n* shows its data on ``read_data`` in cycle *n* + 1 with
``OUTPUT_REG`` = 0, and in cycle *n* + 2 with ``OUTPUT_REG`` = 1. The data
then stays until the next access replaces it. A write shows the written word
on ``read_data``. There is no write mask, so you must build partial writes as a read followed
by a write.

Reset clears only the wrapper's own control flops. Memory contents survive
it, and ``read_data`` is undefined from reset until the first access after it
has reached the output. You must not start an access while ``rst_n`` is low.

Arrays of up to 4,096 bits are flops. Each word has its own clock gate, opened
only by a write to that word, and the read register and output register have
a gate each. Larger arrays are tiles of one fakeram macro type, with as many
columns as the width needs (unused high bits are tied to zero) and as many
rows as the depth needs. Each row of tiles has a clock gate that opens only
for an access to that row, because a macro clock pin draws power on every
edge whether or not the macro is accessed.

One-read one-write RAM
----------------------

``bmcd_ram_1r1w`` has one read port and one write port, both usable in every
cycle. Its parameters are those of ``bmcd_ram_sp``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``read_enable``
     - in
     - Read in this cycle
   * - ``read_address``
     - in
     - Read address
   * - ``read_data``
     - out
     - Data of the last read
   * - ``write_enable``
     - in
     - Write in this cycle
   * - ``write_address``
     - in
     - Write address
   * - ``write_data``
     - in
     - Data of the write

Read latency and reset are as for ``bmcd_ram_sp``, counted from the read.
Writes never change ``read_data``. When a read and a write meet on one
address in the same cycle, the read returns the word as it was before the
write, and the write takes effect for later reads. Arrays of up to 4,096 bits
are flops, and larger ones are tiles of ``fakeregfile`` macros with separate
clock gates for the read and write port of each row.

Two-read register file
----------------------

``bmcd_regfile_2r1w`` is a small flop array with one write port and two
combinational read ports (``read_select_a``, ``read_data_a``,
``read_select_b``, ``read_data_b``). A read port takes a one-hot select of
``DEPTH`` bits and returns the OR of the selected words, so an all-zero select
reads zero. Each word has its own clock gate, opened only when that word is
written. A read in the cycle of a write to the same word returns the old word. It serves arrays that need two reads in one cycle
without a register stage, such as the polyphase sample banks, and it is never
mapped to a macro, so keep it under 4,096 bits.

Macro selection
---------------

The wrapper tries every macro of its type and keeps the cheapest tiling. The
cost of a tiling is the number of tiles times the macro footprint, with a
2 um placement halo, plus 200 um\ :sup:`2` per macro. The fixed part stands
for the clock pin and routing that every extra macro brings, and it keeps the
wrapper away from tiling a wide word out of many narrow macros. Ties go to the
lower index. Set ``MACRO`` to force a type.

.. list-table::
   :header-rows: 1

   * - Index
     - One-port macro
     - Index
     - Two-port macro
   * - 0
     - ``fakeram7_2048x39``
     - 0
     - ``fakeregfile_128x64``
   * - 1
     - ``fakeram7_256x256``
     - 1
     - ``fakeregfile_64x64``
   * - 2
     - ``fakeram7_256x34``
     - 2
     - ``fakeregfile_32x46``
   * - 3
     - ``fakeram7_256x32``
     -
     -
   * - 4
     - ``fakeram7_128x64``
     -
     -
   * - 5
     - ``fakeram7_64x256``
     -
     -
   * - 6
     - ``fakeram7_64x28``
     -
     -
   * - 7
     - ``fakeram7_64x25``
     -
     -
   * - 8
     - ``fakeram7_64x21``
     -
     -
   * - 9
     - ``fakeram_256x128``
     -
     -
   * - 10
     - ``fakeram_256x64``
     -
     -
   * - 11
     - ``fakeram_512x8``
     -
     -
   * - 12
     - ``fakeram_64x22``
     -
     -
   * - 13
     - ``fakeram_64x20``
     -
     -
   * - 14
     - ``fakeram_32x46``
     -
     -

Some sizes and the tiles they get:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Size
     - Tiles
   * - ``bmcd_ram_sp``
     - 2,048 x 39
     - 1 ``fakeram7_2048x39``
   * - ``bmcd_ram_sp``
     - 4,096 x 22
     - 2 ``fakeram7_2048x39`` (2 rows)
   * - ``bmcd_ram_sp``
     - 8,192 x 64
     - 8 ``fakeram7_2048x39`` (4 rows of 2)
   * - ``bmcd_ram_sp``
     - 1,024 x 32
     - 4 ``fakeram7_256x32`` (4 rows)
   * - ``bmcd_ram_sp``
     - 128 x 288
     - 5 ``fakeram7_128x64`` (1 row)
   * - ``bmcd_ram_sp``
     - 64 x 1,400
     - 6 ``fakeram7_64x256`` (1 row)
   * - ``bmcd_ram_sp``
     - 32 x 576
     - 13 ``fakeram_32x46`` (1 row)
   * - ``bmcd_ram_1r1w``
     - 256 x 100
     - 4 ``fakeregfile_128x64`` (2 rows of 2)

Macro simulation models
-----------------------

``rtl/macros`` holds a simulation model for every macro above, under the
macro's own name, built on ``bmcd_fakeram_model`` and
``bmcd_fakeregfile_model``. Leave these files out of synthesis and layout,
where the platform LEF and Liberty files supply the macros. ``scripts/elab.sh``
and ``scripts/synth.sh`` drop every file under ``rtl/macros`` from the file
list they are given.

A one-port macro acts on the rising edge of ``clk`` while ``ce_in`` is high. A
read drives the addressed word onto ``rd_out``, and a write stores ``wd_in``
and also drives it onto ``rd_out``. With ``ce_in`` low the edge is ignored and
``rd_out`` holds. A two-port macro reads on ``rclk`` with ``ren_in`` and
writes the bits selected by ``wmask_in`` on ``wclk`` with ``wen_in``. A read
and a write of one word on the same edge return the old word.

An unknown value on ``ce_in``, ``we_in`` or ``addr_in`` at an edge makes the
model print a warning and fill the whole array and ``rd_out`` with X, which is
what a real macro can do. Verilator has no X, so the check only acts in
four-state simulators such as Icarus.

SECDED
------

``bmcd_secded_enc`` and ``bmcd_secded_dec`` implement a Hsiao code. Both are
combinational, and the decoder must get a pipeline stage of its own.

.. list-table::
   :header-rows: 1

   * - ``DATA_W``
     - Check bits
     - Codeword
   * - 16
     - 6
     - 22
   * - 32
     - 7
     - 39
   * - 64
     - 8
     - 72

Store a codeword as ``{check, data}``, check bit 0 next to data bit
``DATA_W`` - 1. Check bit *j* is the XOR of the data bits listed for it below.
The decoder takes the same two fields and gives:

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``corrected_data``
     - ``data`` with the bit named by the syndrome flipped
   * - ``single_error``
     - The syndrome matches one data column or one check bit, and the error
       was corrected
   * - ``double_error``
     - The syndrome is non-zero and matches no column, so the word is
       uncorrectable and ``corrected_data`` must not be used

The column of data bit *i* is the *i*-th odd-weight value of the check width
with at least three bits set, listed by weight from 3 upwards and by value
within a weight. Check bits have the unit columns. The 16-bit and 32-bit
columns are therefore the first 16 and 32 of the 64-bit list. In hexadecimal,
data bit 0 first:

.. code-block:: text

   07 0b 0d 0e 13 15 16 19 1a 1c 23 25 26 29 2a 2c
   31 32 34 38 43 45 46 49 4a 4c 51 52 54 58 61 62
   64 68 70 83 85 86 89 8a 8c 91 92 94 98 a1 a2 a4
   a8 b0 c1 c2 c4 c8 d0 e0 1f 2f 37 3b 3d 3e 4f 57

Data bits of each check bit, 16-bit data:

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data bits
   * - 0
     - 0, 1, 2, 4, 5, 7, 10, 11, 13
   * - 1
     - 0, 1, 3, 4, 6, 8, 10, 12, 14
   * - 2
     - 0, 2, 3, 5, 6, 9, 11, 12, 15
   * - 3
     - 1, 2, 3, 7, 8, 9, 13, 14, 15
   * - 4
     - 4, 5, 6, 7, 8, 9
   * - 5
     - 10, 11, 12, 13, 14, 15

32-bit data:

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data bits
   * - 0
     - 0, 1, 2, 4, 5, 7, 10, 11, 13, 16, 20, 21, 23, 26, 30
   * - 1
     - 0, 1, 3, 4, 6, 8, 10, 12, 14, 17, 20, 22, 24, 27, 31
   * - 2
     - 0, 2, 3, 5, 6, 9, 11, 12, 15, 18, 21, 22, 25, 28
   * - 3
     - 1, 2, 3, 7, 8, 9, 13, 14, 15, 19, 23, 24, 25, 29
   * - 4
     - 4, 5, 6, 7, 8, 9, 16, 17, 18, 19, 26, 27, 28, 29
   * - 5
     - 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 30, 31
   * - 6
     - 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31

64-bit data:

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data bits
   * - 0
     - 0, 1, 2, 4, 5, 7, 10, 11, 13, 16, 20, 21, 23, 26, 30, 35, 36, 38, 41,
       45, 50, 56, 57, 58, 59, 60, 62, 63
   * - 1
     - 0, 1, 3, 4, 6, 8, 10, 12, 14, 17, 20, 22, 24, 27, 31, 35, 37, 39, 42,
       46, 51, 56, 57, 58, 59, 61, 62, 63
   * - 2
     - 0, 2, 3, 5, 6, 9, 11, 12, 15, 18, 21, 22, 25, 28, 32, 36, 37, 40, 43,
       47, 52, 56, 57, 58, 60, 61, 62, 63
   * - 3
     - 1, 2, 3, 7, 8, 9, 13, 14, 15, 19, 23, 24, 25, 29, 33, 38, 39, 40, 44,
       48, 53, 56, 57, 59, 60, 61, 62
   * - 4
     - 4, 5, 6, 7, 8, 9, 16, 17, 18, 19, 26, 27, 28, 29, 34, 41, 42, 43, 44,
       49, 54, 56, 58, 59, 60, 61, 63
   * - 5
     - 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 30, 31, 32, 33, 34, 45, 46,
       47, 48, 49, 55, 57, 58, 59, 60, 61
   * - 6
     - 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 50, 51,
       52, 53, 54, 55, 62, 63
   * - 7
     - 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51,
       52, 53, 54, 55

Note that an all-zero word encodes to all-zero check bits, so a cleared
memory reads back as valid zeros.

Rounding and saturation
-----------------------

``bmcd_round_shift`` computes (a + 2\ :sup:`SHIFT-1`) >>> ``SHIFT`` on the
signed input, which rounds halves towards plus infinity, and then saturates
the result to ``OUT_W`` bits. ``bmcd_saturate`` is the saturation stage on
its own. Both are combinational.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Description
   * - ``IN_W``
     - Signed input width
   * - ``SHIFT``
     - Bits dropped, 0 for saturation only (``bmcd_round_shift`` only)
   * - ``OUT_W``
     - Signed output width
   * - ``SYMMETRIC``
     - 0 saturates to [-2\ :sup:`OUT_W-1`, 2\ :sup:`OUT_W-1` - 1], 1 to
       [-(2\ :sup:`OUT_W-1` - 1), 2\ :sup:`OUT_W-1` - 1]

``saturated`` is high when the rounded value lay outside the range and was
replaced by its nearer end. The rounding adds one bit of width internally, so
the maximum input never wraps.

Elaboration and synthesis scripts
---------------------------------

``scripts/elab.sh FILELIST TOP`` reads the design with Yosys ``read_slang``
and fails with a message on any latch, combinational loop, undriven or
multiply driven net, or register initial value. It defines
``BMCD_ASAP7_CELLS``, so the clock gate is the ICG cell, and it reads the ICG
cell and all macros as blackboxes from their Liberty files. A latch reported
by it is therefore always a design error.

``scripts/synth.sh FILELIST TOP [ACTIVITY]`` synthesizes with the slow-corner
RVT libraries and keeps the hierarchy, then prints cells and area per module,
the worst setup slack against ``syn/constraints.sdc`` (3,051 ps) and the
power per submodule of the top. ``SYNTH_PARAMS`` passes parameters to the top
(for example ``-G DEPTH=2048``). Without an activity file, power uses a default
toggle rate of 0.1 per cycle on the inputs, and gated clocks then count as
free running. To see what gating saves, pass a VCD or SAIF with
``ACTIVITY_SCOPE`` set to the instance path of the top. OpenSTA reads activity
per unit of time, so the run that writes the file must use the real clock
period of 3,051 ps. The SDC holds the clock and separate minimum and maximum
delays on every other port. ``syn/config.mk`` holds the OpenROAD flow
settings for a unit.

Verification
------------

The testbench in ``dv/unit/common`` checks every module here against models
written from this page. Run it with ``scripts/run_tests.sh unit/common``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``secded``
     - Encoder against the column table above for 16, 32 and 64 bits. Every
       single-bit error position of 200 words per width is corrected and
       flagged, and 20,000 random double-bit errors per width are flagged
       uncorrectable.
   * - ``round``
     - Six parameter sets against a behavioural expression, at the range
       ends, rounding ties and saturation thresholds, exhaustively for inputs
       of up to 14 bits and on 20,000 random values otherwise.
   * - ``clock_gate``
     - 20,000 cycles with ``enable`` and ``test_enable`` changing at random
       times, also while ``clk`` is high. Every gated rise coincides with a
       clock rise that had the enable held, every gated fall with a clock
       fall, and no pulse is lost.
   * - ``ram``, ``ram_seed2``
     - Eight wrapper configurations (64 x 32 flops with and without the
       output register, 2,048 x 39, 128 x 288, 4,096 x 22, 32 x 16 two-port
       flops, 256 x 100 and 128 x 40 two-port macros) under 40,000 cycles of
       random traffic against an associative-array model, checking
       ``read_data`` in every cycle in which the model knows the word, with a
       reset in mid-traffic and an access
       in the first cycle after it. Two-port runs count read-during-write on
       one address and fail below 1%.
