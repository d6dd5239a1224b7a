Slot processing
===============

``bmcd_post`` turns the FFT output into one matched-filtered stream per slot. It writes every tick into a corner-turn buffer by bin, and two lanes then process the slots in blocks of 8 ticks. Lane 0 serves slots 0 to 31 and lane 1 serves slots 32 to 63. Within a lane a sample passes the phase rotator, halfband 1 (HB1), halfband 2 (HB2) and the root-raised-cosine matched filter (RRC). A slot at rate code 0 uses the RRC only, rate code 1 adds HB1 and rate code 2 adds both halfbands. Every output carries a corrected tag, so downstream units never infer time from arrival order.

In this page ``rnd(a, s)`` and ``satN(a)`` are as defined for the channelizer. I and Q are processed alike unless stated. A tick is named by its raw tag ``(f, n)`` from the FFT stream, frame ``f`` and tick ``n`` within the frame. ``F_f`` is the length of frame ``f`` in ticks, and tags cross a frame edge as the time base description states in Frame length.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - 1
     - in
     - Clock and synchronous active-low reset
   * - ``s_valid``, ``s_first``, ``s_bin_a``, ``s_data_a``, ``s_bin_b``, ``s_data_b``, ``s_tag``, ``s_saturated``, ``s_coef_error``
     - as the FFT stream
     - in
     - Bins from ``bmcd_fft``
   * - ``s_hold_a``, ``s_hold_b``
     - 1, 1
     - in
     - The FFT held the bin on path ``a`` or ``b`` for an idle slot
   * - ``desc_valid``, ``desc``
     - 1, ``BMCD_DESC_W``
     - in
     - Burst descriptors from ``bmcd_plan``
   * - ``frame_relock``
     - 1
     - in
     - One-cycle re-lock pulse from ``bmcd_plan``
   * - ``slot_enable``
     - 64
     - in
     - Slots to process in the coming unit
   * - ``frame_lengths``
     - 72
     - in
     - ``F_g`` in bits ``18 (g mod 4) + 17`` to ``18 (g mod 4)``, from ``bmcd_plan``
   * - ``term_req``, ``term_index``, ``term_freq``, ``term_error``
     - 1, 12, 16, 1
     - out, out, in, in
     - Terminal frequency lookup in csr
   * - ``phase_req``, ``phase_slot``, ``phase_word``
     - 1, 6, 16
     - out, out, in
     - Slot phase lookup in csr
   * - ``m0_*``, ``m1_*``
     - as the post stream
     - out
     - Lane 0 and lane 1 outputs (``valid``, ``marker``, ``slot``, ``tag``, ``rate``, ``on_time``, ``data``, ``saturated``, ``coef_error``, ``desc``)

The parameter ``MARKER_LEAD_DATA`` sets the marker lead of data bursts in symbols. It is 8 in build S and 4 in build A. The parameter ``BUILD_A`` is 1 in build A and 0 in build S, and it only sets the header length ``H`` of `Bursts`_.

Corner turn
-----------

Each FFT bin ``X`` is scaled to a 16-bit sample as it is written:

.. code-block:: text

   x = sat16(rnd(X, 2))

The buffer holds two units of 8 ticks by 64 slots. It is made of four one-port RAMs, one per buffer half and per slot half, each of 256 words of 32 bits at address ``8 * k + (bin mod 32)``, where ``k = n mod 8``. Post requires the two bins of every FFT cycle to lie in different slot halves (bit 5 of ``bin_a`` and ``bin_b`` differs). Then the two writes of a cycle go to the two RAMs of the write buffer and the two lane reads go to the two RAMs of the read buffer, so no RAM ever sees two accesses in one cycle. A bin that arrives with ``s_hold_a`` or ``s_hold_b`` set is not written, and its RAM is not enabled in that cycle (see `Idle slots in the front end`_).

A new unit starts at the first pair of a tick whose ``n mod 8`` is 0 or is not greater than that of the previous tick. The buffers then swap, and the unit just completed is handed to both lanes. For every tick position ``k`` the buffer also keeps the raw tag, the saturation and coefficient-error marks and a written bit. A position that no tick wrote in the unit (only possible around a re-lock) is processed as an absent sample. The unit's own tag ``(f_U, u)`` is the frame and ``n div 8`` of its first written tick.

Lane schedule
-------------

At a unit hand-over each lane processes the slots of its list (see below) in increasing slot order. Each enabled slot takes one block of 8 beats, one per tick position ``k`` from 0 to 7, plus one beat for an opening marker when the block holds one. The other slots of the list get a flush block (see `Reset and re-lock`_) or an erase block (see `Descriptors that never switch`_), neither of which carries a sample. Slots outside the list take no beat, no context access and no datapath clock. A lane therefore needs at most 288 beats plus a few cycles of start-up per 320-cycle unit, and the next unit's hand-over never finds a lane busy in normal operation. Within a block, a filter stage clocks its pre-adders, multipliers and adder tree only for beats whose output it keeps as a sample, so bypassed rates, dropped halfband phases and marker beats cost no multiplier activity.

The lane reads one slot ahead of the block it issues. Let ``H`` be the hand-over cycle, in which the lane takes the unit, and number the slots that the lane processes in the unit from 0 in processing order (flush blocks included). Slot ``n`` is read in cycle ``F_n``: its control and frequency-word contexts, its next descriptor, its pending bit and its flush mark are taken then. Its switch, marker and flush decisions are made in cycle ``F_n + 2``, and its block issues its first beat in cycle ``T_n + 1``.

.. list-table:: Lane timing within a unit
   :header-rows: 1

   * - Cycle
     - Slot 0
     - Slot ``n`` above 0
   * - Read ``F_n``
     - ``H + 1``
     - ``T_(n-1) + 1``
   * - Decision
     - ``H + 3``
     - ``T_(n-1) + 3``
   * - Block taken ``T_n``
     - ``H + 5``
     - ``T_(n-1) + c_(n-1)``

Here ``c`` is 8 for a block, 9 for a block with a marker beat and 5 for a flush or erase block. A block taken in cycle ``T`` issues its beats in consecutive cycles from ``T + 1``: the 8 tick positions in order with the marker beat, if any, in its place among them, or for a flush or erase block its markers in ``T + 1`` and ``T + 2``. A beat issued in cycle ``x`` leaves the lane on ``m0_*`` or ``m1_*`` in cycle ``x + 33`` if it is a marker or a sample that the lane sends. A sample is sent when its tick position was written, every halfband of its rate keeps it (see `Filters`_) and its slot is open (see `Tags and outputs`_). Every other beat leaves its cycle free on the lane output, and the erasure markers of `Bursts`_ use these free cycles. A block ends with its last beat, in cycle ``T + 8`` or ``T + 9``, and a flush or erase block in cycle ``T + 1``, ``T + 2`` or ``T + 3`` with no, one or two markers.

A unit arrives at the lanes in cycle ``U``, two cycles after post receives the first bin pair of the following unit, and each lane samples its 32 bits of ``slot_enable`` in that cycle. The lane's list for the unit holds the slots whose bit was set in ``U``, and every slot that is marked for a flush (see `Reset and re-lock`_) or owes an opening marker (see `Descriptors that never switch`_) in the cycle ``H`` in which the lane takes the unit. A listed slot that is marked when it is read gets a flush block, one whose bit was set in ``U`` an ordinary block, and any other an erase block. ``slot_enable`` already carries ``SLOT_FORCE_ON`` and ``SLOT_FORCE_OFF``, so a forced-on slot is listed in every unit and a forced-off slot only when it is marked or owes a marker. A slot whose bit is clear in ``U`` is closed in ``H``, so its samples stop until a new marker. A lane whose last block ended before ``U`` takes the unit in ``U``, so ``H = U``. A lane that is still busy keeps the unit, with the bits sampled in ``U``, and takes it in the cycle after its last block ends, which is then ``H``. A unit that arrives while another one waits replaces it, and the unit replaced is not processed. A unit that arrives in the very cycle after the lane's last block ends is taken at once, and a waiting unit is then not processed either.

Every stage keeps its part of the slot context in its own RAM, and reads it once and writes it back once per block. Stages not used at the block's rate leave their context untouched. A context word whose slot has not been written since reset reads as zero.

.. list-table:: Slot context
   :header-rows: 1

   * - Stage
     - Contents
     - Bits
   * - Control
     - Current descriptor, pending marker time, current rate
     - 97
   * - Frequency word
     - Pending bit, next word (16), its time ``W`` (26), release time of the current burst (26)
     - 69
   * - Rotator
     - NCO phase (22), frequency word (16)
     - 38
   * - HB1
     - Last ``N1 - 1`` input samples
     - ``32 (N1 - 1)``
   * - HB2
     - Last ``N2 - 1`` input samples
     - ``32 (N2 - 1)``
   * - RRC
     - Last ``N3 - 1`` input samples
     - ``32 (N3 - 1)``

The next descriptor of each slot and its pending bit are held outside the lanes, because plan writes them at any time.

Idle slots in the front end
---------------------------

``bmcd_fft`` holds its last-stage work for the bins of idle slots and marks those bins on ``s_hold_a`` and ``s_hold_b``, and the corner turn does not write them, so an idle slot costs no corner-turn write and no last-stage butterfly. ``bmcd_csr`` forms the vector of idle slots from the plan's early enables and the force-on register, registered once:

.. code-block:: text

   slot_idle = ~(plan_slot_enable_early | SLOT_FORCE_ON)

The FFT takes ``slot_idle`` in the cycle before the first pair of a unit leaves it. A unit starts at the same ticks as in the corner turn, at a tick whose ``n mod 8`` is 0 or is not greater than that of the previous tick, and the first tick after reset starts none. Bin ``s`` of a pair is held when bit ``s`` was set in that cycle and is still set in the cycle before the pair leaves. A slot that turns busy during the unit, by a ``SLOT_FORCE_ON`` write or because ``slot_idle`` already shows the next unit, is therefore computed and written from that pair on, and until the first unit after reset nothing is held.

Counting the first cycle of a time-base unit as cycle 0, ``slot_idle`` for block ``k`` is final from cycle 71 of unit ``k`` to cycle 2 of unit ``k + 1``. The FFT takes it in cycle 114, because post receives the first pair of a unit 115 cycles after the unit starts at the beam port. Any front-end latency from 72 to 323 cycles would work. The hold changes no other output of the FFT, and the lanes still take ``slot_enable`` as described in `Lane schedule`_, so a force write takes effect at the same unit as before.

``SLOT_FORCE_OFF`` is left out of ``slot_idle``, because a slot released during a unit is processed in that unit and needs all of its samples. A slot that is forced on during a unit is processed in that unit as well, but the pairs that left the FFT before the force reached ``slot_idle`` were not written, so those tick positions still hold the slot's samples of an earlier unit. Such a block reaches no record and no report:

* ``plan_slot_enable`` for block ``k`` equals ``plan_slot_enable_early`` for block ``k`` in its final span, so a slot that had a burst interval in block ``k`` was not idle when the FFT took the vector, and its block was written in full. A partly written block is processed only because of ``SLOT_FORCE_ON``, outside every burst's interval.
* Every output that a record or a report uses depends only on raw ticks from the burst's switch tick ``Q`` to ``e + c + D_r`` (see `Rate changes`_), and plan's interval holds every block of that span. The old samples may pass into the filter histories and may leave post while the slot is open, but no used output depends on them.
* From the force on, every block of the slot is written in full for as long as the force or an interval lasts, and a slot that is neither forced on nor enabled is not processed, so its histories do not change.

The ``top_s`` tests ``forced_off``, ``forced_off_half``, ``force_relock`` and ``replace``, and ``top_a`` ``forced_off``, write the force registers in traffic and compare every record with the model.

Rotator
-------

The rotator removes the slot phase and the terminal's frequency offset with one sine-cosine table and one complex multiplier per lane. Its state per slot is the NCO phase ``p`` (22 bits, units of ``2^-22`` turn) and the frequency word ``w_f`` (16 bits signed, units of ``2^-22`` turn per tick). A frequency word of 1 is therefore 1.953 Hz, and the range is about ±64 kHz. The slot phase word ``w_s`` (units of ``2^-16`` turn) is looked up once per block.

For every present sample, in tick order within the block:

.. code-block:: text

   a = (w_s + (p >> 6)) mod 2^16          angle, 2^-16 turn
   q = ((a + 16) >> 5) mod 2048            angle index, 2^-11 turn
   C = cosine(q), S = sine(q)
   y_i = sat16(rnd(x_i * C + x_q * S, 15))
   y_q = sat16(rnd(x_q * C - x_i * S, 15))
   p = (p + w_f) mod 2^22                   w_f sign-extended

so that ``y = x * exp(-j 2 pi a / 2^16)`` up to the table. An absent sample does not advance ``p``. The table is a quarter wave ``T[i] = round(32767 * sin(2 pi i / 2048))`` for ``i`` from 0 to 512, rounded to nearest (no entry is a tie). With ``r = q mod 512`` and the quadrant ``q div 512``:

.. list-table::
   :header-rows: 1

   * - Quadrant
     - ``C``
     - ``S``
   * - 0
     - ``T[512 - r]``
     - ``T[r]``
   * - 1
     - ``-T[r]``
     - ``T[512 - r]``
   * - 2
     - ``-T[512 - r]``
     - ``-T[r]``
   * - 3
     - ``T[r]``
     - ``-T[512 - r]``

The phase ``p`` is never reset by a burst. Only the word ``w_f`` changes, at the word time ``W`` of `Bursts`_, so the sample at tick ``W`` is still rotated by a phase built from the old word and every increment from that sample on uses the new one. Back-to-back bursts of one terminal therefore see exactly the rotation of a single long burst.

Filters
-------

The three filters have 16-bit signed coefficients from the filter design, with ``N1 = 4 K1 - 1``, ``N2 = 4 K2 - 1`` and ``N3 = 4 S + 1`` taps and binary points ``B1``, ``B2`` and ``B3`` (``BMCD_HB1_FRAC``, ``BMCD_HB2_FRAC``, ``BMCD_RRC_FRAC``). Every filter is the exact convolution of its input ``v`` with its taps ``h``, followed by one rounding:

.. code-block:: text

   acc  = sum over i = 0..N-1 of  h[i] * v[m - i]      (exact)
   out  = sat16(rnd(acc, B))

where ``v[m]`` is the newest input. The taps must be symmetric, and the halfband taps must be zero at every even distance from the centre except the centre itself. Post relies on both and multiplies only the other taps, after adding the symmetric pairs. A filter's history runs across blocks and bursts, is kept per slot, and is advanced only by the samples it takes.

Each halfband keeps the output phase that lands on the symbol grid. An output computed when the newest input came from raw tick ``n`` represents tick ``n - 12 - (2 K1 - 1)`` for HB1 and ``n - 12 - (2 K1 - 1) - 2 (2 K2 - 1)`` for HB2. HB1 keeps the outputs that represent an even tick and drops the others. HB2 keeps the outputs that represent a multiple of 4.

.. list-table::
   :header-rows: 1

   * - Rate code
     - HB1 input
     - HB2 input
     - RRC input
   * - 0
     - none
     - none
     - every rotated sample
   * - 1
     - every rotated sample
     - none
     - kept HB1 outputs
   * - 2
     - every rotated sample
     - kept HB1 outputs
     - kept HB2 outputs

The RRC produces one output per input, so every rate leaves at two samples per symbol. The rate of a sample is the rate of its block, and a block's rate is the slot's current rate when the block starts.

Tags and outputs
----------------

An RRC output computed when the newest input came from raw tick ``(f, n)`` gets the corrected tag ``(f, n) - D_r``, with the rate's chain delay

.. code-block:: text

   D_0 = 12 + 2 S
   D_1 = 12 + (2 K1 - 1) + 4 S
   D_2 = 12 + (2 K1 - 1) + 2 (2 K2 - 1) + 8 S

If ``n < D_r`` the tick becomes ``n - D_r + F_(f-1)`` and the frame ``(f - 1) mod 256``, so an output keeps the length of the frame it falls in when the frame after it is longer or shorter. The output's ``on_time`` is set when the corrected tick is a multiple of 2, 4 or 8 for rate code 0, 1 or 2. Its ``saturated`` and ``coef_error`` are the marks of raw tick ``(f, n)``, and ``rate`` is the block's rate. ``desc`` is zero on samples.

Within a lane, beats leave in the order of their blocks, and within a block in tick order, with the block's marker (if any) just before the first sample it precedes. A slot is open from its marker until the first unit in which ``slot_enable`` for it is clear, or until a switch that changes its rate. Samples of a slot that is not open are dropped, so a slot's stream starts with a marker. Because the new rate's chain delay differs, closing the slot at a rate change keeps every slot's samples in strictly increasing tag order. The first sample after the new marker has the tag ``(f, b) - M T_r``, which is later than any old-rate sample sent before the switch.

Bursts
------

Plan writes each slot's next descriptor. A descriptor is stored in cycle ``S``, ``BMCD_TERM_LATENCY + 1`` cycles after its ``desc_valid``, and the slot's pending bit is set from ``S + 1`` on. In normal operation the pending descriptor has become current before plan writes the next one. A slot that gets no block never switches, and `Descriptors that never switch`_ states what then happens to its pending descriptor. A descriptor with the erase flag is not stored. It enters its lane's erasure queue (33 entries) in cycle ``S + 3`` and leaves as a marker, with its tag and desc as for any marker. If a descriptor for a slot is stored in the slot's prefetch read cycle ``F_n`` or in one of the two cycles after it, the clear of the pending bit made in ``F_n + 2`` is dropped, so the new descriptor stays pending. The terminal's frequency word is looked up when the descriptor arrives, and a ``term_error`` sets ``BMCD_FLAG_COEF_ERROR`` in the stored descriptor, because the burst will be filtered with a frequency word of zero. Reserved rate code 3 is processed as rate code 2 everywhere, and the descriptor keeps its fields.

Entries leave the erasure queue in the order in which they entered it, one per cycle. An entry that enters the queue in cycle ``q`` leaves on ``m0_*`` or ``m1_*`` in the first cycle from ``q + 2`` on in which the lane sends no beat of its own (see `Lane schedule`_) and no earlier entry leaves. A lane beat is never delayed by an erasure marker. In a lane that sends nothing else, an erasure descriptor therefore leaves ``BMCD_TERM_LATENCY + 6`` cycles (10 cycles) after its ``desc_valid``. In a lane busy with rate code 0 blocks of open slots, whose 8 samples are all sent, entries wait for the cycles between the last beat of a unit and the first beat of the next one, or for the cycles left by absent samples and closed slots. At rate codes 1 and 2 every block leaves 4 and 6 of its 8 sample cycles free.

For a burst with start ``(f, b)``, rate ``r``, symbol length ``T_r`` of 2, 4 or 8 ticks and marker lead ``M`` (``MARKER_LEAD_DATA`` for data bursts and 8 for synchronization and acquisition bursts), two times are derived, with ``F_r = D_r - 12``:

.. code-block:: text

   switch tick  Q = (f, b) - (M T_r + F_r - 12)
   marker tick  R = (f, b) + (D_r - M T_r)

``Q`` borrows from frame ``f - 1`` with ``F_(f-1)``, and ``R`` carries into frame ``f + 1`` with ``F_f``. Post takes both lengths when the descriptor arrives, and plan has fixed them by then, also for a descriptor of the next frame's time slot 0 that is issued before that frame starts. At the start of every block the lane compares the unit tag ``(f_U, u)`` with these times, where a frame difference is taken modulo 256 as a signed number.

1. If the slot's next descriptor is pending, the unit is not earlier than the unit holding ``Q``, and the slot owes neither a marker nor a frequency word from an earlier block, the next descriptor becomes current. The slot's rate becomes ``r`` (the slot closes if that changes the rate), the marker becomes pending and the word is scheduled as below.
2. Otherwise, if a word is pending and the unit is not earlier than the unit holding ``W``, the block takes the word from tick position ``W mod 8`` when ``W`` lies in this unit, and from beat 0 when ``W`` has already passed. Rule 2 never applies in the block in which rule 1 switched, so when ``W`` lies in the switch unit itself the switch block keeps the old word throughout, and the slot's next block takes the new word from beat 0.
3. If a marker is pending and the unit is not earlier than the unit holding ``R``, the block carries the marker. It sits before the beat of tick position ``R mod 8`` when ``R`` lies in this unit, and before beat 0 when ``R`` has already passed.

A switch can therefore come later than ``Q``, but a pending marker or word is never lost to the next descriptor. With ``L_TS`` of 19 and back-to-back bursts at rate code 2, the next switch waits for the previous marker, and the switch still comes well before the next burst's own marker, because two markers of a slot are at least 120 ticks apart. Plan issues the following descriptor only after it.

Two more times are derived for every burst, the boundary ``B`` half a symbol ahead of its first symbol and the release ``E`` after the newest input of the output half a symbol after its last symbol ``e``:

.. code-block:: text

   boundary  B = (f, b) + 12 - T_r / 2
   release   E = (f, b) + (H + len - 1) T_r + T_r / 2 + D_r

Both carry into frame ``f + 1`` with ``F_f``, as ``R`` does.

The descriptor's length counts data symbols only. A data burst in build A sends its 56-symbol preamble and unique word ahead of them, so ``H`` is 56 for data bursts when ``BUILD_A`` is 1, and 0 for every other burst. The last symbol on the air is then ``e = (f, b) + (H + len - 1) T_r``, so the word of a preamble burst is held until its last data symbol has been filtered, or until the next burst's boundary if that comes first.

At a switch from an old burst with release ``E_O`` to a new burst with boundary ``B_N`` the word time is ``W = min(B_N, E_O)``. If the unit holding ``B_N`` or ``E_O`` is earlier than the switch unit, or the slot holds no old burst, the switch block takes the new word from beat 0. Otherwise the word is pending until the unit holding ``W``. The outcome is as follows.

.. list-table:: Word changes at a switch
   :header-rows: 1

   * - Case
     - Word time
     - Effect
   * - Different rates with the rate guard
     - The switch unit, because ``E_O`` lies at least 16 ticks before ``Q``
     - None. Every old output up to ``e + tail`` and every new output from the marker on is rotated with its own word
   * - Same rate, gap ``b_N - e_O`` of at least ``2 F_r + M T_r + T_r / 2``
     - ``E_O``, at or before the new burst's first input
     - None
   * - Same rate, gap above ``F_r + T_r``
     - ``E_O``
     - None on the old burst. The new burst's marker-lead outputs see the step in their pulse tails
   * - Same rate, shorter gap (back-to-back bursts)
     - ``B_N``, midway between the centres of the two neighbouring symbols
     - Only the pulse tails that cross ``B_N`` see the frequency step
   * - Same terminal
     - any
     - None, because the word does not change and the phase is continuous

For bursts of different terminals the frequency step ``df`` turns the tails that cross ``B_N`` by a phase that grows from zero at ``B_N``. Measured on a raised-cosine chain (roll-off 0.25, span 8 symbols) against the same bursts without a step, the RMS error in units of the symbol amplitude is as below. It scales with ``df``, so it falls by 20 dB per decade.

.. list-table:: Frequency-step error at ``df`` = 0.01 of the symbol rate
   :header-rows: 1

   * - Symbol
     - Error
   * - Last of the old burst, first of the new burst
     - -44 dB
   * - Second from the boundary
     - -51 dB
   * - Third from the boundary
     - -60 dB
   * - Fourth and further
     - below -67 dB

Note that acquisition monitors and build A take samples up to 8 or 4 symbols beyond a burst's planned end. For a back-to-back successor at the same rate those samples see the new word as well. With the rate guard they do not.

The marker's ``tag`` is ``(f, b)``, its ``rate`` is ``r`` (after the reserved code is mapped) and its ``desc`` is the descriptor. Its ``data``, ``on_time``, ``saturated`` and ``coef_error`` are zero. The sample after a marker placed by tick position has the corrected tag ``(f, b) - M T_r``, so the marker leads the first on-time sample by ``M`` symbols, and every output from that sample on is filtered entirely at rate ``r``.

A descriptor must reach post at least 8 cycles before post receives the first bin pair of the unit after the one holding its ``Q``. Every frame must be long enough that each time lies at most one frame edge away, which holds when every frame length exceeds ``M T_r + F_r - 12`` and ``D_r`` at every rate. With the current filters (``D_2 = 99``) that is 140 ticks at rate code 2, so ``N_TS * L_TS`` must be at least 18. The release tick ``b + (H + len - 1) T_r + T_r / 2 + D_r`` must also be less than ``F_f + F_(f+1)``, which holds for every burst that fits its time slot.

Rate changes
------------

The old burst's rate must stay until its last matched-filter output and the demodulator's last decision (a lag of at most 16 symbols) have left, and an acquisition burst's rate must stay until its window closes 8 symbols after its planned end. Post changes the rate only at a switch, so the plan must leave enough room between bursts of different rates in one slot. With an old burst ``O`` of rate ``r_O`` whose last symbol is on time at tick ``e = b_O + (len_O - 1) T_(r_O)``, and a new burst ``N`` of rate ``r_N`` starting at ``b_N`` (a multiple of 8, with both ticks counted on one time line across the frame edge), the plan must satisfy

.. code-block:: text

   b_N - e  >=  tail + F_(r_O) + 13 + M_N T_(r_N) + 8 ceil((F_(r_N) - 12) / 8)

with ``tail = 16 T_(r_O)``, or ``8 T_(r_O)`` for an acquisition burst ``O``. The first terms are the old tail and the halfband and RRC delay of the old rate, and the last two are the new burst's marker lead and filter fill. Bursts of one rate need no such guard, and the word change between them is described in `Bursts`_.

Plans without the guard are rejected by the plan checker, so this case is reached only by forcing a plan. The switch then comes at the unit holding ``Q`` (later if the old marker is still pending) and closes the slot. The old burst keeps its marker but gets none of its on-time samples whose newest input comes at or after the switch unit, and the demodulator will take the new burst's first symbols as the rest of the old one. If the switch was delayed, the new burst's first outputs after its marker are partly filtered over the old rate's histories. The new burst is otherwise complete.

Post needs a slot enabled from the unit holding ``Q`` of a burst that follows an idle slot until the unit holding raw tick ``e + c + D_r`` of a burst that is followed by an idle slot, where ``c`` is the span after ``e`` that the downstream units use.

.. list-table:: Enable tail after the last symbol
   :header-rows: 1

   * - Burst type
     - ``c``
     - Used by
   * - Data
     - ``16 T_r``
     - Decisions at the fixed lag of the demodulator
   * - Synchronization
     - ``T_r / 2``
     - The monitor's last sample
   * - Acquisition
     - ``8 T_r``
     - The unique-word window

A marker or word still owed when the enable ends is taken in the slot's next enabled block. The phase does not advance while the slot is idle.

Descriptors that never switch
-----------------------------

A slot that is forced off with ``SLOT_FORCE_OFF`` gets no ordinary block, so nothing would end a burst that it holds. If the force comes before the switch, the burst's descriptor stays pending, because only an ordinary block switches. If it comes after the switch, the burst owes its opening marker, because only an ordinary block sends that. Post ends both kinds of burst without an ordinary block. A pending descriptor ends by replacement or expiry and leaves through the lane's erasure queue. A burst that owes its marker ends in an erase block of its slot. Each way the descriptor leaves as a marker with ``ERASE`` added, so the burst gets exactly one record, a header-only erasure with cause plan error, or one missed report, in place of its own.

.. list-table:: Bursts of a forced-off slot
   :header-rows: 1

   * - Burst
     - Outcome
   * - Still pending when the slot's next descriptor is stored
     - Replaced, see `Replacement`_
   * - Still pending when a unit that does not enable the slot arrives, and that unit is not earlier than the unit holding the start
     - Expired, see `Expiry`_
   * - Switched, and owes its marker in a unit that does not enable the slot and is not earlier than the unit holding the start
     - Erased in that unit, see `Erase blocks`_
   * - Any other
     - Switches in an ordinary block and sends its own marker

A burst whose descriptor was not replaced and whose slot is enabled in every unit from the one holding its start to the one holding its marker tick ``R`` keeps its record. If the force ends before the burst starts, and the slot's next descriptor has not replaced the burst's own, the burst gets its full record, filtered over histories that missed the skipped blocks, so its LLRs and Es/N0 code are not specified.

A replacement or an expiry leaves the slot's current descriptor, rate, word and histories alone, and the pending bit then no longer counts the erased descriptor.

In the rules below, every descriptor that reaches the end of the lookup pipeline in cycle ``S`` is said to reach its store in ``S``, whether it carries ``ERASE`` or not, and only a descriptor without ``ERASE`` is stored. A block of a slot takes the pending descriptor when it switches to it or flushes it (see `Reset and re-lock`_). Its read cycle ``F_n`` and decision cycle ``F_n + 2`` are those of `Lane schedule`_. A block read in ``F_n`` sees every descriptor stored in ``F_n - 1`` or earlier and none stored in ``F_n`` or later.

Replacement
^^^^^^^^^^^

A descriptor stored in cycle ``S`` for a slot whose pending bit is set in ``S`` replaces the pending descriptor. The outcome depends only on the blocks of the slot around ``S``.

.. list-table:: Store in a slot with a pending descriptor
   :header-rows: 1

   * - Block of the slot
     - Old descriptor
     - New descriptor
   * - None with its decision cycle in ``S`` to ``S + 2`` that takes the pending descriptor
     - Enters the erasure queue in ``S + 3``
     - Pending from ``S + 1``
   * - One with its decision cycle in ``S``, ``S + 1`` or ``S + 2`` that takes the pending descriptor. It was read in ``S - 2`` to ``S``, so it took the old descriptor
     - Current, or flushed, as that block decides. No erasure
     - Stays pending, because the block's clear of the pending bit is dropped

A block read in ``S + 1`` or later sees the new descriptor. A store in a slot whose pending bit is clear in ``S`` replaces nothing and makes no erasure, also when a block of the slot cleared the bit in ``S - 1``.

Expiry
^^^^^^

A descriptor that is still pending when the unit holding its start arrives, in a slot that the unit does not enable, expires. Post finds such descriptors with one expiry check per cycle, shared by both lanes, by these rules. ``U`` is a cycle in which a unit arrives and ``C`` the cycle of a check.

#. In ``U`` post replaces its set of noted slots with the slots whose pending bit is set, whose ``slot_enable`` bit is clear and which owe no flush, all three taken in ``U``, and it keeps the unit tag ``(f_U, u)`` for the checks. The checks do not wait for a lane to take the unit, so a lane still busy with the previous unit does not delay them.
#. A slot owes a flush from ``R + 1`` on when its pending bit is set in the ``frame_relock`` cycle ``R``. The debt ends at the first block of the slot with its decision cycle ``F_n + 2`` in ``R`` or later that is a flush block or takes a pending descriptor. The slot then owes nothing from ``F_n + 3`` on, or nothing at all when ``F_n + 2`` is ``R``. A flush block ends the debt whether or not it finds a pending descriptor, while neither an expiry nor a replacement ends it.
#. A lane can take a check in ``C`` unless its erasure queue holds an entry in ``C``, or one of these came in ``C - 3`` to ``C - 1``: a check of a slot of the lane, or a descriptor of a slot of the lane reaching its store with ``ERASE`` or while the slot's pending bit is set. The queue holds an entry from the cycle after the entry enters to the cycle before it leaves on ``m0_*`` or ``m1_*``.
#. A check is made in ``C`` when no unit arrives in ``C``, no descriptor of either lane reaches its store in ``C``, and a noted slot lies in a lane that can take a check. It goes to the lowest such slot number (0 to 63), and the slot leaves the noted set whatever the outcome.
#. The check compares ``(f_U, u)`` with the start ``(f, b)`` of the descriptor pending in ``C``, as for the switch. If the unit is not earlier than the unit holding the start, the descriptor expires. It enters the erasure queue with ``ERASE`` added in ``C + 3``, and the pending bit is clear from ``C + 4`` on.
#. An expiry is dropped, with nothing queued, if any of these holds: the pending bit is clear in ``C + 3``, a descriptor for the slot is stored in ``C + 1`` to ``C + 3``, the slot's lane reads the slot for a block (``F_n``) in ``C + 1`` to ``C + 3``, a unit arrives in ``C + 1`` to ``C + 3``, or the slot owes a flush in ``C + 3``.
#. A slot that is checked and does not expire, because its start lies in a later unit or its expiry was dropped, is not checked again before the next unit arrives. That unit notes it again by rule 1 if it still qualifies. A check dropped by a store leaves the descriptor to the replacement, one dropped by a block read leaves it to that block, and one dropped for a flush leaves it to the flush block.

The drops keep every descriptor to one outcome. A store in ``C + 1`` to ``C + 3`` replaces the descriptor under test and erases it itself, a block read in ``C + 1`` to ``C + 3`` could still take it, and a flush sends it. Note that a ``frame_relock`` in ``C + 3`` does not drop the expiry, and the slot then owes a flush by rule 2 although its descriptor has left. Its flush block finds no pending descriptor, sends nothing for it and ends the debt. Every unit that arrives after that block's decision cycle notes the slot again by rule 1, so a descriptor stored later in a slot that stays forced off expires like any other. The ``smoke/post`` test ``forced_expire_relock`` makes this coincidence and checks the cycle in which each expiry leaves.

Erase blocks
^^^^^^^^^^^^

A slot owes an opening marker from the decision cycle of the block that switches to a burst to the decision cycle of the block that sends, flushes or erases the burst's marker. The lane lists such a slot in every unit, and a unit that does not enable it (its bit clear in ``U``) gives it an erase block, unless the slot is marked for a flush when it is read.

An erase block reads and writes back the slot's contexts like any block. It reads neither the next descriptor nor the pending bit, so the replacement and expiry rules do not count it as a block read, and it never switches. It sends no sample, takes no frequency word and leaves the slot closed. In ``F_n + 2`` it compares the unit tag ``(f_U, u)`` with the start ``(f, b)`` of the current descriptor, as for the switch. If the unit is not earlier than the unit holding the start, the block issues the current descriptor as a marker with ``ERASE`` added in cycle ``T + 1``. It then clears the current descriptor, the pending marker and any pending word, and keeps the rate, the NCO phase and word and the filter histories, as a flush block does. Otherwise it issues nothing and changes nothing.

The marker leaves on ``m0_*`` or ``m1_*`` 33 cycles after it is issued, like any lane beat, and does not enter the erasure queue. Downstream it means what an expiry marker means. A burst whose slot is not enabled in the unit holding its start is thus erased in that unit, and one whose slot is enabled there but not in a later unit up to the one holding ``R``, in the first such unit. Without a re-lock, which flushes the slot instead, every burst that has switched therefore sends its marker or its erasure in the unit holding ``R`` at the latest. The slot's next descriptor switches in an ordinary block as usual, and because the current descriptor was cleared, that block takes the new word from beat 0. The ``unit/post`` test ``forced_switched`` forces slots off between the switch and the marker of a data and a synchronization burst and checks the unit in which each erasure leaves.

Plan enables a slot from the unit holding ``Q``, which lies at least one unit ahead of the unit holding the start, so in normal operation no descriptor is replaced or expires, and no slot gets an erase block. With a plan and a slot forced off, a descriptor is replaced when the slot has a burst in the next time slot as well, because plan issues that burst's descriptor in unit ``BMCD_ISSUE_OFFSET`` of the current time slot, before the unit holding the current start reaches post. Otherwise it expires when that unit arrives. Either way the erasure enters the queue during time-base unit ``BMCD_ISSUE_OFFSET`` of the burst's own time slot, unless the expiry checks wait for the erasure queue. A descriptor pending in a slot marked for a flush is sent by the flush block instead, as `Reset and re-lock`_ states.

Lookups
-------

``term_req`` is asserted in the cycle after ``desc_valid``, and the word is used ``BMCD_TERM_LATENCY`` cycles later. Each lane looks up its next slot's phase word once per block. When both lanes ask in one cycle lane 0 goes first and lane 1 asks in the next cycle. The word is taken from ``phase_word`` one cycle after ``phase_req``.

Reset and re-lock
-----------------

Reset clears the corner-turn state, the lane schedules, every pending and open bit and every context valid bit, so every slot restarts with zero histories, a zero NCO and no descriptor. No output is valid during reset or in the first cycle after it. The first unit after reset is handed over at the first swap, with its unwritten tick positions processed as absent samples.

At ``frame_relock`` in cycle ``R`` every slot whose context has been written since reset, by any block including a flush block, or whose next descriptor is pending, is marked for a flush. The marks do not depend on ``slot_enable``. A marked slot gets a flush block in place of its next block. The unit in progress is the last one a lane took in cycle ``R`` or earlier. A slot of its list with a read cycle ``F_n`` after ``R`` is flushed in that unit, and a slot read in cycle ``R`` or earlier keeps its block. Every marked slot that was not flushed in the unit in progress is listed in the next unit that the lane takes and flushed there, whatever ``slot_enable`` says. A mark is cleared in the decision cycle ``F_n + 2`` of the slot's flush block, unless a ``frame_relock`` comes in that same cycle, which keeps it. A ``frame_relock`` in ``F_n`` or ``F_n + 1`` of a flush block therefore leaves no new mark. The block has then read everything that the slot holds and sends it, so nothing is lost.

A forced-off slot is therefore flushed in the first unit that its lane takes after ``R``, if it is marked, and it sends its markers like any other slot. A forced-on slot is listed in every unit, so it is flushed in the unit in progress when it is read after ``R``, and otherwise in the next unit. A forced-on slot that was never processed and has no pending descriptor is not marked and gets an ordinary block, which sends nothing while the slot is closed. A lane that is still busy at the arrival of the next unit takes that unit as described in `Lane schedule`_, and its list then holds the marks present in its ``H``. A flush block reads the slot's context and next descriptor as usual but sends no sample and closes the slot. It sends the current descriptor as a marker with ``RELOCK`` set, and with ``ERASE`` as well if its opening marker was still pending. It then clears the current descriptor, the pending marker and any pending word. The rate, the NCO phase and word and the filter histories are kept. If a next descriptor is pending, the block then sends it with ``RELOCK`` and ``ERASE`` in its next beat and clears it. A slot that holds both therefore gets two markers in one flush block, the current descriptor's first. A marked slot without either sends nothing. The stream definitions give the meaning of these markers downstream.

The lanes take the pending bits in the ``frame_relock`` cycle, while a descriptor takes ``BMCD_TERM_LATENCY + 1`` cycles from ``desc_valid`` to its store. A descriptor that post received before ``frame_relock`` and had not stored by then is therefore given ``RELOCK`` and ``ERASE`` at its store and leaves through the erasure queue, because its burst was never opened. The ``smoke/post`` test ``relock_intake`` sends five descriptors in the five cycles before ``frame_relock`` and checks that each one leaves as such a marker, while the descriptors that the slots already hold are flushed as usual.

Every flush must end before plan stores a new descriptor in the slot, because that descriptor would replace a pending one that still owes its marker, or be erased in its place. The first descriptor that plan issues after a re-lock is for the new frame's time slot 1, at least one unit after ``frame_relock``. Slot enables are low at the first hand-over after the re-lock, so that unit holds flush blocks only. A flush block takes 5 cycles, so a lane finishes its 32 flush blocks 160 cycles after the hand-over, which itself comes about 155 cycles after ``frame_relock``. The bound checker flags a descriptor stored for a slot whose flush is still owed.

A re-lock can hand a unit to the lanes while they still process the previous one. The lanes then finish the old unit and take the newest pending one, and a unit that was overtaken is not processed. Reads of a buffer that the writer has reached return the new data. This loses or corrupts samples only in the units around a re-lock, whose bursts are erased anyway.
