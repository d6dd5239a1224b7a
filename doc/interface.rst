Interface
=========

``bmcd_top`` is the block you instantiate. It has one clock, one synchronous active-low reset, the beam input, the frame-start strobe, two AXI4-Stream outputs, an APB4 slave and one interrupt. Builds S and A have the same ports.

Ports
-----

Inputs are sampled at the rising edge of ``clk``. The reset column gives the value that an output holds while the block is in reset (see `Reset`_).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Reset
     - Timing
     - Description
   * - ``clk``
     - in
     - 1
     -
     - 327.68 MHz
     - The only clock, the beam's complex sample rate
   * - ``rst_n``
     - in
     - 1
     -
     - Sampled. Also gates ``m_soft_tvalid``, ``m_soft_tlast`` and ``m_report_tvalid`` directly
     - Synchronous reset, active low. It is also PRESETn of the APB port and ARESETn of both stream ports
   * - ``s_beam_tvalid``
     - in
     - 1
     -
     - Sampled
     - Beam sample valid. Expected high in every cycle once the beam runs. A low cycle after the first valid sample is taken as a zero sample and counted in ``BEAM_GAPS``
   * - ``s_beam_tdata``
     - in
     - 32
     -
     - Sampled
     - I in bits 9:0, Q in bits 25:16, two's complement, other bits ignored
   * - ``frame_strobe``
     - in
     - 1
     -
     - Sampled
     - Frame-start strobe from the payload time base. The beam sample in the strobe's cycle has sample index 0 of the frame. Every cycle in which it is high counts as a strobe
   * - ``m_soft_tvalid``
     - out
     - 1
     - 0
     - Registers, gated by ``rst_n``
     - A soft-burst beat is offered
   * - ``m_soft_tready``
     - in
     - 1
     -
     - Sampled
     - The FEC decoder takes the beat. May be low for any time
   * - ``m_soft_tdata``
     - out
     - 64
     - Undefined
     - Registers
     - Header or LLR beat of a soft-burst record
   * - ``m_soft_tlast``
     - out
     - 1
     - 0
     - Registers, gated by ``rst_n``
     - Last beat of a record
   * - ``m_report_tvalid``
     - out
     - 1
     - 0
     - Registers, gated by ``rst_n``
     - A timing-report beat is offered
   * - ``m_report_tready``
     - in
     - 1
     -
     - Sampled
     - The downlink signaling formatter takes the beat. May be low for any time
   * - ``m_report_tdata``
     - out
     - 64
     - Undefined
     - Registers
     - Beat 0 or 1 of a timing report or an acquisition record
   * - ``m_report_tlast``
     - out
     - 1
     - 0
     - Registers
     - Second beat of a record
   * - ``s_apb_psel``
     - in
     - 1
     -
     - Sampled
     - APB4 select
   * - ``s_apb_penable``
     - in
     - 1
     -
     - Sampled
     - APB4 enable
   * - ``s_apb_pwrite``
     - in
     - 1
     -
     - Sampled
     - APB4 write
   * - ``s_apb_paddr``
     - in
     - 16
     -
     - Sampled
     - Byte address. Bits 1:0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     -
     - Sampled
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     -
     - Sampled
     - Byte strobes of a write, ignored on reads
   * - ``s_apb_pprot``
     - in
     - 3
     -
     - Sampled
     - Accepted and not used
   * - ``s_apb_pready``
     - out
     - 1
     - 0
     - Register
     - High in the last access cycle of a transfer. Register accesses have no wait state
   * - ``s_apb_prdata``
     - out
     - 32
     - 0
     - Registers
     - Read data, valid with ``s_apb_pready`` on a read
   * - ``s_apb_pslverr``
     - out
     - 1
     - 0
     - Register
     - Refused transfer, high only with ``s_apb_pready``
   * - ``irq``
     - out
     - 1
     - 0
     - Registers through an AND-OR
     - Level interrupt, high while any cause is set in both ``INT_STATUS`` and ``INT_ENABLE``

The implementation constraints leave 600 ps of every clock period outside the block on each input and each output, with a minimum of 30 ps for hold. The paths from ``rst_n`` to ``m_soft_tvalid``, ``m_soft_tlast`` and ``m_report_tvalid`` are the only ones from an input to an output, and they are timed under the same constraints.

The beam has no backpressure, and the block never stalls it. The two outputs follow the AXI4-Stream rules: once ``tvalid`` is high, ``tdata`` and ``tlast`` hold until the cycle in which ``tready`` is high. A stalled output never stalls the datapath. What happens to records that cannot be held is stated with each record format.

Registers and memories
----------------------

The register map, the memories behind APB, the order in which requests that meet on one memory are served, the reset sweep and the scrubber are described in the register description. The same map is in the C header ``sw/bmcd_regs.h``, which is written by hand and must match the register description bit for bit.

The plan upset injection (``PLAN_UPSET`` in the register description) is the only way for an uncorrectable plan entry to reach issue, and so to test the plan-error path from the ports. The APB write that sets ``FLIP`` holds PREADY low until the upset is stored. With two bits inverted, every issue of that entry from then on gives its slot and time slot a header-only erasure record with cause plan error on ``m_soft``, whatever the entry plans, even where it is empty. If the entry's type field after the upset reads synchronization or acquisition, the burst is also reported missed with cause plan error on ``m_report``. ``SOFT_PLAN_ERROR`` and ``CNT_PLAN_UNCORRECTABLE`` count, and ``irq`` rises if ``PLAN_UNCORRECTABLE`` is enabled. The entry is issued once per frame, so this repeats every frame until the entry is written again. With one bit inverted the records do not change, and only ``CNT_PLAN_CORRECTED`` and ``ECC_CORRECTED`` show the upset. With three or more bits inverted the decoder decides as the register description gives, so a record can also carry an entry whose fields differ from those written.

Records
-------

The soft-burst record format, its erasure causes and the longest decoder stall that loses no record are given in the soft-output description. The timing-report record format is given in the monitor description.

A started data burst whose slot stops delivering samples, after a re-lock flush or when its slot is forced off, still gets exactly one record. Once the slot has been silent for 16 units of the time base, a build A burst that is still open gets a header-only record with cause relock. A build S burst gets the same record if it has not yet taken all its symbols, and otherwise its normal record, because its remaining decisions need no further samples. In both builds the record leaves within 17 units (5,440 cycles) of the slot's last sample or marker, plus 64 cycles for every other slot of the same lane that falls silent at the same time, and plus the time the record waits in the record queue. Every erasure marker of the slot restarts that count, so re-locks that keep an erasure run going hold such a burst for as long as they go on, also within the limit of early strobes of the time base description. Its record can then leave 255 or more frames after its own frame, when its 8-bit frame number no longer names one frame. After 128 frame starts or more the demodulators can also read a later sample of the slot as an earlier one, because they read the frame difference as a signed 8-bit number (demodulator descriptions, section Bursts that never start), so a burst cut short can take the slot's next samples as its own symbols. The demodulator descriptions give the details.

Requests that meet
------------------

Where two requests meet on one register, memory or burst, the outcome is fixed to the cycle, or the table says that the order is free. The rule column names the description and section that give the full rule. Where it reads *this page*, the outcome given here is the whole rule.

In the table, ``C`` is the access cycle in which ``s_apb_pready`` is high for the transfer, ``F`` is the cycle of a frame start at the beam port (the strobe's cycle, or the expected cycle after a missing strobe), and ``start(k)`` is the first cycle of time-base unit ``k`` at the beam port, 320 ``k`` cycles after its frame start.

Registers and counters
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Rule
   * - Register read and a hardware update of that register
     - The read returns the value held in the setup cycle. An update at the end of the setup cycle is not seen
     - Register description, section APB transfers
   * - Write of 1 to an ``INT_STATUS`` bit and the same cause set by hardware in cycle ``C``
     - The cause stays set
     - Register description, section Interrupt causes
   * - Write to an event counter (0x040 to 0x070) and an event in cycle ``C``
     - The counter is cleared and the events of cycle ``C`` are kept
     - Register description, section Event counters
   * - Write to a unit counter (``bmcd_in``, demodulator, ``bmcd_soft``, ``bmcd_tmon``, ``bmcd_rpt``) and its events
     - The unit clears the counter in cycle ``C + 1``. Events up to cycle ``C`` are cleared, and an event in cycle ``C + 1`` leaves the counter at 1
     - Register description, section Monitor and report registers
   * - Uncorrectable reads of both plan banks in one cycle
     - ``PLAN_ERROR_ADDRESS`` captures the entry of bank 0
     - *this page*
   * - ``SCRUB_PERIOD`` write and the scrubber count
     - The interval in progress runs to its end. A read is made there unless the new period is 0, and the next interval has the new length. While the period is 0 the count runs on in intervals of 65,536 cycles, so the first read after a write of a non-zero value comes within 65,536 cycles
     - *this page*

Plan and frame
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Rule
   * - ``PLAN_COMMIT`` and the cutoff of frame ``f``
     - The commit is taken at that cutoff if ``PASSED`` is set in the cutoff cycle or the cycle after it, and the new plan runs from frame ``f + 1``. Otherwise it waits for the next cutoff. With ``K`` the cutoff cycle, a commit with ``C + 64 N_TS`` at or after ``K`` is not taken at ``K``, and one with ``C + 64 N_TS + 160`` before ``K`` is taken at ``K``. ``N_TS`` is the value in ``FRAME_CFG`` that the commit checks, not that of the active plan. Every APB read of the shadow bank made during the check delays it by one cycle, and a check waits for the reset sweep of the shadow bank. Between the two bounds the outcome is free, and ``TAKEN`` in ``PLAN_STATUS`` shows it
     - Plan description, section Commit and cutoff
   * - Cutoff during an erasure run
     - No commit is taken. A commit that has passed waits for the next cutoff
     - Plan description, section Re-lock
   * - Commit taken and the next frame start, on time, flywheel or re-lock
     - The roles of the banks change from cycle ``F + 2``. From then ``ACTIVE_BANK`` shows the new bank and ``LOCKED`` and ``TAKEN`` are clear. ``COMMIT_DONE`` and ``CNT_COMMIT_DONE`` show the swap from cycle ``F + 3``. ``FRAME_ACTIVE`` shows the old settings up to cycle ``F - 1`` and the new settings from cycle ``F + 1`` at the latest. ``FRAME_CFG`` is not swapped with the banks and keeps its written value
     - Plan description, section Commit and cutoff
   * - Write to the shadow bank, ``FRAME_CFG`` or ``PLAN_COMMIT`` and the lock
     - Refused with PSLVERR when ``LOCKED`` is set in the setup cycle. ``LOCKED`` is set from cycle ``C + 1`` of the commit to cycle ``F + 1`` of the frame start that swaps, so a write whose setup cycle is ``F + 2`` or later is accepted. A rejected commit clears ``LOCKED`` in the cycle in which ``COMMIT_REJECTED`` is raised
     - Register description, section APB transfers
   * - Read of the shadow bank and the swap at frame start
     - A read with ``s_apb_pready`` high in cycle ``F + 2`` or earlier returns the entry of the old shadow bank, which has become active. A read completing in cycle ``F + 3`` or later returns the entry of the new shadow bank, the plan that was active before
     - *this page*
   * - Read of the shadow bank and the checker
     - The read is served first and the check takes one cycle longer
     - Register description, section Access order
   * - Strobe in the cycle of sample ``m_n`` of a tick, or within 8 cycles after the previous tick
     - In the first case the tick of the cut frame is not taken. In the second case tick 0 of the new frame is not taken
     - Time base description, section Frame-start strobe
   * - ``frame_strobe`` high for more than one cycle
     - Every cycle counts as a strobe, so each cycle after the first re-locks early
     - Time base description, section Frame-start strobe
   * - Early strobes beyond the limit of the time base description
     - The records and timing reports of the frames from the first one that they cut to the one in which ``ERASING`` clears are free. Frames that start after ``ERASING`` has cleared, and correction periods that open after that, are served as usual
     - Time base description, section Frame-start strobe
   * - Re-lock strobe and synchronization or acquisition bursts
     - A burst whose window has closed in ``bmcd_tmon`` before the re-lock pulse reaches it is measured. Every other burst in flight is reported missed with cause relock
     - Monitor description, section Contexts

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Rule
   * - APB coefficient write and beam samples
     - Every tick uses the old or the new contents of the whole coefficient memory, never a mix. The first tick with the new contents follows from ``C``
     - Register description, section Coefficient writes in traffic
   * - APB terminal-table write and the lookup of a burst
     - The burst in slot ``s`` of time slot ``t`` looks up its terminal's word in cycle ``p + 7 + s``, where ``p`` is the issue point of time slot ``t`` (the first cycle of unit 1 of the time slot before). A write with ``C`` at or before ``p + 8 + s`` is used by the burst. A write set up later is held by the lookup until ``p + 10 + s`` and is not used
     - Plan description, section Descriptor issue
   * - APB phase-table write and the blocks of a slot
     - A tick whose newest sample reaches the beam port after ``C`` is rotated with the new word, and a tick that reached it 1,280 cycles or more before ``C`` with the old word. In between, the word changes at a unit boundary that is free
     - Slot-processing description, section Rotator
   * - Table writes, upset injection and the scrubber
     - A scrubber write-back is dropped when any other write reached the same memory after the scrubber read it. The word keeps the other write
     - Register description, sections Access order and Plan upset injection
   * - Upset injection and issue reads, cutoffs and frame starts
     - Issue reads made after ``C`` see the upset, and none made before the setup cycle does. The write with ``FLIP`` set is refused while ``LOCKED`` is set
     - Register description, section Plan upset injection
   * - Table access during the reset sweep
     - The access waits with PREADY low until the sweep of its memory ends. Register accesses are served at once
     - Register description, section Reset sweep and scrubber

Slots and settings
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Rule
   * - ``SLOT_FORCE_ON`` or ``SLOT_FORCE_OFF`` write and the block of unit ``k``
     - The write applies to block ``k`` if ``C`` is no later than ``start(k + 1) + 115``, and to every later block. A slot that only the write turns on, with ``C`` after ``start(k) + 112``, is processed in block ``k`` with held samples of an earlier unit, as the known issues list states
     - Plan description, section Enable intervals, and slot-processing description, section Idle slots in the front end
   * - ``SLOT_FORCE_ON`` or ``SLOT_FORCE_OFF`` and a re-lock strobe
     - Every slot with a burst in flight is flushed, forced on or off, and its bursts get their records. A forced-off slot is flushed in the first unit after the re-lock
     - Slot-processing description, sections Lane schedule and Reset and re-lock
   * - ``SLOT_FORCE_OFF`` and planned bursts
     - A burst gets a header-only record with cause plan error, or a missed report, in place of its own when the slot's next descriptor arrives while the burst's own is still pending, or when its slot is forced off in a unit from the one holding its start to the one holding its opening marker. Post sends the erasure then, or in the first such unit. If the force ends before the burst starts, and the slot's next descriptor has not replaced the burst's own, the burst gets its full record, filtered over histories that missed the skipped blocks, so its LLRs and Es/N0 code are not specified
     - Slot-processing description, section Descriptors that never switch
   * - ``IN_CFG``, ``IN_GAIN``, ``IN_SAT_THRESHOLD`` or ``IN_POWER`` write and the beam
     - A new value applies to the samples that reach the stage using it from cycle ``C + 1`` on
     - Channelizer description, section Beam input
   * - ``SOFT_LLR_SCALE``, ``SOFT_ESN0_THRESHOLD``, ``SOFT_SAT_THRESHOLD``, ``TMON_SIGNAL_LEVEL`` or ``TMON_UW_THRESHOLD`` write and bursts in flight
     - Symbols and results formed from cycle ``C + 1`` on use the new value. For a burst in flight the order is free, and the LLR scale can change within one record
     - *this page*
   * - ``DEMOD_CFG`` write and open bursts
     - Not allowed. You must change ``HALF_WINDOW`` only while no slot has a burst open, and the outcome for a burst open at the change is not specified
     - Demodulator description, section Limits
   * - ``RPT_PERIOD_FRAMES`` write and the open period
     - The value is sampled when a period opens, so the write applies from the next period
     - Monitor description, section Reports

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Rule
   * - ``m_soft_tready`` low and bursts closing
     - A burst whose word finds its slot's 256 words held gets a header-only record with cause overflow, and a record that finds the record queue full (384 records, or 256 with causes other than plan error for a record of such a cause) is dropped and counted. Both tests see the output transfers up to 7 cycles after the beat reaches ``bmcd_soft``
     - Soft-output description, sections Buffer occupancy and Records
   * - ``m_report_tready`` low and report records offered
     - A record that finds 16 records queued and not completed is dropped and counted. While ``m_report_tready`` was high in the cycle before, records wait for room instead
     - Monitor description, section Record timing
   * - A correction period that has run its frames before the other bank has been drained, after a short ``RPT_PERIOD_FRAMES``, early strobes or a long erasure run
     - The period runs on into the following frames and ends at the first frame start after that drain has ended. No measurement waits for a drain
     - Monitor description, sections Drain and Record timing

Reset
-----

There is one reset, and it resets every unit together, so no port can see the logic behind another port in reset. It clears all control state, empties the active plan and starts the hardware sweep of the protected memories. Bursts in flight when reset is asserted produce no record.

The block is in reset from the first rising edge of ``clk`` at which ``rst_n`` is low to the first rising edge at which it is high. One such edge is enough. No transfer is accepted at an edge at which ``rst_n`` is low. In the cycle in which ``rst_n`` first falls, the outputs still show their values from before, except ``m_soft_tvalid``, ``m_soft_tlast`` and ``m_report_tvalid``, which fall with ``rst_n``. A handshake seen in that cycle is not a transfer. The APB master, the decoder and the formatter share ``rst_n`` and must ignore it.

The first cycle after reset is the cycle at whose closing edge ``rst_n`` is first high again. Every input is taken at that edge.

.. list-table:: Ports during reset and in the first cycle after it
   :header-rows: 1

   * - Port
     - During reset
     - First cycle after reset
   * - ``s_beam_tvalid``, ``s_beam_tdata``
     - Ignored
     - Taken, and the beam stream starts with the first valid sample
   * - ``frame_strobe``
     - Ignored
     - Taken. The first strobe starts frame 0, and until it comes no tick is taken and no burst is planned
   * - ``m_soft_tvalid``, ``m_report_tvalid``, ``m_soft_tlast``, ``m_report_tlast``
     - Low
     - Low. No record exists yet
   * - ``m_soft_tready``, ``m_report_tready``
     - Ignored
     - Ignored while the matching ``tvalid`` is low
   * - ``s_apb_psel``, ``s_apb_penable`` and the other APB inputs
     - Ignored
     - A setup phase is taken. A transfer whose access phase was in progress when reset came is abandoned, and the slave then waits for a new setup phase
   * - ``s_apb_pready``, ``s_apb_pslverr``, ``s_apb_prdata``
     - Low
     - Low. A register access set up in this cycle completes in the next one, and a table access waits until the sweep of its memory ends
   * - ``irq``
     - Low
     - Low

A record that was partly sent when reset came is cut off on both outputs, so the decoder and the formatter must drop a record whose ``tlast`` they have not seen. A register or table write whose access cycle ends at an edge with ``rst_n`` low is lost, and an upset injection in progress is abandoned, after which the sweep clears both plan banks. ``MEM_STATUS`` reads 1 until every sweep has ended, and ``SWEEP_DONE`` is then set.
