Registers and memories
======================

``bmcd_csr`` is an APB4 slave with a 32-bit data bus and a 16-bit byte address. It holds the control and status registers of every unit, the two plan banks, the coefficient memory, the terminal frequency table and the slot phase table. The plan banks, the coefficient memory and the terminal table are SECDED protected, cleared by a hardware sweep after reset and repaired by a background scrubber. The C header ``sw/bmcd_regs.h`` gives the same map.

APB transfers
-------------

Address bits 1:0 are ignored and PPROT is accepted but not used. A register access completes in its first access cycle, with no wait state, except a write that sets ``FLIP`` in ``PLAN_UPSET`` (see `Plan upset injection`_). A read returns the value the register held in the setup cycle, and a write takes effect at the end of the access cycle. A table access holds PREADY low until the memory has served it (see `Access order`_). PSLVERR is asserted with PREADY for the cases below, and a refused write changes nothing.

.. list-table:: Refused transfers
   :header-rows: 1

   * - Transfer
     - Outcome
   * - Any access to an address with no register or table word in the map, including offsets between the registers of a range
     - PSLVERR, read data 0
   * - A write to a read-only register
     - PSLVERR
   * - A table write with PSTRB other than 4'b1111
     - PSLVERR
   * - A write to the shadow bank, ``FRAME_CFG`` or ``PLAN_COMMIT`` while the shadow is locked
     - PSLVERR
   * - A write to ``PLAN_UPSET`` with ``FLIP`` set while the shadow is locked
     - PSLVERR
   * - ``FRAME_CFG`` with ``N_TS`` outside 1 to 32 or ``L_TS`` below 19
     - PSLVERR
   * - ``IN_CFG`` with ``DC_SHIFT`` outside 18 to 20
     - PSLVERR
   * - A table read that fails SECDED decoding with an uncorrectable error
     - PSLVERR, read data is the raw data bits

Register writes honour PSTRB byte by byte. The checks above are made on the merged value. Bits outside the fields listed below read 0 and ignore writes. A register marked clear on write is not read-only, so a write to it is never refused, and it clears the register whatever its data and byte strobes. Register reads have no side effect. A table read that finds a SECDED error is counted, raises its interrupt and is captured like any other read of the memory (see `Event counters`_).

Address map
-----------

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - Block registers
   * - 0x0100 to 0x01FF
     - ``bmcd_in`` registers
   * - 0x0200 to 0x02FF
     - Slot enables
   * - 0x0300 to 0x03FF
     - Demodulator and ``bmcd_soft`` registers
   * - 0x0400 to 0x04FF
     - ``bmcd_tmon`` and ``bmcd_rpt`` registers
   * - 0x0500 to 0x0FFF
     - Reserved, PSLVERR
   * - 0x1000 to 0x10FF
     - Slot phase table, 64 words
   * - 0x2000 to 0x27FF
     - Coefficient memory, 512 words
   * - 0x4000 to 0x5FFF
     - Plan shadow bank, 2,048 words
   * - 0x8000 to 0xBFFF
     - Terminal frequency table, 4,096 words

Block registers
---------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x424D4344
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - 0x00000100 (S), 0x00000101 (A)
     - Bit 0 set in build A, bits 15:8 version 1
   * - 0x008
     - ``FRAME_CFG``
     - RW, locked
     - 0x00400010
     - ``N_TS`` in 5:0, ``L_TS`` in 25:16. Shadow settings, committed with the plan
   * - 0x00C
     - ``FRAME_ACTIVE``
     - RO
     - 0x00400010
     - Settings of the current frame, same layout
   * - 0x010
     - ``PLAN_COMMIT``
     - WO, locked
     - 0
     - Write bit 0 as 1 to commit the shadow bank. Reads return 0
   * - 0x014
     - ``PLAN_STATUS``
     - RO
     - 0
     - See below
   * - 0x018
     - ``TIME_STATUS``
     - RO
     - 0
     - Bit 0 locked, bit 1 last expected strobe missing, frame number in 15:8, time slot in 20:16
   * - 0x020
     - ``INT_STATUS``
     - W1C
     - 0
     - Interrupt causes, see below
   * - 0x024
     - ``INT_ENABLE``
     - RW
     - 0
     - Same layout. ``irq`` is high while any enabled cause is set
   * - 0x028
     - ``ECC_INJECT``
     - RW
     - 0
     - Bit 0 inverts data bit 0 and bit 1 inverts data bit 1 of every codeword that APB writes to a SECDED table
   * - 0x02C
     - ``PLAN_UPSET_DATA``
     - RW
     - 0
     - Upset mask for data bits 31:0 of a stored plan entry
   * - 0x030
     - ``PLAN_UPSET_CHECK``
     - RW
     - 0
     - Upset mask for check bits 6:0 of a stored plan entry
   * - 0x034
     - ``PLAN_UPSET``
     - RW
     - 0
     - ``ENTRY`` in 10:0, the entry address ``64 t + s`` in the active bank. Writing bit 31 (``FLIP``) as 1 applies the masks to that entry. Bit 31 reads 0
   * - 0x080
     - ``SCRUB_PERIOD``
     - RW
     - 0x1000
     - Cycles between scrubber reads in 15:0, 0 stops the scrubber
   * - 0x084
     - ``MEM_STATUS``
     - RO
     - 1
     - Bit 0 reset sweep in progress
   * - 0x088
     - ``COEF_ERROR_ROW``
     - RO
     - 0
     - Last uncorrectable coefficient codeword, row in 4:0 and codeword in 9:8
   * - 0x08C
     - ``PLAN_ERROR_ADDRESS``
     - RO
     - 0
     - Last uncorrectable plan entry, entry address in 10:0 and physical bank in bit 11
   * - 0x090
     - ``TERM_ERROR_ADDRESS``
     - RO
     - 0
     - Last uncorrectable terminal word, terminal in 11:0

.. list-table:: PLAN_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``PENDING``
     - A commit is pending
   * - 1
     - ``PASSED``
     - The pending commit passed its check and waits for a cutoff
   * - 2
     - ``LOCKED``
     - The shadow bank, ``FRAME_CFG`` and ``PLAN_COMMIT`` refuse writes
   * - 3
     - ``TAKEN``
     - A commit was taken at the cutoff and the swap waits for the frame start. Set at the cutoff that takes the commit, when ``PENDING`` and ``PASSED`` clear
   * - 4
     - ``ACTIVE_BANK``
     - Physical bank active as software sees it
   * - 5
     - ``ERASING``
     - An erasure run is active
   * - 12:8
     - ``REJECT_CAUSE``
     - Causes of the last rejected commit, bit order as in the plan description
   * - 26:16
     - ``REJECT_ENTRY``
     - Entry address of the first entry at fault in the last rejected commit. For a rate-guard or build A gap fault it names the later burst of the pair, or the slot's entry in the last time slot for a pair across the frame edge. A monitor overload alone sets it to 0

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``COMMIT_DONE``
     - A committed plan becomes active at a frame start
   * - 1
     - ``COMMIT_REJECTED``
     - A commit fails its check
   * - 2
     - ``STROBE_MISSING``
     - An expected strobe did not come
   * - 3
     - ``STROBE_EARLY``
     - A strobe re-locked early
   * - 4
     - ``STROBE_LATE``
     - A strobe re-locked late
   * - 5
     - ``PLAN_UNCORRECTABLE``
     - An uncorrectable plan entry was read by issue, checker or scrubber
   * - 6
     - ``COEF_UNCORRECTABLE``
     - An uncorrectable coefficient codeword was read by pfb or the scrubber
   * - 7
     - ``TERM_UNCORRECTABLE``
     - An uncorrectable terminal word was read by post or the scrubber
   * - 8
     - ``ECC_CORRECTED``
     - Any read corrected a single-bit error
   * - 9
     - ``SWEEP_DONE``
     - The reset sweep finished
   * - 16
     - ``REPORT_DROPPED``
     - ``bmcd_rpt`` dropped a report record because its queue was full
   * - 17
     - ``RECORD_DROPPED``
     - ``bmcd_soft`` dropped a soft-burst record because its queue was full

Bits 15:10 and 31:18 of ``INT_STATUS`` and ``INT_ENABLE`` read 0 and ignore writes. A cause set by hardware in the same cycle as your write of 1 to it stays set.

Event counters
--------------

Every counter is 32 bits wide, resets to 0, counts each event once and stops at 0xFFFFFFFF. Access is clear on write. Any write clears it, and the events of the cycle of the clearing write are kept, so the counter then holds 1. ``CNT_PLAN_CORRECTED`` and ``CNT_PLAN_UNCORRECTABLE`` count reads of both plan banks and can hold 2.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x040
     - ``CNT_STROBE_MISSING``
     - Expected strobes that did not come
   * - 0x044
     - ``CNT_STROBE_EARLY``
     - Early re-locks
   * - 0x048
     - ``CNT_STROBE_LATE``
     - Late re-locks
   * - 0x04C
     - ``CNT_COMMIT_DONE``
     - Plans that became active
   * - 0x050
     - ``CNT_COMMIT_REJECTED``
     - Commits that failed their check
   * - 0x054
     - ``CNT_DESCRIPTORS``
     - Descriptors issued, erasures included
   * - 0x058
     - ``CNT_RELOCK_ERASURES``
     - Descriptors issued by erasure runs
   * - 0x05C
     - ``CNT_PLAN_CORRECTED``
     - Plan reads that corrected a single-bit error
   * - 0x060
     - ``CNT_PLAN_UNCORRECTABLE``
     - Plan reads with an uncorrectable error
   * - 0x064
     - ``CNT_COEF_CORRECTED``
     - Coefficient row reads that corrected at least one codeword
   * - 0x068
     - ``CNT_COEF_UNCORRECTABLE``
     - Coefficient row reads with at least one uncorrectable codeword
   * - 0x06C
     - ``CNT_TERM_CORRECTED``
     - Terminal reads that corrected a single-bit error
   * - 0x070
     - ``CNT_TERM_UNCORRECTABLE``
     - Terminal reads with an uncorrectable error

Reads by every agent count, the scrubber and APB included.

bmcd_in registers
-----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``IN_CFG``
     - RW
     - 0x00001201
     - ``DC_ENABLE`` in bit 0, ``DC_SHIFT`` in 12:8 (18 to 20, see the DC loop bandwidth in the channelizer description)
   * - 0x104
     - ``IN_GAIN``
     - RW
     - 0x00001000
     - ``GAIN`` in 15:0, 4096 is unity
   * - 0x108
     - ``IN_SAT_THRESHOLD``
     - RW
     - 0x00000008
     - Saturated samples per tick in 5:0
   * - 0x10C
     - ``IN_POWER``
     - RW
     - 0x00000010
     - ``WINDOW`` in 4:0. Values below 8 act as 8 and values above 20 as 20. Writing bit 8 as 1 restarts the power window and bit 8 reads 0
   * - 0x110
     - ``IN_SATURATED``
     - Clear on write
     - 0
     - Saturated input samples
   * - 0x114
     - ``OUT_SATURATED``
     - Clear on write
     - 0
     - Saturated output samples
   * - 0x118
     - ``BEAM_GAPS``
     - Clear on write
     - 0
     - Cycles without a beam sample
   * - 0x11C
     - ``POWER``
     - RO
     - 0
     - Mean power of the last window in 22:0
   * - 0x120
     - ``PEAK``
     - RO
     - 0
     - Peak power of the last window in 22:0

The three counters are kept in ``bmcd_in``. A write to one of them sends a one-cycle clear pulse, and the clear-versus-event rule of the event counters applies.

Demodulator and soft output registers
-------------------------------------

These registers drive the demodulator (``bmcd_vv`` in build S, ``bmcd_pre`` in build A) and ``bmcd_soft``. Their meaning is given in the demodulator and soft-output descriptions.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``DEMOD_CFG``
     - RW
     - 0x00000010
     - ``HALF_WINDOW`` (``L``) in 4:0. Values above 16 act as 16
   * - 0x304
     - ``SOFT_LLR_SCALE``
     - RW
     - 0x00000400
     - ``SCALE`` in 11:0, 4096 would be unity
   * - 0x308
     - ``SOFT_ESN0_THRESHOLD``
     - RW
     - 0
     - Es/N0 code in 7:0 below which a burst gets cause no signal. 0 turns the test off
   * - 0x30C
     - ``SOFT_SAT_THRESHOLD``
     - RW
     - 0x00000100
     - Marked symbols in 8:0 above which a burst gets cause saturation. 256 turns the test off
   * - 0x340
     - ``DEMOD_BURSTS``
     - Clear on write
     - 0
     - Data bursts started
   * - 0x344
     - ``DEMOD_ERASED``
     - Clear on write
     - 0
     - Erase beats sent to ``bmcd_soft``
   * - 0x348
     - ``DEMOD_MISSED``
     - Clear on write
     - 0
     - Pending data bursts replaced before their first symbol
   * - 0x34C
     - ``SOFT_RECORDS``
     - Clear on write
     - 0
     - Records queued
   * - 0x350
     - ``SOFT_OVERFLOW``
     - Clear on write
     - 0
     - Records queued with cause overflow
   * - 0x354
     - ``SOFT_NO_SIGNAL``
     - Clear on write
     - 0
     - Records queued with cause no signal
   * - 0x358
     - ``SOFT_SATURATION``
     - Clear on write
     - 0
     - Records queued with cause saturation
   * - 0x35C
     - ``SOFT_PLAN_ERROR``
     - Clear on write
     - 0
     - Records queued with cause plan error
   * - 0x360
     - ``SOFT_RELOCK``
     - Clear on write
     - 0
     - Records queued with cause relock
   * - 0x364
     - ``SOFT_DROPPED``
     - Clear on write
     - 0
     - Records dropped because the record queue was full

The reset of ``HALF_WINDOW`` is the longest lag, which the enable margins of the plan already allow for. Change it only while no burst is open. The reset thresholds turn both erasure tests off, so set ``SOFT_ESN0_THRESHOLD`` above the noise floor given in the demodulator description before you rely on the no-signal cause.

Monitor and report registers
----------------------------

These registers drive ``bmcd_tmon`` and ``bmcd_rpt``, whose measurement and report rules are given in the monitor description.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400
     - ``TMON_SIGNAL_LEVEL``
     - RW
     - 0x00000040
     - Least level per measured symbol in 15:0 (``cfg_signal_level``)
   * - 0x404
     - ``TMON_UW_THRESHOLD``
     - RW
     - 0x00000006
     - Least unique-word peak in 5:0 (``cfg_uw_threshold``)
   * - 0x408
     - ``RPT_PERIOD_FRAMES``
     - RW
     - 0x00000004
     - Frames per correction period in 7:0. 0 acts as 1 and values above 128 as 128
   * - 0x440
     - ``TMON_MEASURED``
     - Clear on write
     - 0
     - Measurement beats with cause 0 that are not flagged outside the window
   * - 0x444
     - ``TMON_NO_MONITOR``
     - Clear on write
     - 0
     - Markers that found no free monitor context
   * - 0x448
     - ``TMON_NO_SIGNAL``
     - Clear on write
     - 0
     - Measurement beats with cause no signal
   * - 0x44C
     - ``TMON_OUTSIDE``
     - Clear on write
     - 0
     - Acquisition bursts flagged outside the window
   * - 0x450
     - ``TMON_LOST``
     - Clear on write
     - 0
     - Missed markers lost because the miss queue was full
   * - 0x454
     - ``RPT_DROPPED``
     - Clear on write
     - 0
     - Report records dropped because the report queue was full
   * - 0x458
     - ``RPT_LATE``
     - Clear on write
     - 0
     - Synchronization measurements that found no open or undrained period
   * - 0x45C
     - ``RPT_LOST``
     - Clear on write
     - 0
     - Measurements lost because the report input queue was full

``RPT_PERIOD_FRAMES`` is sampled when a period opens, so a write takes effect from the next period. A period that has run its frames while the other bank has not yet been drained runs on into the following frames until that drain has ended (monitor description, section Drain).

The counters of the two sections above are kept in the units, like those of ``bmcd_in``. A write to one of them sends a one-cycle clear pulse in the cycle after the access, and the clear-versus-event rule of the event counters applies to that pulse. A read returns the count that the unit holds in the setup cycle of the transfer, so it includes every event that the unit counts from that cycle or earlier. The monitor description gives the cycle from which ``bmcd_tmon`` and ``bmcd_rpt`` count each event.

Slot enables
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200, 0x204
     - ``SLOT_FORCE_ON``
     - RW
     - 0
     - Slots 31:0 and 63:32 processed whatever the plan says
   * - 0x208, 0x20C
     - ``SLOT_FORCE_OFF``
     - RW
     - 0
     - Slots 31:0 and 63:32 never processed
   * - 0x210, 0x214
     - ``SLOT_ENABLE``
     - RO
     - 0
     - The ``slot_enable`` vector as it is driven now

``slot_enable`` is ``(plan_slot_enable | SLOT_FORCE_ON) & ~SLOT_FORCE_OFF``, registered once, so it lags the plan's vector by one cycle. Force off wins. ``bmcd_csr`` also drives ``slot_idle``, which is ``~(plan_slot_enable_early | SLOT_FORCE_ON)`` registered once, to ``bmcd_fft``. Force off does not enter it, and the slot processing description, section Idle slots in the front end, gives the reason. A burst keeps its own record only when its descriptor was not replaced and its slot is enabled in every unit from the one holding its start to the one holding its marker. Any other planned burst of a forced-off slot still gets one record, a header-only erasure with cause plan error, or one missed report (slot processing description, sections Descriptors that never switch and Erase blocks).

Tables
------

Every table word is read and written as one 32-bit APB word. Unused upper bits read 0 and are ignored on write.

.. list-table::
   :header-rows: 1

   * - Table
     - Word
     - Contents
     - Protection
   * - Slot phase
     - Slot ``s``
     - Phase word in 15:0, units of 2^-16 turn
     - None (flops)
   * - Coefficient
     - ``n`` from 0 to 511
     - ``h[n]`` in 15:0, two's complement
     - SECDED per codeword of 4 coefficients
   * - Plan shadow bank
     - ``64 t + s``
     - Plan entry as in the plan description
     - SECDED per entry
   * - Terminal frequency
     - Terminal ``m``
     - Signed frequency word in 15:0
     - SECDED per word

The prototype is symmetric, so only ``h[0]`` to ``h[511]`` are stored and ``h[1023 - n]`` reads as ``h[n]``. Row ``p`` of the coefficient memory holds the 16 coefficients of branch ``p``. Each row is 4 codewords of 4 coefficients, and codeword ``c`` of row ``p`` holds ``h[64 k + p]`` for ``k`` from ``4 c`` to ``4 c + 3``. ``bmcd_pfb`` reads each row once per tick and computes branches ``p`` and ``63 - p`` from that one read, so both branches of a tick always use the same contents of a row. Writing one coefficient reads the row, corrects it, replaces the coefficient, and writes the row back with new check bits.

A double-bit error in a codeword zeroes its 4 coefficients on the row port, asserts ``coef_error`` with that row, captures the row in ``COEF_ERROR_ROW`` and raises ``COEF_UNCORRECTABLE``. Every read does so until a coefficient of the codeword is written. A write of one coefficient takes the codeword as the row port reads it, so the coefficients of an uncorrectable codeword count as zero. The new coefficient is merged into those zeros and the codeword is encoded again. Later reads decode it without error, so ``COEF_UNCORRECTABLE``, ``CNT_COEF_UNCORRECTABLE`` and ``COEF_ERROR_ROW`` no longer see it, and the other three coefficients read as zero through APB and on the row port until you write them.

``coef_error`` is held longer, because the codeword still holds zeros that stand for lost coefficients. From the write that merges, every read of the row asserts ``coef_error`` until each of the four coefficients of the codeword has been written. The rules are these:

* The write that merges counts for its own coefficient. The other three count when they are written, in any order.
* A second write of a coefficient that has already counted adds nothing. A refused write counts for nothing.
* Writing the whole row (the 16 coefficients of branch ``p``) writes every codeword of the row, so it ends the flag of each.
* If a codeword under repair gets a new double-bit error, the next write into it merges into zeros again and the count starts over, so all four coefficients must be written after that write. A write with ``ECC_INJECT`` set counts for its coefficient like any other and can make such an error.
* Reset forgets every codeword under repair, and the sweep leaves the memory all zero and free of errors.

The first tick that uses a zeroed or rewritten codeword is the first that `Coefficient writes in traffic`_ gives for the write. The flag follows the same order. A read served after the write that merges carries it, and a read served after the last of the four writes does not. The polyphase filter implementation gives the step in which a tick reads each row.

Note that ``ECC_INJECT`` inverts bits 0 and 1 of the codeword's data, which belong to its first coefficient (tap ``4 c`` of row ``p``) whichever coefficient the write is for.

Write the shadow bank and commit it to change the plan. The active bank cannot be read or written through APB. Only the upset injection below reaches it.

Every read that finds an uncorrectable entry in the shadow bank counts it in ``CNT_PLAN_UNCORRECTABLE``, raises ``PLAN_UNCORRECTABLE`` and captures it in ``PLAN_ERROR_ADDRESS``. Only a checker read asserts ``check_error``, for the one cycle in which its data reaches the checker port, three cycles after its grant. Scrubber and APB reads of the entry leave ``check_error`` low.

Plan upset injection
--------------------

An uncorrectable plan entry can reach issue only through an upset in the active bank, because a commit with one is rejected. The upset injection lets you make that upset on purpose, so that you can test the plan-error path from the ports. It changes the stored codeword of one entry of the active bank (the bank that ``ACTIVE_BANK`` shows) in the macro, as a particle strike would, and leaves everything else to the normal read path.

You write the masks into ``PLAN_UPSET_DATA`` and ``PLAN_UPSET_CHECK``, then write ``PLAN_UPSET`` with the entry address in ``ENTRY`` and ``FLIP`` set. ``bmcd_csr`` reads the 39-bit codeword of that entry, inverts every bit whose mask bit is set, and writes the result back without computing new check bits. Bit ``i`` of ``PLAN_UPSET_DATA`` inverts data bit ``i`` and bit ``j`` of ``PLAN_UPSET_CHECK`` inverts check bit ``j``. The transfer holds PREADY low until the write is done, which takes at least 5 wait states and longer while issue reads take the bank. The read made by the injection is not decoded, so it is never counted, captured or corrected. ``ENTRY`` takes the written address, and the masks keep their values for the next injection. A write of ``PLAN_UPSET`` with ``FLIP`` clear only sets ``ENTRY``.

The next read of the entry decodes what the injection left, as below. An entry keeps the upset until it is written again, which is possible only once a later commit has made its bank the shadow bank, or until a reset sweep clears it.

.. list-table:: Outcome by number of inverted bits
   :header-rows: 1

   * - Inverted bits
     - Later reads of the entry
   * - None
     - The entry is unchanged
   * - 1, data or check bit
     - Single-bit error. Every read that finds it is corrected in flight, counts once in ``CNT_PLAN_CORRECTED`` and raises ``ECC_CORRECTED``. The scrubber writes it back corrected when it passes the entry
   * - 2, data or check bits
     - Uncorrectable. Every read that finds it counts once in ``CNT_PLAN_UNCORRECTABLE``, raises ``PLAN_UNCORRECTABLE`` and writes the entry address and the physical bank into ``PLAN_ERROR_ADDRESS``. An issue read gives a descriptor with ``PLAN_ERROR`` and ``ERASE``, so the slot and time slot of the entry get a header-only erasure record with cause plan error in every frame, even where the entry is empty. Only an issue read asserts ``issue_error``, in the cycle its data reaches the issue port. The scrubber counts the entry on every pass and leaves it, and neither its reads nor the checker's assert ``issue_error``
   * - 3 or more
     - The decoder of the common description decides from the syndrome. A zero syndrome reads as a clean entry with the inverted data bits, which nothing counts. A syndrome equal to the column of a data bit or of a check bit is corrected and counted as in the row for one bit, and the data bits issued then differ from those stored (a miscorrection). Any other syndrome is uncorrectable as in the row for two bits. An even number of inverted bits therefore always reads as uncorrectable or as clean

Note that after the next commit the entry lies in the shadow bank, which the checker reads in full. Write the entry again before you commit from that bank, or the commit is rejected with cause uncorrectable.

.. list-table:: Requests that meet the injection
   :header-rows: 1

   * - Request
     - Outcome
   * - A commit pending, or taken and waiting for the frame start (``LOCKED`` set)
     - The write with ``FLIP`` set is refused with PSLVERR and changes nothing, so an injection never reaches a bank under check or a bank about to change roles
   * - A cutoff or a frame start while the injection waits
     - No commit can be pending, so the cutoff takes none and no swap follows. The injection goes to the bank that was active at the write, and that bank stays active
   * - Issue reads, erasure runs included
     - An issue read always wins the port, and the injection waits for a free cycle. An issue read served after the injection's write decodes the upset entry and one served before it reads the old word. So every issue read made after the transfer completes sees the upset, and none made before the write of ``PLAN_UPSET`` began sees it
   * - Other APB transfers
     - None can meet the injection, because it holds the bus until its write is done. Shadow-bank writes and the checker's reads go to the other bank
   * - The scrubber
     - No write reaches the entry between the injection's read and its write. A scrubber write-back whose read came before the injection's write is dropped, because the injection counts as a write (see `Access order`_). A scrubber read served after the injection decodes the upset entry, so it can repair a single-bit upset before issue reads it. Write 0 to ``SCRUB_PERIOD`` first to keep the upset for issue
   * - The reset sweep
     - The injection waits with PREADY low until the sweep of the active bank ends, like a table access
   * - Reset
     - Reset abandons the injection. Its write may or may not have been made, and the sweep then clears both banks

Access order
------------

Each memory has one port, and requests that meet on it are served in the fixed order below. A request that loses waits, and APB waits with PREADY low. The unit read ports have no handshake and always win, so APB and the scrubber use the cycles they leave free. ``bmcd_pfb`` leaves 8 of every 40 cycles free.

.. list-table::
   :header-rows: 1

   * - Memory
     - Order, first served first
   * - Plan bank
     - Reset sweep, issue, upset injection, APB, checker, scrubber
   * - Coefficient memory
     - ``coef_req``, reset sweep, APB, scrubber
   * - Terminal table
     - ``term_req``, reset sweep, APB, scrubber
   * - Slot phase table
     - ``phase_req`` and a write never meet, because the table has a read port and a write port. An APB read waits for a cycle without ``phase_req``

The checker's grant is the one output of ``bmcd_csr`` that is not registered. ``check_grant`` is decided in the cycle of ``check_req`` from plan's registered ``check_req``, ``shadow_bank``, ``issue_req`` and ``issue_bank`` and from the APB state, through a few gates, and plan advances its walk on it in the same cycle. Issue reads have no handshake and win in the cycle they are made, so a registered grant would be promised a cycle before the issue read it yields to is known. The checker would then have to hold every request for two cycles, which halves its read rate, or plan would have to announce its issue reads one cycle ahead. The path is kept as it is and must be timed from the plan registers through ``bmcd_csr`` back to the plan registers.

A read returns the word as written by the last write served before it. So a unit read in the cycle between the two halves of a coefficient write returns the old row, and a read in any later cycle returns the new one. The scrubber writes a corrected word back only if no other write reached that memory between its read and its write-back, the write of an upset injection included. Otherwise it drops the write-back and repairs the word on its next pass.

Coefficient writes in traffic
-----------------------------

A coefficient write is a read-modify-write of one row. The row is read in a cycle without a row request from ``bmcd_pfb``, the new coefficient is merged, and the row is written back at least three cycles later, again in a cycle without a row request. If ``C`` is the cycle in which ``PREADY`` is high for the write, the row is written back in cycle ``C - 2``. ``ECC_INJECT`` is applied as it stands when the transfer starts.

Let ``B_n`` be the cycle in which the newest sample ``m_n`` of tick ``n`` is at the beam port. ``bmcd_in`` passes the sample on 5 cycles later, and ``bmcd_pfb`` then requests the 32 rows of the tick in the consecutive cycles ``B_n + 7`` to ``B_n + 38``. The write-back never falls inside such a run, so a tick reads either all its rows before the write or all of them after it, whichever row the write changed. The rule is therefore the same for every row:

- tick ``n`` uses the new contents when ``B_n >= C - 8``,
- tick ``n`` uses the old contents when ``B_n <= C - 41``,
- no tick has ``B_n`` between ``C - 40`` and ``C - 9``.

In steady traffic ticks are 40 cycles apart, and only cycles ``B_n + 39`` to ``B_n + 46`` are free for the write-back. ``C`` therefore always lies between ``B_n + 41`` and ``B_n + 48`` for some tick ``n``, and the write takes effect from tick ``n + 1``. After a re-lock the ticks can come closer, and the rule above still holds.

The rule applies to the codeword as well as to the coefficient. A write with both ``ECC_INJECT`` bits set makes its codeword uncorrectable, so tick ``n`` reads the codeword's 4 coefficients as zero with ``coef_error`` from the first tick with ``B_n >= C - 8`` of that write. The error ends at the first tick with ``B_n >= C - 8`` of the next write to any coefficient of the codeword without both ``ECC_INJECT`` bits, and from that tick the written coefficient has its new value and the other three are zero. Every tick that reads the codeword as uncorrectable carries the coefficient-error mark, and so does every tick that reads it while it is under repair, up to the first tick with ``B_n >= C - 8`` of the last of its four writes.

Reset sweep and scrubber
------------------------

After reset the sweep writes zero, which is a valid codeword, to every word of both plan banks, the coefficient memory, the terminal table and the phase table. ``MEM_STATUS`` bit 0 is set during the sweep, ``SWEEP_DONE`` is raised at its end, and it takes about 4,100 cycles while the unit ports are idle. Until the sweep of a memory ends, its unit read port returns zero with no error flag, issue reads of a plan bank return empty entries, and APB accesses to it wait. Register accesses are served at once.

The scrubber reads one word every ``SCRUB_PERIOD`` cycles, visiting plan bank 0, plan bank 1, the coefficient rows and the terminal table in turn. A word with a single-bit error is written back corrected. A word with an uncorrectable error is counted, raises its interrupt and has its address captured, and is left as it is.

Reset
-----

.. list-table:: Ports during reset and in the first cycle after it
   :header-rows: 1

   * - Port
     - Value
   * - ``PREADY``, ``PSLVERR``, ``PRDATA``
     - Low during reset. A transfer may start in the first cycle after reset
   * - ``irq``
     - Low
   * - ``slot_enable``
     - All low
   * - ``slot_idle``
     - All high
   * - ``coef_row``, ``coef_error``
     - Zero until the coefficient sweep ends
   * - ``term_freq``, ``term_error``, ``phase_word``
     - Zero until the sweep of each table ends
   * - ``cfg_*`` to ``bmcd_in``, the demodulator, ``bmcd_soft``, ``bmcd_tmon`` and ``bmcd_rpt``
     - The reset values of the registers. The clear and restart pulses are low

Verification
------------

The smoke bench in ``dv/smoke/csr`` drives ``bmcd_csr`` alone, with the unit ports driven by the bench, and the APB checker ``bmcd_csr_checker`` bound to it. Run it with ``scripts/run_tests.sh smoke/csr``.

.. list-table::
   :header-rows: 1

   * - Part
     - What it checks
   * - Reset and sweep
     - Outputs and unit settings during reset, a plan read in the first cycle after reset waiting for the sweep (2,051 wait states), reset values of the block, ``bmcd_in`` and unit registers
   * - Refusals
     - Every refusal in the table above, and reads and writes of the holes between the unit registers
   * - Tables
     - Plan shadow bank through APB and the issue port, all 32 coefficient rows, a corrected and an uncorrectable coefficient codeword, a write of one coefficient into the uncorrectable codeword (the other three read as zero and ``coef_error`` stays asserted), then the other three written one by one with the flag ending at the last, the terminal and slot phase tables
   * - Unit registers
     - Writable bits of every setting and the port it drives, every unit counter read through, and exactly one clear pulse on the right port in the cycle after each clearing write
   * - Interrupts and counters
     - ``REPORT_DROPPED`` and ``RECORD_DROPPED`` with their enables and ``irq``, bits 15:10 not writable, a cause and a counter that see their event in the cycle of the clearing write
   * - Slot enables
     - Force on and force off merged with ``plan_slot_enable``
   * - Plan upset injection (test ``upset``)
     - Reset values and writable bits of the three registers, one data bit and one check bit corrected and counted on each issue read, the same mask twice restoring the entry, two data bits, a data and a check bit and two check bits reaching the issue port as raw data bits with ``issue_error``, ``PLAN_ERROR_ADDRESS`` for both banks, the refusal while locked, ``FLIP`` without its byte strobe, the wait behind 60 back-to-back issue reads, a scrubber pass repairing each single-bit upset once, and an injection in the first cycle after reset waiting for the sweep
   * - Scrubber write-back after a write (test ``scrub_race``)
     - Plan and coefficient writes that reach the memory 1 to 3 cycles after a scrubber read of the same word, which must not be undone by the scrubber's write-back. The test fails if fewer than two such meetings per memory happen
   * - ``issue_error`` on issue reads only (test ``issue_error_scrub``)
     - A double-bit upset in the issued bank, found by a scrubber pass (counted and captured) with ``issue_error`` low in every cycle of the pass, then one issue read of the entry asserting it for exactly one cycle and counting once
   * - ``check_error`` on checker reads only (test ``check_error_scrub``)
     - A shadow entry written with both ``ECC_INJECT`` bits, found by a scrubber pass (counted and captured) and refused to an APB read with its raw data bits, with ``check_error`` low in every cycle of both. Then one checker read of the entry returns the raw data bits and asserts ``check_error`` for exactly one cycle and counts once, and a checker read of a clean entry after it leaves the flag low
   * - Coefficient repair (test ``coef_repair``)
     - ``coef_error`` held through taps written in random order, a tap written twice and a refused partial write, ending only with the fourth tap, the count starting over after a new double-bit error, a whole-row write ending the flags of two codewords, the flag ending with the first row read served after the last write, and reset clearing a codeword under repair
