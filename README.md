# Bluefish-MCD

Bluefish-MCD is a 64-slot multicarrier demultiplexer and burst demodulator for one uplink beam of a regenerative MF-TDMA satellite payload. It takes the beam at 327.68 Msample/s, splits it into 64 slots of 5.12 MHz, and demodulates coherent, differentially encoded QPSK and 8PSK bursts at 4.096, 2.048 and 1.024 Msymbol/s into soft decisions. It also measures each terminal's symbol-timing error for closed-loop bit synchronization. The RTL is Verilog-2005 for one clock on ASAP7.

```
beam --> bmcd_in --> bmcd_pfb --> bmcd_fft --> bmcd_post --+--> bmcd_vv (S) / bmcd_pre (A) --> bmcd_soft --> soft bursts (AXI4-Stream)
                                                           +--> bmcd_tmon --> bmcd_rpt --------------------> timing reports (AXI4-Stream)
frame strobe --> bmcd_plan (time base, plan, descriptors) --> post, demodulator, tmon, soft, rpt
APB4 --> bmcd_csr (registers, counters, interrupts, plan, coefficient and terminal memories)
```

## Status

| Unit | State | Own tests |
|---|---|---|
| `bmcd_in`, `bmcd_pfb`, `bmcd_fft` | Built, verified against the reference model bit for bit | `dv/unit/in`, `dv/unit/pfb`, `dv/unit/fft`, `dv/unit/frontend` |
| `bmcd_post` | Built, checked against the reference model at every rate, in both builds | `dv/unit/post`, `dv/unit/post/lead4` |
| `bmcd_vv`, `bmcd_soft` | Built, checked in designer benches and through the top-level scoreboard | `dv/smoke/vv`, `dv/smoke/soft`, `dv/top_s` |
| `bmcd_pre` (build A) | Built, every record compared with the build A model through the top-level scoreboard | `dv/smoke/pre`, `dv/top_a` |
| `bmcd_tmon`, `bmcd_rpt` | Built, monitor-level bench, and every timing report compared with the report model at the top level | `dv/unit/tmon`, `dv/smoke/tmon`, `dv/smoke/rpt`, `dv/top_s` |
| `bmcd_plan`, `bmcd_csr` | Built, designer benches and top-level tests | `dv/smoke/plan`, `dv/smoke/csr`, `dv/top_s`, `dv/top_a` |
| `bmcd_top` | Builds S and A lint and elaborate clean and run their top-level tests in one class-based environment | `dv/smoke/top`, `dv/top_s`, `dv/top_a`, `dv/top_loop` |

Everything that is not yet built, not yet measured or not yet meeting its figure is listed in [doc/known_issues.rst](doc/known_issues.rst). Most of the unit layouts are among them.

## Features

- 64 slots of 5.12 MHz from one beam of 10-bit I and Q at 327.68 Msample/s, with a 1,024-tap prototype of 16-bit coefficients loaded over APB, rational 8/5 oversampling and a two-parallel radix-2^2 FFT.
- Per-slot phase correction, per-terminal frequency correction, two halfband stages and a root-raised-cosine matched filter (roll-off 0.25), time-shared over two lanes with slot contexts in SRAM and idle slots clock-gated.
- Carriers of 4.096, 2.048 and 1.024 Msymbol/s, differentially encoded QPSK and 8PSK.
- Build S: Viterbi-and-Viterbi phase estimation at a fixed decision lag, differential decoding and an Es/N0 code per burst. Build A: preamble timing, unique-word search, cubic Farrow interpolation and a decision-directed phase loop.
- Max-log LLRs packed into soft-burst records with headers and erasure records on a 64-bit AXI4-Stream port that may stall without stalling the datapath.
- Eight time-shared timing monitors on alternating-symbol bursts, acquisition search over ±8 symbols, and per-terminal timing reports for 4,096 terminals on a second 64-bit AXI4-Stream port.
- A double-buffered burst time plan of 64 slots by up to 32 time slots, checked at every commit and swapped only at frame start, with SECDED-protected plan, coefficient and terminal memories, a scrubber, counters and interrupts behind APB4, and an upset injection that flips chosen bits of one stored word of the active plan bank, so that the plan-error path can be tested from the ports.

## Measured results

Targets are the requirements' figures. Each figure names the make target and the test that measured it. Use case 1 to 3, 5 and 6 figures come from `make test` on fixed seeds.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Adjacent-slot rejection, fixed-point model | at least 50 dB | 61.0 dB | `make fxp` |
| Channelizer error, fixed-point model | at most -54 dB | -92.4 dB | `make fxp` |
| Adjacent-slot rejection on the RTL output | at least 50 dB | 62.2 and 62.4 dB | `make test`, `unit/frontend` `rejection_1`, `rejection_2` |
| Full load, 64 slots, random rate, modulation and length, ±5% offsets, residual frequency, AWGN, monitor bursts, random backpressure on both outputs, 200,000 cycles | every record bit exact, none missing | 2,085 soft records bit exact, none missing, every timing report matching the model | `make test`, `top_s` `full_load` |
| DE-QPSK symbol error rate near 1e-2, build S | within 1.0 dB of theory | 0.18 dB | `make test`, `top_s` `ser_1e2` |
| DE-8PSK symbol error rate near 1e-2, build S | within 1.5 dB of theory | 0.53 dB | `make test`, `top_s` `ser_1e2` |
| Slot 0 alone (carrier at 0 Hz) at rate codes 0, 1, 2 | within 1.0 and 1.5 dB | DE-QPSK -0.35, 0.68, 0.21 dB; DE-8PSK 0.28, 0.56, 0.47 dB | `make test`, `top_s` `slot_zero_rate0` to `slot_zero_rate2` |
| Timing RMS of single 128-symbol bursts at Es/N0 10 dB, offsets swept over a symbol, monitor level | at most 1% of a symbol | 0.676%, 0.675%, 0.687% at rate codes 0, 1, 2 (256 bursts each) | `make test`, `unit/tmon` `sweep_rate0` to `sweep_rate2` |
| The same through the whole block, read from the report port | at most 1% of a symbol | 0.598%, 0.681%, 0.637% (32 bursts each) | `make test`, `top_s` `timing_sweep_rate0` to `timing_sweep_rate2` |
| Acquisition offsets inside ±8 symbols in the right whole symbol, outside flagged | every burst | 160 of 160 inside; ±8.5 to ±20 symbols all flagged; at the top level 12 of 12 inside and 28 of 28 outside | `make test`, `unit/tmon` `acquisition`, `acquisition_grid`, `top_s` `acquisition` |
| Closed loop, 256 terminals, correction period of 2 frames | every terminal within 5% of a symbol after three corrections, and held | 256 of 256 within 5% after three corrections and to the end of the run, worst 2.73%, at least 4 corrections each, 1,920 reports matching the model | `make closed-loop`, `top_loop` `closed_loop` |
| Plans rewritten at random points, strobes early, late and missing at random | one record per planned burst, under its own frame's plan | `plan_rewrite` every record bit exact; `strobe_faults` 4,004 records, none missing or doubled, causes as specified | `make test`, `top_s` `plan_rewrite`, `strobe_faults` |
| Build A, preamble bursts at -4 to +4 symbols, symbol error rate near 1e-2 | DE-QPSK within 2.0 dB, DE-8PSK within 2.5 dB of theory | DE-QPSK 0.41, 0.38, 0.44 dB; DE-8PSK 0.64, 0.71, 0.98 dB at rate codes 0, 1, 2 | `make test`, `top_a` `preamble_ser` |
| Build A full load, 200,000 cycles | every record bit exact, none missing | 594 records bit exact, none missing | `make test`, `top_a` `full_load` |
| LLR buffer, every slot ending a 256-symbol 8PSK burst in one block | no overflow erasure with the decoder ready | peak 127 of 256 words; 255 words after a 27,000-cycle stall | `make test`, `smoke/soft` `full_load`, `full_load_stall` |
| RTL line and branch coverage, exclusions with reasons in `dv/coverage/exclusions.txt` | at least 90% each | 99.50% lines, 98.76% branches (commit `b0a915c`) | `make coverage` |
| Test-plan cover points bound to the top level | every point | 31 of 33 hit at the top level; `acquisition_with_monitors_busy` and `sync_burst_missed_no_monitor` cannot be reached with a legal plan and are counted from `unit/tmon` `contexts` in the same run, with the reason in `dv/coverage/unit_level.txt` | `make coverage` |
| Formal proofs (FIFO order and loss, monitor ownership, plan swaps, soft output) | every proof closes | 6 of 6 by k-induction | `make formal` |
| Mutants killed or proved equivalent | 30, at most two waived | 92 rows, among them one per clock gate of `bmcd_pre` (rows 81 to 89), the `issue_error` and `check_error` rules, the erasure queue at 32 entries, the drain delay of `bmcd_rpt` (row 100), the location of a frame-edge fault in `bmcd_plan_check` (row 101), the saturating frame count of a `bmcd_rpt` period (row 102), the losses at the full `bmcd_rpt` input queue and `bmcd_tmon` miss queue, and a miscount of `stat_measured` caught by the exact counter reads (row 94). Each new row was killed by its test when it was added. The CI run of commit `b0a915c` killed 87 rows and proved 3 equivalent, with rows 22 and 28 surviving as waived with reasons | `make mutants` |
| Worst setup slack at 3,051 ps, slow corner, data pins only, per unit in the whole-block runs, final RTL of this release (commit `1588ddc`) | at least 0 | build S: `bmcd_in` +792.1, `bmcd_pfb` +1,336.4, `bmcd_fft` +1,047.5, `bmcd_post` +1,203.6, `bmcd_vv` +1,156.6, `bmcd_tmon` +771.6, `bmcd_soft` +1,336.9, `bmcd_rpt` +844.2, `bmcd_plan` +1,545.5, `bmcd_csr` +1,430.2 ps. Build A: `bmcd_pre` +631.7, the other units within 22 ps of build S | `make synth` |
| Worst setup slack of the whole block, same conditions and RTL | at least 0 | build S +771.6 ps (`bmcd_tmon` job stage into the CORDIC), build A +631.7 ps (`bmcd_pre`), no failing endpoint and total negative slack 0 in either | `make synth` |
| Cells, area and macros of the whole block, same RTL | none set | build S 962,619 cells, 264,964 um2, 229 macros; build A 1,017,979 cells, 272,108 um2, 227 macros | `make synth` |
| Front-end dynamic power at full load, estimate with activity on ports and clock gates only | none set alone; the architecture budgets the front end at about 27% of the block | `bmcd_in` 5.0, `bmcd_pfb` 35.1, `bmcd_fft` 36.1, together 76.2 mW, against 117.3 mW before the previous release's front-end changes, and not rerun since. OpenSTA propagates the activity of every other net, so only the relative cut is meaningful. The gate-level figures below are far lower | `make synth-frontend` |
| Unit layout, every net routed, no DRC, no negative slack at WC and BC | every unit | not run in this release. `bmcd_in` only (an earlier release): 9,291 cells, setup +1,482.5 / +2,104.5 ps and hold +32.2 / +20.2 ps at WC / BC, no violation. `bmcd_csr` (unchanged in this release) reached detailed routing with 2,823 violations left after two iterations and was stopped, with no routed figure. `bmcd_plan` stopped in detailed routing in an earlier release after 2 hours 20 minutes with about 1,900 violations left. `bmcd_rpt` and `bmcd_fft` not laid out | `make pnr` |
| Netlist from unknown state in Icarus, whole block, netlists of the `make synth` runs above | every control output known and low at the end of reset, `ID` read back | builds S and A pass (962,619 and 1,017,979 cells, 2.0 and 2.4 minutes, 10.2 and 10.9 GB) | `make gate` with `RESET_ONLY=1`, and `GATE_BUILD=a` |
| One top-level test on the synthesized netlist | passes | each unit as its own netlist inside the RTL top level, at 64 and 16 busy slots, with the records complete at the end of the activity window compared with the model: all ten units of build S on the final RTL (62 and 15 records each), and `bmcd_pre` of build A on RTL equal to the final one (120 and 30 records); the whole netlist does not fit one Verilator build | `make power`, `POWER_BUILD=a make power` |
| Dynamic power at 25% slot occupancy against full load, activity from gate-level runs of each unit inside an RTL top level | at most 45% | build S 40.5%: 65.412 mW at full load, 26.487 mW at 25% occupancy, every unit on the final RTL in one build folder. Front end 11.844 mW, 18.1% of full load. `bmcd_pre` of build A alone: 15.629 and 3.975 mW, 25.4%. Per-unit tables in the implementation notes | `make power`, `POWER_BUILD=a make power` |
| CI time of `.ci/run` on 8 cores | about 30 minutes | 43 minutes on this 8-core machine (commit `b0a915c`, at lower priority beside `make power` bench builds): the test stage 24 minutes (350 passed, 0 failed, two `known_` probes failed as listed), the mutants 18 minutes; 28 minutes for commit `7e856c8` beside one bench build. The stages are listed in the implementation notes | `.ci/run` |

Both `make synth` runs, both reset checks and every `make power` run of build S used the final RTL of this release. The `bmcd_in` layout ran on an earlier release's RTL. The use cases and figures that are not yet measured or not yet met are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, and Python 3 with NumPy and SciPy (`dv/fxp/requirements.txt`). The OpenROAD flow with the ASAP7 platform (`$FLOW_HOME`) is needed for `make elab` and the implementation targets, which read its Liberty files. Icarus Verilog is needed for `make gate`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `bmcd_top` in builds S and A, and the register header compiled as C99 and C++11 |
| `make elab` | Yosys elaboration, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | The fixed-point model figures and table checks, then every unit, smoke and top-level testbench |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make coverage` | Line and branch coverage of the RTL over the testbenches |
| `make mutants` | The one-line mutants in `dv/mutants/mutants.tsv`, each applied to a copy and run against its test, or proved equivalent by eqy once a control change has failed the same proof |
| `make closed-loop` | The closed timing loop of 256 terminal models through the whole block (outside CI, about half an hour) |
| `make synth` | Synthesis and timing of `bmcd_top` in builds S and A on ASAP7 (outside CI) |
| `make synth-frontend` | Per-unit synthesis of the front end with activity from a loaded-beam simulation (outside CI) |
| `make gate` | The synthesized netlist from unknown state in Icarus, and a loaded beam through it (outside CI) |
| `make power` | Dynamic power at full load and at 25% slot occupancy, from gate-level runs of each synthesized unit inside the RTL top level (outside CI) |
| `make pnr` | Layout of the units in `PNR_UNITS` with the stock OpenROAD flow, checked from its reports (outside CI) |

The test command, which `.ci/run` calls, is `make lint elab test formal coverage mutants`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, shared pieces in `rtl/common`, macro simulation models in `rtl/macros`, file lists `bmcd_s.f` and `bmcd_a.f` |
| `dv/` | Reference models, testbenches, bound checkers, the fixed-point model (`dv/fxp`), mutants, test inputs in `dv/tests/cases` |
| `doc/` | The specification and user guide in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Synthesis constraints and the OpenROAD configuration |
| `sw/` | The C register header `bmcd_regs.h` |
