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
| `bmcd_post` | Built, checked against the reference model at every rate | `dv/unit/post`, `dv/unit/post/lead4` |
| `bmcd_vv`, `bmcd_soft` | Built, checked in designer benches and through the top-level scoreboard | `dv/smoke/vv`, `dv/smoke/soft`, `dv/top_s` |
| `bmcd_tmon`, `bmcd_rpt` | Built, timing sweep on the monitor-level bench | `dv/unit/tmon`, `dv/smoke/tmon`, `dv/smoke/rpt` |
| `bmcd_plan`, `bmcd_csr` | Built, designer benches and top-level tests | `dv/smoke/plan`, `dv/smoke/csr`, `dv/top_s` |
| `bmcd_pre` (build A) | Built, designer bench and build A top-level bench pass | `dv/smoke/pre`, `dv/top_a` |
| `bmcd_top` | Builds S and A lint and elaborate clean and run their top-level tests | `dv/smoke/top`, `dv/top_s`, `dv/top_a` |

Everything that is not yet built or not yet meeting its figure is listed in [doc/known_issues.rst](doc/known_issues.rst).

## Features

- 64 slots of 5.12 MHz from one beam of 10-bit I and Q at 327.68 Msample/s, with a 1,024-tap prototype of 16-bit coefficients loaded over APB, rational 8/5 oversampling and a two-parallel radix-2^2 FFT.
- Per-slot phase correction, per-terminal frequency correction, two halfband stages and a root-raised-cosine matched filter (roll-off 0.25), time-shared over two lanes with slot contexts in SRAM and idle slots clock-gated.
- Carriers of 4.096, 2.048 and 1.024 Msymbol/s, differentially encoded QPSK and 8PSK.
- Build S: Viterbi-and-Viterbi phase estimation at a fixed decision lag, differential decoding and an Es/N0 code per burst. Build A: preamble timing, unique-word search, cubic Farrow interpolation and a decision-directed phase loop.
- Max-log LLRs packed into soft-burst records with headers and erasure records on a 64-bit AXI4-Stream port that may stall without stalling the datapath.
- Eight time-shared timing monitors on alternating-symbol bursts, acquisition search over ±8 symbols, and per-terminal timing reports for 4,096 terminals on a second 64-bit AXI4-Stream port.
- A double-buffered burst time plan of 64 slots by up to 32 time slots, checked at every commit and swapped only at frame start, with SECDED-protected plan, coefficient and terminal memories, a scrubber, counters and interrupts behind APB4.

## Measured results

Targets are the requirements' figures. Each figure names the make target and the test that measured it.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Adjacent-slot rejection, fixed-point model | at least 50 dB | 61.0 dB | `make fxp` |
| Channelizer error, fixed-point model | at most -54 dB | -92.4 dB | `make fxp` |
| Adjacent-slot rejection on the RTL output | at least 50 dB | 62.2 and 62.4 dB | `make test`, `unit/frontend` `rejection_1`, `rejection_2` |
| Timing RMS on single 128-symbol bursts at Es/N0 10 dB | at most 1% of a symbol | 0.676%, 0.675%, 0.687% at 4.096, 2.048, 1.024 Msymbol/s | `make test`, `unit/tmon` `sweep_rate0` to `sweep_rate2` |
| Acquisition offsets inside ±8 symbols in the right whole symbol | every burst | 160 of 160 | `make test`, `unit/tmon` `acquisition` |
| Worst setup slack at 3,051 ps, slow corner, before placement | at least 0 | `bmcd_in` +1236 ps, `bmcd_pfb` +262 ps, `bmcd_fft` +1075 ps | `make synth-frontend` |
| Worst setup slack of the other units, per unit | at least 0 | `bmcd_post` +1168 ps, `bmcd_vv` +992 ps, `bmcd_soft` +881 ps, `bmcd_pre` +776 ps, `bmcd_csr` +1470 ps, `bmcd_tmon` +795 ps | `scripts/synth.sh` per unit |
| Front-end power at full load | about 27% of the block, not yet decidable | 127.2 mW (in 4.9, pfb 72.8, fft 49.5), activity annotated on ports and clock gates only | `make synth-frontend` |
| DE-QPSK symbol error rate near 1e-2, full block, build S | within 1.0 dB of theory | 0.21 dB (1.43e-2 against 1.17e-2 at Es/N0 8.8 dB) | `make test`, `top_s` `ser_1e2` |
| DE-8PSK symbol error rate near 1e-2, full block, build S | within 1.5 dB of theory | 0.61 dB (2.10e-2 against 1.21e-2 at Es/N0 14.1 dB) | `make test`, `top_s` `ser_1e2` |
| Full load, 64 slots, random rate, modulation and length, ±5% offsets, residual frequency, AWGN, 200,000 cycles | every record bit exact, no record missing | 2,176 records bit exact, none missing | `make test`, `top_s` `full_load` |
| DE-QPSK loss in build A, preamble bursts at -4 to +4 symbols | within 2.0 dB | 0.66 dB at a symbol error rate near 5e-2 | `make test`, `top_a` `ser` |
| RTL line and branch coverage, exclusions with reasons in `dv/coverage/exclusions.txt` | at least 90% each | 98.9% lines, 98.7% branches | `make coverage` |
| Test-plan cover points bound to the top level | every point | 16 of 30 | `make coverage` |
| Formal proofs (FIFO order and loss, monitor ownership, plan swaps, soft output) | every proof closes | 6 of 6 by k-induction | `make formal` |
| Mutants killed or proved equivalent | 30, at most two waived | 26 killed, 2 proved equivalent by eqy, 2 waived as equivalent | `make mutants` |

The use cases that are not yet measured or not yet met are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, and Python 3 with NumPy and SciPy (`dv/fxp/requirements.txt`). The OpenROAD flow with the ASAP7 platform (`$FLOW_HOME`) is needed for `make elab` and `make synth`, which read its Liberty files.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `bmcd_top` in builds S and A |
| `make elab` | Yosys elaboration, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | The fixed-point model figures and table checks, then every unit, smoke and top-level testbench |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make coverage` | Line and branch coverage of the RTL over the testbenches |
| `make mutants` | The 30 one-line mutants in `dv/mutants/mutants.tsv`, each applied to a copy and run against its test, or proved equivalent by eqy |
| `make synth` | Synthesis, timing and power of `bmcd_top` on ASAP7 (outside CI) |
| `make synth-frontend` | Per-unit synthesis of the front end with activity from a loaded-beam simulation (outside CI) |

The test command, which `.ci/run` calls, is `make lint elab test formal coverage mutants`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, shared pieces in `rtl/common`, macro simulation models in `rtl/macros`, file lists `bmcd_s.f` and `bmcd_a.f` |
| `dv/` | Reference models, testbenches, bound checkers, the fixed-point model (`dv/fxp`), mutants, test inputs in `dv/tests/cases` |
| `doc/` | The specification and user guide in reStructuredText, starting at `doc/index.rst` |
| `syn/` | Synthesis constraints and the OpenROAD configuration |
| `sw/` | The C register header `bmcd_regs.h` |
