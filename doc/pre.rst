Burst demodulator (build A)
===========================

``bmcd_pre`` demodulates the data bursts of terminals that are not yet synchronized to the on-board symbol clock. Such a burst may start up to 4 symbols early or late. Each burst opens with a preamble and a unique word. The unit measures the fractional timing on the preamble with the tone method of the timing monitors, finds the whole-symbol offset with a streaming unique-word correlator, interpolates the two-sample-per-symbol stream with a cubic Farrow interpolator at the measured instant, and tracks the carrier phase with a second-order decision-directed loop that starts from the phase of the unique word. It has the ports of ``bmcd_vv`` and sends ``bmcd_soft`` the same stream, so build A differs from build S only in this unit. The timing method follows *Clock and Carrier Synchronization in FDMA-TDM Satellite Systems*, and the burst structure follows *Modulation and Synchronization Technique for MF-TDMA System*.

Every figure below is exact integer arithmetic, and a reference model that follows this page reproduces every bit of the output stream. In the formulas ``>>`` is an arithmetic shift right (floor), ``mod`` returns a value in ``[0, m)`` and ``sat16(x)`` clamps ``x`` to ``[-32768, 32767]``. No intermediate value overflows the widths used by the RTL.

Burst format
------------

A build A data burst holds three parts, sent back to back at the burst's rate.

.. list-table::
   :header-rows: 1

   * - Part
     - Symbols
     - Content
   * - Preamble
     - 24
     - ``+a, -a, +a, ...`` with ``a`` the point at angle 0
   * - Unique word
     - 32
     - ``U[0..31]``, QPSK points at angle ``(2 u + 1) / 8`` turn
   * - Data
     - ``len``
     - Differentially encoded QPSK or 8PSK, point ``c`` at angle ``c / M`` turn, the first symbol being the differential reference

The unique word, as the values ``u`` of its symbols in order, is

.. code-block:: text

   0 3 1 0 0 2 0 0 0 3 1 2 3 0 3 2 1 2 1 3 0 3 1 3 0 1 0 0 0 1 2 3

Its aperiodic autocorrelation at shifts of 1 to 8 symbols, and its correlation with the preamble that precedes it, stay at or below 5.7 against a peak of 64 (-21 dB).

The descriptor's length counts the data symbols only, as in build S (1 to 256). A burst planned at tick ``b`` therefore occupies ``56 + len`` symbols from ``b`` on the plan's symbol grid, and up to 4 symbols more when it arrives late. The plan must fit ``56 + len + 4`` symbols into the time slot, and it must leave at least 8 symbols between the planned end of one burst and the planned start of the next in the same slot, so that two bursts never overlap on the air. The unit needs no time after a burst beyond that gap, because it acquires the next burst while it still sends the decisions of the previous one. The plan checker enforces both rules, and the plan keeps the slot enabled for the whole ``56 + len`` symbols and the finish described below (see the plan description).

Symbol pairs
------------

The unit reads both lanes of the post stream. Every sample of a slot is used, on time or not. An on-time sample and the sample after it form a *pair*. An on-time sample that is not followed by a sample of the same slot with ``on_time`` clear is paired with a zero sample, and a sample with ``on_time`` clear that follows no on-time sample of its slot is ignored. The pair carries the saturation and coefficient-error marks of its on-time sample.

An opening marker (see `Markers`_) makes its burst the slot's *pending* burst. Pair 0 of the burst is the pair whose on-time sample has a tag equal to the descriptor's frame number and start tick, and the burst has *started* when it arrives. The pairs that follow it in the slot are numbered 1, 2 and so on in arrival order, whatever their tags. With ``x[2 j]`` the on-time sample of pair ``j`` and ``x[2 j + 1]`` the other, sample ``x[n]`` lies ``n / 2`` symbols after the planned start.

The *span* of a burst is its ``56 + len`` symbols plus the late allowance of 4 symbols, so it holds pairs 0 to ``59 + len`` and its last tick is ``start + (59 + len) T``, where ``T`` is 2, 4 or 8 ticks per symbol at rate code 0, 1 or 2. A started burst is *open* until its last data symbol is interpolated (see `Timing inside the unit`_), or until it is aborted or cut.

Markers
-------

Every marker is sorted by its flags and type as in the table below. Erasures leave at once. Opening and abort markers are handled in stream order, after every pair of the slot that arrived before them, so an abort never overtakes the burst it names.

.. list-table:: Markers
   :header-rows: 1

   * - Flags
     - Type
     - Action
   * - ``PLAN_ERROR``, with any other flags
     - Any
     - Erase beat at once with the marker's descriptor
   * - ``ERASE``, with any other flags but ``PLAN_ERROR``
     - Data
     - Erase beat at once with the marker's descriptor
   * - ``RELOCK`` only
     - Data
     - Abort, see below
   * - None
     - Data
     - Opening marker, held as the pending burst
   * - Any but ``PLAN_ERROR``
     - Synchronization, acquisition, empty
     - Ignored

``COEF_ERROR`` plays no part in the sorting and is carried in the descriptor. The type field of a descriptor with ``PLAN_ERROR`` comes from an uncorrectable plan entry and cannot be trusted, which is why such markers are erased whatever their type, as in build S. An erasure made at once leaves the slot's pending and open bursts alone.

An abort marker names a burst by the frame number and start tick of its descriptor. If the slot's pending burst has that frame and start tick, the pending burst is dropped. Otherwise, if the slot's newest open burst has them, the open burst is dropped and gets no further open, symbol or close beat. The newest open burst is the one in its unique-word search if there is one, and otherwise the one whose data symbols are being interpolated. In both cases the unit sends one erase beat with the abort marker's descriptor. An abort that matches neither is ignored, because its burst has already closed or been cut.

Bursts that never start
-----------------------

A pending burst whose pair 0 never arrives, for example because a re-lock flush cut off its samples, is given up at the first of these events in its slot:

- An on-time sample arrives whose tag lies after the burst's frame number and start tick. The frame difference is taken modulo 256 and read as a signed 8-bit number, so a tag counts as later if the difference is 1 to 127, or if the frames are equal and its tick is larger. The pair is then processed with no pending burst.
- An opening marker arrives. The new marker then becomes the pending burst.
- The slot has been silent for 16 units of the time base (see `Silent slots`_).

The unit then sends one erase beat with the pending burst's descriptor and the ``RELOCK`` flag added, so ``bmcd_soft`` gives it a header-only record with cause relock, and ``stat_missed`` counts it.

Bursts cut short
----------------

A re-lock flush can stop a slot's samples in the middle of a burst without an abort marker for it. A started burst that has not yet taken every pair of its span is therefore cut at the first of these events in its slot:

- The slot's pending burst starts.
- An on-time sample arrives whose tag lies after the last tick of the span. A tag counts as later by the rule of the previous section.

A burst of 1 or 2 data symbols has taken its span before its unique-word search ends at pair 62. It is also cut if the pending burst starts during the search, because a slot holds one search.

A cut burst gets no further open, symbol or close beat. The unit sends one erase beat with the burst's descriptor and the ``RELOCK`` flag added, so ``bmcd_soft`` gives it a header-only record with cause relock. The cut is counted in ``stat_erased`` and not in ``stat_missed``. The pair that caused the cut is then taken as if the burst had ended, so it can start the pending burst or give it up. When one pair both cuts a burst and gives up the pending burst, the cut burst's erase beat comes first.

A burst that has taken every pair of its span is never cut. Its last data symbols are interpolated when the following pairs of the slot arrive, which belong to the next burst in normal operation. After a flush those pairs come from later samples, so the last symbols are decided from the wrong samples, but the burst still closes and gets its record. If no pair follows, the burst is ended when its slot falls silent.

Silent slots
------------

Every sample or marker of a slot, of any kind, restarts a count of ``unit_start`` pulses for that slot. At the 16th pulse the unit places a silence token in the slot's pair queue. The token enters in a cycle in which the lane's input carries no beat and no sample waits for its partner, so it never overtakes a pair of its slot, and tokens of one lane enter at least 64 cycles apart.

The token ends every burst of the slot that is still open, first the one whose data symbols are being interpolated and then the one in its unique-word search, and it then gives up the pending burst. A burst ended this way gets no further open, symbol or close beat. The unit sends one erase beat with its descriptor and the ``RELOCK`` flag added, so ``bmcd_soft`` gives it a header-only record with cause relock, and ``stat_erased`` counts it but ``stat_missed`` does not. This holds whether or not the burst has taken every pair of its span, because its remaining symbols would be interpolated from pairs that never come. A token that finds no burst open or pending changes nothing.

In normal operation a slot with an open or pending burst receives a block in every unit until its last data symbol is interpolated, because its enable interval covers that symbol (see `Timing inside the unit`_). A token therefore only finds bursts to end when the slot's stream has stopped, after a re-lock flush or when the slot is forced off. Pair 0 of a burst arrives at most 5 units after its marker (4 symbols at 1.024 Msymbol/s and one block), so a burst that can still start is never given up this way. The count runs on the time base alone, so every burst of a silent slot gets its record within 17 units (5,440 cycles) of the slot's last sample or marker, plus 64 cycles for every other token of the lane due at the same time.

A token is dropped when it has not entered by the cycle in which a beat of its slot is in the input register, by the entry rule in `Beat times`_. This happens when the slot's stream resumes, or a marker of the slot arrives, while the lane's input is busy with other slots. A dropped token has no effect at all. It takes no queue entry and no processing cycle and makes no beat, and the slot's next token is due 16 units after the slot's last beat. The bursts that it would have ended are left to the slot's later beats:

.. list-table:: Bursts left by a dropped token
   :header-rows: 1

   * - Burst
     - Ended by
     - Record
   * - Pending
     - The next opening marker, or the first on-time sample after its start (see `Bursts that never start`_)
     - The same erase beat, counted in ``stat_missed`` as before
   * - Open, short of its span
     - The first on-time sample after the last tick of its span, or the start of the pending burst (see `Bursts cut short`_)
     - The same erase beat
   * - Open, with every pair of its span taken
     - Its own close. It is not cut, and its last data symbols are interpolated from the slot's next pairs
     - Its full record, with those symbols decided from later samples, instead of the token's header-only record with cause relock. ``stat_erased`` does not count it
   * - Any of these, when an abort marker that names it arrives first
     - The abort
     - One erase beat with the abort marker's descriptor, as for any abort, and a pending burst is not counted in ``stat_missed``

A slot whose later beats are only markers that are erased at once or ignored keeps its bursts until its next token. Note that a slot's stream after a silence starts with a marker, because post sends no sample of a slot that it has stopped until the slot's next opening marker. An opening marker therefore gives up the pending burst before the next pairs cut or close the older bursts, which is the opposite order to the token's. The beats that the token would have made are made in the processing cycles of these later entries instead, and they leave by the rules of `Beat times`_ from there.

Fractional timing
-----------------

Pairs 6 to 15 lie inside the preamble for every offset from -4 to +4 symbols, with a margin of 2 symbols for the matched filter's edges. Over these 20 samples the unit forms the two tone sums of the timing monitors

.. code-block:: text

   P = sum over n = 12 .. 31 of x[n] * exp(-j pi n / 2)
   Q = sum over n = 12 .. 31 of x[n] * exp(+j pi n / 2)

which need only sign changes and swaps of I and Q. ``P`` and ``Q`` have 22-bit parts. They are scaled by one common power of two and multiplied as

.. code-block:: text

   n  = least integer from 0 to 21 with every part of P and Q in [-2^n, 2^n)
   Pr = (P 2^(21 - n)) >> 6,  Qr = (Q 2^(21 - n)) >> 6      (each part, 16 bits)
   WI = Pr_I Qr_I + Pr_Q Qr_Q
   WQ = Pr_Q Qr_I - Pr_I Qr_Q
   Z  = angle of cordic24(WI >> 9, WQ >> 9)           (units of 2^-16 turn)
   R  = (-((Z + 64) >> 7)) mod 512

``cordic24`` is the vectoring CORDIC of the build S demodulator page (section Polar conversion) on inputs of 24 bits, and it returns angle 0 when both inputs are zero. The scale leaves the largest part of ``Pr`` and ``Qr`` 15 significant bits whatever the signal level, and it does not change the angle of ``W``. Note that with a loaded beam post delivers samples of only a few hundred, where a fixed shift would leave ``W >> 9`` at a few units and quantize the fraction to a tenth of a symbol or worse. The timing fraction of the burst is ``F = R`` for ``R < 256`` and ``F = R - 512`` otherwise, in units of 2^-9 symbol. It lies in ``[-0.5, 0.5)`` symbol, measured from the planned grid and positive when the terminal is late. In samples the instant of symbol ``k`` is ``2 k + F / 256``.

Unique-word search
------------------

For symbol ``k`` the correlator takes the sample nearest the instant, ``y_k = x[2 k + h]``, so it needs no interpolation. The step ``h`` is +1 for ``R`` from 128 to 255, -1 for ``R`` from 256 to 383 and 0 otherwise. For each whole offset ``d`` from -4 to +4 it forms

.. code-block:: text

   C_d = sum over i = 0 .. 31 of y_(24 + d + i) * conj(V[U[i]])
   V[0] = 1 + j,  V[1] = -1 + j,  V[2] = -1 - j,  V[3] = 1 - j

with 22-bit parts. Each ``C_d`` has the magnitude

.. code-block:: text

   mag(C) = max(|C_I| + (|C_Q| >> 1), |C_Q| + (|C_I| >> 1))

and the offset ``D`` is the ``d`` with the largest magnitude, the smallest ``d`` winning a tie. The unique-word phase ``theta0`` is the angle of ``cordic24(C_D)`` in units of 2^-16 turn, with the parts sign-extended to 24 bits. A terminal whose burst starts ``delta`` symbols after the planned start, with ``-4.5 <= delta < 4.5``, gives ``D + F / 512 = delta`` and ``D = round(delta)`` in the absence of noise.

Data symbol ``i`` of the burst (``i`` from 0 to ``len - 1``, with 0 the differential reference) is symbol ``k = 56 + D + i`` on the planned grid.

Interpolation
-------------

With ``B = -1`` for ``R >= 256`` and ``B = 0`` otherwise, and ``mu = R mod 256``, each part of data symbol ``k`` is interpolated from the four samples ``x_(-1) .. x_2 = x[2 k + B - 1] .. x[2 k + B + 2]`` by a cubic Lagrange Farrow structure:

.. code-block:: text

   D3 = -x_(-1) + 3 x_0 - 3 x_1 + x_2
   D2 = 3 x_(-1) - 6 x_0 + 3 x_1
   D1 = -2 x_(-1) - 3 x_0 + 6 x_1 - x_2
   H3 = (D3 mu) >> 8
   H2 = ((H3 + D2) mu) >> 8
   H1 = ((H2 + D1) mu) >> 8
   z  = sat16(x_0 + ((5461 H1 + 16384) >> 15))

I and Q are interpolated alike. The interpolated symbol ``(z_I, z_Q)`` is converted to angle ``a_k`` (12 bits) and magnitude ``m_k`` (15 bits) exactly as in the polar conversion of the build S demodulator.

Phase tracking
--------------

The loop keeps a phase ``phi`` of 22 bits (units of 2^-22 turn) and a frequency ``nu`` of 16 bits, signed (units of 2^-22 turn per symbol). At the differential reference ``phi = theta0 * 64`` and ``nu = 0``. With ``M`` = 4 and ``b = 10`` for QPSK, and ``M`` = 8 and ``b = 9`` for 8PSK, every data symbol in order gives

.. code-block:: text

   t   = (a_k - (phi >> 10)) mod 4096                  derotated angle
   c   = ((t M + 2048) >> 12) mod M                    hard decision
   e   = t mod 2^b, less 2^b if that is 2^(b-1) or more   phase error, 2^-12 turn
   nu  = clamp(nu + 4 e, -32768, 32767)
   phi = (phi + 128 e + nu) mod 2^22                   with the new nu

The proportional gain is 2^-3 and the integral gain 2^-8 per symbol, which gives a damping factor of 1 and a noise bandwidth of about 0.035 of the symbol rate. The loop follows a residual frequency of 1e-3 of the symbol rate with a peak phase error of about 6 degrees.

Decisions and output
--------------------

From ``t_k``, ``c_k`` and ``m_k`` the unit forms the differential symbol ``n_k``, the Gray bits ``g_k``, the derotated symbol ``(X_k, Y_k)`` and the Es/N0 code of the burst exactly as the build S demodulator does in its sections Decision and differential decoding, Derotated symbol and Es/N0 estimate, with ``s`` the reference symbol and ``e`` the last data symbol. The close beat's ``marked`` counts the data symbols whose pair carried the saturation mark, and its ``coef_error`` is set when any of them carried the coefficient-error mark.

The output stream and its order are those of the build S demodulator (section Output stream to soft): open, ``len - 1`` symbol beats and close for every burst, and fields a beat does not use set to zero. An erase beat made at once may arrive between any two beats. An erase beat from an abort, a cut or a pending burst given up keeps its place in the slot's sequence. It follows the beats of every data symbol interpolated before the marker or pair that caused it, and precedes the rest. A burst dropped after its open beat therefore ends with that erase beat instead of a close.

The counters are those of ``bmcd_vv``. ``stat_bursts`` counts bursts whose pair 0 arrived, ``stat_erased`` erase beats of every kind and ``stat_missed`` pending bursts given up.

Ports
-----

The ports are those of ``bmcd_vv``, ``unit_start`` included, with the same parameters (``LANE_BIT``, ``DESC_W``). ``cfg_half_window`` and ``s0_rate``, ``s1_rate`` are not used, because the loop gains are fixed and the pairs need no rate.

Timing inside the unit
----------------------

Each lane keeps one context word per slot in a one-port RAM (``bmcd_ram_sp``, 32 words) with a valid bit per slot in flops. A lane pairs the samples, queues pairs and markers, and loads a slot's context when the head of the queue belongs to another slot, writing the previous one back. A change of slot costs 4 cycles, because the RAM's enable, write and address come from registers, and every pair or marker costs 1 cycle, so a fully loaded lane at 4.096 Msymbol/s needs at most 32 x (4 + 4 + 1) = 288 of every 320 cycles. The context word holds the pending, acquiring and sending descriptors, the pair count, the pairs still to come in the newest burst's span and its last tick, the tone sums, the nine correlator sums and the peak, and the last 12 pairs.

The interpolator runs 11 pairs behind the newest pair, so data symbol ``k`` is interpolated when pair ``k + 11`` arrives. This lag lets the whole offset settle, because the last candidate ``d = 4`` is complete two pairs after pair 60, before the earliest reference symbol (``k = 52``) is interpolated. ``R`` and ``theta0`` are computed by one CORDIC per lane and kept per slot in flops. The last data symbol of a burst is interpolated at pair ``66 + D + len``, which is at most 15 symbols after the planned last symbol, so the slot must stay enabled that long. The data close margin of the plan (16 symbols) covers it. The phase loop, decisions and sums run per data symbol on a second, small per-slot state held in flops behind ``bmcd_ram_1r1w``.

An ordered erase beat travels through the interpolator, the angle unit and the phase loop as a token that changes no slot state, so it stays behind the data symbols made before it. Erase beats made at once bypass that path through a queue of their own.

Beat times
----------

Every beat that ``bmcd_pre`` sends to ``bmcd_soft`` follows from the cycles of the post beats by the rules below, so you can place each one to the cycle. The two lanes work alone and in the same way. A post beat in cycle *t* is on the lane's input in cycle *t* and in its input register in cycle *t* + 1.

A lane queues pairs, opening and abort markers and silence tokens in a queue of 16 entries, at most one entry per cycle:

.. list-table:: Queue entries
   :header-rows: 1

   * - Entry
     - Enters in cycle
   * - Pair
     - *u* + 1. An on-time sample waits for the lane's next beat that is an off-time sample of its slot, an on-time sample of any slot or an opening or abort marker of any slot, and *u* is the cycle of that beat. The off-time sample of its slot is the partner, and otherwise the partner is zero. Off-time samples of other slots, ignored markers and markers erased at once leave the sample waiting
   * - Opening or abort marker in cycle *t*
     - *t* + 1, unless a pair or an earlier marker enters then. The marker then waits and enters in the first later cycle in which no pair enters
   * - Silence token
     - The slot is due from the cycle after the 16th ``unit_start`` pulse that follows the cycle in which its last beat was in the input register. The token enters in the first cycle from then on in which the input register holds no beat, no on-time sample waits for its partner, no marker waits and at least 64 cycles have passed since the lane's previous token entered. Of several slots due, the lowest goes first, and a beat of a due slot in the input register cancels its token

The lane works on one slot at a time, the *active* slot. An entry reaches the head of the queue in cycle *h*, the later of the cycle after it entered and the cycle after the entry before it left the head. It is processed in cycle *h* if it belongs to the active slot. Otherwise the active slot's context is written back and the entry's context read, and the entry is processed in cycle *h* + 4, or *h* + 3 for the first entry after reset. An entry leaves the head in the cycle in which it is processed, with these exceptions, each of which costs one cycle and processes the entry again in the next cycle:

- a pair that cuts the slot's newest burst,
- a pair that gives up the pending burst because its tag lies after the burst's start,
- a silence token, once for each open burst that it ends (the one whose data symbols are being interpolated first).

Each processing cycle makes at most one beat. The cycle in which pair ``67 + D + i`` of a burst leaves the head, counted over all pairs of its slot from the burst's pair 0, makes the decision of data symbol ``i`` of that burst. The erase beats that keep their place in a slot's sequence are made in the processing cycle of the entry that causes them: the cut and the late give-up by the pair's extra cycles, the abort and the give-up by a new opening marker by the marker's cycle, and the ends of open bursts and the timed give-up by the token's cycles.

A decision or ordered erase beat made in cycle *P* is ready for the lane's output in cycle *P* + 33. An erase beat made at once from a marker in cycle *t* is ready in cycle *t* + 2. In every cycle *x* the output chooses one beat, the first of these that applies, and the beat reaches ``bmcd_soft`` in cycle *x* + 1:

1. the close beat of the burst whose last symbol beat was chosen in cycle *x* - 1 (its open beat for a burst of one symbol),
2. the oldest ready erase beat made at once,
3. the oldest ready decision or ordered erase beat, as the open beat for data symbol 0, a symbol beat for data symbol ``i`` from 1 on, or an erase beat.

With nothing else waiting, a decision made in cycle *P* therefore reaches ``bmcd_soft`` in cycle *P* + 34, the close beat in the cycle after the burst's last symbol beat, and an erase beat made at once in cycle *t* + 3 after its marker. A beat that finds another one chosen waits in order, one cycle for each beat ahead of it.

Limits
------

The design relies on the following, which the plan and post guarantee:

- Lane 0 carries only slots 0 to 31 and lane 1 only slots 32 to 63 (``LANE_BIT``, default 5).
- Post blocks hold whole pairs and at most 4 of them, and two blocks of one slot are at least 64 cycles apart, so pair 21 of a burst reaches the unit well after ``R`` has been computed from pair 15.
- A burst's marker arrives before its pair 0. Post's lead of 4 symbols in build A is more than enough.
- Bursts of one slot are planned at least ``56 + len + 8`` symbols apart, start to start.

Clock gating
------------

Every register bank of the unit sits behind the clock-gate wrapper, and its clock runs only in the cycles in which the bank can load, so the gates change no beat, counter or beat time. A lane that receives nothing from post clocks only the 41 flops listed last, and its input bank once per unit start for the silence timers. The search sums clock only for the pairs of a burst's preamble and unique word, and each stage of the interpolator and the phase loop clocks only in the cycles in which it takes a symbol or an erase token, so the flop activity of a lane follows the number of symbols and not the number of slots. Every bank whose flops are reset has reset in its clock enable, so a reset reaches it in every cycle. The memories of the loop state and the burst sums clock a word only when it is written, and the context macro only when it is accessed, inside their wrappers. Flop counts are per lane unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Bank
     - Flops
     - Clock runs when
   * - Statistics counters (once in the unit)
     - 96
     - a burst starts, is given up or erased, or a counter is cleared
   * - Lane input register, pairing registers and silence timers
     - 468
     - a beat arrives from post, in the cycle after it, for a silence token and at a unit start
   * - Pair queue (16 entries)
     - 1,601
     - an entry is pushed or popped
   * - Context sequencer and the slot valid bits
     - 49
     - an entry waits at the head of the pair queue
   * - Active context (descriptors, span, sender state, last 12 pairs) with the job and interpolation fields
     - 1,350
     - the context loads, or the head entry belongs to the active slot
   * - Search sums (pair count, tone sums, correlator sums, magnitude terms, peak)
     - 564
     - the context loads, or the head entry belongs to the active slot while that slot has a burst between its pairs 0 and 62
   * - Angle unit (scaling, product, CORDIC) and the fraction and phase of every slot
     - 2,326
     - a job enters, for the 18 cycles in which it passes, and when the phase loop takes a phase
   * - Interpolator stages 1 to 5
     - 178, 186, 146, 90, 44
     - the stage takes a symbol
   * - Polar CORDIC
     - 1,044
     - a symbol enters, and for the 15 cycles in which it passes
   * - Loop input, loop update and table index (stages 1 to 3)
     - 39, 92, 54
     - the stage takes a symbol
   * - Symbol rebuild (stages 4 and 5)
     - 111
     - a symbol is inside, and for the cycle after
   * - Rotation, error power and burst sums (stages 6 to 8)
     - 79, 95, 311
     - the stage takes a symbol
   * - Es/N0 code (stages 9 to 11)
     - 325
     - a symbol is inside, and for the cycle after
   * - Loop state and burst sums read registers (in the RAM wrapper)
     - 41, 113
     - a read is made
   * - Output queues (symbols, open descriptors, erasures) and the beat fields
     - 2,563
     - a queue is pushed or a beat leaves
   * - Valid bits of the pipelines, pairing and closing flags, unit pulses and silence token spacing
     - 41
     - every cycle

In this table a symbol includes an ordered erase token, which takes the same stages. The flop counts are the flip-flop bits of each gated clock in a Yosys read of ``bmcd_pre`` (``read_slang``, ``proc``, ``flatten``, ``memory_map``), which gives 33,772 for the unit, 9,856 of them in the words of the loop state and burst sums memories. The context macro is not counted.

Reset
-----

Reset clears every slot's context valid bit, the queues and the per-slot flops, so after reset every slot starts with no pending or running burst. Bursts in progress at reset produce no further beats. The output lanes are idle from the cycle reset is asserted, and a marker or sample in the first cycle after reset is accepted.

Verification
------------

The testbench in ``dv/smoke/pre`` drives both lanes with three slots each, one per rate, and bursts with whole and fractional offsets up to 4.4 symbols. It builds the expected beats of every burst from the arithmetic of this page and compares the output stream bit for bit, and it measures the timing RMS and the symbol errors against limits given per run. Run it with ``scripts/run_tests.sh smoke/pre``.

.. list-table::
   :header-rows: 1

   * - Run
     - Content
   * - ``quiet``, ``noisy``
     - Loaded amplitude with two noise levels
   * - ``low_level``, ``low_level_noisy``
     - Amplitude of a few hundred, as from a loaded beam
   * - ``relock``
     - Every other burst disturbed as a re-lock flush would: aborted or cut during its search or its data, aborted while pending, and given up by the next marker, by a late pair or by time. A burst whose slot stays quiet from its marker to the next marker is given up by time when that gap is longer than 16 units, which the bench checks within 17 units of the marker. An open burst whose slot stays quiet for more than 16 units is ended by time, which the bench checks within 17 units of the slot's last beat
   * - ``relock_untimed``
     - As ``relock`` without ``unit_start`` pulses, so such bursts are given up or cut by the next marker or pair
   * - ``spaced``, ``relock_spaced``
     - As ``quiet`` and ``relock`` with a free cycle after every beat, so that each beat is paired and queued in a cycle in which the lane's input carries nothing

The bench pulses ``unit_start`` in cycle 100 of every block, when the lanes are idle. The relock run records what each slot was sent and walks it as the sections on markers, bursts that never start and bursts cut short describe. This gives the expected open, symbol, close and erase beats in order, and the three counters.
