Filter design
=============

Four filters shape every slot. The 1,024-tap prototype of ``bmcd_pfb`` separates the slots, two halfband filters in ``bmcd_post`` bring a slot down to the rate of a slower carrier, and a root-raised-cosine filter matches the terminal's pulse. All of them are designed by the NumPy and SciPy model in ``dv/fxp``, which also holds a bit-exact copy of the channelizer arithmetic described in the channelizer document and measures the figures below.

You regenerate the coefficient files with ``python3 dv/fxp/gen_tables.py``. It writes two files, and ``make fxp`` fails when either differs from a fresh run.

.. list-table:: Generated files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tests/cases/coef/prototype_h0_511.hex``
     - ``h[0]`` to ``h[511]`` of the prototype, one 4-digit two's complement hex word per line, for loading through APB
   * - ``rtl/common/bmcd_filter_tables.vh``
     - tap counts, binary points, delays and the constant functions ``bmcd_hb1_coef``, ``bmcd_hb2_coef`` and ``bmcd_rrc_coef``

The include is placed inside a module body after ``bmcd_defs.vh``. Each function takes a tap index from 0 to the tap count minus 1 and returns a 16-bit signed coefficient. Indices outside the filter return 0.

Prototype
---------

The prototype is a Kaiser-window lowpass of 1,024 taps with its cutoff at 4.096 MHz, halfway through the transition band, and a window designed for 100 dB (beta 10.06). It passes a 4.096 Msymbol/s carrier with roll-off 0.25, which reaches 2.56 MHz, and it stops everything from 5.632 MHz on, because that band folds into the slot after decimation by 40.

The coefficients are scaled so that the largest, ``h[511] = h[512]``, is exactly 32767, and then rounded. This is the largest scale at which no coefficient overflows. The eight outermost taps at each end round to zero. The sum of all 1,024 coefficients is 1,311,012, and every branch sums to between 20,482 and 20,486, so the slot gain at the slot centre is 1,311,012 / 2^10 / 64 = 20.004. A complex tone whose rails reach 2047 therefore leaves the FFT with an amplitude of 40,949.

``BMCD_PFB_SHIFT`` is 10. It is the smallest shift at which no full-scale input can saturate a branch output. The branch with the largest sum of coefficient magnitudes (49,337) gives at most 2047 x 49,337 / 2^10 = 98,626 on a rail, which is 2.5 dB below the 18-bit limit. A shift of 9 saturates on full-scale tones and on a fully loaded beam.

.. list-table:: Prototype
   :header-rows: 1

   * - Property
     - Value
   * - Taps
     - 1,024, symmetric
   * - Passband
     - 0 to 2.56 MHz
   * - Stopband
     - 5.632 MHz to 163.84 MHz
   * - Coefficient format
     - 16-bit signed integers, largest 32767
   * - Coefficient sum
     - 1,311,012
   * - Group delay
     - 511.5 beam samples

Halfband filters
----------------

Both halfbands are equiripple designs of ``4 K - 1`` taps with every second tap zero and a centre tap of one half. Their passband edge is 0.15625 of the input rate, which is the band of the carrier they serve, and their stopband starts at the same distance below half the input rate. HB1 takes a slot from 8.192 to 4.096 Msample/s for 2.048 Msymbol/s carriers. HB2 follows it from 4.096 to 2.048 Msample/s for 1.024 Msymbol/s carriers.

A coefficient ``c`` stands for ``c / 2^15``. The coefficients are rounded one by one, so the sums are not exactly 32768.

.. list-table:: Halfband filters
   :header-rows: 1

   * - Property
     - HB1
     - HB2
   * - ``K``
     - 5
     - 4
   * - Taps
     - 19
     - 15
   * - Input rate
     - 8.192 Msample/s
     - 4.096 Msample/s
   * - Passband
     - 0 to 1.28 MHz
     - 0 to 0.64 MHz
   * - Stopband
     - 2.816 to 4.096 MHz
     - 1.408 to 2.048 MHz
   * - Binary point
     - 15
     - 15
   * - Coefficient sum
     - 32,784 (DC gain 1.0005)
     - 32,706 (DC gain 0.9981)
   * - Group delay
     - 9 input samples (9 ticks)
     - 7 input samples (14 ticks)

Matched filter
--------------

The matched filter is a root-raised-cosine pulse with roll-off 0.25, sampled at two samples per symbol over ``S = 8`` symbols on each side (33 taps), and tapered by a Kaiser window with beta 2. The window lowers the sidelobes that fall on the neighbouring slots, at the cost of a small mismatch with the terminal's pulse. After rounding, the centre tap is adjusted so that the coefficients sum to exactly 32768, a DC gain of 1 with binary point 15. The same coefficients serve all three rates, because the filter always runs at two samples per symbol. Its group delay is 16 samples at its own rate, which is 16, 32 or 64 ticks.

Chain delay
-----------

A tick taken at ``m_n = 40 n + 31`` represents the input instant ``40 (n - 12) - 0.5`` after the prototype. The later filters add whole ticks, so the delay from the beam input to the matched-filter output is ``D_r`` ticks plus the common remainder of -0.5 cycle.

.. list-table:: Chain delay
   :header-rows: 1

   * - Rate code
     - Symbol rate
     - Terms in ticks
     - ``D_r``
   * - 0
     - 4.096 Msymbol/s
     - 12 + 16
     - 28
   * - 1
     - 2.048 Msymbol/s
     - 12 + 9 + 32
     - 53
   * - 2
     - 1.024 Msymbol/s
     - 12 + 9 + 14 + 64
     - 99

Each decimating stage keeps the outputs that land on the rate's sample grid. With the delays above, HB1 keeps the outputs of odd ticks and HB2 those of ticks with ``n mod 4 = 3``. The on-time matched-filter outputs then fall on even ticks at rate code 0, on ticks with ``n mod 4 = 1`` at rate code 1 and on ticks with ``n mod 8 = 3`` at rate code 2. Time slots start on 8-tick unit boundaries, so these residues hold for every burst.

Figures and how they are measured
---------------------------------

``make fxp`` runs ``dv/fxp/channelizer.py --check``, which designs the filters, measures the figures below in about 10 seconds and fails when a limit is missed. The channelizer part of every run is bit exact (``bmcd_in`` at unity gain with DC removal off, ``bmcd_pfb`` and ``bmcd_fft``). The halfbands and the matched filter run in floating point with their 16-bit coefficients.

Adjacent-slot rejection
  A QPSK carrier at the rate under test is placed in slot 21, with its pulse centres on the symbol epoch. Its pulse is a root-raised-cosine with roll-off 0.25 over 32 symbols on each side, tapered by a Kaiser window with beta 8, so that the transmitted spectrum itself leaks nothing measurable. Two 4.096 Msymbol/s carriers of the same power occupy slots 20 and 22. Each carrier has an RMS of 2047 / 8 and is rounded to 12 bits. The desired carrier and the pair of neighbours pass through the chain in two separate runs. Slot 21 is filtered at the carrier's rate, and the on-time outputs (the ticks given in `Chain delay`_) are kept. The rejection is the mean power of these outputs in the desired run over their mean power in the neighbour run. The reported figure is the worst of the three rates.

Channelizer error
  Every slot carries a 4.096 Msymbol/s QPSK carrier with a random phase. The beam is scaled to 128 ADC steps RMS per rail, 12 dB below full scale, and rounded and clipped to 10 bits. The same ``bmcd_in`` output then passes through the bit-exact chain and through a floating-point chain with the unrounded prototype at the same scale, an exact ``2^-10`` scaling and an exact DFT divided by 64. The error is the mean of ``|X_fixed - X_float|^2`` over all 64 slots and 4,000 ticks, relative to the output power of a complex tone at the slot centre whose rails reach 2047 (``(2047 x 1,311,012 / 2^10 / 64)^2``).

Desired MER
  The on-time outputs of the desired run are compared with the sent symbols after a least-squares complex gain. This figure checks that ``D_r`` meets the symbols, because a delay one tick off drops it below 15 dB. It is limited by the windowed matched filter.

.. list-table:: Results of ``make fxp``
   :header-rows: 1

   * - Figure
     - Limit
     - Measured
   * - Adjacent-slot rejection, 4.096 Msymbol/s
     - at least 50 dB
     - 61.0 dB
   * - Adjacent-slot rejection, 2.048 Msymbol/s
     - at least 50 dB
     - 71.0 dB
   * - Adjacent-slot rejection, 1.024 Msymbol/s
     - at least 50 dB
     - 72.9 dB
   * - Channelizer error
     - at most -54 dB
     - -92.4 dB
   * - Desired MER, 4.096, 2.048 and 1.024 Msymbol/s
     - at least 35 dB
     - 44.7, 44.6 and 44.0 dB
   * - Branch output headroom for any full-scale input
     - at least 0 dB
     - 2.5 dB
   * - FFT output headroom for a full-scale tone
     - no saturation
     - 9.4 dB
   * - Prototype passband ripple and stopband
     - none
     - 0.0003 dB, -92.4 dB
   * - HB1 passband ripple and stopband
     - none
     - 0.009 dB, -65.6 dB
   * - HB2 passband ripple and stopband
     - none
     - 0.033 dB, -54.2 dB

The prototype's stopband is set by the 16-bit rounding, because the unrounded design reaches -103 dB. The rejection at 4.096 Msymbol/s is limited by the matched filter's sidelobes just beyond 2.56 MHz, where the neighbours' spectra begin, and not by the prototype.
