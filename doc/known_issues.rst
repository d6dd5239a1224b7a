Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails as listed, and every weakness that a test, a review or a reading of the design has shown. Each entry gives the reason and, where something was run, what was run. A release has none of the first two kinds that affect data or progress.

Features not yet built
----------------------

Every feature of the release is built.

Targets not yet measured or not met
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Netlist checks (``make gate``)
     - The reset check runs on the whole netlists of builds S and A, and the traffic check unit by unit inside the RTL top level through ``make power``. On the final RTL of this release both reset checks pass, every unit of build S passed the traffic check (62 and 15 records), and ``bmcd_pre`` of build A passed it on RTL equal to the final one (120 and 30 records), as the implementation notes give (Gate-level simulation). The whole netlist has never been simulated in one traffic run, because a Verilator build of it does not fit in memory (implementation notes).
   * - Unit layouts (``make pnr``)
     - No layout ran in this release. Only ``bmcd_in`` has been laid out, on an earlier release's RTL, and it passes. ``bmcd_csr`` and ``bmcd_fft`` are unchanged in this release, so their state below holds for it. ``bmcd_csr`` (33,337 cells in ``make synth``) ran on this release's RTL through placement, clock tree and global routing, with no overflow on any layer and 9% of the routing resources used, and into detailed routing. There 12,781 violations remained after the first iteration, most of them on M2 at cell pins (end-of-line keep-out 4,311, shorts 1,294, spacing and end-of-line 1,235), and 2,823 after the second, at a peak of 20.1 GB. The run was stopped in the third iteration, first so that the CI run had the machine and then at the end of the working time, so it gives no routed figure. ``bmcd_rpt`` (30,840 cells before this release's changes) stopped in the flow's synthesis at its first start, because the flow counted the drain's reciprocal table as a 4,352-bit memory. The limit is now raised for that unit (implementation notes, Layout), and it has not run since. ``bmcd_fft`` (44,115) and ``bmcd_plan`` (35,744) pass the flow's synthesis and memory check and were not laid out in this release. The earlier run of ``bmcd_plan`` stopped in detailed routing after 2 hours 20 minutes with about 1,900 violations left, and its reports were not kept. The violations of ``bmcd_csr`` point at pin access on M2 in densely placed logic rather than at global congestion or the macros, so cell padding in placement (``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`` and ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``) or a lower placement density is the change to make before the second attempt at ``bmcd_plan``. Six units are above 60,000 cells in ``make synth`` and do not fit the machine's memory, since the flow needs about 18 GB for 60,000 cells on ASAP7 (the detailed routing of ``bmcd_csr`` alone reached 20.1 GB): ``bmcd_post`` (218,597), ``bmcd_pre`` (207,539), ``bmcd_pfb`` (206,380), ``bmcd_tmon`` (164,086), ``bmcd_vv`` (152,318) and ``bmcd_soft`` (65,471).

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
   * - ``top_s`` ``known_relock_storm_lag``
     - The probe's early strobes go beyond the limit of the time base description (section Frame-start strobe), while it expects a record for every planned burst. ``bmcd_plan`` ends the erasure run when it is 256 frames behind the frame in progress, after 13,372 of the 46,640 erasures that the model makes.
   * - ``top_s`` ``known_relock_storm_lag_255``
     - Beyond the same limit. At a run lag of 255 frames the next-frame queue of ``bmcd_rpt`` fills with misses of the oldest frame, and 16,863 beats are lost, in the model as in the block.

Limitations
-----------

.. list-table::
   :header-rows: 1

   * - Limitation
     - Reason
   * - A re-lock early in a fully planned long frame also erases time slots 1 to 3 of the new frame (at ``L_TS`` of 19).
     - The erasure run is paced to the soft output, ``R + 7E`` cycles from the first read for ``R`` entries read and ``E`` planned (``smoke/plan`` ``relock_long``, ``top_s`` ``relock_long``).
   * - The plan checker counts monitor windows per time slot, not by overlap in time, and counts the active and the new plan apart at the frame edge. A plan with ``N_TS`` of 2 that fills its count to eight is therefore rejected after an active plan that spills a window, even after a copy of itself.
     - The count never accepts an overload, and it needs no per-cycle window list. With ``N_TS`` of 1 a window longer than the frame counts twice in time slot 0 (``smoke/plan`` ``monitor_count``, ``top_s`` ``monitor_count``).
   * - Idle slots are left out of the corner turn of ``bmcd_post`` and the last stage of ``bmcd_fft`` only. The earlier FFT stages and ``bmcd_pfb`` still compute every bin.
     - An earlier FFT stage combines the bins of several slots, so it could hold a point only when all of them are idle. A slot that ``SLOT_FORCE_ON`` turns on during a unit is processed in that unit with samples of an earlier unit in the tick positions that left the FFT before the write. Such a block lies outside every burst interval, so no record or report uses it (slot processing description, section Idle slots in the front end).
   * - ``bmcd_csr`` drives ``check_grant`` combinationally from ``shadow_bank``, an exception to registered unit outputs.
     - Issue reads have no handshake and always win, so a registered grant would be decided before a clashing issue read is known. The path had 1.47 ns of slack before placement when it was last timed alone.
   * - Cover points ``acquisition_with_monitors_busy`` and ``sync_burst_missed_no_monitor`` are not hit at the top level.
     - They cannot be reached with a legal plan. The checker keeps the monitor windows of neighbouring time slots to eight, across the frame edge too, and a re-lock closes every context. ``unit/tmon`` ``contexts`` covers both, and ``scripts/coverage.sh`` counts them at unit level from ``dv/coverage/unit_level.txt`` when that test passes in the same run.
   * - Whether a silence token of ``bmcd_vv`` or ``bmcd_pre`` is dropped depends on the load of its lane, and a dropped token leaves its bursts to the slot's later beats. A re-lock abort can then turn a burst that waited only for its lag symbols into an erasure, and in build A a burst that had taken every pair of its span closes with its full record instead of a relock erasure.
     - The token waits for a free input cycle and is dropped by the next beat of its slot (demodulator descriptions, section Silent slots). Both outcomes need a slot that a force or a re-lock has cut off, and the first also needs the re-lock's abort marker to arrive while the token waits. The model follows both to the cycle. ``top_s`` and ``top_a`` ``silence_abort`` make the first case. In ``top_s`` 142 silence tokens are dropped and 166 of the 256 stopped bursts lose their full record to the abort, in ``top_a`` 126 tokens are dropped, and every record is as the model gives it. No test sets out to make the second case.
   * - ``bmcd_monitor_checker`` bounds the start of the drain of a bank that took beats by its ready cycle plus 100 cycles and its end by an allowance of 2,000 cycles, and it leaves a synchronization beat undecided where its lateness falls between those bounds. A ``frame_start`` that falls inside the allowance, when the period before it has run its frames, raises the error "cannot tell whether the period runs on", although the input is legal.
     - The checker works from the ports of ``bmcd_top`` without a cycle model of ``bmcd_rpt`` (verification description, section Monitor and report model). The report scoreboard judges every beat to the cycle against the report model and ``RPT_LATE``. Tests keep their frame starts out of that allowance.
   * - A data burst that re-locks hold for 128 frame starts or more can take later samples of its slot as its own symbols (interface description, Records).
     - The demodulators read frame differences as signed 8-bit numbers, and within the limit of early strobes nothing bounds how long the erasure markers of a run keep a slot from falling silent. Found by reading the demodulator descriptions, ``bmcd_vv_front`` and ``bmcd_pre_front``, and not shown by a test.
   * - ``bmcd_plan`` keeps the lengths of four frames (``frame_lengths``, by frame number modulo 4). Re-locks that follow each other within four frames while the frame length changes would give a frame the length of another.
     - Every burst of a frame cut by a re-lock is erased, so no record uses the aliased length. Not shown by a test.

Model limits
------------

The reference model follows the specification to the cycle where the specification gives the cycle. These are the places where it does not, with what the scoreboard does about them.

.. list-table::
   :header-rows: 1

   * - Limit
     - Effect
   * - The scoreboard follows a misread plan entry (a miscorrection, or an upset with a zero syndrome) only where the entry is a data burst and reads as one. The model issues whatever word it reads, but the scoreboard reports a misread into another type, or of an empty entry into a burst, as an error.
     - No test can pass unchecked on such a misread. ``top_s`` ``plan_upset_triple`` and ``plan_upset_relock`` draw their misreads in the terminal field.
   * - The chain model filters every slot that is not forced off, also while it is idle, whereas post leaves the filter histories of an idle slot alone. A record depends on ticks before its switch only when its slot gets its first block after the switch tick, which only a force write can cause.
     - ``top_s`` ``iface_force`` releases a slot after its switch tick and keeps that slot forced off from reset, so that the block and the model both start it from zero histories. Without that its first record differed from the model in one LLR.
   * - The chain model acts on the re-lock pulse of a strobe, two cycles after it, only when that strobe's frame is still in progress then. It loses the re-lock of every strobe that another strobe follows within two cycles, and then makes no erasure run for the frames they cut.
     - No test of the lists drives re-locks less than 3 cycles apart. Probes outside the project with ``top_s`` ``relock_storm_lag`` and early strobes 1 and 2 cycles apart (235 and 50 strobes) found no erasure in the model, while the block erased 30,544 and 6,500 entries, so the checks that use the model's run failed. The same probe passes with strobes 3 cycles apart.
   * - The report model takes an erasure run of ``bmcd_plan`` as active from the ``frame_relock`` cycle, because the plan description gives the cycle in which a run ends but not the one in which ``plan_erasing`` rises.
     - The difference can matter only when a run starts while a closed bank of ``bmcd_rpt`` is waiting for its drain with fewer cycles left than the gap. No test makes that case.
