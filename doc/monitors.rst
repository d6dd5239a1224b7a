Timing monitors and reports
===========================

Terminals correct their transmit clocks from the timing errors that the block measures on board. ``bmcd_tmon`` measures every synchronization and acquisition burst with one of eight time-shared monitor contexts, and ``bmcd_rpt`` averages the synchronization measurements of each terminal over a correction period and sends the timing reports on ``m_report_*``. The method is the tone-based timing detector of *Clock and Carrier Synchronization in FDMA/TDM Satellite Systems*, applied to the matched-filter output at two samples per symbol.

Every figure below is exact integer arithmetic, so a reference model that follows this page reproduces every bit of the measurement stream and of the report stream. ``>>`` is an arithmetic shift right (floor), ``mod`` returns a value in ``[0, m)``, and ``wrap16(x)`` is ``x mod 65536`` read as a 16-bit two's complement number.

Synchronization pattern
-----------------------

Synchronization and acquisition bursts carry symbols that alternate in sign, ``+a, -a, +a, -a`` from the burst's first symbol on. After the matched filter the pattern is ``a cos(pi (t - tau) / T)``, whose energy lies in two tones at plus and minus half the symbol rate. An acquisition burst ends in a 32-symbol unique word instead of the pattern. Symbol ``i`` of the word (0 sent first) is ``+a`` when bit ``i`` of ``BMCD_UNIQUE_WORD = 0x2D766F08`` is 0 and ``-a`` when it is 1. The word was chosen by a random search for the lowest partial correlation against itself and the preceding pattern. At any shift of 1 to 16 symbols the correlation is at most 4 of 32.

The bound on the RMS timing error of one burst of ``m`` pattern symbols at ``Es/N0`` is ``1 / (2 pi * 0.5 * sqrt(2 m Es/N0))`` of a symbol. For 128 symbols at 10 dB this is 0.63% of a symbol, so a single burst can meet the 1% limit of the requirements, and the limit applies to every burst.

Measurement
-----------

A context takes the samples of its slot and numbers them by their position ``n`` in half symbols from the burst's first on-time sample. For a sample with tag ``(f, t)`` and a burst that starts at ``(f_b, b)`` with rate code ``r``, the distance ``d`` in ticks uses the frame lengths ``F_g`` of the time base description:

.. code-block:: text

   d = t - b                    if f = f_b
   d = t - b - F_(f_b - 1)      if f = (f_b - 1) mod 256
   d = t - b + F_(f_b)          if f = (f_b + 1) mod 256
   n = d >> r

A sample whose frame is none of the three is ignored. The measured region of a burst of ``len`` symbols starts at symbol ``s0`` and holds ``m`` symbols. It is split into halves of ``h = m >> 1`` and ``m - h`` symbols.

.. list-table:: Measured region
   :header-rows: 1

   * - Burst type
     - ``s0``
     - ``m``
     - Context closes at
   * - Synchronization
     - 0
     - ``len``
     - ``n = 2 len - 1``
   * - Acquisition
     - 8
     - ``len - 48``
     - ``n = 2 len + 14``

The acquisition region keeps 8 symbols away from the unique word and from the burst start for any offset of up to 8 symbols, so it holds pattern only. An acquisition burst must be at least 64 symbols long, and a shorter one gives a result flagged outside the window.

Every sample with ``2 s0 <= n < 2 (s0 + m)`` is added to the tone sums of the first half when ``n < 2 (s0 + h)`` and of the second half otherwise, with the 16-bit I and Q taken as signed integers:

.. list-table:: Tone sums
   :header-rows: 1

   * - ``n mod 4``
     - Update
   * - 0
     - ``E += r_n``
   * - 1
     - ``O += r_n``
   * - 2
     - ``E -= r_n``
   * - 3
     - ``O -= r_n``

``E1``, ``O1``, ``E2`` and ``O2`` are complex sums of 24 bits per rail, and ``E = E1 + E2``, ``O = O1 + O2``. The tone sums ``P = sum r_n exp(-j pi n / 2)`` and ``Q = sum r_n exp(+j pi n / 2)`` follow without a multiplier:

.. code-block:: text

   P = (E_I + O_Q) + j (E_Q - O_I)
   Q = (E_I - O_Q) + j (E_Q + O_I)

``P1``, ``Q1`` and ``P2``, ``Q2`` are formed the same way from the half sums.

CORDIC
------

One pipelined vectoring CORDIC serves all eight contexts. It takes signed ``x`` and ``y`` of 26 bits, works on 28 bits and returns the angle ``A`` in units of 2^-16 turn and the magnitude ``M``:

.. code-block:: text

   if x0 < 0:  x = -x0, y = -y0, z = 32768
   else:       x =  x0, y =  y0, z = 0
   for i = 0 .. 13:
     if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), (z + T[i]) mod 65536
     else:       x, y, z = x - (y >> i), y + (x >> i), (z - T[i]) mod 65536
   A = z,  M = x

   T[0..13] = 8192 4836 2555 1297 651 326 163 81 41 20 10 5 3 1

The three updates of an iteration use the values from before it. ``M`` carries the CORDIC gain of about 1.6468. A job takes 15 cycles, and one job can start every cycle.

Results
-------

A burst's results are:

.. code-block:: text

   fraction  = wrap16(A(Q) - A(P))                                   2^-16 symbol
   D         = wrap16((A(P2) + A(Q2)) - (A(P1) + A(Q1)))
   frequency = sat16((D * R(m) + 2048) >> 12)   for m >= 16, else 0    2^-20 cycle per symbol
   R(m)      = round(65536 / m)
   level     = M(P) + M(Q)

The fraction is the timing error, positive when the terminal is late. The code -32768 stands for half a symbol, early or late alike. ``D`` is twice the change of carrier phase between the half centres, which lie ``m / 2`` symbols apart, so the frequency is unambiguous up to ``1 / (2 m)`` cycle per symbol (0.0039 for 128 symbols). A pattern of amplitude ``a`` on the rails gives a level of about ``3.29 a m``. A burst is reported missed with cause no signal when ``level < m * cfg_signal_level``.

Unique word
-----------

A context of an acquisition burst also correlates its on-time samples with the unique word at the 21 whole-symbol offsets ``d`` from -10 to 10. With ``k = n / 2`` for an on-time sample and ``j = k - (len - 42)``, every on-time sample with ``0 <= j <= 51`` updates each candidate ``c = d + 10`` for which ``0 <= j - c <= 31``:

.. code-block:: text

   C[c] += r_k    when bit (j - c) of BMCD_UNIQUE_WORD is 0
   C[c] -= r_k    when it is 1

Each ``C[c]`` is complex with 22 bits per rail. The context closes at symbol ``len + 7``, so candidates 19 and 20 see 31 and 30 of the 32 word symbols. The candidates beyond ±8 serve only to recognise bursts outside the window.

The CORDIC gives ``M(C[c])`` for every candidate. The peak ``c*`` is the lowest index with the largest magnitude, and ``M_before`` and ``M_after`` are the magnitudes of its neighbours, 0 beyond candidates 0 and 20. The peak alone cannot tell a burst half a symbol late from one half a symbol early, so the whole-symbol offset is decided with the fraction:

.. code-block:: text

   d* = c* - 10
   offset = d* + 1   if fraction < -24576 and M_after > M_before
            d* - 1   if fraction >  24576 and M_after <= M_before
            d*       otherwise

The peak can fall on the wrong whole symbol only when the burst lies nearly half a symbol off the grid, and then the larger neighbour shows the side reliably. Closer to the grid the neighbours are too alike to decide, so the fraction must exceed three eighths of a symbol before the offset moves.

The burst's timing is ``offset + fraction``. The window holds timings from -8.25 to 8.25 symbols, and a burst is flagged outside it when any of the following holds:

.. code-block:: text

   beyond  = offset > 8  or  offset < -8
          or (offset =  8 and fraction >  16384)
          or (offset = -8 and fraction < -16384)

   S  = M(C[c*]) + max(M_before, M_after)
   L1 = M(P1) + M(Q1)
   L2 = M(P2) + M(Q2)
   weak = S * h < 2 * cfg_uw_threshold * L1
       or S * (m - h) < 2 * cfg_uw_threshold * L2

   outside = beyond or weak or len < 64

The pair sum ``S`` adds the peak and its larger neighbour, because a burst half a symbol off the grid splits the word between two candidates. The threshold compares the mean of the pair with the level per symbol of each half of the measured region (``h = m >> 1`` as above). A burst more than 8 symbols off moves pattern out of one end of the measured region, which lowers the whole-burst level, but the other half keeps its full level and decides the flag.

An acquisition burst must also carry signal in each half of its measured region. It is reported with cause no signal when it fails the level test of `Results`_ or when either half falls short:

.. code-block:: text

   L1 < h * cfg_signal_level   or   L2 < (m - h) * cfg_signal_level

Such a burst is flagged outside the window as well, because its pattern can have left one half of the measured region, which also makes the ratio of that half meaningless. Its beat is counted in both ``stat_no_signal`` and ``stat_outside``.

The flags cover the offsets as follows:

.. list-table::
   :header-rows: 1

   * - Offset of the burst
     - Outcome
   * - Within ±8.25 symbols
     - Reported at the right whole symbol, with the fraction
   * - 8.25 to 10.5 symbols
     - Flagged by ``beyond``, because the peak lies on a candidate past ±8, or on ±8 with the fraction pointing out
   * - 10.5 to 16 symbols
     - Flagged by ``beyond`` or ``weak``, or with cause no signal when one half has lost its pattern. At Es/N0 10 dB an in-window burst gives a ratio ``S * h / (2 L1)`` and ``S * (m - h) / (2 L2)`` of about 7 or more, so the default threshold is 6
   * - More than 16 symbols
     - Flagged by ``weak`` or ``beyond``, or with cause no signal when one half has lost its pattern

Exactly ±8 symbols lies inside the window and ±8.5 outside it. Within a few hundredths of a symbol of ±8.25 the noise on the fraction decides.

Jobs and latency
----------------

A context closes when it sees a sample of its slot at or beyond its closing position. Each closed context issues its CORDIC jobs in consecutive cycles: the 21 candidates ``C[0]`` to ``C[20]`` for an acquisition burst, then ``P1``, ``Q1``, ``P2``, ``Q2``, ``P`` and ``Q``. An acquisition burst therefore issues 27 jobs and a synchronization burst 6. A context closed by a re-lock, an abort marker or a time-out, or an acquisition burst shorter than 64 symbols, issues one empty job. The result beat appears on ``m_meas_*`` 21 cycles after the last job is issued. Eight acquisition bursts that close together are all written within 240 cycles, inside the 320 cycles of ``BMCD_MONITOR_TAIL``.

``bmcd_tmon`` registers each lane beat and ``frame_relock`` once before it acts on them. The cycles below count a lane beat in the cycle ``m`` in which it is on ``s0_*`` or ``s1_*``, which is the cycle in which it leaves post, and ``frame_relock`` in the cycle ``R`` in which it is high. A marker is evaluated in ``m + 1``, where it takes a context or enters the miss queue. A sample is evaluated in ``m + 1``, where it restarts the time-out of the contexts of its slot, and its position is compared with the measured region and the closing position in ``m + 2``. A context that closes in cycle ``x`` counts as closed from ``x + 1``.

.. list-table:: Monitor timing
   :header-rows: 1

   * - Event
     - Context closed in
     - First job at the earliest
     - Beat on ``m_meas_*`` at the earliest
   * - Closing sample of a synchronization burst
     - ``m + 2``
     - ``m + 4``
     - ``m + 30``
   * - Closing sample of an acquisition burst of 64 symbols or more
     - ``m + 2``
     - ``m + 4``
     - ``m + 51``
   * - Closing sample of an acquisition burst shorter than 64 symbols
     - ``m + 2``
     - ``m + 4``
     - ``m + 25``
   * - Abort marker naming the burst
     - ``m + 1``
     - ``m + 3``
     - ``m + 24``
   * - ``frame_relock``
     - ``R + 1``
     - ``R + 3``
     - ``R + 24``
   * - Time-out, the slot's last beat evaluated in ``c``
     - ``c + 1024``
     - ``c + 1026``
     - ``c + 1047``
   * - Marker reported missed at once
     - Takes none, enters the miss queue in ``m + 1``
     - None
     - ``m + 3``

In every cycle in which no job is issued, or in which the job issued is the last one of its context, the scheduler picks the lowest-numbered context that counts as closed in that cycle and has not issued its jobs. That context issues its first job in the next cycle. A context that closes in cycle ``x`` therefore issues its first job in cycle ``x + 2`` when the scheduler is free in ``x + 1``, and a context that issues ``n`` jobs from cycle ``j`` on has its beat on ``m_meas_*`` in cycle ``j + n + 20``. A context that closes while others issue their jobs waits, and a lower-numbered context that closes later can still go ahead of it. The earliest cycles of the table hold when no other context is waiting or issuing jobs, and for a miss when the rules of `Measurement stream`_ let it leave at once.

When two events meet in one cycle, the block decides as follows:

- A context that ``frame_relock``, an abort marker or a time-out closes in the cycle in which its closing sample would close it is closed as by the re-lock. Its burst is reported missed with cause relock after one empty job. With ``frame_relock`` in ``R`` this applies to a closing sample that left post in ``R - 1``, and with an abort marker that leaves post in ``m`` to a closing sample of the same burst that left in ``m - 1``. A time-out never meets a closing sample, because the sample restarts the count.
- A marker evaluated in ``R + 1``, the cycle in which ``frame_relock`` acts, loads its context, and the pulse leaves that context open. The pulse closes only the contexts loaded in ``R`` or earlier that have not closed.
- ``frame_relock`` and abort markers leave alone the contexts that have already closed, the jobs they still have to issue and the misses in the queue.
- Contexts that count as closed in the same cycle issue their jobs in increasing context order.
- A context result and a miss that could both leave in one cycle do not meet on ``m_meas_*``. The result leaves and the miss waits, as `Measurement stream`_ describes.

A context whose result beat is on ``m_meas_*`` in cycle ``t`` can take the marker of a burst that leaves post in cycle ``t - 1`` or later. Loading a context clears its tone sums and its 21 unique-word candidates and restarts its time-out count, and the new burst takes the samples of its slot that leave post after its marker. Nothing of the previous burst reaches the new one. That burst stopped adding to the sums and candidates when it closed, every one of its jobs was issued before its result beat, and the scheduler does not pick the context again until the new burst closes.

Contexts
--------

There are eight contexts. An opening marker of a synchronization or acquisition burst takes the lowest context whose bit in the 8-bit free mask is set, and it is free again in the cycle in which its result beat is on ``m_meas_*``, so a context never holds two bursts. When both lanes bring a marker in one cycle lane 0 is served first. Two contexts can hold bursts of one slot at once, because a burst's marker arrives before the previous burst's context has closed. Each context takes only the samples of its own region.

A marker is not given a context, and its burst is reported missed at once, in these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Cause
   * - ``PLAN_ERROR`` flag set
     - plan error (4)
   * - ``RELOCK`` and ``ERASE`` flags set, ``PLAN_ERROR`` clear
     - relock (5)
   * - ``ERASE`` flag alone
     - plan error (4)
   * - No context free
     - no monitor (6)

``frame_relock`` closes every open context, and its burst is reported missed with cause relock. With ``frame_relock`` in cycle ``R``, and the beats counted in the cycles in which they leave post as in `Jobs and latency`_, a burst near a re-lock ends as follows:

- A burst whose closing sample leaves post in cycle ``R - 2`` or earlier has closed before the pulse and gets its normal outcome (measured, no signal or outside).
- A burst whose opening marker left post in cycle ``R - 1`` or earlier and whose closing sample leaves in cycle ``R - 1`` or later, or never, is closed by the pulse and reported missed with cause relock.
- A burst whose descriptor reached post before the pulse, and whose opening marker leaves post in cycle ``R`` or later, takes a context that the pulse leaves open. Its marker came from a block read in cycle ``R`` or earlier, so its slot is flushed in the next unit at the latest, well before its closing sample is due. The abort marker of that flush closes the context, and the burst is reported missed with cause relock. Bursts planned after the re-lock are measured as usual.
- A burst whose marker leaves with ``RELOCK`` and ``ERASE`` (flush of a burst never opened, erasure run) takes no context and is reported missed with cause relock at once.

The result beat of a context closed in any of these ways is served by the rules of `Jobs and latency`_. A context that sees no beat of its slot for 1,024 cycles is closed the same way, because its stream has stopped (a re-lock or a slot forced off). The ``COEF_ERROR`` flag and the sample marks do not change the measurement. Markers of data and empty bursts are ignored.

The time-out count starts with the opening marker. Every valid beat of the slot restarts it, whether a sample or a marker of any type and flags, and whether or not the context takes it. If the context evaluates the slot's last beat in cycle ``c`` (the beat left post in ``c - 1``, and for the opening marker ``c`` is the cycle of the load) and evaluates none in cycles ``c + 1`` to ``c + 1024``, it is closed in cycle ``c + 1024``, so a beat evaluated in that cycle keeps it open. The beat of a timed-out burst is the same as after ``frame_relock``. It carries cause relock and the fields of the descriptor, with the outside flag, offset, fraction and frequency zero, also for an acquisition burst shorter than 64 symbols. It is a context result, so it is served with the other closed contexts as described in `Jobs and latency`_, and it goes ahead of the misses waiting in the queue.

A marker with ``RELOCK`` alone is the abort marker of a re-lock flush. It takes no context and gives no beat of its own. If a context still measures the burst it names (same slot, frame and time slot), that context is closed and its burst is reported missed with cause relock. Otherwise the burst's beat has been sent or is on its way, and the marker is ignored. In this way a burst opened between ``frame_relock`` and the flush is closed as well, and a burst that was measured before the re-lock is not reported twice.

Measurement stream
------------------

``bmcd_tmon`` sends one beat on ``m_meas_*`` for every synchronization and acquisition marker it receives, abort markers excepted, at most one beat per cycle and without backpressure. Context results go first. Markers reported missed at once wait in a queue of 64 and leave at most one in every four cycles, so that ``bmcd_rpt`` keeps up with them (an entry update takes three cycles). The queue holds an erased marker for every slot even if none has left yet, so a re-lock that erases the synchronization bursts of all 64 slots at once loses none of them.

A miss enters the queue in the cycle ``m + 1`` in which its marker is evaluated (see `Jobs and latency`_), lane 0 first when both lanes bring one. Misses leave in the order in which they entered. A miss whose marker left post in cycle ``m`` is on ``m_meas_*`` in the first cycle ``t`` from ``m + 3`` on in which no context result is on ``m_meas_*``, no other miss was on ``m_meas_*`` in cycles ``t - 3`` to ``t - 1``, and every miss that entered before it has left. When no result comes between them, the last of ``k`` misses queued at once leaves ``4 (k - 1)`` cycles after the first. A miss finds the queue full when 64 misses are queued at the start of cycle ``m + 1``, that is, misses that entered before ``m + 1`` and are not on ``m_meas_*`` in ``m + 1`` or earlier. For a miss of lane 1, a miss of lane 0 that enters in the same cycle counts as well. A miss that finds the queue full is lost. It gives no beat and is counted in ``stat_lost`` from cycle ``m + 2``. An accepted plan never causes it. Fields a beat does not use are zero, and so are the offset, fraction and frequency of a missed burst and of an acquisition burst flagged outside the window.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_meas_valid``
     - 1
     - A beat is present
   * - ``m_meas_type``
     - 2
     - Burst type, 2 synchronization or 3 acquisition
   * - ``m_meas_cause``
     - 3
     - 0 measured, or the cause of a miss (``BMCD_CAUSE_*``)
   * - ``m_meas_outside``
     - 1
     - Acquisition burst flagged outside the window
   * - ``m_meas_terminal``
     - 12
     - Terminal of the descriptor
   * - ``m_meas_frame``
     - 8
     - Frame number of the descriptor
   * - ``m_meas_slot``, ``m_meas_time_slot``
     - 6, 5
     - Slot and time slot of the descriptor
   * - ``m_meas_offset``
     - 5
     - Whole-symbol offset of an acquisition burst, signed
   * - ``m_meas_fraction``
     - 16
     - Fraction, signed, 2^-16 symbol
   * - ``m_meas_frequency``
     - 16
     - Residual frequency, signed, 2^-20 cycle per symbol

Reports
-------

``bmcd_rpt`` keeps two banks of 4,096 accumulator entries, one entry per terminal, each behind ``bmcd_ram_sp``. The banks alternate by correction period. The first ``frame_start`` after reset opens a period in bank 0. A period holds ``cfg_period_frames`` frames (0 reads as 1 and values above 128 as 128, sampled when the period opens), and the ``frame_start`` after its last frame closes it and opens the next period in the other bank. A closed period stays in its bank until the bank has been drained. The open period runs on into more frames only while the other bank still holds a period that has not been drained, as `Drain`_ describes. A period therefore always opens in an empty bank, and at most one bank holds a closed period.

.. list-table:: Accumulator entry
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - First fraction of the period
   * - 39:16
     - Sum of the wrapped differences of later fractions from the first, signed
   * - 63:40
     - Sum of residual frequencies, signed
   * - 71:64
     - Measurement count
   * - 79:72
     - Missed count
   * - 82:80
     - Cause of the last miss

The frame in progress is the frame of the latest ``frame_start``. Frame numbers have 8 bits and advance by one at every ``frame_start``, re-locks included. A synchronization beat of frame ``n`` goes to the bank of the period that has run that frame, and ``bmcd_rpt`` finds that period from the beat's age ``k = (p - n) mod 256``, where ``p`` is the number of the frame in progress. A beat of age 0 to 254 is read as the frame that started ``k`` frame starts before the frame in progress, that is, the latest started frame with that number. The periods are measured in frame starts by three counters that stop at 255:

- ``O``, the frame starts since the ``frame_start`` that opened the open period (0 in its first frame)
- ``N``, the frame starts since the closed period's last frame started (1 in the frame that its closing ``frame_start`` starts)
- ``F``, the frame starts since the closed period's first frame started

The beat is placed in the open period when ``k <= O``. Otherwise it is placed in the closed period when ``N <= k <= F``, as long as that period's drain has not started. A period that has run 255 frames or more therefore takes every beat of age 0 to 254. A beat is read as its own frame when it reaches the head of the input queue, or becomes due in the next-frame queue, less than 255 frame starts after its own frame started.

A synchronization beat of age 255, which is of the frame after the frame in progress, is not placed on arrival. When it reaches the head of the input queue it is moved, without an entry access, to a next-frame queue of 8 beats, and the input queue moves on. Once the next ``frame_start`` has counted, the beats of the next-frame queue are placed ahead of the head of the input queue, oldest first, by the rule above with the new frame in progress counted. Each therefore goes to the open period when the new frame is one more frame of it, and to the period that the new frame opens otherwise. Plan issues time slot 0 of a frame during the last time slot of the frame before, so the misses of those bursts that are reported at once arrive ahead of their frame. Every beat of the next frame is the outcome of a synchronization burst of time slot 0 of that frame, and the monitor check of the plan allows at most eight of those, so the next-frame queue does not fill under an accepted plan. When it is full, a beat of the next frame waits at the head of the input queue, and every beat behind it waits as well, until the queue has room. Acquisition beats are never moved.

Any other synchronization beat is late, and so is every synchronization beat before the first ``frame_start`` after reset. A late beat is dropped and counted in ``stat_late``. Each placed beat costs one read-modify-write of its terminal's entry:

.. code-block:: text

   measured, count = 0:         first = fraction, sum_d = 0, sum_f = frequency, count = 1
   measured, 0 < count < 255:   sum_d += wrap16(fraction - first), sum_f += frequency, count += 1
   measured, count = 255:       no change
   missed:                      missed = min(missed + 1, 255), cause = the beat's cause

An entry found with zero counts is new in the period, and its terminal is appended to the bank's touched list (4,096 words of 12 bits behind ``bmcd_ram_sp``). Beats wait in an input queue of 32. A placed synchronization beat takes three cycles, and any other beat takes one. ``bmcd_tmon`` sends misses no faster than one in four cycles, so on top of them the queue only has to hold the eight context results that can arrive back to back, and it does not fill under an accepted plan. A beat that finds it full is lost and counted in ``stat_lost``, by the rule of `Record timing`_.

Drain
-----

The closed bank is drained from the 8,193rd cycle after the later of the ``frame_start`` that closed its period and the last cycle of an erasure run of ``bmcd_plan`` (``plan_erasing``, see `Record timing`_). Every synchronization beat must therefore reach the head of the input queue within 8,192 cycles after the later of the two. The erasure run that follows a re-lock sends its misses one per 8 cycles of planned entries and can last far longer than that. Re-locks that come before the run of the one before has ended keep the run going, and the closed bank waits for as long as they do. The drain reads the touched list in order, two cycles per terminal, and each acquisition record taken while it runs delays it by two more cycles. For each terminal it reads the entry, writes it back as zero and forms the averages with a reciprocal table ``Rc(c) = round(65536 / c)`` for ``c`` from 1 to 255:

.. code-block:: text

   fraction  = wrap16(first + ((sum_d * Rc(count) + 32768) >> 16))
   frequency = sat16((sum_f * Rc(count) + 32768) >> 16)

A terminal with only misses is reported with count 0, fraction 0 and frequency 0. The drain then empties the list, and the bank is ready for its next period.

A period that has run its frames ends only when the other bank has been drained. Otherwise it runs on and takes the following frames as well, and it ends at the first ``frame_start`` after that drain has ended. No beat ever waits for a drain, and each report carries the first frame of its own period. The drain of a full bank of 4,096 terminals ends 8,194 cycles after its start at the earliest, which is 16,387 cycles after the later of the ``frame_start`` that closed its period and the last cycle of an erasure run before the start. A period therefore never runs on when its closing ``frame_start`` comes at least 16,388 cycles after the later of its opening ``frame_start`` and the last cycle of an erasure run before the drain of the other bank starts. Add two cycles for every acquisition record taken during that drain, the cycles in which the hold rule stops it, and up to three cycles for each beat of the closed period that meets its start. Without a re-lock three frames of the shortest length (18,240 cycles) are enough. Early strobes and long erasure runs make periods run on, and `Record timing`_ gives the cycles. A period runs on for as long as re-locks keep an erasure run going, with no bound on its frames, and its beats are placed by the ages of `Reports`_.

After reset ``bmcd_rpt`` writes zero to every entry of both banks, which takes 4,096 cycles. Beats wait in the input queue until the sweep has ended. The plan is empty after reset, so no burst can be measured that early.

Report records
--------------

Each record is two beats on ``m_report_*``, and ``tlast`` is asserted on the second. A drained terminal gives a timing report. Every acquisition beat gives an acquisition record at once, without a bank. Records wait in a queue of 16 records and leave in the order in which they entered it. A record holds its place until its ``tlast`` beat is transferred. The drain and the monitors are never stalled by the formatter. While the formatter takes records, new records wait for room and the drain runs at the output rate, so a record is dropped only when the formatter has held ``m_report_tready`` low, in the same cycle or in one of the six cycles before. The exact rules follow in `Record timing`_.

.. list-table:: Beat 0
   :header-rows: 1

   * - Bits
     - Timing report
     - Acquisition record
   * - 1:0
     - 1
     - 2
   * - 13:2
     - Terminal
     - Terminal
   * - 21:14
     - First frame of the period
     - Frame of the burst
   * - 24:22
     - Cause of the last miss, 0 without misses
     - Cause
   * - 25
     - 0
     - Outside the window
   * - 31:26
     - 0
     - 0
   * - 39:32
     - Measurement count
     - Slot in 37:32
   * - 47:40
     - Missed count
     - Time slot in 44:40
   * - 63:48
     - Average fraction
     - Fraction

.. list-table:: Beat 1
   :header-rows: 1

   * - Bits
     - Timing report
     - Acquisition record
   * - 15:0
     - Average residual frequency
     - Residual frequency
   * - 20:16
     - 0
     - Whole-symbol offset, signed
   * - 63:21
     - 0
     - 0

Reports of a period leave in the order of their terminals' first beats in it. The output follows the AXI4-Stream rules.

Record timing
-------------

The cycle in which a record is offered to the record queue, and whether it is dropped, follow from the beats on ``s_meas_*``, the ``frame_start`` pulses and ``m_report_tready`` by the rules below. A beat on ``s_meas_*`` in cycle *m* is in the input queue from cycle *m* + 1 unless the queue holds 32 beats at the start of cycle *m*. In that case the beat is lost, also when the head is taken in cycle *m*, because the room is judged before the take. A lost beat changes no entry and gives no record, and ``stat_lost`` counts it from cycle *m* + 1.

The head of the input queue is taken in cycle *c* when the reset sweep has ended, no synchronization beat was placed in cycle *c* - 1 or *c* - 2, the next-frame queue holds no due beat at the start of *c*, and the condition of its kind holds:

.. list-table::
   :header-rows: 1

   * - Head beat
     - Taken in cycle *c* when
     - Outcome
   * - Acquisition
     - No timing report is offered in *c*, no acquisition beat was taken in *c* - 1, and the hold rule below does not apply in *c*
     - Its record is offered in *c*
   * - Synchronization, of the next frame
     - The next-frame queue holds fewer than 8 beats at the start of *c*
     - Moved to the next-frame queue in *c*, no entry access
   * - Synchronization, late
     - Always
     - Counted in ``stat_late`` from *c* + 1
   * - Synchronization, in a period
     - Always
     - Its entry is read in *c* and written in *c* + 2

The bank, the lateness and the frame of a beat are decided from the frame in progress and the counters of `Reports`_ at the start of cycle *c*. A ``frame_start`` or a drain start in cycle *c* counts from cycle *c* + 1. A move and a late beat touch no entry and take only their own cycle, so the next head can be taken in *c* + 1.

A beat moved in cycle *m* is due from cycle *f* + 1, where *f* is the cycle of the first ``frame_start`` in *m* or later. In a cycle *c* in which the next-frame queue holds a due beat, its oldest beat is taken instead of the head of the input queue when no synchronization beat was placed in *c* - 1 or *c* - 2, and it is placed or counted late by the rows of a synchronization beat above. No beat is moved while a due beat waits, so the queue never holds due beats and beats that are not due at once. Beats of the next-frame queue never go to the closed bank, so they do not affect a drain except through the cycles in which they are taken.

The ``frame_start`` in cycle *f* ends the open period when the period has run at least its ``cfg_period_frames`` frames and the other bank holds no period whose drain ends in *f* or later. Otherwise the frame that starts in *f* is one more frame of the open period. A bank holds its period from the ``frame_start`` that ends it until the end cycle *e* of its drain.

The closed bank is ready for its drain in cycle *c* when *c* is *f* + 8,193 or later, with *f* the ``frame_start`` that ended its period, and ``plan_erasing`` was low in each cycle from *c* - 8,192 to *c* - 1. A bank is thus ready from cycle *r* + 8,193, where *r* is the later of *f* and the last cycle before the drain starts in which ``plan_erasing`` is high. The drain starts in the first cycle *s* in which the bank is ready, no synchronization beat placed in *s* - 2 or *s* - 1 is written to that bank and none is placed in it in *s*. ``plan_erasing`` high in *s* or later does not affect a drain that has started. The touched list is read only in cycles *s* + 1, *s* + 3, *s* + 5 and so on. The next terminal is read in the first of these cycles in which no acquisition beat is taken, none was taken in the cycle before, and the hold rule does not apply. The terminal read in cycle *i* gives a timing report offered in cycle *i* + 5. A drain runs from its start cycle *s* to its end cycle *e*, both included, and ends 3 cycles after its last read. A period in which no beat reached its bank leaves an empty list, and its drain reads nothing, offers no record and ends in *s* + 1. From *e* + 1 on the bank's list is empty, its drain counts as ended, and a ``frame_start`` can end the open period. The least period length of `Drain`_ makes every drain end before the ``frame_start`` that would end the next period, so that no period runs on.

Hold rule. In cycle *c*, if ``m_report_tready`` was high in cycle *c* - 1 and the records held in the queue at the start of *c*, plus the timing reports read before *c* and not yet offered, number 16 or more, no terminal is read and no acquisition beat is taken in *c*.

A record offered in cycle *c* is queued if fewer than 16 records are held at the start of *c*, that is, queued in earlier cycles and not completed by a ``tlast`` transfer in an earlier cycle. Its first beat can be on ``m_report_*`` from cycle *c* + 1. Otherwise the record is dropped. ``stat_dropped`` counts it from cycle *c* + 1, and ``stat_drop_event`` is high in cycle *c* + 1. A timing report and an acquisition record are never offered in the same cycle.

Ports
-----

.. code-block:: text

   bmcd_tmon
     input                    clk, rst_n
     input                    s0_valid, s1_valid          post lanes 0 and 1
     input                    s0_marker, s1_marker
     input  [5:0]             s0_slot, s1_slot
     input  [25:0]            s0_tag, s1_tag
     input  [1:0]             s0_rate, s1_rate
     input                    s0_on_time, s1_on_time
     input  [31:0]            s0_data, s1_data
     input                    s0_saturated, s1_saturated
     input                    s0_coef_error, s1_coef_error
     input  [BMCD_DESC_W-1:0] s0_desc, s1_desc
     input                    frame_relock                from bmcd_plan
     input  [71:0]            frame_lengths               from bmcd_plan, F_g in bits 18 (g mod 4) + 17 : 18 (g mod 4)
     input  [15:0]            cfg_signal_level
     input  [5:0]             cfg_uw_threshold
     output                   m_meas_valid                to bmcd_rpt
     output [1:0]             m_meas_type
     output [2:0]             m_meas_cause
     output                   m_meas_outside
     output [11:0]            m_meas_terminal
     output [7:0]             m_meas_frame
     output [5:0]             m_meas_slot
     output [4:0]             m_meas_time_slot
     output [4:0]             m_meas_offset
     output [15:0]            m_meas_fraction
     output [15:0]            m_meas_frequency
     input                    stat_clear_measured, stat_clear_no_monitor,
                              stat_clear_no_signal, stat_clear_outside, stat_clear_lost
     output [31:0]            stat_measured, stat_no_monitor, stat_no_signal,
                              stat_outside, stat_lost

   bmcd_rpt
     input                    clk, rst_n
     input                    s_meas_*                    as m_meas_* of bmcd_tmon
     input                    frame_start                 one-cycle pulse at every frame start, re-locks included
     input  [7:0]             frame_number                number of the frame that starts, with frame_start
     input  [7:0]             cfg_period_frames
     input                    plan_erasing                status_erasing of bmcd_plan, high while an erasure run is active
     output                   m_report_tvalid
     input                    m_report_tready
     output [63:0]            m_report_tdata
     output                   m_report_tlast
     input                    stat_clear_dropped, stat_clear_late, stat_clear_lost
     output [31:0]            stat_dropped, stat_late, stat_lost
     output                   stat_drop_event             one-cycle pulse per dropped report

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Counts
   * - ``stat_measured``
     - Beats with cause 0 that are not flagged outside the window
   * - ``stat_no_monitor``
     - Markers that found no free context
   * - ``stat_no_signal``
     - Beats with cause no signal
   * - ``stat_outside``
     - Acquisition beats flagged outside the window
   * - ``stat_lost`` (tmon)
     - Missed markers lost because the miss queue was full, never under an accepted plan
   * - ``stat_dropped``
     - Records dropped because the report queue was full, only after ``m_report_tready`` low
   * - ``stat_late``
     - Synchronization beats that found no open or undrained period
   * - ``stat_lost`` (rpt)
     - Beats lost because the input queue was full, never under an accepted plan

Counters are 32 bits, stop at their maximum, and a clear pulse in the same cycle as an increment leaves the counter at 1.

A beat on ``m_meas_*`` in cycle *t* is counted in ``stat_measured``, ``stat_no_signal`` and ``stat_outside`` from the same cycle *t*. A marker that leaves post in cycle ``m`` and finds no free context is counted in ``stat_no_monitor`` from cycle ``m + 2``, the cycle after its evaluation, whether its miss is then queued or lost. ``stat_lost`` of ``bmcd_tmon`` counts as `Measurement stream`_ states, and the counters of ``bmcd_rpt`` as `Record timing`_ states.

.. list-table:: Configuration
   :header-rows: 1

   * - Input
     - Reset value
     - Meaning
   * - ``cfg_signal_level``
     - 64
     - Least level per measured symbol, in units of the level above
   * - ``cfg_uw_threshold``
     - 6
     - Least mean of the unique-word peak and its larger neighbour, in units of the level per symbol of each half
   * - ``cfg_period_frames``
     - 4
     - Frames per correction period

Power
-----

Most of the monitor flops are idle while no context is open, so they sit behind ``bmcd_clock_gate`` and are clocked only when they can change. Every gated register keeps its own enable, or is read only behind a valid bit, so the gating changes no output. Samples that arrive while no context is open are not taken at all, so the lane fields and the logic of the contexts behind them hold between bursts.

.. list-table:: Clocked flops
   :header-rows: 1

   * - Group
     - Flops
     - Clocked
   * - Lane fields (``bmcd_tmon``)
     - 2 x 136
     - Markers, and samples while a context is open or being loaded
   * - Burst fields, stage B and tone sums of a context
     - 8 x 401
     - Load, beats of the context's slot and the cycle after each
   * - Unique-word candidates of a context
     - 8 x 924
     - Load and the context's correlated samples
   * - Correlator operands
     - 82
     - Cycles with a sample to correlate
   * - Miss queue
     - 2,323
     - Push, pop and reset
   * - Job stages, CORDIC and result stages
     - 2,390
     - From a job until 20 cycles after it, and reset
   * - Report input queue (``bmcd_rpt``)
     - 2,384
     - Push, pop and reset
   * - Report record queue (``bmcd_rpt``)
     - 2,061
     - Push, pop and reset
   * - Next-frame queue (``bmcd_rpt``)
     - 603
     - Moves, pops of due beats, frame starts and reset
   * - Period registers (``bmcd_rpt``)
     - 52
     - Frame starts, start and end of a drain, and reset
   * - Drain delay counter (``bmcd_rpt``)
     - 14
     - From a period end, and from every cycle of an erasure run while a closed bank waits, until the counter is zero, and reset
   * - Reset sweep (``bmcd_rpt``)
     - 13
     - Reset and the sweep
   * - Engine state and list counts (``bmcd_rpt``)
     - 29
     - From a beat taken until its entry is written, the cycle after an acquisition record, the end of a drain, and reset
   * - Beat fields and new entry (``bmcd_rpt``)
     - 48 and 84
     - The cycle a synchronization beat is taken, and its read cycle
   * - Drain control (``bmcd_rpt``)
     - 42
     - Start of a drain until its end, and reset
   * - Averaging stages (``bmcd_rpt``)
     - 191, 141 and 128
     - Each stage only in the cycle it takes an entry
   * - Averaging valid flags (``bmcd_rpt``)
     - 3
     - While an entry is in the averaging pipeline, and reset
   * - Output flags and drain count (``bmcd_rpt``)
     - 6
     - Handshakes, changes of ``m_report_tready``, drain reads and records, drops, and reset
   * - Counters (``bmcd_rpt``)
     - 3 x 32
     - Their own increment or clear, and reset

Of the 16,043 flops of ``bmcd_tmon``, 376 are clocked in every cycle: the context control (busy, done, aborted, time-out count), the scheduler, the output register, the counters and the gate timer. In ``bmcd_rpt`` only the four row registers of the RAM wrappers are clocked in every cycle. The accumulator banks and the touched lists of ``bmcd_rpt`` are macros behind ``bmcd_ram_sp``, which gates their clocks itself, so they are clocked only when accessed. The flop counts were read from Yosys after ``proc`` and ``memory_map`` of each unit alone, except those of the next-frame queue, the period registers, the drain delay counter and the drain control of ``bmcd_rpt``, which are counted from the RTL. ``make power`` gives ``bmcd_tmon`` 0.301 mW at full load and 0.208 mW at 25% occupancy, and ``bmcd_rpt`` 0.018 and 0.011 mW (implementation notes, Power of this release).

In the ``make synth`` run of the final RTL, ``bmcd_rpt`` has 33,678 cells and 57,867 um^2 with 16 macros and a worst setup slack of +844.2 ps, and ``bmcd_tmon`` 164,653 cells, 18,878 um^2 and +771.6 ps (build S, implementation notes, Results).

A gate that clocks registers with a reset is also open while ``rst_n`` is low, so reset clears them as before. A gate opens in each cycle in which one of its registers takes a new value, which leaves the outputs of ``bmcd_rpt`` unchanged in value and in timing.

The job gate is held open for 20 cycles after the last job, which covers the two job stages, the 15 CORDIC stages and the three result stages. If you lengthen any of these pipelines, lengthen ``FLUSH_CYCLES`` in ``bmcd_tmon_job`` with it.

Verification
------------

The designer smoke benches drive the units from behavioural code written from this page. Run them with ``scripts/run_tests.sh smoke/tmon smoke/rpt``. The checkers ``bmcd_tmon_checker`` and ``bmcd_rpt_checker`` are bound in both. They assert that a miss is lost exactly when it finds the miss queue full as `Measurement stream`_ states, lane 0 first, that ``stat_lost`` of ``bmcd_tmon`` counts it from cycle ``m + 2``, and that the queue releases its misses in order and at most one in four cycles. They assert that a report beat is lost exactly when the input queue holds 32 beats at the start of its cycle, whether or not the head is taken in that cycle, that every other beat stays in the queue until it is taken, and that ``stat_lost`` of ``bmcd_rpt`` counts a beat lost in cycle ``m`` from cycle ``m + 1`` and counts nothing else. They also assert that a record is dropped only within six cycles of ``m_report_tready`` low, and that after a cycle with ``m_report_tready`` high a new record waits exactly while the queue lacks room for it and for the drain's records in flight. The checker counts those records itself, from the list reads of the drain to the records that reach the queue. It also follows the periods from ``frame_start``, ``frame_number``, ``cfg_period_frames`` and ``plan_erasing``. It asserts that a period ends exactly when it has run its frames and the other bank has been drained, that a drain starts exactly in the cycle that `Record timing`_ gives, that a beat of the coming frame at the head is moved exactly when the next-frame queue has room and holds no due beat, that due beats are placed first and oldest first, that no beat is placed before its frame has started, that every synchronization beat is placed or counted late by its age as `Reports`_ states, with counters of its own that stop at 255, and that no bank is updated while it is drained. It keeps its own map of the entries that are not zero, asserts that an entry joins its list exactly when it stops being zero, and asserts that every drain leaves its bank all zero. The worst case of a re-lock is run on the monitor bench as ``unit/tmon`` ``relock_erase_all`` and on the report bench as ``smoke/rpt`` ``burst``, the offsets around the window edge as ``unit/tmon`` ``acquisition_grid``, a full miss queue as ``unit/tmon`` ``miss_queue_full``, a full report input queue as ``smoke/rpt`` ``input_queue_full`` and ``input_queue_full_take``, the next-frame queue, the run-on and the drain after an erasure run as ``smoke/rpt`` ``coming_frame``, ``wait_past_drain``, ``run_on`` and ``erasure``, and a period that runs on past 256 frames while re-locks hold the closed bank as ``smoke/rpt`` ``long_run_on`` and ``long_run_on_pulsed``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - ``smoke/tmon/sweep``
     - 96 synchronization bursts of 128 symbols at Es/N0 10 dB with offsets swept across a symbol, rate code 0, every beat bit exact against the model, then 8 noise-free bursts
     - RMS 0.637% of a symbol (bound 0.63%), noise-free error at most 0.30%
   * - ``smoke/tmon/sweep_rate1``
     - The same with 32 bursts at rate code 1
     - RMS 0.615%
   * - ``smoke/tmon/acquisition``, ``acquisition_long``
     - 48 and 160 acquisition bursts, offsets within ±8.5 symbols and at 11 and -12 symbols, one burst too short. Offsets within ±8.2 symbols count as inside and from ±8.3 on as outside
     - whole symbol right in 37 of 37 and 125 of 125, outside flagged in 11 of 11 and 32 of 32
   * - ``smoke/tmon/acquisition_far``, ``acquisition_far_rate2``
     - 96 bursts at rate code 0 and 48 at rate code 2, lengths 64 to 128, one in three 10.5 to 16 symbols off, counters against the model
     - whole symbol right in 61 of 61 and 29 of 29, outside flagged in 35 of 35 and 17 of 17
   * - ``smoke/tmon/acquisition_edge``, ``acquisition_edge_rate2``
     - 160 bursts at rate code 0 and 96 at rate code 2, half 7.5 to 7.625 and half 8.375 to 8.475 symbols off, early and late
     - whole symbol right in 80 of 80 and 48 of 48, outside flagged in 80 of 80 and 48 of 48
   * - ``smoke/tmon/rules``
     - Nine bursts at once, erased markers, a re-lock in mid-burst, a stopped stream and a noise-only burst
     - one no-monitor miss, causes as stated, one no-signal miss
   * - ``smoke/rpt/periods``
     - Six periods of three frames, random causes, measurements of a closed period before its drain and one after it, random ``tready``
     - 167 of 167 reports bit exact, 5 late beats counted
   * - ``smoke/rpt/wrap``
     - Terminals within 0.0015 symbol of the ±0.5 wrap
     - averages within 0.0013 symbol of the truth
   * - ``smoke/rpt/stall``
     - ``tready`` held low for a frame of every period
     - 59 records dropped and counted, the others in order
   * - ``smoke/rpt/burst``
     - A drain of 1,000 terminals meets, with ``tready`` high, 8 relock beats back to back, 64 relock misses one in four cycles with 16 acquisition beats among them, and 8 more beats back to back
     - 1,076 of 1,076 reports and 20 acquisition records bit exact, none dropped or lost, input queue at most 7 of 32, record queue at most 3 of 16
   * - ``smoke/rpt/short_period``
     - Periods of one frame of 6,080 cycles, so every period runs on for a second frame while the other bank waits for its drain, random causes, random ``tready``
     - 91 of 91 reports bit exact with the first frame of their own period, 3 late beats counted
   * - ``smoke/rpt/early_strobe``
     - Periods of one frame, a first period of 600 terminals, and frame starts before, during and after the drains, one of them in the middle of the drain of 600 terminals, ``tready`` high
     - 633 of 633 reports and 7 acquisition records bit exact, five period ends held as stated, no beat late
   * - ``smoke/rpt/input_queue_full``
     - Periods of one frame of 6,080 cycles. Nine misses of the coming frame fill the next-frame queue and hold the head, and 43 beats come 10 cycles apart behind them, among them three acquisition beats. Then more periods, ``tready`` high
     - 60 of 60 reports bit exact, the first 31 beats of the flood queued and the other 12 lost (an acquisition beat among them), ``stat_lost`` 12 from the cycle after the first lost beat, input queue at most 32 of 32
   * - ``smoke/rpt/input_queue_full_take``
     - The same, and 8 synchronization beats back to back from the cycle in which the ninth miss is taken from the full queue, after the eight queued misses. The queue is full at the start of every one of these cycles except the one after each take
     - 61 of 61 reports bit exact, the beat in the take cycle lost, 5 of the 8 lost as stated and 17 in all
   * - ``smoke/rpt/coming_frame``
     - Periods of two frames of 20,000 cycles. Misses of the next frame come 8,000 and 6,000 cycles before its start, with beats of the frame in progress behind them, once when the next frame is one more frame of the open period and twice when it opens the next period
     - 20 of 20 reports bit exact, the beats behind a miss placed at once and the miss at the frame start, no beat late
   * - ``smoke/rpt/wait_past_drain``
     - Periods of one frame of 12,160 cycles (``N_TS`` 1, ``L_TS`` 38). A plan-error miss of the next frame comes 400 cycles into a frame, and three results of the frame before come 4,000 cycles into it
     - 13 of 13 reports bit exact, the results placed before the drain of their period, no beat late
   * - ``smoke/rpt/run_on``
     - Periods of one frame of 20,000 cycles. A frame start 882 cycles into a frame runs the open period on, and three results of the frame before arrive 3,100 cycles after it
     - 22 of 22 reports bit exact, one period end held, no beat late
   * - ``smoke/rpt/erasure``
     - Periods of one frame of 40,000 cycles. An erasure run of 14,500 cycles after a frame start carries 72 misses of the closed period, and a run of 100 cycles 1,000 cycles into a later frame is followed by a beat of the closed period 8,792 cycles after that frame start
     - 95 of 95 reports bit exact, no report before its drain may start, no beat late
   * - ``smoke/rpt/long_run_on``, ``long_run_on_pulsed``
     - Periods of one frame of 12,160 cycles. From frame 3 on, 300 frame starts come 600 cycles apart, with ``plan_erasing`` held high or high for 200 cycles after each, so the period of frame 2 waits for its drain and the period of frame 3 runs on. Beats of frame 2 at ages up to 254, of frames 0 and 1, of the open period at ages 0 to 100 once it has run more than 256 frames, of frame 258, whose number is that of frame 2, and of the closed period of 301 frames at ages 1 to 254 once it has closed, each placed in the bench by the age rule
     - 29 of 29 and 26 of 26 reports bit exact with the first frame of their own period, 300 period ends held, 9 late beats counted, the first report of each drain 8,200 cycles after the last cycle of ``plan_erasing`` high or after the closing frame start

The time-out is run on the monitor bench as ``unit/tmon`` ``stopped_stream`` and ``stopped_acquisition``, where two contexts lose their streams after the opening marker, and ``paused_stream_1023`` and ``paused_stream_1024``, where a context receives a data marker and two samples of its slot after gaps of 1,000, 1,023 or 1,024, and 1,000 cycles and then closes on its last sample.

The monitor bench compares the cycle of every beat on ``m_meas_*`` with the model, so every test of ``unit/tmon`` runs the rules of `Jobs and latency`_. ``context_reuse``, ``miss_spacing`` and ``relock_edge`` also state the cycles of the table in the test itself, for the closing sample of an acquisition burst, an abort marker among queued misses and closing samples in ``R - 2`` and ``R - 1``. ``stopped_stream`` runs a time-out against the model. ``abort_edge`` sends the abort marker of a burst one cycle after its closing sample, so the marker takes the close over and the burst is missed with cause relock in ``m + 24``, and the abort marker of a second burst two cycles after its closing sample, which leaves the measurement alone.

The per-burst figures come from samples built in the bench (the raised-cosine pattern at two samples per symbol with white noise), not from the channelizer.

Limits
------

The design relies on the following, which plan and post guarantee:

- Lane 0 carries only slots 0 to 31 and lane 1 only slots 32 to 63, and the samples of a slot arrive in tag order.
- A lane carries at most one opening marker in any 8 cycles. Erased and abort markers can come in every cycle.
- A slot's stream never pauses for more than 1,000 cycles while one of its bursts has a context.
- At most two contexts hold bursts of one slot, and no sample lies in the measured regions or unique-word windows of two of them.

The age rule of `Reports`_ also needs every synchronization beat to reach ``bmcd_rpt`` less than 255 frame starts after its own frame started, which holds within the limit of early strobes of the time base description, section Frame-start strobe.

Reset
-----

Reset clears the free mask, every context, the miss queue, the CORDIC valid bits, the period state, the queues and the counters. Bursts with a context at reset give no beat. ``m_meas_valid`` and ``m_report_tvalid`` are low during reset and in the first cycle after it, and a marker or measurement in the first cycle after reset is taken.
