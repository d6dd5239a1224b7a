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
     - Missed with 55.3%: every unit of build S ran as its own netlist inside the RTL top level with every pin annotated, and the block draws 79.141 mW at full load and 43.747 mW at 25% occupancy. This is the third attempt at the figure and the first with every unit measured. The front end draws 11.943 mW, 15.1% of full load, below the architecture's 27% budget, so the front end is not what keeps the block from the target. The parts that do not follow occupancy are the front end (11.37 mW in ``bmcd_pfb`` and ``bmcd_fft``), ``bmcd_post`` (9.96 mW at 25%, 0.353 of its full load, because its corner turn writes every slot), the flops of ``bmcd_vv`` (7.66 mW at 25% against 8.08 mW at full load, not yet traced), the coefficient macros of ``bmcd_csr`` (4.95 mW at both loads) and the flops of ``bmcd_plan`` (1.15 mW at both loads). The per-unit breakdown is in the implementation notes. The runs used the RTL of commit ``c95830f`` and predate the clock gates of this release in ``bmcd_rpt``, ``bmcd_fft`` and ``bmcd_pfb``, whose effect is not measured. Not yet built: one coefficient read per row for branches ``p`` and ``63 - p`` with the macros held disabled in idle cycles, slot-block gating of the ``bmcd_vv`` flops, gating of the ``bmcd_plan`` flops, and slot enables one unit earlier so that ``bmcd_fft`` and ``bmcd_post`` skip idle slots.
   * - Netlist checks (``make gate``)
     - The reset check passed on the whole netlists of builds S and A from this release's synthesis: every control output known and low at the end of reset, and ``ID`` read back. The traffic check has run unit by unit: each of the ten units of build S, as its own netlist inside the RTL top level, passed the runs of ``make power`` with every record compared with the model, on the RTL of commit ``c95830f``. ``bmcd_pre`` of build A has not run as a netlist, because the power bench builds build S only. The whole netlist has never been simulated in one traffic run, because a Verilator build of it does not fit in memory (implementation notes).
   * - Unit layouts (``make pnr``)
     - Only ``bmcd_in`` has been laid out, on an earlier release's RTL, and it passes. No layout ran in this release. ``bmcd_plan`` (28,430 cells), ``bmcd_csr`` (30,675), ``bmcd_rpt`` (30,790) and ``bmcd_fft`` (42,003) remain to be laid out. The earlier run of ``bmcd_plan`` stopped in detailed routing after 2 hours 20 minutes with about 1,900 violations left, and its congestion and DRC reports were not kept, so the cause of the slow convergence is not yet known. Six units are above 60,000 cells after synthesis and do not fit the machine's memory, because the flow needs about 18 GB for 60,000 cells on ASAP7: ``bmcd_post`` (226,682), ``bmcd_pre`` (206,733), ``bmcd_pfb`` (202,717), ``bmcd_tmon`` (163,620), ``bmcd_vv`` (151,174) and ``bmcd_soft`` (74,250).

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
   * - No test fills a lane's erasure queue in ``bmcd_post`` to its 33 entries.
     - The depth covers the 32 descriptors of one issue in a lane and one expiry, because expiry checks wait for an empty queue (slot processing and stream descriptions). A directed test of the worst case needs every slot of a lane open with a beat in every cycle and an expiry just before the issue, and it is not written. The bound checker asserts that no entry meets a full queue, and ``top_s`` ``plan_upset_dense`` reaches 64 erasures per time slot without loss.
   * - ``top_s`` binds the checkers of ``bmcd_top``, ``bmcd_post``, ``bmcd_soft`` and the monitors only, while ``top_a`` binds every unit checker.
     - The other unit checkers run in their own benches. A fault that only a unit checker sees in full traffic can pass ``top_s``, as the record-queue overrun did until the soft checker was bound.
   * - ``issue_error`` of ``bmcd_csr`` is also driven for a cycle when the scrubber or the checker decodes a double-bit error in the bank being issued.
     - ``bmcd_plan`` samples it only at its own issue latency, so no descriptor is affected, but the cover point ``plan_error_on_issue`` can also be hit by such a read. The plan upset tests hit it on issue reads as well, and ``plan_error_erasure`` only on an issued erasure.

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
