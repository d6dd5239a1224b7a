Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, every test that fails as listed, and every weakness that a test, a review or a reading of the design has shown. Each entry gives the reason and, where something was run, what was run. A release has none of the first two kinds that affect data or progress.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Cover points ``plan_error_on_issue`` and ``plan_error_erasure`` are not hit by ``make coverage``
     - They cannot be reached from the ports of ``bmcd_top``. ``ECC_INJECT`` corrupts only codewords that APB writes, APB writes only the shadow bank, and the checker rejects a commit with an uncorrectable entry. The issue path and its erasure are checked in ``smoke/csr`` and ``smoke/plan``.
   * - Cover points ``acquisition_with_monitors_busy`` and the missed synchronization burst with cause no monitor are not hit at the top level
     - They cannot be reached with a legal plan. The checker keeps the monitor windows of neighbouring time slots to eight, across the frame edge too, and a re-lock closes every context. The missed report with cause no monitor is tested at the monitor level (``unit/tmon`` ``contexts``).

Targets not yet measured or not met
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Use case 4, dynamic power at 25% occupancy at most 45% of full load (``make power``)
     - Not measured. The synthesized block has about 960,000 cells, and the Verilator build of the netlist passed 9.3 GB while the machine was near its memory limit, so it was stopped. The netlist bench runs on the RTL and scores every record at both loads. The share of the front end, which the architecture puts at about 27% for the target to be reachable, is not known either.
   * - Whole-block setup slack at 3,051 ps before placement (``make synth``)
     - Missed, -3,403 ps in both builds, with 26,112 of the 26,154 failing endpoints in the ``bmcd_pfb`` sample buffer. Each bit of the ``bmcd_in`` output drives the write data of every sample word, and nothing buffers that fanout before placement, because ABC maps each module of the kept hierarchy alone. Both units meet timing when synthesized alone. One write-data register per bank in ``bmcd_pfb_buffer`` would cut the fanout. The run used the RTL before this release's changes to ``bmcd_in`` (the DC loop is now a 35-bit subtract, shift and add in one cycle, not yet timed), ``bmcd_tmon``, ``bmcd_post`` and ``bmcd_soft``.
   * - Netlist checks (``make gate``)
     - The reset check found ``m_soft_tlast`` unknown after reset on that netlist, because it came from the unreset head of the output queue. The RTL now holds it low while no transfer is offered, but the check has not been run again. The traffic run of the netlist was not run, for the memory reason above.
   * - Unit layouts (``make pnr``)
     - Only ``bmcd_in`` was laid out, and it passes. ``bmcd_fft`` was started and stopped for lack of time. ``bmcd_csr``, ``bmcd_plan`` and ``bmcd_rpt`` were not run, and ``bmcd_pfb``, ``bmcd_post``, ``bmcd_vv``, ``bmcd_pre``, ``bmcd_soft`` and ``bmcd_tmon`` are above 60,000 cells, which needs more memory than the 23 GiB machine has free while other work runs.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Failure and cause
   * - ``top_s`` ``known_coef_error_monitors``
     - ``coef_error`` with monitor bursts and random backpressure on both outputs. The draw picks coefficient h[42] for the double-bit error, and after the row is rewritten with the same value, data records of every rate and lane differ from the model by one LLR step and timing reports by their last fraction bits, for at least three frames. Whether the model's repair or the RTL restores the coefficient differently is not yet known. The original ``coef_error`` run, which draws another coefficient, passes.
   * - ``top_a`` ``known_bad_input``
     - ``SOFT_RECORDS`` reads 1,758 where 1,757 records were received. Every received record matches the model and ``SOFT_DROPPED`` equals the planned bursts without a record. The counter counts records queued and is read while traffic goes on, so a record queued after the last one received may explain it, but that is not yet confirmed. The run passed before this release's change that lets the soft output fetch the next record early.
   * - ``unit/tmon`` ``known_paused_stream_1024``
     - A beat of a slot exactly 1,024 cycles after the previous one does not stop the ``bmcd_tmon`` time-out, which closes the context in that cycle and reports the burst missed with cause relock. The monitor description keeps the context open in that case. The same run with a gap of 1,023 cycles passes. The gap lies beyond the 1,000-cycle pause that the description allows a stream.

Limitations
-----------

.. list-table::
   :header-rows: 1

   * - Limitation
     - Reason
   * - In build A a started burst whose slot falls silent before its last data symbol stays open until the slot delivers more samples.
     - The time-base give-up of ``bmcd_pre`` ends pending bursts only. Closing a started burst with null samples would need the model to follow their exact timing, because the last symbols are interpolated from the samples that follow. Build S closes such bursts (``top_s`` ``silence``).
   * - A re-lock early in a fully planned long frame also erases time slots 1 to 3 of the new frame (at ``L_TS`` of 19).
     - The erasure run is paced to the soft output, about ``R + 7E`` cycles for ``R`` entries read and ``E`` planned (``smoke/plan`` ``relock_long``, ``top_s`` ``relock_long``).
   * - The plan checker counts monitor demand per time slot. A monitor window touches the time slot before its own, so two neighbouring time slots share the eight contexts and some plans that would fit are rejected. With ``N_TS`` of 2 a window whose reach-back and spill fall on the same time slot is counted there twice, so a plan of eight synchronization bursts spread over the two time slots is rejected.
     - Every burst starts on a time-slot boundary and its window opens 8 symbols earlier. A finer count by window overlap would accept more synchronization bursts.
   * - ``bmcd_csr`` drives ``check_grant`` combinationally from ``shadow_bank``, an exception to registered unit outputs.
     - Issue reads have no handshake and always win, so a registered grant would be decided before a clashing issue read is known. The path has 1.47 ns of slack before placement.
   * - ``rtl/vv/bmcd_vv_front.v`` holds about 680 lines, above the 600 lines at which a module is split.
     - The burst-start bookkeeping for starts closer than L symbols was added there.

Model weaknesses
----------------

A review of the reference-model changes against the specification text found the following. The records these affect are judged by the looser re-lock rules of the record scoreboard, so no test fails on them today.

.. list-table::
   :header-rows: 1

   * - Weakness
     - Effect
   * - ``bmcd_chain`` drops the run flag of a cutoff issue point that joins an erasure run.
     - With ``N_TS`` of 1 the scoreboard would reject correct relock records.
   * - ``bmcd_chain`` restarts the run end when a second re-lock meets an erasure run in progress, where plan extends it.
     - Time slots near the end of the run can be judged with the wrong cause.
   * - The plan description gives the erasure run length as about ``R + 7E`` cycles, and the chain takes it as exact with no read latency.
     - Time slots at the run's end are judged to a tolerance the text does not state.
   * - The silence token of the demodulator description does not say what happens to a token that is due while its slot wakes, and the chain counts handed units where ``bmcd_vv`` counts time-base units.
     - The model can place a give-up a unit earlier or later than the RTL. The record contents do not change.
   * - The post model does not erase a descriptor that is still in the post intake at a re-lock, and handles a re-lock at its next unit.
     - Both are hidden by the scoreboard's re-lock rules.
   * - ``bmcd_rpt`` has no reference model of its drop rule, and ``bmcd_soft_model`` never sets the overflow flag.
     - The drop rule is checked only by ``bmcd_rpt_checker``, and overflow decisions come from the counters the scoreboard reads.
