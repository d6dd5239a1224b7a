Burst demodulator (build S)
===========================

``bmcd_vv`` demodulates the data bursts of synchronized terminals. It takes the on-time sample of every symbol from post, converts it to angle and magnitude, estimates the carrier phase of each symbol with a sliding-block Viterbi-and-Viterbi estimator, removes the phase ambiguity by unwrapping, decides the symbol, decodes it differentially and sends the derotated symbols to ``bmcd_soft``. It also estimates Es/N0 for every burst. The method follows the Viterbi-and-Viterbi phase estimator for preambleless bursts described in *Modulation and Synchronization Technique for MF-TDMA System*, section 3.

Every figure below is exact integer arithmetic. A reference model that follows this page reproduces every bit of the output stream. In the formulas ``>>`` is an arithmetic shift right (floor), ``mod`` returns a value in ``[0, m)``, and ``round(x)`` is ``floor(x + 0.5)``. No intermediate value overflows the widths used by the RTL.

Symbols and bursts
------------------

The unit reads both lanes of the post stream (see the stream definitions). Only beats with ``on_time`` asserted are used, and every on-time sample of a slot is one *symbol* of that slot, whether or not it belongs to a burst. A slot's symbols are numbered in arrival order. Samples that are not on time are ignored.

A burst is known only from its opening marker. A marker whose descriptor has type data and neither the plan-error, relock nor erase flag is held as the slot's *pending* burst. The burst starts at the first on-time sample of the slot whose tag equals the descriptor's frame number and start tick. That symbol is symbol ``s``, the differential reference, and the burst holds the ``len`` symbols ``s`` to ``e = s + len - 1``, with ``len`` from 1 to 256. From then on the burst is *open* until its close beat is made, which is when symbol ``e + L`` arrives (see `Fixed lag`_), or until it is aborted or cut short (see `Bursts cut short`_).

Every marker is sorted by its flags and type as in the table below. Erasures leave at once. Opening and abort markers are handled in stream order, after every symbol of the slot that arrived before them, so an abort never overtakes the burst it names.

.. list-table:: Markers
   :header-rows: 1

   * - Flags
     - Type
     - Action
   * - ``PLAN_ERROR``, with any other flags
     - Any
     - Erase beat at once with the marker's descriptor
   * - ``ERASE``, with or without ``RELOCK``
     - Data
     - Erase beat at once with the marker's descriptor
   * - ``ERASE``, with or without ``RELOCK``
     - Synchronization, acquisition, empty
     - Ignored
   * - ``RELOCK`` only
     - Data
     - Abort, see below
   * - None
     - Data
     - Opening marker, held as the pending burst
   * - ``RELOCK`` only, or none
     - Synchronization, acquisition, empty
     - Ignored

``COEF_ERROR`` plays no part in the sorting and is carried in the descriptor. The type field of a descriptor with ``PLAN_ERROR`` comes from an uncorrectable plan entry and cannot be trusted, which is why such markers are erased whatever their type. Synchronization and acquisition erasures are otherwise reported by the monitors. An erasure made at once leaves the slot's pending and open bursts alone.

An abort marker names a burst by its frame number and start tick. If the slot's pending burst has that frame and start tick, the pending burst is dropped. Otherwise, if the slot's newest burst is still open and has that frame and start tick, the open burst is dropped. It gets no further open, symbol or close beat, and its symbols still in the window no longer count as burst symbols. In both cases the unit sends one erase beat with the abort marker's descriptor. An abort that matches neither is ignored, because its burst has already closed or been cut.

Bursts that never start
-----------------------

A pending burst whose first on-time symbol never arrives, for example because a re-lock flush cut off its samples, is given up at the first of these events in its slot:

- An on-time sample arrives whose tag lies after the burst's frame number and start tick. The frame difference is taken modulo 256 and read as a signed 8-bit number, so a tag counts as later if the difference is 1 to 127, or if the frames are equal and its tick is larger. The sample is then processed as a symbol with no pending burst.
- An opening marker arrives. The new marker then becomes the pending burst.
- The slot has been silent for 16 units of the time base (see `Silent slots`_).

The unit then sends one erase beat with the pending burst's descriptor and the ``RELOCK`` flag added, so ``bmcd_soft`` gives it a header-only record with cause relock, and ``stat_missed`` counts it.

Bursts cut short
----------------

A re-lock flush can end a slot's samples in the middle of a burst without an abort marker for it. A burst that has started but has not yet taken all its ``len`` symbols is therefore cut at the first of these events in its slot:

- Its slot's pending burst starts.
- An on-time sample arrives whose tag lies after the tick of the burst's last symbol, ``start + (len - 1) T``, where ``T`` is 2, 4 or 8 ticks per symbol at rate code 0, 1 or 2. A tag counts as later by the rule of the previous section.
- The slot has been silent for 16 units of the time base (see `Silent slots`_).

A cut burst gets no further open, symbol or close beat, and its symbols still in the window no longer count as burst symbols, as after an abort. The unit sends one erase beat with the burst's descriptor and the ``RELOCK`` flag added, so ``bmcd_soft`` gives it a header-only record with cause relock. The cut is counted in ``stat_erased`` and not in ``stat_missed``. The sample that caused the cut is then taken as if the burst had ended, so it can start the pending burst or give it up. When one sample both cuts a burst and gives up the pending burst, the cut burst's erase beat comes first.

A burst that has taken all its ``len`` symbols and is only waiting for its ``L`` lag symbols is never cut. Its last decisions overlap the next burst's first symbols in normal operation (see `Fixed lag`_), and a silence token closes it when its slot falls silent.

Silent slots
------------

Every sample or marker of a slot, of any kind, restarts a count of ``unit_start`` pulses for that slot. When the count reaches 16 the unit places a silence token in the slot's stream. The token enters once the lane's input and symbol queue are idle, by the rule in `Beat timing`_, and tokens of one lane enter at least 64 cycles apart. It keeps its place in the stream like a sample, so it acts after everything the slot delivered before it. A token that is due but has not yet entered when a sample or marker of its slot arrives is dropped, because the slot is no longer silent, and the count restarts from that beat.

The token is processed as ``max(L, 1)`` on-time samples of the slot that belong to no burst. The first of them cuts a burst still short of its ``len`` symbols (see `Bursts cut short`_) and gives up the pending burst, in that order, and the following ones let every burst that waits only for its lag symbols make its remaining decisions and close. Because the window sums never reach past a burst's last symbol, these decisions and the Es/N0 code are exactly those that the missing lag symbols would have given, so such a burst gets its normal record. The token symbols count as symbols of the slot in the numbering of the following sections.

In normal operation a slot with a pending or open burst receives a block in every unit, so a token only finds bursts to end when the slot's stream has stopped: after a re-lock flush, after the end of its enable interval, or when it is forced off. A slot that simply falls idle after its last burst gets one token, which changes nothing. The count runs on the time base alone, so every burst of a silent slot gets its record within 17 units (5,440 cycles) of the slot's last sample or marker, plus 64 cycles for every other token of the lane due at the same time.

A token is dropped when the lane cannot take it from its due cycle until the next beat of its slot, by the entry rule in `Beat timing`_. This happens when the slot's stream resumes, or a marker of the slot arrives, while the lane is busy with the blocks of other slots. A dropped token has no effect at all. It adds no symbols to the slot's numbering, takes no work cycles and makes no beat, and the slot's next token is due 16 units after the slot's last beat. The bursts that it would have ended are left to the slot's later beats:

.. list-table:: Bursts left by a dropped token
   :header-rows: 1

   * - Burst
     - Ended by
     - Record
   * - Pending
     - The next opening marker, or the first on-time sample after its start (see `Bursts that never start`_)
     - The same erase beat, counted in ``stat_missed`` as before
   * - Started, short of ``len`` symbols
     - The first on-time sample after its last symbol, or the start of the pending burst (see `Bursts cut short`_)
     - The same erase beat
   * - Started, waiting only for its lag symbols
     - The steps of the slot's next on-time samples (see `Fixed lag`_)
     - The same decisions, close beat and Es/N0 code, because the window sums stop at the burst's last symbol
   * - Any of these, when an abort marker that names it arrives first
     - The abort
     - One erase beat with the abort marker's descriptor, as for any abort. A burst that waited only for its lag symbols then gets a header-only record instead of its full record, and a pending burst is not counted in ``stat_missed``

A slot whose later beats are only markers that are erased at once or ignored keeps its bursts until its next token. Note that a slot's stream after a silence starts with a marker, because post sends no sample of a slot that it has stopped until the slot's next opening marker. An opening marker therefore gives up the pending burst before the next samples cut or close the older burst, which is the opposite order to the token's. The beats that the token would have made are made in the work cycles of these later beats instead, and they leave by the rules of `Beat timing`_ from there.

Polar conversion
----------------

The modulation of the burst sets ``M`` (4 for QPSK, 8 for 8PSK) and ``B = log2 M`` bits per symbol.

Every symbol ``j`` with I and Q of 16 bits is converted by the vectoring CORDIC ``cordic(I, Q)``:

.. code-block:: text

   if x0 < 0:  x = -x0, y = -y0, z = 32768
   else:       x =  x0, y =  y0, z = 0
   for i = 0 .. 13:
     if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), (z + T[i]) mod 65536
     else:       x, y, z = x - (y >> i), y + (x >> i), (z - T[i]) mod 65536
   return angle z (units of 2^-16 turn) and magnitude x

   T[0..13] = 8192 4836 2555 1297 651 326 163 81 41 20 10 5 3 1

``T[i]`` is ``round(65536 atan(2^-i) / (2 pi))``. The three updates of one iteration all use the values from before it. The magnitude carries the CORDIC gain of about 1.6468.

The symbol is kept as angle ``a_j = ((z + 8) >> 4) mod 4096`` (units of 2^-12 turn) and magnitude ``m_j = x >> 2`` (15 bits).

Phase estimate
--------------

The M-th power unit vector of symbol ``j`` is taken from a 256-entry table:

.. code-block:: text

   p_j = (((M a_j) mod 4096 + 8) >> 4) mod 256
   u_j = (UC[p_j], US[p_j])
   UC[i] = round(1023 cos(2 pi i / 256)),  US[i] = round(1023 sin(2 pi i / 256))

For symbol ``k`` of a burst that spans ``s`` to ``e`` the window sum is

.. code-block:: text

   (SX_k, SY_k) = sum of u_j over j = max(s, k - L) .. min(e, k + L)

where ``L`` is the half window, 0 to 16. Only the burst's own symbols enter the sum, and the window is truncated at both burst edges. ``SX`` and ``SY`` are exact integers of 17 bits.

The argument of the sum is ``A_k = angle of cordic(SX_k, SY_k)`` in units of 2^-16 turn, with the same CORDIC as above. A zero sum gives ``A_k = 0``.

Unwrapping
----------

The estimate of symbol ``k`` is ``A_k / M`` plus an unknown multiple of ``1/M`` turn. The unit picks the candidate nearest the previous symbol's estimate ``phi_(k-1)``. With ``w = 14`` for QPSK and ``w = 13`` for 8PSK:

.. code-block:: text

   prev  = 0 if k = s, else phi_(k-1)
   D     = ((A_k >> (16 - w)) - prev) mod 2^w
   d     = D - 2^w if D >= 2^(w-1), else D
   phi_k = (prev + d) mod 65536

The step ``d`` lies in ``[-2^(w-1), 2^(w-1))``, so an estimate exactly half an ambiguity step away from the previous one is taken on the negative side. The first symbol of a burst starts from ``prev = 0``.

Decision and differential decoding
----------------------------------

.. code-block:: text

   t_k = (a_k - (((phi_k + 8) >> 4) mod 4096)) mod 4096      derotated angle
   c_k = ((t_k M + 2048) >> 12) mod M                        hard decision
   n_k = (c_k - c_(k-1)) mod M,  for k > s                   differential symbol
   g_k = n_k xor (n_k >> 1)                                  Gray bits

Symbol ``c`` stands for the angle ``c / M`` turn. The first symbol of a burst gives ``c_s`` and no data. Symbol ``k > s`` carries the ``B`` bits of ``g_k``, bit ``B - 1`` first.

Derotated symbol
----------------

The derotated symbol is rebuilt from the magnitude with a 1,024-entry table:

.. code-block:: text

   q_k = ((t_k + 2) >> 2) mod 1024
   X_k = (m_k C[q_k] + 1024) >> 11
   Y_k = (m_k S[q_k] + 1024) >> 11
   C[i] = round(2047 cos(2 pi i / 1024)),  S[i] = round(2047 sin(2 pi i / 1024))

``X_k`` and ``Y_k`` are 16-bit signed values. ``bmcd_soft`` receives ``(X_k, Y_k)`` and ``(X_(k-1), Y_(k-1))`` for every data symbol.

The RTL holds ``UC`` and ``US``, and ``C`` for the first quarter turn, as constant tables generated from these formulas by ``dv/fxp/gen_vv_tables.py``. Run it with ``--check`` to confirm that the tables in ``rtl/vv`` and ``rtl/common`` match a fresh run.

Es/N0 estimate
--------------

Each symbol of the burst, the reference symbol included, is rotated onto its decision. For QPSK ``r = c_k`` and for 8PSK ``r = c_k >> 1`` quarter turns are removed first:

.. list-table::
   :header-rows: 1

   * - ``r``
     - ``(x, y)``
   * - 0
     - ``(X_k, Y_k)``
   * - 1
     - ``(Y_k, -X_k)``
   * - 2
     - ``(-X_k, -Y_k)``
   * - 3
     - ``(-Y_k, X_k)``

For QPSK, and for 8PSK with ``c_k`` even, ``(u_k, v_k) = (x, y)``. For 8PSK with ``c_k`` odd the remaining eighth turn is removed with ``u_k = (181 (x + y)) >> 8`` and ``v_k = (181 (y - x)) >> 8``.

Over the burst the unit forms ``SU = sum of u_k`` and ``SV = sum of v_k^2``, both over ``k = s .. e``, and ``N = len``. The Es/N0 code is

.. code-block:: text

   code = 0                           if SU <= 0
   code = 255                         else if SV = 0
   Q    = 2 lg(SU) - lg(N) - lg(SV) - 32
   code = min(255, max(0, 40 + ((771 Q) >> 11)))   otherwise

The function ``lg(x)`` for ``x >= 1`` is a logarithm in units of 1/32 octave. With ``P`` the position of the leading one of ``x`` (``P = floor(log2 x)``):

.. code-block:: text

   f     = (x >> (P - 5)) mod 32   if P >= 5
   f     = (x << (5 - P)) mod 32   if P < 5
   lg(x) = 32 P + F[f]
   F[0..31] = 0 1 3 4 5 7 8 9 10 11 13 14 15 16 17 18
              19 20 21 22 22 23 24 25 26 27 27 28 29 30 31 31

``F[f]`` is ``round(32 log2(1 + f / 32))``. The code estimates ``SU^2 / (2 N SV)`` in steps of 0.25 dB, with code 40 at 0 dB. Note that a carrier without signal still gives a finite code, because decisions follow the noise. For Gaussian noise alone the expected estimate is about 2.4 dB for QPSK and 8.7 dB for 8PSK. Set the no-signal threshold of ``bmcd_soft`` between this floor and the lowest wanted Es/N0.

The close beat also carries the number of the burst's symbols whose tick was marked saturated (0 to 256), and whether any of its on-time samples carried the coefficient-error mark.

Fixed lag
---------

The decision for symbol ``k`` needs symbols up to ``k + L``. The unit decides one symbol for every symbol it receives, at a lag of exactly ``L`` symbols, across burst boundaries and gaps alike. So the output rate always equals the input rate, and a burst's last ``L`` decisions are made while the following symbols of the slot arrive, whether they belong to the next burst or to no burst. Post keeps a slot enabled for at least ``L`` symbols after each burst. Until these symbols have arrived the burst stays open, and its record is late but not lost.

The cycle in which each decision leaves is given in `Beat timing`_.

After a re-lock flush the next burst of a slot can start before an earlier short burst has made its first decision, because the flush removes the earlier burst's lag symbols. Each burst still gets its own descriptor and its own window sums. The context holds the sum and descriptor of one such burst besides those of the arriving burst, which the 9-symbol spacing of starts always allows for ``L`` up to 16.

Output stream to soft
---------------------

The stream has two lanes, each carrying the slots of the matching input lane, with at most one beat per lane per cycle. There is no backpressure. The beats of one slot form the sequence open, ``len - 1`` symbol beats, close for every burst, in order of ``k``. Bursts of one slot never overlap in the stream. The order of beats of different slots is free.

An erase beat made at once from a marker is independent of that sequence and may arrive between any two beats. An erase beat from an abort, from a cut or from a pending burst given up keeps its place in the slot's sequence. It follows the beats of every decision made for symbols that arrived before the marker or sample that caused it, and precedes the rest. A burst dropped by an abort or a cut after its open beat therefore ends with that erase beat instead of a close, and a burst dropped before its first decision sends only the erase beat.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A beat is present
   * - ``kind``
     - 2
     - 0 symbol, 1 open, 2 close, 3 erase
   * - ``slot``
     - 6
     - Slot number
   * - ``modulation``
     - 2
     - Modulation of the burst, on every beat but erase
   * - ``current``
     - 32
     - ``{Y_k, X_k}``, on a symbol beat
   * - ``previous``
     - 32
     - ``{Y_(k-1), X_(k-1)}``, on a symbol beat
   * - ``decision``
     - 3
     - ``g_k``, the Gray bits of the differential symbol, on a symbol beat
   * - ``last``
     - 1
     - Symbol ``k = e``, on a symbol beat
   * - ``desc``
     - ``BMCD_DESC_W``
     - Descriptor of the burst, on open and erase beats
   * - ``esn0``
     - 8
     - Es/N0 code, on a close beat
   * - ``marked``
     - 9
     - Symbols of the burst with the saturation mark, on a close beat
   * - ``coef_error``
     - 1
     - A symbol of the burst carried the coefficient-error mark, on a close beat

Fields that a beat does not use are zero. ``bmcd_pre`` drives the same stream in build A.

Beat timing
-----------

Each lane follows the rules below to the cycle, and the two lanes never wait for each other. A beat is at the input in cycle ``c`` when ``s0_valid`` or ``s1_valid`` is high in that cycle, and a beat leaves in cycle ``t`` when ``m0_valid`` or ``m1_valid`` is high in that cycle.

Every on-time sample and every opening or abort marker becomes a token in the lane's symbol queue. Samples that are not on time and markers that are erased at once or ignored make no token, although they still restart the silence count of their slot. A token whose beat is at the input in cycle ``c`` is ready in cycle ``r = c + 18``, and a silence token that enters in cycle ``p`` is ready in cycle ``r = p + 17``.

The lane serves its tokens one at a time in order of ``r``. Each token first waits for a change of slot when its slot is not the one loaded, and then takes its work cycles. For token ``i``:

.. code-block:: text

   b_i = max(r_i, e_(i-1) + 1) + w_i       first work cycle
   e_i = b_i + n_i - 1                     last work cycle

   w_i = 0   same slot as token i - 1
   w_i = 5   another slot
   w_i = 4   first token after reset

For the first token after reset, ``e_(i-1) + 1`` is read as ``r_i``. A change of slot takes 5 cycles because the enable, write and address of the context RAM come from registers. It writes the old slot's context back and reads the new one. The work cycles ``n_i`` are:

.. list-table::
   :header-rows: 1

   * - Token
     - Work cycles
   * - Opening or abort marker
     - 1
   * - On-time sample
     - 1, plus 1 if it cuts a burst, plus 1 if it gives up the pending burst
   * - Silence token
     - ``max(L, 1)``, plus 1 if it cuts a burst, plus 1 if it gives up the pending burst

A cut comes first, then the give-up, then the steps. The last work cycle of a sample, and each of the last ``max(L, 1)`` work cycles of a silence token, is one step, which is one symbol of the slot. The step of slot symbol ``j`` makes the decision for symbol ``j - L`` if that symbol belongs to a burst that is still open. Every decision, and every erase beat that keeps its place in the slot's sequence (from a cut, a pending burst given up or a matching abort), is made in one work cycle ``f`` and can leave from cycle ``f + 30``. An erase beat made at once from a marker at the input in cycle ``c`` can leave from cycle ``c + 3``.

Each lane sends at most one beat per cycle. In every cycle it sends the first of these that exists:

#. The close beat of the burst whose last symbol beat, or whose open beat when ``len`` is 1, left in the previous cycle.
#. The oldest erase beat made at once that can leave.
#. The oldest decision or ordered erase beat that can leave. The first decision of a burst leaves as its open beat, and every later decision as a symbol beat.

A decision made by a sample that finds its slot loaded, the queue empty and the output free therefore leaves 48 cycles after the sample is at the input. At full load at 4.096 Msymbol/s a block of 8 samples brings 4 tokens, which take 9 cycles with the change of slot, and an opening marker adds one more. The wait therefore grows by one cycle with every block of a lane and falls again once the lane's blocks of the period have passed.

A silence token of a slot is due once 16 ``unit_start`` pulses have been counted since the slot's last beat. A beat at the input in cycle ``c`` restarts the count, and pulses from cycle ``c + 2`` on are counted, so the token is due from the cycle after the 16th of them. A slot that has had no beat since reset, or whose token has entered since its last beat, has no token due. A due token enters in the first cycle ``p`` in which all of the following hold:

- No beat of the lane was at the input in cycle ``p - 1``.
- Every token of the lane whose beat was at the input in cycle ``p - 17`` or earlier, and every silence token that entered in cycle ``p - 16`` or earlier, has had its last work cycle before cycle ``p``.
- No silence token of the lane entered in cycles ``p - 63`` to ``p - 1``.

When tokens of several slots are due, the lowest slot number enters first. A beat of the slot at the input in cycle ``c`` drops its token if the token has not entered by cycle ``c``.

Ports
-----

.. code-block:: text

   bmcd_vv
     input                   s0_valid, s1_valid       post lanes 0 and 1
     input                   s0_marker, s1_marker
     input  [5:0]            s0_slot, s1_slot
     input  [25:0]           s0_tag, s1_tag
     input  [1:0]            s0_rate, s1_rate
     input                   s0_on_time, s1_on_time
     input  [31:0]           s0_data, s1_data
     input                   s0_saturated, s1_saturated
     input                   s0_coef_error, s1_coef_error
     input  [BMCD_DESC_W-1:0] s0_desc, s1_desc
     input  [4:0]            cfg_half_window          L, values above 16 read as 16
     input                   unit_start               time-base unit start, one-cycle pulse
     input                   stat_clear_bursts        one-cycle clear pulses
     input                   stat_clear_erased
     input                   stat_clear_missed
     output [31:0]           stat_bursts
     output [31:0]           stat_erased
     output [31:0]           stat_missed
     output                  m0_valid, m1_valid       stream to soft, lanes 0 and 1
     output [1:0]            m0_kind, m1_kind
     output [5:0]            m0_slot, m1_slot
     output [1:0]            m0_modulation, m1_modulation
     output [31:0]           m0_current, m1_current
     output [31:0]           m0_previous, m1_previous
     output [2:0]            m0_decision, m1_decision
     output                  m0_last, m1_last
     output [BMCD_DESC_W-1:0] m0_desc, m1_desc
     output [7:0]            m0_esn0, m1_esn0
     output [8:0]            m0_marked, m1_marked
     output                  m0_coef_error, m1_coef_error

``s0_rate`` and ``s1_rate`` are not used, because the on-time flag already marks the symbols.

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Counts
   * - ``stat_bursts``
     - Data bursts started (first symbol received)
   * - ``stat_erased``
     - Erase beats sent, of every kind
   * - ``stat_missed``
     - Pending data bursts given up, by a silence token as well (see `Bursts that never start`_)

Counters are 32 bits, stop at their maximum, and a clear pulse in the same cycle as an increment leaves the counter at 1.

Limits
------

The design relies on the following, which the plan and post guarantee:

- Lane 0 carries only slots 0 to 31 and lane 1 only slots 32 to 63. The lane bit is a parameter (``LANE_BIT``, default 5).
- The on-time samples of one slot arrive in runs (the blocks of post). Two runs of the same slot are at least 64 cycles apart.
- A burst's marker arrives at least 8 symbols of the slot before its first symbol, so the starts of two data bursts in one slot are at least 9 symbols apart. Post sends every opening marker 8 symbols ahead and delivers the slot's samples in between, after a re-lock flush as well. In normal operation the starts are a time slot apart, at least 19 symbols.
- A slot with a pending or open burst receives a sample or marker at least once every 15 units of the time base, unless its stream has stopped.
- A marker's ``tag`` equals the frame number and start tick of its descriptor. The unit carries an opening or abort marker through its pipeline without those fields and rebuilds them from the tag.
- ``cfg_half_window`` changes only while no slot has a burst open, because the window length of a slot in progress would change under it.

Clock gating
------------

Every register bank of the unit sits behind the clock-gate wrapper, and its clock runs only in the cycles in which the bank can load. A lane that receives nothing from post clocks only the 33 control flops listed last, and its input bank once per unit start for the silence timers. The flop activity of the unit therefore follows the number of symbols, not the number of slots. The unit needs no slot enables for this, because post sends a lane nothing for an idle slot. Every bank whose flops are reset has reset in its clock enable, so a reset reaches it in every cycle. Flop counts are per lane unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Bank
     - Flops
     - Clock runs when
   * - Statistics counters (once in the unit)
     - 96
     - a burst starts, is given up or erased, or a counter is cleared
   * - Lane input register, silence timers and polar CORDIC
     - 2,236
     - a beat arrives from post, in the cycle after it, for a silence token or a unit start, and for the 15 cycles in which a token passes the CORDIC
   * - Symbol queue (32 tokens) and its head with both power vectors
     - 2,244
     - a token is pushed, popped or taken
   * - Context sequencer and the slot valid bits
     - 49
     - a token waits at the head of the symbol queue
   * - Active context (window, sums, descriptors, counts, leaving vector) and the decision token
     - 1,660
     - the context loads, or the head token belongs to the active slot
   * - Window context read register (in the RAM wrapper)
     - 1,475
     - the cycle after a context read
   * - Argument CORDIC
     - 1,492
     - a window sum enters, and for the 15 cycles in which it passes
   * - Wait stages 0 and 1, unwrap, decision
     - 54, 54, 208, 211
     - the stage takes a symbol
   * - Symbol rebuild (stages 4 and 5)
     - 459
     - a symbol is inside, and for the cycle after
   * - Rotation, error power, burst sums and context write
     - 326, 304, 411
     - the stage takes a symbol
   * - Burst context read register (in the RAM wrapper)
     - 132
     - the cycle after a context read
   * - Es/N0 code (stages 9 to 11)
     - 403
     - a symbol is inside, and for the cycle after
   * - Erase token delay line
     - 27
     - an erase token is inside
   * - Output queues (symbols, descriptors, erasures) and the beat fields
     - 3,111
     - a queue is pushed or a beat leaves
   * - Valid bits of the pipelines and RAM ports, forwarding flags, silence token spacing and the closing flag
     - 33
     - every cycle

Reset
-----

Reset clears every slot's context valid bit, so after reset every slot starts with an empty window and no pending or open burst. Bursts in progress at reset produce no further beats. The output lanes are idle from the cycle reset is asserted. A marker or sample in the first cycle after reset is accepted.

Verification
------------

The testbench in ``dv/smoke/vv`` drives both lanes with four slots each, eight samples and four symbols per slot in every 320-cycle block, and a free beat after each block for extra markers. It pulses ``unit_start`` in cycle 100 of every block, when the lanes are idle, so each silence token falls between two blocks. Its gaps never remove the 8 symbols ahead of a planned start. Each slot keeps one random rate, and its tags follow that rate's symbol grid. It keeps each slot's stream of symbols and markers in order and walks it as this page describes, which gives the expected open, symbol, close and ordered erase beats of every slot bit for bit. Erase beats made at once are compared as a set. The counters and the decision latency are checked as well. Run it with ``scripts/run_tests.sh smoke/vv``.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``half8``, ``half0``, ``half16_noisy``
     - Bursts of 1 to 80 symbols with ``L`` of 8, 0 and 16, one marker in 16 replaced by a plan-error erasure
   * - ``aborts``
     - Abort markers for the slot's newest burst (pending, open before its first decision, open after it, closed) or an unknown burst, and erasure and ignored markers of every type and flag combination
   * - ``give_up``
     - Bursts whose start tick is never on time, and opening markers that never start, so pending bursts are given up by a later sample and by a new marker
   * - ``relock_mix``, ``aborts_half0``
     - All of the above together, with ``L`` of 16 and 0
   * - ``cuts``, ``cuts_half0``
     - Slots whose samples stop for 1 to 40 symbols, some of them followed by a new frame number with ticks restarting from the gap, and opening markers whose start lies inside the slot's open burst, with ``L`` of 8 and 0
   * - ``cuts_mix``
     - Gaps and overlapping markers together with aborts, skipped starts, phantom and side markers, with ``L`` of 16
   * - ``quiet``, ``quiet_mix``
     - Opening markers that never start, after which the slot sends nothing for 24 blocks, so a silence token gives up the pending burst and closes the burst before it, with ``L`` of 16, and of 12 with skipped starts, aborts, gaps and early next starts. The bench checks that each such erase beat leaves within 17 units of the slot's last beat
   * - ``tails``, ``tails_mix``
     - Gaps from the end of a burst to 8 symbols before the next start, so a short burst is followed by the next one before its first decision, with ``L`` of 16, and of 12 together with everything above

