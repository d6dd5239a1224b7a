Bluefish-MCD
============

Bluefish-MCD demultiplexes one uplink beam of a regenerative MF-TDMA payload into 64 slots of 5.12 MHz and demodulates the bursts planned in each slot. It runs on one clock at the beam's complex sample rate of 327.68 MHz. The beam enters as one complex sample per cycle with no backpressure, so the datapath never stalls. Backpressure exists only at the soft-burst and timing-report outputs, and buffers in front of them absorb it.

.. code-block:: text

   beam --> bmcd_in --> bmcd_pfb --> bmcd_fft --> bmcd_post --+--> bmcd_vv (S) / bmcd_pre (A) --> bmcd_soft --> soft bursts
                                                              +--> bmcd_tmon --> bmcd_rpt -----------------------> timing reports
   frame strobe --> bmcd_plan (time base, plan, descriptors) --> post, vv/pre, tmon, soft, rpt
   APB --> bmcd_csr (registers, counters, interrupts, plan, coefficient and terminal memories)

Two builds ship. Build S demodulates synchronized terminals with a Viterbi-and-Viterbi phase estimate. Build A replaces that demodulator with one for preamble bursts of unsynchronized terminals. Everything else is shared.

.. toctree::
   :maxdepth: 1

   interface
   registers
   timebase
   streams
   channelizer
   filters
   pfb_impl
   fft_impl
   post
   demod
   pre
   soft
   monitors
   plan
   common
   implementation
   verification
   verification_frontend
   design_review
   known_issues
