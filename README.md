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
make top-NAME      # one top-level test (SEED=N), at full size
make mutants       # planted faults against the unit tests of their rows
make synth         # full-size synthesis and slow-corner timing, outside CI
make synth-unit-NAME  # one unit synthesized alone at full size, outside CI
```

Every simulation starts from random initial state, seeded by `SEED`. Each
testbench is built once per size and rebuilt only when a source changed.
Top-level tests and their sizes are listed in `dv/tests/top_tests.txt`.

`bash .ci/run`, which installs the tools and runs the steps of `make ci`,
was run once limited to two cores, in a clean clone of an earlier state of
this tree, on the shared development machine at a load average of about 25 on
its 8 cores, so every figure below is slower than on an idle two-core machine:

```
env -i HOME= PATH=$PATH FULLSIZE_LOCK=/tmp/hbf-fullsize.lock taskset -c 0,1 bash .ci/run
```

That run did not give a complete figure, and it ended with 42 passed and 27
failed. Its full-size build waited for a lock that the machine's users
shared, and it was then stopped by the 20-minute limit that the test runner
applied to builds at the time (builds now have an hour), so none of the
top-level tests ran. The 30-minute budget on two cores is therefore not yet
shown. On 8 cores the full-size top-level build of the present tree took
about 25 minutes, most of it one compiler process on one group of generated
files.

| Stage | Wall time |
| --- | --- |
| tool installation (apt-get, pip) | 60 s |
| lint, elab (beside the builds) | 192 s, 556 s |
| 14 unit testbench builds and the model check, one after another on the other job slot | 1,606 s |
| wait for the full-size build lock | 1,300 s |
| full-size top-level build | stopped after 1,201 s |
| unit tests | 94 s for `unit-dly`, at most 17 s for each other |
| whole test stage | 2,596 s |
| planted faults (26 of 30 killed, m17 listed, m20 waived, m07 and m24 not judged while their test fails) | 2,247 s |
| whole run | 4,903 s wall, 3,525 s of CPU |

## Measured results

Figures from the full-size design in simulation, seed 1, from the `make ci`
run of this tree, and from the synthesis of single units at full size
(ASAP7, slow corner, 3.0 ns, before placement), run with the settings of
`make synth-unit-NAME` on a copy of the tree. The whole block has not been
synthesized and layout has not been run.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| delay error against the double-precision round-trip delay, linear probe sweep | at most 0.0062 sample, mean 0.00098, mean magnitude 0.0021, over 13,002,936 weighted lane delays | 1/16 sample (0.0625) | `make top-delay_sweep` |
| delay error, linear, convex and phased probes, all transmit modes, depths to 16,384 | at most 0.0946/16 sample, mean magnitude 0.0326/16, over 10,767,360 lane delays, bit-exact with the reference | 1/16 sample | `make unit-dly` |
| output against the C model | bit-exact in every passing test that compares the DRAM image, and in `top-accuracy` | bit-exact | `make test` |
| output error below output RMS, fs/8, whole lines (points, speckle) | 56.7 to 62.0 dB, 51.5 to 56.8 dB, every depth band met | 50 dB | `make top-accuracy` |
| output error below output RMS, fs/4, whole lines (points, speckle) | 43.7 to 44.8 dB, 38.7 to 43.6 dB, 35 of 36 depth bands met (missed) | 40 dB | `make top-accuracy` |
| 8 lines at 40 MS/s with compounding, 500 ns DRAM latency, write-ready low on 12,256 of 24,744 write cycles | no sample dropped, image bit-exact | no sample dropped | `make top-throughput` |
| `hbf_iq` alone: cells, area, macros, worst setup slack | 345,115 cells, 49,056 um2, 64 macros, +764 ps | no negative slack | `make synth-unit-hbf_iq` settings |
| `hbf_out` alone: cells, area, macros, worst setup slack | 44,777 cells, 12,437 um2, 28 macros, +1,199 ps | no negative slack | `make synth-unit-hbf_out` settings |
| `hbf_sum` alone: cells, area, macros, worst setup slack | 60,000 cells, 9,101 um2, no macros, +1,559 ps | no negative slack | `make synth-unit-hbf_sum` settings |
| `hbf_engine` alone, before the last interpolator and tracker changes | 530,743 cells, 91,276 um2, 119 macros, -2,533 ps (missed) | no negative slack | `make synth-unit-hbf_engine` settings |

## Known issues

`doc/known_issues.rst` lists the failing tests, the missed targets, the known
defects and what is not built yet. The main ones: one depth band of the
output-accuracy target at fs/4 is missed, the random, reset and 64-event
sequence tests at the top level fail, `hbf_engine` misses 333 MHz before
placement, the top level does not run at the reduced size, and coverage,
formal, the full-size synthesis, layout and the Murphi models are not part of
the flow yet.
