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

Synthesis timing
----------------

``hbf_engine`` synthesized alone at full size (``make synth-unit-hbf_engine``,
slow corner, 3,000 ps, before placement) misses the clock. The run was made
before the 17-row interpolator table and the last ``hbf_dly`` changes were
merged, and has 530,743 cells, 91,276 um2 and 119 macros. Every failing path
starts at the engine input ``sched.issue_frame_start`` and passes a net in
``hbf_engine_seq`` that drives 109 loads unbuffered for 3.3 ns, so the figures
depend on the buffering that is only inserted after placement.

.. list-table::
   :header-rows: 1
   :widths: 16 50 12 22

   * - Unit
     - Worst path
     - Slack
     - Cells on the path
   * - ``hbf_engine``
     - ``sched.issue_frame_start`` to ``kill_valid[2]``
     - -2,533 ps
     - 14
   * - ``u_apod``
     - ``sched.issue_frame_start`` to ``u_apod/center0_1[0]``
     - -2,377 ps
     - 11
   * - ``u_seq``
     - ``sched.issue_frame_start`` to ``u_seq/frame_slot[1]``
     - -1,993 ps
     - 7
   * - ``u_dly``
     - ``sched.issue_frame_start`` to ``u_dly/command[337]``
     - -1,842 ps
     - 4
   * - ``u_interp``
     - ``u_interp/product_q`` to ``u_interp/half_q`` (met)
     - +1,145 ps
     - 36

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
   * - ``make synth``
     - written, but no full-size run has completed: one run was stopped
       after 40 minutes in the flow's coarse passes, because the slang
       frontend makes every engine and ring bank a module of its own; units
       are synthesized alone with ``make synth-unit-NAME`` instead
   * - ``make pnr``
     - not written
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
