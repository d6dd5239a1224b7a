Plan and time base
==================

``bmcd_plan`` counts frames, time slots and ticks from the frame-start strobe, holds the control of the two plan banks, checks every plan that you commit, and issues one burst descriptor for every planned burst. It also works out which slots post must process in each block. The plan banks themselves, their SECDED protection and the register interface are in ``bmcd_csr`` (see the register description). The frame structure, ticks, tags and the strobe rules are given in the time base description and are not repeated here.

Plan entries
------------

A plan bank holds one 32-bit entry for every slot ``s`` (0 to 63) and time slot ``t`` (0 to 31), at entry address ``64 t + s``. Entries of time slots at or above ``N_TS`` are neither checked nor issued.

.. list-table:: Plan entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - type
     - 0 empty, 1 data, 2 synchronization, 3 acquisition
   * - 3:2
     - rate
     - Rate code of the time base (3 is reserved)
   * - 5:4
     - modulation
     - 0 QPSK, 1 8PSK (2 and 3 are reserved)
   * - 13:6
     - length
     - Burst length in symbols minus one (1 to 256 symbols)
   * - 25:14
     - terminal
     - Terminal number
   * - 31:26
     - reserved
     - Must be zero

Every burst starts at the first tick of its time slot, tick ``8 L_TS t`` of the frame. A burst of length ``n`` at rate code ``r`` covers ``n << (r + 1)`` ticks. In build A a data burst sends its 24 preamble and 32 unique-word symbols ahead of the ``n`` data symbols (see the build A demodulator description), so it covers ``(n + 56) << (r + 1)`` ticks, and its terminal may send it up to 4 symbols late. Bursts of monitor type (synchronization and acquisition) also need a monitor context from 8 symbols before their start until their result is written. The plan allows for that with a monitor window, which runs from 8 symbols before the start to ``BMCD_MONITOR_TAIL`` ticks after the end for synchronization bursts, and to 8 symbols plus ``BMCD_MONITOR_TAIL`` ticks after the end for acquisition bursts. ``BMCD_MONITOR_TAIL`` is 8 ticks.

Time base
---------

The time base keeps, for the sample at the beam port, the cycle within the tick (0 to 39), the tick within the unit (0 to 7), the unit within the time slot (0 to ``L_TS`` - 1), the time slot (0 to ``N_TS`` - 1), the tick index within the frame and the 8-bit frame number. It drives ``tick_last`` and ``tick_tag`` to ``bmcd_in`` aligned with the beam port. ``tick_last`` is registered one cycle ahead and gated by the strobe input, because a strobe that re-locks in the cycle of sample 31 must suppress that tick. The rest of the plan acts on registered copies of the time-base events, so a frame start, a cutoff or an issue point takes effect one cycle after the cycle that the time base names.

``frame_start`` pulses for one cycle one cycle after every frame start, whether the frame was started by an on-time strobe, by the flywheel after a missing strobe, by a re-lock or by the first strobe after reset. ``frame_number`` holds the number of the frame that starts while ``frame_start`` is high, and it keeps the current frame number between pulses.

The frame settings ``N_TS`` and ``L_TS`` are double-buffered together with the plan. You write them in ``FRAME_CFG`` alongside the shadow bank, they are checked with it, and they take effect at the frame start at which the plan becomes active. A frame therefore keeps one length ``F_f`` from its start to its end, and post and the monitors wrap every tag with the length of the frame it belongs to, as the time base description states. After reset the active settings are the reset values of ``FRAME_CFG``.

Plan drives the lengths of the frames in flight on ``frame_lengths``. Entry ``i`` (bits ``18 i + 17`` to ``18 i``) holds ``F_g`` of the frame ``g`` with ``g mod 4 = i``, for the frame in progress ``f``, the two frames before it and frame ``f + 1``. The entry of frame ``f + 1`` holds the length that the next frame start will load, which is that of the committed settings once a commit has been taken and that of the active settings otherwise. A commit is taken at the cutoff, where the issue of the next frame's time slot 0 begins, so the length of a frame is known before any of its descriptors is issued. With the frame start in cycle ``s`` as the time base names it, the entries of frames ``f`` and ``f + 1`` take their values in cycle ``s + 2``. With the cutoff in cycle ``K`` and a commit taken there, the entry of frame ``f + 1`` takes the new length in cycle ``K + 3``, three cycles before the first descriptor of that issue. Before the first strobe after reset every entry reads zero, and no tag refers to a frame before frame 0.

Until the first strobe after reset the time base is unlocked. No tick is taken, no descriptor is issued and every slot enable is low. The first strobe starts frame 0. If a commit has passed its check by then, frame 0 already runs at that commit's ``N_TS`` and ``L_TS``, and the plan itself follows at frame 1. Otherwise frame 0 runs at the reset values of ``FRAME_CFG``. Commit your first plan and wait for ``PASSED`` before you start the strobe, because a frame longer than the strobe period is cut by every strobe before its cutoff and no commit is ever taken. The strobe rules of the time base description then apply, and each missing, early and late strobe is counted and raises its interrupt. A missing strobe starts the next frame on time (flywheel), so the issue schedule does not change.

Descriptor issue
----------------

Plan issues the descriptors of time slot ``t + 1`` during time slot ``t``, starting in the first cycle of unit ``BMCD_ISSUE_OFFSET`` of time slot ``t``. ``BMCD_ISSUE_OFFSET`` is 1 unit. At that point it reads the 64 entries of time slot ``t + 1`` from the bank in force, one per cycle in slot order, and issues a descriptor for every entry that is not empty. With ``p`` the cycle that the time base names as the issue point, entry ``s`` is read in cycle ``p + 2 + s`` and its descriptor is presented on ``desc_valid`` in cycle ``p + 6 + s``. The descriptors of time slot 0 of frame ``f + 1`` are issued during the last time slot of frame ``f`` and carry frame number ``f + 1``. With ``N_TS`` = 1 every issue is of this kind.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Field
     - Value
   * - type, rate, modulation, terminal
     - From the entry
   * - length
     - The entry's length field plus one (1 to 256)
   * - slot, time slot
     - Of the entry
   * - frame
     - Frame number of the frame the burst belongs to
   * - start
     - ``8 L_TS t``, the burst's first tick within its frame
   * - flags
     - ``BMCD_FLAG_*`` as below

An entry whose read fails SECDED decoding with an uncorrectable error is issued with flags ``PLAN_ERROR`` and ``ERASE``, whatever its type field says, so you get a header-only erasure record for that slot and time slot. Its other fields are the raw data bits. A correctable error is corrected in flight and counted, and the scrubber repairs the memory. A descriptor with ``ERASE`` set asks for an erasure record only. The downstream units never process samples for it, and plan does not enable its slot.

Commit and cutoff
-----------------

You write the shadow bank and ``FRAME_CFG``, then write 1 to ``PLAN_COMMIT``. ``bmcd_csr`` raises ``commit_request`` in the cycle after the access cycle of that write, and ``PENDING`` and ``LOCKED`` are set from that cycle on, so a transfer that follows the commit back to back is already refused and a read of ``PLAN_STATUS`` already shows the commit pending. The checker starts in the same cycle. While a commit is pending, and from the cutoff at which it is taken until the next frame start, writes to the shadow bank, ``FRAME_CFG`` and ``PLAN_COMMIT`` are refused with PSLVERR. Reads of the shadow bank remain possible. ``status_pending`` and ``status_locked`` follow ``commit_request`` within the cycle, which is the only path from an input to an output of ``bmcd_plan`` besides ``tick_last``.

The cutoff is the cycle in which issue of the next frame's time slot 0 begins, which is the first cycle of unit ``BMCD_ISSUE_OFFSET`` of the last time slot. The cutoff takes effect one cycle later, and a commit is taken if ``PASSED`` is set in that cycle. So a check that ends with ``PASSED`` first set in the cutoff cycle or in the cycle after it is taken, and one that sets ``PASSED`` a cycle later waits for the next cutoff. Plan then reads the new bank for every later issue, and the next frame start makes the swap visible. At that frame start the shadow and active banks exchange their roles, the new frame settings take effect, ``COMMIT_DONE`` is raised and the lock is released. The shadow then holds the plan that was active before, and the active plan repeats every frame until the next commit is taken.

A commit whose check is still running at the cutoff waits for the next cutoff. So does a commit pending at a cutoff that falls during an erasure run (see `Re-lock`_). A commit that fails its check is dropped at once. In one cycle ``PENDING`` and ``LOCKED`` clear, ``COMMIT_REJECTED`` is raised and ``PLAN_STATUS`` takes the cause and the location of the first entry at fault, so the shadow accepts writes again as soon as you can see the rejection. The active plan stays in force. The first entry at fault is the first in the checker's reading order (slot by slot, and time slot by time slot within a slot).

.. list-table:: Commit timing
   :header-rows: 1

   * - Commit written
     - First frame under the new plan
   * - Check passes before the cutoff of frame ``f``
     - ``f + 1``
   * - In the cutoff cycle of frame ``f``, or with its check unfinished at that cutoff
     - ``f + 2`` or later
   * - Before the first strobe after reset
     - 1 or later, because frame 0 has no cutoff before it

Checker
-------

The checker reads the whole shadow bank on every commit, one entry per cycle, slot by slot and within a slot time slot by time slot, using the settings in ``FRAME_CFG``. A pass takes ``64 N_TS`` reads plus a few cycles. It takes precedence over nothing else on the shadow bank, so APB reads and the reset sweep can stretch it. It rejects a plan for the causes below.

.. list-table:: Reject causes
   :header-rows: 1

   * - Bit
     - Cause
     - Rule
   * - 0
     - malformed
     - Reserved bits set in any entry. For a non-empty entry also rate code 3, a reserved modulation, or a burst longer than its time slot (``n << (r + 1)`` above ``8 L_TS``). In build A a data burst is too long when ``(n + 60) << (r + 1)`` is above ``8 L_TS``, which leaves room for 4 symbols of lateness. The entry counts as empty for the other rules
   * - 1
     - uncorrectable
     - An entry read with an uncorrectable SECDED error. The entry counts as empty for the other rules
   * - 2
     - monitor overload
     - More than 8 monitor windows touching one time slot, as counted below
   * - 3
     - rate guard
     - Two consecutive bursts of one slot at different rates closer than the rate guard below, or than the build A gap where that is larger
   * - 4
     - build A gap
     - In build A, two consecutive bursts of one slot at the same rate closer than 8 symbols of the slower rate (``8 T_max / 40`` ticks, where ``T_max`` is the longer of the two symbol periods in cycles)

The gap between two bursts of one slot is the start tick of the later one minus the first tick after the earlier one, so in build A it is counted from the end of the data symbols. Empty entries between them add to the gap. The build A gap keeps a burst 4 symbols late clear of the next one 4 symbols early. The demodulator needs no further time, because it acquires a burst while it still decides the previous one. The check also works across the frame edge, because the plan repeats. Each slot's last burst is checked against its own first burst of the next frame, with the gap running through the frame end. It is also checked against the active plan's last burst in that slot, because the active plan's last frame comes just before the new plan's first. The active plan's end gaps and rates are kept from its own check.

Monitor demand is counted per time slot. A monitor window always reaches back into the time slot before its own, because every burst starts on a time-slot boundary, and it spills into the time slot after if the burst's length plus the window's tail exceeds the time slot. Time-slot numbers wrap modulo ``N_TS``, so the plan's last time slot is followed by its own time slot 0. Each window counts once in every time slot number it touches. With ``N_TS`` of 2 the reach-back and the spill of a window fall on the same time slot and count there once, and with ``N_TS`` of 1 a window touches only time slot 0. A plan is rejected if any count exceeds 8.

With ``N_TS`` of 1 a window that is longer than the frame overlaps its own repetition in the next frame and needs a second context. Such a window counts twice. Its length runs from 8 symbols before the burst's start to the end of its tail, so a synchronization burst of ``n`` symbols at rate code ``r`` counts twice when ``(n + 8) << (r + 1)`` plus ``BMCD_MONITOR_TAIL`` exceeds ``8 L_TS``.

At the frame edge at which the plan takes over, the frame before it is the active plan's. The checker forms two more sums there, and each must be at most 8 as well:

* The count of the new plan's time slot 0, less the windows of its last time slot that touch time slot 0 only by spilling into it, plus the windows of the active plan's last time slot that spill. With ``N_TS`` of 1 or 2 nothing is taken away, because those windows touch time slot 0 in their own frame too.
* The count of the active plan's last time slot, less the windows of its time slot 0 that touch that time slot only by reaching back, plus every window of the new plan's time slot 0. With ``N_TS`` of 2 the active plan's windows of time slot 0 that spill stay counted, and with ``N_TS`` of 1 nothing is taken away.

Note that two neighbouring time slots therefore share the eight contexts. Eight synchronization bursts in time slot 4 are rejected if time slot 3 already holds one, and with ``N_TS`` of 2 a plan holds at most eight monitor bursts in all. The edge sums count the windows of the two plans apart. A plan with ``N_TS`` of 2 that fills its count to 8 is therefore rejected after an active plan whose last time slot spills a window, even after a copy of itself.

.. list-table:: Checker constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``BMCD_MONITOR_TAIL``
     - 8 ticks
     - Monitor context release after a window ends

The rate guard is the switch-over rule of the slot processing description (section Rate changes), applied exactly. Measured from the old burst's last on-time symbol ``e`` (the last data symbol for a build A data burst), the new burst must start no earlier than ``e + tail + F_(r_O) + 13 + M_N T_(r_N) + 8 ceil((F_(r_N) - 12) / 8)``. Here ``tail`` is 16 symbols of the old rate, or 8 symbols for an old acquisition burst, ``F_r = D_r - 12`` and ``M_N`` is the new burst's marker lead (4 symbols for a data burst in build A, otherwise 8). Because the checker measures gaps from the first tick after the old burst, it subtracts one old symbol period from this figure.

.. list-table:: Rate guard after an old data or synchronization burst, in ticks from ``e``, marker lead 8
   :header-rows: 1

   * - Old rate code
     - New rate code 0
     - New rate code 1
     - New rate code 2
   * - 0
     -
     - 125
     - 205
   * - 1
     - 142
     -
     - 262
   * - 2
     - 252
     - 292
     -

An old acquisition burst needs 8 symbols of its rate less, and a build A data burst as the new burst needs 4 symbols of its rate less.

Enable intervals
----------------

Post processes a slot in blocks of 8 ticks, one unit. Block ``k`` holds ticks ``8 k`` to ``8 k + 7`` of the time base (tags before post subtracts the chain delay). A burst of ticks ``b`` to ``e - 1`` (corrected tags) enables its slot from the block that holds tick ``b - open(r)`` to the block that holds tick ``e - 1 + close(r, type)``. The burst covers the ticks given under Plan entries, so a build A data burst ends ``(n + 56) << (r + 1)`` ticks after ``b``.

.. list-table:: Enable margins in ticks
   :header-rows: 1

   * - Rate code
     - ``open``
     - ``close``, data
     - ``close``, acquisition
     - ``close``, synchronization
   * - 0
     - 20
     - 60
     - 44
     - 28
   * - 1
     - 61
     - 117
     - 85
     - 53
   * - 2
     - 139
     - 227
     - 163
     - 99

``open`` is the 8-symbol opening lead plus the chain delay ``D_r`` minus 24 ticks, which is where the filters after the FFT must start to be full at the opening marker. ``close`` is ``D_r`` plus 16 symbols of decisions for data bursts (the longest lag ``L``), 8 symbols for acquisition bursts and nothing for synchronization bursts. The slot's enable is the union of the intervals of its bursts, so a slot with back-to-back bursts stays enabled.

``plan_slot_enable`` for block ``k`` is presented from the third cycle of time-base unit ``k + 1`` to the second cycle of unit ``k + 2``, and post takes it when it starts that block. A re-lock and a reset clear every interval. ``bmcd_csr`` merges ``plan_slot_enable`` with the overrides into ``slot_enable``, one cycle later, so ``slot_enable`` for block ``k`` is valid from the fourth cycle of unit ``k + 1`` to the third cycle of unit ``k + 2``. Post samples it two cycles after it receives the first bin pair of unit ``k + 1``, which the front end delivers a fixed 115 cycles after the unit starts at the beam port (measured by the top-level smoke bench). Any latency from 1 to 320 cycles would work.

``plan_slot_enable_early`` carries the same intervals one unit ahead, so that the FFT and the corner turn can leave out idle slots while the block's ticks still arrive. For block ``k`` it is presented from the third cycle of time-base unit ``k``. A descriptor that plan writes into the enable state during unit ``k`` adds its interval at once when that interval holds block ``k``, because at ``L_TS`` of 19 a burst at 1.024 Msymbol/s opens in the unit of its own issue. Counting the unit's first cycle as cycle 0, the last descriptor of an issue is written in cycle 69, so the vector for block ``k`` is final from cycle 70 of unit ``k`` to cycle 1 of unit ``k + 1``. In that span it equals ``plan_slot_enable`` for block ``k`` one unit later, bit for bit. Erasure descriptors write no interval, so an erasure run does not delay it. A re-lock and a reset clear it with the intervals. ``bmcd_csr`` forms ``slot_idle`` from it, and the slot processing description, section Idle slots in the front end, gives its use.

These intervals cover what post needs. Post switches a slot to a burst in the unit holding ``Q = b - (M T_r + D_r - 24)``, and ``open`` equals ``8 T_r + D_r - 24``, so the interval opens exactly there for a marker lead of 8 and one to two units early for the 4-symbol lead of build A data bursts. Post needs the slot until raw tick ``e + tail + D_r``, with ``e`` the last on-time symbol. The interval closes at the block holding ``e + T_r - 1 + close``, which is ``T_r - 1`` ticks later than needed for data bursts (tail of 16 symbols) and for acquisition bursts held until 8 symbols after their planned end. A synchronization burst needs no decision tail, because the demodulator ignores it and the monitor takes its last sample at ``e + T_r / 2``. In build A the demodulator interpolates the last data symbol of a terminal 4 symbols late from the pair 15 symbols after the planned last symbol, so it needs raw ticks up to ``e + 15 T_r + T_r / 2 + D_r``, which the data margin covers. The margins do not depend on the demodulator's lag ``L``. With ``L`` = 4 an acquisition burst still keeps its slot until 8 symbols after its planned end, so a burst that arrives 7 symbols late delivers its unique word.

Late descriptors
----------------

Post reads a slot's next descriptor when it prefetches the slot's block and clears the pending bit three cycles later if the block switches to it. A descriptor that arrived in between would lose its pending bit. Issue excludes this. The descriptor of time slot ``t + 1`` reaches post between about 7 and 75 cycles into time-base unit ``L_TS t + 1``. The only switch it could meet in its slot is that of time slot ``t``'s burst, which post makes in the block holding ``Q``, at least 3 units (20 ticks at 4.096 Msymbol/s, rounded up) before the burst's start and therefore processed before time-base unit ``L_TS t - 1`` ends. The window is thus at least one unit plus the front-end latency ahead of the descriptor. Its own switch comes at least one unit after it arrives, because ``L_TS`` is at least ``BMCD_ISSUE_OFFSET + 18``. Post also ignores a clear when a descriptor for the slot was stored after the read, and the bound checker flags that case outside a re-lock flush.

Minimum time-slot length
------------------------

A descriptor must reach post, and its interval must be in the enable state, before the block in which its slot opens. Issue of time slot ``t + 1`` ends within unit ``BMCD_ISSUE_OFFSET`` of time slot ``t``, and the widest ``open`` is 18 units at 1.024 Msymbol/s. So ``L_TS`` must be at least ``BMCD_ISSUE_OFFSET + 18 = 19`` units, and a write of a smaller value to ``FRAME_CFG`` is refused with PSLVERR.

Re-lock
-------

A re-lock cuts the current frame and starts a new frame with the next frame number. Plan then issues erasure-only descriptors (flags ``RELOCK`` and ``ERASE``) for every entry of the cut frame that was not yet issued and for every entry of the new frame's time slot 0, so every planned burst still gets exactly one record within the limit of the time base description, section Frame-start strobe. This erasure run reads the bank in force one entry per cycle, in issue order, starting from the first entry not yet issued, and issues a descriptor for every entry that is not empty (with ``PLAN_ERROR`` as well for an uncorrectable one). Entries that were in the read pipeline at the re-lock are issued as erasures too.

``frame_relock`` pulses two cycles after the strobe that re-locks. Descriptors presented before that cycle belong to bursts in flight, and the downstream units give those an erasure record when they see ``frame_relock``. Every descriptor of the cut frame or of the new frame's time slot 0 presented from that cycle on is an erasure. So an issue that the re-lock interrupts presents its entries up to the one due in the cycle before ``frame_relock``, and the run starts with the next one. If the re-lock falls after the cutoff, the new frame's time slot 0 was already issued under the new frame number, and those descriptors are treated as bursts in flight in the same way.

When no issue is running, the run makes its first read in the ``frame_relock`` cycle. An issue that is running goes on reading without a break, and its entry presented in the ``frame_relock`` cycle, read four cycles before, is the first entry of the run. The run reads the next entry one cycle after an empty entry and 8 cycles after a planned one, because plan drops the reads already issued behind an erasure descriptor and reads the next entry again after the wait. Each read is answered three cycles after it is made, and a planned entry then presents its erasure descriptor. Erasure descriptors of a run therefore leave at least 8 cycles apart. A header-only record takes 2 cycles at the output of ``bmcd_soft`` with ``m_soft_tready`` high, so the run adds records to the record queue more slowly than they leave, and none of them is dropped while the decoder is ready. The monitors get the same spacing for the erasures of synchronization and acquisition bursts. A run of ``R`` entries of which ``E`` are planned takes ``R + 7 E`` cycles from its first read to the read that would follow its last entry.

The reads that plan drops are memory reads like any other, so each of them is decoded and, where it finds an error, counts in ``CNT_PLAN_CORRECTED`` or ``CNT_PLAN_UNCORRECTABLE`` and writes ``PLAN_ERROR_ADDRESS`` as the register description gives. An entry of a run is therefore read once for its descriptor and once more for each of the up to three entries just before it in the run that the run erases, and no read is made past the run's last entry unless the run has been extended by then.

The run is active up to and including the cycle in which its last read is answered. A normal issue point joins the run when it takes effect (one cycle after the cycle that the time base names) while the run is active, so that time slot is issued as erasures too. Its first read follows the run's last read at the pace above, and never comes before the cycle in which the issue point takes effect. After a re-lock early in the longest frame (32 time slots with every entry planned) the run erases 2,048 entries, and at the smallest ``L_TS`` of 19 the issue points of the new frame's time slots 1 to 3 fall inside it. The ``smoke/plan`` run ``relock_long`` measures this case at 2,240 erasures over 17,912 cycles. A re-lock while a run is active extends the run. The entries that the new re-lock adds (the rest of the cut frame and the newest frame's time slot 0) follow the run's remaining entries at the same pace, and the run does not start again. A cutoff during a run takes no commit.

Reset
-----

``rst_n`` clears all control state. After it the time base is unlocked, no commit is pending, the active plan is empty, the active settings are the reset values of ``FRAME_CFG``, and bank 0 is active. ``bmcd_csr`` clears both banks by its sweep, and issue reads of a bank under the sweep return empty entries.

.. list-table:: Ports during reset and in the first cycle after it
   :header-rows: 1

   * - Port
     - Value
   * - ``tick_last``
     - Low until the first strobe
   * - ``tick_tag``
     - Zero until the first tick
   * - ``desc_valid``
     - Low. The first descriptor comes at the first cutoff after a commit is taken
   * - ``frame_relock``, ``frame_start``
     - Low
   * - ``frame_number``
     - Zero until the first strobe
   * - ``plan_slot_enable``, ``plan_slot_enable_early``
     - All low
   * - ``frame_strobe``
     - Ignored during reset. A strobe in the first cycle after reset starts frame 0

Ports
-----

.. list-table:: bmcd_plan ports
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``frame_strobe``
     - 1
     - in
     - Frame-start strobe
   * - ``tick_last``, ``tick_tag``
     - 1, 26
     - out
     - Time base to ``bmcd_in``
   * - ``desc_valid``, ``desc``
     - 1, ``BMCD_DESC_W``
     - out
     - Descriptor stream to post
   * - ``frame_relock``
     - 1
     - out
     - One-cycle pulse two cycles after a re-lock strobe
   * - ``frame_start``
     - 1
     - out
     - One-cycle pulse one cycle after every frame start, re-locks included, to ``bmcd_rpt``
   * - ``frame_number``
     - 8
     - out
     - Number of the frame that starts with ``frame_start``, held until the next one
   * - ``unit_start``
     - 1
     - out
     - One-cycle pulse one cycle after every unit start of the time base, to the demodulator
   * - ``frame_lengths``
     - 72
     - out
     - Lengths of frames ``f - 2`` to ``f + 1`` by frame number modulo 4, to post and ``bmcd_tmon``
   * - ``plan_slot_enable``
     - 64
     - out
     - Plan's slot enables, to ``bmcd_csr``
   * - ``plan_slot_enable_early``
     - 64
     - out
     - The same enables one unit ahead, to ``bmcd_csr``
   * - ``cfg_n_ts``, ``cfg_l_ts``
     - 6, 10
     - in
     - Shadow frame settings from ``FRAME_CFG``
   * - ``commit_request``
     - 1
     - in
     - One-cycle pulse when ``PLAN_COMMIT`` is accepted
   * - ``shadow_bank``, ``issue_bank``
     - 1, 1
     - out
     - Bank software sees as shadow, bank that issue reads
   * - ``issue_req``, ``issue_address``
     - 1, 11
     - out
     - Issue read of the bank in force, answered three cycles later
   * - ``issue_data``, ``issue_error``
     - 32, 1
     - in
     - Corrected entry and uncorrectable flag of an issue read. No other read asserts ``issue_error``
   * - ``check_req``, ``check_address``, ``check_grant``
     - 1, 11, 1
     - out, out, in
     - Checker read of the shadow bank, taken when granted and answered three cycles later
   * - ``check_data``, ``check_error``
     - 32, 1
     - in
     - Corrected entry and uncorrectable flag of a checker read. No other read asserts ``check_error``
   * - ``status_*``, ``event_*``
     -
     - out
     - Status levels and one-cycle event pulses for ``bmcd_csr``

Clock gating
------------

Plan clocks each group of registers through ``bmcd_clock_gate`` only in the cycles in which the group can change. Every gate is also open while ``rst_n`` is low, so reset reaches every register. The gates change no output.

.. list-table:: Gated register groups
   :header-rows: 1

   * - Group
     - Clocked
   * - Checker: walk, read pipeline, demand counters, result, active-plan summary
     - From the start of a check to the cycle after its result, and at a take
   * - Issue: sequence, read pipeline, descriptor and enable outputs
     - At issue points and re-locks, while reads are made or in flight, while an erasure run is paced, and in the cycle after a descriptor or ``frame_relock``
   * - Time base above the cycle within the tick, frame settings, event positions
     - In the last cycle of every tick, in the cycle after it and in every strobe cycle
   * - Frame lengths
     - In the cycle after every frame start and when a commit is taken or its swap ends
   * - Enable state of one slot
     - At unit starts, at re-locks and when a descriptor of that slot is written

The cycle within the tick, the tick spacing and the event pulses stay on the free-running clock.

Verification
------------

The testbench in ``dv/smoke/plan`` drives the strobe, the commits and both plan banks, and keeps its own time base and plan model. At the end of a run it checks that every planned entry of every finished frame got exactly one descriptor with the fields of the entry, and that the descriptor carries ``RELOCK`` and ``ERASE`` exactly when it was issued after the re-lock that cut its frame. In a frame started by a re-lock it accepts a later time slot issued entirely as erasures, provided every time slot before it was too. It also checks that erasure descriptors are at least 8 cycles apart, which ``bmcd_plan_checker`` asserts as well. The runs ``acq_hold``, ``early_enable`` and ``build_a_enable`` compare both enable vectors with the bench's own intervals, ``plan_slot_enable`` in every cycle and ``plan_slot_enable_early`` in every cycle of its final span. ``early_enable`` uses time slots of 19 units, so its bursts at 1.024 Msymbol/s open in the unit of their issue. Run it with ``scripts/run_tests.sh smoke/plan smoke/plan/build_a``.

Every commit is checked against the bench's own reading of the checker rules, and the runs below also state the verdict they must reach. The run ``monitor_count`` commits eight and then nine synchronization bursts at ``N_TS`` of 1 (short bursts), 2 and 3 (spilling bursts in neighbouring time slots), and four and five bursts whose windows outlast a frame of one time slot. Each eight or four passes and each nine or five is rejected for monitor overload, every commit following a plan without monitors.

.. list-table:: Re-lock runs
   :header-rows: 1

   * - Run
     - Content
   * - ``relock_early``, ``relock_late``
     - Early and late strobes at eight points of a 3-time-slot frame (around the issue points and the cutoff), a second re-lock during a run, and a missing strobe followed by an early one after the cutoff
   * - ``relock_long``
     - The longest frame, 32 time slots of 19 units with every entry planned, cut by a strobe 100 cycles after a frame start. The run must erase all 2,048 entries
