Front-end verification
======================

The channelizer front end (``bmcd_in``, ``bmcd_pfb`` and ``bmcd_fft``) is checked against a transaction-level reference model in ``dv/model/bmcd_model_pkg.sv``. The model is written from the arithmetic in the channelizer page and reproduces every output bit. The later top-level model reuses the same classes.

Reference model
---------------

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``bmcd_in_model``
     - DC loop, gain, clamp, input and output saturation, tick mark over the last 40 beam samples
   * - ``bmcd_power_model``
     - Power and peak over ``2^W`` output samples, with ``W`` clamped to 8 to 20
   * - ``bmcd_pfb_model``
     - 1,024-sample history, branch outputs ``v_p`` from a row table and the FFT order ``u`` for a tick
   * - ``bmcd_fft_model``
     - Radix-2^2 stages with the specified rounding, saturation and twiddle order, output by bin
   * - ``bmcd_coef_rom``
     - Coefficient row port with ``BMCD_COEF_LATENCY`` cycles, fault spans that zero part of a row and assert ``coef_error``, loading from a hex file or a windowed sinc

The model is checked against floating point in ``dv/model/check``. The FFT is compared with a double-precision DFT, and the polyphase order with a direct filter-and-mix sum over the whole prototype.

Testbenches
-----------

Every bench has a generator, a driver, a monitor and a scoreboard as plain classes, drives and samples on the falling clock edge, and stops on a cycle watchdog. Output latency is not assumed. The scoreboards match outputs in order and check that the latency stays constant. Reset is applied for 4 cycles at the start, and traffic begins in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Check
     - Figure
   * - ``model/check``
     - Random FFT inputs at ``2^16``, tones in all 64 bins, rounding corners, random polyphase history
     - FFT within 4 LSB of the DFT (RMS at most 1.2 LSB), tones leak at most 4 LSB, polyphase order equals the direct sum
     - ``fft_model_max_error_lsb``, ``fft_model_rms_error_lsb``
   * - ``unit/in`` ``random_1``, ``random_2``, ``gain_1``, ``gain_2``, ``dc_1`` and ``dc_2``
     - Random ADC samples with -512 and 511, random gain up to 65535, constant DC with noise, random configuration with ``DC_SHIFT`` from 0 to 31 (16 to 22 in ``dc``)
     - Every output sample, tick flag, tag and mark bit for bit, shifts outside 18 to 20 clamped
     - ``in_clamped_samples``
   * - ``unit/in`` ``gaps``
     - One beam cycle in three without ``s_beam_tvalid``
     - Gaps enter as zero samples, gap counter
     -
   * - ``unit/in`` ``ticks_1`` and ``ticks_2``
     - Each 40-sample tick window holds ``SAT_THRESHOLD - 1``, ``SAT_THRESHOLD``, ``SAT_THRESHOLD + 1``, 0 or 40 saturated samples
     - Tick mark at both sides of the threshold
     - ``in_tick_marks``
   * - ``unit/in`` ``counters_1`` and ``counters_2``
     - Sparse events with a clear in a quiet span, then an event in every cycle with clear pulses
     - Counts after quiet spans, and a count of exactly 1 after a clear amid continuous events
     - ``in_*_clear_drops``
   * - ``unit/in`` ``power_1`` and ``power_2``
     - Windows of ``W`` from 8 to 10, restarts with ``W`` from 0 to 10
     - Power and peak of every window, first window from the end of reset
     - ``in_power_windows_compared``
   * - ``unit/in`` ``reset_1`` and ``reset_2``
     - Three resets in mid-traffic with a new configuration each time
     - DC estimate, counters and windows start again
     -
   * - ``unit/pfb`` ``random_1``, ``random_2``, ``scaled_1`` and ``scaled_2``
     - Random 12-bit samples, random full-range or scaled coefficients, every shift state
     - Every ``u[r]`` bit for bit, tag and saturation mark, latency at most 80
     - ``pfb_latency_cycles``, ``pfb_saturated_points``
   * - ``unit/pfb`` ``fullscale_1``, ``fullscale_2`` and ``mixed``
     - Samples at -2048, -2047 and 2047, alone or in bursts
     - As above, with ``sat18`` reached
     - ``pfb_saturated_points``
   * - ``unit/pfb`` ``restart_1``, ``restart_2`` and ``close_restart``
     - Tick field jumps to 0 with a new frame, 40 to 71 samples after the previous tick (32 to 71 in ``close_restart``)
     - As above across the jump
     - ``pfb_restarts``
   * - ``unit/pfb`` ``coef_error_1`` and ``coef_error_2``
     - Spans of about 20 ticks in which one row reads back with 4 or 16 coefficients zeroed and ``coef_error`` set
     - ``m_coef_error`` with the ticks that used the row, and their outputs with the zeroed taps
     - ``pfb_faulty_ticks``
   * - ``unit/pfb`` ``gaps``
     - Random samples with ``s_valid`` low in about 20% of cycles, in runs of 1 to 3 cycles and now and then 20 to 120
     - As ``random``, with only cycles with ``s_valid`` high taken as samples
     - ``pfb_gap_cycles``
   * - ``unit/pfb`` ``close_drop_1``, ``close_drop_2``, ``close_drop_gaps_1`` and ``close_drop_gaps_2``
     - Ticks 1 to 31 samples after the last tick taken, ticks exactly 31 or 32 cycles after it, also after a dropped tick, and ticks 33 to 71 samples apart. The ``close_drop_gaps`` runs add ``s_valid`` gaps in 15% or 30% of cycles, and a gap now and then stretches a tick that is close in samples to 32 cycles or more
     - No output for a tick whose ``s_tick_last`` came less than 32 cycles after that of the last tick taken, every other tick bit for bit. A run fails if it drove no dropped tick or no tick kept at exactly 32 cycles, and a ``close_drop_gaps`` run also fails if no tick fewer than 32 samples after the last tick taken was kept
     - ``pfb_dropped_ticks``, ``pfb_min_spacing_ticks``, ``pfb_sample_close_kept_ticks``
   * - ``unit/pfb`` ``reset_1``, ``reset_2`` and ``directed_start``
     - Three resets in mid-traffic, a late first ``s_valid`` and a directed first tick
     - Samples before reset taken as zero, no output before the first tick
     -
   * - ``unit/fft`` ``random_1``, ``random_2``, ``random_3`` and ``gaps``
     - Random 18-bit points, ticks 40 cycles apart or with random gaps
     - All 64 bins once per tick, bit for bit, tag and flags, constant latency
     - ``fft_latency_cycles``
   * - ``unit/fft`` ``tones``
     - Full-scale tones of amplitude ``2^17`` and ``2^17 - 1`` in every bin, two phases
     - As above
     -
   * - ``unit/fft`` ``corners_1`` and ``corners_2``
     - -2^17 and 2^17 - 1 patterns that meet the -j rotation and the twiddles
     - As above
     -
   * - ``unit/fft`` ``reset_1`` and ``reset_2``
     - Reset in mid-tick
     - No output of the broken tick, next tick from the first cycle after reset
     -
   * - ``unit/fft`` ``reset_tail_1``, ``reset_tail_2`` and ``reset_tail_3``
     - Reset of 1 to 6 cycles at a random pair of a tick. The rest of the tick follows with ``s_valid`` high and ``s_first`` low, either driven on through reset or held over it, and the next tick starts at its gap or in the cycle after the last tail beat
     - No output with the cut tick's tag or without ``m_first``, and the following ticks bit for bit at the same latency
     - ``fft_cut_ticks``, ``fft_tail_beats``
   * - ``unit/fft`` ``idle_1`` and ``idle_2``
     - ``slot_idle`` changed at random, for whole vectors and for single slots inside a tick
     - Every hold mark against the idle rule, every bin that is not held bit for bit
     -
   * - ``unit/frontend`` ``random_1`` and ``random_2``
     - Random beam through ``bmcd_in``, ``bmcd_pfb`` and ``bmcd_fft`` with the prototype file
     - Every bin of every tick bit for bit against the chained model
     -
   * - ``unit/frontend`` ``rejection_1`` and ``rejection_2``
     - RRC-shaped random QPSK at 4.096 Msymbol/s in slots 19, 20 and 21, then in slots 19 and 21 only after a reset
     - Both runs bit for bit, and slot 20 filtered by a floating-point RRC (roll-off 0.25, 2 samples per symbol)
     - ``adjacent_slot_rejection_db``, which must be at least 50

The rejection is the power of slot 20 with all three carriers, less the leakage, over the leakage with the neighbours alone. Both carriers and the receive filter are Kaiser-windowed RRC pulses over 24 symbols each side. The first 120 ticks of each run are left out. The bench loads ``dv/tests/cases/coef/prototype_h0_511.hex``. If the file is missing, it uses a Kaiser-windowed sinc with a 4.096 MHz cutoff and says so in its log.

Slot 0 at the top level
-----------------------

A carrier in slot 0 is centred on 0 Hz, where the DC loop of ``bmcd_in`` works, so its loss is measured through the whole block. The ``slot_zero`` test of ``top_s`` plans data bursts in slot 0 alone, at one rate per run, with QPSK and 8PSK in alternate time slots. ``N_TS`` is 4 and ``L_TS`` is 64, so the bursts are 256, 128 and 64 symbols long at rate codes 0, 1 and 2. While the beam is still silent the test writes ``IN_CFG`` with DC removal on and ``DC_SHIFT`` of 18, the reset value, and gives the model the same setting. The Es/N0 is 8.8 dB for QPSK and 14.1 dB for 8PSK, near a symbol error rate of 1e-2. Every record must match the model, and the loss against differentially encoded PSK theory must be at most 1.0 dB for QPSK and 1.5 dB for 8PSK.

The plusargs ``+slot``, ``+dc_enable`` and ``+dc_shift`` move the plan to another slot or change the loop, which separates the cost of the loop from the rest of the path.

.. list-table:: ``slot_zero`` runs, ``make test``, bench ``top_s``
   :header-rows: 1

   * - Test
     - Symbols per modulation
     - DE-QPSK loss
     - DE-8PSK loss
   * - ``slot_zero_rate0``
     - 2,550
     - -0.18 dB (25 errors)
     - 0.00 dB (31 errors)
   * - ``slot_zero_rate1``
     - 2,540
     - 0.45 dB (45 errors)
     - 0.46 dB (47 errors)
   * - ``slot_zero_rate2``
     - 2,520
     - 0.24 dB (37 errors)
     - 1.01 dB (73 errors)

Errors come in pairs through the differential decoding, so a run of about 2,500 symbols gives the loss to within a few tenths of a dB. Runs at rate code 2 with 1,260 symbols per modulation (``+test=slot_zero +rate=2 +cycles=800000`` with ``+dc_shift=18``, ``+dc_shift=20`` or ``+dc_enable=0``) compared the loop with no DC removal under the same noise. With seed 23 a shift of 18 gave 26 QPSK and 32 8PSK errors, a shift of 20 gave 29 and 32, and no DC removal 29 and 32. With seed 24 a shift of 18 gave 23 and 32 errors against 27 and 33 without DC removal. The loop's cost is therefore below what the test can resolve, as the 0.076 dB of the loop bandwidth calculation predicts. The same run as ``slot_zero_rate2`` with the plan in slot 5 (``+slot=5``) gave 24 QPSK and 60 8PSK errors (-0.21 and 0.76 dB), within the spread of these runs. The 8PSK loss at rate code 2 is thus not a slot-0 effect.

The ``ambiguity`` test of ``top_s`` places every data burst of a full load within 0.5 degree of an ambiguity boundary, QPSK at 12 dB and 8PSK at 18 dB. With ``DC_SHIFT`` at 18 it passes with at most 2 symbol errors in any burst of either modulation.

Running the tests
-----------------

Run a bench with the test script, giving your own build folder:

.. code-block:: text

   BUILD_DIR=build JOBS=2 scripts/run_tests.sh model/check unit/in unit/pfb unit/fft unit/frontend

Each run ends with ``TEST PASSED`` and prints its figures on ``MEASURE`` lines. A run takes a few seconds.

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - ``adjacent_slot_rejection_db``
     - 62.2 and 62.4 (two seeds)
   * - ``pfb_latency_cycles``
     - 38
   * - ``fft_latency_cycles``
     - 41
   * - ``fft_model_max_error_lsb``
     - 3.1 and 3.3

Coverage gaps
-------------

The 32-bit counters are never driven to their maximum, so saturation at ``2^32 - 1`` is not simulated. Power windows above ``W = 10`` are not run, and ``W`` above 20 is not clamped in any test. Configuration is changed only under reset, because the latency from a configuration port to the samples it affects is not specified.
