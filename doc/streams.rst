Internal streams
================

Units talk through valid-only streams, because the datapath never stalls. Backpressure exists only at the two output ports. Complex samples are packed with I in the low half and Q in the high half. Tags are 26 bits as described in the time base. Field widths and positions are named in ``rtl/common/bmcd_defs.vh``.

Time base to bmcd_in
--------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tick_last``
     - 1
     - The beam sample at the port in this cycle is the newest sample ``m_n`` of a tick
   * - ``tick_tag``
     - 26
     - Tag of that tick, valid with ``tick_last``

These are aligned with the beam input port, not with any pipeline stage.

bmcd_in to bmcd_pfb
-------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A conditioned sample is present (every cycle after reset once the beam is valid)
   * - ``data``
     - 24
     - ``{y_q, y_i}``, 12 bits each
   * - ``tick_last``
     - 1
     - This sample is the newest sample of a tick
   * - ``tick_tag``
     - 26
     - Tag of the tick, valid with ``tick_last``
   * - ``tick_saturated``
     - 1
     - Saturation mark of the tick, valid with ``tick_last``

bmcd_pfb to bmcd_fft
--------------------

One tick occupies 32 consecutive cycles. In cycle ``t`` (0 to 31) of a tick ``data_a`` holds ``u[t]`` and ``data_b`` holds ``u[t + 32]``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A pair of points is present
   * - ``first``
     - 1
     - This is cycle 0 of a tick
   * - ``data_a``
     - 36
     - ``u[t]``, 18-bit I and Q
   * - ``data_b``
     - 36
     - ``u[t + 32]``
   * - ``tag``
     - 26
     - Tag of the tick, constant over its 32 cycles
   * - ``saturated``
     - 1
     - Saturation mark of the tick
   * - ``coef_error``
     - 1
     - A coefficient row used for this tick had an uncorrectable error

bmcd_fft to bmcd_post
---------------------

Every cycle with ``valid`` carries two bins of one tick with their bin numbers. The 64 bins of a tick leave in 32 cycles that need not be consecutive, and in an order that is free but must not interleave two ticks. ``bin_a`` is always in 0 to 31 and ``bin_b`` in 32 to 63, because post writes the two halves into separate buffers.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - Two bins are present
   * - ``first``
     - 1
     - First pair of a tick
   * - ``bin_a``, ``bin_b``
     - 6 each
     - Bin numbers (slot numbers)
   * - ``data_a``, ``data_b``
     - 36 each
     - ``X[bin]``, 18-bit I and Q
   * - ``tag``
     - 26
     - Tag of the tick
   * - ``saturated``
     - 1
     - Saturation mark of the tick
   * - ``coef_error``
     - 1
     - Coefficient error mark of the tick
   * - ``hold_a``, ``hold_b``
     - 1 each
     - The bin of this path belongs to an idle slot and was not computed, so ``data_a`` or ``data_b`` repeats the previous point and post does not write it (slot processing, section Idle slots in the front end)

Plan to post
------------

``bmcd_plan`` issues one descriptor per cycle at most, for every planned burst, including erasure-only descriptors. A descriptor holds the fields named ``BMCD_DESC_*`` in the shared definitions: burst type, rate, modulation, length in symbols (1 to 256), terminal, slot, time slot, frame number, start tick within its frame and flags. Descriptors for time slot ``t + 1`` are issued during time slot ``t``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``desc_valid``
     - 1
     - A descriptor is present
   * - ``desc``
     - ``BMCD_DESC_W``
     - The descriptor
   * - ``slot_enable``
     - 64
     - Slot ``s`` is processed in the coming block (from ``bmcd_csr``, which merges the plan's enables with software overrides). Post samples the vector two cycles after it receives the first bin pair of the unit that follows the block
   * - ``frame_relock``
     - 1
     - One-cycle pulse two cycles after a strobe that re-locks (see `Re-lock`_)

Post to demodulators and monitors
---------------------------------

Post has two lanes of identical format. Each lane carries at most one beat per cycle. A beat is either a matched-filter sample of one slot or an opening marker. Post sends the opening marker of a burst ahead of the burst's first on-time sample by 8 symbols of the burst's rate (4 symbols in build A for data bursts, 8 for acquisition bursts in both builds). Samples of a slot are sent in tag order, from its first burst's opening marker until the slot goes idle. A switch that changes the slot's rate closes the slot until the new burst's marker. A marker beat carries zero ``data``, ``on_time``, ``saturated`` and ``coef_error``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A beat is present
   * - ``marker``
     - 1
     - The beat is an opening marker, and ``desc`` is valid
   * - ``slot``
     - 6
     - Slot number
   * - ``tag``
     - 26
     - Corrected tag of the sample, or of the burst's first on-time sample for a marker
   * - ``rate``
     - 2
     - Rate the sample was filtered at
   * - ``on_time``
     - 1
     - The corrected tag lies on the symbol grid of ``rate``
   * - ``data``
     - 32
     - ``{Q, I}``, 16 bits each
   * - ``saturated``
     - 1
     - Saturation mark of the tick the sample came from
   * - ``coef_error``
     - 1
     - Coefficient error mark of that tick
   * - ``desc``
     - ``BMCD_DESC_W``
     - Descriptor of the burst, on a marker

Re-lock
-------

``bmcd_plan`` pulses ``frame_relock`` for one cycle, two cycles after a strobe that re-locks. Every descriptor that post received before that cycle belongs to a burst in flight, and each of them must still yield exactly one record. Post settles them per slot and the demodulator and ``bmcd_soft`` finish the job.

Post marks every slot that holds a current or a pending next descriptor and flushes the marked slots at the next unit hand-over, in slot order, whether or not ``slot_enable`` selects them. A flush block carries no samples. It sends at most two markers and closes the slot, so the slot's samples stop until a new opening marker. The current descriptor's marker comes first and the pending next descriptor's marker follows it in the next beat.

.. list-table:: Flush markers
   :header-rows: 1

   * - Descriptor in post
     - Marker flags added
     - Meaning downstream
   * - Pending next descriptor, never switched
     - ``RELOCK`` and ``ERASE``
     - The burst was never opened. Forward an erase beat
   * - Current descriptor whose opening marker is still pending
     - ``RELOCK`` and ``ERASE``
     - The burst was never opened. Forward an erase beat
   * - Current descriptor whose opening marker was sent
     - ``RELOCK`` only
     - Abort. If the slot's pending or open burst has this descriptor (same frame and start), drop it without a close and forward one erase beat for it. Otherwise the burst has already closed, so ignore the marker

The abort marker travels in the slot's lane behind every beat that post sent for the slot before it, so it never overtakes the burst's opening marker. A relock record is made by ``bmcd_soft`` from the erase beat. If the erase beat names a burst that ``bmcd_soft`` holds open, ``bmcd_soft`` releases the burst's buffer words and packing register and queues only the header-only record with cause relock.

Descriptors that arrive with ``ERASE`` set (erasure runs after a re-lock and uncorrectable plan entries) are never stored as a slot's next descriptor. Post queues them per lane, up to 33, together with the pending descriptors that a new descriptor replaces or that expire in a slot that gets no block, which get ``ERASE`` added (see the slot processing description, section Descriptors that never switch). It sends each as a marker in a later cycle in which its lane has no other beat, by the rule of the slot processing description, section Bursts. These markers carry the descriptor unchanged apart from that flag and may arrive at any point of a slot's stream. The marker of a burst that has switched in a slot forced off before its opening marker does not enter the queue, and leaves with ``ERASE`` added as a lane beat of an erase block (see the slot processing description, section Erase blocks).

Each descriptor puts at most one entry in the queue. Plan issues at most 32 descriptors per lane per time slot, one per cycle, and a lane sends at most 288 beats per 320-cycle unit and none for a slot that is idle or forced off apart from the marker of an erase block, so the entries of one issue have left long before the next. Expiry checks wait while the queue holds an entry, so they add at most one more, and the queue holds 33 entries for that reason. An issue in which every descriptor of a lane carries ``ERASE`` (all 32 plan entries of the lane and time slot uncorrectable) while the lane sends a beat in every cycle, after one expiry that has not yet left, fills it exactly. During an erasure run the descriptors come at least 8 cycles apart, and the flush closes every slot, forced-on slots as well, after which the lane sends only flush markers and the queue drains faster than it fills. No plan and no setting of the force registers therefore overflows the queue.

Coefficient row port
--------------------

``bmcd_pfb`` reads the prototype from ``bmcd_csr`` one branch at a time. A request of branch ``p`` (0 to 31) in cycle ``c`` returns the 16 coefficients ``h[64 k + p]``, ``k`` from 0 to 15, with ``h[p]`` in the low 16 bits, in cycle ``c + BMCD_COEF_LATENCY``. Branch ``63 - p`` uses the same row reversed. A row is four SECDED codewords, and codeword ``c`` holds ``h[64 k + p]`` for ``k`` from ``4 c`` to ``4 c + 3``. A codeword that fails decoding returns zeros for its four coefficients, and ``coef_error`` is asserted with the data.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``coef_req``
     - 1
     - pfb to csr
     - Read a row this cycle
   * - ``coef_branch``
     - 5
     - pfb to csr
     - Branch ``p``
   * - ``coef_row``
     - 256
     - csr to pfb
     - Coefficients, valid ``BMCD_COEF_LATENCY`` cycles after the request
   * - ``coef_error``
     - 1
     - csr to pfb
     - An uncorrectable error zeroed part of this row

Front-end unit ports
--------------------

The ports below are fixed. Every unit also has ``clk`` and the synchronous active-low ``rst_n``. The streams are the ones defined above.

.. code-block:: text

   bmcd_in
     input         s_beam_tvalid
     input  [31:0] s_beam_tdata        I in [9:0], Q in [25:16], other bits ignored
     input         tick_last           aligned with the beam port
     input  [25:0] tick_tag
     input         cfg_dc_enable
     input  [4:0]  cfg_dc_shift        18 to 20
     input  [15:0] cfg_gain            4096 is unity
     input  [5:0]  cfg_sat_threshold
     input  [4:0]  cfg_power_window    W, 8 to 20, other values clamped to that range
     input         cfg_power_restart   one-cycle pulse, restarts the power window
     input         stat_clear_in_saturated    one-cycle clear pulses
     input         stat_clear_out_saturated
     input         stat_clear_beam_gaps
     output [31:0] stat_in_saturated
     output [31:0] stat_out_saturated
     output [31:0] stat_beam_gaps
     output [22:0] stat_power
     output [22:0] stat_peak
     output        stat_power_update   one-cycle pulse when power and peak load
     output        m_valid
     output [23:0] m_data
     output        m_tick_last
     output [25:0] m_tick_tag
     output        m_tick_saturated

   bmcd_pfb
     input         s_valid
     input  [23:0] s_data
     input         s_tick_last
     input  [25:0] s_tick_tag
     input         s_tick_saturated
     output        coef_req
     output [4:0]  coef_branch
     input  [255:0] coef_row
     input         coef_error
     output        m_valid
     output        m_first
     output [35:0] m_data_a
     output [35:0] m_data_b
     output [25:0] m_tag
     output        m_saturated
     output        m_coef_error

   bmcd_fft
     input         s_valid
     input         s_first
     input  [35:0] s_data_a
     input  [35:0] s_data_b
     input  [25:0] s_tag
     input         s_saturated
     input         s_coef_error
     input  [63:0] slot_idle
     output        m_valid
     output        m_first
     output [5:0]  m_bin_a
     output [35:0] m_data_a
     output [5:0]  m_bin_b
     output [35:0] m_data_b
     output [25:0] m_tag
     output        m_saturated
     output        m_coef_error
     output        m_hold_a
     output        m_hold_b

A cycle with ``s_beam_tvalid`` low is taken as a zero sample and counted as a beam gap. A counter's clear pulse in the same cycle as an increment leaves the counter at 1, so the event of that cycle is kept. Counters stop at their maximum.

``bmcd_pfb`` takes the shift state from the tick field of ``s_tick_tag`` and produces no tick before the first ``s_tick_last`` after reset. Only cycles with ``s_valid`` high count as samples. A tick needs 32 cycles of the branch schedule. A tick whose ``s_tick_last`` comes less than 32 cycles after that of the previous tick that was taken cannot be scheduled and is dropped, with no output. In the assembled block ``s_valid`` is high in every cycle once the beam runs, so cycles and samples agree there. Each tick's 32 output cycles are consecutive. Its latency from ``s_tick_last`` to ``m_first`` is a constant of at most 80 cycles. ``bmcd_fft`` accepts ticks of 32 consecutive cycles at least 40 cycles apart, has a constant latency, and presents every bin of a tick exactly once with the tick's tag and flags. A tick starts with ``s_first``. Beats with ``s_valid`` high that do not belong to a tick started after reset, such as the rest of a tick cut by reset, are ignored.

Post lookups in csr
-------------------

Post reads two tables held in ``bmcd_csr``. Both are read ports with a fixed latency and no handshake. Software writes to either table are ordered against these reads as stated in the register description.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``term_req``
     - 1
     - post to csr
     - Look up a terminal's frequency word this cycle
   * - ``term_index``
     - 12
     - post to csr
     - Terminal number
   * - ``term_freq``
     - 16
     - csr to post
     - Signed frequency word, ``BMCD_TERM_LATENCY`` cycles after the request
   * - ``term_error``
     - 1
     - csr to post
     - The word had an uncorrectable error and reads as zero
   * - ``phase_req``
     - 1
     - post to csr
     - Look up a slot's phase word this cycle
   * - ``phase_slot``
     - 6
     - post to csr
     - Slot number
   * - ``phase_word``
     - 16
     - csr to post
     - Phase word in units of 2^-16 turn, one cycle after the request
