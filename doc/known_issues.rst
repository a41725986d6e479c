Known issues
============

Every failing test, missed target and feature not yet built is listed here
with its reason. ``scripts/run_tests.sh`` runs the tests named in the first
table and reports them without failing the run. A test leaves the table when
it passes.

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
   * - ``top-throughput``, ``top-compound_inflight``, ``top-table_swap``
     - the seed check ``a_seed_not_overwritten`` of ``hbf_dly_chk`` fired in
       multi-event sequences (first seeds of an event arriving while the
       previous event's seeds in that buffer are still marked present)
   * - ``top-rate_change``, ``top-afe_reset``, ``top-delay_sweep``
     - a trigger was skipped because the engines had fallen behind; under
       retest with the result credits sized to the credit loop
   * - ``top-axi_errors``
     - a testbench fault (every DRAM read served from address 0) hid the
       result; under retest
   * - ``top-fnum4``, ``top-focal_40``, ``top-rejoin_40``, ``top-ring_wrap``
     - overrun flags at 40 MS/s from engines falling behind the ring; under
       retest with the result credits sized to the credit loop

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Best figure
     - Measured by
   * - Output error at least 50 dB below output RMS up to fs/8
     - 36.2 dB (point targets), 31.4 dB (speckle)
     - ``make top-accuracy``
   * - Output error at least 40 dB below output RMS up to fs/4
     - 29.9 dB (point targets), 29.1 dB (speckle)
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
   * - ``make coverage``, ``make formal``
     - not written
   * - ``make synth``, ``make pnr``
     - not written; the ring banks (264 x 14), the event tables, the I/Q
       history and the output block buffers have no macro mapping yet, so
       the full size cannot be synthesized within the flow's memory limit
   * - Murphi models of the output hazard guard and descriptor ring
     - not written; rumur is not installed by the build
