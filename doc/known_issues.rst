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
     - not yet run at the top level with the two interpolator sets. With one
       set, 6 of its 36 depth bands missed the target (see below)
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
first run of ``make mutants`` (25 killed). Row m17 has since been killed by
the control testbench, which now checks that each walk of the checker reads
every word once. The four below still need a new test or a proof that they
are equivalent. They are reported by ``make mutants`` and do not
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
     - met in the model: whole lines 56.7 to 61.2 dB (points) and 52.9 to
       56.1 dB (speckle), worst band 51.4 dB; the top-level run with two sets
       is pending
     - ``make -C dv/model accuracy``
   * - Output error at least 40 dB below output RMS up to fs/4
     - met in the model: whole lines 43.8 to 45.0 dB (points) and 40.2 to
       43.5 dB (speckle), worst band 40.2 dB (convex probe, focused, 10 MS/s,
       speckle, depth 0 to 255); the top-level run with two sets is pending
     - ``make -C dv/model accuracy``

``make -C dv/model accuracy`` runs the cases and scenes of ``make
top-accuracy`` (seed 1) in the model alone, each case with interpolator set 0
at fs/8 and set 1 at fs/4. With one table for both bands the top-level run
was bit-exact with the model and 6 of 36 depth bands missed, all in speckle
in the first 256 samples of a line (worst 49.8 dB at fs/8 and 38.3 dB at
fs/4), because the table left 55 to 57 dB at fs/8 and 39 to 44 dB at fs/4 on
top of the delay step. With two sets the interpolator part is 72 dB or more
at fs/8 and 42 to 47 dB at fs/4. The 1/128-sample delay step (53 to 56 dB at
fs/8 and 45 to 50 dB at fs/4 in speckle) then sets the figure, and the worst
band at fs/4 keeps 0.2 dB of margin.

Not built
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature or check
     - State
   * - directivity in the delay-span rule
     - the checker counts every channel inside the aperture as weighted, so
       it can refuse an event whose weighted channels fit the ring (a phased
       line steered beyond the directivity cutoff)
   * - aperture-limit checkpoints of a moving aperture
     - ``n_low`` and ``n_high`` use the half-width before its limit, so the
       depth at which the limited aperture of a steered linear line reaches
       an array end is not a checkpoint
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
