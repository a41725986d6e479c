# Hornblende-BF

Hornblende-BF is a 128-channel digital receive beamformer for the front-end
ASIC of a medical ultrasound scanner, written in SystemVerilog. It takes
14-bit RF from eight AFE ports, aligns every channel to the transmit trigger,
forms up to 8 lines at 40 MS/s or 32 lines at 10 MS/s with delays to 1/128
sample and dynamic apodization computed on the fly in fixed point, and writes
RF or baseband I/Q to DRAM over AXI4, with coherent compounding of transmit
angles.

```
 afe[8] --> hbf_ingress --> hbf_store --> hbf_xbar --> hbf_engine x 8 --> hbf_sum --> hbf_iq --> hbf_out --> AXI4 master
 (frame     (CDC FIFOs,     (128 rings    (rotating    (hbf_dly,          (adder     (NCO,      (blocks,
  clocks)    alignment,      of 4,080      group        hbf_apod,          trees,     decimating compounding,
             offset, mask)   samples)      access)      hbf_interp)        merge)     FIR)       descriptors)
                                                           ^
 tx_trigger                                     hbf_geom --+ seeds and line setup
 AXI4-Lite --> hbf_ctl (registers, tables, event sequence, contexts, checker) --> irq
```

## Features

- Eight AFE ports on their own frame clocks of 10 to 40 MHz, each behind a
  Gray-pointer dual-clock FIFO with a reset handshake.
- Trigger alignment of all 128 channels, per-channel offset, channel mask,
  ADC test-pattern check and lost-clock detection.
- Rings of 4,080 readable samples per channel, each bank one ASAP7 macro
  with two samples per word.
- Delays computed per event from element-position tables, the line geometry,
  the transmit mode and a programmable speed of sound, tracked per sample
  in 1/32 unit with adds only and rounded once to 1/128 sample.
- 8-tap interpolation from two loadable tables of 17 rows, chosen per event,
  with a linear blend of neighbouring rows for the 3-bit sub-phase.
- Expanding aperture with a 256-entry window and a directivity cutoff, 40-bit
  accumulation and 24-bit RF.
- Baseband mixing and decimating FIR, line headers, compounding by
  read-modify-write and a frame-descriptor ring.
- An event sequence table of 64 entries with a shadow copy and a checker of
  ranges, lane capacity, the 2,048-sample delay span and the engine lag.
- A trigger hold-off that skips a trigger when the start delay predicted from
  the checker's figures of each entry would pass the entry's headroom, so a
  trigger sequence that runs too fast costs events and never a window.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one folder per unit, with `hbf_rtl.f` (synthesis) and `hbf_chk.f` (bound assertion checkers) |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), test inputs (`dv/tests/cases`), formal proofs (`dv/formal`), cover modules (`dv/coverage`), gate-level testbenches (`dv/gate`) and the planted-fault table (`dv/mutants`) |
| `doc/` | the specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | `hbf_regs.h`, the register header |
| `syn/` | synthesis and layout configuration and constraints |
| `scripts/` | the scripts behind the make targets |

## Building and testing

The tests need Verilator 5, Yosys with the slang frontend, slang,
SymbiYosys with yices and bitwuzla, GCC and Python 3 with NumPy and SciPy.
ccache is used where it is installed. CI runs `bash .ci/run` on a clean
clone, which installs what it uses and ends with a line `N passed, N failed`.

```
make ci            # lint, elab and formal beside the tests, the planted faults, then coverage
make lint          # Verilator -Wall and slang on the full and reduced builds
make elab          # Yosys structural checks: each unit at full size, the reduced top whole
make test          # every unit testbench, the model check and every top-level test at its CI size
make regress       # seeds 1 to 4, every top-level test at both sizes, and the long accuracy cases
make unit-NAME     # one unit testbench in dv/unit/NAME (SEED=N)
make top-NAME      # one top-level test (SEED=N), at full size or SIZE=reduced
make mutants       # planted faults against the unit tests of their rows
make formal        # SymbiYosys proofs and their Verilator twins
make coverage      # the unit and reduced-size tests, then the coverage report
make model         # Murphi models of the compounding protocol, outside CI
make synth         # every unit alone at full size and the top with its units as black boxes, outside CI
make synth-unit-NAME  # one unit synthesized alone at full size (SIZE=reduced for its reduced size), outside CI
make synth-top     # the top with its units as black boxes (SIZE=reduced for the reduced size), outside CI
make pnr           # every unit laid out at its layout size, outside CI
make pnr-unit-NAME # one unit through the whole flow (SIZE=reduced for its reduced size), outside CI
make gate-NAME     # a laid-out unit's netlist from X under Icarus
make synth-top-reduced  # the whole reduced top synthesized, for gate-top, outside CI
make gate-top      # a top-level test (GATE_TEST, smoke by default) on the reduced top's netlist under Verilator
make pnr-top-reduced  # the reduced top laid out whole with constraint.sdc and propagated clocks, outside CI
```

`make model` needs rumur (Debian package `rumur`), and the synthesis and
layout targets the OpenROAD flow scripts in `FLOW_HOME`.

Every simulation starts from random initial state, seeded by `SEED`. Each
testbench is built once per size and rebuilt only when a source changed, and
a change of the C model only relinks the top-level testbench. The unit and
reduced-size builds carry coverage, so `make ci` reports coverage from the
data of its own test runs. `dv/tests/top_tests.txt` gives the size at which
CI runs each top-level test: the tests that measure a target of the
128-channel block, or need eight engines, 32 lines or the full ring, run at
full size, and the rest at the reduced size (two channel groups, two
engines, rings of 1,008 rows, frames padded to the full-size length). A
test listed as `both` runs at each size. Every top-level test runs on echo data from the model (a point grid or speckle
with noise) and compares the DRAM image with the model bit for bit.

The CI run on two cores and its timing are described on the verification
page ("Continuous integration").

## Measured results

Figures at seed 1 from the simulations, proofs and runs named in the last
column. Synthesis figures are for single units at full size and for the top with
its units as black boxes (ASAP7, slow corner, 3.0 ns, before placement, with
the port budgets of the design page's register-boundary table), each on the
RTL of the commit named. Runs on commits before 957cbea had no clock
uncertainty, input drive or output load (synthesis page, "Clock and port
margins").

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| delay error against the double-precision round-trip delay, linear probe sweep | at most 0.0062 sample, mean 0.00098, mean magnitude 0.0021, over 13,002,936 weighted lane delays | 1/16 sample (0.0625) | `make top-delay_sweep` |
| delay error, linear, convex and phased probes, focused, plane and diverging transmits, depths to 16,384 | at most 0.0058 sample, mean 0.00054, mean magnitude 0.0020, over 2,208,307 weighted lane delays | 1/16 sample | `make top-geometry_sweep` |
| delay error, every probe kind and transmit mode, unit level | at most 0.0946/16 sample, mean magnitude 0.0326/16, over 10,767,360 lane delays, bit-exact with the reference | 1/16 sample | `make unit-dly` |
| output against the C model, every top-level test on echo data | bit-exact in every passing test, and in `top-accuracy` | bit-exact | `make test` |
| output error below output RMS, fs/8, whole lines (points, speckle) | 56.8 to 62.2 dB, 51.5 to 56.7 dB, every depth band met | 50 dB | `make top-accuracy` |
| output error below output RMS, fs/4, whole lines (points, speckle) | 44.5 to 45.5 dB, 39.2 to 43.8 dB, 35 of 36 depth bands met (missed, worst band 39.2 dB) | 40 dB | `make top-accuracy` |
| the same, 12 deeper cases, fs/8 | 55.3 to 64.1 dB, 52.1 to 59.5 dB, 89 of 90 bands met (missed, 49.1 dB, set by the 1/128-sample delay step) | 50 dB | `make top-accuracy TOP_ARGS=+long` |
| the same, 12 deeper cases, fs/4 | 42.7 to 45.6 dB, 37.1 to 44.7 dB, 88 of 90 bands met (missed) | 40 dB | `make top-accuracy TOP_ARGS=+long` |
| 8 lines at 40 MS/s with compounding, 500 ns DRAM latency, write-ready low on 12,578 of 25,066 write cycles | no sample dropped, image bit-exact, 1,040 compounded blocks compared | no sample dropped | `make top-throughput` |
| trigger hold-off, 95 triggers over compound sets, rate changes, a table swap, triggers short of the engine time, at the limit and one cycle past it, a trigger before the last window row and a stop of every frame clock | 7 triggers skipped by the hold-off, each predicted by the model; no line flagged `overrun`; image bit-exact (61,632 words at the reduced size, 244,864 at full size) | no window lost, every skip predicted | `make top-fast_trigger` (both sizes) |
| lane idle cycles per event change beyond the sample-period slack, 64-event mixed sequence | 63 changes measured, worst 15, mean 4.9, no trigger skipped, image bit-exact, 757 compounded blocks compared | 64 | `make top-mixed64` |
| readiness bound against the largest weighted window end, convex entry case | 495 frames, never short, lead at most 38 rows | never short | `make unit-engine` |
| delay-span and engine-lag rules of the register manual, as prototyped in C, against the exact span and lag of every weighted lane at every depth, 1,709 events at both sizes (96 geometry-sweep events, 800 random at each size, the quoted and review cases) | never below; span at most 21 rows above over the sweep and 88 (full) and 85 (reduced) over the random events, lag at most 12, 66 and 348 rows above; no event accepted whose exact windows are overwritten. The RTL applies both rules, and `make unit-ctl` and `make unit-ctl_reduced` find its verdicts and `CHECK_SPAN` equal to the prototype's | never below | `make -C dv/model span` |
| first seeds of an event, `prep_start` to `prep_done`, 1, 8 and 32 lines | 208, 697 and 2,377 cycles (linear, phased), 221, 710 and 2,390 (convex), 233, 722 and 2,402 (convex, every line crossing the focus); every line setup at least 18 cycles inside 250 + 71 (l + R) | none stated | `make unit-geom` |
| compounding protocol, message model and pipeline model | no error; 684,592, 501,828 and 643,221 states, and 95,612 with three angles; seven planted protocol faults each caught | no error | `make model` |
| formal proofs: AFE FIFO, output address guard, sum credits, sum result order, context allocator | all pass; sum credits and the five context allocator proofs in full, the others bounded at 46 (AFE FIFO, every synchronizer bit crossing with its own latency, at least two core edges per frame edge), 16 and 40 steps; each fails on its planted fault | pass | `make formal` |
| RTL lines and branches covered, unit tests and the reduced-size top-level tests of CI | 99.8% and 99.5% after exclusions; 56 of 57 cover points hit, `c_mix_below` listed as unreachable | 90%, every cover point | `make coverage` |
| planted faults | 30 active rows, 29 killed, m20 waived | 30, at most two waived | `make mutants` |
| `make synth` from an empty build folder, three runs side by side, RTL of d34bf7e | every unit but `hbf_ctl` met 3.0 ns, worst slack +233.6 ps (`hbf_geom`, its iterated CORDIC stage) to +342.4 ps, mostly registers driving their ports; the top with its units as black boxes 0.0 ps on the wire from `u_ctl` to `irq`, whose two budgets fill the period; `hbf_ctl`, changed since, in the next row; 92 min (synthesis page, "Results") | every unit, no negative slack | `make synth` |
| `hbf_ctl` alone, RTL of 9d8672b | 716,217 cells, 113,106 um2, 73 macros, +11.9 ps on its `ctl.tbl_data` output, +152.9 ps inside (the sag of the checker's interval sets); paths from `rst_n` to the AXI4-Lite valids and readies +1,130.7 ps; 46 min at 2.8 GB | no negative slack | `make synth-unit-hbf_ctl` |
| the top at the reduced size with its units as 17 black boxes, RTL of 360a5af (changed since) | 85,275 cells; worst path +0.0 ps on the wire from `u_ctl` to `irq`, whose two budgets fill the period; worst path into logic +1,034.2 ps in the engine's weight product | no negative slack | `make synth-top SIZE=reduced` |
| layout of `hbf_timebase` at full size, clock uncertainty and port loads of `syn/clocks.sdc` | 83 cells, 11.5 of 26.6 um2; setup +277.0 ps (slow) and +407.1 ps (fast), hold +61.2 and +22.9 ps; no unrouted net, no router DRC violation; netlist leaves reset with every control output known under Icarus from X | no negative slack | `make pnr-unit-hbf_timebase`, `make gate-timebase` |
| layout of `hbf_engine_seq` at full size, clock uncertainty and port loads of `syn/clocks.sdc` | 5,411 cells, 645 of 1,417 um2; setup +220.2 ps (slow) and +297.7 ps (fast), hold +68.6 and +4.2 ps; no unrouted net, no router DRC violation; netlist leaves reset with every control output known under Icarus from X | no negative slack | `make pnr-unit-hbf_engine_seq`, `make gate-engine_seq` |
| layout of `hbf_sum` at its reduced size (2 engines), commit 1709e7e | 24,751 cells, 3,085 of 5,773 um2; setup +202.1 ps (slow) and +428.4 ps (fast), hold +97.7 and +15.7 ps; 8,699 hold buffers; no unrouted net, no router DRC violation; netlist leaves reset with every control output known under Icarus from X | no negative slack | `make pnr-unit-hbf_sum SIZE=reduced`, `make gate-sum` |
| layout of `hbf_xbar` at its reduced size (2 groups, 2 engines), commit 1709e7e | missed: clock tree synthesis passed with 16,951 hold buffers for 7,937 registered inputs and no setup violation, then global routing stopped with 149 overflows | no negative slack, every net routed | `make pnr-unit-hbf_xbar SIZE=reduced` |
| layout of `hbf_out` at full size, RTL of cc602aa (the gate on `strm.ready` removed since), ports timed 150 ps later for its late clock tree (second attempt) | missed: hold -2.8 ps (fast) on 15 registered outputs of the AXI4 master, -10.7 ps in all; setup +116.0 ps (slow) and +149.0 ps (fast), hold +126.5 ps (slow); 62,329 cells and 28 macros, 13,946 of 31,019 um2; no unrouted net, no router DRC violation; paths from `rst_n` to the AXI valids and readies at least +1,160.5 ps; 90 min at 19.7 GB. The first attempt (e53e730, no lag) missed setup by 50.6 ps | no negative slack | `make pnr-unit-hbf_out` |
| layout of `hbf_interp` at one lane, commit e53e730 | missed: setup +101.0 ps (slow) and hold met after global routing, but detailed routing stopped at 10.8 GB at 30% of its first iteration | no negative slack | `make pnr-unit-hbf_interp SIZE=reduced` |
| layout of `hbf_apod` at full size, RTL and constraints of e11e41b (no clock uncertainty or port loads) | missed by 2 router DRC violations (M5 spacing between the `clk` pin and its two neighbouring pins at the die edge); 33,280 cells and 16 macros, 9,897 of 24,372 um2; setup +166.5 ps (slow) and +351.9 ps (fast), hold +48.9 and +23.0 ps; no unrouted net; 175 min at 12.5 GB; `make gate-apod` not run | no negative slack, no DRC violation | `make pnr-unit-hbf_apod` |

## Layout sizes

`make pnr` lays out every unit alone from `syn/config.mk` and
`syn/unit.sdc`. A unit of more than about 40,000 cells at full size is laid
out at a reduced size of its own parameters, with every pipeline stage kept
(`make pnr-unit-NAME SIZE=reduced`). The full size has 8 channel groups of 16
channels, 8 engines of 16 lanes and banks of 256 words.

| Unit | Layout size | Parameters |
| --- | --- | --- |
| `hbf_timebase`, `hbf_engine_seq`, `hbf_apod`, `hbf_geom`, `hbf_out` | full | |
| `hbf_ingress` | reduced | 1 channel group, 1 engine |
| `hbf_store` | reduced | 1 channel group, 1 engine, banks of 64 words |
| `hbf_xbar` | reduced | 2 channel groups, 2 engines |
| `hbf_dly` | reduced | 1 channel group, 1 engine |
| `hbf_interp` | reduced | 1 lane (`LANE_COUNT`) |
| `hbf_sum` | reduced | 2 engines |
| `hbf_iq` | reduced | 1 engine |
| `hbf_ctl` | reduced | 2 channel groups, 2 engines, banks of 64 words |

## Release status

This is not release 1.0. What stands between it and 1.0:

- The trigger hold-off loses about every second event in a run of short
  events triggered faster than their preparation allows, and keeps the whole
  engine time of an event cut by an early trigger (known issues).
- The walk of the configuration checker has its own pipelined units for every
  step, far more arithmetic than one time-shared datapath needs (known
  issues, "checker arithmetic").
- Whether the reach of an event covers every row that its engines wait for
  was not worked through, so a drop of the frame clocks' rate right after
  those rows may delay the next event's start (known issues, "reach of an
  event").
- `make synth` has not been run as one on the present RTL. Every unit and
  the top meet 3.0 ns on it from two runs (`make synth` on d34bf7e and
  `make synth-unit-hbf_ctl` on 9d8672b).
- `make pnr` has clean layouts of `hbf_timebase`, `hbf_engine_seq` and
  `hbf_sum` (reduced size) only, all on the present constraints. `hbf_xbar`
  needs about 17,000 hold buffers for its registered port inputs and then
  does not route, `hbf_out` misses hold at the fast corner by 2.8 ps on
  registered outputs (two attempts), its detailed routing needs about
  20 GB, and that of `hbf_interp` more than 10 GB (synthesis page,
  "Layout"). Every other unit must be laid out again on them. `hbf_ctl`
  and `hbf_geom` have no size parameter that brings them near 40,000
  cells, the block's ports have not been timed with propagated clocks
  (`make pnr-top-reduced`), and the reduced top has not run a test as a
  netlist.
- CI on two cores took about 67 minutes on a loaded machine, against the
  aim of 30 (verification page, "Continuous integration").

## Known issues

`doc/known_issues.rst` lists the failing tests, the missed targets, the known
defects, the missed cover points and what is not built yet, each with its
reason. The main ones are those above, one depth band of the output-accuracy
target at fs/4 (39.2 dB against 40 dB) and three of the long accuracy cases
(two at fs/4, one at fs/8 set by the 1/128-sample delay step in speckle),
and the event-switch target after a short event.
