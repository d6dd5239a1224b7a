Timing monitors and reports
===========================

Terminals correct their transmit clocks from the timing errors that the block measures on board. This page states the measurement that ``bmcd_tmon`` makes and the reports that ``bmcd_rpt`` forms from it. Neither unit is built yet, so the rules below are the specification that their design and tests will follow.

Synchronization pattern
-----------------------

Synchronization and acquisition bursts carry a pattern of symbols that alternates in sign every symbol (+a, -a, +a, -a, and so on). After the matched filter the pattern is the cosine ``a cos(pi (t - tau) / T)``, whose energy lies in two tones at plus and minus half the symbol rate. A 0.25 roll-off passes both tones, and the energy per symbol equals that of random data. An acquisition burst ends in a unique word of 32 symbols, given in the register description.

The bound on the RMS timing error of one burst of ``N`` pattern symbols at ``Es/N0`` is ``1 / (2 pi * 0.5 * sqrt(2 N Es/N0))`` of a symbol. For 128 symbols at 10 dB this is 0.63% of a symbol, so a single burst can meet the 1% limit of the requirements, and the limit applies to every burst.

Measurement
-----------

A monitor context takes the two matched-filter samples per symbol ``r_n`` (``n`` counts half symbols from the burst's first on-time sample) of the pattern part of the burst and forms the two tone sums

.. code-block:: text

   P = sum r_n * exp(-j pi n / 2)
   Q = sum r_n * exp(+j pi n / 2)

The timing fraction is ``tau / T = -arg(P * conj(Q)) / (2 pi)``, which lies in ``(-0.5, 0.5]`` of a symbol and is positive when the terminal is late. The carrier phase is ``(arg P + arg Q) / 2``, and the residual frequency is the change of the carrier phase between the first and the second half of the pattern. The angles come from one pipelined CORDIC shared by the eight contexts. A burst whose ``|P| + |Q|`` is below a programmable fraction of the expected magnitude is reported missed with cause no signal.

Acquisition bursts open their context 8 symbols before the planned start and close it 8 symbols after the planned end. A streaming correlator over the unique word tracks the peak across the ±8-symbol window, and the whole-symbol offset is the peak position. The fraction is then measured on the pattern at that offset. A peak below a programmable fraction of the window energy flags the burst as outside the window. The slot stays enabled, at the burst's rate, until the window has closed.

Contexts
--------

There are eight contexts. A context is allocated from an 8-bit free mask at the burst's opening marker and freed when its result is written, so a context never holds two bursts. If no context is free, the burst is reported missed with cause no monitor, and the count of such bursts is kept.

Reports
-------

``bmcd_rpt`` keeps two accumulator banks of 4,096 terminals, one for each of two alternating correction periods. A measurement goes to the bank of the period that holds its own burst's frame. For each terminal and period the bank holds the first fraction, the sum of wrapped differences of later fractions from it, the sum of residual frequencies, the measurement count and the missed count. A wrapped difference is reduced to ``(-0.5, 0.5]`` of a symbol before it is added, so fractions near the wrap average correctly. When a period closes, its bank is drained through the list of terminals touched in that period, and one report leaves for every terminal that had a synchronization burst planned in it. The average is the first fraction plus the sum of differences times a reciprocal from a table, wrapped again. Acquisition results leave at once, one record per acquisition burst.
