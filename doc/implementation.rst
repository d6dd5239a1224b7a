Implementation
==============

The block is implemented on ASAP7 with one clock of 3,051 ps (327.68 MHz). You synthesize the whole block for timing and power, and lay it out unit by unit, because the full block is well past 40,000 cells. All four flows below run outside CI and read the PDK from the OpenROAD flow in ``$FLOW_HOME``.

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
     - Output folder
   * - ``make synth``
     - Synthesizes ``bmcd_top`` in builds S and A at the slow corner and times the data pins
     - ``build/synth/s``, ``build/synth/a``
   * - ``make gate``
     - Runs the build S netlist from unknown state in Icarus and a loaded beam through it in Verilator
     - ``build/gate``
   * - ``make power``
     - Reports dynamic power of the build S unit netlists at full load and at 25% slot occupancy
     - ``build/power``
   * - ``make pnr``
     - Lays out each unit in ``PNR_UNITS`` with the stock flow and checks the routed result
     - ``build/pnr/<unit>``

Constraints
-----------

``syn/constraints.sdc`` is shared by synthesis, power and every unit layout. It holds the clock and separate minimum and maximum delays on every other port. A unit port sees a neighbour's clock-to-output and the wire between the units, so inputs and outputs get 600 ps as the maximum and 30 ps as the minimum. The minimum is kept below the fast-corner clock-to-output, so hold checks on ports stay meaningful. Inputs are driven by a ``BUFx2`` and outputs carry 4 fF.

Before placement the reset is not buffered yet, so ``scripts/synth.sh`` sets a false path from ``rst_n`` and times the data pins only. The layout times every pin, reset included. There are no other timing exceptions.

Synthesis
---------

``scripts/synth.sh`` runs Yosys with ``read_slang`` and the slow-corner RVT libraries, keeps the hierarchy and maps the clock gate to ``ICGx1``. Arrays above 4,096 bits are fakeram and fakeregfile macros, which OpenSTA reads from their Liberty files. It prints cells, area and macros per unit and for the whole block, the worst setup slack per unit and for the block, and the start and end points of the worst path. Timing is reported before a second OpenSTA run estimates power, so the timing figures are available even when the power run is long. Without an activity file, that estimate uses a default toggle rate and counts gated clocks as free running, so ``make synth`` skips it (``SYNTH_POWER=0``). Take power figures from ``make power``.

``make synth`` runs builds S and A side by side and prints each log when both are done. A whole-block build peaks at 2.4 GB in Yosys and 3.2 GB in OpenSTA (``/usr/bin/time -v``), so the pair stays under 7 GB. To run one build, set ``SYNTH_BUILDS=s`` (or ``a``). Yosys takes about an hour per build on a loaded machine. Its largest shares are the two ABC passes (37%) and ``opt_clean`` (20%), because every module of the kept hierarchy is mapped and cleaned on its own.

Layout
------

``scripts/pnr.sh`` writes a ``config.mk`` per unit that names the unit as ``DESIGN_NAME``, lists the sources of the build file list without the macro simulation models and includes ``syn/config.mk``. The unit ``bmcd_pre`` takes its sources from the build A list. The flow runs with ``NUM_CORES`` at 3 unless you set it. The main settings are given below.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``
   * - Corners
     - ``WC`` for optimization, ``WC`` and ``BC`` for sign-off
   * - Macros
     - Every fakeram and fakeregfile LEF and Liberty file of the platform, halo of 2 um
   * - Utilization
     - 40% of the core, placement density 0.60
   * - Memory check
     - The flow's limit of 4,096 bits per inferred memory, raised to 4,352 bits for ``bmcd_rpt`` alone, whose drain holds a reciprocal table of 256 constants of 17 bits that the flow counts as a ROM

After the flow, ``syn/pnr_report.tcl`` loads the final database and parasitics and prints cells and area without fillers, taps and decaps, routed and unrouted signal nets, and the worst setup and hold slack at each corner. ``scripts/pnr.sh`` then reads the router DRC report and the run time. A unit passes when every figure is present, no signal net is unrouted, the router reports no violation and no slack is negative. To read the reports of a finished run again, set ``REPORT_ONLY=1``.

Gate-level simulation
---------------------

``make gate`` runs two checks on the build S netlist. Set ``GATE_BUILD=a`` for the build A netlist and ``RESET_ONLY=1`` for the reset check alone.

The reset check (``dv/gate/tb_bmcd_gate_reset.v``) runs in Icarus with the ASAP7 cell models and the macro models of ``rtl/macros``, so every flop and macro starts unknown. It holds reset for 8 cycles with all inputs known, then runs 100 cycles with a valid beam and reads the ``ID`` register. The run is short because Icarus evaluates every cell of the netlist in every cycle. It fails if a control output (``m_soft_tvalid``, ``m_soft_tlast``, ``m_report_tvalid``, ``m_report_tlast``, ``s_apb_pready``, ``s_apb_pslverr``, ``irq``) is unknown at the end of reset or in any later cycle, if one of them is high at the end of reset, or if ``ID`` reads wrong.

The traffic check (``dv/gate/tb_bmcd_gate_top.sv``) runs the netlist in Verilator under the top-level environment, with cell models built from the Liberty files and the clock gate model of the power bench. It loads the prototype, plans full-length bursts in every time slot of all 64 slots, runs until a frame after traffic starts plus 10,000 cycles, drains the pipeline and compares every record with the reference model, as the top-level ``full_load`` test does.

Power
-----

``make power`` takes its activity from gate-level runs of each unit inside an RTL top level. The whole-block netlist is too large for a Verilator build on a shared machine, so each unit is synthesized alone by ``scripts/synth.sh`` with the settings of ``make synth`` (slow corner, hierarchy kept) into ``build/power/synth``. The netlist bench (``dv/gate/tb_bmcd_gate_top.sv``) is then built with a group of units as netlists and every other unit as RTL. The groups are ``bmcd_in``, ``bmcd_fft``, ``bmcd_plan``, ``bmcd_csr`` and ``bmcd_rpt`` together, ``bmcd_tmon`` with ``bmcd_soft``, and ``bmcd_vv``, ``bmcd_post`` and ``bmcd_pfb`` alone. Set ``POWER_GROUPS`` to run a subset, for example ``POWER_GROUPS="vv post"``. The figures of the other groups are then taken from earlier runs in the same build folder. Set ``REPORT_ONLY=1`` to report the runs already in the build folder again, without synthesis or simulation, for example after a change to the report step.

Each group runs twice with seed 21, once with all 64 slots busy and once with 16 slots busy (every fourth slot, so they are spread across the band) and the other slots idle. Both runs draw the same full-load plan of two time slots of 24 units, with full-length bursts of random rate and modulation in every slot and time slot, and turn eight of its data bursts into synchronization and acquisition bursts, two in each class of slots ``s mod 4``. The 25% run then clears every slot but every fourth one, so a busy slot carries the same bursts at both loads and monitor bursts keep their share. The decoder is always ready. The clock runs at the real period, because OpenSTA scales activity by time. The SAIF is recorded over 10,000 cycles that start at the first frame start after one frame of traffic, and the run then compares every record received with the reference model.

Only the nets of the netlist modules are traced, because tracing every cell port took several times the memory. ``scripts/saif_cell_pins.py`` gives each cell and macro pin the activity of the net connected to it in the same run, since OpenSTA annotates the pins of cells and macros only. On a small netlist this gave the same power as a run that traced every cell port. The script also takes the opening time of the dump off ``DURATION`` and ``T0``, because Verilator 5.052 counts them from time zero even when the dump opens later.

OpenSTA reads each unit's netlist and SAIF with ``syn/constraints.sdc`` and reports its power. A unit fails when any of its pins has no activity from the run. Dynamic power is internal plus switching power, and the block's figure is the sum over the ten units, because ``bmcd_top`` contains only wiring. The check fails when a run, a figure or an annotation is missing, and when dynamic power at 25% occupancy is above 45% of dynamic power at full load.

Flops and macros behind a clock gate are charged with the activity of their gated clock. The gate outputs are traced like any other net, so ``scripts/saif_cell_pins.py`` gives the clock pin of every flop or macro behind a gate the toggle count of its gated clock. OpenSTA uses that SAIF activity for every pin behind a gate, with or without the clock of the SDC. Only the pins on the root clock net take their activity from the SDC clock, which equals the traced activity of ``clk``.

The synthesized netlist has no clock tree, so a gate that clocks a whole FIFO or sample bank drives thousands of flop clock pins with a transition of several ns (15 ns for the 2,389 flops behind ``meas_gate`` in ``bmcd_rpt``). OpenSTA limits the toggle density of a pin to about 1.6 divided by its transition time. A gated clock that runs in most cycles would then be charged for as little as a sixth of its toggles. ``scripts/power.sh`` therefore gives every clock-gate output the ideal transition of the root clock (0 ps) with ``set_assigned_transition``, as clock-tree synthesis would buffer these nets. OpenSTA already looks up the internal power of an ideal clock pin at the ideal transition, so only the limit changes.

The following checks were run with OpenSTA 3.1.0 and the ASAP7 Liberty files of ``make power``:

- A hand-made netlist of one ICGx1 with four flops behind it and one flop on ``clk``, with the gated clock running in 1,000 of 10,000 cycles. Every gated flop drew a tenth of the internal power of the ungated one, with and without the ``create_clock`` of ``syn/constraints.sdc``. With 2,389 flops behind the gate and the gated clock running in every cycle, a gated flop drew a sixth of the ungated one before the change and the same after it.
- The ``bmcd_rpt`` netlist of ``make power`` with SAIF files in which only the clocks toggle, through the ``report_unit`` step of ``scripts/power.sh``. The change leaves the figure as it was when the gated clocks run in no cycle or in a tenth of the cycles. When they run in every cycle, each queue flop now draws the power of a flop on ``clk``. The flop on ``clk`` is unchanged in every case.
- The ``bmcd_pfb`` netlist with the SAIF files of its gate-level runs. Before the change the clock pins of the 2,560 flops behind the two ``product_gate`` cells and ``taps_gate`` got 55% to 65% of their traced activity, and no other pin was limited. After it no pin of the unit has a transition above 1 ns, the combinational figure is unchanged, and one flop behind each of the other 1,240 gates and one flop on ``clk`` draw the same power as before.

The ``make power`` figures below were not rerun with this change.

Results
-------

Synthesis of builds S and A (``make synth``, slow corner, 3,051 ps, data pins only) ran side by side on the final RTL of this release (commit ``1588ddc``) with nothing else on the machine. Cells include the macros, and area includes the macro area. Yosys took 16 minutes for build S and 17 for build A, OpenSTA one minute or less, and the pair 18 minutes.

.. list-table::
   :header-rows: 2

   * - Unit
     - Build S
     -
     -
     -
     - Build A
     -
     -
     -
   * -
     - Cells
     - Area (um^2)
     - Macros
     - Slack (ps)
     - Cells
     - Area (um^2)
     - Macros
     - Slack (ps)
   * - ``bmcd_in``
     - 8,224
     - 992
     - 0
     - +792.1
     - 8,224
     - 992
     - 0
     - +792.1
   * - ``bmcd_pfb``
     - 205,651
     - 28,302
     - 0
     - +1,336.4
     - 205,496
     - 28,301
     - 0
     - +1,336.4
   * - ``bmcd_fft``
     - 44,115
     - 5,662
     - 0
     - +1,047.5
     - 44,115
     - 5,662
     - 0
     - +1,047.5
   * - ``bmcd_post``
     - 219,954
     - 39,857
     - 104
     - +1,203.6
     - 219,994
     - 39,858
     - 104
     - +1,205.0
   * - ``bmcd_vv`` / ``bmcd_pre``
     - 151,824
     - 24,445
     - 72
     - +1,156.6
     - 207,407
     - 31,571
     - 70
     - +631.7
   * - ``bmcd_tmon``
     - 164,653
     - 18,878
     - 0
     - +771.6
     - 163,956
     - 18,778
     - 0
     - +771.6
   * - ``bmcd_soft``
     - 65,225
     - 64,829
     - 32
     - +1,336.9
     - 65,365
     - 64,829
     - 32
     - +1,315.5
   * - ``bmcd_rpt``
     - 33,678
     - 57,866
     - 16
     - +844.2
     - 33,678
     - 57,866
     - 16
     - +844.2
   * - ``bmcd_plan``
     - 36,045
     - 4,732
     - 0
     - +1,545.5
     - 36,494
     - 4,786
     - 0
     - +1,545.5
   * - ``bmcd_csr``
     - 33,250
     - 19,302
     - 5
     - +1,430.2
     - 33,250
     - 19,302
     - 5
     - +1,430.2
   * - Block
     - 962,619
     - 264,964
     - 229
     - +771.6
     - 1,017,979
     - 272,108
     - 227
     - +631.7

No endpoint fails in either build, and the total negative slack is 0 in both. The worst path of build S lies inside ``bmcd_tmon``, from its job stage into the CORDIC (``tmon/jobs/_8476_`` to ``tmon/jobs/cordic/_17651_``), and that of build A in the back end of lane 1 of ``bmcd_pre`` (``demod/lane1/back/_8885_`` to ``demod/lane1/back/_8830_``), as before. ``bmcd_rpt`` now decides a beat's bank from its age with one subtraction and two compares against its counters of frame starts, instead of five subtractions of frame numbers, and its slack rose from +686.7 to +844.2 ps, so it no longer holds the worst path of build S. The slot fault of ``bmcd_plan_check`` taking the location first changes no path of note. The window context RAM controls of ``bmcd_vv`` come from flops, as those of ``bmcd_pre`` do, which took ``bmcd_vv`` from -236.9 ps before that stage to its present slack. The figures of ``bmcd_soft`` include its record queue of 384 places in two banks, and those of ``bmcd_post`` its erase blocks and its erasure path for descriptors of slots forced off.

Layout results (``make pnr``) are given per unit. Runtime is wall time on a shared machine. The table holds the units that reached a routed result.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um^2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Routed
     - Runtime
   * - ``bmcd_in``
     - 9,291
     - 1,170
     - +1,482.5
     - +32.2
     - +2,104.5
     - +20.2
     - 0
     - Yes
     - 105 min

The other units have not been laid out yet. The flow needs about 18 GB for 60,000 cells on ASAP7, so ``bmcd_soft``, ``bmcd_tmon``, ``bmcd_vv``, ``bmcd_pre``, ``bmcd_post`` and ``bmcd_pfb`` need a machine with more memory or a layout at reduced sizes.

The layout of ``bmcd_csr`` (``make pnr`` with ``PNR_UNITS=bmcd_csr`` and ``NUM_CORES`` at 4, on a copy of commit ``c633830``, whose ``bmcd_csr`` is that of the final RTL) took 25 minutes to global routing, which left no overflow on any layer and used 9% of the routing resources (M2 15%, M3 16%). Detailed routing then ran its first iteration in 50 minutes at a peak of 16.3 GB and left 12,781 violations, most of them on M2 at cell pins: 4,311 end-of-line keep-out, 1,294 shorts, 1,235 spacing and end-of-line, and 1,434 to recheck. The run was stopped in its second iteration so that the CI run had the machine, and resumed from global routing with ``NUM_CORES`` at 8 and nothing else running. The first iteration then took 22 minutes and the second 22 minutes, leaving 2,823 violations at a peak of 20.1 GB, and the run was stopped in the third iteration at the end of the working time. The falling count suggests that the router converges, but no routed figure exists. ``bmcd_rpt`` stopped in the flow's synthesis at its first start, before the memory check was raised for it, and ``bmcd_fft`` and ``bmcd_plan`` were not run.

Gate-level simulation
^^^^^^^^^^^^^^^^^^^^^

The reset check of ``make gate`` passed on the build S netlist of the synthesis above (``RESET_ONLY=1 make gate``, 962,619 cells, commit ``1588ddc``). Every control output was known and low at the end of reset and known in every later cycle, and ``ID`` read 0x424D4344 without PSLVERR. The Icarus compile and run took 2 minutes 0 seconds and peaked at 10.2 GB. The macro models warn at the first clock edge, before reset has reached their enables, that their contents are lost, which is expected from an unknown start. The same check passed on the build A netlist (``GATE_BUILD=a RESET_ONLY=1 make gate``, 1,017,979 cells) in 2 minutes 22 seconds at 10.9 GB.

The whole netlist has never been simulated in one traffic run. Verilator parses every module of the files it is given, so a build of the 112 MB netlist takes more than 6 GB before it elaborates the smallest unit, and a build of one unit with a netlist of 200,000 cells takes up to 6 GB and 45 to 60 minutes. The traffic check is therefore run unit by unit, by the runs of ``make power``: each unit of build S runs as its own netlist inside the RTL top level, at 64 and at 16 busy slots, and the bench compares the records that are complete at the end of the activity window with the reference model. All ten units of build S passed such a run on the final RTL of this release, with 62 records compared at full load and 15 at 25% occupancy in every run (`Power of this release`_). ``bmcd_pre`` of build A passed on RTL equal to the final one (``POWER_BUILD=a make power``, 120 and 30 records).

Power
^^^^^

The figures of this release are in `Power of this release`_ below. The table here is the earlier run, which led to the clock gates. ``make power`` ran on the RTL of commit ``c95830f``, before this release's clock gates and operand holds in ``bmcd_rpt``, ``bmcd_fft`` and ``bmcd_pfb``, the ``bmcd_vv`` context stage and the later fixes in ``bmcd_post``, ``bmcd_soft`` and ``bmcd_csr``. Each unit was synthesized alone, so the cell counts differ slightly from the table above. The groups ran in two waves of two or three side by side on this machine, with the report step of each rerun once the clock-gate transition fix above was in (``REPORT_ONLY=1``), which raised ``bmcd_pfb`` from 8.081 to 8.376 mW and ``bmcd_soft`` from 6.150 to 6.872 mW at full load. Figures are dynamic power (internal plus switching) in mW at full load and at 25% occupancy.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full load
     - 25% occupancy
     - Ratio
     - Full: sequential, combinational, clock, macro
     - 25%: sequential, combinational, clock, macro
   * - ``bmcd_in``
     - 0.537
     - 0.525
     - 0.98
     - 0.243, 0.293, 0.000, 0.000
     - 0.240, 0.285, 0.000, 0.000
   * - ``bmcd_pfb``
     - 8.376
     - 8.350
     - 1.00
     - 1.822, 6.244, 0.311, 0.000
     - 1.826, 6.214, 0.311, 0.000
   * - ``bmcd_fft``
     - 3.030
     - 3.015
     - 0.99
     - 0.795, 2.143, 0.093, 0.000
     - 0.798, 2.124, 0.093, 0.000
   * - ``bmcd_post``
     - 28.246
     - 9.958
     - 0.35
     - 7.161, 4.074, 0.835, 16.176
     - 3.641, 0.957, 0.252, 5.108
   * - ``bmcd_vv``
     - 24.253
     - 11.632
     - 0.48
     - 8.078, 2.101, 0.091, 13.985
     - 7.660, 0.509, 0.023, 3.441
   * - ``bmcd_soft``
     - 6.872
     - 2.552
     - 0.37
     - 2.253, 0.926, 0.212, 3.481
     - 1.434, 0.219, 0.060, 0.839
   * - ``bmcd_tmon``
     - 0.301
     - 0.208
     - 0.69
     - 0.197, 0.088, 0.015, 0.000
     - 0.146, 0.056, 0.006, 0.000
   * - ``bmcd_rpt``
     - 0.242
     - 0.239
     - 0.99
     - 0.234, 0.002, 0.001, 0.005
     - 0.237, 0.001, 0.001, 0.000
   * - ``bmcd_plan``
     - 1.156
     - 1.169
     - 1.01
     - 1.138, 0.004, 0.013, 0.000
     - 1.152, 0.004, 0.013, 0.000
   * - ``bmcd_csr``
     - 6.128
     - 6.100
     - 1.00
     - 0.862, 0.264, 0.040, 4.962
     - 0.862, 0.245, 0.040, 4.954
   * - Sum of the units run
     - 79.141
     - 43.747
     - 0.55
     -
     -
   * - Front end (``bmcd_in``, ``bmcd_pfb``, ``bmcd_fft``)
     - 11.943
     - 11.889
     - 1.00
     -
     -

The block draws 79.141 mW at full load and 43.747 mW at 25% occupancy, a ratio of 0.553 against the target of 0.45, so the target is missed. ``make power`` prints these sums and fails on the ratio. The front end draws 11.943 mW, 15.1% of full load, below the architecture's budget of 27%, and does not follow occupancy, as the architecture expects. The bench build of ``bmcd_post`` took 2 hours 30 minutes in Verilator beside the other work.

These parts do not follow occupancy, in order of their draw at 25% occupancy:

* ``bmcd_pfb`` and ``bmcd_fft`` (11.37 mW) filter and transform the whole beam at any load.
* ``bmcd_post`` draws 9.96 mW at 25% occupancy, 0.353 of its full load, with 3.64 mW in flops and 5.11 mW in macros. Its corner turn writes every slot of every block, because the slot enables arrive after the FFT has sent most of a block.
* The flops of ``bmcd_vv`` draw 7.66 mW at 25% occupancy against 8.08 mW at full load, so most of them are clocked whatever the slot enables say. Which of them has not been traced yet. Its context macros follow occupancy (3.44 against 13.99 mW).
* The coefficient macros of ``bmcd_csr`` (4.95 mW at both loads), which the filter bank reads in 32 of every 40 cycles. The memory has since moved to one wide macro, which is expected to save most of this (`Coefficient memory estimate`_).
* The flops of ``bmcd_plan`` (1.15 mW at both loads), which are clocked in every cycle.

``bmcd_soft`` follows occupancy (0.37), and so does ``bmcd_tmon`` (0.69) with its small draw. ``bmcd_rpt`` drew 0.24 mW at both loads, because the runs carry few monitor bursts. The clock gates and operand holds added to ``bmcd_rpt``, ``bmcd_fft`` and ``bmcd_pfb`` in this release are not in these figures.

Coefficient memory estimate
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``bmcd_pfb`` reads each of the 32 coefficient rows exactly once per tick and computes branches ``p`` and ``63 - p`` from that one read, so the memory is read in 32 of every 40 cycles, 262.1 million reads per second. The RAM wrapper holds the chip enable low and the macro clock gated in every cycle without a read or a write. Every fakeram of the platform has the same clock-pin internal power in its Liberty table, 1.345 pJ for the rising and again for the falling edge, so each clocked cycle costs 2.69 pJ per macro whatever its size. ``ce_in`` and ``we_in`` take 0.013 pJ per transition. The measured run mapped the 288-bit rows to seven ``fakeram_32x46`` macros, which gives 18.8 pJ per read and 4.94 mW, in line with the 4.95 mW that ``make power`` reported.

The rows are now split. The 256 data bits of the four codewords are read through one ``fakeram7_64x256`` (2.69 pJ per read, 0.71 mW), and the 32 check bits through a 1,024-bit flop array behind the same wrapper, whose words are clocked only when written. Two ``fakeram7_64x256`` for the whole row would take 5.38 pJ per read (1.41 mW), and the flop array adds 64 flop clock pins per read, well below 0.1 pJ. The expected saving is about 4.2 mW of the 6.13 mW that ``bmcd_csr`` drew, at both loads. This is an estimate from the Liberty tables and the read rate, not a ``make power`` figure, and ``make power`` has not been run since. Macro leakage drops from 0.90 to 0.13 mW (128.9 uW per macro), and macro area grows from 433 to 1,517 um2.

The flop banks of ``bmcd_csr`` that change only around an access are now behind clock gates, each enabled by ``~rst_n`` as well, so that reset reaches every gated flop. They are the APB slave, the interrupt, capture and clear-pulse flops and each of the 13 event counters, the access pipeline and the APB, upset and scrub state of both plan banks and the terminal table, and the APB, merge and repair state of the coefficient memory. By count these are about 2,400 of the unit's roughly 3,100 flops, so the gates are expected to save up to about 0.6 mW of the 0.86 mW that its flops drew. That figure is a count, not a measurement. The settings registers and slot enables, the scrub pacing counter, the coefficient row register that ``bmcd_pfb`` reads and the bank staging of the plan read ports stay on ``clk``.

Since these runs, the flop banks of ``bmcd_post`` and ``bmcd_soft`` that were clocked in every cycle sit behind clock gates that open only for their own work. In ``bmcd_post`` these are the unit, prefetch, phase, prepared-block and block registers of each lane schedule, the halfband and RRC delay lines (only for blocks at the rates that use them), the rotator's block settings, the descriptor intake stages and pending bits, the erasure entries and the lane erasure queues. In ``bmcd_soft`` they are every stage of the LLR pipeline, the packer stages and forwarding registers, the record staging, the queue pointers, the read pipeline, the LLR write queue, the output FIFO and the counters. Every gated register either changes only when its gate is open or is read only behind a valid bit, so no output changes. Only the corner turn of ``bmcd_post`` and some small control registers (valid bits, pulses, the read tracking of the intake and the macro controls of the RAM wrappers, 101 flops in the two units) remain on ``clk``.

``make power`` has not been rerun with these gates. As a proxy, the power bench ran on the RTL with seed 21 over the same 10,000-cycle window, and each flop was charged one event per edge of its clock, counted at every clock gate. The flops were counted by Yosys after ``proc`` and ``memory_map``. The count covers flops only, not macros or logic.

.. list-table:: Flop clock events per cycle, RTL power bench
   :header-rows: 1

   * - Unit
     - Flops
     - Before, 64 / 16 slots
     - Ratio
     - After, 64 / 16 slots
     - Ratio
   * - ``bmcd_post``
     - 52,440
     - 23,682 / 12,645
     - 0.53
     - 15,044 / 4,458
     - 0.30
   * - ``bmcd_soft``
     - 9,373
     - 6,516 / 3,858
     - 0.59
     - 1,632 / 431
     - 0.26

Power of this release
^^^^^^^^^^^^^^^^^^^^^

The figures of this release come from one ``make power`` build folder, and every unit in it is a netlist of the final RTL. ``POWER_GROUPS="post tmon vv" make power`` ran first, on a copy of commit ``3a98fa9``, whose ``bmcd_post``, ``bmcd_tmon`` and ``bmcd_vv`` are those of the final RTL, while tests of other work shared the machine. The copy was then brought to commit ``1588ddc``, and ``POWER_GROUPS="in,fft,plan,csr,rpt soft pfb" make power`` ran in the same folder, beside a CI run at lower priority, and printed the block sum over all ten units. The setup is the one described above, with seed 21. Every run passed its top-level test with its unit as a netlist and compared 62 records with the model at full load and 15 at 25% occupancy. With ``JOBS`` at 5 or 6 the bench builds took 56 minutes for ``bmcd_post``, 45 for ``bmcd_vv``, 15 for ``bmcd_pfb``, 10 for the group of five, 9 for ``bmcd_tmon`` and 6 for ``bmcd_soft``, and each pair of runs 1 to 3 minutes. Figures are dynamic power in mW.

.. list-table:: Dynamic power per unit, ``make power``, final RTL
   :header-rows: 1

   * - Unit
     - Full load
     - 25% occupancy
     - Ratio
     - 25%: sequential, combinational, clock, macro
   * - ``bmcd_in``
     - 0.537
     - 0.525
     - 0.978
     - 0.240, 0.285, 0.000, 0.000
   * - ``bmcd_pfb``
     - 8.261
     - 8.235
     - 0.997
     - 1.780, 6.146, 0.310, 0.000
   * - ``bmcd_fft``
     - 3.046
     - 2.972
     - 0.976
     - 0.752, 2.129, 0.091, 0.000
   * - ``bmcd_post``
     - 25.735
     - 6.562
     - 0.255
     - 1.393, 0.877, 0.237, 4.056
   * - ``bmcd_vv``
     - 21.082
     - 5.270
     - 0.250
     - 1.115, 0.507, 0.208, 3.441
   * - ``bmcd_soft``
     - 4.896
     - 1.197
     - 0.245
     - 0.154, 0.170, 0.039, 0.835
   * - ``bmcd_tmon``
     - 0.301
     - 0.208
     - 0.693
     - 0.146, 0.056, 0.006, 0.000
   * - ``bmcd_rpt``
     - 0.018
     - 0.011
     - 0.590
     - 0.006, 0.001, 0.004, 0.000
   * - ``bmcd_plan``
     - 0.052
     - 0.052
     - 0.991
     - 0.026, 0.004, 0.021, 0.000
   * - ``bmcd_csr``
     - 1.485
     - 1.454
     - 0.980
     - 0.366, 0.337, 0.032, 0.720
   * - Block
     - 65.412
     - 26.487
     - 0.405
     -
   * - Front end (``bmcd_in``, ``bmcd_pfb``, ``bmcd_fft``)
     - 11.844
     - 11.732
     - 0.991
     -

The block draws 65.412 mW at full load and 26.487 mW at 25% occupancy, a ratio of 0.405, so use case 4 meets its target of 0.45. The front end draws 11.844 mW, 18.1% of full load, within the architecture's budget of 27%, and does not follow occupancy. Every unit gives the figure of its last run on an earlier commit (``40d1b44``, ``aa6c0f0`` or ``30c31c2``) to within 0.01 mW, so the erase blocks of ``bmcd_post``, the frame-length lookups of ``bmcd_post`` and ``bmcd_tmon``, the zero-sum select of ``bmcd_vv`` and the age rule of ``bmcd_rpt`` add no measurable power at this activity. Against the run that led to the clock gates (commit ``c95830f``, 79.141 / 43.747 mW, 0.553) the block draws 13.7 mW less at full load and 17.3 mW less at 25% occupancy.

Most of that saving at 25% occupancy comes from the clock gates. ``bmcd_post`` fell from 9.958 to 6.562 mW with its flops from 3.641 to 1.393 mW and its macros from 5.108 to 4.056 mW, since the corner turn now skips idle slots. ``bmcd_vv`` fell from 11.632 to 5.270 mW and ``bmcd_csr`` from 6.100 to 1.454 mW. The operand holds of ``bmcd_pfb`` saved 0.12 mW at both loads. The context macros of ``bmcd_post`` and ``bmcd_vv`` (4.06 and 3.44 mW at 25% occupancy) and the front end (11.73 mW) are now most of the 25% figure.

``bmcd_pre`` of build A ran as a netlist inside the RTL top level of build A (``POWER_BUILD=a make power``) on commit ``baf3d28``, whose ``bmcd_pre`` is the same as that of the final RTL. Its time slots are 100 units long, because a preamble burst at rate code 2 needs more than the 24 units of build S, so its frames are four times as long and its plan differs from that of the build S runs. The unit alone synthesized to a worst slack of +662.3 ps. Its bench build took 36 minutes and 5.1 GB in Verilator, each run 3 minutes, and both runs passed with 120 and 30 records compared with the model.

.. list-table:: ``bmcd_pre``, dynamic power from ``POWER_BUILD=a make power``
   :header-rows: 1

   * - Unit
     - Full load (mW)
     - 25% occupancy (mW)
     - Ratio
   * - ``bmcd_pre``
     - 15.629
     - 3.975
     - 0.254

``bmcd_pre`` draws less than ``bmcd_vv`` at both loads (21.082 and 5.270 mW in the table above), on a different plan, so the two are not a like-for-like comparison. ``make power`` gives no block figure for build A, because it sums the units of build S only.

Continuous integration
^^^^^^^^^^^^^^^^^^^^^^

``.ci/run`` installs its packages and a Python environment, then runs ``make lint elab test formal coverage mutants`` in one call. The stages below were timed on a clean clone of commit ``b0a915c`` with an empty ``HOME`` and the default ``PARALLEL`` of 8, on this 8-core machine, at lower priority (``nice``) beside the ``make power`` bench builds and runs of ``bmcd_in``, ``bmcd_fft``, ``bmcd_plan``, ``bmcd_csr``, ``bmcd_rpt``, ``bmcd_soft`` and ``bmcd_pfb``. The whole run took 43 minutes and passed. Stage times are read from the log and the times of the files each stage wrote, to about 30 s. The commits after ``b0a915c`` change documents only.

.. list-table:: Stages of one ``.ci/run``
   :header-rows: 1

   * - Stage
     - Time
     - Result
   * - Packages, Python environment, ``make lint``, ``make elab``, the fixed-point model and table checks, and ``make test``, built with coverage for ``make coverage``
     - 24 min
     - 350 passed, 0 failed, and the two ``known_`` probes failed as listed
   * - ``make formal`` and ``make coverage`` (merge and report)
     - under 1 min
     - 6 of 6 proofs, 99.50% lines, 98.76% branches, 31 of 33 cover points hit and 2 at unit level
   * - ``make mutants`` (92 rows, 8 at a time, with the compiler cache)
     - 18 min
     - 87 killed, 3 proved equivalent by eqy, rows 22 and 28 survived as waived

The run of commit ``7e856c8`` took 28 minutes, 15 in the test stage and 12 in the mutant stage, beside one ``make power`` bench build. The run of commit ``038bf3f`` took 44 minutes, 23.5 in the test stage and 19 in the mutant stage, with nothing else running. The difference has not been traced to one change, so treat the 28 minutes as one reading rather than a settled figure.

The run before the compiler cache (commit ``4b02604``, 89 rows) took 52 minutes, of which 22 in the test stage and 28 in the mutant stage. Nearly all of the time is the tests of ``top_s`` and ``top_a`` and the mutant rows that build a whole bench for the first time.

``scripts/run_tests.sh`` stops a test after ``TEST_TIMEOUT`` seconds (3,600 by default). This limit only guards against a hung process, because every testbench ends on its own cycle watchdog, and it was raised from 1,200 s after ``top_a`` ``bad_input`` reached 1,200 s on a heavily loaded machine. In the run above the longest test took 309 s (``top_s`` ``known_relock_storm_lag``), and the longest that must pass 304 s (``top_a`` ``reject_entry_random``).

Nearly all of the test stage is spent in the tests of ``top_s`` and ``top_a``. A ``perf record`` profile of ``top_s`` ``full_load`` on a build without coverage put about 38% of the run in the evaluation of the RTL and its checkers, 19% in the trigger evaluation of the Verilator scheduler and 15% to 20% in the beam model of the testbench, which took about a quarter of ``top_a`` ``full_load``. The reference model, the scoreboards and the drivers took a few percent together, spread over many functions, none above 0.4%. The beam model summed the pulses of every active burst in every cycle, reading the taps and symbols from dynamic arrays, which Verilator keeps in a deque, through a class handle that it copies at every access. Each burst now copies its taps and symbols into fixed arrays when it goes on the beam (``bmcd_voice``), and the sum runs over them with the same products in the same order, so every beam sample is unchanged.

The table gives the CPU time (``perf stat``) of single tests. Both runs of a pair ran side by side, while a ``make power`` run and other builds and tests shared the machine (load average 9 to 16 on 8 cores), so the figures are longer than on an idle machine. Each pair printed the same results, line for line apart from the simulator's time report, including record counts, compared records, erasure and symbol counts and every ``MEASURE`` line.

.. list-table:: CPU time of single tests, each pair side by side
   :header-rows: 1

   * - Test
     - Builds compared
     - First
     - Second
     - Change
   * - ``top_s`` ``full_load``
     - Before and after the beam change
     - 142.0 s
     - 126.2 s
     - -11%
   * - ``top_s`` ``bad_input``
     - Before and after the beam change
     - 134.0 s
     - 124.3 s
     - -7%
   * - ``top_a`` ``full_load``
     - Before and after the beam change
     - 166.7 s
     - 138.2 s
     - -17%
   * - ``top_s`` ``full_load``
     - After the beam change, C++ at ``-Os`` and at ``-O2``
     - 138.8 s
     - 78.1 s
     - -44%
   * - ``top_s`` ``full_load``
     - Coverage builds after the beam change, ``-Os`` and ``-O2``
     - 158.4 s
     - 92.3 s
     - -42%
   * - ``top_s`` ``strobe_faults``
     - Before the beam change at ``-Os``, after it at ``-O2``
     - 169.6 s
     - 92.6 s
     - -45%
   * - ``top_a`` ``bad_input``
     - Before the beam change at ``-Os``, after it at ``-O2``
     - 453.3 s
     - 272.9 s
     - -40%

The beam change also applies to ``top_stim`` and ``model/slot/check``. All 11 of their tests printed the same results before and after it, and their summed wall times fell from 89 to 51 s and from 111 to 46 s on the shared machine. ``top_a`` ``min_slot`` printed the same results before and after as well.

Verilator compiles the model at ``-Os`` unless told otherwise. ``scripts/run_tests.sh`` now compiles the benches that hold the whole block (``top_s``, ``top_a``, ``smoke/top`` and ``top_loop``) at ``-O2`` (``OPT_FAST``), and the other benches keep ``-Os``, because their tests are shorter than their builds (``model/slot/check`` builds in 67 s and runs each test in 4 to 18 s). The two coverage builds of ``top_s`` in the table are built as ``make test`` builds them for ``make coverage``, and their runs wrote the same coverage file, byte for byte. The ``top_s`` coverage build took 279 s at ``-Os`` and 391 s at ``-O2``, and the build without coverage 406 s and 776 s. These builds did not run side by side (load average 9 to 15), so the ratio of their times is rough. ``top_a`` ``full_load`` on a build at ``-O2`` without coverage printed the same results as before the change.

``scripts/run_tests.sh`` also queues the tests of a bench ahead of the waiting tests of every bench listed before it, so the tests of ``top_s`` and ``top_a`` no longer wait behind unit tests whose builds ended earlier. ``bad_input`` and ``plan_rewrite``, the longest tests of ``top_a`` in an earlier run on a loaded machine, are listed first in its ``tests.txt``. ``make mutants`` runs one row per core unless ``MUTANT_JOBS`` is set. None of these changes alters a stimulus, a seed or a check. The stage times in the table above were measured with all of them in place.

Compiler cache and mutant order
"""""""""""""""""""""""""""""""

``scripts/run_tests.sh`` compiles the C++ of every build through ccache where it is installed (``OBJCACHE``), with the cache in ``BUILD_DIR/ccache``, and ``.ci/run`` installs the ``ccache`` package. Verilator groups its C++ files by the source files they come from, so a build after a one-line change recompiles only the files that the change reaches. The mutant rows share the cache of the main build folder. Each row still verilates and links its own mutated copy, and the cache returns only objects compiled from the same C++ with the same flags. The rows start with the eqy proofs, then the whole-block row, then one row of each bench in turn, so that the first row of a bench fills the cache for the others. With ``FIRST_FAIL=1`` the tests left after a failure are skipped at once.

On a sample of 23 rows run one at a time (``MUTANT_JOBS=1``) on a shared machine, the rows took 1,482 s before the change and 907 s after it, with the same outcome for every row. A row whose bench was already in the cache gained most (798 s to 342 s over 11 rows). Two benches run with ``COVERAGE=1`` wrote the same coverage files, byte for byte, with and without the cache. The CI run above was the first with the cache.
