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
     - 6 of the 36 depth bands of its six cases miss the output-accuracy
       target, all of them in speckle and in the first 256 samples of a line
       (see below).
   * - ``top-compound_inflight``
     - the seed check ``a_seed_not_overwritten`` of ``hbf_dly_chk`` fires in
       a sequence of short compounding events: the first seeds of an event
       arrive in a buffer while seeds of the previous event in that buffer
       are still marked present and unloaded; the cause is not yet found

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
     - whole lines 53.0 to 55.1 dB (points) and 51.0 to 52.5 dB (speckle),
       worst band 49.8 dB (phased probe, focused, speckle, depth 0 to 255)
     - ``make -C dv/model accuracy``
   * - Output error at least 40 dB below output RMS up to fs/4
     - whole lines 41.8 to 42.6 dB (points) and 38.3 to 41.4 dB (speckle),
       worst band 38.3 dB (convex probe, focused, 10 MS/s, speckle, depth 0
       to 255), five bands below 40 dB
     - ``make -C dv/model accuracy``

``make -C dv/model accuracy`` runs the cases and scenes of ``make
top-accuracy`` (seed 1) in the model alone, and the top-level output is
bit-exact with it. The split of the error shows two causes. The default
interpolator table leaves 55 to 57 dB at fs/8 and 39 to 44 dB at fs/4 on its
own, and the 1/128-sample delay step leaves 53 to 56 dB at fs/8 and 45 to
50 dB at fs/4 in speckle. Together they fall up to 0.2 dB short at fs/8 and
1.7 dB short at fs/4. The fixed-point part (ADC rounding included) is 56 dB or
more everywhere. Speckle is hardest in the first 256 samples,
where the aperture holds few elements and the rounding errors of neighbouring
channels do not average out.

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
   * - choice of interpolator table per event
     - not built. One 17-row table of 8 taps cannot hold the interpolation
       error well below both accuracy targets. For a 60% pulse the default
       table reaches -54.7 dB at fs/8 and -41.2 dB at fs/4 (mean over the
       128 delay fractions), and a table designed for fs/4 alone reaches
       -44.4 dB at fs/4 but only -31.6 dB at fs/8. Events would select one
       of two loadable tables, as ``hbf_iq`` selects its coefficient set
   * - event-switch target (64 idle lane cycles per event)
     - not measured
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
