Verification
============

The block is verified at two levels. Unit testbenches check the hardest
units against references of their own, and the top-level testbench checks the
whole block, at full size and through its pins, against one transaction-level
reference model. The model and the top-level tests are written from this
specification alone. Every test is self-checking, runs from a fixed seed,
has a cycle watchdog and prints ``TEST PASSED`` only when its checks ran and
passed. Concurrent assertions in bound checker modules (``rtl/hbf_chk.f``)
are compiled into every simulation.

Reference model
---------------

``dv/model`` is a C model of the block, bit-true at every rounding point of
the datapath pages. It decodes the register writes of a test, decides which
event runs at each trigger, and predicts the DRAM image: line headers, sample
blocks, compounding and descriptors. It also generates the echo data of a test
(point-target grids and speckle phantoms, with the event's transmit pulse and
geometry) and carries a double-precision delay-and-sum beamformer with exact
delays and the exact echo, from which the delay and output accuracy are
measured. ``make -C dv/model check`` runs the model's own checks, such as its
delays against the double-precision delays over a sweep of probes and
transmit modes.

Top-level testbench
-------------------

.. list-table::
   :header-rows: 1

   * - Component
     - Function
   * - ADC and AFE port models
     - one ADC clock per event of 10 to 40 MHz, eight frame clocks with their
       own skew below a quarter period, clock stops and restarts, AFE-domain
       resets, the trigger launched on the falling ADC clock edge
   * - AXI4-Lite master
     - random valid and ready timing; register sequences written in C with
       ``sw/hbf_regs.h`` and mirrored to the model
   * - DRAM model
     - AXI4 slave with programmable latency (500 ns), write-ready and
       read-valid throttling, read and write error injection and protocol
       assertions; the whole memory image is compared with the model's
   * - delay monitor
     - bound into every ``hbf_dly``; compares every lane delay with the
       model's bit-true delay and with the double-precision delay

Top-level tests
---------------

The tests are listed in ``dv/tests/top_tests.txt`` and run with
``make top-NAME``. Failing tests are listed in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``smoke``
     - one focused line on a linear probe, RF, 40 MS/s
   * - ``element``
     - an image point on an element: zero distance, single-element aperture
   * - ``lines8_40``, ``lines8_10``, ``lines32_10``
     - multiline at 40 and 10 MS/s, up to 32 lines
   * - ``delay_sweep``
     - steering, line positions, focal depths and depths to 16,384 samples;
       every delay against the double-precision delay, maximum and mean error
   * - ``accuracy``
     - output error against the double-precision beamformer, point targets and
       speckle, fs/8 and fs/4, per depth band
   * - ``throughput``
     - 8 lines at 40 MS/s with compounding, 500 ns latency, write-ready low
       half the time
   * - ``ring_wrap``
     - windows that cross the ring wrap
   * - ``skew_40``, ``skew_10``
     - frame-clock skew swept with the trigger at varying phase
   * - ``rejoin_40``, ``rejoin_10``
     - a port rejoining after a lost clock
   * - ``core_reset_dead``
     - the first trigger after a core reset with one port dead
   * - ``afe_reset``
     - resets of single AFE domains, short and long, in mid-traffic
   * - ``clock_stop``, ``all_stop``
     - one frame clock or every frame clock stopping mid-event
   * - ``fnum4``
     - f-number 4 with a small aperture and a data end just past its windows
   * - ``focal_40``, ``focal_10``
     - focused multiline with lines off the focal axis through the crossing
   * - ``compound_inflight``
     - a compounding read of a block whose previous write is in flight
   * - ``desc_ring``
     - a descriptor ring with one free entry while a frame's end overlaps the
       next frame's start
   * - ``rate_change``
     - sample rate and line count changing between consecutive events
   * - ``table_swap``
     - table swaps at several points before a trigger
   * - ``axi_errors``
     - AXI read and write error responses
   * - ``iq_full``
     - 8 lines at 40 MS/s with I/Q, decimation 1 and 64 taps

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Reference
   * - ``afe_fifo``
     - the dual-clock FIFO at random clock ratios, resets of each side alone
       in mid-traffic, access in the first cycle after reset, stopped clock,
       2 and 3 synchronizer stages
     - sample order and count
   * - ``ingress``
     - alignment, gather window, rejoin, loss, realignment, test patterns,
       the block buffer at every take
     - ADC model of the testbench
   * - ``store``, ``xbar``
     - ring writes and window reads, statuses, windows across a half-word, a
       word and the ring wrap, a window just written, windows at the ring
       depth read in the take cycle, rows never written since reset, full
       batches, crossbar rotation, 64-word banks and 72-word banks
     - array model of the testbench
   * - ``dly``, ``geom``, ``seed_load``
     - trackers, seeds, line setup and re-seeding for every probe and
       transmit mode; the delay sweep against double-precision delays
     - a C model of the delay page
   * - ``engine``, ``apod``, ``interp``
     - frame order, start conditions, data end, credits; aperture and
       reciprocal; interpolator
     - testbench references of the lane page
   * - ``sum``, ``iq``
     - accumulation, rounding, stream order; mixer and decimating filter,
       cross-checked with SciPy's filter design and ``resample_poly``
     - integer references of the page and the SciPy case file
   * - ``out``
     - blocks, compounding, hazard guard, frame and descriptor rings, errors
     - an image model of the DRAM page
   * - ``ctl``
     - register access, SLVERR, write-one-to-clear against a hardware set,
       tables, checker, swap, contexts, skipped triggers
     - a register model of the testbench

Planted faults
--------------

``dv/mutants/mutants.tsv`` lists deliberate one-line faults, drawn with
``shuf`` across the units, half in control logic. ``make mutants`` applies
each to a copy of the tree and runs the test named in its row. A build error
does not count as a kill. The table is only ever extended.

Not run
-------

Line and branch coverage, the formal proofs, and gate-level simulation of a
synthesized netlist are not part of the flow yet.
