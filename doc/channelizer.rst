Channelizer
===========

The channelizer turns the beam, one complex sample per cycle, into 64 slots of 5.12 MHz at 8.192 Msample/s, two samples per 4.096 Msymbol/s symbol. It is made of three units in a row. ``bmcd_in`` conditions the samples, ``bmcd_pfb`` runs the 64-branch polyphase filter with 8/5 oversampling, and ``bmcd_fft`` turns the 64 branch outputs of every tick into 64 slots. The arithmetic below is exact, so the reference model reproduces every output bit.

In this page ``rnd(a, s)`` is ``(a + 2^(s-1)) >>> s`` with an arithmetic shift, which rounds half up, and ``satN(a)`` clamps ``a`` to ``[-2^(N-1), 2^(N-1) - 1]``. I and Q are processed alike and independently unless stated.

Beam input
----------

``bmcd_in`` takes the 10-bit ADC sample ``x`` of each rail and delivers the conditioned sample five cycles after it entered the beam port. The stream starts with the first cycle in which ``s_beam_tvalid`` is high after reset. Before that nothing is counted, the DC estimate is held and no tick is passed on. Afterwards a cycle with ``s_beam_tvalid`` low is taken as a zero sample and counted as a beam gap.

DC removal
  Each rail keeps a 34-bit signed estimate ``d`` in units of ``2^-24`` ADC steps. With ``X = x * 2^24`` the error is ``e = X - d`` (35 bits), and every cycle ``d`` becomes ``d + (e >>> k)``, where ``k`` is the DC shift register (18 to 20, other values clamped to that range). When DC removal is disabled, ``d`` is held at 0. Reset clears ``d``. The range of ``k`` follows from the loop bandwidth below.

Gain
  ``v = rnd(e, 20)`` keeps four fraction bits (16 bits signed). The gain ``g`` is 16 bits unsigned with 12 fraction bits, so 4096 is unity. The output is ``y = clamp(rnd(v * g, 14), -2047, 2047)``, a 12-bit sample. At unity gain an ADC sample ``x`` with no DC becomes ``4 x``.

Saturation flags
  An input sample is saturated when either rail is at -512 or 511. An output sample is saturated when either rail was clamped. Each kind is counted in a 32-bit counter that stops at its maximum. An input saturation or beam gap reaches its counter one cycle after the sample entered the beam port, and an output saturation five cycles after. A clear pulse in the same cycle as an event reaching the counter leaves the counter at 1. A read set up in cycle ``t + 2`` or later includes an input saturation or beam gap of a sample that entered the beam port in cycle ``t``, and one set up in ``t + 6`` or later includes its output saturation.

Tick mark
  A tick is marked saturated when more than ``SAT_THRESHOLD`` of the 40 beam samples with indices ``m_n - 39`` to ``m_n`` were saturated at the input. The mark travels with the tick's tag.

Power and peak
  Over a window of ``2^W`` output samples (``W`` from 8 to 20) the unit sums ``y_i^2 + y_q^2`` in a 44-bit accumulator and keeps the largest single ``y_i^2 + y_q^2``. At the end of each window the power register receives ``sum >> W`` and the peak register the largest value, and both start again. Windows run back to back from the first valid sample after reset. A restart pulse (written with ``W``) discards the running sums, and the new window opens with the output sample present on ``m_data`` in the pulse's cycle, or the next valid one. That sample entered the beam port five cycles before the pulse. The restart pulse is in cycle ``C + 1`` of a write to ``IN_POWER`` whose access cycle is ``C``, so the new window opens with the sample that entered the beam port in ``C - 4``.

The configuration inputs may change in any cycle. A new value applies to the samples that reach the stage using it from the next cycle on, so a change in traffic gives a short transient. Software changes the gain and DC settings while the beam is idle or accepts that transient.

DC loop bandwidth
-----------------

The DC loop is a first-order high-pass filter at the beam rate ``fs``. With ``a = 2^-k`` the estimate follows the input through ``H(z) = a z^-1 / (1 - (1 - a) z^-1)``, whose two-sided noise bandwidth is ``B = fs a / (2 - a)``. A carrier in slot 0 is centred on 0 Hz, so the loop takes away the part of its spectrum that lies inside ``B``. At the decisions this lowers the symbol gain by ``g`` and adds the low-pass parts of the neighbouring symbols as distortion of power ``p Es``. The raised-cosine spectrum is flat near 0 Hz, so both ``g`` and ``p`` are close to ``B / Rs``, which is ``160 * 2^-k`` for a 1.024 Msymbol/s carrier. The distortion acts as noise, and the loss of Es/N0 is

.. code-block:: text

   L = -20 log10(1 - g) + 10 log10(1 + p Es/N0)

The loss grows with Es/N0 and is largest for the narrowest carrier. It is taken at the highest operating point of the specification, DE-8PSK at a symbol error rate of 1e-2, where Es/N0 is 14.30 dB. ``L`` must stay below 0.1 dB for a slot-0 carrier of any rate.

.. list-table:: Loss of a slot-0 carrier at Es/N0 = 14.30 dB
   :header-rows: 1

   * - ``k``
     - ``B``
     - 4.096 Msymbol/s
     - 2.048 Msymbol/s
     - 1.024 Msymbol/s
   * - 12
     - 40 kHz
     - 1.093 dB
     - 1.989 dB
     - 3.420 dB
   * - 16
     - 2.5 kHz
     - 0.076 dB
     - 0.151 dB
     - 0.297 dB
   * - 17
     - 1.25 kHz
     - 0.038 dB
     - 0.076 dB
     - 0.151 dB
   * - 18
     - 625 Hz
     - 0.019 dB
     - 0.038 dB
     - 0.076 dB
   * - 19
     - 313 Hz
     - 0.010 dB
     - 0.019 dB
     - 0.038 dB
   * - 20
     - 156 Hz
     - 0.005 dB
     - 0.010 dB
     - 0.019 dB

The smallest shift that meets the limit is 18, so ``DC_SHIFT`` resets to 18, a write below 18 is refused and ``bmcd_in`` clamps its input to 18. The loop then has a time constant of ``2^k`` cycles (0.8 ms at 18, 3.2 ms at 20), which follows ADC offset drift but not faster changes. At Es/N0 = 18 dB a shift of 18 costs a 1.024 Msymbol/s carrier 0.17 dB. ``make fxp`` computes the table by numerical integration over the loop and raised-cosine responses (``channelizer.py``, ``dc_shift_least`` and ``dc_loop_cost_db``) and fails if the least shift under 0.1 dB is not the bottom of the range.

The estimate carries 24 fraction bits because the step ``e >>> k`` is floored. With a dithered input the estimate settles below the mean by ``2^(k-25)`` ADC steps, 1/32 of a step at ``k = 20``. With 14 fraction bits the residue at ``k = 18`` would be 8 ADC steps, a tone in slot 0 stronger than most carriers.

Polyphase filter
----------------

The prototype ``h[i]``, ``i`` from 0 to 1023, has 16-bit signed coefficients and is symmetric, ``h[i] = h[1023 - i]``. Software loads ``h[0]`` to ``h[511]``. Branch ``p`` (0 to 63) uses the 16 taps ``h[64 k + p]``, ``k`` from 0 to 15, so branch ``63 - p`` uses the same taps in reverse order.

For tick ``n`` the branch outputs are

.. code-block:: text

   acc_p  = sum over k = 0..15 of  h[64 k + p] * y[m_n - 64 k - p]      (32 bits)
   v_p[n] = sat18(rnd(acc_p, PFB_SHIFT))

with ``PFB_SHIFT`` as in the shared definitions. Samples that precede reset are taken as zero.

The circular shift is applied by ordering. The FFT input for tick ``n`` is

.. code-block:: text

   s_n  = (40 n + 31) mod 64
   u[r] = v_((s_n - r) mod 64)[n],   r = 0..63

``s_n`` takes eight values and repeats every 8 ticks. With this order the FFT output ``X[k]`` is the signal of slot ``k``, centred on ``k * 5.12`` MHz (slots 32 to 63 are the negative frequencies), mixed to baseband with the phase of the beam sample index. That is, ``X[k]`` equals the prototype filter applied to ``x[m] * exp(-j 2 pi k m / 64)`` at ``m = m_n``, up to the fixed scaling.

FFT
---

``bmcd_fft`` computes the 64-point DFT ``X[k] = sum u[r] exp(-j 2 pi k r / 64)`` scaled by 1/64, as a radix-2^2 decimation-in-frequency pipeline with 18-bit data. Rounding happens after every butterfly and every twiddle multiply, so the order of the operations below is part of the specification.

The 64 points pass three radix-2^2 stages, ``s = 0, 1, 2``. In stage ``s`` the points fall in blocks of ``N_s = 64 >> 2s`` consecutive positions, with ``h = N_s / 2`` and ``q = N_s / 4``. In each block:

1. Butterfly I pairs positions ``i`` and ``i + h`` for ``i < h``. The outputs are ``sat18(rnd(a + c, 1))`` at ``i`` and ``sat18(rnd(a - c, 1))`` at ``i + h``.
2. Butterfly II pairs positions ``j`` and ``j + q`` within each half of the block (``j`` from the half's start, ``j`` less than the start plus ``q``). In the second half the lower operand ``c`` is first multiplied by ``-j``, which maps ``(re, im)`` to ``(im, -re)`` without rounding. The outputs are rounded and saturated as in butterfly I.
3. After stages 0 and 1 only, the point at block offset ``k1 h + k2 q + i`` (``k1``, ``k2`` in 0 and 1, ``i < q``) is multiplied by the twiddle ``W = round(2^14 exp(-j 2 pi i (k1 + 2 k2) / N_s))``, whose parts are 16-bit integers rounded to nearest. The exact products are summed to ``re = a_re W_re - a_im W_im`` and ``im = a_re W_im + a_im W_re``, and each part becomes ``sat18(rnd(part, 14))``. A twiddle of exactly 1 (``i = 0`` or ``k1 = k2 = 0``) is still applied, so it has no effect.

After the last stage, bin ``k`` is at position ``bitreverse6(k)``. Points of one tick are presented two per cycle as described in the stream definitions, and the output order is free because every output point carries its bin number.
