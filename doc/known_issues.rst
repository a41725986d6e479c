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
   * - ``top-compound_inflight``
     - the seed check ``a_seed_not_overwritten`` of ``hbf_dly_chk`` fires in
       a sequence of short compounding events: the first seeds of an event
       arrive in a buffer while seeds of the previous event in that buffer
       are still marked present and unloaded; the cause is not yet found
   * - ``top-span_limit``
     - the RTL checker has no delay-span rule yet: it accepts an entry whose
       span is 2,049 rows, and ``CHECK_SPAN`` is unmapped (``SLVERR``)
   * - ``top-ring_span``
     - at full size, an event whose span is exactly 2,048 rows (probe 3 of
       the test, 128 elements at 0.6 mm pitch, 1,250 m/s, plane wave steered
       by 11,459 x 2^-14 rad, two lines at the array ends, 3,072 samples at
       40 MS/s) gets the overrun flag on line 0 in every one of its three
       events, where the model expects none; the entry step of this probe is
       21 rows by the line-setup formula, against a ring margin of 64 rows,
       but the cause is not yet found

Surviving planted faults
------------------------

Five of the 30 rows of ``dv/mutants/mutants.tsv`` survived their test in the
first run of ``make mutants`` (25 killed). Each still needs a new test or a
proof that it is equivalent. They are reported by ``make mutants`` and do not
fail the run while they are listed here.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Row
     - Fault and likely reason it survives
   * - ``mutant-m14``
     - ``hbf_sum_merge``: the trigger condition of an open context joined by
       OR; ``unit-sum`` never presents a context that is triggered but
       already served while another is pending
   * - ``mutant-m29``
     - ``hbf_sum_merge``: allocation and the served mark joined by OR; same
       gap in ``unit-sum``
   * - ``mutant-m17``
     - ``hbf_ctl_check``: the walk of the shadow table does not stop at its
       last entry; ``unit-ctl`` does not observe the walk after the verdict
   * - ``mutant-m19``
     - ``hbf_geom``: the engine progress counters are not reset; unit tests
       start from zero state, so only a run from random initial state can
       show it
   * - ``mutant-m20``
     - ``hbf_geom``: the preparation buffer resets to 1 instead of 0; the
       value is probably overwritten before any use (a candidate for an
       equivalence proof)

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
     - not built in the RTL, which accepts such events; the model applies the
       rule, so ``top-span_limit`` fails until it is built
   * - choice of interpolator table per event
     - not built. One 17-row table of 8 taps cannot hold the interpolation
       error well below both accuracy targets. For a 60% pulse the default
       table reaches -54.7 dB at fs/8 and -41.2 dB at fs/4 (mean over the
       128 delay fractions), and a table designed for fs/4 alone reaches
       -44.4 dB at fs/4 but only -31.6 dB at fs/8. Events would select one
       of two loadable tables, as ``hbf_iq`` selects its coefficient set
   * - ``make coverage``, ``make formal``
     - not written
   * - ``make synth``, ``make pnr``
     - not written; the ring banks (264 x 14), the event tables, the I/Q
       history and the output block buffers have no macro mapping yet, so
       the full size cannot be synthesized within the flow's memory limit
   * - AFE FIFO storage
     - each port's 16-entry FIFO is a flop array written on the frame clock
       and read on the core clock, not behind a RAM wrapper, because neither
       wrapper is dual-clock
   * - Murphi models of the output hazard guard and descriptor ring
     - not written; rumur is not installed by the build
