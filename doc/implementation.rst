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

After the flow, ``syn/pnr_report.tcl`` loads the final database and parasitics and prints cells and area without fillers, taps and decaps, routed and unrouted signal nets, and the worst setup and hold slack at each corner. ``scripts/pnr.sh`` then reads the router DRC report and the run time. A unit passes when every figure is present, no signal net is unrouted, the router reports no violation and no slack is negative. To read the reports of a finished run again, set ``REPORT_ONLY=1``.

Gate-level simulation
---------------------

``make gate`` runs two checks on the build S netlist.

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

Synthesis of build S (``make synth``, slow corner, 3,051 ps, data pins only) gave the figures below on the RTL that contains the per-bank write register of the ``bmcd_pfb`` sample buffer. Cells include the macros, and area includes the macro area.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um^2)
     - Macros
     - Worst setup slack (ps)
   * - ``bmcd_in``
     - 8,250
     - 994
     - 0
     - +792
   * - ``bmcd_pfb``
     - 248,631
     - 32,180
     - 0
     - +1,347
   * - ``bmcd_fft``
     - 41,116
     - 5,348
     - 0
     - +1,071
   * - ``bmcd_post``
     - 223,615
     - 39,646
     - 102
     - +1,198
   * - ``bmcd_vv``
     - 150,478
     - 24,338
     - 72
     - -237
   * - ``bmcd_tmon``
     - 168,172
     - 19,063
     - 0
     - +837
   * - ``bmcd_soft``
     - 80,285
     - 65,858
     - 30
     - +1,324
   * - ``bmcd_rpt``
     - 31,634
     - 57,569
     - 16
     - +837
   * - ``bmcd_plan``
     - 28,508
     - 3,909
     - 0
     - +1,572
   * - ``bmcd_csr``
     - 23,873
     - 16,975
     - 11
     - +1,450
   * - Block
     - 1,004,562
     - 266,043
     - 231
     - -237

The sample-buffer fanout from ``bmcd_in`` no longer limits the block. Three endpoints fail, all in lane 1 of the ``bmcd_vv`` front, with a total negative slack of 656 ps. The worst path runs from ``demod/lane1/front/_21276_`` to ``demod/lane1/front/_19693_``. It passes through the write and enable nets of the context RAM, which is 33 ``fakeram_32x46`` macros wide, so each net carries 33 macro pins. ABC maps the front without seeing those pins inside the RAM wrapper, and in lane 1 it drove both nets with ``INVx1`` cells (1,081 ps and 1,254 ps). Lane 0 has the same logic and passes with +1,295 ps. The enable, write and address of the context RAM in ``bmcd_pre`` now come from flops, which costs one cycle at each slot change. The same stage in ``bmcd_vv`` gave +1,075.8 ps for ``bmcd_vv`` synthesized alone (``scripts/synth.sh rtl/bmcd_s.f bmcd_vv``), but it moves the decisions of ``bmcd_vv`` off the schedule of its description, so it was taken out until the description and the model follow it. A second run of ``make synth`` for build S, on the final RTL of this release with that stage still in ``bmcd_vv``, gave 954,682 cells, 261,727 um^2, 231 macros and a worst setup slack of +792.1 ps with no failing endpoint. The worst path is then inside ``bmcd_in``. Per unit: ``bmcd_in`` +792, ``bmcd_pfb`` +1,347, ``bmcd_fft`` +1,048, ``bmcd_post`` +1,198, ``bmcd_vv`` +1,106, ``bmcd_tmon`` +870, ``bmcd_soft`` +1,358, ``bmcd_rpt`` +837, ``bmcd_plan`` +1,572 and ``bmcd_csr`` +1,450 ps.

The power estimate with default activity was stopped after the timing run, to free memory for other jobs. Build A has not been synthesized as a whole on this RTL, because its run was stopped twice to keep the shared machine from running out of memory. Its own unit, ``bmcd_pre``, synthesized alone from the build A file list (``scripts/synth.sh rtl/bmcd_a.f bmcd_pre``), gives 206,607 cells, 31,513 um^2, 70 macros and a worst setup slack of +738 ps.

The ``bmcd_csr`` figures in the table predate the plan upset injection, the held coefficient-error flag and the split of ``bmcd_csr`` into submodules. ``bmcd_csr`` synthesized alone with them (``scripts/synth.sh rtl/bmcd_s.f bmcd_csr``) gives 30,763 cells, 17,740 um^2, 11 macros and a worst setup slack of +1,383.8 ps, from ``PADDR`` into the APB slave. The coefficient memory takes 14,993 of the cells with its macros, including one flag per coefficient for the codewords under repair. The whole block has not been synthesized again.

Layout results (``make pnr``) are given per unit. Runtime is wall time on a shared machine.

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

An earlier build S netlist failed the reset check of ``make gate``. ``m_soft_tlast`` was unknown in the last reset cycle and in every cycle after it, because it came straight from the head word of the soft output FIFO, whose storage is not reset. Every other control output was known and low, and ``ID`` read 0x424D4344 without error. ``m_soft_tlast`` is now gated with ``m_soft_tvalid``. The macros print a warning at the first clock edge, before reset has reached their enables, and lose their contents, which is expected from an unknown start.

The reset check has not run on the netlist above. Icarus needs about 10 KB per cell to compile the netlist with the ASAP7 models (105 MB for ``bmcd_in`` alone), so about 10 GB for the block. The compile passed 8.2 GB and was stopped while a layout held 7 GB of the same machine. Run it alone with ``RESET_ONLY=1 scripts/gate.sh``.

The traffic check and ``make power`` have not been run on the whole netlist. Verilator parses every module of the files it is given, so a run on the 117 MB netlist takes 6.2 GB before it elaborates even the smallest unit. Verilated alone from its own file, ``bmcd_fft`` (41,116 cells) takes 1.0 GB, and ``bmcd_pfb`` (248,631 cells) should take about 6 GB at the same rate. A whole-netlist bench therefore has to give each unit its own Verilator run on its own file and link the results under the bench. Verilator's ``--hierarchical`` mode does not do that, because every block is verilated from the full file list. The netlist bench itself has been run on the RTL in place of the netlist, where it compares 303 records at full load and 28 records at 25% occupancy with the reference model without error.

``make power`` has been run for five of the ten units so far, on build S RTL of commit ``91dce45`` (the five units are the same in ``e83baf9``), with every pin of each unit annotated from its own gate-level run. The five units were netlists together in one run, and the other units were RTL. Both runs compared their records with the reference model without error (105 records at full load and 24 at 25% occupancy). The figures below are dynamic power (internal plus switching) in mW. Every unit carries its own synthesis, so the area figures above do not apply.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins annotated
     - Full load
     - 25% occupancy
     - Ratio
     - Largest part at 25%
   * - ``bmcd_in``
     - 27,464
     - 0.532
     - 0.526
     - 0.99
     - Combinational 0.285
   * - ``bmcd_fft``
     - 131,622
     - 3.215
     - 3.215
     - 1.00
     - Combinational 2.269
   * - ``bmcd_plan``
     - 99,789
     - 1.153
     - 1.167
     - 1.01
     - Sequential 1.150
   * - ``bmcd_csr``
     - 83,247
     - 6.251
     - 6.221
     - 1.00
     - Macros 4.954
   * - ``bmcd_rpt``
     - 108,954
     - 1.644
     - 1.644
     - 1.00
     - Sequential 1.643
   * - Sum of the five
     -
     - 12.796
     - 12.773
     - 1.00
     -

None of these units follows occupancy. In ``bmcd_csr`` the seven coefficient RAM macros draw 0.706 mW each, because the filter bank reads them in 32 of every 40 cycles at any occupancy. ``bmcd_rpt`` received no measurement in these runs, which carry data bursts only, so none of its 1.6 mW follows load. These runs were made before its measurement and record queues, which hold most of its flops, were put behind clock gates, so those flops were clocked in every cycle. Its queues and its control, engine, drain and counter flops have since been put behind clock gates (see the power section of the monitors page), and ``make power`` has not been run on that RTL.

``bmcd_tmon``, ``bmcd_soft``, ``bmcd_vv``, ``bmcd_post`` and ``bmcd_pfb`` have been synthesized alone but not yet run, so the block's ratio has not been measured yet. Their bench builds were stopped unfinished on a shared machine, after Verilator alone had run for 27 to 70 minutes and up to 4 GB per group. The five measured units took 25 minutes to verilate, 20 minutes to compile and 6 minutes to run both loads.
