Known issues
============

This list holds every feature not yet built, every target not yet met or not yet measured, and every test that fails as listed. Each entry gives the reason. A release has none of the first two kinds that affect data or progress.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - 14 of the 30 cover points of the test plan are not hit by ``make coverage``
     - Acquisition outside the window, overflow erasure, synchronization burst missed (no signal, no monitor), rate change across a frame edge, acquisition with all monitors busy, early, late and missing strobe with the re-lock erasure, plan error on issue, dropped report and descriptor replacement are exercised only in unit benches, which the top-level cover points do not see, or only in ``top_s`` ``known_strobe``.
   * - Layout (``make pnr``)
     - Not run. The OpenROAD configuration in ``syn/config.mk`` has not been through the flow.

Targets not yet measured
------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Use case 1, full-load demodulation, symbol error rate within 1.0 dB (DE-QPSK) and 1.5 dB (DE-8PSK) of theory
     - Not yet measured at the top level.
   * - Use case 2, timing RMS of at most 1% of a symbol per burst, acquisition window, closed loop with 256 terminals
     - Waits for the monitors.
   * - Use case 3, plans rewritten every frame, one record per planned burst
     - Not yet measured at the top level.
   * - Use case 4, dynamic power at 25% occupancy at most 45% of full load
     - Not yet measured. Needs a gate-level activity run of the whole block.
   * - Use case 5, build A within a further 1 dB of use case 1
     - Measured at Es/N0 9 dB (symbol error rate near 5e-2, not 1e-2): 0.66 dB loss for DE-QPSK against the 2.0 dB limit (``top_a`` ``ser``). Not yet measured for DE-8PSK or at 1e-2.
   * - Use case 6, saturated input, empty carriers and a stalled decoder
     - Covered at unit level only.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Failure and cause
   * - ``top_s`` ``known_strobe``
     - After an early strobe, a slot whose burst had taken all its symbols, and whose next burst starts fewer than L symbols later because of the re-lock gap, gets two records for the next burst and none for its own, because the demodulator assumes burst starts at least L symbols apart. Slots that held both an opened burst and a pending next descriptor at the re-lock get no record for the next descriptor's burst, because the second flush block of post does not deliver its marker. Both break the one-record rule only after a re-lock.
   * - ``top_s`` ``known_ambiguity``
     - With every burst's carrier phase within ±0.5 degree of an ambiguity boundary, every record matches the model bit for bit and no burst outside slot 0 has more than 3 symbol errors, but three short 8PSK bursts at rate code 2 in slot 0 have 4 to 9 errors, and the same bursts fail with the phase 22.5 degrees away from the boundary. The likely cause is the DC removal loop of ``bmcd_in`` cutting into a slot-0 carrier centred at 0 Hz, not yet confirmed. The pooled 8PSK symbol error rate at 18 dB is also above theory taken 1.5 dB lower, a limit stricter than the requirement's, which applies at 1e-2.

Limitations
-----------

.. list-table::
   :header-rows: 1

   * - Limitation
     - Reason
   * - In build A, post times a burst's frequency-word release from ``len`` alone, so a preamble burst's word can switch up to 56 symbols early when the next burst in the slot belongs to another terminal.
     - Post does not know the preamble length. Not exercised, because the build A bench keeps terminal frequency words at zero.
   * - After a re-lock in a long frame, the erasure-only records of the cut frame can exceed the 256 records of the soft record queue even with the decoder ready. The excess records are dropped and counted, so the one-record-per-burst rule does not hold for them.
     - Plan issues the erasure run at up to one descriptor per cycle, faster than records leave. Pacing the run to the record queue would close this.
   * - A slot whose pending burst never receives another sample or marker keeps it pending, with no record until the slot is used again.
     - The give-up rule of the demodulator is driven by the slot's own traffic.
   * - Acquisition bursts 8.5 to 10.5 symbols off are not certain to be flagged outside the window, and when they are not, they are reported at a wrong whole symbol inside it.
     - Their unique-word ratio can reach the threshold, as the monitor description states. ``unit/tmon`` draws no burst in this range.
   * - Acquisition bursts more than 16 symbols off are not certain to be flagged outside the window.
     - A short burst can then lose pattern from both halves of its measured region. ``unit/tmon`` ``acquisition_far`` flagged 299 of 299 bursts 16 to 20 symbols off, but a longer run reported one of 142 missed with cause no signal instead.
   * - ``bmcd_csr`` drives ``check_grant`` combinationally from ``shadow_bank``, an exception to registered unit outputs.
     - Issue reads have no handshake and always win, so a registered grant would be decided before a clashing issue read is known. The path has 1.47 ns of slack before placement.
   * - The plan checker counts monitor demand per time slot. A monitor window touches the time slot before its own, so two neighbouring time slots share the eight contexts and some plans that would fit are rejected.
     - Every burst starts on a time-slot boundary and its window opens 8 symbols earlier. A finer count by window overlap would accept more synchronization bursts.
   * - In ``bmcd_soft`` the slot drained last when every slot ends a 256-symbol 8PSK burst in the same block reaches 127 of its 128 buffer words.
     - About 5 cycles of sequencer overhead per record. The full-load test passes with a margin of one word.
