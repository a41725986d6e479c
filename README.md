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
  ranges, lane capacity and the 2,048-sample delay span.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one folder per unit, with `hbf_rtl.f` (synthesis) and `hbf_chk.f` (bound assertion checkers) |
| `dv/` | unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), test inputs (`dv/tests/cases`) and the planted-fault table (`dv/mutants`) |
| `doc/` | the specification in reStructuredText, starting at `doc/index.rst` |
| `sw/` | `hbf_regs.h`, the register header |
| `syn/` | synthesis and layout scripts |
| `scripts/` | the scripts behind the make targets |

## Building and testing

The tests need Verilator 5, Yosys with the slang frontend, slang, GCC and
Python 3 with NumPy and SciPy. ccache is used where it is installed. CI runs
`bash .ci/run` on a clean clone, which installs what it uses and ends with a
line `N passed, N failed`.

```
make ci            # lint and elab beside the tests, then the planted faults
make lint          # Verilator -Wall and slang on the full and reduced builds
make elab          # Yosys structural checks on the full and reduced builds
make test          # every unit testbench, the model check and every top-level test
make regress       # the same at seeds 1 to 4, every top-level test at full size
make unit-NAME     # one unit testbench in dv/unit/NAME (SEED=N)
make top-NAME      # one top-level test (SEED=N), at full size or SIZE=reduced
make mutants       # planted faults against the unit tests of their rows
make formal        # SymbiYosys proofs and their Verilator twins (run by make ci)
make model         # Murphi models of the compounding protocol, outside CI
make coverage      # line, branch and cover-point coverage, outside CI
make synth         # full-size synthesis and slow-corner timing, outside CI
make synth-unit-NAME  # one unit synthesized alone at full size, outside CI
make pnr           # layout of the units in PNR_FULL_UNITS, outside CI
make pnr-unit-NAME # one unit through the whole flow, outside CI
make gate-NAME     # a laid-out unit's netlist from X under Icarus
```

`make model` needs rumur (Debian package `rumur`). `make formal` needs
SymbiYosys with yices and bitwuzla, and the layout targets the OpenROAD flow
scripts in `FLOW_HOME`. Layout runs unit by unit, because the block and its
units are past 40,000 cells: `syn/config.mk` with `HBF_UNIT` and
`syn/unit.sdc` serve every unit.

The reduced build (`SIZE=reduced`: two channel groups, two engines, rings of
1,008 rows) has frames padded to 8 cycles, so its schedule is that of the
full size with idle cycles. Before the last first-bound and data-end changes
were merged, 21 of the 39 top-level tests passed there at seed 1, bit-exact
with the model on the point grid (`make top-NAME SIZE=reduced`); the known
issues list them and the causes of the others.

Every simulation starts from random initial state, seeded by `SEED`. Each
testbench is built once per size and rebuilt only when a source changed.
Top-level tests and their sizes are listed in `dv/tests/top_tests.txt`.

`bash .ci/run` installs the tools and runs the steps of `make ci`. In a clean
clone of this tree with an empty HOME, on the otherwise idle 8-core
development machine, it took 1,698 s: lint 124 s, elab 390 s and formal
587 s beside the tests, the unit builds 301 s, the full-size top-level build
1,158 s, the top-level tests 538 s, and the planted faults 592 s beside the
top-level build and tests. It reported 85 checks passed and one failed, the
listed `top-mixed64`, which now passes and has since left the failing-tests
table.

Every generated C++ file is compiled on its own and the testbench's processes
without optimization, which cut the compile of the top testbench's main
process from 946 s to 57 s of CPU time. The 30-minute budget on two cores is
still missed.
One run limited to two cores on the shared development machine (load average
about 21 on its 8 cores), in a clean clone of an earlier state of this tree,
gave these stage times before it was stopped:

```
env -i HOME= PATH=$PATH FULLSIZE_LOCK=<lock files> taskset -c 0,1 bash .ci/run
```

| Stage | Wall time |
| --- | --- |
| lint | 243 s |
| elab, reduced build | 575 s, 3,954 MB peak |
| elab, full build | stopped by the kernel at 13 GB for lack of memory (it needs about 15 GB) |
| 14 unit testbench builds and the model check | 1,595 s summed over two slots |
| full-size top-level build | 1,777 s after a wait for a shared build slot, 809 s of it verilation on one core |
| top-level tests | 31 of 38 done in 13 minutes when the run was stopped |
| planted faults, run alone on two other cores | 1,963 s (28 killed, m20 waived) |

## Measured results

Figures from the full-size design in simulation at seed 1, from the
planted-fault, Murphi, formal and coverage runs, from the synthesis of single
units at full size (ASAP7, slow corner, 3.0 ns, before placement) with the
settings of `make synth-unit-NAME`, and from the layout of one unit. The
output-accuracy figures and the preparation times were measured on the
changes that they concern before the final merge of this tree, and the CI run
above reran every test. The whole
block has not been synthesized.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| delay error against the double-precision round-trip delay, linear probe sweep | at most 0.0062 sample, mean 0.00098, mean magnitude 0.0021, over 13,002,936 weighted lane delays | 1/16 sample (0.0625) | `make top-delay_sweep` |
| delay error, linear, convex and phased probes, focused, plane and diverging transmits, depths to 16,384 | at most 0.0058 sample, mean 0.00054, mean magnitude 0.0020, over 2,208,307 weighted lane delays; 7,564,800 lane delays bit-exact with the model | 1/16 sample | `make top-geometry_sweep` |
| delay error, every probe kind and transmit mode, unit level | at most 0.0946/16 sample, mean magnitude 0.0326/16, over 10,767,360 lane delays, bit-exact with the reference | 1/16 sample | `make unit-dly` |
| output against the C model | bit-exact in every passing test that compares the DRAM image, and in `top-accuracy` | bit-exact | `make test` |
| output error below output RMS, fs/8, whole lines (points, speckle) | 56.8 to 62.2 dB, 51.5 to 56.7 dB, every depth band met | 50 dB | `make top-accuracy` |
| output error below output RMS, fs/4, whole lines (points, speckle) | 44.5 to 45.5 dB, 39.2 to 43.8 dB, 35 of 36 depth bands met (missed, worst band 39.2 dB) | 40 dB | `make top-accuracy` |
| 8 lines at 40 MS/s with compounding, 500 ns DRAM latency, write-ready low on 12,444 of 24,932 write cycles | no sample dropped, image bit-exact | no sample dropped | `make top-throughput` |
| lane idle cycles per event change beyond the sample-period slack, 64-event mixed sequence | 63 changes measured, worst 14, mean 4.8, no trigger skipped, image bit-exact | 64 | `make top-mixed64` |
| first seeds of an event, `prep_start` to `prep_done`, 1, 8 and 32 lines | 207, 700 and 2,394 cycles (linear, phased), 217, 711 and 2,413 (convex); checked against 250 + 71 (L - 1 + R) | none stated | `make unit-geom` |
| compounding protocol, message model and pipeline model | no error; 684,592, 501,828 and 643,221 states, and 95,612 with three angles; seven planted protocol faults each caught | no error | `make model` |
| formal proofs: AFE FIFO, output address guard, sum credits, sum result order, context allocator | all pass; credits and the five context allocator proofs (ownership, trigger binding and skips, preparation order, entry order and swap point, allocation within 16 cycles) in full, the others bounded at 28, 16 and 40 steps; each fails on its planted fault | pass | `make formal` |
| RTL lines and branches covered, unit tests and 18 reduced-size top-level tests | 99.7% and 99.5% after exclusions (98.4% and 98.2% without); 33 of 40 cover points hit (missed) | 90%, every cover point | `make coverage` |
| layout of `hbf_engine_seq` at full size | 4,904 cells, 46.4% used; setup +1,552.6 ps (slow) and +2,039.7 ps (fast), hold +8.3 and +24.2 ps; no unrouted net, no router DRC violation; netlist leaves reset with every control output known under Icarus from X | no negative slack | `make pnr-unit-hbf_engine_seq`, `make gate-engine_seq` |
| planted faults | 27 killed, m20 waived, m08 and m12 retired because their lines were rewritten (28 active rows of 30) | 30, at most two waived | `make mutants` |
| `hbf_dly` alone | 264,084 cells, 53,222 um2, 112 macros, +907 ps | no negative slack | `make synth-unit-hbf_dly` |
| `hbf_geom` alone, before its pipelined preparation | 273,802 cells, 47,039 um2, 48 macros, +305 ps | no negative slack | `make synth-unit-hbf_geom` |
| `hbf_xbar` alone | 158,864 cells, 20,770 um2, no macros, +1,779 ps | no negative slack | `make synth-unit-hbf_xbar` |
| `hbf_engine_seq` alone | 4,024 cells, 499 um2, no macros, +1,532 ps | no negative slack | `make synth-unit-hbf_engine_seq` |
| `hbf_iq` alone | 345,115 cells, 49,056 um2, 64 macros, +764 ps | no negative slack | `make synth-unit-hbf_iq` |
| `hbf_out` alone, before its newest-write guard | 44,777 cells, 12,437 um2, 28 macros, +1,199 ps | no negative slack | `make synth-unit-hbf_out` |
| `hbf_sum` alone | 60,000 cells, 9,101 um2, no macros, +1,559 ps | no negative slack | `make synth-unit-hbf_sum` |

`hbf_engine` as a whole has not been synthesized since its commands and
tracker RAMs were registered per lane. An earlier run missed 3.0 ns by
2,533 ps, every failing path through one unbuffered RAM address net that the
change removes.

## Known issues

`doc/known_issues.rst` lists the failing tests, the missed targets, the known
defects and what is not built yet. The main ones: one depth band of the
output-accuracy target at fs/4 is missed (39.2 dB against 40 dB); the
event-switch target holds only when an event runs long enough for the seeds
of the event after next (about 716 cycles); 21 top-level tests still run on
all-zero samples; CI does not fit 30 minutes on two cores and does not run
`make coverage`; 7 cover points are missed; the full-size synthesis has not
completed; and only one unit has been laid out.
