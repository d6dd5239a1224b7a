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
   * - Use case 4, dynamic power at 25% occupancy at most 45% of full load (``make power``)
     - Not measured for the block. ``make power`` now takes activity from gate-level runs of each unit inside an RTL top level, because a Verilator build of the whole netlist does not fit in memory. Five of the ten units have run, with every pin annotated and every record compared with the model: ``bmcd_in``, ``bmcd_fft``, ``bmcd_plan``, ``bmcd_csr`` and ``bmcd_rpt`` draw 12.80 mW at full load and 12.77 mW at 25% occupancy, so none of them follows occupancy (the coefficient macros of ``bmcd_csr`` alone draw 4.95 mW). The bench builds of ``bmcd_pfb``, ``bmcd_post``, ``bmcd_vv``, ``bmcd_tmon`` and ``bmcd_soft`` were stopped unfinished after 27 to 70 minutes of Verilator each, up to 4 GB, on the shared machine, so the ratio and the front end's share are not known. This is the second attempt at the figure.
   * - Whole-block setup slack at 3,051 ps before placement (``make synth``)
     - Missed in build S by -236.9 ps (3 endpoints, total -656.2 ps), on the RTL with the per-bank write register of the sample buffer, which removed the earlier -3,403 ps. The three endpoints are in the window front end of ``bmcd_vv`` lane 1, where the write and enable of the context RAM each drive 33 macro pins and feed the state update. Those controls now come from registers, as in ``bmcd_pre``, so a slot change of ``bmcd_vv`` takes 5 cycles, and the demodulator description gives the beat schedule that follows. ``bmcd_vv`` synthesized alone with the stage (``scripts/synth.sh rtl/bmcd_s.f bmcd_vv``) meets timing with +1,075.8 ps, and ``make synth`` of build S with the stage in place met timing with +792.1 ps and no failing endpoint (954,682 cells). The block has not been synthesized again since the stage went back in. This is the second attempt at the block's timing. Build A was not run to the end on this RTL, because it was stopped twice when the shared machine fell below 2 GB of free memory. The run also predates the clock gates added to ``bmcd_post``, ``bmcd_soft``, ``bmcd_tmon`` and ``bmcd_rpt`` and the front-end power changes.
   * - Netlist checks (``make gate``)
     - Not run on the current netlist. The Icarus compile of the reset check needs about 10 GB (10.2 KB per cell, measured on ``bmcd_in``) and was stopped at 8.2 GB next to a running layout. The traffic run needs one Verilator library per unit, because Verilator parses every module of the 117 MB netlist file (6.2 GB before it reaches the first unit), and that flow is not built.
   * - Mutants killed or proved equivalent (``make mutants``)
     - Mutant 48, which resets ``ram_write_reg`` of the preamble context stage to 1, survives all six ``smoke/pre`` tests and is now proved equivalent by eqy, with its control change proved not equivalent. Rows 2 and 12 were proved again with the ``sby`` strategy, because the ``sat`` strategy of their earlier proofs passes any partition that holds a register. Mutant 35 on the window context stage is killed by ``smoke/vv`` ``half0``. ``make mutants`` was not run as a whole, only rows 2, 12 and 48 with ``scripts/mutants.py run``.
   * - Unit layouts (``make pnr``)
     - Only ``bmcd_in`` has been laid out, on the previous release's RTL, and it passes. ``bmcd_plan`` (31,237 cells after synthesis) was started on this release's RTL with ``NUM_CORES`` of 3. It placed, built its clock tree and routed globally, and its detailed routing was stopped after 2 hours 20 minutes, with about 1,900 violations left at 80% of its second iteration, so no result is given. ``bmcd_rpt``, ``bmcd_csr`` and ``bmcd_fft`` were queued behind it and not reached. ``bmcd_pfb``, ``bmcd_post``, ``bmcd_vv``, ``bmcd_pre``, ``bmcd_soft`` and ``bmcd_tmon`` are above 60,000 cells, which needs more memory than the 23 GiB machine has free while other work runs.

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
   * - Idle slots still cost corner-turn writes in ``bmcd_post`` and last-stage work in ``bmcd_fft``.
     - The slot enable of a block becomes valid only after the FFT has sent most of that block's ticks. Holding that work for idle slots needs the enables from ``bmcd_plan`` one unit earlier.
   * - ``bmcd_csr`` drives ``check_grant`` combinationally from ``shadow_bank``, an exception to registered unit outputs.
     - Issue reads have no handshake and always win, so a registered grant would be decided before a clashing issue read is known. The path had 1.47 ns of slack before placement when it was last timed alone.
   * - Cover points ``acquisition_with_monitors_busy`` and ``sync_burst_missed_no_monitor`` are not hit at the top level.
     - They cannot be reached with a legal plan. The checker keeps the monitor windows of neighbouring time slots to eight, across the frame edge too, and a re-lock closes every context. ``unit/tmon`` ``contexts`` covers both, and ``scripts/coverage.sh`` counts them at unit level from ``dv/coverage/unit_level.txt`` when that test passes in the same run.

Model limits
------------

The reference model follows the specification to the cycle where the specification gives the cycle. These are the places where it does not, with what the scoreboard does about them.

.. list-table::
   :header-rows: 1

   * - Limit
     - Effect
   * - Coefficient writes take effect in the model at the beam edge after the APB write returns, which can be one tick later than the first row read of the block that uses them.
     - Records whose samples pass through those ticks are not compared (``coef_error``, ``coef_error_monitors``).
   * - The model ends the coefficient-error mark of a zeroed codeword at the first write into it. The register description holds ``coef_error`` until all four coefficients of the codeword have been written.
     - Records whose samples pass between the first and the last of those writes could carry the flag in the RTL and not in the model. ``coef_error`` and ``coef_error_monitors`` do not compare the flag from the error until two frames later, which covers their repair writes, so both pass.
   * - Soft record drops are not modelled, because the model does not know which buffer words a dropped record frees.
     - ``bad_input`` accepts an overflow erasure in its drop window.
   * - The build A model has no decision times.
     - Build A overflow is decided by the model only where the buffer surely has room, and either record is accepted elsewhere.
   * - The report drop rule is checked against windows of queue-entry cycles, not to the cycle. A drain record's window comes from the model's terminal order (within 3,000 cycles), an acquisition record's from its model time (within 2,000 cycles).
     - A drop one record early or late inside those windows passes.
   * - The post model erases a replaced descriptor at its store and an expired one when its lane takes the unit that holds its start, with the earliest queue cycle of the first check (four cycles after the unit arrives). It does not follow the expiry checks cycle by cycle (one per cycle, spaced in each lane and waiting for its erasure queue) or the check dropped by a re-lock, and it applies a store before or after all blocks of a unit, so a store in the decision window of a block that takes the pending descriptor is not modelled.
     - An erasure marker can leave post later in the unit, or a unit later, than in the model. Record contents and causes are unchanged, and the scoreboard does not compare the order of soft records. A force lifted while a check is still owed, or an expiry near a re-lock, could give another outcome, so the tests change the force registers only in units where the forced slots are idle (``top_s`` ``replace``, ``forced_off`` and ``forced_off_half``, ``top_a`` ``forced_off``). ``force_relock`` forces slots across re-locks, but every slot it forces off has a burst in every time slot, so its descriptors are replaced and none expires.
   * - Plan upsets of three or more bits are not modelled, and an issue that a re-lock interrupts counts the reads of its remaining entries twice in the expected ECC counters. The plan description does not say whether the reads that plan drops behind an erasure descriptor count.
     - No test makes such an upset or combines an upset with a re-lock.
   * - An erasure marker from post's erasure queue has no cycle in the model's lane schedule, only a window from 34 cycles after it was queued to 545 cycles after the later of that and the hand-over at which the model sends it.
     - The demodulator schedule is run with every such marker at both ends of its window, and each may hold back one later beat of its lane, so soft overflow is decided only where both give the same answer. These markers come only around re-locks, plan errors and replaced or expired descriptors. ``plan_upset_stall`` stalls the decoder while plan-error erasures are queued and leaves no record open to overflow.
   * - A silence token that the model places can be dropped in the block, when the lane stays busy from the token's due cycle until the slot's next beat arrives. The model acts on the token at once.
     - The record is the same either way, because the later samples make the same decisions and cuts. The beats that the token made in the model get no leave cycle and are counted at the end of each run (``demod_beats_timed``, 38 of 65,123 beats in ``strobe_faults``), and their soft overflow is open.
