Top-level verification
======================

The top-level testbench drives the beam port with the sum of many terminal models, drives the frame strobe and the APB port, and collects the soft-burst and timing-report streams. A scoreboard compares every soft-burst record with a transaction-level model of the whole path. The model reuses the channelizer classes of the front end (``dv/model``) and adds the slot-path classes in ``dv/model/slot``, all written from the specification pages. The terminal models also keep every symbol they send, so the scoreboard counts symbol errors against the transmitted data as well as against the model.

Terminal and beam models
------------------------

The classes are in ``dv/top`` and are compiled through ``dv/top/bmcd_top_pkg.sv`` with ``+incdir+dv/top``.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``bmcd_terminal``
     - Terminal number, timing offset in symbols, frequency offset in Hz and RMS amplitude. It creates bursts with a random carrier phase and converts an Es/N0 to an amplitude for a given noise level.
   * - ``bmcd_burst``
     - Slot, rate code, modulation, type, length, frame, start tick, offsets and amplitude. It draws the symbols and keeps them with the Gray bits of every differential symbol.
   * - ``bmcd_pulse``, ``bmcd_pulse_bank``
     - Root-raised-cosine pulses (roll-off 0.25, ±12 symbols, Kaiser window with beta 5) sampled at the beam rate, one table per symbol period and per 1/256 of a cycle, built on first use
   * - ``bmcd_beam``
     - Sum of all active bursts mixed to their slots, complex AWGN, rounding and clipping to the 10-bit ADC range, one sample per call

Data bursts carry random differential symbols. Symbol 0 is the reference, and symbol ``k`` is symbol ``k - 1`` advanced by the differential symbol whose Gray bits were drawn, so the record of a burst holds the bits that the soft output must deliver. Synchronization bursts alternate between the points 0 and ``M / 2`` on every symbol, starting with 0. Acquisition bursts end in the 32 symbols of the unique word of the monitor description (bit ``i`` is symbol ``i``, a set bit sends ``M / 2``).

The pulse centre of symbol ``j`` of a burst starting at tick ``b`` of frame ``f`` lies at beam cycle ``40 (f F + b) + j T - 0.5 + tau T``, where ``F`` is the frame length in ticks, ``T`` the symbol period in cycles and ``tau`` the timing offset. Cycle 0 of the beam model is the first frame start. The carrier phase is referred to the first pulse centre, and the slot mixer uses the absolute beam cycle, which agrees with the channelizer because every frame is a multiple of 64 cycles. Each pulse is scaled to an energy of ``T`` samples, so a burst of amplitude ``A`` has a mean power of ``A^2`` and an Es/N0 of ``A^2 T / sigma^2`` against complex noise of variance ``sigma^2`` per sample. The ADC quantization adds 1/6 to ``sigma^2``.

Slot-path reference model
-------------------------

The classes are in ``dv/model/slot`` and are compiled through ``bmcd_slot_pkg.sv``.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``bmcd_post_model``
     - Corner-turn scaling, rotator with the quarter-wave table, NCO, HB1, HB2 and RRC with their kept phases, corrected tags, ``on_time``, switch and marker times, opening markers and open slots, and the erasure of pending descriptors that are replaced or expire. Each lane takes a unit of 8 ticks with its own list of slots and its own hand-over cycle and returns its beats in order, each with its issue cycle in the lane. Where the bench gives each unit's arrival cycle, each descriptor's store cycle and each ``frame_relock`` cycle, the model runs cycle by cycle and gives every beat the cycle in which it leaves its lane. It then reads each slot for its block in the read cycle of the lane schedule, follows the replacement table and expiry rules 1 to 7 of the slot processing description, and places each erasure marker at its leave cycle by the erasure-queue rule.
   * - ``bmcd_vv_model``
     - Vectoring CORDIC, M-th power table, window sums truncated at the burst edges, unwrapping, decisions, differential decoding, rebuilt symbols and the Es/N0 code with its logarithm table. It returns the open, symbol, close and erase beats of each slot.
   * - ``bmcd_vv_timing``
     - Beat schedule of each demodulator lane: tokens and their ready cycles, slot changes, work cycles, silence tokens and the order of the output
   * - ``bmcd_pre_model``
     - The build A demodulator: pairing of the post samples, the marker, abort, give-up and cut rules, the preamble tone sums with their common scaling, the timing fraction, the nine unique-word correlations, the cubic Farrow interpolator, the decision-directed loop, the beats and the counters. It reuses the CORDIC, the rebuilt-symbol tables and the Es/N0 code of ``bmcd_vv_model``.
   * - ``bmcd_pre_timing``
     - Beat times of each build A demodulator lane: queue entries of pairs, markers and silence tokens, the active slot and its change, the extra processing cycles of cuts, late give-ups and ended bursts, and the order of the output
   * - ``bmcd_soft_model``
     - Max-log LLRs with the 8PSK half-angle metric, scaling and saturation, byte packing and the two header beats with the cause rules, the buffer words of every slot and the record queue
   * - ``bmcd_desc_fields``
     - Packing and unpacking of burst descriptors

The check bench of these models (``dv/model/slot/check``) joins them into one path with three classes of its own.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``bmcd_plan_table``, ``bmcd_plan_model``
     - Plan entries in the register layout, one table per frame from the frame it takes effect, descriptors as plan issues them and the enable interval of each burst from the enable margins of the plan description
   * - ``bmcd_path_model``
     - One beam sample per call through ``bmcd_in``, ``bmcd_pfb``, ``bmcd_fft``, descriptor issue one unit into each time slot, slot enables, post, the demodulator and soft output. Cycle 0 is the first frame start, and the expected records collect in ``records``.
   * - ``bmcd_bit_scoreboard``
     - Hard decisions of each record scored against the bits the terminal sent

All three models are bit exact to their pages. The demodulator model decides a burst once its last symbol has arrived, and ``bmcd_vv_timing`` gives each of its beats the cycle in which it leaves, following the beat timing of the demodulator description. Every on-time sample and every opening or abort marker is a token of its lane with the work cycles that the model used for it, and each decision and ordered erase beat is made in its own work cycle. The lane then sends a close, an erase made at once or the oldest decision, in that order of preference. The model works on the beats of a lane in the order of their input cycles, and it works on a silence token only in the cycle in which the token enters by the rules for due tokens. A beat of the slot that comes before that cycle drops the token, so the model never works on it, and the slot's later beats end its bursts as the section Silent slots of the demodulator description gives. The schedule starts from the cycle in which each lane beat of post reaches the demodulator, 33 cycles after the lane issues it, and the post model gives every beat its issue cycle from its lane's hand-over and its place in its block. An erasure marker from post's erasure queue gets its leave cycle from the post model as well, by the erasure-queue rule, from the queue cycle of its descriptor or expiry check and the lane beats already placed (see the post unit bench). The chain runs the post model up to the current cycle, which hands a marker to the demodulator model once no later unit, store or check can move it, from 38 to 2 cycles before it leaves. So every input of the demodulator schedule has one cycle, and each lane has one schedule. The demodulator model sees only the slots of each lane's list while they are open, as the block does. It still runs the filters of the other slots that are not forced off, and drops their samples. The soft model takes the demodulator beats in the order of their input cycle in soft, lane 0 first in a cycle, holding each beat back until no beat with an earlier cycle can still come, also from a burst whose decisions are placed but not yet made. It keeps the buffer words of every slot and the records of the record queue. Words are released at the LLR beats and records completed at the ``tlast`` beats that the soft monitor sees at the output, up to 7 cycles after each beat's input cycle as the soft-output description gives, so the model decides every overflow erasure and every record dropped at the full queue. A dropped record releases the words of its burst at its close or erase beat, and the scoreboard then expects no record for the burst.

At its end every top-level run prints ``demod_beats_timed`` with three more counts. A beat without a leave cycle (``untimed``) and a post beat that reached the demodulator model after the cycle that the model had run to (``late_inputs``) are errors. A beat that a reset stopped before it left (``cut_by_reset``) is dropped, because the output lanes are idle from the cycle in which reset is asserted. The run also prints how many silence tokens entered and how many a beat of their slot dropped (``silence_tokens_entered``).

Every top-level run prints how many records it compared beat for beat (``records_compared``) and how many it did not, by reason: open to overflow, in a relax window of the test, or without a model record. Records that the model drops and that are missing are counted as ``drops_matched``.

Monitor and report model
------------------------

The top-level bench also follows every synchronization and acquisition burst to the timing-report port. The lane beats that the slot-path model gives for each unit go on into the monitor model of ``dv/model/mon`` and from there into a report model written from the monitor description. The report scoreboard compares every record on ``m_report_*`` with it, field for field, while both ``m_soft_tready`` and ``m_report_tready`` can be driven at random.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``bmcd_monitor_path`` (``dv/top/env``)
     - Feeds the lanes of each unit to ``bmcd_mon_model`` in the cycles of the lane schedule, passes ``frame_relock`` to it, follows the frame starts of the schedule, the erasure runs of the chain's plan model and the writes of ``RPT_PERIOD_FRAMES``, takes each burst outcome with its cycle on ``s_meas_*``, and builds the report model from the outcomes, the frame starts, the erasure runs and the resets
   * - ``bmcd_rpt_model`` (``dv/model/mon``)
     - The report unit cycle by cycle: the input queue, the next-frame queue of 8 beats, correction periods opened and closed at ``frame_start`` and run on while the other bank still holds a period that has not been drained, the bank or lateness of each beat, the accumulator entry of each terminal, drains under the hold rule with their start and end cycles, the averages with ``Rc(c)``, acquisition records, the record queue with its drops and its output on ``m_report_tready``, and the bits of both record formats
   * - ``bmcd_report_port``
     - Formatter model on ``m_report_tready`` (always ready, random or stalled) and the record monitor, which checks the two-beat framing and the reserved bits
   * - ``bmcd_report_scoreboard``
     - Record comparison, missing, extra and dropped records, the output cycles of every record, and one outcome per planned monitor burst counted from the plans of the schedule
   * - ``bmcd_monitor_plans``
     - Turns data bursts of a random plan into synchronization and acquisition bursts while the plan checker passes, and places a synchronization burst on a silent carrier

Timing reports are matched by terminal and first frame of the period, and acquisition records by frame, time slot and slot. A timing report must carry as many measured and missed bursts as the plans of its period hold for the terminal, less the beats that the report model finds late, and a terminal whose beats of a period are all late must get no report. Every planned acquisition burst must give one record. At the end of a run the environment reads ``TMON_MEASURED``, ``TMON_NO_MONITOR``, ``TMON_NO_SIGNAL``, ``TMON_OUTSIDE``, ``TMON_LOST``, ``RPT_LATE``, ``RPT_LOST`` and ``RPT_DROPPED``. Each read must return the model's count in its setup cycle, that is the events that the monitor description counts from that cycle or earlier since the last reset. The model gives every beat its cycle on ``m_meas_*``, every marker without a context and every lost miss its evaluation cycle, and every late beat, lost beat and dropped record of ``bmcd_rpt`` its cycle. ``TMON_LOST`` and ``RPT_LOST`` must also be 0, and ``RPT_DROPPED`` must be 0 unless the test lets the formatter stall. The ``REPORT_DROPPED`` and ``RECORD_DROPPED`` bits of ``INT_STATUS`` must be set exactly when ``RPT_DROPPED`` and ``SOFT_DROPPED`` are above 0.

A test run with ``+poll_counters=1`` also polls the monitor counters while the traffic runs on, during the wait of about 20,000 cycles before the model is drained. The reads are back to back. ``TMON_MEASURED`` takes every other read, and ``TMON_NO_SIGNAL``, ``TMON_OUTSIDE`` and ``TMON_NO_MONITOR`` take the others in turn. A gap of one cycle after every seventh read moves the reads across every phase of the lane schedule. Every read is scored in the same way once the model has run past it. A read is decisive when the model's count changes in the cycle before or after its setup cycle, so that a counter one cycle early or late fails it, and a polling run with no decisive read fails. The run prints the reads, the decisive reads and the wrong reads as ``counter_reads``. ``timing_sweep_rate0``, ``acquisition`` and ``full_load`` poll. Every ``top_s`` and ``top_a`` test scores the eight end reads in the same way. This page records no polling or end-read result with the present report model.

The soft-output description gives no cycle in which a record is counted. The tests therefore compare the ``SOFT_*`` counters with the records received only at points where no record of the counted cause can be on its way, and ``bad_input`` reads ``SOFT_RECORDS`` after the output has drained.

The report model follows the record timing of the monitor description to the cycle. It takes the beats on ``s_meas_*`` in the cycles that the monitor model gives them, the ``frame_start`` pulse one cycle after each frame start of the schedule, the first and last cycle of every erasure run of the chain's plan model, and ``m_report_tready`` as the formatter model drove it. From these it takes each beat from the input queue or the next-frame queue, decides its bank or lateness, starts each drain, reads the touched list under the hold rule and offers every record in its own cycle. A record offered while 16 records are held is dropped. Every other record is queued, and its two beats leave in the first cycles with ``m_report_tready`` high from the cycle after. The scoreboard then checks each record against the port:

- A record the model sends must arrive with the model's fields, its first beat and its ``tlast`` beat in the model's cycles.
- A record the model drops, or that a reset cuts from the queue, must never arrive.
- A record the model still holds at the end must not have arrived.
- ``RPT_DROPPED`` must equal the model's drops, and ``RPT_LATE`` its late beats, in the setup cycle of each read.

The monitor model is the one of the monitor bench (see `Monitor bench`_). It runs the jobs and latency rules of the monitor description cycle by cycle and gives every beat on ``s_meas_*`` its cycle, and the report model runs once on these cycles. Every lane beat enters the monitor model in the leave cycle that the post model gives it, an erasure marker from post's erasure queue included, which is the input cycle that the demodulator schedules use as well. Every record is therefore judged to the cycle: its fate, its fields and its first and ``tlast`` cycles must equal the model's. A lane beat without a leave cycle is an error. Only two kinds of record are not compared with a record on the port. A record that a reset cuts from the record queue is counted in ``report_uncompared`` with that reason, and a record that the model still holds at the end is counted in ``not_due``. Both must not have arrived. Each test prints how many records it compared and dropped and how many it did not judge, with the reason (``report_uncompared``). Every ``top_s`` and ``top_a`` test ends through the finish step of ``bmcd_env``, which runs this model and compares every record with it. This page records no run with the present model, which has the next-frame queue and delays drains past erasure runs.

The monitor path passes each lane beat to the monitor model in the order of its cycle on the lane output, which the lane schedule of the post model gives, lane 0 first within a cycle. ``frame_relock`` in cycle ``R`` goes in after every beat up to ``R - 1``, and the model closes the contexts by the re-lock rules of the monitor description, so a burst whose closing sample leaves in ``R - 2`` keeps its outcome and one whose closing sample leaves in ``R - 1`` is missed with cause relock. A context that sees no beat of its slot for 1,024 cycles is closed with cause relock, as in the block. A lane beat that reaches the path after the model has run past its cycle is an error. Each outcome carries the cycle of its beat, which the counter checks above use. A synchronization beat is late or in time by the period state in the cycle in which the report model takes it.

The report model follows the period and drain rules of the record timing. At a ``frame_start`` that would end the open period, the period runs on while the other bank still holds a period whose drain ends in that cycle or later. A closed bank is ready for its drain from the 8,193rd cycle after the later of its closing ``frame_start`` and the last cycle of an erasure run of the plan model before the drain starts. A synchronization beat of the frame after the frame in progress is moved from the head of the input queue to the next-frame queue in one cycle, and the queued beats are placed ahead of the input queue, oldest first, from the cycle after the next ``frame_start``. No beat waits for a drain, and only a full next-frame queue holds a beat at the head of the input queue. The model places each synchronization beat by its age in frame starts with counts that stop at 255, as the monitor description gives, so periods that run on past 256 frames are followed exactly. The model judges the room of the queue by the beats held at the start of a beat's cycle, so a beat that arrives in the cycle in which the head is taken from a full queue is lost as well, and it gives every lost beat the cycle from which ``stat_lost`` counts it. Each period keeps the start and end cycles of its drain as the model ran it, so they include the delays of beats, acquisition records and the hold rule. ``drain_edge``, ``drain_edge_ts0`` and ``drain_edge_late`` read them, and the first report beat of a period, from the report model.

No top-level run reaches a marker that finds all eight contexts busy, and the cover point ``acquisition_with_monitors_busy`` stays unhit there. The plan checker counts every monitor window in each time slot it touches, its own and the one before, so the windows open at any moment belong to at most two neighbouring time slots and number at most eight (plan description, monitor demand). An early or late strobe does not change this, because ``frame_relock`` closes every open context, the erased markers of the new frame take none, and the only markers that can arrive before the closed contexts are free again belong to the time slot after the closed bursts, which the same count covers (monitor description, contexts). The behaviour is run at unit level by ``unit/tmon`` ``contexts`` and ``smoke/tmon`` ``rules``, and ``scripts/coverage.sh`` counts this point and ``sync_burst_missed_no_monitor`` as covered at unit level when ``contexts`` passes in the same coverage run (see `Coverage`_).

The checker ``bmcd_monitor_checker`` is bound into ``bmcd_top`` beside ``bmcd_top_checker``. It takes the descriptors that plan issues, the frame starts with their frame numbers, ``status_erasing`` of plan, the measurement stream of ``bmcd_tmon``, ``stat_late`` of ``bmcd_rpt`` and the report port, and it follows ``RPT_PERIOD_FRAMES`` from the APB writes. It checks that a measurement beat names a monitor burst with a legal cause, that no more beats than planned bursts appear, that every timing report holds the synchronization bursts planned for its terminal in its period less the late ones, and that every acquisition burst gives exactly one record. At the end of the run an outcome still missing after 60,000 cycles (timing reports) or 120,000 cycles (acquisition records) is an error unless a report was dropped.

The checker follows the periods and drains of the report description from these ports alone, without a cycle model of the input queue, the next-frame queue, the drains or the hold rule. A period that has run its frames runs on at a frame start while the other bank still holds a period that has not been drained. A closed bank is ready 8,193 cycles after its closing frame start at the earliest, and its drain starts at the latest 100 cycles after its latest ready cycle, which covers the beats taken for the bank as it becomes ready. Every cycle with ``status_erasing`` high before the earliest ready cycle moves that cycle to 8,193 cycles after the erasure cycle, and every such cycle before the latest start moves the latest ready cycle in the same way. A synchronization beat of the frame after the frame in progress gets its period at the next frame start, which then counts as its arrival, and every other synchronization beat is placed by its age, the frame starts since its frame started, as the monitor description gives. The open period takes the ages up to its count of frame starts and the closed period those from its count since its last frame started to its count since its first, each count stopping at 255, and a beat of any other age is noted in the older period that ran its frame. Planned bursts are counted from the descriptors by the same rule, and a report with a count of 255 is held only to the upper bound of its bursts. Each beat is then judged as follows:

.. list-table::
   :header-rows: 1

   * - Synchronization beat
     - Judged
   * - Belongs to no period, or reaches ``bmcd_rpt`` in or after the cycle of the frame start that ends the period after its own
     - Late
   * - Reaches ``bmcd_rpt`` after the latest start of its period's drain
     - Late
   * - Arrives at least 1,001 cycles before the earliest ready cycle of its period's bank, which leaves 1,000 cycles for the input queue
     - In time
   * - Belongs to a frame that has not started by the end of the run, or any other
     - Undecided

A timing report must hold the planned bursts less the late ones, and it may lack any of the undecided ones. ``stat_late`` must have counted every late beat that arrived more than 1,000 cycles before the end, and no more than the late and undecided beats together. The earliest end of a drain is its earliest ready cycle plus two cycles per terminal with a beat in time and two more, or plus one cycle for a bank without such a beat. The latest end is the latest start plus two cycles per terminal with a beat, two more and 2,000 cycles for acquisition records and the hold rule, or, for a bank that took no beat, its ready cycle plus one, because such a drain starts in its ready cycle. A frame start at which the checker cannot tell whether the period runs on is an error. The allowances belong to the checker, and one that is too small gives a false error rather than a missed one. The report scoreboard still judges every beat to the cycle against the report model.

The checker is bound in every ``top_s`` and ``top_a`` build, and each run prints the late beats it expects, the beats it leaves undecided and the ``RPT_LATE`` count (``INFO monitor checker expects``). This page records no run with its present rules.

Every unit checker of build S is bound in ``top_s`` as well. ``dv/top_s/bmcd_top_s_binds.sv`` binds the CSR and plan checkers, and ``dv/top_s/files.f`` adds the checkers of ``bmcd_in``, ``bmcd_pfb``, ``bmcd_fft``, ``bmcd_post``, ``bmcd_vv`` and its context memory, ``bmcd_soft``, ``bmcd_tmon`` and ``bmcd_rpt``, which carry their own bind statements, beside the top and monitor checkers. All 36 ``top_s`` tests pass with these checkers bound, and none of their assertions fires (``JOBS=2 PARALLEL=2 scripts/run_tests.sh top_s``, 2 hours 25 minutes of test time on the shared machine). ``bmcd_monitor_checker`` has changed its period and lateness rules since that run, and this page records no top-level run with its present rules. The full-queue assertions of ``bmcd_tmon_checker`` and ``bmcd_rpt_checker`` were changed after that run, from forbidding a loss to checking the loss that the monitor description specifies, and ``smoke/top``, ``top_s`` and ``top_a`` have not been run with them. ``top_loop`` builds from the same file list, and its closed loop has not been run with them.

Monitor runs
^^^^^^^^^^^^

The monitor tests are part of ``top_s`` (``BUILD_DIR=build JOBS=2 scripts/run_tests.sh top_s``). The closed loop runs outside CI with ``make closed-loop``, which builds the same bench as ``top_loop``. Synchronization bursts use 12 terminals in the traffic runs, so every timing report averages a few bursts, and the correction period is one frame unless ``+period_frames`` says otherwise. Add ``+monitors=N`` to a traffic run to mix in ``N`` monitor bursts, ``+soft_ready=P`` and ``+report_ready=P`` to drive the two ready inputs high with probability ``P`` percent.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``timing_sweep_rate0``, ``timing_sweep_rate1``, ``timing_sweep_rate2``
     - 32 synchronization bursts of 128 symbols at Es/N0 10 dB and one rate code, each with its own terminal and offset on an even grid over one symbol, residual frequency up to 1e-3 of the symbol rate, ``m_report_tready`` high 70% of the cycles. Each terminal sends once a period, so every report holds one measurement.
     - RMS error 0.598%, 0.681% and 0.637% of a symbol (worst burst 1.23%, 1.92% and 1.05%), 32 of 32 reports bit exact in each
   * - ``timing_wrap``
     - 16 synchronization bursts of 128 symbols a frame at rate code 0 and Es/N0 10 dB, each terminal at a fixed offset of -0.5, ±0.499, ±0.497, ±0.495 or ±0.493 symbol, periods of three frames (``+period_frames=3``), ``m_report_tready`` high 70% of the cycles. The test fails unless at least 16 reports average two or more bursts, at least four of them hold readings on both sides of the wrap, and the plain means of the model's readings miss the 1% limit, because a report of single readings cannot show how the readings are summed.
     - 32 averaged reports (seed 35), 17 with readings on both sides of the wrap, RMS error 0.460% of a symbol (worst report 1.015%), 32 of 32 reports bit exact. The plain means of the same readings give 29.9%
   * - ``period_edge``
     - ``N_TS`` 4 and ``L_TS`` 40 with one-frame periods. Four terminals each send a synchronization burst of 156 symbols at rate code 0 in time slot 3 and one of 64 symbols on an empty carrier in time slot 0 of every frame, at Es/N0 20 dB. The test fails unless the measurement of frame ``f`` leaves ``bmcd_tmon`` after frame ``f + 1`` starts and the miss of frame ``f + 1`` before the report model ends the drain of frame ``f``, for at least four terminal frames.
     - 16 of 16 terminal frames cross the edge (seed 36), the measurement about 1,150 cycles after the frame start and the miss about 1,600 cycles before the drain ends. 16 reports of whole periods, each with one measured and one missed burst, 20 of 20 reports bit exact, ``TMON_NO_SIGNAL`` 24 as the model gives
   * - ``acquisition``
     - 32 acquisition bursts of 128 symbols a frame at rate code 0 and Es/N0 10 dB, each terminal 7.5, 8, 8.5, 9, 10, 10.5, 12, 16 or 20 symbols early or late
     - 12 of 12 bursts within ±8 symbols at the right timing (error at most 0.01 symbol), 28 of 28 from 8.5 symbols on flagged, 40 of 40 records bit exact
   * - ``full_load``
     - As before, with 24 data bursts turned into monitor bursts and both ready inputs at random
     - 58 of 58 records bit exact (24 timing reports, 34 acquisition records)
   * - ``min_slot``
     - As before, with 12 monitor bursts
     - 73 of 73 records bit exact
   * - ``bad_input``
     - As before, with 12 monitor bursts, one synchronization burst on a silent carrier, and ``m_report_tready`` low for two frames
     - Every record bit exact, 4 timing reports dropped and counted in ``RPT_DROPPED``, 7 no-signal misses, every planned outcome present or dropped. All 76 report records and the 4 drops are judged to the cycle, none left open. The run ends with an empty plan and reads the counters after the output has drained
   * - ``plan_rewrite``, ``rate_edge``, ``reset_traffic``
     - As before, with 8 or 12 monitor bursts and both ready inputs at random
     - 76, 33 and 19 records bit exact
   * - ``strobe_monitors``
     - ``strobe`` (missing, early and late strobe) with 12 monitor bursts and periods of three frames, because the late strobe leaves a frame of 873 cycles and a one-frame period would break the period rule of the monitor description
     - 47 of 47 records bit exact (15 timing reports, 32 acquisition records), each in the first and ``tlast`` cycles of the report model, none left uncompared
   * - ``monitor_count``
     - Plans of ``L_TS`` 40 with synchronization bursts at rate code 0, each after a plan without monitors: nine and then eight bursts of 16 symbols at ``N_TS`` 1, nine (4 and 5) and then eight (4 and 4) bursts of 158 symbols that spill at ``N_TS`` 2, and the same in time slots 1 and 2 at ``N_TS`` 3. Each accepted plan runs for three or four frames, ``m_report_tready`` high 70% of the cycles.
     - Every nine rejected for monitor overload and every eight accepted, as the model gives. 104 of 104 timing reports bit exact, ``TMON_MEASURED`` 104 and ``TMON_NO_MONITOR`` 0
   * - ``drain_edge``
     - ``N_TS`` 2 and ``L_TS`` 40 with four synchronization bursts of 128 symbols in time slot 1, active from frame 1, so the period of frame 0 is empty. The strobe of frame 2 comes one cycle after that of frame 1, which erases the bursts of frame 1. Bank 0 is not yet drained, so the period of frame 1 runs on into frame 2 and closes at frame 3. ``m_report_tready`` is always high
     - Every expected cycle is worked out in the test from the record timing rules, the frame starts of the schedule and the erasure runs of the plan model: the empty drain of bank 0 8,193 cycles after the later of its closing frame start and the erasure run, the close of period 1 after exactly two frames, its drain start and its first report 7 cycles later. Four reports of period 1, each counting both beats of its terminal, ``RPT_LATE`` 0, and the report model must give the same cycles
   * - ``drain_edge_ts0``
     - As ``drain_edge`` with the four bursts in time slot 0, so that erasure misses of frame 2 reach ``bmcd_rpt`` ahead of re-lock misses of frame 1
     - As ``drain_edge``, and at least one frame 1 beat must reach ``bmcd_rpt`` behind a frame 2 beat
   * - ``drain_edge_late``
     - As ``drain_edge_ts0``, run for three more frames
     - Every beat of frames 1 and 2 counted exactly once, ``RPT_LATE`` 0. The earlier rules dropped the four frame 1 misses as late, and the test fails on them
   * - ``report_stall``
     - 32 synchronization bursts of 128 symbols a frame at rate code 0, each from its own terminal, for three frames of one-frame periods, ``m_report_tready`` high 25% of the cycles. The test fails unless the hold rule stops a drain, a report is dropped and every record is judged
     - 96 timing reports, of which 71 sent and 25 dropped exactly as the report model gives, every sent report in its first and ``tlast`` cycles, the hold rule active in 22 cycles, none left open
   * - ``coef_error_monitors``
     - ``coef_error`` with 12 monitor bursts and both ready inputs at random, which draws another coefficient
     - 1,350 records, all compared bit for bit and none left uncompared, 123 flagged with the coefficient error, 735 clean after the repair, and 47 of 47 report records bit exact. The repair writes all four coefficients of the corrupted codeword in tap order, because a write to a codeword with an uncorrectable error leaves its other coefficients unrepaired. The model follows each write from the first tick that the register description gives for it, the first whose newest sample is at the beam port 8 cycles or less before the write's PREADY. The write with both ``ECC_INJECT`` bits zeroes the codeword, the first repair write merges into the zeros, and the coefficient-error mark holds until all four coefficients have been written. ``coef_error`` (seed 7) compares 1,417 of 1,417 records the same way, 128 of them flagged
   * - ``closed_loop`` (``make closed-loop``)
     - 256 terminals, 128 synchronization bursts of 64 symbols per frame at Es/N0 12 dB (``N_TS`` 32, ``L_TS`` 19) in two alternating plans, periods of two frames, starting offsets within ±0.4 symbol, drift up to 0.002 symbol per frame, corrections applied 30,000 cycles into the frame after the report and counted only from a period that measured the previous one, 17 frames
     - Every terminal corrected at least four times, worst offset after the third correction 2.73% of a symbol (limit 5%), 1,920 reports bit exact. The run takes about 30 minutes on a loaded machine.

Running the tests
-----------------

.. code-block:: text

   BUILD_DIR=build JOBS=2 scripts/run_tests.sh top_stim model/slot/check

A run of both benches takes about 80 s.

``top_stim`` checks the terminal models against the specification without RTL. The generated beam passes through the bit-exact channelizer model, a floating-point halfband chain that keeps the phases of the filter description, and a floating-point matched filter. The on-time outputs are taken at the corrected ticks ``b + j T / 40``. Each test places nine probe terminals (three rates, timing offsets of 0, +5% and -5% of a symbol) and one terminal with a residual frequency of 2,048 Hz among data bursts in all other slots, with slot 0 and slot 32 among the probes.

The timing offset is measured by evaluating the matched filter at fractional delays and taking the delay of least error vector magnitude against the sent symbols. The error vanishes where the combined pulse has no intersymbol interference, which is at the true offset for a symmetric pulse, so the estimate carries no data-dependent bias.

``model/slot/check`` runs the generator through ``bmcd_path_model`` with a new plan in every frame and scores every record against the sent bits. Every slot keeps one rate, so no rate guard is needed, and the slot phase words are random. The table below lists its runs.

.. list-table::
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``clean_1``, ``clean_2``
     - Random lengths, offsets up to ±5% and residual frequency up to 1e-3 of the symbol rate, no noise. ``clean_2`` uses ``L = 8`` and forces every slot on.
   * - ``nco_sparse``
     - Per-terminal frequency words up to ±10,000 (±19.5 kHz), bursts with two empty time slots between them
   * - ``ser``
     - Full-length bursts at 9.0 dB (QPSK) and 14.3 dB (8PSK) with residual frequency
   * - ``min_time_slot``
     - As ``clean_1`` with ``L_TS`` of 19
   * - ``nco_back_to_back``
     - Frequency words with bursts in consecutive time slots

``min_time_slot`` checks that a rate code 2 burst at the smallest time slot still lets the previous burst of its slot send its marker, and ``nco_back_to_back`` that a frequency word change between bursts leaves the previous burst's last symbols without error. In a run of the bench on commit ``c4b8e3d`` (``scripts/run_tests.sh model/slot/check``) each of them gave 704 records for 704 issued descriptors and no symbol error.

Limits
------

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
     - Reason
   * - Timing offset error, zero to ±5% offset, every rate
     - 1% of a symbol
     - Requirement on the symbol grid
   * - On-time EVM of a zero-offset terminal without noise
     - 1.5%
     - The floor of the generator pulse against the windowed matched filter is about 1.05%. An epoch error of one beam cycle at 4.096 Msymbol/s (1.25% of a symbol) raises the EVM to about 2.2%, and an error of one tick to more than 40%.
   * - Carrier phase of the on-time samples, without noise
     - 0.01 rad
     - The chain is linear phase, so any larger error is a mixer or epoch error
   * - Residual frequency measured from the phase slope, without noise
     - 2% of the set value
     -
   * - MER pooled over the zero-offset probes, with noise
     - Es/N0 ± 0.5 dB
     - Three probes of 732 symbols in all give a spread of 0.16 dB
   * - ADC clipping of a loaded beam at 160 steps RMS
     - 2 in 10^5 samples
     -
   * - Symbol errors without noise, model path
     - 0
     -
   * - Loss against differentially encoded M-PSK theory at a symbol error rate near 1e-2
     - 1.0 dB for QPSK, 1.5 dB for 8PSK
     - Requirement

Results
-------

These figures were measured with the runs listed in ``tests.txt`` of each bench.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Timing offset error, all rates and offsets, two seeds
     - at most 0.0002 symbol
   * - On-time EVM at zero offset, rate codes 0, 1 and 2
     - 0.97 to 1.10% (MER 39.1 to 40.3 dB)
   * - Carrier phase error without noise
     - at most 0.0005 rad, 0.004 rad with the residual frequency
   * - Residual frequency of 2,048 Hz measured
     - 2,042 to 2,043 Hz
   * - Pooled MER at Es/N0 of 15 and 8 dB
     - 14.95 and 8.05 dB
   * - Beam RMS over 200,000 cycles, 64 slots at 20 steps RMS
     - 160.0 (expected 160.0), 1 clipped sample in 400,000
   * - Generator speed, fully loaded beam
     - 200,000 cycles in about 20 s
   * - Model path symbol errors without noise (50,298 symbols, offsets up to ±5%, residual frequency up to 1e-3 of the symbol rate)
     - 0
   * - Model path loss at a symbol error rate near 1e-2, QPSK at 9.0 dB and 8PSK at 14.3 dB
     - 0.14 dB and 0.40 dB
   * - Mean Es/N0 code at 9.0 and 14.3 dB
     - 9.05 and 14.28 dB
   * - Model path speed
     - About 120,000 cycles of a loaded beam in 5.2 s

Re-locks and the soft buffer
----------------------------

The ``top_s`` tests below check the rule that every planned data burst yields exactly one record, with the cause that the specification gives it, when strobes come early, late or not at all, when the decoder stalls and when slots are forced off. They share the environment of the other ``top_s`` tests and are in ``dv/top/tests/bmcd_test_strobe_faults.sv``, ``dv/top/tests/bmcd_test_soft_margin.sv``, ``dv/top/tests/bmcd_test_forced.sv``, ``dv/top/tests/bmcd_test_force_relock.sv`` and ``dv/top/tests/bmcd_test_silence_abort.sv``. You run one of them on its own after a build of the bench:

.. code-block:: text

   BUILD_DIR=build JOBS=2 scripts/run_tests.sh top_s
   build/top_s/obj/Vtb_bmcd_top +verilator+rand+reset+2 +test=strobe_faults +seed=21

Cause rules
^^^^^^^^^^^

The scoreboard compares every record with the model, the records of bursts that a re-lock cuts or erases included, so the model alone decides which bursts a re-lock erases. The chain follows the plan and post descriptions to the cycle. The descriptor of entry ``s`` of an issue is presented in cycle ``p + 6 + s``, and one presented before ``frame_relock`` but stored after it is erased at its store. The erasure run starts with the first entry not yet presented, continues the reads of an issue that is running, reads at the pace of the plan description, and takes in every issue point that takes effect while its last read is unanswered. A re-lock during a run extends it. Each lane of the post model takes a unit when it arrives, or in the cycle after its last block ends when it is still busy, and a unit that arrives while another waits replaces it. Its list holds the slots enabled in the arrival cycle, with ``SLOT_FORCE_ON`` and ``SLOT_FORCE_OFF`` as written over APB, and the slots marked for a flush. The post model runs cycle by cycle as in the post unit bench, and the chain gives it each descriptor once presented, each unit at its arrival and each ``frame_relock`` cycle. A slot that the lane reads up to the ``frame_relock`` cycle keeps its block, the later slots of the lane's list get their flush block in that unit, and a marked slot outside the list is flushed in the next unit.

Besides this comparison, a judge gives every planned data burst one of three rules from the schedule of frame starts and strobes and checks the cause of its record at the end of the run. It counts every burst of a cut frame, including the time slots that the cut frame never reached. ``T`` is the symbol period in ticks, ``D_r`` the chain delay, ``L`` the half window and ``c`` the cycle of a strobe that re-locks.

.. list-table::
   :header-rows: 1

   * - Rule
     - Bursts
   * - Relock
     - Every entry that the erasure run of the model issued, and every burst whose last on-time sample needs a tick that the first later re-lock suppresses, that is when ``40 (b + (len - 1) T + D_r) + 31`` cycles after its frame start is at or after ``c``
   * - Clean (cause none)
     - Every other burst whose lag symbol ``e + L`` lies in a unit that ended at least 840 cycles before the next re-lock
   * - Model
     - The rest, bursts that took all their symbols but may be aborted while they wait for their lag symbols. Only the model comparison decides their cause.

In build A the burst's last on-time sample lies 56 symbols later, after the preamble and unique word, and ``L`` is the decision lag of the build A demodulator, 56 plus 15 symbols from the planned data, because its last symbol is interpolated from pairs up to 15 symbols after the planned end. A relock record must be header-only with Es/N0 code 0, mark count 0, the relock flag set and the plan-error flag clear. Every record that the judge counts must have been compared with the model. ``SOFT_RELOCK`` must equal the number of relock records received, and ``SOFT_DROPPED`` must read 0.

Forced-off slots
^^^^^^^^^^^^^^^^

The chain keeps each word of ``SLOT_FORCE_ON`` and ``SLOT_FORCE_OFF`` as written over APB and merges them with the plan's enables as the register description gives. A write counts for a unit that reaches the lanes at least two cycles after the write's access ends, because ``slot_enable`` registers the merged vector once. A write that ends from four cycles before to two cycles after an arrival could be seen or not, so the chain reports it as an error, and the tests place their force writes clear of every unit arrival. No block at all is run for a slot that is forced off when its unit arrives. The post model erases a pending descriptor with ``ERASE`` added when it is replaced or expires, to the cycle of the slot processing description. The erasure marker then goes through the demodulator, soft and monitor models like any other, so the scoreboard leaves the plan-error cause to the model comparison, as it does for the relock and overflow causes. Besides the comparison, a plan-error record must carry ``PLAN_ERROR`` or ``ERASE`` in its flags, and a run that forces no slot fails if the model replaced or expired a descriptor, because in normal operation every descriptor switches before the next one arrives and before its start.

The tests that force slots also judge every burst of a forced slot from the plan and the force writes alone. A data burst whose slot stays forced off from before its switch unit to its start must give one header-only record with cause plan error, Es/N0 code 0, mark count 0, ``ERASE`` set and ``RELOCK`` and ``PLAN_ERROR`` clear, compared with the model. A synchronization or acquisition burst must give one model outcome with cause plan error, and an acquisition burst an acquisition record with that cause. The model must have replaced a descriptor wherever the slot's next time slot holds a burst and let it expire otherwise. Bursts of the same slots before and after the force must give their normal records and outcomes.

Tests
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - ``strobe_faults``
     - 14 frames of 2 to 4 time slots with ``L_TS`` of 19 to 26, every slot and time slot planned, a new plan committed at a random point of every frame. The strobe ending each frame is drawn at random: on time (35%), missing (15%), early at a random cycle (30%) or late by a random delay after a missing strobe (15%). Early and late strobes avoid the cycles from 2 before to 60 after a cutoff, so the commit decision is read back before the frame ends. Bursts are put on the beam at the timing of the frame that really runs, and the last three frames are on time.
     - Cause rules, strobe and commit counters, ``INT_STATUS`` strobe bits, relock and drop counters
   * - ``relock_long``
     - ``N_TS`` of 32 and ``L_TS`` of 19 with every entry a data burst, cut 80 cycles after the start of its unit 2, so the erasure run covers time slots 2 to 31 and the new frame's time slots 0 to 3, 2,176 entries. The decoder is always ready.
     - ``CNT_RELOCK_ERASURES`` rises by the run's erasures as worked out from the plan description, and the model's run erases as many. No record is dropped, cause rules up to the new frame's first time slot after the run
   * - ``silence``
     - Four rounds of ``N_TS`` 2 and ``L_TS`` 24. Every slot has a burst in time slot 1, odd slots also a full-length burst in time slot 0 at the same rate. The next frame is empty, and in rounds 2 to 4 an early strobe 640 to 5,640 cycles into time slot 1 starts it.
     - Cause rules, and a deadline for every record. Without a re-lock it is the burst's last on-time sample plus ``L`` symbols. When a re-lock comes before that, it is the re-lock plus 2 units for the flush, the 17 units after which the demodulator closes a silent slot and 64 cycles for each of the 32 slots of a lane. Both allow 8 more units for the pipeline and the record queue. ``top_a`` runs the same test at ``L_TS`` 80 (``+l_ts=80``), because a build A burst needs its 56 symbols of preamble and unique word and a gap of 8 symbols, and there the full-length bursts leave that gap
   * - ``silence_abort``
     - Four rounds of ``N_TS`` 2 with one burst at rate code 2 in time slot 0 of every slot, 24 symbols long at ``L_TS`` 53 in build S and 8 symbols long at ``L_TS`` 94 in build A. Every slot is forced off 250 cycles into the unit after which its blocks would carry its next symbol, so that a build S burst has received all its symbols and 5 of its 16 lag symbols, and a build A burst has received pairs 0 to ``len + 61``, which hold its whole span but not the pairs that decide its last data symbol, even when it arrives 4 symbols early. An early strobe follows, from 250 cycles before to about 1,360 cycles after the unit in which the silence tokens of the lanes fall due, so the abort markers of the flush blocks reach the lanes while later tokens of the lane still wait out the 64-cycle spacing. The forces end three units into the new frame. ``top_a`` runs the same test.
     - Every record compared with the model and none left open to overflow, at least one silence token dropped in the model, every stopped burst with a full record or a relock erasure, both in build S and only relock erasures in build A, ``SOFT_RELOCK`` equal to the relock records, no drop
   * - ``soft_margin``
     - ``N_TS`` 2 and ``L_TS`` 64, every slot at rate code 0 with a 256-symbol 8PSK burst in both time slots, so every slot ends a burst in the same block and the next follows at once. For two frames ``m_soft_tready`` is low for 13,000 cycles in every time slot (``+stall``), from a random phase (``+stall_phase``), which is the limit that the soft-output description gives for this traffic with 256 buffer words per slot. A frame with the decoder ready follows.
     - No overflow erasure, no drop, ``SOFT_OVERFLOW`` equal to the overflow records, every record bit exact
   * - ``soft_overflow``
     - The same traffic with one stall of 33,000 cycles from the block in which every slot ends its first burst, beyond the 27,000-cycle limit, then the decoder ready
     - At least one overflow erasure, every record bit exact against the model with the overflow records included, ``SOFT_OVERFLOW`` equal to the overflow records, no drop
   * - ``rate_wrap``
     - ``N_TS`` 2 and ``L_TS`` 40 with every slot planned, and every fifth slot switching from a 4-symbol burst at rate code 2 in time slot 0 to an 8-symbol burst at rate code 0 in time slot 1, so the rate changes at every frame edge with its guard
     - Every record bit exact
   * - ``replace``
     - ``N_TS`` 4 and ``L_TS`` 24 with every slot planned. One slot has bursts at rate code 0 in time slots 1 and 2 only, and in the second frame it is forced off with ``SLOT_FORCE_OFF`` from 1,000 cycles into time slot 0 until 200 cycles after the time slot 2 descriptor is issued, so that descriptor replaces the pending one
     - The replaced burst has one plan-error erasure as above, the next burst of the slot a clean record, every record bit exact, and the model replaced exactly one descriptor
   * - ``forced_off``, ``forced_off_half``
     - ``N_TS`` 4 and ``L_TS`` 24 with every slot planned and 24 monitor bursts asked for, both ready inputs at random. Four slots of each lane, monitor slots first, are forced off for two whole frames and then enabled again. Their time slot 0 is left empty, and the force registers change 250 cycles into the unit of time slot 0 where the most slots are idle, so no burst is cut and no switch is met. When the forced slots hold no synchronization or no acquisition burst, a data burst of one of them is turned into one while the checker passes. ``forced_off_half`` forces 16 slots of each lane, so that 16 descriptors of a lane expire at the arrival of one unit. ``top_a`` runs ``forced_off`` with ``N_TS`` 3 (``L_TS`` 88).
     - The forced-off rules above for every burst of the forced slots, the force registers read back and no forced slot in ``SLOT_ENABLE``, ``SOFT_PLAN_ERROR`` equal to the forced-off data bursts, no relock record, every soft and report record bit exact
   * - ``force_relock``
     - ``N_TS`` 3 and ``L_TS`` 24 with every slot planned except six idle slots in each lane, the decoder always ready. First, two busy slots of each lane are forced off across two descriptor issues of one frame, so both descriptors are replaced. Then three idle and three busy slots of each lane are forced on and four busy slots forced off 2,000 cycles into a frame, every slot not forced off is forced on for the unit before the cut, an early strobe cuts the frame in its second time slot 1 to 20 cycles after that unit arrives at the lanes, so they are still busy with flush blocks when the cut unit arrives, the forces go back before that arrival, and 200 cycles into the new frame two more idle slots of each lane go on and half of the forced-off slots come back, before every force ends three units later. The same is done before a missing strobe, with a late strobe about half a frame into the flywheel frame and the forces ended a unit after it. Every force write lies clear of the unit arrivals of the frames around it.
     - Every record bit exact against the model, none left open to overflow, ``SOFT_RELOCK`` and ``SOFT_PLAN_ERROR`` equal to the records with those causes, no drop, strobe counters, at least four replaced descriptors and at least one unit taken by a busy lane in the model

Results
^^^^^^^

These results come from one run of each test with the seed in ``tests.txt``, after the model took over the re-lock and overflow decisions. The runs of ``soft_overflow``, ``replace``, ``forced_off``, ``forced_off_half`` and ``force_relock`` were made on RTL with the register stage on the window context RAM controls of ``bmcd_vv`` and with the erasure of replaced and expired descriptors in ``bmcd_post``, against the beat timing of the demodulator description and the per-lane post model. The times are CPU times on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Result
   * - ``strobe_faults`` (21)
     - Passes. 4 re-locks (2 early, 2 late after a missing strobe), 4,004 records, all compared with the model, of which 1,190 are relock erasures. None missing and none dropped. The judge gave 2,597 clean, 1,167 relock and 140 left to the model (117 ended clean, 23 relock). ``CNT_RELOCK_ERASURES`` 640. 1.6 min.
   * - ``relock_long`` (22)
     - Passes. ``CNT_RELOCK_ERASURES`` and the model's run both rise by 2,176 as the plan description gives, 2,542 records, all compared, of which 2,304 are relock erasures. None missing and none dropped. 0.4 min.
   * - ``silence`` (23)
     - Passes. 384 records, all compared, of which 222 are relock erasures. Every record leaves before its deadline, the closest with 1,739 cycles to spare. 0.6 min.
   * - ``silence_abort`` (35)
     - Passes. 256 records, all compared with the model. Of the 256 stopped bursts, 90 were closed by their silence token with a full record and 166 were aborted by the flush with a relock erasure, and the model dropped 142 silence tokens. ``SOFT_RELOCK`` 166, no drop. 1.3 min. The same test and seed run against the model of commit ``17b6570``, which acted on every silence token at its due pulse, fails with 154 errors, because that model gives a full record for each burst that the block aborts and leaves 1,848 beats without a leave cycle.
   * - ``top_a`` ``silence_abort`` (36)
     - Passes. 256 records, all compared with the model, and every one of the 256 stopped bursts ends with a relock erasure. The model dropped 126 silence tokens. ``SOFT_RELOCK`` 256, no drop. 2.2 min.
   * - ``strobe`` (10)
     - Passes. A missing, an early and a late strobe, 2,696 records, all compared, of which 483 are relock erasures. 1.5 min.
   * - ``top_a`` ``silence`` (31)
     - Passes. 384 records of which 225 are relock erasures, none missing and none dropped. Every record leaves before its deadline, the closest with 1,365 cycles to spare. 1.8 min.
   * - ``soft_margin`` (24)
     - Passes. 384 records, all compared, no overflow erasure and none left open by the model, no drop with ``m_soft_tready`` low for 13,000 cycles in every time slot. 1 min.
   * - ``soft_overflow`` (25)
     - Passes. 384 records, all compared, of which 18 are overflow erasures that the model decides (none left open), ``SOFT_OVERFLOW`` 18, no drop. Every one of the 98,688 demodulator beats has its leave cycle from the beat schedule. 0.9 min.
   * - ``rate_wrap`` (26)
     - Passes. 13 slots change rate at every frame edge, 470 records bit exact. 0.6 min.
   * - ``replace`` (27)
     - Passes. The replaced burst (slot 58, frame 2, time slot 1) has one header-only record with cause plan error and ``ERASE``, the burst after it a clean one, and all 891 records are bit exact. The model replaced one descriptor. 0.6 min.
   * - ``forced_off`` (29)
     - Passes. Eight slots forced off for frames 2 and 3, 40 data bursts with one plan-error erasure each and 8 monitor bursts (1 synchronization and 3 acquisition a frame) missed with cause plan error, 32 descriptors replaced and 16 expired as the plan gives, 72 bursts of the same slots normal before and after. 1,309 soft records and 42 report records bit exact, ``SOFT_PLAN_ERROR`` 40, no relock record. 0.8 min.
   * - ``forced_off_half`` (30)
     - Passes. 32 slots forced off, 184 data bursts erased and 8 monitor bursts missed with cause plan error, 128 descriptors replaced and 64 expired, 288 bursts normal before and after. 1,188 soft records and 31 report records bit exact, ``SOFT_PLAN_ERROR`` 184. 0.9 min.
   * - ``top_a`` ``forced_off`` (32)
     - Passes. Eight slots forced off for two frames of ``N_TS`` 3, 18 data bursts erased and 14 monitor bursts missed with cause plan error, 16 descriptors replaced and 16 expired, 48 bursts normal before and after. 937 soft records and 52 report records bit exact, ``SOFT_PLAN_ERROR`` 18. 1.7 min.
   * - ``force_relock`` (28)
     - Passes. 1,670 records, all compared with the model and none left open to overflow, of which 398 are relock erasures and 40 plan-error erasures of the descriptors replaced in forced-off slots. Both lanes took the cut unit after their last flush block, each of the 30,986 demodulator beats has its leave cycle, and the strobe, relock, plan-error and drop counters match. 0.9 min.
   * - ``top_a`` ``force_relock`` (32)
     - Passes. 1,630 records, all compared with the model, of which 420 are relock erasures and 40 plan-error erasures of replaced descriptors, ``SOFT_PLAN_ERROR`` 40, both lanes busy at the cut unit. 3.1 min.

After the model took over record drops and the order of soft input cycles, and the coefficient writes took the tick of the register description, the following ``top_s`` runs were repeated on the same seeds. Each compares every record it receives with the model, and none is left uncompared: ``coef_error`` 1,417 records, ``coef_error_monitors`` 1,350, ``bad_input`` 1,848 with 120 records dropped as the model gives (equal to ``SOFT_DROPPED``), ``soft_margin`` 384, ``soft_overflow`` 384 with 18 overflow erasures, ``full_load`` 2,085, ``strobe_faults`` 4,004 (38 beats without a leave cycle, from silence tokens that the block drops), ``replace`` 891 and ``plan_upset_stall`` 1,173. ``plan_upset_dense`` (1,429), ``relock_long`` (2,542) and ``force_relock`` (1,670, with 24 beats without a leave cycle) fill the record queue with erasures and were run as well. All of them pass.

With the post model run cycle by cycle, so that descriptors are replaced and expire to the cycle of the slot processing description, ``unit/post`` (17 tests), ``unit/post/lead4`` (6) and ``smoke/post`` (8) pass, and these ``top_s`` runs were repeated on the same seeds with every record compared: ``full_load`` 2,085, ``bad_input`` 1,848, ``strobe_faults`` 4,004, ``relock_long`` 2,542, ``silence`` 384, ``replace`` 891 (one descriptor replaced), ``forced_off`` 1,309 (32 replaced, 16 expired), ``forced_off_half`` 1,188 (128 replaced, 64 expired), ``plan_upset_stall`` 1,173, ``plan_upset_dense`` 1,429 and ``force_relock`` 1,670 (40 replaced). ``top_a`` ``forced_off`` 937 (16 replaced, 16 expired), ``reset_traffic`` 990 and ``silence`` 384 pass as well. Demodulator beats without a leave cycle were left in ``top_s`` ``strobe_faults`` (38) and ``force_relock`` (24), because the model then acted on every silence token at its due pulse, and in ``top_a`` ``reset_traffic`` (16), cut by the reset.

With the demodulator models run in lane order, so that a silence token acts in the cycle in which it enters and a beat of its slot drops it before that, these ``top_s`` runs were repeated on the same seeds with the bench binary. Each passes with every record compared, none left open to overflow, ``untimed`` 0 and ``late_inputs`` 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Records compared
     - Demodulator beats timed
     - Silence tokens entered, dropped
   * - ``full_load``
     - 2,085
     - 54,675
     - 34, 0
   * - ``reset_traffic``
     - 985
     - 29,873
     - 24, 0
   * - ``bad_input``
     - 1,848 (120 dropped as the model gives)
     - 62,728
     - 143, 16
   * - ``soft_margin``
     - 384
     - 98,688
     - 0, 0
   * - ``soft_overflow``
     - 384
     - 98,688
     - 0, 0
   * - ``replace``
     - 891
     - 25,105
     - 21, 0
   * - ``forced_off``
     - 1,309
     - 33,789
     - 108, 4
   * - ``forced_off_half``
     - 1,188
     - 28,879
     - 305, 7
   * - ``plan_upset_stall``
     - 1,173
     - 46,659
     - 30, 0
   * - ``plan_upset_dense``
     - 1,429
     - 45,889
     - 105, 0
   * - ``strobe_faults``
     - 4,004
     - 65,123
     - 256, 0
   * - ``relock_long``
     - 2,542
     - 8,772
     - 64, 0
   * - ``silence``
     - 384
     - 6,663
     - 256, 0
   * - ``force_relock``
     - 1,670
     - 30,986
     - 191, 0

Before the re-lock, flush, silent-slot and buffer changes, ``strobe_faults`` found bursts without a record, doubled relock and clean records and a ``SOFT_RELOCK`` count above the records delivered, ``relock_long`` lost 1,512 records to the full record queue, ``silence`` left a burst that waited for its lag symbols open until its slot was used again, and ``soft_margin`` gave 64 overflow erasures.

Cover points
^^^^^^^^^^^^

``strobe_faults`` is meant to reach the early, late and missing strobe and the relock erasure, ``soft_overflow`` the overflow erasure, ``rate_wrap`` the rate change across a frame edge, and ``replace`` the post checker's ``descriptor_replaced``, which the ``top_s`` bench binds for that reason. ``make coverage`` has not yet been run with these tests, so the table of hits in the coverage results does not count them.

Plan upsets
-----------

An uncorrectable plan entry reaches issue only through the upset injection of the register description (``PLAN_UPSET``), because the checker rejects a commit that holds one. The tests below use the injection to drive the plan-error path from the ports. ``top_s`` runs all six and ``top_a`` the first three, with time slots widened as in the other build A tests. They are in ``dv/top/tests/bmcd_test_plan_upsets.sv``, and each of them writes 0 to ``SCRUB_PERIOD`` first, so that only issue and checker reads meet an upset.

Model
^^^^^

``bmcd_plan_upsets`` in ``dv/top/env`` keeps every upset with the physical bank that ``ACTIVE_BANK`` showed, the two masks, and the setup and completing edges of the ``PLAN_UPSET`` transfer. A shadow write of the entry ends its upsets, and a reset ends all of them. The chain asks it about every issue read, which it places in cycle ``p + 2 + s`` of the plan description, on the bank of the frame that the read belongs to. An upset counts for a read after its transfer completes and not for one made before the transfer began. A read in between has no defined outcome, so the model reports it as an error of the test.

Each read decodes the stored codeword with the masks applied, using the Hsiao code of the common description (``bmcd_plan_secded``, which builds the columns from the rule given there). The outcome does not depend on the number of inverted bits, only on the syndrome.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Issue read in the model
   * - Zero
     - The data bits as they read are issued. Nothing counts
   * - One check bit or one data column
     - The data bits with that data bit corrected are issued, and the read counts in the expected ``CNT_PLAN_CORRECTED``. With one inverted bit this is the entry as planned, with three or more it is a miscorrection
   * - Any other
     - The raw data bits are issued with ``PLAN_ERROR`` and ``ERASE``, whatever the type field says, with no enable interval. The read counts in the expected ``CNT_PLAN_UNCORRECTABLE`` and sets the expected ``PLAN_ERROR_ADDRESS``

An erasure run treats an uncorrectable entry as planned and adds ``PLAN_ERROR`` to its ``RELOCK`` and ``ERASE`` flags. The model places the run's reads as the plan description gives them, the reads that plan drops behind each erasure included, and counts every one. The reads of an issue that a re-lock interrupts are counted once each, those that the run takes over included. The expected ``PLAN_ERROR_ADDRESS`` at an edge is the address of the latest uncorrectable read before it.

The scoreboard takes the plan errors that the model issues as the expected outcome of their slot and time slot, empty entries included, with the raw fields in the header. The erasure of time slot ``t`` is issued during time slot ``t - 1``, and that of time slot 0 before its own frame starts, so a plan-error record that arrives before the model has issued its entry waits until it has, and is then compared beat for beat. A read whose data bits differ from the entry written without being uncorrectable (a miscorrection, or an upset with a zero syndrome) is passed to the scoreboard too, which then judges the header of that burst against the word read. A re-lock erasure of such an entry can arrive before the model has read it, so the header is settled when the model's read comes, and the final check fails on any header left unmatched. The scoreboard follows such a misread only for a data burst that stays a data burst and fails on any other. The bound top checker accepts a plan-error record for an entry that is not planned only where the test made an upset of two or more bits.

Tests
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - ``plan_upset_corrected``
     - ``N_TS`` 4 and ``L_TS`` 24 with every entry planned. In frame 1, 1,000 cycles into time slot 0, one data bit of a time slot 2 entry, one check bit of a time slot 3 entry and one data bit of a time slot 0 entry are inverted. Three more frames follow, then a commit of the same entries replaces the bank. Before the traffic the test reads the reset values of the three upset registers and writes ``PLAN_UPSET`` with ``FLIP`` clear.
     - Every record of the upset entries clean and bit exact, ``CNT_PLAN_CORRECTED`` equal to the model's reads, ``CNT_PLAN_UNCORRECTABLE`` and ``SOFT_PLAN_ERROR`` 0, ``ECC_CORRECTED`` raised and ``PLAN_UNCORRECTABLE`` not, ``ENTRY`` read back with bit 31 clear
   * - ``plan_upset_erasure``
     - ``N_TS`` 4 and ``L_TS`` 24 with every entry planned but one, and only ``PLAN_UNCORRECTABLE`` enabled. In frame 1: a data and a check bit of a time slot 1 entry, set up 2 cycles after its issue read; two check bits of a time slot 2 entry, set up 40 cycles before the issue that reads it; a length and a terminal bit of the empty entry of time slot 3; two terminal bits of a time slot 0 entry, which is read at the cutoff. Three more frames, then a commit of the same entries, with an upset written while that commit waits. After the swap the shadow is committed with the upset entries unwritten, then written again and committed.
     - For each upset entry exactly one plan-error erasure with the raw fields in every frame from the first issue read after its transfer to the frame before the swap, and the clean record before and after. ``irq`` low before the first uncorrectable read and high after it, low after the cause is cleared and high after the next read. ``PLAN_ERROR_ADDRESS`` after two reads against the model. The upset during the commit refused with PSLVERR, with no effect and its masks kept. The unwritten shadow rejected with cause uncorrectable, with ``REJECT_ENTRY`` and ``PLAN_ERROR_ADDRESS`` at the first and last upset entry in the checker's reading order. ``CNT_PLAN_UNCORRECTABLE`` equal to the model's issue reads plus the four checker reads, and ``SOFT_PLAN_ERROR`` and the erasures received equal to the erasures that the model issued
   * - ``plan_upset_stall``
     - ``N_TS`` 4 and ``L_TS`` 19 with a full-length burst in every entry. Two check bits of the time slot 2 and 3 entries of 24 slots are inverted after frame 1 has issued them, so frame 2 erases 48 entries. In frame 2 ``m_soft_tready`` goes low for exactly ``2 * L_TS * 320`` = 12,160 cycles. The stall starts before time slot 2 is issued and after 64 cycles with ``m_soft_tvalid`` low and ``m_soft_tready`` high, which shows that the record queue was empty a few cycles earlier. Frame 3 runs under the same upsets, then a commit replaces the bank.
     - The stall lasted 12,160 cycles, and all 48 erased entries were read inside it. Every planned burst has exactly one record, compared with the model. ``SOFT_DROPPED`` 0, ``CNT_PLAN_UNCORRECTABLE`` and ``SOFT_PLAN_ERROR`` as the model gives
   * - ``plan_upset_dense``
     - As ``plan_upset_stall`` without the stall, with the time slot 2 and 3 entries of all 64 slots inverted for three frames
     - As ``plan_upset_stall``
   * - ``plan_upset_triple``
     - ``N_TS`` 4 and ``L_TS`` 24 with every entry planned. In frame 1, from 1,000 cycles into time slot 0, six entries of time slots 2, 3 and 0 get upsets drawn at random for their outcome: 3 bits decoding as uncorrectable, 3 bits miscorrected through a data column, 3 bits miscorrected through a check bit, 4 bits uncorrectable, 4 bits with a zero syndrome, and 5 bits miscorrected through a data column. The uncorrectable masks cover the length and terminal fields and the check bits, and the others the terminal field and the check bits, with a misread that changes the terminal only. ``PLAN_ERROR_ADDRESS`` is read after each of the next three frame starts, then a commit of the same entries replaces the bank.
     - Every frame of each upset entry with one compared record: a plan-error erasure with the raw length and terminal for the uncorrectable ones, and a clean record under the misread terminal, which differs from the one written, for the others. Clean records with the terminal written after the swap. ``CNT_PLAN_CORRECTED`` and ``CNT_PLAN_UNCORRECTABLE`` equal both to the model's reads and to one read per upset entry and frame counted from the outcomes, the ``PLAN_ERROR_ADDRESS`` reads against the model, ``ECC_CORRECTED`` and ``PLAN_UNCORRECTABLE`` raised
   * - ``plan_upset_relock``
     - ``N_TS`` 4 and ``L_TS`` 24, every entry planned except one entry of time slot 3 and four of time slot 0. An early strobe cuts frame 1 so that ``frame_relock`` comes while time slot 2 is issued, with entry 10 to 39 (drawn) as the run's first entry. Seven upsets are made before: one data bit of a time slot 2 entry read before the cut, two data bits of the run's first entry, a check bit of the entry after it, one data bit of a time slot 3 entry behind three planned entries, a data and a check bit of a time slot 3 entry behind an empty one and two planned ones, a 3-bit miscorrection of the new time slot 0 entry of slot 0, and two check bits of an empty time slot 0 entry behind three empty ones. The ECC counters and ``CNT_RELOCK_ERASURES`` are cleared before time slot 2 is issued and read 5,000 cycles into the new frame. Two more frames follow, then a commit replaces the bank.
     - Over the window, ``CNT_PLAN_CORRECTED``, ``CNT_PLAN_UNCORRECTABLE`` and ``CNT_RELOCK_ERASURES`` equal to what the test works out from the plan description alone (one read per entry, one more for each of the three entries before it that the run erases, the new frame's issue points that join the run) and to the model's reads. ``PLAN_ERROR_ADDRESS`` at the last uncorrectable entry of the run. Over the whole test the ECC counters, ``SOFT_PLAN_ERROR`` and ``SOFT_RELOCK`` against the model, and at least one dropped read that met an upset. Each upset entry with one compared record per frame, plan error where it is uncorrectable, otherwise relock where the run erased it and clean after, with the misread terminal where there is one

Because every slot closes one burst per time slot with this plan, the stall queues about 128 records with other causes besides the erasures. The test therefore shows that the erasures are kept within the stall limit, but it cannot fill the 256 places of the other causes.

Results
^^^^^^^

These results come from one run of each test with the seed in ``tests.txt``, on the commit that added the tests. The times are CPU times on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test (seed)
     - Result
   * - ``plan_upset_corrected`` (31)
     - Passes. 11 corrected issue reads, ``CNT_PLAN_CORRECTED`` 11, 1,425 records all compared, the records of the three upset entries clean in the 17 entry frames checked. 0.7 min.
   * - ``plan_upset_erasure`` (32)
     - Passes. 14 plan-error erasures over 22 entry frames checked, all bit exact with the raw fields, among 1,924 records all compared. ``CNT_PLAN_UNCORRECTABLE`` 18 (14 issue reads and 4 checker reads), ``SOFT_PLAN_ERROR`` 14, ``PLAN_ERROR_ADDRESS`` 2229 and 2272 (bank 1, entries 181 and 224), the stale commit rejected with cause uncorrectable at entry 22. 0.8 min.
   * - ``plan_upset_stall`` (33)
     - Passes. ``m_soft_tready`` low for 12,160 cycles with all 48 erased entries read inside the stall. 190 records left in the 2,536 cycles after it, none dropped, 1,173 records all compared, of which 96 are plan-error erasures. 0.6 min.
   * - ``plan_upset_dense`` (33)
     - Passes, on the RTL whose soft record queue takes a record from each lane in one cycle. 384 plan-error erasures over 640 entry frames checked, among 1,429 records all compared, ``CNT_PLAN_UNCORRECTABLE`` and ``SOFT_PLAN_ERROR`` 384 as the model gives, ``SOFT_DROPPED`` 0. Before that change both lanes sent their erasures in the same cycles, the eight-record staging FIFO in front of the queue overran and wrapped, and 48 erasures were lost while 48 others arrived twice. 0.8 min.
   * - ``plan_upset_triple`` (35)
     - Passes. The six upsets read as drawn, among them the misread terminals of entries 223 (3 bits, data column), 174 (3 bits, check bit), 37 (4 bits, zero syndrome) and 53 (5 bits). 8 plan-error erasures and 11 corrected reads over 28 entry frames checked, ``CNT_PLAN_CORRECTED`` 11 and ``CNT_PLAN_UNCORRECTABLE`` 8 as both the model and the outcomes give, ``PLAN_ERROR_ADDRESS`` 2263 (bank 1, entry 215) at all four reads, 1,415 records all compared. 0.9 min.
   * - ``plan_upset_relock`` (36)
     - Passes. The run starts at entry 16 of time slot 2 and reads 240 entries, of which it erases 236 (``CNT_RELOCK_ERASURES`` 236), swallowing the new time slot 1. The seven upset entries are read 1, 1, 2, 4, 3, 4 and 1 times in the window, so ``CNT_PLAN_CORRECTED`` is 11 and ``CNT_PLAN_UNCORRECTABLE`` 5, as the plan description and the model give, with ``PLAN_ERROR_ADDRESS`` 2064 (bank 1, entry 16 of time slot 0). The model drops 702 run reads, 9 of them on upset entries. Over the whole test ``CNT_PLAN_CORRECTED`` 22, ``CNT_PLAN_UNCORRECTABLE`` 13, ``SOFT_PLAN_ERROR`` 11 and ``SOFT_RELOCK`` 332 as the model gives, 1,386 records all compared. 0.7 min.

The same build also passed ``plan_rewrite``, ``bad_input`` and ``strobe_faults``, whose path through the chain and the scoreboard the upset model touches.

After the decode model and the run reads were added (commit ``f34feb0``), one call of ``PARALLEL=1 JOBS=2 TEST_ONLY="..." scripts/run_tests.sh top_s`` ran these tests on the seeds of ``tests.txt``, and all ten pass with every record compared: ``plan_upset_triple`` and ``plan_upset_relock`` with the figures above, ``plan_upset_corrected`` (1,425 records), ``plan_upset_erasure`` (1,924), ``plan_upset_stall`` (1,173) and ``plan_upset_dense`` (1,429) with the counters of the table, and ``plan_rewrite`` (2,026), ``strobe_faults`` (4,004), ``relock_long`` (2,542, 2,176 run erasures) and ``force_relock`` (1,670), whose issue and erasure runs pass through the changed model.

In ``top_a`` (``L_TS`` 88 and 83) all three pass with the seeds of its ``tests.txt``. ``plan_upset_corrected`` (41) gives 11 corrected reads and 1,372 records all compared, ``plan_upset_erasure`` (42) 14 plan-error erasures among 1,881 records all compared with ``CNT_PLAN_UNCORRECTABLE`` 18, and ``plan_upset_stall`` (43) a stall of 53,120 cycles with all 48 erased entries read inside it, 211 records after it, none dropped and 1,088 records all compared. They take 2.5 to 3.5 min each. The three were run again with the decode model and the run reads (commit ``f34feb0``, ``TEST_ONLY="plan_upset_corrected plan_upset_erasure plan_upset_stall" scripts/run_tests.sh top_a``) and pass with the same figures. ``plan_upset_triple`` and ``plan_upset_relock`` are not in ``top_a``.

Request clashes
---------------

The interface description gives, for requests that meet on one register, memory or burst, the cycle on which the outcome changes. The ``top_s`` tests below drive each such clash from the ports on the last cycle that gives one outcome and on the first cycle that gives the other. Where the description leaves cycles between the two bounds free, they drive the cycle just outside each bound. The expected outcome comes from the description and the model, and every record is also compared with the model bit for bit. The tests are in ``dv/top/tests/bmcd_test_interface.sv``. Each uses one plan or a pair of plans with few time slots, places every transfer with its setup phase on a chosen edge, and fails when a transfer does not start or end on the edge that the rule needs.

Model
^^^^^

For these tests the chain takes three kinds of APB write at the cycle ``C`` in which PREADY ended them:

* A terminal word counts for a burst whose descriptor reaches its store in cycle ``S`` when ``C`` is at or before ``S - 3``. The store is ``p + 11 + s``, so this is the bound ``p + 8 + s`` of the interface description.
* A slot phase word counts for a block whose first tick reached the beam port less than 1,280 cycles before ``C``. This meets both bounds of the interface description and switches at the earliest block that the free span allows. The tests keep every tick that a record uses outside the free span, so the choice inside it changes no record.
* ``iface_force`` turns off the check that reports force writes near a unit arrival as errors (``exact_forces``). A write then counts for a unit that arrives two or more cycles after ``C``, which is ``start(k + 1) + 115`` for block ``k``.

Tests
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - ``iface_cutoff``
     - ``N_TS`` 2, 3 and 2 with ``L_TS`` 57, 38 and 57, so that every frame has the same length. The second plan is committed with ``C + 64 N_TS`` on the cutoff ``K``, using its own ``N_TS`` of 3. The third is committed with ``C + 64 N_TS + 160 = K - 1``.
     - ``TAKEN`` read 20 cycles after ``K``: clear with ``LOCKED`` and ``PENDING`` set for the first commit, set for the second. The first commit taken at the next cutoff. ``FRAME_ACTIVE`` in every frame
   * - ``iface_swap``
     - Two plans, ``N_TS`` 1 with ``L_TS`` 38 and ``N_TS`` 2 with ``L_TS`` 19, swapped at every frame start for nine frames by committing the shadow right after each swap. Each swap gets one set of probes.
     - ``FRAME_ACTIVE`` old in ``F - 1`` and new in ``F + 1``. ``LOCKED`` and ``TAKEN`` set and ``ACTIVE_BANK`` old in ``F + 1``, all changed in ``F + 2``. ``COMMIT_DONE`` and ``CNT_COMMIT_DONE`` unchanged in ``F + 2`` and changed in ``F + 3``. Writes to the shadow bank, ``FRAME_CFG`` and ``PLAN_COMMIT`` set up in ``F + 1`` refused with no effect, and a shadow write set up in ``F + 2`` accepted into the new shadow bank
   * - ``reject_lock_cycle``
     - A shadow with reserved bits set in entry 0, committed six times in one frame away from issue and the cutoff, with the scrubber stopped
     - The first setup cycle in which ``COMMIT_REJECTED`` is seen and the first in which ``LOCKED`` reads clear, each found from two commits polled on opposite cycles, must be the same cycle after the commit. ``PENDING``, ``REJECT_CAUSE`` and ``REJECT_ENTRY`` in that read. A shadow write set up one cycle earlier is refused and one set up in that cycle is accepted
   * - ``iface_force``
     - ``N_TS`` 2 and ``L_TS`` 19 with a 40-symbol burst at rate code 0 in slot 5 of time slot 0 and in slot 40 of time slot 1. Slot 5 is forced off with ``C`` at ``start(k + 1) + 115`` in one frame and ``+ 116`` in the next, where block ``k`` (13) holds the newest tick of its last on-time sample. Slot 40 is forced off from reset in the first frame and from unit 10 in the second, and released at the same two offsets after the start of block 19, which holds its burst's start.
     - Slot 5: a header-only record with cause relock at ``+ 115`` and a clean record at ``+ 116``. Slot 40: a clean record at ``+ 115`` and a header-only record with cause plan error at ``+ 116``. Clean records in the frame after
   * - ``iface_terminal``
     - ``N_TS`` 2 and ``L_TS`` 19 with a 16-symbol burst at rate code 2 in slot 7 of time slot 0 and slot 45 of time slot 1, each of its own terminal. The terminal words change from 0 to about 39 kHz and -29 kHz. The slot 7 write ends on ``p + 8 + s``, and the slot 45 write is set up one cycle later than a write that would end there, so it ends after ``p + 8 + s`` (the lookup in ``p + 7 + s`` can hold it). The beam carries the word that the rule gives each burst, and the scrubber is stopped.
     - The slot 7 burst of that frame is clean with the new word and the slot 45 burst with the old one. No burst has more than two symbol errors
   * - ``iface_phase``
     - ``N_TS`` 2 and ``L_TS`` 19 with a 40-symbol burst at rate code 0 in slot 9 of time slot 0 and slot 41 of time slot 1. The phase word of slot 41 is written with ``C`` one cycle before its switch tick reaches the beam port, and that of slot 9 with ``C`` 1,280 cycles after the newest raw tick that its record uses (``e + 16 T + D_0``)
     - Both bursts of that frame clean, bit exact with the new word for slot 41 and the old word for slot 9
   * - ``frame_length_change``
     - ``iface_cutoff`` with ``L_TS`` 19 for all three plans, so the frame length changes at both swaps while bursts run across the frame edges
     - As ``iface_cutoff``

Results
^^^^^^^

These results come from one run of each test with the seed in ``tests.txt`` (``TEST_ONLY=... scripts/run_tests.sh top_s``). The times are run times on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test (seed)
     - Result
   * - ``iface_cutoff`` (41)
     - Passes. The commit with ``C + 192 = K`` shows ``TAKEN`` clear and ``LOCKED`` and ``PENDING`` set after ``K``, and is taken at the next cutoff. The commit with ``C + 128 + 160 = K - 1`` is taken. ``FRAME_ACTIVE`` follows the plans, 212 records all compared. 27 s.
   * - ``iface_swap`` (42)
     - Passes. All nine sets of probes give the outcome of the interface description, among them ``ACTIVE_BANK`` old in ``F + 1`` and new in ``F + 2``, ``CNT_COMMIT_DONE`` without the swap in ``F + 2`` and with it in ``F + 3``, and the shadow entry unchanged after the refused write. ``CNT_COMMIT_DONE`` 11, 372 records all compared. 28 s.
   * - ``reject_lock_cycle`` (43)
     - Passes. ``COMMIT_REJECTED`` and ``LOCKED`` clear are first seen in the same read, 75 and 74 cycles after the commit in the two commits polled on opposite cycles. That read shows ``PENDING`` clear, cause malformed and entry 0. A shadow write set up one cycle earlier is refused and one set up in that cycle is accepted. 4 s.
   * - ``iface_force`` (44)
     - Passes. Slot 5 gets a relock record with the write at ``start(14) + 115`` and a clean record at ``+ 116``. Slot 40 gets a clean record with the release at ``start(20) + 115`` and a plan-error record at ``+ 116``, which the model gives as an expiry. 11 records all compared. 10 s.
   * - ``iface_terminal`` (45)
     - Passes. A terminal write takes 2 wait states when idle. The write ending on ``p + 8 + s`` is used. The write set up one cycle later ends on ``p + 10 + s`` with 3 wait states, because the lookup holds it, and is not used. 10 records all compared, no symbol error in 150 symbols. 12 s.
   * - ``iface_phase`` (46)
     - Passes. Both phase writes end on the edges aimed at (2 wait states). 11 records all compared, no symbol error in 429 symbols. 11 s.
   * - ``frame_length_change`` (41)
     - Passes. The frame length changes at both swaps, every tag and time is wrapped with its own frame's length, and 262 records are all compared with the model. 12 s.

``bmcd_top_checker`` compares every ``ACTIVE_BANK`` read with the swaps of the schedule. It counted every frame start up to the read's PREADY, so ``iface_swap`` first stopped at its read set up in ``F + 1``, which shows the old bank as the interface description gives. The checker now counts the frame starts up to three cycles before PREADY. With that change ``iface_swap`` passes, the other four passing tests above pass again when run directly on the bench binary, and ``plan_rewrite`` (94 s) and ``checker_rules`` (76 s) pass. ``top_a``, which binds the same checker, was not run.

Test plan
---------

The status is one of: passing, failing (the run exists and shows a fault), and not run. Every run named here is in ``make test`` unless the row says otherwise.

Use cases
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 14 12

   * - Item
     - Stimulus
     - Check
     - Figure
     - Status
   * - Fully loaded synchronized beam
     - 64 slots with random rate, modulation and length, offsets within ±5%, residual frequency up to 1e-3 of the symbol rate, AWGN, 200,000 cycles
     - Every record bit for bit against the model, one record per planned burst, post sample count equal to the model, no overflow count
     - Records, symbols
     - Passing (``top_s`` ``full_load``, ``top_a`` ``full_load``)
   * - Symbol error rate
     - As above at 9.0 dB (QPSK) and 14.3 dB (8PSK), full-length bursts
     - Loss against theory at most 1.0 and 1.5 dB
     - ``loss_db``
     - Passing (``top_s`` ``ser_1e2``, ``slot_zero_rate0`` to ``slot_zero_rate2``)
   * - Timing measurement
     - 128-symbol synchronization bursts at 10 dB, offsets swept over one symbol including the ±0.5 wrap, residual frequency up to 1e-3 of the symbol rate, one run per rate (``top_s`` ``timing_sweep_rate0`` to ``timing_sweep_rate2``)
     - RMS error of single measurements read from the report port at most 1%, every report bit exact against the model
     - ``top_timing_rms_rate<N>_pct``
     - Passing
   * - Acquisition window
     - 128-symbol acquisition bursts at 10 dB, 7.5, 8, 8.5, 9, 10, 10.5, 12, 16 and 20 symbols early and late (``top_s`` ``acquisition``)
     - Within 0.05 symbol of the offset up to 8 symbols, flagged from 10.5 symbols on, flagged or inside the window from 8.5 to 10 symbols, every record bit exact
     - Hits, flags
     - Passing
   * - Closed timing loop
     - 256 terminal models with phase-locked clocks, phase shifters, round-trip delay and Doppler drift, correction periods of a few frames (``make closed-loop``)
     - Every terminal within 5% of a symbol after three corrections and from then on
     - Worst offset per period
     - Passing (``make closed-loop``, outside CI)
   * - Plan changed every frame
     - Random plans committed at random points of the frame
     - One record per planned burst, made under its own frame's plan
     - Commits, records
     - Passing (``top_s`` ``plan_rewrite``, ``strobe_faults``)
   * - Power at partial load
     - Beams at full and 25% slot occupancy for the gate-level activity run
     - Dynamic power at 25% at most 45% of full load
     - Power ratio
     - Passing, 40.5% for build S (``make power``, outside CI, gate-level runs of each unit inside the RTL top level with the ``dv/gate`` bench, see the known issues)
   * - Build A preamble bursts
     - Preamble and unique-word bursts with offsets up to ±4 symbols (``top_a`` ``full_load``, ``preamble_ser``)
     - Every record bit exact against the model, use case 1 within a further 1 dB at every rate
     - ``loss_db``
     - Passing
   * - Saturated input
     - Bursts driven past the ADC range in one slot
     - Erasure record with cause saturation, input and output saturation counters
     - Counters
     - Passing (``top_s`` and ``top_a`` ``bad_input``)
   * - Empty carriers
     - Planned data bursts with no terminal transmitting
     - Erasure record with cause no signal
     - Es/N0 codes of empty bursts
     - Passing (``top_s`` and ``top_a`` ``bad_input``)
   * - Decoder stall
     - ``m_soft_tready`` low up to the stall limit of the soft-output description and longer, then high
     - No record lost in the first case, overflow erasures and drop counters in the second, clean recovery
     - Counters
     - Passing (``top_s`` ``soft_margin``, ``soft_overflow``, ``bad_input``, and ``top_s`` and ``top_a`` ``plan_upset_stall`` with plan-error erasures queued in the stall)

Invariants and corner cases
^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 14 12

   * - Item
     - Stimulus
     - Check
     - Figure
     - Status
   * - One record per planned burst
     - Every full-load run
     - Count of records per slot, frame and time slot equal to 1
     - Records
     - Passing (scoreboard and ``bmcd_top_checker`` in every ``top_s`` and ``top_a`` run)
   * - One record per burst at the minimum time slot
     - Back-to-back bursts in every slot with ``L_TS`` of 19 (``min_slot``)
     - As above
     - Records
     - Passing (``top_s`` and ``top_a`` ``min_slot``)
   * - Plan swaps only at frame start
     - Commits at random cycles
     - Bound checker on the active bank
     -
     - Passing (``bmcd_plan_checker`` in every run, ``make formal`` plan proof)
   * - One burst per monitor context, every synchronization burst measured or reported missed
     - Synchronization and acquisition bursts mixed into ``full_load``, ``min_slot``, ``plan_rewrite``, ``rate_edge``, ``coef_error``, ``reset_traffic`` and ``bad_input``
     - ``bmcd_monitor_checker`` and the report scoreboard: measured and missed counts of every timing report equal to the planned bursts less the late ones, late beats counted in ``RPT_LATE``, one record per acquisition burst
     - Records
     - Passing
   * - Back-to-back bursts with per-terminal frequency words
     - Random NCO words, bursts in consecutive time slots (``model/slot/check`` ``nco_back_to_back``), with two empty time slots between bursts (``nco_sparse``), and back-to-back bursts of different terminals in build A (``top_a`` ``frequency_release``)
     - No symbol error without noise
     - Symbol errors
     - Passing
   * - Rate change in a slot across a frame edge
     - Last time slot at one rate, time slot 0 at another, with and without the guard
     - Bit exact with the guard, commit rejected without it
     -
     - Passing (``top_s`` ``rate_edge``, ``rate_wrap``, ``top_a`` ``rate_edge``)
   * - Burst ending on the frame's last symbol
     - Full-length bursts in the last time slot of every slot
     - Record bit for bit, no lost decision
     -
     - Passing (cover point ``burst_ends_on_last_symbol`` hit in ``make coverage``)
   * - Phase estimate at the ambiguity boundary
     - Symbols whose window estimate lies exactly half an ambiguity step from the previous one, directed into the demodulator
     - Candidate taken on the negative side, decisions against the model
     -
     - Passing (``top_s`` ``ambiguity``)
   * - All eight monitors busy when an acquisition burst arrives
     - Nine markers on eight contexts at unit level (``unit/tmon`` ``contexts``)
     - Missed report with cause no monitor and its count
     -
     - Unit level only, not reachable at the top level (see `Monitor and report model`_)
   * - Coefficient double-bit error during traffic
     - Two bits flipped in one coefficient codeword while bursts run
     - Coefficient-error flag in the header of every burst in flight, row captured, interrupt
     -
     - Passing (``top_s`` and ``top_a`` ``coef_error``)
   * - Plan single-bit and double-bit errors on issue
     - One and two bits of stored entries of the active bank inverted through ``PLAN_UPSET`` in traffic, before and after their issue reads, on planned and empty entries
     - Single-bit errors corrected and counted with normal records. For double-bit errors one plan-error erasure for the slot and time slot in every frame until a commit replaces the bank, every other record bit exact, counters, ``irq`` and ``PLAN_ERROR_ADDRESS``
     - Counters
     - Passing (``top_s`` and ``top_a`` ``plan_upset_corrected``, ``plan_upset_erasure``, and with every entry of two neighbouring time slots uncorrectable ``top_s`` ``plan_upset_dense``)
   * - Plan upsets of three or more bits
     - Three to five bits inverted, drawn for each decoder outcome (uncorrectable, miscorrected through a data column or a check bit, zero syndrome)
     - Records under the word read, counters from the outcomes and from the model, ``PLAN_ERROR_ADDRESS``
     - Counters
     - Passing (``top_s`` ``plan_upset_triple``)
   * - Plan upsets in an erasure run
     - Upsets behind planned, uncorrectable and empty entries of the entries that a re-lock erases, from an interrupted issue to the new time slot 0
     - ECC counters, ``CNT_RELOCK_ERASURES`` and ``PLAN_ERROR_ADDRESS`` over the run from the plan description and from the model, every record compared
     - Counters
     - Passing (``top_s`` ``plan_upset_relock``)
   * - Slots forced on and off during a re-lock
     - ``SLOT_FORCE_ON`` and ``SLOT_FORCE_OFF`` written while bursts are in flight, across an early and a late strobe, and across two descriptor issues (``top_s`` and ``top_a`` ``force_relock``, ``top_s`` ``replace``)
     - Every record bit exact against the model, one record for every replaced descriptor
     - Records
     - Passing (``top_s`` and ``top_a`` ``force_relock``, ``top_s`` ``replace``)
   * - Reset in mid-traffic
     - Reset at random cycles of a loaded beam, then a beam sample, a strobe and an APB access in the first cycle after it
     - No record for the cleared plan, the next committed plan runs bit for bit
     -
     - Passing (``top_s`` and ``top_a`` ``reset_traffic``)
   * - Slots forced off across planned bursts
     - ``SLOT_FORCE_OFF`` on eight slots of a loaded beam for two frames, monitor bursts among them, and on one slot across the switch of one burst
     - One plan-error erasure or one missed outcome per planned burst, normal records before and after
     - Records, outcomes
     - Passing (``top_s`` ``forced_off``, ``forced_off_half`` and ``replace``, ``top_a`` ``forced_off``)
   * - Requests that meet on one register, memory or burst
     - Commits around the cutoff, reads and writes around the swap, a rejected commit, force writes and terminal and phase table writes, each on the cycles next to the bounds of the interface description
     - The outcome on each side of every bound, every record bit exact
     - Registers, records
     - Passing (``top_s`` ``iface_cutoff``, ``iface_swap``, ``iface_force``, ``iface_terminal``, ``iface_phase``, ``reject_lock_cycle``, ``frame_length_change``)

Design review rows
^^^^^^^^^^^^^^^^^^

The test or run that covers each row of the design review is given in the last column of its table in :doc:`design_review`.

Test list
---------

``make test`` runs every test in the ``tests.txt`` file of each bench named in ``TEST_BENCHES`` of the Makefile. The table lists every one of those tests by bench, with what it checks, and tests in one row share their checks. The other sections of this page and :doc:`verification_frontend` give the stimulus and the results of the larger benches. ``top_loop`` (``make closed-loop``) and ``power/frontend`` (``make synth-frontend``) are outside ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Bench
     - Tests
     - Checks
   * - ``unit/common``
     - ``secded``
     - SECDED encoder and decoder for 16-, 32- and 64-bit words against the column table of the specification, single-bit errors corrected and double-bit errors flagged
   * - ``unit/common``
     - ``round``
     - Rounding and saturation of ``bmcd_round`` against a behavioural result, values near every boundary included
   * - ``unit/common``
     - ``clock_gate``
     - Exactly one gated rising edge for every clock edge with the enable held, no glitch when the enable changes between edges
   * - ``unit/common``
     - ``ram``, ``ram_seed2``
     - Read data of the one-port and the one-read-one-write RAM wrappers against a model, at their latency
   * - ``model/check``
     - ``seed1``, ``seed2``
     - FFT model within 4 LSB of the DFT (RMS at most 1.2 LSB), tone leakage, and polyphase order against the direct sum
   * - ``unit/in``
     - ``random_1``, ``random_2``, ``gain_1``, ``gain_2``, ``dc_1``, ``dc_2``
     - Every output sample, tick flag, tag and mark against the model, ``DC_SHIFT`` clamped outside 18 to 20
   * - ``unit/in``
     - ``gaps``
     - Gaps enter as zero samples, and the gap counter
   * - ``unit/in``
     - ``ticks_1``, ``ticks_2``
     - Tick saturation mark on both sides of ``SAT_THRESHOLD``
   * - ``unit/in``
     - ``counters_1``, ``counters_2``
     - Counts after quiet spans, and a count of exactly 1 after a clear amid continuous events
   * - ``unit/in``
     - ``power_1``, ``power_2``
     - Power and peak of every window, restarts of the window
   * - ``unit/in``
     - ``reset_1``, ``reset_2``
     - DC estimate, counters and windows start again after resets in mid-traffic
   * - ``unit/pfb``
     - ``random_1``, ``random_2``, ``scaled_1``, ``scaled_2``, ``fullscale_1``, ``fullscale_2``, ``mixed``, ``gaps``
     - Every branch output, tag and saturation mark against the model, constant latency, ``sat18`` reached in the full-scale runs, only valid cycles taken as samples
   * - ``unit/pfb``
     - ``restart_1``, ``restart_2``, ``close_restart``
     - Outputs across a jump of the tick field to a new frame
   * - ``unit/pfb``
     - ``coef_error_1``, ``coef_error_2``
     - ``m_coef_error`` on the ticks that read a faulty row, and their outputs with the zeroed taps
   * - ``unit/pfb``
     - ``close_drop_1``, ``close_drop_2``, ``close_drop_gaps_1``, ``close_drop_gaps_2``
     - No output for a tick less than 32 cycles after the last tick taken, every other tick bit for bit
   * - ``unit/pfb``
     - ``reset_1``, ``reset_2``, ``directed_start``
     - Samples before reset taken as zero, no output before the first tick
   * - ``unit/fft``
     - ``random_1``, ``random_2``, ``random_3``, ``gaps``, ``tones``, ``corners_1``, ``corners_2``
     - All 64 bins once per tick against the model, tag and flags, constant latency
   * - ``unit/fft``
     - ``reset_1``, ``reset_2``, ``reset_tail_1``, ``reset_tail_2``, ``reset_tail_3``
     - No output of a tick cut by reset, and the next ticks bit for bit at the same latency
   * - ``unit/fft``
     - ``idle_1``, ``idle_2``
     - The hold flag of every bin from the slot idle inputs, and the bins of busy slots bit for bit
   * - ``unit/frontend``
     - ``random_1``, ``random_2``
     - Every bin of ``bmcd_in``, ``bmcd_pfb`` and ``bmcd_fft`` in a chain against the chained model
   * - ``unit/frontend``
     - ``rejection_1``, ``rejection_2``
     - As above, and adjacent-slot rejection of at least 50 dB
   * - ``unit/post``, ``unit/post/lead4``
     - ``forced_switched``
     - A data burst forced off after its switch and a rate-2 synchronization burst forced off after its start each leave one erasure in the unit that the enables give, and a burst forced off only before its start keeps its full record, against the model
   * - ``unit/post``, ``unit/post/lead4``
     - Every test (see `Post unit bench`_)
     - Every lane beat against ``bmcd_post_model`` in its field values and its cycle, one marker and all on-time samples per planned burst
   * - ``smoke/in``
     - ``random``, ``no_dc``, ``high_gain``, ``wide_window``, ``fast_dc``, ``clamp_low``, ``clamp_high``
     - Output samples, ticks, power windows and counters of ``bmcd_in`` against the bench model, with DC removal off, the largest gain, a window of 12, a fast loop and ``DC_SHIFT`` clamped from below and above
   * - ``smoke/pfb``
     - ``full_scale``, ``unsaturated``, ``designed_prototype``
     - Every FFT input point of ``bmcd_pfb`` against the bench model with 16-bit, 12-bit and designed coefficients, and no saturation with the designed prototype
   * - ``smoke/pfb``
     - ``relock``, ``coef_errors``, ``mid_reset``
     - The same across re-locks, coefficient-error rows and a reset in mid-traffic
   * - ``smoke/fft``
     - ``random``, ``dense``, ``sparse``
     - Every bin against a behavioural radix-2^2 model, which is itself compared with the DFT, at ticks back to back and spaced
   * - ``smoke/fft``
     - ``reset_mid``
     - The same with a reset in mid-traffic
   * - ``smoke/post``
     - ``frame_shorter``, ``frame_longer``
     - A frame-length change from 256 to 160 and to 384 ticks in traffic, every output tag and sample against the bench model
   * - ``smoke/post``
     - ``full_load``, ``partial_load``
     - Every lane beat of ``bmcd_post`` against the bench expectation, one marker and all on-time samples per burst
   * - ``smoke/post``
     - ``relock_full``, ``erase_partial``, ``relock_intake``
     - Flush blocks and erase markers after ``frame_relock``, descriptors in the intake at the re-lock
   * - ``smoke/post``
     - ``forced_replace``, ``forced_expire``, ``forced_lane1``, ``forced_expire_relock``
     - A slot forced off gets its pending descriptor erased with ``ERASE`` when it is replaced or expires, in the cycle that the slot processing description gives
   * - ``smoke/vv``
     - ``half0``, ``half8``, ``half16_noisy``
     - Every beat of ``bmcd_vv`` against the bench model at half windows of 0, 8 and 16 symbols, with decisions at the fixed lag
   * - ``smoke/vv``
     - ``aborts``, ``give_up``, ``relock_mix``, ``aborts_half0``
     - The same with abort markers, bursts whose start is never on time, and side markers
   * - ``smoke/vv``
     - ``cuts``, ``cuts_mix``, ``cuts_half0``, ``tails``, ``tails_mix``, ``quiet``, ``quiet_mix``
     - The same with slots cut off as by a flush, frame jumps, overlapping bursts, bursts whose lag symbols never come and silent slots
   * - ``smoke/soft``
     - ``steady``, ``random_ready``, ``slow_ready``, ``short_bursts``, ``dense_slots``
     - Every record beat of ``bmcd_soft`` against the bench model, and the record and cause counters
   * - ``smoke/soft``
     - ``stall_overflow``, ``stall_drop``, ``reset``, ``aborts``, ``aborts_stall``
     - The same with decoder stalls that cause overflow erasures and drops, a reset in a stall and aborted bursts
   * - ``smoke/soft``
     - ``full_load``, ``full_load_stall``, ``full_load_half_ready``, ``full_load_overstall``
     - Every slot ending a 256-symbol 8PSK burst in one block: no overflow erasure with the decoder ready or stalled up to 27,000 cycles, overflow erasures beyond it
   * - ``smoke/soft``
     - ``stall_plan_error``, ``stall_reserve``, ``erase_both_lanes``
     - Plan-error erasures in a stall of the stated length with none dropped, both limits of the record queue, and erasures from both lanes in one cycle
   * - ``smoke/pre``
     - ``quiet``, ``noisy``, ``low_level``, ``low_level_noisy``, ``spaced``
     - Every beat of ``bmcd_pre`` against the bench model, the counters, symbol error rate and timing RMS within the limits of the run
   * - ``smoke/pre``
     - ``relock``, ``relock_untimed``, ``relock_spaced``
     - The same with re-locks, bursts given up by time and bursts ended by silence
   * - ``smoke/plan``, ``smoke/plan/build_a``
     - ``reject_entry_edge``, ``reject_entry_random``
     - ``REJECT_ENTRY`` of a frame-edge pair fault met by a fault of the next slot's time-slot-0 entry, worked out from the register description, and of 160 random plans with field, SECDED and pair faults, every rejection compared with the bench's rule model
   * - ``smoke/plan``
     - ``relock_join``, ``relock_after_run``
     - An issue point that takes effect 3 cycles after a run's last read of an empty entry, and a normal issue 4 cycles after a run's last read of a planned entry. Every read, erasure descriptor and erasure event and the fall of ``ERASING`` to the cycle of the plan description
   * - ``smoke/plan``
     - ``smoke``
     - Descriptors of every frame against its plan, commit after the cutoff, checker verdicts against the rule model (overload, malformed entry, rate guard, cross-edge overload), an early strobe
   * - ``smoke/plan``
     - ``self_edge_guard``, ``self_edge_monitor``, ``monitor_count``
     - Checker verdicts on plans that break the rate guard or the monitor count only against themselves across the frame edge, and eight and nine monitor windows at ``N_TS`` 1, 2 and 3
   * - ``smoke/plan``
     - ``relock_early``, ``relock_late``, ``relock_long``
     - One descriptor per planned burst across early and late strobes at points around the cutoff, and the pace of the erasure run
   * - ``smoke/plan``
     - ``acq_hold``, ``early_enable``
     - Slot enables against the enable margins, held for an acquisition burst 7 symbols late, and at the shortest time slot, where bursts open in the unit of their own issue
   * - ``smoke/plan``
     - ``double_bit_recheck``, ``active_upset``
     - Recheck of the whole shadow bank after a double-bit error, and plan-error descriptors for a planned and an empty upset entry of the active bank in exactly three frames
   * - ``smoke/plan``
     - ``cutoff_commits``
     - Commits one cycle before, in and after the cutoff cycle take effect from the frame the cutoff rule gives, with every descriptor against its own frame's plan
   * - ``smoke/plan``
     - ``reset_events``, ``reset_active_plan``
     - No strobe event or erasure after reset, a commit and a strobe in the first cycle after it, and a cross-edge check against the cleared active plan
   * - ``smoke/plan/build_a``
     - ``build_a_gap``, ``build_a_enable``
     - The build A gap of 8 symbols and the enables of preamble bursts
   * - ``smoke/csr``
     - ``smoke``
     - Reset values, refused transfers, plan and coefficient memories through APB and the unit ports, single-bit correction and counters
   * - ``smoke/csr``
     - ``scrub``, ``uncorrectable``, ``sweep_reads``, ``upset``, ``coef_repair``
     - The scrubber visits every memory, uncorrectable words on the unit ports, unit reads after the reset sweep, plan upset injection and coefficient repair
   * - ``smoke/csr``
     - ``scrub_race``, ``issue_error_scrub``, ``check_error_scrub``
     - No APB write lost to a scrubber write-back, and ``issue_error`` and ``check_error`` asserted only for their own reads
   * - ``smoke/tmon``
     - ``acquisition_frame_lengths``, ``sweep_frame_lengths``
     - Monitor bursts in frames of two lengths, every third ending on its frame's last symbols, every outcome against the bench model
   * - ``smoke/tmon``
     - ``sweep``, ``sweep_rate1``
     - Timing RMS of ``bmcd_tmon`` at most 1% of a symbol
   * - ``smoke/tmon``
     - ``acquisition``, ``acquisition_long``, ``acquisition_far``, ``acquisition_far_rate2``, ``acquisition_edge``, ``acquisition_edge_rate2``
     - Right whole symbol inside the window and the outside flag beyond it, with the acquisition counters
   * - ``smoke/tmon``
     - ``rules``
     - No-monitor miss of a ninth burst, erased markers, a re-lock in mid-burst, a stopped stream and noise alone
   * - ``smoke/rpt``
     - ``periods``, ``period_two``, ``period_three``, ``short_period``
     - Every timing report against the bench's accumulator model, one report per terminal of every closed period, late beats counted
   * - ``smoke/rpt``
     - ``wrap``
     - As ``periods`` with six terminals near +0.5 symbol and readings that cross the wrap, each average within the spread of its readings
   * - ``smoke/rpt``
     - ``stall``, ``burst``, ``early_strobe``
     - Report drops in a formatter stall, a long drain that meets the beats of a re-lock, and frame starts that come while a bank still holds an undrained period
   * - ``smoke/rpt``
     - ``coming_frame``, ``run_on``, ``erasure``, ``wait_past_drain``
     - A beat of the coming frame moved to the next-frame queue and placed in the open and in the next period, a period that runs on while the other bank is pending, a drain held back by an erasure run, and results behind a miss of the next frame, each with no late beat
   * - ``smoke/rpt``
     - ``input_queue_full``, ``input_queue_full_take``
     - The beats lost at a full input queue and ``stat_lost`` in every cycle
   * - ``unit/tmon``
     - Every test (see `Monitor bench`_)
     - Every beat of ``bmcd_tmon`` against the monitor model in its fields and its cycle
   * - ``smoke/top``
     - ``lane1``, ``lane0``
     - Through the whole block: one soft record per data burst with its hard decisions against the sent bits, a zero-offset synchronization burst measured within 1% of a symbol, and the counters
   * - ``top_stim``
     - ``grid_1``, ``grid_2``
     - Terminal models through the channelizer model: timing within 1% of a symbol, EVM, carrier phase and residual frequency
   * - ``top_stim``
     - ``noise_15db``, ``noise_8db``, ``speed``
     - MER within 0.5 dB of the set Es/N0, beam level and clipping of a loaded beam, generator speed
   * - ``model/slot/check``
     - ``clean_1``, ``clean_2``, ``nco_sparse``, ``ser``, ``min_time_slot``, ``nco_back_to_back``
     - Records of the slot-path model against the sent bits, no symbol error without noise, loss at a symbol error rate near 1e-2
   * - ``top_s``
     - ``full_load``, ``min_slot``
     - Every record against the model and one per planned burst, with monitor bursts mixed in, at ``L_TS`` 24 and at the minimum of 19 with full-length bursts
   * - ``top_s``
     - ``ser_1e2``, ``ser``
     - Loss against theory at most 1.0 dB for DE-QPSK and 1.5 dB for DE-8PSK at 8.8 and 7.3 dB
   * - ``top_s``
     - ``slot_zero_rate0``, ``slot_zero_rate1``, ``slot_zero_rate2``
     - The same loss limits for bursts in slot 0 alone at each rate
   * - ``top_s``
     - ``plan_rewrite``, ``checker_rules``
     - A new plan every frame committed around the cutoff, every record under its own frame's plan, and every checker rule rejected as the rule model gives, with the refused APB transfers
   * - ``top_s``
     - ``rate_edge``, ``rate_wrap``
     - Rate change across the frame edge rejected without the guard and bit exact with it
   * - ``top_s``
     - ``coef_error``, ``coef_error_monitors``
     - Coefficient double-bit error during traffic: flag in the header of every burst in flight, ``COEF_ERROR_ROW``, interrupt and repair
   * - ``top_s``
     - ``reset_traffic``
     - Reset in mid-traffic, an APB read in the first cycle after it, no record for the cleared plan
   * - ``top_s``
     - ``bad_input``
     - Saturated input, empty carriers and a decoder stall give the erasure records, drops and counters of the model
   * - ``top_s``
     - ``strobe``, ``strobe_monitors``, ``strobe_faults``, ``relock_long``, ``silence``
     - Missing, early and late strobes: one record per planned burst with the cause rules, relock erasures and strobe counters
   * - ``top_s``
     - ``ambiguity``
     - Phase estimates within 0.5 degree of the ambiguity boundary, decisions against the model
   * - ``top_s``
     - ``soft_margin``, ``soft_overflow``
     - No overflow erasure in decoder stalls up to the stated limit, overflow erasures beyond it
   * - ``top_s``
     - ``replace``, ``forced_off``, ``forced_off_half``, ``force_relock``
     - Forced-off slots give one plan-error erasure or missed outcome per planned burst
   * - ``top_s``
     - ``timing_sweep_rate0``, ``timing_sweep_rate1``, ``timing_sweep_rate2``
     - Single-burst timing RMS at most 1% of a symbol, read from the report port, at each rate
   * - ``top_s``
     - ``timing_wrap``
     - Reports that average three bursts of terminals within 0.007 symbol of the ±0.5 symbol wrap, every report against the report model and their RMS error at most 1% of a symbol, while plain means of the same readings must miss that limit
   * - ``top_s``
     - ``period_edge``
     - A terminal measured at the end of every period and missed at the start of the next, every report with exactly one of each
   * - ``top_s``
     - ``acquisition``, ``monitor_count``
     - Acquisition offsets inside ±8 symbols in the right whole symbol and outside flagged, and eight monitor windows accepted and nine rejected
   * - ``top_s``
     - ``drain_edge``, ``drain_edge_ts0``, ``drain_edge_late``, ``report_stall``
     - Drain start and report cycles at a period that runs on, beats at the edge of a period counted once, and report drops under the hold rule
   * - ``top_s``
     - ``plan_upset_corrected``, ``plan_upset_erasure``, ``plan_upset_stall``, ``plan_upset_dense``
     - Plan single-bit and double-bit upsets in traffic: corrected reads, plan-error erasures, counters and no drop in a stall
   * - ``top_s``
     - ``report_plan_error``, ``report_plan_error_1``
     - A plan-error miss of a synchronization burst in time slot 0, which reaches ``bmcd_rpt`` before its frame starts, counted once in the report of its own period, with periods of 2 and 1 frames, ``RPT_LATE`` 0
   * - ``top_s``, ``top_a``
     - ``report_long_run``
     - A re-lock erasure run of about 1,700 entries in 194,560-cycle frames, then a second re-lock that closes the period, every synchronization miss counted once, ``RPT_LATE`` 0
   * - ``top_s``
     - ``report_relock_edge``, ``report_wait_past_drain``
     - Results of the frame before a frame cut by a re-lock counted in their own period, and results of a frame that reach ``bmcd_rpt`` behind a miss of the next frame (``N_TS`` 1), ``RPT_LATE`` 0
   * - ``top_s``, ``top_a``
     - ``report_relock_storm``, ``report_relock_storm_slow``
     - ``N_TS`` 2 (``L_TS`` 19, build A 22) with one synchronization burst of each of two terminals, about 90 data bursts and no signal, ``RPT_PERIOD_FRAMES`` 1, and 270 early strobes 600 or 900 cycles apart from frame 3 on. The period of frame 2 waits for its drain until the erasure run ends and the period of frame 3 runs on through the storm. ``RPT_LATE`` 0, one miss per terminal in the report of frame 2, 255 misses (saturated) in the period that ran on, every record and report against the model
   * - ``top_s``
     - ``known_relock_storm_lag``, ``known_relock_storm_lag_255``
     - Probes of early strobes beyond the limit of the time base description (section Frame-start strobe), listed in the known issues. ``N_TS`` 32 and ``L_TS`` 19 with four synchronization bursts in every time slot and early strobes 600 cycles apart, so that the erasure run falls 287 frames (360 strobes) or exactly 255 frames (319 strobes) behind the frame in progress
   * - ``top_s``, ``top_a``
     - ``reject_entry_edge``, ``reject_entry_random``
     - ``REJECT_CAUSE`` and ``REJECT_ENTRY`` of a rate-guard pair across the frame edge together with a malformed or uncorrectable entry of the next slot's time slot 0 (``N_TS`` 2 and 3, several slots), and of random plans with 0 to 3 faults of 11 kinds (300 commits in ``top_s``, 150 in ``top_a``), against the model and the register description
   * - ``top_s``
     - ``zero_sum``
     - Eight time slots of 19 units with a 2- to 6-symbol QPSK or 8PSK burst in every slot and time slot at 0 dB and a half window of 1, so that window sums at burst edges cancel exactly. Every record against the model
   * - ``top_s``
     - ``reject_lock_cycle``, ``frame_length_change``
     - See `Request clashes`_
   * - ``top_s``
     - ``frame_length``
     - The frame shortens and lengthens with data, synchronization and acquisition bursts ending on the frame's last symbols, every record and report against the model
   * - ``top_s``, ``top_a``
     - ``force_marker``
     - Data, synchronization and acquisition bursts forced off between their switch and their opening marker, each with one plan-error erasure or one missed report
   * - ``top_s``, ``top_a``
     - ``reset_edges_1`` to ``reset_edges_3b``
     - Power-up and mid-traffic resets of exactly 1, 2 or 3 edges from random initial state, with every checker on from the first cycle after reset, an ID read in that cycle, and every record against the model
   * - ``top_s``, ``top_a``
     - ``idle_frames``, ``idle_frames_long`` (``top_s`` only)
     - ``N_TS`` 1 with a one-burst plan that returns after 3 to 8 idle frames and after 250 idle frames cut short by early strobes, or after 140 whole idle frames, every record against the model
   * - ``top_a``
     - ``full_load``, ``preamble_ser``, ``early_late``, ``frequency_release``
     - Build A records against the model, symbol errors of clean bursts, and loss at most 2.0 and 2.5 dB (see `Build A at the top level`_)
   * - ``top_a``
     - ``plan_rewrite``, ``rate_edge``, ``min_slot``, ``coef_error``, ``reset_traffic``, ``bad_input``, ``silence``, ``forced_off``, ``force_relock``, ``plan_upset_corrected``, ``plan_upset_erasure``, ``plan_upset_stall``
     - As the ``top_s`` tests of the same names, with build A bursts

Every ``top_s`` and ``top_a`` test also compares every soft record and every timing report with the model, compares ``REJECT_CAUSE`` and ``REJECT_ENTRY`` of every rejected commit with the plan rule model, and runs with the bound checkers of every unit.

Post unit bench
---------------

The post unit bench in ``dv/unit/post`` drives ``bmcd_post`` alone and compares both lanes beat for beat with ``bmcd_post_model``. Every field of every beat is compared (marker, slot, tag, rate, ``on_time``, data, marks and descriptor), and every beat must leave its lane in the very cycle that the model gives it, so order and timing are both checked, erasure markers included. The bench gives the model each unit with its arrival, two cycles after the first pair of the next unit, and each descriptor with its store cycle, ``BMCD_TERM_LATENCY + 1`` cycles after its ``desc_valid``. Each cycle it runs the model up to the next cycle and takes the beats that the model has placed by then.

Within a cycle the model applies, in this order, the pending-bit and flush-debt changes due in that cycle, the slot reads of both lanes, a ``frame_relock``, a unit arrival, the stores, the expiries of the checks made three cycles before, a new expiry check, and the placement of erasure markers. A block that takes the pending descriptor keeps the pending bit set until three cycles after its read, and a store in those cycles drops the clear, as the replacement table gives. The flush debt of expiry rule 2 is kept in one function of the model (``debt_at_block``). A lane beat is known from its slot's read cycle on, at least 38 cycles before it leaves, so an erasure marker is placed once its leave cycle lies within 38 cycles.

.. list-table::
   :header-rows: 1

   * - Class
     - Job
   * - ``bmcd_post_generator``
     - Burst plan per slot and time slot, descriptors, rate guards and the slot enables of every unit
   * - ``bmcd_post_stream_driver``
     - FFT stream with one tick every 40 cycles, 32 pairs in random order with 8 random gap cycles (the last 8 cycles of every tick in ``erasure_queue_depth``), ``bin_a`` from 0 to 31 and ``bin_b`` from 32 to 63, tags as in the time base, noise on every input while ``s_valid`` is low
   * - ``bmcd_post_desc_driver``
     - Descriptors of time slot ``t + 1`` from the first pair of unit 1 of time slot ``t`` (plus ``+issue_delay``), one a cycle in slot order
   * - ``bmcd_post_lookup``
     - Terminal and phase tables, with answers only in the cycle the latency names and noise in every other cycle. It also checks that ``term_req`` follows each descriptor by one cycle with its terminal.
   * - ``bmcd_post_monitor``, ``bmcd_post_scoreboard``
     - Lane sampling, comparison, and the accounting of markers and on-time samples per planned burst

The slot enables are the plan's enable intervals, from the block holding ``b - open`` to the block holding ``e - 1 + close``. The value for a unit is driven from the start of the following unit and held for the whole unit. Traffic starts in the first cycle after every reset, with a bin pair and, when the plan has one, a descriptor in that cycle. During reset all inputs carry noise with random valid bits, which must be ignored.

Apart from the model, the scoreboard checks the stream definitions: every planned burst gets exactly one marker and all of its on-time samples at its own rate. The rate-change tests plan twelve slots with one burst of each rate pair (data bursts in lane 0, acquisition bursts in lane 1), and the rest of the slots at random.

You run the bench, and its build A variant with a data marker lead of 4, with:

.. code-block:: text

   BUILD_DIR=build JOBS=2 scripts/run_tests.sh unit/post unit/post/lead4

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``rate0_full``, ``rate1_full``, ``rate2_full``
     - One rate in all 64 slots and every time slot, random types and lengths
   * - ``mixed``
     - Random rates, including reserved code 3, with the rate guard and 20% empty time slots
   * - ``rate_guard``, ``rate_no_guard``
     - The six rate pairs with the smallest gap that meets the guard, and with the new burst in the next time slot
   * - ``idle_interleaved``
     - Half of the slots idle, sparse bursts in the others, and random enables of slots without a burst
   * - ``words``
     - Random frequency and phase words
   * - ``marks``
     - Saturation marks on 30% of the ticks, coefficient-error marks on 20%, ``term_error`` on 25% of the terminals and full-scale bins
   * - ``reset``
     - Reset for 5 cycles in mid-traffic, then a new plan
   * - ``min_time_slot_rate2``
     - ``L_TS`` of 19 with back-to-back bursts at rate code 2 in every slot
   * - ``min_time_slot_rate01``, ``late_issue``
     - ``L_TS`` of 19 with rate codes 0 and 1, and descriptors issued 160 cycles late
   * - ``scoreboard_self_check``
     - One lane 0 beat corrupted in the monitor, which must give exactly one mismatch
   * - ``erasure_queue_depth``
     - The erasure queue of lane 0 filled to its 33 entries, as below
   * - ``erasure_idle_lane``
     - Bursts in lane 1 only, and eight erasure-only descriptors for lane 0 slots, three of them in consecutive cycles. Each must leave exactly ``BMCD_TERM_LATENCY + 6`` (10) cycles after its ``desc_valid``.
   * - ``erasure_busy_lane``
     - Every lane 0 slot open at rate code 0 in every time slot, and six erasure-only descriptors for lane 0 sent while the lane sends the beats of a unit. They must leave in consecutive cycles from the first cycle after the unit's last beat.

``erasure_queue_depth`` fills the erasure queue of lane 0 to its depth of 33, with one expiry followed by an issue in which every plan entry of the lane is uncorrectable. Slots 0 to 30 carry data bursts of full length at rate code 0 in every time slot but one, so lane 0 sends a sample in every cycle of its blocks. Slot 31 is never enabled and gets a single burst, whose descriptor expires when the unit holding its start arrives. The stream keeps its gap cycles at the end of every tick, so each unit arrives exactly 320 cycles after the one before, and the descriptor driver times the rest from the start of the previous unit. 52 erasure-only descriptors for the slots of lane 1 reach their store in every cycle from 3 cycles before that arrival, so no expiry check is made until lane 0 has started to send the unit's beats. The check comes in the one cycle without a store, and in the next 32 cycles one erasure-only descriptor with ``PLAN_ERROR`` reaches its store for each slot of lane 0, the whole issue of the time slot in which slots 0 to 30 have no burst. The expiry and the 32 erasures wait in the queue until the lane's blocks end.

The bench reads the occupancy of both queues through a hierarchical reference to the queue's ``count_reg`` and fails the test unless lane 0 reaches 33 entries. From its own stimulus it also checks that each of the 85 erasures leaves exactly once, on its own lane, as the descriptor it was sent with ``ERASE`` added. That covers slot, frame, time slot, start and cause, which is ``PLAN_ERROR`` for the uncorrectable entries and ``ERASE`` alone for the expiry. Every beat is compared with the model at its cycle as in the other tests, the expiry and the 32 erasures included, so the test also checks that the expiry check waits for the 52 stores. Mutant row 79 cuts the queue to 32 entries.

In ``erasure_idle_lane`` and ``erasure_busy_lane`` the bench also checks the leave rule from the lane output alone, apart from the model. For every erasure it sent, the marker must leave no earlier than ``BMCD_TERM_LATENCY + 6`` cycles after its ``desc_valid``, and every cycle from then to the one before the marker must carry a beat of the same lane. In ``erasure_idle_lane`` the marker must leave in that first cycle, and in ``erasure_busy_lane`` at least one marker must follow a lane beat of its own, that is the last beat of the unit. In the run with seed 102 all eight erasures leave 10 cycles after their ``desc_valid``. In the run with seed 103 the six erasures leave in the six cycles after the unit's last beat, 62 to 237 cycles after their ``desc_valid``, and 51,078 lane 0 beats are compared at their cycle.

.. list-table:: Result of ``erasure_queue_depth`` (seed 101)
   :header-rows: 1

   * - Figure
     - Value
   * - Peak occupancy, lane 0 and lane 1
     - 33 and 1
   * - Erasures made and seen, each exactly once
     - 85 and 85
   * - Beats compared with the model, lane 0 and lane 1
     - 45,138 and 52
   * - Bursts with one marker and all on-time samples
     - 217 of 217

The build A variant in ``dv/unit/post/lead4`` builds post with ``BUILD_A`` set, so every data burst carries the 56-symbol preamble and unique word ahead of its data and the accounting expects on-time samples over all of them. It runs ``mixed``, ``rate2_full`` and ``rate_guard`` as above, plus ``mixed_rate01`` (rate codes 0 and 1 with random words), ``rate2_long_time_slot`` (rate code 2 with ``L_TS`` of 27) and ``words_preamble``. In ``words_preamble`` every slot carries data bursts of one rate in every time slot (``N_TS`` of 2, ``L_TS`` of 72), each as long as the build A plan allows, so the planned end of one lies 8 symbols before the start of the next. Neighbouring bursts belong to different terminals with different nonzero frequency words, and the test fails unless every such pair has a word time that the preamble and unique word move, compared with a release timed from the data length alone. The run plans 256 bursts with 192 such pairs, all of which the header moves, and every burst gets one marker and all of its on-time samples. With the release timed from the length alone the same run fails on the first samples after the early word change.

Every switch in the runs with random words checks the word time ``W``. In ``reset``, ``min_time_slot_rate01``, ``lead4/mixed_rate01`` and ``lead4/mixed`` some switches have ``W`` in the switch unit itself, where the switch block keeps the old word and the slot's next block takes the new word from beat 0. If the word is taken at ``W mod 8`` in the switch block instead, these four runs fail with samples one or two LSB off at rate codes 1 and 2.

Results
^^^^^^^

All 19 runs pass. The 18 runs other than ``scoreboard_self_check`` compare the beats below with no mismatch. Every planned burst gets one marker, and every burst except the old bursts of ``rate_no_guard`` gets all of its on-time samples.

.. list-table::
   :header-rows: 1

   * - Beats
     - Count
   * - Samples at rate code 0
     - 351,104
   * - Samples at rate code 1
     - 204,738
   * - Samples at rate code 2
     - 179,254
   * - Markers
     - 6,953

Without the guard the new burst is complete and the old one keeps its marker, but it loses the on-time samples that fall after the switch, as the post description states.

.. list-table:: On-time samples of the old burst without the guard
   :header-rows: 1

   * - Old rate code
     - New rate code
     - Delivered
   * - 0
     - 1
     - 50 of 96
   * - 0
     - 2
     - 10 of 96
   * - 1
     - 0
     - 29 of 48
   * - 1
     - 2
     - 0 of 48
   * - 2
     - 0
     - 9 of 24
   * - 2
     - 1
     - 4 of 24

Known issues
^^^^^^^^^^^^

No run fails. The scoreboard counts corrected tags that step back within a slot (``MEASURE tag_steps_back``) but does not fail on them, although the post description requires strictly increasing tags. The count is 0 in every run.

The bench does not yet cover re-lock, erase descriptors, descriptor replacement, phase words that change during traffic, or a first unit after reset with unwritten tick positions.

Monitor bench
-------------

The monitor bench in ``dv/unit/tmon`` drives ``bmcd_tmon`` alone through its two post lanes and compares every beat on ``m_meas_*`` with the monitor model in ``dv/model/mon``. The monitor description makes the measurement exact and gives the cycle of every beat, so every field of every beat must match bit for bit, in the cycle the model gives, and the counters must match at the end of each run. A beat is matched to its burst by frame, slot and time slot for its fields, and a beat of another burst, a beat in a cycle the model leaves empty and a model beat with none from the DUT are errors of their own. The bound checker ``bmcd_tmon_checker`` is compiled into the bench.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``bmcd_mon_math``
     - Vectoring CORDIC of 14 iterations with its 26-bit input and 28-bit range checks, ``wrap16``, ``sat16`` and ``R(m)``
   * - ``bmcd_mon_context``
     - One burst: the half-symbol position of each tag across frame edges, the measured region and its halves, the tone sums, the 21 unique-word sums, the closing position and the result with the no-signal rule (flagged for acquisition bursts), the peak and neighbour rules, the window edge at ±8.25 symbols and the outside rule on the peak pair against the level of each half
   * - ``bmcd_mon_model``
     - Eight contexts taken lowest first, flagged markers, abort markers, ``frame_relock``, the 1,024-cycle time-out, no-monitor misses, the expected beat of every burst and the counters, with the job scheduler and the miss queue run cycle by cycle and each context freed in the cycle of its result beat
   * - ``bmcd_tmon_burst``, ``bmcd_tmon_stream``
     - Planned bursts with their terminal signal, and the matched-filter samples of each slot
   * - ``bmcd_tmon_env``
     - Lane schedule, drive, scoreboard, counter checks and the figures of each test

The model follows the jobs and latency rules of the monitor description. A lane beat in cycle ``m`` is shown to the model in ``m``. A closing sample closes its context in ``m + 2``, an abort marker in ``m + 1``, and ``frame_relock`` in ``R`` closes in ``R + 1`` every context loaded by then. A context whose slot was last evaluated in ``c`` times out in ``c + 1024``. In each cycle with no job, or with the last job of a context, the lowest-numbered context closed before that cycle and still waiting is picked, and it issues 27 jobs for an acquisition burst of at least 64 symbols, 6 for a synchronization burst and one empty job otherwise, from the next cycle on. Its result beat is 21 cycles after its last job, and the context is free in that cycle, so a marker in the cycle before can take it. A miss enters in ``m + 1``, lane 0 first, and leaves in the first cycle from ``m + 3`` on with no result beat and no miss in the three cycles before. It is lost when 64 misses that entered before it have not been on ``m_meas_*`` by ``m + 1``, a miss of lane 0 in the same cycle counting for lane 1, and ``stat_lost`` counts it from ``m + 2``. A lost miss that found no free context still counts in ``stat_no_monitor``. Only ``miss_queue_full`` loses misses. Before each cycle's beats the model is run up to the next cycle, so a marker sees the contexts freed and the misses sent in its own evaluation cycle. A close by a sample that left post in ``R - 1`` or ``R`` is taken over by ``frame_relock`` in ``R``, and a close by a sample that left one cycle before an abort marker of its own burst is taken over by that marker, as the monitor description states. The top-level monitor path runs the same model in the same way.

Samples
^^^^^^^

The samples are built at two samples per symbol. A terminal sends its symbols through a floating-point root-raised-cosine pulse (roll-off 0.25, ±12 symbols, Kaiser window with beta 5), delayed by the set timing offset and turned by a random carrier phase and a residual frequency of up to 5e-4 cycle per symbol. Complex white noise is added over the whole slot stream for the Es/N0 of the run, computed from the pulse energy at two samples per symbol. The sum is rounded to 16 bits and filtered with the 33 taps of ``bmcd_rrc_coef`` exactly as post computes its matched filter, with rounding at binary point 15 and saturation to 16 bits. The pattern amplitude at the filter output is 80, which is a carrier of 16 ADC steps RMS after the slot gain of about 20 and the corner-turn scaling of 1/4.

Each unit of 8 ticks lasts 320 cycles. In every unit each lane sends one block per slot in slot order, holding the slot's samples of that unit, and an opening marker goes just before the sample 8 symbols ahead of a burst's first on-time sample. Markers on one lane are at least 8 cycles apart. An idle cycle precedes 10% of the beats, except in the ``contexts`` and ``reset`` tests, where markers of the two lanes must meet in one cycle. Idle cycles carry random data, tags and descriptors with ``valid`` low, and the saturation and coefficient-error marks are random on every beat. The frame number starts at 250, so tags cross frame edges and the frame number wraps.

Figures
^^^^^^^

The timing error of a burst is ``fraction / 65536`` minus the set offset, wrapped to ±0.5 symbol. The RMS is taken over single bursts, and its one-sided 95% upper bound is ``RMS / (1 - 1.645 / sqrt(2 N))`` for ``N`` bursts, so 256 bursts tell an RMS of 0.93% from 1%. An acquisition burst inside the window has the right whole symbol when it is not flagged and ``offset + fraction / 65536`` lies within a quarter symbol of the set offset. An edge peak is a measured burst whose peak lies on candidate 2 or 18 (an offset of ±8), and it counts as an inward move when its offset is not ``c* - 10``. The unique-word ratio of a burst is the smaller of ``S * h / (2 L1)`` and ``S * (m - h) / (2 L2)``, taken from the model's sums, and the outside rule flags a burst when it falls below ``cfg_uw_threshold``. The frequency error is the reported frequency in 2^-20 cycle per symbol minus the set one.

Running the bench
^^^^^^^^^^^^^^^^^

.. code-block:: text

   BUILD_DIR=build JOBS=2 scripts/run_tests.sh unit/tmon

The suite takes about 85 s, build included.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``sweep_rate0``, ``sweep_rate1``, ``sweep_rate2``
     - 256 synchronization bursts of 128 symbols at Es/N0 10 dB at one rate, in 8 slots of both lanes, offsets on a grid of 1/64 symbol from -0.5 to +0.5
     - Every beat bit exact, timing RMS and its upper bound at most 1%, frequency RMS at most ``1 / (8 m)``
   * - ``sweep_noise_free``
     - As ``sweep_rate0`` with 64 bursts at 60 dB
     - As above
   * - ``acquisition``
     - 160 acquisition bursts of 64 to 128 symbols at all three rates, offsets within ±8.2 symbols with half of the fractions within 0.06 of half a symbol
     - Every beat bit exact, right whole symbol in every burst, every offset from -8 to 8
   * - ``acquisition_outside``
     - As ``acquisition`` with 20% of the bursts 10.5 to 16 symbols off, and one burst of 60 symbols
     - Every beat bit exact, every burst outside the window flagged, counters as described
   * - ``acquisition_far``
     - 480 acquisition bursts, 60% of them 16 to 20 symbols off, the others as in ``acquisition``
     - Every beat bit exact, right whole symbol inside the window, every far burst flagged (with cause 0 or no signal)
   * - ``acquisition_far_short``
     - 240 acquisition bursts with seed 206, 60% of them 16 to 20 symbols off. One of them (64 symbols, 19.9 symbols late) had signal in one half only and was reported inside at offset 3 before the level test of each half was added
     - As ``acquisition_far``
   * - ``acquisition_edge``
     - 160 acquisition bursts 7.5 to 7.625 symbols early or late
     - Every beat bit exact, right whole symbol in every burst
   * - ``contexts``
     - Eight bursts open when an acquisition and a synchronization marker arrive in one cycle, two contexts in one slot with an acquisition marker finding all eight busy, flagged, data and empty markers, an abort marker for a burst that has no context, then recovery
     - Every beat bit exact, three no-monitor misses at the stated bursts, causes of the flagged markers, no beat for data, empty and abort markers
   * - ``no_signal``
     - Synchronization and acquisition bursts at rate code 1 on empty carriers, with noise and with all-zero samples, among measured bursts, then a clear of every counter
     - Five no-signal misses at the stated bursts, the acquisition among them flagged outside, counters zero after the clear
   * - ``reset``
     - Reset for 8 cycles with eight open contexts and a no-monitor miss just queued, then new bursts with markers on both lanes in the first cycle after reset
     - No beat for bursts from before the reset, counters zero after it, every later beat bit exact
   * - ``scoreboard_self_check``
     - One sample corrupted in the model's view only
     - Exactly one mismatch
   * - ``acquisition_grid``, ``acquisition_grid_long``
     - Acquisition bursts of 64 to 128 symbols at 7.5, 8, 8.5, 9, 10, 10.5, 12, 16 and 20 symbols, early and late, 4 and 8 of each at all three rates
     - Every beat bit exact. Up to 8 symbols, right whole symbol and cause 0 in every burst. From 8.5 symbols on, every burst flagged
   * - ``relock_erase_all``
     - Eight open contexts, ``frame_relock``, two bursts opened after it, abort markers for all ten, then an erased synchronization marker for each of the 64 slots, two per cycle on the two lanes
     - Every beat bit exact, one relock beat for each of the 74 bursts and none for the eight abort markers whose contexts had closed, ``stat_lost`` zero
   * - ``stopped_stream``, ``stopped_acquisition``
     - Two synchronization markers of 128 symbols, or two acquisition markers of 60 and 96 symbols, in one cycle on the two lanes, then no beat of either slot for 1,200 cycles
     - A relock beat for each burst with the outside flag clear, context 0 first, each at least 21 cycles after the time-out closes its context, both contexts free
   * - ``paused_stream_1023``, ``paused_stream_1024``
     - One synchronization context on lane 0 whose slot then sends a data marker after 1,000 cycles, a sample inside the region after 1,023 or 1,024 more cycles and the closing sample after 1,000 more, all samples zero
     - No time-out, then one no-signal beat for the burst
   * - ``context_reuse``
     - Eight open contexts. Context 0 closes alone on the closing sample of an acquisition burst of 96 symbols, so its result is due 51 cycles later, in cycle ``t``. A synchronization marker on lane 1 in ``t - 2``, then an acquisition marker of 96 symbols on lane 0 in ``t - 1`` with its samples after it. The other seven contexts time out
     - The marker in ``t - 2`` is a no-monitor miss in ``t + 1``. The marker in ``t - 1`` takes context 0 and its result, bit exact against a freshly loaded model context, is 51 cycles after its closing sample. Every beat in its model cycle
   * - ``miss_spacing``
     - A context closed by an abort marker, so its relock beat is due 24 cycles later. Eight erased markers on lane 1 in consecutive cycles from ``f``, placed so that the result beat takes ``f + 11``, the third due cycle of the misses
     - Misses in ``f + 3`` and ``f + 7``, the collided one in ``f + 12`` and the others 4 cycles apart to ``f + 32``, stated in the test and checked against the beats as well as against the model
   * - ``relock_edge``
     - Two synchronization bursts of 64 symbols, whose closing samples leave on lane 0 in ``R - 2`` and on lane 1 in ``R - 1`` of a ``frame_relock`` in ``R``
     - The first burst measured, bit exact, in ``R + 28``, the second missed with cause relock in ``R + 29``, after the six jobs of the first
   * - ``miss_queue_full``
     - Eight open contexts, then flagged markers on both lanes in each of 48 cycles with a plain marker on lane 0 in the first and the 41st, and 8 more flagged markers once the queue has room again
     - The test states from the measurement stream rules which misses are lost and the cycle of every other one, and every beat, its cycle and ``stat_lost`` in every cycle must match both the statement and the model. 20 misses lost, the second plain marker among them, 2 no-monitor misses counted, the queue full at 64
   * - ``abort_edge``
     - Two synchronization bursts of 64 symbols whose closing samples leave on both lanes in ``m - 1``. The abort marker of the lane 0 burst follows in ``m`` and that of the lane 1 burst in ``m + 1``
     - The lane 0 burst missed with cause relock in ``m + 24`` after one empty job in context 0, the lane 1 burst measured, bit exact, in ``m + 30``, after it

Every test also checks ``stat_lost`` against the model in every cycle, and that no beat appears during reset or in the first cycle after it. The cycle of a stated beat is checked in the test as well as against the model, so ``context_reuse`` fails if a context is free only from the cycle after its result beat or already in the cycle before, and ``miss_spacing`` fails if the misses behind the collided one keep the 4-cycle grid. In ``miss_queue_full`` the bound checker also asserts the loss rule and the count on its own.

Results
^^^^^^^

All 24 runs pass, and every beat matches the model in its fields and its cycle. The per-burst bound of the monitor description is 0.63% at these conditions.

.. list-table::
   :header-rows: 1

   * - Rate code
     - Bursts
     - Timing RMS
     - Upper bound
     - Mean
     - Worst burst
     - Frequency RMS
   * - 0
     - 256
     - 0.676%
     - 0.729%
     - 0.116%
     - 2.00%
     - 9.9e-5
   * - 1
     - 256
     - 0.675%
     - 0.728%
     - 0.119%
     - 1.88%
     - 1.03e-4
   * - 2
     - 256
     - 0.687%
     - 0.741%
     - 0.108%
     - 1.71%
     - 9.8e-5

Over the 768 bursts the RMS is 0.679%. Without noise the RMS is 0.227%, with a mean of 0.142% and a worst burst of 0.378%. The model reproduces these errors bit for bit, so they belong to the measurement as described and not to its implementation. Result beats left at most 100 cycles after their close.

.. list-table:: Acquisition runs
   :header-rows: 1

   * - Run
     - Right whole symbol
     - Flagged outside
     - Least ratio inside
     - Largest ratio 10.5 to 16 symbols off
     - Edge peaks (inward moves)
     - Timing RMS inside
   * - ``acquisition``
     - 160 of 160
     - none planned
     - 7.39
     - none planned
     - 11 (1)
     - 1.08%
   * - ``acquisition_outside``
     - 122 of 122
     - 38 of 38
     - 7.33
     - 5.39
     - 12 (1)
     - 1.02%
   * - ``acquisition_far``
     - 182 of 182
     - 298 of 298 (16 to 20 symbols off, 27 with cause no signal)
     - 7.49
     - none planned
     - 14 (1)
     - 1.13%
   * - ``acquisition_edge``
     - 160 of 160
     - none planned
     - 8.32
     - none planned
     - 149 (8)
     - 1.21%

In ``acquisition_grid`` (4 bursts per offset and sign) and ``acquisition_grid_long`` (8), every burst at ±7.5 and ±8 symbols had the right whole symbol, and every burst at ±8.5, ±9, ±10, ±10.5, ±12, ±16 and ±20 symbols was flagged. Outside the suite, ``acquisition_far`` at 240 bursts with seeds 205 to 210, ``acquisition_grid_long`` with seeds 211 to 213 and ``acquisition_outside`` with 40% outside and seeds 301 to 303 also passed, so every burst outside the window was flagged there. In ``relock_erase_all`` the miss queue reached 56 of its 64 entries, and the last of the 74 beats left 226 cycles after the last erased marker. In ``stopped_stream`` the markers came in cycle 11, both contexts closed in cycle 1036, 1,024 cycles after the markers were evaluated, and their relock beats left in cycles 1059 and 1060, the cycles the model gives for two empty jobs in context order. In ``paused_stream_1023`` and ``paused_stream_1024`` the data marker and the sample after 1,023 or 1,024 cycles kept the context open, and it closed on its last sample. In ``context_reuse`` the closing sample of context 0 left in cycle 725, its result beat came in cycle 776, the marker of cycle 775 took the context and the marker of cycle 774 was missed in cycle 777. In ``miss_spacing`` the eight misses left 3, 7, 12, 16, 20, 24, 28 and 32 cycles after the first erased marker. In ``miss_queue_full`` the queue reached 64 entries, 20 of the 104 misses were lost as the test states, the second plain marker among them, and ``stat_lost`` counted each one from ``m + 2``. Both plain markers were counted in ``stat_no_monitor``. In ``abort_edge`` the two beats left 24 and 30 cycles after the abort marker of the lane 0 burst, the first with cause relock and the second measured.

Known issues
^^^^^^^^^^^^

Within a few hundredths of a symbol of ±8.25 the noise decides between a report and a flag, as the monitor description states, and the bench draws no burst between ±8.2 and ±8.3 symbols. Offsets beyond 20 symbols are not drawn, and the flag beyond 16 symbols rests on the margins of the threshold and the level test, which the runs show but do not prove. The bench does not yet cover a counter clear in the cycle of an increment, a time-out of an acquisition context, or a time-out that meets other closing contexts or queued misses.

Build A at the top level
------------------------

Build A runs in the same class-based environment as build S. ``dv/top_a/files.f`` lists ``rtl/bmcd_a.f``, which defines ``BMCD_BUILD_A``, and ``bmcd_top_pkg`` sets ``BUILD_A`` from that define. With ``BUILD_A`` set the environment differs from build S in the following points only.

.. list-table::
   :header-rows: 1

   * - Part
     - Build A behaviour
   * - Bursts
     - A data burst sends the 24 preamble symbols and the 32 unique-word symbols of the build A demodulator page ahead of its data. Each burst draws its own timing offset, uniform in ±4 symbols (``preamble_offset``), or takes it from a fixed list indexed by time slot (``preamble_pattern``).
   * - Reference chain
     - ``bmcd_pre_model`` replaces ``bmcd_vv_model``, and the post model uses a marker lead of 4 symbols and a word release after the 56 header symbols for data bursts.
   * - Plan rules
     - A data burst counts its 56 header symbols in its span and 60 symbols in its length check. Two bursts of one slot closer than 8 symbols of the slower rate are rejected (cause 4 at one rate, cause 3 across rates), and a data burst as the new burst of a rate guard has a marker lead of 4 symbols. Random plans keep 8 symbols between a burst and one in the next time slot.
   * - Time slots
     - A test that sets ``L_TS`` for build S gets 64 units more (``slot_units``), so the longest burst at rate code 2 keeps its build S length.
   * - Identity
     - ``BUILD`` must read 0x00000101.
   * - Checkers
     - ``bmcd_top_a_binds.sv`` binds the post, plan and CSR checkers, and the file list adds every unit checker, ``bmcd_pre_checker`` included.

The scoreboard compares every beat of every soft record with the record of the reference chain, and scores the hard decisions of each record against the bits its terminal sent, as in build S.

Preamble demodulator model
^^^^^^^^^^^^^^^^^^^^^^^^^^

``bmcd_pre_model`` in ``dv/model/slot`` follows the build A demodulator page. It pairs the post samples of each slot, sorts the markers and applies the pending, abort, give-up and cut rules. For each started burst it keeps every sample from pair 0 on, measures the timing fraction from the tone sums of samples 12 to 31 once pair 15 has arrived, and correlates the unique word at the nine whole offsets once pair 60 has arrived. Data symbol ``k`` is interpolated, tracked and decided when pair ``k + 11`` arrives, so the beats of a slot come in the order of the page. The CORDIC, the rebuilt symbol tables and the Es/N0 code are those of ``bmcd_vv_model``, as the page prescribes.

``bmcd_pre_timing`` places every beat of the model at the cycle in which it reaches ``bmcd_soft``, by the beat times of the build A demodulator page. The model gives each queue entry (a pair, an opening or abort marker, a silence token) the beats made in its processing cycles. A pair enters in the cycle after the lane beat that ends the wait of its on-time sample, a marker in the first free cycle after its beat, and a silence token by the due rule of the page. The model pairs the samples by the same wait, so an on-time sample is paired with zero when an on-time sample or an opening or abort marker of any slot of the lane comes before its partner. Each entry is processed when it reaches the head, 4 cycles later when it changes the active slot, and takes one more cycle for each cut, late give-up or ended burst. Decisions and ordered erase beats are ready 33 cycles after they are made and erase beats made at once 2 cycles after their marker, and the output sends a close, an erase made at once or the oldest ready beat, one a cycle. The demodulator sees only the beats of the slots that the lanes send, as in build S, so a skipped block restarts no silence count. As in build S, the model works on the lane beats in the order of their cycles and on a silence token in the cycle in which it enters, so a token that a beat of its slot cancels first has no effect.

The comparison was tried once against a deliberate fault in a copy of the model. With the integral gain of the loop halved (``nu + 2 e``), ``full_load`` reported 488 errors over its 600 records. A change of the Farrow rounding constant from 16,384 to 16,383 went unnoticed in the same run, because it alters an interpolated value only when ``5461 H1 + 16384`` is a multiple of 32,768.

Running the tests
^^^^^^^^^^^^^^^^^

.. code-block:: text

   BUILD_DIR=build JOBS=2 scripts/run_tests.sh top_a

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Check
   * - ``full_load``
     - 64 slots with random rate, modulation and length, ``N_TS`` of 2 and ``L_TS`` of 100, offsets uniform in ±4 symbols, residual frequency up to 1e-3 of the symbol rate, Es/N0 20 dB, 200,000 cycles
     - Every record bit exact, one record per planned burst, erasure and drop counters zero, at most 2 symbol errors in any burst and a symbol error rate of at most 1e-3
   * - ``preamble_ser``
     - As ``full_load`` with full-length bursts, ``L_TS`` of 200 and 600,000 cycles, QPSK at 9.6 dB and 8PSK at 15.0 dB
     - As ``full_load``, and the loss against theory at most 2.0 dB for DE-QPSK and 2.5 dB for DE-8PSK at every rate
   * - ``early_late``
     - Full-length bursts in every slot and time slot, 4 symbols late in even time slots and 4 early in odd ones, every gap 8 symbols
     - As ``full_load``, after a check that the plan holds gaps of exactly 8 symbols
   * - ``frequency_release``
     - Full-length bursts of two terminals in turn in every slot, terminal words near +15,000 and -15,000
     - As ``full_load``
   * - ``plan_rewrite``, ``rate_edge``, ``min_slot``, ``coef_error``, ``reset_traffic``, ``bad_input``, ``forced_off``
     - The build S tests of the same names with build A bursts and widened time slots, ``forced_off`` with ``N_TS`` of 3
     - As in build S
   * - ``plan_upset_corrected``, ``plan_upset_erasure``, ``plan_upset_stall``
     - The build S tests of the same names with widened time slots (see `Plan upsets`_)
     - As in build S

A clean burst may have 2 symbol errors because one wrong decision gives two wrong differential symbols. These limits are those of the earlier flat build A bench. Note that at 20 dB the theory of DE-8PSK gives about 1e-7, while the runs see an occasional 8PSK burst with one wrong decision (4 errors in 60,861 8PSK symbols in ``early_late``, all in bursts 4 symbols late).

Results
^^^^^^^

The runs below were made one by one with the bench binary, on the commit given. ``36c2b2c`` is this environment on the main branch before the word-release change of post, and ``ee81528`` the same after merging it. ``f2efd74`` adds the ``bad_input`` change that reads the record counters after the output has drained, and clock gates in post and soft that leave every output as it was.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Test
     - Commit
     - Result
   * - ``full_load``
     - ``ee81528``
     - 600 records, all bit exact, none missing of the 384 planned up to the horizon. 0 symbol errors in 43,391 symbols. Erasure and drop counters 0
   * - ``preamble_ser``
     - ``36c2b2c``
     - 704 records, all bit exact. DE-QPSK 710 errors in 87,660 symbols (8.1e-3) at 9.6 dB, loss 0.43 dB. DE-8PSK 828 errors in 56,220 symbols (1.47e-2) at 15.0 dB, loss 1.11 dB
   * - ``early_late``
     - ``ee81528``
     - 108 gaps of exactly 8 symbols in the plan. 832 records, all bit exact. 2 symbol errors in 121,888 symbols
   * - ``frequency_release``
     - ``ee81528``
     - 832 records, all bit exact. 3 symbol errors in 101,192 symbols
   * - ``reset_traffic``
     - ``36c2b2c``
     - Reset at edge 239,068, the ID read in the first cycle after it completed at edge 239,077. 858 records, all bit exact
   * - ``plan_rewrite``
     - ``ee81528``
     - Five commits, among them one a cycle before and two a cycle after the cutoff. 1,587 records, all bit exact, none missing
   * - ``coef_error``
     - ``ee81528``
     - Double-bit error in ``h[226]`` (row 29, codeword 3) during traffic, then repaired. 1,366 records, of which 1,226 compared bit for bit (the test does not compare records that overlap the error), 192 flagged with the coefficient error, 790 clean after the repair
   * - ``min_slot``
     - ``ee81528``
     - ``L_TS`` of 83 and full-length bursts in every slot and time slot, 8 symbols apart at rate codes 1 and 2. 576 records, all bit exact. 1 symbol error in 73,944 symbols
   * - ``bad_input``
     - ``f2efd74``
     - 10 empty slots, one saturated frame and ``m_soft_tready`` low for up to 168,960 cycles, then an empty plan until the output has drained. 1,920 records, all bit exact, with 297 no-signal and 219 saturation erasures, and ``SOFT_RECORDS`` equal to the 1,920 records received. 128 records dropped, equal to ``SOFT_DROPPED`` and to the planned bursts without a record

With the beat times of ``bmcd_pre_timing`` (commit ``773fee8``) every demodulator beat of build A has its input cycle in soft, and the soft model decides overflow and drops as in build S. These runs were repeated on the same seeds, and each compares every record it receives with none left uncompared and none of its beats without a time: ``full_load`` 594 records, ``bad_input`` 1,920 with 128 records dropped as the model gives (equal to ``SOFT_DROPPED``), ``coef_error`` 1,368 with 192 flagged and 792 clean after the repair, ``forced_off`` 937, ``silence`` 384, ``force_relock`` 1,630 and ``plan_upset_stall`` 1,088. The other ``top_a`` tests gave ``preamble_ser`` 704, ``plan_rewrite`` 1,575, ``rate_edge`` 980, ``min_slot`` 576, ``reset_traffic`` 990 (16 beats without a time, cut by the reset), ``frequency_release`` 832, ``early_late`` 832, ``plan_upset_corrected`` 1,372 and ``plan_upset_erasure`` 1,881, also with none left uncompared. All sixteen pass. They were run one by one with the bench binary, because the machine was loaded and ``scripts/run_tests.sh`` stopped the first three at its 1,200-second limit.

After the clock gates of ``bmcd_pre`` (commit ``bcc6703``), seven of these tests were run again on the same seeds in one call, ``PARALLEL=1 JOBS=2 TEST_ONLY="full_load bad_input forced_off reset_traffic preamble_ser early_late plan_upset_stall" scripts/run_tests.sh top_a``. All seven pass with the record counts of the runs above, and every record is compared.

.. list-table::
   :header-rows: 1

   * - Test
     - Records compared
     - Other results
     - Time
   * - ``preamble_ser``
     - 704
     - Loss 0.40 dB for DE-QPSK and 0.76 dB for DE-8PSK
     - 551 s
   * - ``full_load``
     - 594
     - 0 symbol errors in 33,125 symbols
     - 251 s
   * - ``reset_traffic``
     - 990
     - Reset at edge 301,987, and the ID read in the first cycle after it completed at edge 301,996
     - 645 s
   * - ``bad_input``
     - 1,920
     - 297 no-signal and 219 saturation erasures, 128 records dropped, equal to ``SOFT_DROPPED``
     - 435 s
   * - ``early_late``
     - 832
     - Least gap 8 symbols, 3 symbol errors in 112,112 symbols
     - 191 s
   * - ``forced_off``
     - 937
     - ``SOFT_DROPPED`` 0
     - 251 s
   * - ``plan_upset_stall``
     - 1,088
     - Stall of 53,120 cycles with 211 records queued behind it, none dropped
     - 336 s

With the demodulator models run in lane order, so that a silence token acts in the cycle in which it enters, ``top_a`` ``reset_traffic``, ``silence``, ``forced_off`` and ``force_relock`` were run again on their seeds with the bench binary. Each passes with every record compared and no beat without a time: ``reset_traffic`` 990 records with 62,765 demodulator beats timed and 12 that the reset stopped before they reached soft, ``silence`` 384 with 21,054, ``forced_off`` 937 with 67,083 and ``force_relock`` 1,630 with 78,773.

``top_a`` has no ``soft_overflow``. ``bad_input`` and ``plan_upset_stall`` are the build A runs in which the decoder holds ``m_soft_tready`` low. The other ``top_a`` tests were not rerun with the gates.

.. list-table:: Loss at every rate (``preamble_ser``)
   :header-rows: 1

   * - Modulation
     - Rate code
     - Symbols
     - Symbol error rate
     - Loss
     - Limit
   * - DE-QPSK
     - 0
     - 30,600
     - 8.0e-3
     - 0.43 dB
     - 2.0 dB
   * - DE-QPSK
     - 1
     - 37,485
     - 8.1e-3
     - 0.43 dB
     - 2.0 dB
   * - DE-QPSK
     - 2
     - 19,575
     - 8.3e-3
     - 0.45 dB
     - 2.0 dB
   * - DE-8PSK
     - 0
     - 14,280
     - 9.2e-3
     - 0.63 dB
     - 2.5 dB
   * - DE-8PSK
     - 1
     - 21,420
     - 1.11e-2
     - 0.81 dB
     - 2.5 dB
   * - DE-8PSK
     - 2
     - 20,520
     - 2.23e-2
     - 1.59 dB
     - 2.5 dB

Known issues
^^^^^^^^^^^^

On ``36c2b2c`` ``frequency_release`` failed: every record matched the model, but 113 bursts had 3 to 7 symbol errors in their last 4 to 8 data symbols (926 errors in 101,192 symbols), because post released the terminal's frequency word from the data length alone. The release after the 56 header symbols on the main branch removes them.

DE-8PSK at rate code 2 loses 1.59 dB, about 1 dB more than at rate code 0, with the same relative residual frequency. It is within its limit, and the cause has not been looked into.

The test ``rate_edge`` stopped in its first build A run because its plan without the guard kept the build S time slot, which holds no preamble burst at rate code 1. The time slot is now widened like the others, and the test passes (980 records, all compared with the model, on commit ``773fee8``). The soft records are scored, and the timing reports of build A are not yet compared with a model.

Formal
------

The proofs in ``dv/formal`` check with SymbiYosys the properties that simulation reaches least reliably: order and loss in the FIFOs, exclusive ownership of the monitor contexts, and the pairing of the plan bank swaps. Each proof wraps one RTL module, unchanged, in a harness whose inputs are all free. The harness holds reset in the first cycle, keeps the reference state in helper registers (an occupancy count, a tracked token, the owner of each context) and states every property as an immediate assertion of one expression, because ``read_slang`` takes no implication or sequence in a proof. Every proof runs in ``prove`` mode, so a pass is a k-induction proof for all time, and the depth is the induction length.

You run them with:

.. code-block:: text

   BUILD_DIR=build scripts/formal.sh

The script needs ``sby``, ``yosys``, ``yosys-smtbmc`` and ``bitwuzla``. It runs every ``.sby`` file and every task in it, prints one line per proof with its mode, depth, result and time, and exits non-zero when any proof fails, errors or stays undecided. The proof folders are kept in ``$BUILD_DIR/formal``. The six proofs take about 15 s together.

Proofs
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 20 40 28

   * - Proof
     - Module and size
     - Property
     - Concurrent SVA in simulation
   * - ``fifo_depth3``, ``fifo_depth4``
     - ``bmcd_fifo``, 4-bit entries, depth 3 and 4
     - One token chosen by the solver leaves at its position in push order with its data, once. Occupancy never passes the depth, ``count``, ``empty`` and ``full`` agree with the accepted pushes and pops.
     - ``formal_out_fifo_order`` and ``formal_out_fifo_room`` in ``bmcd_soft_checker``, on the output FIFO of ``bmcd_soft_out``
   * - ``fifo2``
     - ``bmcd_fifo2``, 4-bit entries, depth 4
     - As above with a token from either lane, lane 0 ahead of lane 1 in one cycle. The harness assumes that ``overrun`` stays low, which callers must ensure.
     - ``formal_miss_queue_order``, ``formal_miss_queue_count`` and ``formal_miss_queue_room`` in ``bmcd_tmon_checker``, on the miss queue
   * - ``tmon_owner``
     - ``bmcd_tmon``, whole, eight contexts
     - No marker is given a busy context, the two lanes never get one context, a marker gets at most one context, a result frees only a busy context and only one, and ``busy`` equals the set of contexts loaded and not yet freed. The miss queue never overruns, so the ``fifo2`` assumption holds there.
     - The context assertions of ``bmcd_tmon_checker`` and ``formal_context_owner``, ``formal_miss_queue_room``
   * - ``plan_swap``
     - ``bmcd_plan``, whole
     - The issue bank changes only in the cycle after a cutoff and the shadow bank only in the cycle after a frame start. The two banks are equal exactly while a taken commit waits for its frame start, so every take is followed by one swap and no second take comes before it.
     - The bank assertions of ``bmcd_plan_checker`` and ``formal_bank_pairing``
   * - ``soft_out``
     - ``bmcd_soft_out``, whole
     - A beat offered while ``m_soft_tready`` is low stays valid with the same ``tdata`` and ``tlast``. No beat is pushed into a full output FIFO, so none is lost, and no beat is offered in reset.
     - ``soft output changed while stalled`` and ``formal_out_fifo_room`` in ``bmcd_soft_checker``

The checker properties run in every bench that compiles the checker: ``bmcd_tmon_checker`` in ``unit/tmon``, ``smoke/tmon``, ``smoke/top``, ``top_s`` and ``top_a``, ``bmcd_soft_checker`` in ``smoke/soft``, ``smoke/top``, ``top_s`` and ``top_a``, ``bmcd_rpt_checker`` in ``smoke/rpt``, ``smoke/top``, ``top_s`` and ``top_a``, and ``bmcd_plan_checker`` in ``smoke/plan``, ``smoke/plan/build_a``, ``smoke/top``, ``top_s`` and ``top_a``.

The proofs of ``bmcd_plan`` and ``bmcd_soft_out`` replace the RAM wrappers with stand-ins whose read data is free (``bmcd_ram_1r1w_free.sv``, ``bmcd_ram_sp_free.sv``), so the properties hold for any memory contents. All other logic, the CORDIC and correlators of ``bmcd_tmon`` included, is the RTL. The proofs of ``bmcd_tmon`` and ``bmcd_soft_out`` read a stand-in for ``bmcd_clock_gate`` that passes the clock through (``bmcd_clock_gate_pass.sv``), because the prover takes one clock. They therefore cover the logic with every gate open, and the simulations cover the gating. Each script maps small arrays to flops with ``memory_map``, because induction over arrays kept as solver arrays did not finish in ten minutes. The harnesses of ``bmcd_fifo``, ``bmcd_fifo2``, ``bmcd_tmon`` and ``bmcd_soft_out`` also assert internal invariants (pointer distance against occupancy, the tracked token in its entry, one result in flight per scheduled context), which the induction needs and which are proved with the rest.

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Proof
     - Mode
     - Depth
     - Result
     - Time
   * - ``fifo_depth3``
     - prove
     - 8
     - pass
     - 1 s
   * - ``fifo_depth4``
     - prove
     - 8
     - pass
     - 1 s
   * - ``fifo2``
     - prove
     - 8
     - pass
     - 1 s
   * - ``plan_swap``
     - prove
     - 6
     - pass
     - 4 s
   * - ``soft_out``
     - prove
     - 8
     - pass
     - 1 s
   * - ``tmon_owner``
     - prove
     - 6
     - pass
     - 4 s

Each proof was checked against a one-line fault in a copy of the RTL outside the repository. In ``prove`` mode every fault makes the proof fail or stay undecided, which fails the script. Where the base case at the proof depth cannot reach the fault, a ``bmc`` run of the faulty copy gives the counterexample at the step shown.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Proof
     - Fault
     - Outcome
   * - ``fifo_depth3``, ``fifo_depth4``
     - ``do_pop = pop & ~empty`` becomes ``do_pop = pop`` in ``bmcd_fifo``
     - Fails at step 3, occupancy and ``empty``
   * - ``fifo_depth3``, ``fifo_depth4``
     - The push writes ``entry_reg[read_pointer_reg]`` in ``bmcd_fifo``
     - Fails at step 4, tracked token overwritten
   * - ``fifo2``
     - Lane 1 writes ``entry_reg[write_pointer_reg]`` when both lanes push, in ``bmcd_fifo2``
     - Fails at step 3, tracked token overwritten
   * - ``tmon_owner``
     - ``pick1 = lowest(free)`` in ``bmcd_tmon``, so lane 1 can take the context of lane 0
     - Fails at step 3, one context for both lanes
   * - ``tmon_owner``
     - A freed context keeps ``busy_reg`` set, in ``bmcd_tmon_context``
     - Undecided in ``prove``, ``bmc`` fails at step 27 (``busy`` against the owners)
   * - ``plan_swap``
     - ``take`` without ``cutoff`` in ``bmcd_plan``
     - Undecided in ``prove``, ``bmc`` fails at step 76 (issue bank changed outside a cutoff)
   * - ``soft_out``
     - The output FIFO pops without ``m_soft_tready`` in ``bmcd_soft_out``
     - Undecided in ``prove``, ``bmc`` fails at step 9 (stalled beat changed)
   * - ``soft_out``
     - ``drain_wanted`` without the ``out_pending`` limit in ``bmcd_soft_out``
     - Undecided in ``prove``, ``bmc`` fails at step 16 (more than 8 beats pending for the output FIFO)

Limits
^^^^^^

The ``fifo2`` proof assumes that ``overrun`` stays low. ``tmon_owner`` proves this for the miss queue, while the staging and write queues of ``bmcd_soft_out`` depend on the space accounting in ``bmcd_soft`` and are checked only in simulation. The RAM stand-ins leave the record queue of ``bmcd_soft_out`` unproved, since its space is reserved in ``bmcd_soft``. The FIFO proofs run at depths 3 and 4, while the design uses depths of 4 to 16. Depths 8 and 16 are not proved.

Coverage
--------

``make coverage`` builds every bench of ``make test`` with Verilator line and user coverage, runs all of its tests, and merges the data of every passing test not named ``known_`` with ``verilator_coverage``. When you ask for ``make test coverage`` in one call, as CI does, the test target builds and runs the instrumented benches itself and gives the test verdicts, and the coverage target only merges their data, so every bench is built and run once. ``make test`` alone builds without coverage. Only files under ``rtl/`` are counted. The testbench is not instrumented (``dv/coverage/coverage.vlt``), and the cover points below are bound into ``bmcd_top`` in every bench that builds the whole block. You can also run the script on its own:

.. code-block:: text

   BUILD_DIR=build PARALLEL=4 JOBS=2 scripts/coverage.sh unit/in smoke/top top_s

Counting
^^^^^^^^

Points are summed over instances, parameter sets and benches, so a source line counts once. A line of ``rtl/`` is coverable when a Verilator line or branch point lists it among its statements, and it is covered when one of those points was hit in any run. The branch figure counts every arm of an ``if`` and of a ``?:`` (with the implicit ``else``) and every ``case`` item, including ``default``. Constant tables written as ``case`` statements therefore count each entry as a branch.

The target is 90% for each figure over the whole RTL. A figure below it prints ``COVERAGE TARGET MISSED`` and the script still exits 0, because a missed target is listed in the known issues and does not block a landing. The script exits non-zero when a build or a run fails, when an exclusion line is malformed, when no figure can be computed, or when a cover point is missed, as described under Cover points below. An exclusion that matches no point prints a warning, which usually means that the RTL has moved under it.

.. list-table::
   :header-rows: 1

   * - Output under ``$BUILD_DIR/coverage``
     - Contents
   * - ``merged.dat``
     - Merged coverage data of all runs
   * - ``annotated/``
     - Annotated sources, every point shown, uncovered lines marked ``%000000``
   * - ``uncovered.txt``
     - Runs of uncovered lines, largest first
   * - ``<bench>/<test>.log``, ``runs.tsv``
     - Log of each run and the list of runs

Exclusions
^^^^^^^^^^

``dv/coverage/exclusions.txt`` holds one exclusion a line: a file (a glob is allowed), a line, a range or ``all``, and the reason. Only unreachable code and simulation-only constructs are excluded.

.. list-table::
   :header-rows: 1

   * - File and lines
     - Reason
   * - ``rtl/macros/*``
     - Simulation models of the fakeram and fakeregfile macros. The layout places the macros themselves.
   * - ``bmcd_clock_gate.v`` 27 to 34
     - Latch model of the integrated clock-gate cell, replaced by the ASAP7 cell in synthesis
   * - ``bmcd_ram_macros.vh``, ``bmcd_secded.vh``, ``bmcd_filter_tables.vh``
     - Constant functions (macro tiling, SECDED matrix, filter coefficients) evaluated only at elaboration
   * - ``bmcd_post_intake.v`` 54 to 81, ``bmcd_post_adder_tree.v`` 15 to 26, ``bmcd_post_fir.v`` 41 to 52
     - Constant functions evaluated only at elaboration

Cover points
^^^^^^^^^^^^

``dv/coverage/bmcd_cover_points.sv`` binds one ``cover property`` per test plan item that can be seen at the top level's own signals. The phase estimate at the ambiguity boundary lies inside the demodulator and has no cover point. The power test has none either, because it runs on the netlist.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test plan item
   * - ``full_load_all_slots_enabled``, ``record_delivered``
     - Fully loaded synchronized beam, one record per planned burst
   * - ``sync_burst_measured``, ``timing_report_delivered``
     - Timing measurement
   * - ``acquisition_inside_window``, ``acquisition_outside_window``
     - Acquisition window
   * - ``commit_in_consecutive_frames``, ``plan_swap_at_frame_start``, ``commit_rejected``
     - Plan changed every frame, plan swaps only at frame start, checker rules
   * - ``saturation_erasure``, ``no_signal_erasure``
     - Saturated input, empty carriers
   * - ``overflow_erasure``, ``soft_record_dropped``, ``report_dropped``
     - Decoder and formatter stall
   * - ``sync_burst_missed_no_signal``, ``sync_burst_missed_no_monitor``
     - Every synchronization burst measured or reported missed
   * - ``rate_change_across_frame_edge``
     - Rate change in a slot across a frame edge (last time slot to time slot 0)
   * - ``burst_ends_on_last_symbol``
     - Data burst that fills the last time slot of the frame
   * - ``acquisition_with_monitors_busy``
     - All eight monitors busy when an acquisition burst arrives
   * - ``coefficient_error_in_flight``
     - Coefficient double-bit error during traffic
   * - ``reset_in_traffic``, ``access_after_reset``, ``beam_and_strobe_after_reset``
     - Reset in mid-traffic and the first cycle after it
   * - ``strobe_early``, ``strobe_late``, ``strobe_missing``, ``relock_erasure``
     - Early, late and missing strobe
   * - ``plan_error_on_issue``, ``plan_error_erasure``
     - Plan double-bit error on issue

No legal plan reaches ``acquisition_with_monitors_busy`` or ``sync_burst_missed_no_monitor`` at the top level (see `Monitor and report model`_), so both are covered at monitor level by ``unit/tmon`` ``contexts``. ``dv/coverage/unit_level.txt`` lists them, one a line, with that bench, that test and the reason. The script prints one ``COVER`` line per point:

.. list-table::
   :header-rows: 1

   * - Line
     - Point
   * - ``COVER hit``
     - Hit in any run, with its count
   * - ``COVER unit``
     - Not hit, listed in ``unit_level.txt``, and its unit test passed in the same coverage run. The line carries the bench, the test and the reason
   * - ``COVER missed``
     - Not hit and not listed, or listed while its unit test did not pass in this run, or listed but absent from the data

Any ``COVER missed`` line makes the script print ``COVERAGE FAILED`` with the missed names and exit non-zero, so ``make coverage`` fails. ``MEASURE cover_points_hit`` gives the points hit out of all points, and ``MEASURE cover_points_unit_level`` the points counted at unit level. When no bench that builds the whole block ran, the data holds no cover point and the script says so without counting them.

Results
^^^^^^^

One ``.ci/run`` with ``make test coverage`` sharing one instrumented run of 236 tests in 26 benches took 27 minutes on 8 cores, builds included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - common
     - 579
     - 99.5%
     - 397
     - 99.7%
   * - csr
     - 456
     - 96.1%
     - 256
     - 94.9%
   * - fft
     - 223
     - 97.8%
     - 70
     - 98.6%
   * - in
     - 195
     - 99.0%
     - 52
     - 100.0%
   * - pfb
     - 132
     - 100.0%
     - 52
     - 100.0%
   * - plan
     - 522
     - 100.0%
     - 194
     - 99.0%
   * - post
     - 1,206
     - 99.9%
     - 760
     - 99.9%
   * - pre
     - 575
     - 98.3%
     - 236
     - 98.7%
   * - rpt
     - 209
     - 99.5%
     - 91
     - 95.6%
   * - soft
     - 410
     - 100.0%
     - 130
     - 100.0%
   * - tmon
     - 350
     - 99.7%
     - 138
     - 98.6%
   * - vv
     - 1,225
     - 99.8%
     - 452
     - 99.8%
   * - All RTL
     - 6,082
     - 99.3%
     - 2,828
     - 99.0%

The largest uncovered blocks are register reads and writes in ``bmcd_csr_regs_read`` and ``bmcd_csr``, the saturation of the phase-loop frequency in ``bmcd_pre_back``, the flush of a held marker in ``bmcd_pre_lane``, the ``default`` entries of the twiddle and power tables, and the saturation of ``bmcd_counter``. ``make coverage`` prints the full list as ``UNCOVERED`` lines.

In that run 26 of the 30 cover points were hit, and ``descriptor_replaced`` in the post checker as well. The script did not yet fail on missed points then. ``plan_error_on_issue`` and ``plan_error_erasure`` were missed because no test could put an uncorrectable entry into the active bank before the upset injection existed. ``acquisition_with_monitors_busy`` and ``sync_burst_missed_no_monitor`` need nine monitor windows at once, which the checker refuses and a re-lock clears, and the script now counts them at unit level as described above.

The plan upset tests were then run in a coverage build of ``top_s`` on their own, together with ``unit/tmon`` ``contexts`` (``COVERAGE=1 TEST_ONLY="plan_upset_corrected plan_upset_erasure plan_upset_stall contexts" scripts/run_tests.sh unit/tmon top_s``). ``plan_error_on_issue`` was hit 14 times in ``plan_upset_erasure`` and 96 times in ``plan_upset_stall``, and ``plan_error_erasure`` once in each. ``scripts/coverage.sh`` on that data (``COVERAGE_RUN=0``) printed ``COVER unit`` with the reason for ``acquisition_with_monitors_busy`` and ``sync_burst_missed_no_monitor``, and failed, as it must, on the 19 points that only the other tests reach. ``make coverage`` has not been run since.
Mutants
-------

``make mutants`` runs ``scripts/mutants.py run`` over the units listed in ``dv/mutants/enabled.txt``. Each row of ``dv/mutants/mutants.tsv`` holds a one-line fault as old and new text and the test that should catch it. The script applies the fault to a copy of the tree and runs that test, and the row is killed when the test fails after a clean build. A build error or a wall-clock time-out is never a kill. The builds of all rows share one compiler cache in ``BUILD_DIR/ccache``, so each row verilates its own copy and compiles only the C++ files that its change reaches. The eqy proofs start first, then the whole-block rows, then one row of each bench in turn. You can also run the rows of some units or single rows:

.. code-block:: text

   python3 scripts/mutants.py run pre
   python3 scripts/mutants.py run 2 12 48

Row 79 was added by hand rather than drawn. It cuts the erasure queue of each post lane (``ERASE_DEPTH`` in ``bmcd_post_output``) from 33 to 32 entries and is run against ``unit/post`` ``erasure_queue_depth``, the only test that fills the queue. ``scripts/mutants.py run 79`` reports it killed. In a copy with the fault, the assertion ``erase_queue_lane0`` of the post checker stops the run when the 33rd entry meets a full queue. With that stop lifted (``+verilator+error+limit+100``) the test fails on its own checks as well: the plan-error erasure of slot 31 never leaves, 84 of 85 erasures are seen, and the queue peaks at 32.

Equivalence proofs
^^^^^^^^^^^^^^^^^^

A row with a configuration ``dv/mutants/eqy/ID.eqy`` is proved equivalent by eqy instead of being run. The original file is the gold design and the mutated copy, which the configuration names ``MUTATED``, is the gate design. eqy matches nets of the same name, cuts both designs into partitions at the matched nets and proves that every matched net is equal in the two designs, with each partition's inputs assumed equal. Every configuration uses the ``sby`` strategy (``smtbmc bitwuzla``, depth 5), so each partition gets a base case and a k-induction step in SymbiYosys. A net that is unknown in the gold design, such as a register before reset or a RAM word never written, may take any value in the gate design.

Do not use the ``sat`` strategy. With the installed Yosys it calls ``sat -tempinduct -set-init-undef -set-def-formal``, which requires the initial value of every register to be both defined and undefined. Its base case then has no solution, so any partition that contains a register passes. A register that loads ``a`` in one design and ``~a`` in the other is reported equivalent, and so was a variant of ``bmcd_pre_context`` whose ``ram_write_reg`` followed ``read_issue`` instead of ``write_back``.

Control changes
^^^^^^^^^^^^^^^

Before each proof the script plants a control change in another copy of the same file and runs the same configuration on it. The controls are listed in ``dv/mutants/eqy/controls.tsv`` as row, line, old text and new text. Each one changes behaviour on the mutant's line or at a neighbouring register. The control must end with at least one partition reported not equivalent. If it is proved equivalent, or eqy stops without a verdict, the row fails as ``control equivalent`` or ``control undecided``, because the configuration cannot see a real change at that place. When the control fails, the script proves the mutant, and the row counts as equivalent when eqy proves every partition. A row with a configuration and no control fails as ``control missing``. ``scripts/mutants.py follow`` moves the control lines along with the mutant lines.

A control shows that the proof sees a change at its place, but it cannot make a faulty strategy sound. With the ``sat`` strategy, the control of row 48 stayed undecided. The controls of rows 2 and 12 change partitions without registers, which that strategy checks correctly, so both controls failed with the earlier configurations, and row 2 was still proved. The script therefore refuses a configuration with ``use sat``, and the row fails as ``control refused``.

RAMs and clock gates
^^^^^^^^^^^^^^^^^^^^

Rows 2 and 12 read the RAM wrappers as blackboxes with ``read_verilog -lib``. eqy compares every input of a blackbox as a partition output and feeds its outputs to both designs alike. A wrapper cannot be made a blackbox with ``setattr -mod -set blackbox 1`` after ``hierarchy``, because ``hierarchy`` has already made a copy for the instance's parameters, and that copy keeps its contents.

Row 48 depends on what the RAM does with ``write`` while ``enable`` is low, so its configuration reads ``dv/formal/bmcd_ram_sp_sync.v`` in place of ``bmcd_ram_sp``. The model keeps the wrapper's read, write-through and output register, and it loads each word and the read register through a clock enable instead of a gated clock. The configuration leaves ``ram_enable_reg`` and ``ram_write_reg`` unmatched, so one partition holds both flops and each word or read register that they control.

The prover has one clock and loads every register at every step. A clock gate in the unit's own RTL (such as the beat pipeline of ``bmcd_post_issue``) therefore stays in the proof, and its gated clock is a matched net that is proved equal like any other.

Results
^^^^^^^

The table gives the rows proved by eqy, run with ``scripts/mutants.py run 48`` and ``run 2 12``. Rows 2 and 12 take a part-select wider than the target, and the extra bits are cut off by the assignment to ``out_i`` and by the ``unit`` argument of ``not_before``, so the mutated netlist selects the same bits. In row 48, ``ram_write_reg`` differs from reset until the first clock edge of the context sequencer, and ``ram_enable_reg`` is low until then. Both designs of row 48 read the pass-through clock gate of ``dv/formal``, so that edge comes one cycle after reset in the proof, and the proof covers the sequencer without its clock gate.

.. list-table::
   :header-rows: 1
   :widths: 8 28 28 12 12

   * - Row
     - Mutant
     - Control
     - Control result
     - Proof result
   * - 2
     - ``bmcd_in`` line 286, ``OUT_MIN[BMCD_IN_W-1:0]`` becomes ``OUT_MIN[BMCD_IN_W+1:0]``
     - Same line, ``OUT_MIN[BMCD_IN_W:1]``
     - not equivalent
     - equivalent
   * - 12
     - ``bmcd_post_issue`` line 388, ``boundary_tick[BMCD_TICK_W-1:3]`` becomes ``boundary_tick[BMCD_TICK_W+1:3]``
     - Same line, ``boundary_tick[BMCD_TICK_W-2:2]``
     - not equivalent
     - equivalent
   * - 48
     - ``bmcd_pre_context`` line 69, ``ram_write_reg`` resets to ``1'b1``
     - Line 72, ``ram_write_reg <= read_issue``
     - not equivalent
     - equivalent

Row 48 took about 3 minutes. Rows 2 and 12 took 17.5 minutes together, run side by side on the shared machine, because each has more than 500 partitions and eqy runs every partition of the control as well. The other rows and ``make mutants`` as a whole were not run with this script.

Rows 57 to 62 cover the clock gates of ``bmcd_csr`` and the rule that only issue reads drive ``issue_error``. Each of rows 57 to 61 takes one term out of a gate's enable, so that the gate closes in a cycle in which its flops still have to change (the last cycle of a coefficient access or of an APB transfer, the decode stage of a table read, a counter clear or the end of a clear pulse). Row 62 lets every decoded read of a plan bank drive ``issue_error`` again. ``scripts/mutants.py run 57 58 59 60 61 62`` killed all six in ``smoke/csr``.

Row 90, added by hand, does the same for ``check_error``. It lets every decoded read of the shadow bank drive the flag again, scrubber and APB reads included. ``scripts/mutants.py run 90`` reports it killed in ``smoke/csr`` ``check_error_scrub``.

Rows 91 and 92, added by hand, break the two losses at a full queue. Row 91 leaves a beat out of ``stat_lost`` of ``bmcd_rpt`` when the head of the full input queue is taken in the beat's cycle, which is how the count would go if the take were judged before the room. It runs against ``smoke/rpt`` ``input_queue_full_take``, because ``input_queue_full`` never takes the head in the cycle of a lost beat. Row 92 lets a miss of lane 1 into the miss queue of ``bmcd_tmon`` when the queue has room only for the lane 0 miss of the same cycle, and runs against ``unit/tmon`` ``miss_queue_full``. ``scripts/mutants.py run 91`` and ``run 92`` report both killed. In a copy with row 91, the checker stops ``input_queue_full_take`` in the cycle after the first take with ``stat_lost`` at 12 against 13 lost beats, and with the stop lifted the count ends at 14 against 17. In a copy with row 92, the checker stops ``miss_queue_full`` on a miss queue overrun with 63 queued, and with the stop lifted the test also fails on ``stat_lost`` against the model and on a beat the model does not make.

The whole other reading of the report input queue was run once on a copy of the RTL, in which the queue takes a beat while its head is taken (``do_push`` of ``bmcd_fifo`` set to ``push & (~full | pop)``) and ``stat_lost`` skips that beat as in row 91. ``input_queue_full`` passed there. ``input_queue_full_take`` failed, first on the checker in cycle 20485, the cycle after the take. With the stop lifted, the block kept terminals 3100, 3103 and 3106 where the model keeps 3101, 3104 and 3107, so three records differed, and ``stat_lost`` reached 13 in cycle 20486 instead of 20485.

Row 94 was drawn with ``scripts/mutants.py draw tmon 1 control top_s timing_sweep_rate0 rtl/tmon/bmcd_tmon.v:436-436``, on the line that selects the result beats counted in ``stat_measured``. The fault makes the counter take the results with a cause instead, and ``top_s`` ``timing_sweep_rate0`` catches it because every one of its 40 bursts is measured. ``MUTANT_JOBS=1 python3 scripts/mutants.py run 94`` reports it killed. The operator list has no fault that moves a count by one cycle, so no row covers that case.

Rows 81 to 89 cover the clock gates of ``bmcd_pre``, one row for each gate or generated array of gates. Each row closes its gate in a cycle in which the flops behind it still have to change, either by taking one term out of the enable or by ending a count one cycle early. ``MUTANT_JOBS=1 python3 scripts/mutants.py run 81 82 83 84 85 86 87 88 89`` reports all nine killed.

.. list-table::
   :header-rows: 1

   * - Row
     - Gate
     - Fault
     - Test
     - Result
   * - 81
     - Statistics counters
     - The starts of lane 1 leave the enable
     - ``smoke/pre`` ``relock``
     - killed
   * - 82
     - Lane input register, pairing and silence timers
     - The cycle after a beat leaves the enable
     - ``smoke/pre`` ``spaced``
     - killed
   * - 83
     - Pair queue
     - Pops leave the enable
     - ``smoke/pre`` ``quiet``
     - killed
   * - 84
     - Context sequencer
     - The load cycles leave the enable
     - ``smoke/pre`` ``quiet``
     - killed
   * - 85
     - Active context and search sums (array of two)
     - The first pair of a search leaves the search sums enable
     - ``smoke/pre`` ``quiet``
     - killed
   * - 86
     - Angle unit
     - The job count is one cycle short
     - ``smoke/pre`` ``quiet``
     - killed
   * - 87
     - Interpolator stages (array of five)
     - The last stage closes one cycle early
     - ``smoke/pre`` ``quiet``
     - killed
   * - 88
     - Polar CORDIC and the phase-loop stages (array of nine)
     - The polar CORDIC count is one cycle short
     - ``smoke/pre`` ``quiet``
     - killed
   * - 89
     - Output queues and beat fields
     - The close beat leaves the enable
     - ``smoke/pre`` ``quiet``
     - killed

Row 82 needs a run of its own. In ``quiet`` every on-time sample of a slot is followed at once by the next sample, so the intake clock runs in the cycle after each beat anyway, and a copy with the fault passes ``quiet`` and ``relock``. ``spaced`` leaves a free cycle after every beat, and the same copy fails it with no burst started (``stat_bursts`` 0, 39 bursts given up and 39 erased, the first expected opening beat missing).

Rows 85 and 88 each fault one gate of a generated array, so the gate of the active context and the eight phase-loop stage gates after the polar CORDIC have no row of their own. Their enables are checked only by the bit-exact beat comparison of ``smoke/pre`` and ``top_a``.

Row 93, added by hand, takes the flush block out of the rule that ends a post slot's flush debt, so that only a block that takes a pending descriptor ends it. ``smoke/post`` ``forced_expire_relock`` keeps slot 1 forced off with every other slot idle and pulses ``frame_relock`` in the cycle in which the slot's first expiry enters the erasure queue. It then checks that both descriptors of the slot leave as expiry markers in the cycle that the expiry rules give, eight cycles after the first bin pair of the unit after the one holding the start. The bench has no post model with expiry cycles, so these cycles are written into the test from the slot processing description (section Expiry). The post checker assertion ``owed_while_marked`` also fails a run in which a slot owes a flush after its flush mark has gone. ``scripts/mutants.py run 93`` reports the row killed. The same test run on the RTL before the fix stops at that assertion after the flush block of slot 1, and with the assertion left out it fails because the second descriptor never expires.

Rows 101 and 102 were added by hand. Row 101 lets an entry fault judged in the same cycle as a slot's frame-edge fault take the location again, and runs against ``smoke/plan`` ``reject_entry_edge``. Row 102 lets the frame count of the open period of ``bmcd_rpt`` wrap past 255, and runs against ``smoke/rpt`` ``long_run_on``. ``MUTANT_JOBS=1 python3 scripts/mutants.py run 101`` and ``run 102`` report both killed.
