Design review
=============

The architecture was reviewed before design work by working concrete cases through it: ordinary traffic, limits, errors, mode changes, resets in mid-operation, and a recomputation of the budgets. A second review later worked further cases through the plan. Each row gives the failing case, its severity, the fix now in the design or the specification, and the test or run that covers it. "Not yet written" or "not yet tested" means part of the covering test does not exist yet, and the row is open in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Time slot 0 of frame f+1 is issued during the last time slot of frame f. A commit late in frame f ran time slot 0 from the old bank and the rest from the new one, so one burst had no record and another was labelled with the wrong frame.
     - high
     - The commit is decided at the cutoff, when issue of frame f+1 begins. Plan reads the new bank from then on, the shadow is locked from the cutoff to frame start, and software sees the swap at frame start.
     - ``smoke/plan`` ``cutoff_commits`` (requests one cycle before, in and one cycle after the cutoff cycle take effect from the frame that the cutoff rule gives, every descriptor against its own frame's plan), ``top_s`` ``plan_rewrite`` (commits at a random point, one cycle before, in and one cycle after the cutoff cycle and while the check runs at the cutoff, with a different burst in every slot's time slot 0, every record against the model)
   * - 2
     - The tags ignored the filter delays. A perfectly timed terminal was sampled 8.5 cycles off centre at 4.096 Msymbol/s, and 2.048 Msymbol/s samples a quarter symbol off.
     - high
     - Each rate's chain delay is a whole number of ticks plus a common -0.5 cycle. Post subtracts the whole ticks, each halfband keeps the phase set by its delay, and the tick point puts the symbol epoch half a cycle before the frame grid.
     - ``top_stim`` ``grid_1``, ``grid_2`` (terminal model through the channelizer model, timing within 0.0002 symbol at every rate), ``unit/post`` ``rate0_full`` to ``rate2_full`` (corrected tags and on-time flags against the model), ``smoke/top`` ``lane0`` and ``lane1`` (zero-offset synchronization burst within 1% of a symbol through the RTL), ``top_s`` ``timing_sweep_rate0`` to ``timing_sweep_rate2`` (single-burst timing RMS at most 1% at each rate, which an epoch error of 8.5 cycles would exceed), ``top_s`` ``slot_zero_rate0`` to ``slot_zero_rate2`` and ``ser_1e2`` (loss against theory at each rate and modulation)
   * - 3
     - A slot changing rate switched at the new burst's first tick, so the old burst never closed and the new one was filtered over the old rate's history.
     - high
     - The old rate is held until the old burst's last output and decision, the new rate's filters fill first, and the checker rejects plans without the stated guard, across the frame edge too.
     - ``unit/post`` ``rate_guard``, ``rate_no_guard``, ``smoke/plan`` ``smoke`` and ``self_edge_guard``, ``top_s`` ``rate_edge`` (commit without the guard rejected, guarded change bit exact), ``checker_rules`` (rate change against the active plan's last burst rejected) and ``rate_wrap`` (13 slots change rate at every frame edge, every record bit exact), ``top_a`` ``rate_edge``
   * - 4
     - A datapath soft reset in mid-traffic dropped descriptors, records and monitor contexts while the plan stayed in force.
     - high
     - There is no soft reset. The one reset also clears the plan.
     - ``top_s`` and ``top_a`` ``reset_traffic`` (reset at a random cycle of a loaded frame, an APB read completing in the first cycle after it, no record for the cleared plan, the next committed plan bit exact), ``smoke/plan`` ``reset_events`` and ``reset_active_plan``, and the mid-traffic resets of ``unit/in`` ``reset_1`` and ``reset_2``, ``unit/pfb`` ``reset_1`` and ``reset_2``, ``unit/fft`` ``reset_1``, ``reset_2`` and ``reset_tail_1`` to ``reset_tail_3``, ``unit/post`` ``reset``, ``unit/tmon`` ``reset``, ``smoke/soft`` ``reset``, ``smoke/pfb`` ``mid_reset`` and ``smoke/fft`` ``reset_mid``. The ``bmcd_vv``, ``bmcd_pre`` and ``bmcd_rpt`` benches have no mid-traffic reset, and those units are reset in traffic only at the top level
   * - 5
     - rpt summed raw fractions that wrap, so a terminal near the wrap was reported far from its true offset.
     - high
     - Each correction period keeps its first reading and accumulates wrapped differences from it.
     - ``smoke/rpt`` ``wrap`` (six terminals near +0.5 symbol with readings on both sides of the wrap, every report against the accumulator model and within the spread of its readings), ``top_s`` ``timing_wrap`` (reports of three bursts of terminals within 0.007 symbol of the wrap, every report against the report model and an RMS error of at most 1%, where plain means of the same readings give 29.9%). ``unit/tmon`` ``sweep_rate0`` to ``sweep_rate2`` measure single bursts across the wrap but do not reach ``bmcd_rpt``, and the ``top_s`` timing sweeps report one burst per period, which a raw sum would leave unchanged
   * - 6
     - The monitor check counted each bank alone. Acquisition windows spilling from the old plan's last time slot plus eight synchronization bursts in the new plan's time slot 0 passed, and all eight were missed.
     - high
     - Spill and reach-back are added across the frame edge at the cutoff, and tmon still reports a burst missed when no context is free.
     - ``smoke/plan`` ``reset_active_plan`` (five synchronization bursts in time slot 0 after four spilling windows of the active plan rejected, four accepted), ``smoke`` (cross-edge overload against the model), ``self_edge_monitor`` and ``monitor_count``, ``top_s`` ``checker_rules`` (eight acquisition windows spilling from the active plan, then eight synchronization bursts in the new time slot 0 rejected), ``top_s`` ``monitor_count`` (nine windows rejected and eight accepted at ``N_TS`` 1, 2 and 3, every report bit exact), ``unit/tmon`` ``contexts`` (ninth burst missed with cause no monitor). At the top level the missed case cannot be reached with a legal plan, because the checker keeps the windows of neighbouring time slots to eight and a re-lock closes every context, so the missed report is tested at the monitor level only
   * - 7
     - Descriptors for time slot t+1 could overwrite t's before post took it, and an acquisition burst 6 symbols early arrived before its monitor context existed.
     - high
     - Plan issues at a fixed offset after post has taken the current descriptor, post opens bursts 8 symbols ahead, and the minimum time-slot length is derived and enforced.
     - ``unit/post`` ``min_time_slot_rate01``, ``min_time_slot_rate2`` and ``late_issue``, ``top_s`` ``min_slot`` (full-length bursts back to back in every slot at ``L_TS`` 19), ``top_s`` ``acquisition`` (bursts 8 symbols early and late through the whole block in the right whole symbol), ``unit/tmon`` ``acquisition``
   * - 8
     - With every slot's burst ending in one block, vv owed 1,280 decisions in 320 cycles.
     - high
     - vv decides at a fixed lag of L symbols across burst boundaries, so its output rate equals its input rate.
     - ``top_s`` ``min_slot`` (full-length bursts in every slot and time slot at ``L_TS`` 19, so every slot ends a burst at the end of every time slot, the frame's last symbol included, every record bit exact against the model), ``top_s`` ``soft_margin``, ``smoke/soft`` ``full_load`` (every slot ending a 256-symbol 8PSK burst in one block), ``smoke/vv`` ``half0``, ``half8`` and ``half16_noisy`` (beats at the fixed lag against the model)
   * - 9
     - One accumulator per terminal served both the closing and the opening correction period.
     - high
     - Two accumulator banks alternate by period, chosen by the burst's own frame.
     - ``smoke/rpt`` ``periods``, ``period_two`` and ``period_three`` (beats of each period's last frame, misses among them, sent in the first frame of the next, every report against the accumulator model), ``top_s`` ``period_edge`` (four terminals measured in the last time slot of every one-frame period and missed in time slot 0 of the next, each measurement reaching ``bmcd_rpt`` after the next period opens and each miss before the drain of the period before ends, every report with one measured and one missed burst), and every ``top_s`` run with monitor bursts, whose reports are compared with the report model period by period
   * - 10
     - The LLR buffer needed 2.6 accesses per cycle from one-port macros.
     - high
     - LLRs are packed to whole words per slot, and the buffer is banked with a short write queue.
     - ``smoke/soft`` ``full_load`` (no overflow erasure, peak 127 of 256 words), ``full_load_stall`` (27,000-cycle stall, peak 255 words), ``full_load_overstall`` (overflow erasures past the stated stall), ``top_s`` ``soft_margin`` and ``soft_overflow``
   * - 11
     - The front end cannot follow occupancy and was estimated at 35% to 50% of full-load power, which puts the 45% target at 25% occupancy out of reach.
     - high
     - The front end is built for low energy (shared coefficient reads, bank-gated sample buffer, least widths, idle hold), and slot enables cover only filter fill to last decision.
     - ``make synth-frontend`` estimates the front end's power with activity on ports and clock gates only. ``make power`` compares full and 25% load with activity from gate-level runs of each unit inside an RTL top level. The block draws 40.5% of full load at 25% occupancy, under the 45% target, and the front end 18.1% of full load, under the 27% budget (build S, two sets of unit runs, see the known issues)
   * - 12
     - With pairs of identical symbols the per-burst bound on the timing error is 1.26% of a symbol, so no single 128-symbol burst can meet 1%.
     - high
     - The synchronization pattern alternates every symbol (+a, -a), which puts the tones at plus and minus half the symbol rate and the bound at 0.63%. The 1% limit applies to every single burst.
     - ``unit/tmon`` ``sweep_rate0``, ``sweep_rate1``, ``sweep_rate2`` (0.68% RMS on single bursts), ``top_s`` ``timing_sweep_rate0`` to ``timing_sweep_rate2`` through the whole block, read from the report port
   * - 13
     - The timing sweep and the closed loop do not fit the ten-minute test budget on the full block.
     - medium
     - The sweep runs on a monitor-level bench and the closed loop is a separate full-block test.
     - ``make closed-loop`` (256 terminal models through the whole block)
   * - 14
     - A plan that repeats was never checked against itself across the frame edge. A slot with a 4.096 Msymbol/s burst ending on the frame's last symbol and a 1.024 Msymbol/s burst in time slot 0 lacked its guard at every later frame edge, and monitor demand could exceed eight from the second frame on.
     - high
     - Before accepting a plan the checker adds its own spill to its time slot 0 and its own reach-back to its last time slot, and checks each slot's last entry against its first for the rate guard.
     - ``smoke/plan`` ``self_edge_guard``, ``self_edge_monitor``
   * - 15
     - An early or late strobe left the unissued bursts of the cut frame, and the new frame's time slot 0, with no record. A late strobe's frame number was undefined.
     - high
     - Every re-lock starts a new frame number, and plan issues erasure-only descriptors for every unissued entry of the cut frame and for the new frame's time slot 0.
     - ``smoke/plan`` ``relock_early``, ``relock_late``, ``relock_long`` (one descriptor per planned burst, erasure run paced to the record queue), ``smoke/post`` ``relock_full`` (both markers of a slot in one flush block), ``smoke/vv`` ``cuts``, ``tails``, ``quiet``, ``smoke/pre`` ``relock``, ``relock_untimed``, ``unit/tmon`` ``relock_erase_all``, ``smoke/rpt`` ``burst``, ``top_s`` ``strobe``, ``strobe_faults`` (early, late and missing strobes with a new plan every frame, one record per planned burst with its cause), ``relock_long`` and ``silence``, ``top_a`` ``silence``. Every record of these runs, relock erasures included, is compared with the model, cause and all
   * - 16
     - With L = 4 an acquisition burst arriving 7 symbols late lost its unique word, because the slot was disabled about 4 symbols after the planned end, and its monitor context stayed busy.
     - high
     - Acquisition bursts keep their slot enabled and their rate until the window closes 8 symbols after the planned end, and the rate guard includes this.
     - ``smoke/plan`` ``acq_hold`` (slot enables only), ``top_s`` ``acquisition`` (bursts from -20 to +20 symbols through the whole block, each outcome compared with the model)
   * - 17
     - After a double-bit error in a shadow entry, incremental checker counters could not subtract the old entry, so later plans were wrongly rejected or accepted. Changing the frame settings also left stale results.
     - high
     - At every commit the whole shadow bank is recounted and rechecked with the frame settings that will apply, uncorrectable entries are rejected, and a check unfinished at the cutoff waits for the next frame.
     - ``smoke/plan`` ``double_bit_recheck``
   * - 18
     - In build A two neighbouring preamble bursts, each within its allowed ±4 symbols, could overlap on the air and in pre's single context when only 4 symbols separated them.
     - high
     - A build A burst counts its preamble and unique word (56 symbols). The plan requires 8 symbols of the slower rate between the end of one burst's data and the next planned start, and ``len + 60`` symbols in the time slot, and the checker rejects smaller gaps. The build A demodulator needs no finish time beyond that gap.
     - ``smoke/plan/build_a`` ``build_a_gap``, ``build_a_enable``, ``smoke/pre`` ``quiet`` and the other runs of that bench (bursts 8 symbols apart with offsets up to ±4 symbols, every beat against the bench model), ``top_a`` ``early_late`` (bursts exactly 8 symbols apart at -4 and +4 through the whole block, every record bit exact) and ``full_load``
   * - 19
     - An uncorrectable plan entry is erased during the time slot before its own, so its record reaches the record queue ahead of the burst records of earlier time slots. At ``L_TS`` 19 with a decision lag of 16 symbols a slot then queues five records within a decoder stall of ``2 * L_TS * 320`` cycles, and 64 such slots overfill a queue of 256 records inside the stated stall.
     - medium
     - The record queue holds 384 records, of which 128 are kept for plan-error erasures. Holding the erasure until its own time slot does not suffice, because at that ``L_TS`` a burst's record can come more than a time slot after its own time slot ends, so three burst records and two held erasures of one slot still fit in the window.
     - ``smoke/soft`` ``stall_plan_error`` (five records per slot inside a stall of exactly the stated length, none dropped) and ``stall_reserve`` (both limits of the queue)
   * - 20
     - An APB write to a coefficient row, plan entry or terminal word that reached the memory one to three cycles after a scrubber read of the same word was undone by the scrubber's write-back of the old corrected word.
     - high
     - The scrubber writes a corrected word back only if no other write, an upset injection included, reached that memory between its read and its write-back. Otherwise it drops the write-back and repairs the word on its next pass.
     - ``smoke/csr`` ``scrub_race`` (fails with three lost writes on the earlier logic)
   * - 21
     - A slot forced off with ``SLOT_FORCE_OFF`` never switches, so a descriptor that replaced its pending one, or that stayed pending past its burst, was lost. The burst got no record and a synchronization burst no report.
     - high
     - A replaced or expired pending descriptor leaves through the lane's erasure queue with ``ERASE`` added, so its burst gets one header-only record with cause plan error, or one missed outcome.
     - ``smoke/post`` ``forced_replace``, ``forced_expire``, ``forced_expire_relock``, ``forced_lane1``, ``top_s`` ``replace``, ``forced_off``, ``forced_off_half``, ``top_a`` ``forced_off``
   * - 22
     - With every entry of two neighbouring time slots uncorrectable, both lanes pushed erasure records in most cycles into an eight-entry staging queue in front of the soft record queue, which wrote one record per cycle. The staging queue wrapped, so eight erasures were lost and eight sent twice, with no drop counted.
     - high
     - The record queue is split into an even and an odd bank and takes a record from each lane in one cycle, so the staging queue is gone. The post erasure queue holds 33 entries per lane, the 32 descriptors of one issue and one expiry.
     - ``top_s`` ``plan_upset_dense``, ``smoke/soft`` ``erase_both_lanes`` (fails on the earlier queue), ``unit/post`` ``erasure_queue_depth`` (the post erasure queue of lane 0 filled to its 33 entries, every erasure leaving once, mutant row 79 at 32 entries killed)
   * - 23
     - A correction period shorter than its drain, from ``RPT_PERIOD_FRAMES`` or from early strobes, reopened a bank that still held an undrained period. The drain reported the new period's first frame, and a period that ended before its bank was drained wrote into the bank during the drain, merged with the period before and left entries that were on no list.
     - high
     - Each bank keeps the first frame of its ended period until its drain. A period that has run its frames runs on while the other bank still holds an undrained period, so a new period always opens in a drained bank (row 25).
     - ``smoke/rpt`` ``short_period`` (fails on the earlier logic with wrong first frames) and ``early_strobe`` (fails with a bank updated during its drain when the period end is not held), the bound checker's bank and list assertions
   * - 24
     - A scrubber or APB read of an uncorrectable entry in the shadow bank asserted ``check_error``, and the flag then stayed high until the next decoded read of that bank. Plan samples it only in the cycle in which its own read returns, so no commit was decided wrongly, but a checker that took the flag in any other cycle would reject a sound plan.
     - low
     - ``check_error`` is asserted only for a checker read, in the cycle its data reaches the checker port, as ``issue_error`` is for issue reads.
     - ``smoke/csr`` ``check_error_scrub`` (fails on the earlier logic with the flag high in 1 cycle of a scrubber pass and 7 cycles after one APB read)
   * - 25
     - ``bmcd_rpt`` lost synchronization outcomes as late in three legal cases. A plan-error miss of a time-slot-0 entry reached it before its own frame started. A re-lock's erasure run outlasted the drain deadline of 8,192 cycles after the frame start. A re-lock opened the next period in the bank that still held the period before the cut one, and that period's results arrived after it.
     - high
     - A beat of the coming frame goes to a next-frame queue of 8 and is placed once its frame has started. A period runs on while the other bank still holds an undrained period. A closed bank is drained 8,193 cycles after the later of its closing frame start and the end of the erasure run (monitor description, Reports and Drain).
     - ``top_s`` ``report_plan_error``, ``report_plan_error_1``, ``report_long_run``, ``report_relock_edge``, ``report_wait_past_drain``, ``top_a`` ``report_long_run``, ``smoke/rpt`` ``coming_frame``, ``run_on``, ``erasure``, ``wait_past_drain`` (each fails on the earlier logic)
   * - 26
     - A burst whose slot was forced off between its switch and its opening marker had been made current with its marker owed, and nothing ended it, so it got no record and a synchronization burst no report.
     - high
     - A slot that owes an opening marker and is left out of a unit gets an erase block, which sends the burst as an ``ERASE`` marker once the unit holding its start has come (slot processing description, Erase blocks).
     - ``unit/post`` and ``unit/post/lead4`` ``forced_switched``, ``top_s`` and ``top_a`` ``force_marker``, ``force_relock``
   * - 27
     - Build S ran a zero window sum through the CORDIC, so a window whose M-th power vectors cancelled gave an angle of about 25 degrees instead of ``A_k = 0``.
     - medium
     - The angle is 0 when the CORDIC magnitude is 0, which it is exactly for a zero sum.
     - ``top_s`` ``zero_sum``
   * - 28
     - A change of the frame length at a swap wrapped the tags and times of the other frame with the new length, so outputs after the frame edge were misplaced, the post checker fired, and acquisition contexts timed out as relock.
     - high
     - Plan keeps the lengths of the frames in flight (``frame_lengths``), and post, the monitors and the checker wrap every tag and time with the length of the frame it belongs to (slot processing description and time base, Frame length).
     - ``top_s`` ``frame_length``, ``frame_length_change``, ``smoke/post`` ``frame_shorter``, ``frame_longer``, ``smoke/tmon`` ``acquisition_frame_lengths``, ``sweep_frame_lengths``
   * - 29
     - Bound checkers compared with ``$past`` values from before a one-edge reset and fired on legal input, and the issue-order assertion of the plan checker allowed at most three idle frames between descriptors.
     - low
     - Each property with a history waits until the history lies after reset, and issue order is checked by counting frame starts. The post checker forgets a slot's last sample after 64 frames.
     - ``top_s`` and ``top_a`` ``reset_edges_1`` to ``reset_edges_3b``, ``idle_frames``, ``top_s`` ``idle_frames_long``
   * - 30
     - A rejected commit cleared ``LOCKED`` one cycle before ``COMMIT_REJECTED`` was raised, and the first read of a time slot that joined an erasure run after a read of an empty entry came one cycle late.
     - low
     - The rejection event comes from the checker's result at the edge that clears ``LOCKED``, and a joining issue point reads in the cycle it takes effect.
     - ``top_s`` ``reject_lock_cycle``, ``smoke/plan`` ``relock_join``, ``relock_after_run``
   * - 31
     - ``PLAN_STATUS`` ``REJECT_ENTRY`` named the next slot's time-slot-0 entry when that entry was malformed or uncorrectable and the slot before had a rate-guard or gap pair fault across the frame edge, because both faults were flagged in one cycle and the entry fault took the location.
     - low
     - The slot's frame-edge fault takes the location first. It is flagged in the cycle after the slot's last entry, so any entry judged with it comes later in reading order (plan description, Commit and cutoff).
     - ``smoke/plan`` and ``smoke/plan/build_a`` ``reject_entry_edge``, ``reject_entry_random``, ``top_s`` and ``top_a`` ``reject_entry_edge``, ``reject_entry_random``
   * - 32
     - A correction period that ran on for more than 256 frames, while re-locks kept an erasure run going and the closed bank waited for its drain, placed beats by an 8-bit frame span that wrapped. Beats of its early frames were counted late or placed in the closed period.
     - high
     - ``bmcd_rpt`` reads each beat's frame by its age from the frame in progress and places it with counts of frame starts that stop at 255 (monitor description, Reports). A period can run on for any number of frames.
     - ``smoke/rpt`` ``long_run_on``, ``long_run_on_pulsed``, ``top_s`` and ``top_a`` ``report_relock_storm``, ``report_relock_storm_slow``
