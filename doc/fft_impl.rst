Input and FFT implementation
============================

This note describes how ``bmcd_in`` and ``bmcd_fft`` implement the arithmetic of the channelizer page. The arithmetic itself is defined there and is not repeated here. You need this note when you connect the units, when you check their timing against the stream definitions, or when you change the pipelines.

FFT pipeline
------------

``bmcd_fft`` is a two-parallel radix-2^2 feedforward pipeline. Each of the six butterflies of the algorithm is one radix-2 butterfly placed across the two paths (``a`` and ``b``). Between butterflies a commutator of two delay banks and a swap brings the next pair of operands onto the two paths at the same time. The first butterfly needs no commutator, because each input cycle already holds ``u[t]`` and ``u[t + 32]``. Two twiddle rotators, one after each of the first two radix-2^2 stages, apply the twiddles on both paths.

.. list-table:: Pipeline blocks in data order
   :header-rows: 1

   * - Block
     - Commutator delay
     - Cycles
     - Operation
   * - ``stage0_bf1``
     - none
     - 1
     - Butterfly I of stage 0
   * - ``stage0_bf2``
     - 16
     - 17
     - Butterfly II of stage 0, ``-j`` on path ``b`` when count bit 4 is set
   * - ``stage0_rot``
     - none
     - 2
     - Twiddles of stage 0
   * - ``stage1_bf1``
     - 8
     - 9
     - Butterfly I of stage 1
   * - ``stage1_bf2``
     - 4
     - 5
     - Butterfly II of stage 1, ``-j`` on path ``b`` when count bit 2 is set
   * - ``stage1_rot``
     - none
     - 2
     - Twiddles of stage 1
   * - ``stage2_bf1``
     - 2
     - 3
     - Butterfly I of stage 2
   * - ``stage2_bf2``
     - 1
     - 2
     - Butterfly II of stage 2, ``-j`` on path ``b`` when count bit 0 is set

Every block holds a tick for 32 consecutive cycles and counts them from 0 to 31. A commutator of delay ``2^m`` exchanges the path with bit ``m`` of that count, so after it the operands that differ in the butterfly's position bit sit on paths ``a`` (upper operand) and ``b`` (lower operand). The twiddle exponents follow from the same mapping. In stage 0, with ``i`` the count bits 3 to 0 and ``k1`` the count bit 4, path ``a`` uses ``W64^(i k1)`` and path ``b`` uses ``W64^(i (k1 + 2))``. In stage 1, with ``i`` the count bits 1 to 0 and ``k1`` the count bit 2, the exponents are four times ``i k1`` and ``i (k1 + 2)``.

In output cycle ``w`` of a tick, path ``a`` holds point ``2 w`` and path ``b`` holds point ``2 w + 1``. The unit therefore sends bin ``bitreverse5(w)`` on ``m_bin_a`` and bin ``32 + bitreverse5(w)`` on ``m_bin_b``.

Timing at the ports
-------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - Latency from ``s_first`` to ``m_first``
     - 41 cycles
   * - Output of one tick
     - 32 consecutive cycles, ``m_first`` on the first
   * - ``m_tag``, ``m_saturated``, ``m_coef_error``
     - Constant over the 32 output cycles of a tick
   * - ``m_hold_a``, ``m_hold_b``
     - Set with a pair whose path held its point for an idle slot
   * - Minimum input spacing
     - 40 cycles from ``s_first`` to ``s_first``

An input tick is taken only from a cycle with ``s_valid`` and ``s_first``. Valid cycles that do not follow a first cycle (a tick cut by reset, for example) are ignored. Because the latency is longer than the minimum spacing, two ticks can be in flight, and their tag and marks alternate between two holding registers.

Arithmetic details
------------------

A butterfly output is formed in 20 bits as ``a + c + 1`` or ``a - c + 1``, shifted right by one and saturated to 18 bits. The ``-j`` factor of butterfly II is folded into the choice of operand and of add or subtract, so no negation is rounded. A rotator first registers the four 34-bit products of each path (one 18 by 16 multiply per register stage), then forms each part as a sum or difference of two products plus ``2^13``, shifts it right by 14 and saturates it to 18 bits. The twiddle for each path is looked up one cycle ahead and registered, so the table is not in the multiply path. A twiddle of exactly 1 (exponent 0) leaves the point unchanged, because ``rnd(x 2^14, 14)`` is ``x``. Such a point bypasses the multipliers in a register of its own, which gives the same bits as the multiply. This happens for 19 of the 64 points in stage 0 and 28 in stage 1.

The twiddle table ``rtl/fft/bmcd_fft_twiddle.v`` is generated. If you change it, edit ``rtl/fft/bmcd_fft_twiddle_gen.py`` and run it with ``python3``, then commit both files.

Delay banks and clock gating
----------------------------

The commutators with delays 16, 8 and 4 keep their two banks in ``bmcd_ram_1r1w`` flop arrays. A bank is written with the stage input and read one cycle ahead with the next output count. Each word is rewritten in the cycle it is used, after it has been read. The delays 2 and 1 use local flop words that are read directly, because a one-cycle delay needs the word written on the previous edge.

Every register bank of the datapath sits behind ``bmcd_clock_gate``. A stage bank is clocked only in the 32 cycles in which its block holds a tick, a delay word only when it is written, and a twiddle bank only when its twiddles change. In a rotator each path has its own product, bypass and twiddle banks. A point with a trivial twiddle clocks only the bypass bank of its path, holds the twiddle and product banks, and drives zero into the multipliers of its path, so they do not switch. With ticks 40 cycles apart, the stage banks are clocked in 80% of cycles, so they hold their value in the 8 idle cycles of every tick.

The inputs of each butterfly also hold in those cycles. Between output windows the count of a commutator block rests at 31 instead of wrapping to 0. With all its bits set, the swap keeps the lower operand on the delay bank, whose read register holds, and the read address stays on word 0, where the next window starts. The next tick starts to arrive while a block is still idle, in all 8 idle cycles for delays of 8 and 16 and in as many cycles as the delay for the shorter ones, and the butterfly adders no longer follow it. The result of a butterfly in an idle cycle is never registered, so the outputs are unchanged.

The last butterfly (``stage2_bf2``) also leaves out the bins of idle slots. In output cycle ``w`` its path ``a`` holds the bin of slot ``bitreverse5(w)`` and path ``b`` that of slot ``32 + bitreverse5(w)``, so each path decides alone. A path that holds drives zero into its adders and keeps its output bank, and the unit marks the pair on ``m_hold_a`` or ``m_hold_b``, registered with the data. ``m_data_a`` or ``m_data_b`` then repeats the path's previous point. The rule for ``slot_idle``, which ``bmcd_top`` connects from ``bmcd_csr``, is given in the slot processing description, section Idle slots in the front end. The unit takes the vector at the clock edge that starts an output tick, together with the tick marks. With ``slot_idle`` low nothing is held and every output is as before. The ``unit/fft`` runs ``idle_1`` and ``idle_2`` change ``slot_idle`` at random, both for whole vectors and for single slots inside a tick, check every hold mark against the rule and every bin that is not held against the model.

The tick marks (``s_tag``, ``s_saturated`` and ``s_coef_error``) are clocked into their two holding registers only in the first cycle of an input tick, and into ``m_tag``, ``m_saturated`` and ``m_coef_error`` only at the clock edge that starts an output tick. These gates also open while ``rst_n`` is low, so the marks and their pointers are cleared by reset as before. Valid flags and counts are on the free-running clock and are cleared by reset. Data banks are never reset, and their contents are meaningful only while the matching valid flag is set.

Input conditioning
------------------

``bmcd_in`` has a five-cycle pipeline from the beam port to ``m_data``.

.. list-table:: bmcd_in pipeline
   :header-rows: 1

   * - Stage
     - Operation
   * - Capture
     - Register the rails, replace a missing sample by zero, flag input saturation and gaps
   * - DC loop
     - Form ``e`` and update ``d`` in one cycle, shift the saturation window
   * - Level
     - ``rnd(e, 20)``, compare the window count with the threshold
   * - Gain
     - 16 by 16 multiply by the gain
   * - Output
     - ``rnd(v g, 14)``, clamp and register the outputs

The DC loop is a true first-order recursion, so its 35-bit subtract, shift and add are in one stage. The shift amount is a registered copy of ``cfg_dc_shift``, clamped to 18 to 20. ``tick_last`` and ``tick_tag`` pass with the samples, so ``m_tick_last`` is asserted with the conditioned sample of ``m_n``, 5 cycles after the beam port.

``m_valid`` rises with the first sample after the first cycle of ``s_beam_tvalid`` since reset and stays high until the next reset. Before that cycle nothing is counted, the DC estimate is held and ticks are not passed on. After it, a cycle without ``s_beam_tvalid`` is a zero sample and a beam gap.

The power window opens with the first output sample after reset. A ``cfg_power_restart`` pulse makes the sample on ``m_data`` in the same cycle, or the next one if ``m_valid`` is low, the first of a new window and latches the clamped ``cfg_power_window`` for that window. ``stat_power_update`` is asserted for one cycle, 4 cycles after the last sample of a window is on ``m_data``.

Measured results
----------------

The following results come from the designer smoke benches (``dv/smoke/in`` and ``dv/smoke/fft``) and from ``make synth-frontend``, which synthesizes each unit alone at the slow corner and takes its activity from the ``power/frontend`` bench (test ``full_load``, all 64 slots loaded).

.. list-table::
   :header-rows: 1

   * - Figure
     - bmcd_in
     - bmcd_fft
   * - Latency (cycles)
     - 5
     - 41
   * - Smoke runs, bit exact against the bench model
     - 5 runs, 110,000 samples
     - 4 runs, 2,198 ticks
   * - Stage banks clocked at 40-cycle tick spacing
     - every cycle
     - 79.7% of cycles
   * - Cell area, slow corner (um^2)
     - 994
     - 5,467
   * - Worst setup slack at 3,051 ps
     - +816 ps
     - +1,040 ps
   * - Total power at full load (mW)
     - 5.04
     - 36.06

Only the ports and the clock-gate pins are annotated from the simulation, and OpenSTA propagates the activity of every other net, so you should treat the power figures as estimates. They were taken before the butterfly inputs were held between windows and the tick marks were gated, and have not been taken again.

After those two changes, ``scripts/synth.sh rtl/bmcd_s.f bmcd_fft`` (slow corner, data pins timed) gives 41,924 cells and 5,457 um^2, against 42,013 cells and 5,467 um^2 before, with the same worst setup slack of +1,040 ps in ``stage1_rot``. Flops on the free-running clock went from 193 to 107.
