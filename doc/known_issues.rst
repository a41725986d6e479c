Known issues
============

Every failing test, missed target and feature not yet built is listed here
with its reason. ``scripts/run_tests.sh`` runs the tests named in the first
column of the failing-tests table and reports them without failing the run.
A listed test that passes fails the run until its row is removed. The planted
faults of the second table are handled the same way by
``scripts/mutants.py``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Reason
   * - ``top-accuracy``
     - The output is bit-exact with the model, but the output-accuracy target
       is missed (see below).
   * - ``unit-ingress``
     - From random initial state the AFE FIFO checker fires
       (``a_wptr_gray_matches`` or ``a_wptr_one_bit``, port 6 at 206,860 ns
       with seed 1, ports 4 and 1 with seeds 2 and 3). The testbench never
       asserts ``afe_rst_n`` while the frame clocks run, so the write half
       starts from its random pointers and handshake levels. It passes from
       zero initial state.
   * - ``top-compound_inflight``
     - the seed check ``a_seed_not_overwritten`` of ``hbf_dly_chk`` fires in
       a sequence of short compounding events: the first seeds of an event
       arrive in a buffer while seeds of the previous event in that buffer
       are still marked present and unloaded; the cause is not yet found

Surviving planted faults
------------------------

Rows of ``dv/mutants/mutants.tsv`` that survive their test, or that cannot be
judged because their test fails without the fault. ``make mutants`` reports
them and does not fail the run while they are listed here.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Row
     - Fault and reason
   * - ``mutant-m17``
     - ``hbf_ctl_check``: the walk of the shadow table does not stop at its
       last entry; ``unit-ctl`` does not observe the walk after the verdict
   * - ``mutant-m07``
     - ``hbf_afe_fifo``: write ready joined by OR; not judged while
       ``unit-ingress`` fails from random initial state (``unit-afe_fifo``
       does not catch it)
   * - ``mutant-m24``
     - ``hbf_ingress_align``: the gather window closes on the wrong count;
       not judged while ``unit-ingress`` fails from random initial state

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Best figure
     - Measured by
   * - Output error at least 50 dB below output RMS up to fs/8
     - 36.3 dB (point targets), 31.5 dB (speckle), 40 MS/s
     - ``make top-accuracy``
   * - Output error at least 40 dB below output RMS up to fs/4
     - 29.3 dB (point targets), 28.5 dB (speckle), 40 MS/s
     - ``make top-accuracy``

The reference model reaches the same figures with ideal interpolation, so the
limit is the 1/16-sample delay step itself: neighbouring channels near the
minimum of the delay curve share one rounding error, and the averaging over
about 20 effective elements that the plan relied on does not happen. The
focused and diverging transmits add a rounding bias of up to 1/16 u, because
the fraction of the transmit base below one quarter unit is fixed for the
event.

Not built
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature or check
     - State
   * - delay-span check of the configuration checker (2,048 samples)
     - not built; it needs the square-root units of ``hbf_geom``, and the
       checker accepts such events
   * - event-switch target (64 idle lane cycles per event)
     - not measured
   * - top-level tests at the reduced size
     - not run: at ``HBF_GROUPS=2`` a frame is two cycles, so ``hbf_dly``
       revisits a tracker state within 2 to 7 cycles, and the checker
       ``a_revisit`` of ``hbf_dly_chk`` fires in ``smoke`` and ``element``
       (engine 0, 20.7 us, seed 1); every top-level test runs at full size
   * - ``make coverage``, ``make formal``
     - not written
   * - ``make synth``, ``make pnr``
     - not written; the ring banks (264 x 14), the event tables, the I/Q
       history and the output block buffers have no macro mapping yet, so
       the full size cannot be synthesized within the flow's memory limit
   * - directed top-level tests for review rows 14 and 16
     - not written: an f-number 0.5 plane-wave event at full rate checking
       that no window is unwritten when elements enter the aperture, and a
       short frame-clock dropout at 40 MS/s in a mixed-rate sequence; the
       loss timeout is covered by ``unit-ingress`` only
   * - AFE FIFO storage
     - each port's 16-entry FIFO is a flop array written on the frame clock
       and read on the core clock, not behind a RAM wrapper, because neither
       wrapper is dual-clock
   * - Murphi models of the output hazard guard and descriptor ring
     - not written; rumur is not installed by the build
