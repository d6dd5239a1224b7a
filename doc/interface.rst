Interface
=========

``bmcd_top`` is the block you instantiate. It has one clock, one synchronous active-low reset, the beam input, the frame-start strobe, two AXI4-Stream outputs, an APB4 slave and one interrupt. Builds S and A have the same ports.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 327.68 MHz, the beam's complex sample rate
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, also the APB and AXI reset
   * - ``s_beam_tvalid``
     - in
     - 1
     - Beam sample valid. Expected high in every cycle once the beam runs
   * - ``s_beam_tdata``
     - in
     - 32
     - I in bits 9:0, Q in bits 25:16, two's complement, other bits ignored
   * - ``frame_strobe``
     - in
     - 1
     - One-cycle frame-start pulse from the payload time base, synchronous to ``clk``
   * - ``m_soft_tvalid``, ``m_soft_tready``, ``m_soft_tdata``, ``m_soft_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - Soft-burst records to the FEC decoder
   * - ``m_report_tvalid``, ``m_report_tready``, ``m_report_tdata``, ``m_report_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - Timing-report records to the downlink signaling formatter
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address
   * - ``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 32, 4, 3
     - APB4 write data, strobes and protection
   * - ``s_apb_pready``, ``s_apb_prdata``, ``s_apb_pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is set

The beam has no backpressure, and the block never stalls it. The two outputs follow the AXI4-Stream rules: once ``tvalid`` is high, ``tdata`` and ``tlast`` hold until the cycle in which ``tready`` is high. A stalled output never stalls the datapath. What happens to records that cannot be held is stated with each record format.

Registers and memories
----------------------

The register map, the memories behind APB, the order in which requests that meet on one memory are served, the reset sweep and the scrubber are described in the register description. The same map is in the C header ``sw/bmcd_regs.h``.

The plan upset injection (``PLAN_UPSET`` in the register description) is the only way for an uncorrectable plan entry to reach issue, and so to test the plan-error path from the ports. The APB write that sets ``FLIP`` holds PREADY low until the upset is stored. With two bits inverted, every issue of that entry from then on gives its slot and time slot a header-only erasure record with cause plan error on ``m_soft``, whatever the entry plans, even where it is empty. If the entry's type field after the upset reads synchronization or acquisition, the burst is also reported missed with cause plan error on ``m_report``. ``SOFT_PLAN_ERROR`` and ``CNT_PLAN_UNCORRECTABLE`` count, and ``irq`` rises if ``PLAN_UNCORRECTABLE`` is enabled. The entry is issued once per frame, so this repeats every frame until the entry is written again. With one bit inverted the records do not change, and only ``CNT_PLAN_CORRECTED`` and ``ECC_CORRECTED`` show the upset.

Records
-------

The soft-burst record format, its erasure causes and the longest decoder stall that loses no record are given in the soft-output description. The timing-report record format is given in the monitor description.

A started data burst whose slot stops delivering samples, after a re-lock flush or when its slot is forced off, still gets exactly one record. Once the slot has been silent for 16 units of the time base, a build A burst that is still open gets a header-only record with cause relock. A build S burst gets the same record if it has not yet taken all its symbols, and otherwise its normal record, because its remaining decisions need no further samples. In both builds the record leaves within 17 units (5,440 cycles) of the slot's last sample or marker, plus 64 cycles for every other slot of the same lane that falls silent at the same time, and plus the time the record waits in the record queue. The demodulator descriptions give the details.

Requests that meet
------------------

Where two requests meet at the ports, the outcome is fixed to the cycle. The table names each case and the description that gives its rule.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Rule
   * - APB coefficient write and beam samples
     - Every tick uses the old or the new contents of the whole coefficient memory, never a mix. The first tick with the new contents follows from the cycle in which ``s_apb_pready`` completes the write
     - Register description, section Coefficient writes in traffic
   * - ``m_soft_tready`` low and bursts closing
     - A burst whose word finds its slot's 256 words held gets a header-only record with cause overflow, and a record that finds 256 records queued is dropped and counted. Both tests see the output transfers up to 7 cycles after the beat reaches ``bmcd_soft``
     - Soft-output description, sections Buffer occupancy and Records
   * - ``m_report_tready`` low and report records offered
     - A record that finds 16 records queued and not completed is dropped and counted. While ``m_report_tready`` was high in the cycle before, records wait for room instead
     - Monitor description, section Record timing
   * - A correction period shorter than its drain, set by ``RPT_PERIOD_FRAMES`` or by early strobes, and the drain of the bank it opens in
     - The period's measurements wait until the drain has ended, and a measurement that finds the report input queue full is lost and counted. A period that has run its frames while its bank is still pending or being drained runs on until the first frame start after that drain
     - Monitor description, sections Drain and Record timing
   * - ``SLOT_FORCE_ON`` or ``SLOT_FORCE_OFF`` and a re-lock strobe
     - Every slot with a burst in flight is flushed, forced on or off, and its bursts get their records. A forced-off slot is flushed in the first unit after the re-lock
     - Slot-processing description, sections Lane schedule and Reset and re-lock
   * - ``SLOT_FORCE_OFF`` and planned bursts
     - A burst whose slot is forced off from its switch to its start gets a header-only record with cause plan error, or a missed report, when the slot's next descriptor arrives or when the unit holding the burst's start reaches post, whichever comes first
     - Slot-processing description, section Descriptors that never switch
   * - Re-lock strobe and synchronization or acquisition bursts
     - A burst whose window has closed in ``bmcd_tmon`` before the re-lock pulse reaches it is measured. Every other burst in flight is reported missed with cause relock
     - Monitor description, section Contexts

Reset
-----

There is one reset. It clears all control state, empties the active plan and starts the hardware sweep of the protected memories. Bursts in flight when reset is asserted produce no record. No port accepts a transfer while the logic behind it is in reset.

.. list-table:: Ports during reset and in the first cycle after it
   :header-rows: 1

   * - Port
     - During reset
     - First cycle after reset
   * - ``s_beam_tdata``
     - Ignored
     - Taken, and the beam stream starts with the first valid sample
   * - ``frame_strobe``
     - Ignored
     - Taken. The first strobe starts frame 0
   * - ``m_soft_tvalid``, ``m_report_tvalid``
     - Low
     - Low. No record exists yet
   * - ``s_apb_pready``, ``s_apb_pslverr``, ``s_apb_prdata``
     - Low
     - A transfer may start. Register accesses complete at once, and memory accesses wait until the sweep of that memory ends
   * - ``irq``
     - Low
     - Low
