Polyphase filter implementation
===============================

``bmcd_pfb`` computes the 64 branch outputs of a tick on 32 complex-by-real multipliers. Each cycle it computes branches ``p`` and ``63 - p`` from one coefficient row, so a tick takes 32 row reads and 32 cycles of the 40 between ticks. The arithmetic is the one given in the channelizer document. This page describes how the unit stores the samples, orders the work and saves power.

Sample buffer
-------------

The buffer holds the newest samples in 17 banks of 64 words of 24 bits (``{y_q, y_i}``). Samples are counted from reset, and only cycles with ``s_valid`` count. Sample ``i`` is written to bank ``floor(i / 64) mod 17`` at word ``i mod 64``.

Tap ``k`` of branch ``b`` for a tick whose newest sample is ``M`` is sample ``M - b - 64 k``. The 16 taps of a branch therefore sit at the same word in 16 consecutive banks (modulo 17), and every bank has two read ports, one for branch ``p`` and one for branch ``63 - p``. The bank outputs are rotated onto the taps by the bank of tap 0.

Reads use one-hot selects. The address stage decodes the word address of each port into a 64-bit select and the bank of tap 0 into a 17-bit select. A bank returns the OR of its words, each ANDed with its select bit, and tap ``k`` takes the OR of the bank outputs, each ANDed with the bank select rotated by ``k``. Only the words and banks whose select bit changes then switch, whereas a binary mux tree switches at every level whenever the address moves.

A port reads only the banks that hold one of its unmasked taps. The word select of a bank is ANDed with a bank-used bit, which is set when the rotated bank select and the zero mask (see below) give that bank a tap. The bank that holds no tap of the branch, and during the first 1,024 samples after reset every bank whose tap is masked, sees an all-zero select. It reads zero and its read logic holds while the select moves from word to word.

Writes are registered per bank. Every bank has a write register that holds the sample and its word address. It is clocked through a clock gate of its bank only while that bank is being written. The word is written from that register in the next cycle. The ``bmcd_in`` output therefore drives 17 write registers and never the 1,088 words, and each write register drives the words of one bank. A tick first reads the banks in cycle ``L + 5`` (see below), and its newest sample is in its word from cycle ``L + 2``, so the delayed write needs no bypass.

The seventeenth bank is the margin for samples that arrive while a tick is read. A word is overwritten 1,088 samples after it was written, and the oldest tap of a tick lies 1,023 samples back, so a tick may be read until 64 samples after its tick point. The last read comes 35 samples after the tick point.

The buffer is not cleared at reset. A count of samples since reset, saturating at 1,024, is recorded with each tick, and taps with ``64 k + b`` at or above that count read as zero. This gives the zero history that the specification requires after reset. The mask is applied through the bank-used bits, so a masked tap enters the multipliers as zero and its products stay at zero. The count is clocked only while it grows.

Tick schedule
-------------

A tick is taken in the cycle ``L`` in which ``s_valid`` and ``s_tick_last`` are both high. Its tag, saturation mark, shift state, sample count and the buffer position of its newest sample are recorded in one of two tick records, which alternate from tick to tick. Each of the 32 steps ``c`` then passes the pipeline below.

.. list-table:: Pipeline of step c
   :header-rows: 1

   * - Cycle
     - Work
   * - ``L + 1 + c``
     - Row picked for step ``c``
   * - ``L + 2 + c``
     - Row request on ``coef_req`` and ``coef_branch``
   * - ``L + 4 + c``
     - Buffer words, bank rotation and zero mask formed
   * - ``L + 5 + c``
     - Row returned and registered, 32 taps read and registered
   * - ``L + 6 + c``
     - 16 products per branch and rail (12 x 16 bits)
   * - ``L + 7 + c``
     - Sums of four products
   * - ``L + 8 + c``
     - Branch totals (32 bits)
   * - ``L + 9 + c``
     - Rounded and saturated with ``BMCD_PFB_SHIFT``, written to the reorder buffer

Output cycle ``t`` of the tick reads the reorder buffer in cycle ``L + 37 + t`` and is presented in cycle ``L + 38 + t``. The latency from ``s_tick_last`` to ``m_first`` is therefore 38 cycles. The output waits for the last row of the tick, which returns in cycle ``L + 36``, because ``m_coef_error`` must hold the OR of the 32 row errors from the first output cycle on.

Row order
---------

Step ``c`` computes row ``p = (s_n + 8 + c) mod 32``, which serves branches ``p`` and ``63 - p``. The rows are therefore taken in ascending order, wrapping once, from a start that depends on the shift state. Neighbouring rows hold neighbouring prototype taps, which differ little, so the coefficient register and the multiplier inputs switch far less than with rows taken out of order.

Branch ``b`` goes to FFT input ``r = (s_n - b) mod 64``, which output cycle ``r mod 32`` reads. With this start row the rows of the last four steps feed output cycles 3 or later, and every point is written at least two cycles before it is read. Each tick reads all 32 rows exactly once.

Reorder buffer
--------------

The reorder buffer holds 2 banks of 64 words of 36 bits. A word is addressed by the FFT input index ``r = (s_n - b) mod 64`` of branch ``b``, and the bank alternates with the tick record. A tick writes its bank from ``L + 9`` to ``L + 40`` and reads it from ``L + 37`` to ``L + 68``, and the tick after next writes that bank no earlier than ``L + 73``, so the two banks never collide.

Tick spacing
------------

Tick points normally come 40 samples apart. A re-lock can bring the first tick of the new frame as close as 32 samples after the last tick of the old one. The unit accepts a tick point 32 or more samples after the previous one, and it drops a closer one. The time base never produces a closer one, and the bound checker flags it if it happens.

Because the latency is constant, output ticks keep the spacing of their tick points. After a re-lock two output ticks can follow each other with no idle cycle in between.

Power
-----

Every register bank is behind ``bmcd_clock_gate`` and is clocked only when it takes new data. In the 8 idle cycles of every 40 the whole datapath holds. The sequencer step and the output read cycle rest on their last value between ticks, so the row and index logic and the reorder read do not switch in those cycles either.

.. list-table:: Clocked flops
   :header-rows: 1

   * - Group
     - Flops
     - Clocked
   * - Sample buffer
     - 17 x 64 x 24
     - One word per sample
   * - Bank write registers
     - 17 x 30
     - One bank per sample
   * - Bank write marks
     - 17
     - When the bank being written changes, and reset
   * - Tick records
     - 2 x 52
     - Tick points only
   * - Sample count
     - 11
     - The first 1,024 samples after reset, and reset
   * - Read selects and masks, taps, row register
     - 194, 768, 256
     - Steps only (32 of 40 cycles)
   * - Products, sums of four, totals
     - 1,792, 480, 128
     - Steps only
   * - Reorder buffer
     - 2 x 64 x 36
     - One word per written point
   * - Output registers
     - 72 data, 28 marks
     - Output cycles for the data, the first output cycle for the marks

The 177 control flops that stay on the free-running clock are the step pipeline (valid bits, record bank, branch indices, steps and rows), the sequencer, the write pointer, the output control and the coefficient error marks. They were counted with Yosys after ``proc`` of the unit alone.

``make synth-frontend`` reports 35.1 mW for the unit at full load (test ``full_load`` of the ``power/frontend`` bench, slow corner), of which the sample buffer takes 17.7 mW, each branch 6.7 mW and the reorder buffer 3.6 mW. Only ports and clock-gate pins carry simulated activity, so treat these figures as estimates. They predate the bank-used selects, the gates of the tick records, marks, sample count and write marks, and the rests of the step and read cycle. ``bmcd_pfb`` has not been synthesized or measured since those changes.

Operand widths are the least the arithmetic allows. Products are 28 bits, sums of four are 30 bits and branch totals are 32 bits, and no overflow is possible at any of them.

Verification
------------

The smoke bench in ``dv/smoke/pfb`` drives random 12-bit samples and random symmetric prototypes through a model of the coefficient row port, with re-locks, row errors and a reset in mid-traffic. It computes ``v_p`` and the FFT input order directly from the channelizer document and compares every point, tag and mark. You run it with ``scripts/run_tests.sh smoke/pfb``.

.. list-table:: Bound checker properties
   :header-rows: 1

   * - Property
     - Meaning
   * - ``output_cycles_consecutive``, ``output_starts_with_first``
     - An output tick is exactly 32 consecutive valid cycles, the first with ``m_first``
   * - ``output_marks_constant``
     - Tag and marks do not change within an output tick
   * - ``row_returns_aligned``
     - The read stage is active exactly ``BMCD_COEF_LATENCY`` cycles after each row request
   * - ``rows_requested_once``, ``rows_complete``
     - A tick requests each of the 32 rows once
   * - ``tick_taken``
     - No tick point is dropped
   * - ``taps_not_overwritten``
     - No more than 64 samples arrive between a tick point and any read of that tick
   * - ``outputs_known``, ``controls_known``
     - No unknown value on valid outputs or on the handshake controls
