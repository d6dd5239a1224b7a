Time base
=========

Every cycle of ``clk`` carries one beam sample, so time inside the block is counted in cycles of 1/327.68 MHz. The frame-start strobe marks cycle 0 of a frame, and the beam sample present at the input port in the strobe's cycle has sample index 0. Sample indices below are always counted from the latest frame start at the beam port, whatever the pipeline latency of the unit that uses them.

Frame structure
---------------

A frame holds ``N_TS`` time slots (1 to 32) of ``L_TS`` units each, and a unit is 320 cycles, one symbol at 1.024 Msymbol/s. The channelizer produces one tick every 40 cycles, so a unit is 8 ticks and a frame is ``8 * N_TS * L_TS`` ticks. ``L_TS`` is 10 bits wide and must be at least 19 units, the minimum that the plan description derives from the issue offset and the filter latencies.

.. list-table:: Symbol grids
   :header-rows: 1

   * - Rate code
     - Symbol rate
     - Symbol period
     - Ticks per symbol
     - Symbols per time slot
   * - 0
     - 4.096 Msymbol/s
     - 80 cycles
     - 2
     - ``4 * L_TS``
   * - 1
     - 2.048 Msymbol/s
     - 160 cycles
     - 4
     - ``2 * L_TS``
   * - 2
     - 1.024 Msymbol/s
     - 320 cycles
     - 8
     - ``L_TS``

Rate code 3 is reserved. Every rate's symbol grid starts again at tick 0 of every frame, and so does the polyphase shift state, because a frame is a whole number of units.

Ticks and tags
--------------

Tick ``n`` of a frame (``n`` counted from 0 at frame start) is taken when the beam sample with index ``m_n = 40 n + 31`` has arrived. That sample is the newest one in the tick's filter window. Each tick carries a tag of 26 bits, the frame number modulo 256 in bits 25 to 18 and ``n`` in bits 17 to 0, together with the saturation mark of `Beam input`. The frame number increments at every frame start, including a start caused by a re-lock.

Frame length
------------

The length of frame ``f`` in ticks is ``F_f = 8 * N_TS * L_TS`` with the settings that the frame runs with. It is fixed when the frame starts, and a frame cut short by a re-lock keeps the length of its settings. Frames can differ in length only where a commit changes ``N_TS`` or ``L_TS`` (see the plan description, Time base).

Every unit that moves a tag by a number of ticks, or measures the distance between two tags, crosses a frame edge with the length of the frame before that edge. Moving tick ``n`` of frame ``f`` by ``d`` ticks gives:

.. list-table:: Tag arithmetic across a frame edge
   :header-rows: 1

   * - Condition
     - Result
   * - ``0 <= n + d < F_f``
     - Tick ``n + d`` of frame ``f``
   * - ``n + d < 0``
     - Tick ``n + d + F_(f-1)`` of frame ``(f - 1) mod 256``
   * - ``n + d >= F_f``
     - Tick ``n + d - F_f`` of frame ``(f + 1) mod 256``

Every tag and time in the block lies at most one frame edge away from the tag it is derived from. The distance from tick ``b`` of frame ``f`` to tick ``t`` of frame ``f + 1`` is therefore ``t - b + F_f``, and to tick ``t`` of frame ``f - 1`` it is ``t - b - F_(f-1)``. So a tag keeps the length of the frame it belongs to, also when the frame after it is longer or shorter.

Chain delay and symbol epoch
----------------------------

The prototype filter delays the signal by 511.5 beam samples. The tick taken at ``m_n`` therefore represents the input instant ``40 n + 31 - 511.5 = 40 (n - 12) - 0.5``. The halfband filters and the matched filter add a whole number of ticks for every rate, so every rate's chain delay is a whole number of ticks ``D_r`` plus a common remainder of -0.5 cycle.

.. list-table:: Chain delay in whole ticks
   :header-rows: 1

   * - Rate code
     - Filters after the FFT
     - ``D_r``
   * - 0
     - RRC
     - ``12 + 2 S``
   * - 1
     - HB1, RRC
     - ``12 + (2 K1 - 1) + 4 S``
   * - 2
     - HB1, HB2, RRC
     - ``12 + (2 K1 - 1) + 2 (2 K2 - 1) + 8 S``

``K1`` and ``K2`` are the halfband sizes (``4 K - 1`` taps) and ``S`` the matched filter's half span in symbols. The filter design sets ``K1 = 5``, ``K2 = 4`` and ``S = 8``, so ``D_r`` is 28, 53 and 99 ticks for rate codes 0, 1 and 2. Post subtracts ``D_r`` from the tag of every matched-filter output, so an output's corrected tag names the tick whose input instant it represents.

The on-board symbol epoch is -0.5 cycle. A terminal is perfectly timed when symbol ``j`` of a burst that starts at tick ``b`` of the frame has its pulse centre at beam sample index ``40 b + j T - 0.5``, where ``T`` is the symbol period in cycles. The on-time sample of that symbol is the matched-filter output whose corrected tag equals ``b + j T / 40``. A terminal's timing error is the offset of its pulse centres from these instants, in symbols.

Frame-start strobe
------------------

The strobe is expected exactly one frame length after the previous frame start. A strobe in that cycle is on time. If the expected cycle passes without a strobe, the missing strobe is counted and the counters run on as if it had come. A strobe in any other cycle cuts the current frame and starts a new frame, with a new frame number, in that cycle. This is a re-lock, and it is counted as early if the previous expected strobe came and as late if it was missing. A re-lock that comes before the first expected strobe cycle after an earlier re-lock is counted as early.

The re-lock rules of this page and of the plan and monitor descriptions hold while every erasure run stays less than 240 frames behind the frame in progress (a run takes ``R + 7 E`` cycles for the entries of a frame, plan description, section Re-lock), and while fewer than 240 frame starts come from any strobe that re-locks to the 2,048th cycle after the first tick taken after that strobe. Strobes less than 32 cycles apart take no tick, so a train of them counts whole. The margin below 255 covers the frame starts that can come while a synchronization beat is on its way to ``bmcd_rpt``, which must take it less than 255 frame starts after its frame started (monitor description, section Reports). Beyond either bound, the records and timing reports of the frames from the first one that the early strobes cut to the one in which ``ERASING`` in ``PLAN_STATUS`` clears are free, and their beats can be counted in ``RPT_LATE`` or ``RPT_LOST``. Every frame that starts after ``ERASING`` has cleared gets its records, and every correction period that opens after that gets its reports, as usual.

A tick of the cut frame whose sample ``m_n`` arrives in the strobe's cycle is not taken. The FFT needs its ticks at least 40 cycles apart, so tick 0 of the new frame is not taken either when the strobe comes within 8 cycles after the previous tick. Its tag never appears, and post processes its position as absent. The first strobe after reset starts frame 0 and is neither counted nor treated as a re-lock. Until it arrives no tick is taken and no burst is planned.
