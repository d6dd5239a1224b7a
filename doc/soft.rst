Soft output
===========

``bmcd_soft`` turns the demodulator's symbol stream into soft-burst records for the FEC decoder. For every data symbol it forms max-log log-likelihood ratios (LLRs) of the differentially decoded, Gray-mapped bits, scales them and saturates them to 8 bits. The LLRs of each slot are packed into 64-bit words and written to the slot's part of the LLR buffer. When a burst closes, its record is queued, and records leave on the 64-bit AXI4-Stream output in the order in which the bursts closed. A burst that cannot be delivered in full is replaced by a header-only erasure record with its cause.

The arithmetic uses the notation of the demodulator page: ``>>`` is an arithmetic shift right, and ``mod`` returns a value in ``[0, m)``.

LLR arithmetic
--------------

A symbol beat gives the current symbol ``(X1, Y1)``, the previous symbol ``(X0, Y0)`` and the modulation. The metric of symbol ``(X, Y)`` against constellation point ``q`` (angle ``q / M`` turn) is ``mu(X, Y, q)``:

.. list-table::
   :header-rows: 1

   * - Point ``q``
     - QPSK
     - 8PSK
   * - 0
     - ``X``
     - ``X``
   * - 1
     - ``Y``
     - ``h(X + Y)``
   * - 2
     - ``-X``
     - ``Y``
   * - 3
     - ``-Y``
     - ``h(Y - X)``
   * - 4
     -
     - ``-X``
   * - 5
     -
     - ``h(-X - Y)``
   * - 6
     -
     - ``-Y``
   * - 7
     -
     - ``h(X - Y)``

where ``h(z) = (181 z) >> 8``. Every pair of points ``(p, q)`` for the previous and current symbols gets the metric ``P(p, q) = mu(X0, Y0, p) + mu(X1, Y1, q)`` and stands for the differential symbol ``n = (q - p) mod M`` with Gray bits ``G = n xor (n >> 1)``. There are 16 pairs for QPSK and 64 for 8PSK. For bit ``j`` (0 to ``B - 1``):

.. code-block:: text

   LLR_j    = max P(p, q) over pairs with bit j of G = 0
            - max P(p, q) over pairs with bit j of G = 1
   llr_j    = min(127, max(-127, (LLR_j S + 2048) >> 12))

``S`` is the 12-bit unsigned scale register ``cfg_llr_scale``. A positive ``llr_j`` favours a 0 bit. The symbol's LLRs are emitted in the order ``j = B - 1`` down to 0, matching the bit order of the demodulator. ``LLR_j`` fits 19 bits signed.

The demodulator's hard decision is not used. Its Gray bits agree with the signs of the LLRs except where metrics tie.

Packing and buffer
------------------

The LLRs of a burst are numbered from 0 in the order above. LLR ``i`` is placed in byte ``i mod 8`` of word ``i / 8`` of the burst (byte 0 in bits 7 to 0). Each slot collects its bytes in a packing register and writes a word to the buffer only when it is full, or at the close of the burst, where the unused bytes of the last word are zero. A burst of ``len`` symbols has ``(len - 1) B`` LLRs and ``ceil((len - 1) B / 8)`` words.

The packing registers, write pointers, open-burst headers and open bits of the 32 slots of a lane are held in one two-port memory per lane, with a valid bit per slot in flops, so a slot that has not been written since reset reads as empty. Beats of one slot can follow each other in consecutive cycles, and the last two context writes are forwarded to a read that is still in flight.

The LLR buffer holds 256 words for each of the 64 slots (1,048,576 bits in two banks of 8,192 words) and works as one first-in first-out queue per slot. The size follows from the worst case in `Buffer sizing`_. Even-numbered words of a slot sit in bank 0 and odd ones in bank 1. The output reads consecutive words of a slot, so it alternates banks. A buffer write waits in an eight-word write queue while the output reads its bank, until the queue holds four words, and from then on the write takes the bank and the read waits. This is needed because both lanes together can complete up to 0.75 words per cycle for a short time when all slots close in the same block.

Buffer occupancy
----------------

Only a slot's own words count against its 256. A word is held from the beat that completes it until it is released, and the words of a burst are released as follows.

.. list-table::
   :header-rows: 1

   * - End of the burst
     - Words released
     - When
   * - Record queued with cause none
     - Each word of the record
     - When its LLR beat is transferred at the output, not when it is read from the buffer
   * - Record queued with cause saturation, no signal or overflow
     - Every word the burst stored
     - At its close beat
   * - Erase beat that ends the open burst
     - Every word the open burst stored
     - At that erase beat
   * - Record dropped because the record queue is full, whatever its cause
     - Every word the burst stored
     - At its close or erase beat
   * - Erase beat that matches no open burst
     - None
     -

A beat that completes a word tests the slot for space. For a beat that arrives at the input of ``bmcd_soft`` in cycle *t* the slot holds the words stored by its earlier beats, less the words released by its earlier close and erase beats, less its LLR beats transferred up to cycle *t* + 7. LLR beats transferred later still count. When the slot holds 256 words, the word is not stored and the burst is marked as overflowed. No later word of that burst is stored or tested. A burst whose LLR count is not a multiple of 8 completes its last word with its close beat, which takes the same test. That word is written only when the record is queued with cause none. An overflowed burst gets a header-only record with cause overflow unless an earlier cause applies (see `Causes`_).

Records
-------

A record is queued when its burst closes, or at once for an erase beat. A slot's burst is open from its open beat until its close beat, or until an erase beat whose descriptor has the open burst's frame number and start tick. Such an erase beat ends the burst. Its buffer words are released, its packing register is cleared and only the header-only record of the erase beat is queued, so the burst still has exactly one record. An erase beat that matches no open burst of its slot leaves the slot's state alone. Records enter the record queue in the order of their close and erase beats at the input of ``bmcd_soft``. Beats of lanes 0 and 1 in the same cycle are taken lane 0 first. The queue takes a record from each lane in the same cycle, so erase beats that both lanes send in every cycle, as for a time slot whose 64 entries all fail SECDED decoding, are queued in order and without loss. The record queue holds 384 records apart from the LLR buffer, so a header-only record never waits for buffer space. A record with cause plan error may take any place, while records with every other cause share 256 places. The other 128 are kept for plan-error erasures, because these reach the queue ahead of their time slot (see `Decoder stall`_). A record keeps its place in the queue until its ``tlast`` beat is transferred, so the count includes the record being sent. A close or erase beat that arrives in cycle *t* finds the queue full when 384 records are queued and not completed by a ``tlast`` transfer up to cycle *t* + 7. A record whose cause is not plan error also finds it full when 256 records with causes other than plan error are queued and not completed by then. The records counted are those queued for close and erase beats that arrived before cycle *t*, and for a beat of lane 1 also the one queued for lane 0 in cycle *t*. Such a record is dropped. Its buffer words are released as the table in `Buffer occupancy`_ gives, ``stat_dropped`` counts it and ``stat_drop_event`` pulses for one cycle. Two records dropped in the same cycle give one pulse.

Every record is two header beats, followed by the LLR beats of a record without a cause. ``tlast`` is asserted on the last beat. The output fetches the next record from the queue while it sends the current one, so with ``m_soft_tready`` high header-only records leave at one beat per cycle.

.. list-table:: Header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - Slot
   * - 7:6
     - Rate code
   * - 9:8
     - Modulation
   * - 18:10
     - Length in symbols, 1 to 256
   * - 23:19
     - Time slot
   * - 31:24
     - Frame number
   * - 43:32
     - Terminal
   * - 46:44
     - Cause (``BMCD_CAUSE_*``)
   * - 47
     - Zero
   * - 55:48
     - Es/N0 code
   * - 59:56
     - Descriptor flags, with bit 2 also set when a symbol carried the coefficient-error mark
   * - 63:60
     - Zero

.. list-table:: Header beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - 17:0
     - Start tick
   * - 27:18
     - Number of LLRs that follow, 0 for a header-only record
   * - 31:28
     - Zero
   * - 40:32
     - Symbols with the saturation mark
   * - 63:41
     - Zero

LLR beat ``w`` carries word ``w`` of the burst.

Causes
------

A record made from an erase beat takes the fields of its descriptor, Es/N0 code 0, mark count 0 and the cause plan error (4) when the plan-error flag is set, else relock (5) when the relock flag is set, else plan error.

A closed burst gets the first cause that applies, in this order:

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Condition
   * - saturation
     - 3
     - Symbols with the saturation mark exceed ``cfg_sat_threshold``
   * - no signal
     - 2
     - Es/N0 code below ``cfg_esn0_threshold``
   * - overflow
     - 1
     - A word of the burst found the slot's buffer full
   * - none
     - 0
     - Otherwise, and the record carries its LLRs

Buffer sizing
-------------

The buffer is sized for full load at the highest rate with 8PSK, where each slot delivers 4 symbols (12 LLRs, 1.5 words) per 320-cycle block. The worst case is every slot ending a 256-symbol burst (255 data symbols, 765 LLRs, 96 words) in the same block, with the next 256-symbol burst following at once. The 64 records then leave one after another, and the slot drained last holds its 96 words until its first LLR beat is transferred, while its next burst keeps writing.

With ``m_soft_tready`` high a record occupies the output for its 2 header beats and 96 LLR beats, plus at most 5 cycles in the sequencer (2 while the previous record's last word reads leave the pipeline and up to 3 while the write queue empties), so 103 cycles at most. The slot drained last therefore transfers its first LLR beat within 6,819 cycles of the start of the block in which the bursts ended (63 records of 103 cycles, the closing block and the record's own lead), which is within 22 blocks. Its next burst has then delivered at most 88 symbols, the first of which is the differential reference, so at most 87 data symbols, 261 LLRs and 32 words. The peak is therefore 128 words, and ``smoke/soft`` ``full_load`` measures 127.

A decoder stall during these 6,819 cycles delays the slot drained last cycle for cycle, and its next burst grows by one word every 213 cycles. The slot stays within its 256 words as long as its first LLR beat leaves within 107 blocks (34,240 cycles), that is for a total stall of up to 27,421 cycles after the bursts end. The specification therefore allows ``m_soft_tready`` to be low for up to 27,000 cycles in total between the start of the block in which the bursts end and the transfer of the last record's first LLR beat, in one stall or in several, and no burst is then erased for overflow. Low cycles before that block do not count, because the previous round has drained by then. A stall that repeats every round is held to the same rule, and it must also leave the output the 6,819 cycles it needs per round. At an ``L_TS`` of 64, where a round is 20,480 cycles, a stall of up to 13,000 cycles per time slot meets both at any phase.

.. list-table:: Slot drained last, full load, 256-symbol 8PSK bursts ending in one block
   :header-rows: 1

   * - ``m_soft_tready``
     - Bound
     - Measured peak
     - Test
   * - High
     - 128 words
     - 127 words
     - ``smoke/soft`` ``full_load``
   * - High in 50% of cycles at random
     - 256 words
     - 156 words
     - ``smoke/soft`` ``full_load_half_ready``
   * - Low for 27,000 cycles from the first close
     - 256 words
     - 255 words
     - ``smoke/soft`` ``full_load_stall``
   * - Low for 33,000 cycles from the first close
     - above 256 words
     - 256 words and 50 overflow erasures
     - ``smoke/soft`` ``full_load_overstall``

At shorter time slots the bursts are shorter and the words a slot holds are fewer. At the smallest ``L_TS`` of 19 a burst has at most 76 symbols (29 words of 8PSK).

Decoder stall
-------------

``m_soft_tready`` low never stalls the datapath. While the output waits, the LLR buffer and the record queue fill, and their limits turn into erasure records and dropped records.

A decoder stall of up to ``2 * L_TS * 320`` cycles (12,160 cycles at the smallest ``L_TS`` of 19), counted from a moment when the record queue is empty, loses no record. Every planned entry gives one record, by the close of its burst or by an erase beat, and a slot has at most one entry per time slot. During a longer stall records are dropped and counted.

Within any window that long each slot queues at most four records with causes other than plan error, so the 64 slots queue at most 256 of them. A burst's record is queued after its time slot starts and before the end of the second time slot that follows, because its slot stays enabled for at most 234 ticks (9,360 cycles) after its time slot and post, the demodulator and the packer add less than 2,000 cycles. A fifth record of one slot would need five planned time slots in a row whose first burst closes late at rate code 2 and whose last closes early at a faster rate. That is possible only with ``L_TS`` of 19 or 20 and a decision lag ``L`` of 14 symbols or more. The rate guard after a rate code 2 burst (252 or 292 ticks) is longer than such a time slot, so the rate cannot change between two planned time slots in a row there.

An entry with an uncorrectable error is erased during the time slot before its own, and its plan-error record is queued no earlier than the start of that time slot. Every record of a slot's time slot ``t`` is therefore queued between the start of time slot ``t - 1`` and the end of time slot ``t + 2``, and the records that a slot queues within the window belong to at most six time slots. The 64 slots thus queue at most 384 records in all, which the whole queue holds.

The limit does not cover the erasure run after a re-lock, which queues the records of many time slots at once, so a stall of the stated length can then drop records.

The top-level test ``bad_input`` holds ``m_soft_tready`` low for exactly ``2 * L_TS * 320`` cycles while every slot of a four-time-slot plan carries bursts, in both builds, and fails if any planned burst lacks a record. It then holds it low for three times as long and checks that ``SOFT_DROPPED`` equals the number of planned bursts without a record. The ``smoke/soft`` tests ``stall_plan_error`` and ``stall_reserve`` fill the record queue within the stall limit.

Overflow erasures come earlier than drops when bursts are long, because a burst gets an overflow erasure rather than its LLRs when its own slot still holds undelivered words and the sum exceeds 256 words. The sizing above gives the stall that avoids them at full load.

Ports
-----

Lane 0 must carry only the slots whose bit ``LANE_BIT`` (a parameter, default 5) is clear and lane 1 only the others, as the demodulator guarantees, because each lane keeps the context of its own 32 slots.

.. code-block:: text

   bmcd_soft
     input                    s0_valid, s1_valid          stream from the demodulator, lanes 0 and 1
     input  [1:0]             s0_kind, s1_kind
     input  [5:0]             s0_slot, s1_slot
     input  [1:0]             s0_modulation, s1_modulation
     input  [31:0]            s0_current, s1_current
     input  [31:0]            s0_previous, s1_previous
     input  [2:0]             s0_decision, s1_decision
     input                    s0_last, s1_last
     input  [BMCD_DESC_W-1:0] s0_desc, s1_desc
     input  [7:0]             s0_esn0, s1_esn0
     input  [8:0]             s0_marked, s1_marked
     input                    s0_coef_error, s1_coef_error
     input  [11:0]            cfg_llr_scale
     input  [7:0]             cfg_esn0_threshold
     input  [8:0]             cfg_sat_threshold
     input                    stat_clear_records          one-cycle clear pulses, one per counter
     input                    stat_clear_overflow
     input                    stat_clear_no_signal
     input                    stat_clear_saturation
     input                    stat_clear_plan_error
     input                    stat_clear_relock
     input                    stat_clear_dropped
     output [31:0]            stat_records
     output [31:0]            stat_overflow
     output [31:0]            stat_no_signal
     output [31:0]            stat_saturation
     output [31:0]            stat_plan_error
     output [31:0]            stat_relock
     output [31:0]            stat_dropped
     output                   stat_drop_event
     output                   m_soft_tvalid
     input                    m_soft_tready
     output [63:0]            m_soft_tdata
     output                   m_soft_tlast

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Counts
   * - ``stat_records``
     - Records queued. A record counts when it enters the queue, so records that wait in the queue or are being sent are included
   * - ``stat_overflow``
     - Records queued with cause overflow
   * - ``stat_no_signal``
     - Records queued with cause no signal
   * - ``stat_saturation``
     - Records queued with cause saturation
   * - ``stat_plan_error``
     - Records queued with cause plan error
   * - ``stat_relock``
     - Records queued with cause relock
   * - ``stat_dropped``
     - Records dropped because the record queue was full

Counters behave as in the demodulator.

Reset
-----

Reset empties the record queue and every slot's buffer and packing register. ``m_soft_tvalid`` is low from the cycle reset is asserted until a record is ready after reset. A record that was partly sent when reset came is cut off, so the decoder must drop a record whose ``tlast`` it has not seen when reset is asserted. Bursts open at reset produce no record.

Verification
------------

The testbench in ``dv/smoke/soft`` drives both input lanes with bursts on up to 64 slots (QPSK and 8PSK, 1 to 256 symbols, erase beats with every flag combination, erase beats that end an open burst or name one just closed, and closes with the saturation and no-signal causes), four symbols per slot in every 320-cycle block unless a test says otherwise. It computes every LLR, header field, cause, overflow, drop and counter from this page and compares every output beat bit for bit. The two stall tests at the end place each beat at a fixed cycle and also check that the stall lasted exactly ``2 * L_TS * 320`` cycles, that the drop count is the one stated and that every other planned record arrived. The space and queue tests use the transfer times it sees at the output with the seven-cycle rule above. Run it with ``scripts/run_tests.sh smoke/soft``.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic and ``m_soft_tready``
     - Result
   * - ``steady``
     - 300 blocks, ready high, counters cleared halfway
     - 692 records, no overflow, no drop
   * - ``random_ready``
     - Ready high in 60% of cycles
     - 453 records, no overflow
   * - ``slow_ready``
     - Ready high in 12% of cycles, bursts of 120 to 256 symbols
     - 358 records, no overflow, peak 223 words in one slot
   * - ``stall_overflow``
     - Ready low for up to 12,000 cycles at a time, long bursts
     - 424 records, 1 overflow erasure, no drop
   * - ``stall_drop``
     - Ready low for up to 30,000 cycles, bursts of 1 to 8 symbols
     - 856 records, 5,734 drops
   * - ``full_load``
     - Every slot ends a 256-symbol 8PSK burst in the same block, three times, ready high
     - 192 records, no overflow, peak 127 words in one slot
   * - ``full_load_half_ready``
     - As ``full_load``, ready high in 50% of cycles
     - 192 records, no overflow, peak 156 words
   * - ``full_load_stall``
     - As ``full_load``, ready low for 27,000 cycles from the first close, then high
     - 192 records, no overflow, peak 255 words
   * - ``full_load_overstall``
     - As ``full_load``, ready low for 33,000 cycles from the first close, which must give overflow erasures
     - 192 records, 50 overflow erasures
   * - ``reset``
     - Reset in mid-block with records queued and bursts open, a beat in the first cycle after it
     - Records before the reset match up to the cut, all records after it match
   * - ``short_bursts``
     - Bursts of 1 to 4 symbols, ready 60%, scale 4,095
     - 8,183 records, 674 drops
   * - ``dense_slots``
     - Four slots per lane with 60 symbols per block, ready 10%
     - 390 records, 232 overflow erasures
   * - ``aborts``
     - Erase beats that end open bursts, and erase beats of bursts just closed, ready 40%
     - 759 records, 398 open bursts ended by erase beats, no overflow
   * - ``aborts_stall``
     - As ``aborts`` with long bursts and ready low for up to 12,000 cycles
     - 660 records, 277 open bursts ended by erase beats, no overflow, no drop
   * - ``stall_plan_error``
     - ``L_TS`` of 19, ready low for exactly 12,160 cycles from the first close. In the stall every slot closes a 19-symbol burst at rate code 2, one-symbol bursts at rate code 2 and 0, and gets the erase beats of two uncorrectable entries at the times plan issues them
     - 320 records, 128 of them plan-error erasures, all queued at once, no drop
   * - ``stall_reserve``
     - As ``stall_plan_error``, with 256 one-symbol bursts, then 4 more, then 128 plan-error erase beats, then 4 more
     - 384 records queued at once, the 8 records offered beyond the two limits dropped
   * - ``erase_both_lanes``
     - Ready high. Both lanes send a plan-error erase beat in every cycle for 128 cycles, as four issues of 64 uncorrectable entries in a row
     - 256 records in order, none lost or repeated, no drop, peak 197 records queued. Before the queue took two records per cycle, the soft checker found its staging FIFO overrun in this test
