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
     - The reset check passed on the whole netlists of builds S and A of the previous release's RTL (commit ``7c2e9cf``), and was not rerun on this release's clock gates. The traffic check runs unit by unit inside the RTL top level, through ``make power``. Every unit of build S passed it on this release's RTL: ``bmcd_in``, ``bmcd_fft``, ``bmcd_plan``, ``bmcd_rpt``, ``bmcd_soft`` and ``bmcd_vv`` on commit ``40d1b44``, ``bmcd_csr``, ``bmcd_tmon``, ``bmcd_pfb`` and ``bmcd_post`` on commit ``aa6c0f0``. The later changes of ``bmcd_rpt`` (``m_report_tvalid`` held low in reset) and ``bmcd_post`` (flush debt) have not run as netlists. ``bmcd_pre`` of build A has not run as a netlist (``POWER_BUILD=a`` was not run). The whole netlist has never been simulated in one traffic run, because a Verilator build of it does not fit in memory (implementation notes).
   * - Whole-block timing (``make synth``)
     - Builds S and A met 3,051 ps with +792.1 and +717.6 ps on the previous release's RTL (commit ``7c2e9cf``). This release added clock gates and their enables in most units, ``plan_slot_enable_early`` and ``slot_idle`` between ``bmcd_plan``, ``bmcd_csr``, ``bmcd_fft`` and ``bmcd_post``, and a new coefficient macro, and neither build has been synthesized whole since. Each unit of build S synthesized alone for ``make power`` meets the clock at the slow corner. Worst setup slack on the RTL of commit ``40d1b44``: ``bmcd_fft`` +1,047, ``bmcd_plan`` +1,357, ``bmcd_rpt`` +842, ``bmcd_soft`` +861, ``bmcd_vv`` +1,065 ps. On the RTL of commit ``aa6c0f0``: ``bmcd_in`` +816.3, ``bmcd_csr`` +1,431.0, ``bmcd_post`` +1,179.4, ``bmcd_pfb`` +1,347.4, ``bmcd_tmon`` +842.5 ps. ``bmcd_pre`` was not synthesized with its clock gates, and ``bmcd_post`` not with the flush-debt fix that came after ``aa6c0f0``.
   * - Unit layouts (``make pnr``)
     - Only ``bmcd_in`` has been laid out, on an earlier release's RTL, and it passes. No layout ran in this release. ``bmcd_plan`` (28,430 cells), ``bmcd_csr`` (30,675), ``bmcd_rpt`` (30,790) and ``bmcd_fft`` (42,003) remain to be laid out. The earlier run of ``bmcd_plan`` stopped in detailed routing after 2 hours 20 minutes with about 1,900 violations left, and its congestion and DRC reports were not kept, so the cause of the slow convergence is not yet known. Six units are above 60,000 cells after synthesis and do not fit the machine's memory, because the flow needs about 18 GB for 60,000 cells on ASAP7: ``bmcd_post`` (218,716 on the RTL of commit ``aa6c0f0``), ``bmcd_pre`` (206,733), ``bmcd_pfb`` (205,345), ``bmcd_tmon`` (162,682), ``bmcd_vv`` (151,174) and ``bmcd_soft`` (74,250).

Failing tests
-------------

No test fails. ``top_s`` ``soft_overflow`` passes now that the model follows the beat schedule of the demodulator description, and ``top_s`` ``plan_upset_dense`` passes since the soft record queue takes a record from each lane in one cycle.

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
     - The token waits for a free input cycle and is dropped by the next beat of its slot. Both outcomes need a slot that a force or a re-lock has cut off, and the first also needs the re-lock's abort marker to arrive while the token waits (demodulator descriptions, section Silent slots).
   * - ``bmcd_monitor_checker`` expects every planned synchronization burst in its terminal's timing report and does not follow late beats.
     - Late beats need a period shorter than the drain rule, which the checker does not follow either. The report scoreboard checks them against the report model and ``RPT_LATE``. ``top_s`` ``drain_edge_ts0``, whose four frame 1 beats are late, ends before the checker expects the reports of that period.
   * - The figure of use case 4 (40.5%, ``make power``) is the sum of two runs on RTL that differs in one line of ``bmcd_csr``, and it is for build S only. ``bmcd_rpt`` and ``bmcd_post`` changed slightly after the runs, and ``bmcd_pre`` of build A has never been measured.
     - ``make power`` sums one build folder, and the bench builds of the three largest units take 30 minutes to over 2 hours each, so the units ran in two sets of runs. ``bmcd_csr`` gave the same figure in both. The later changes add a few gates (implementation notes, Power of this release). ``POWER_BUILD=a`` builds the bench of ``bmcd_pre``, which was not run.

Model limits
------------

The reference model follows the specification to the cycle where the specification gives the cycle. These are the places where it does not, with what the scoreboard does about them.

.. list-table::
   :header-rows: 1

   * - Limit
     - Effect
   * - The scoreboard follows a misread plan entry (a miscorrection, or an upset with a zero syndrome) only where the entry is a data burst and reads as one. The model issues whatever word it reads, but the scoreboard reports a misread into another type, or of an empty entry into a burst, as an error.
     - No test can pass unchecked on such a misread. ``top_s`` ``plan_upset_triple`` and ``plan_upset_relock`` draw their misreads in the terminal field.
   * - The demodulator schedules (``bmcd_vv_timing``, ``bmcd_pre_timing``) still run an early and a late variant of each lane, made for inputs with a window of cycles. The post model now gives every lane beat and erasure marker its one leave cycle, so the two variants see the same inputs.
     - The variants agree, so no record is left open to overflow or to a drop by an erasure marker, and they cost run time only. ``top_s`` ``strobe_faults``, ``plan_upset_stall``, ``plan_upset_dense``, ``replace``, ``forced_off``, ``forced_off_half``, ``force_relock``, ``relock_long``, ``bad_input``, ``silence`` and ``full_load`` and ``top_a`` ``forced_off``, ``reset_traffic`` and ``silence`` pass with every record compared and none open.
   * - A silence token that the model places can be dropped in the block, when the lane stays busy from the token's due cycle until the slot's next beat arrives. The model acts on the token at once. The demodulator descriptions give the drop to the cycle and what the later beats then do (section Silent slots of each), and the model does not yet follow them.
     - The record is the same either way, because the later samples make the same decisions and cuts, except where a re-lock abort reaches the burst while the token waits (see the limitation on silence tokens above). No test makes that case. The beats that the token made in the model get no leave cycle, and their soft overflow is open. Each run counts them at its end (``demod_beats_timed``) and prints the reason. ``top_s`` ``strobe_faults`` has 38 of 65,123 beats untimed and ``force_relock`` 24 of 30,986, and ``top_a`` ``reset_traffic`` 16 of 62,781.
