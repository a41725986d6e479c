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
     - 4 of the 36 depth bands of its six cases miss the output-accuracy
       target, all of them in speckle and in the first 256 samples of a line
       (see below).
   * - ``unit-ingress``
     - From random initial state the AFE FIFO checker fires
       (``a_wptr_gray_matches`` or ``a_wptr_one_bit``, port 6 at 206,860 ns
       with seed 1, ports 4 and 1 with seeds 2 and 3). The testbench never
       asserts ``afe_rst_n`` while the frame clocks run, so the write half
       starts from its random pointers and handshake levels. It passes from
       zero initial state.
     - not yet run at the top level with the two interpolator sets. With one
       set, 6 of its 36 depth bands missed the target (see below)
   * - ``top-compound_inflight``
     - the seed check ``a_seed_not_overwritten`` of ``hbf_dly_chk`` fires in
       a sequence of short compounding events: the first seeds of an event
       arrive in a buffer while seeds of the previous event in that buffer
       are still marked present and unloaded; the cause is not yet found
   * - ``top-span_limit``
     - failed on a tree whose RTL checker had no delay-span rule (the entry
       of 2,049 rows was accepted and ``CHECK_SPAN`` answered ``SLVERR``);
       not run since the rule was merged
   * - ``top-ring_span``
     - an event whose span is exactly 2,048 rows (probe 3 of the test, 128
       elements at 0.6 mm pitch, 1,250 m/s, plane wave steered by 11,459 x
       2^-14 rad, two lines at the array ends, 3,072 samples at 40 MS/s)
       gets the overrun flag on line 0 in each of its three events, where
       the model expects none; seen at full size and with two engines; the
       entry step of this probe is 21 rows by the line-setup formula,
       against a ring margin of 64 rows, but the cause is not yet found
   * - ``top-mixed64``
     - the image is bit-exact, but the event-switch target is missed (see
       below), 2 events started before the ring held their first bound, and
       the delay monitor reports mismatches on channels 64 to 127 of events
       on the phased probe, which has 64 elements, so those lanes have no
       element and a weight of zero
   * - ``top-random_2``, ``top-resets``
     - the seed check ``a_seed_not_overwritten`` of ``hbf_dly_chk`` fired, as
       in ``top-compound_inflight``, on a tree without the later seed fix of
       ``hbf_dly`` (``top-resets`` then used events of 320 samples); not run
       since that fix was merged
   * - ``top-random_1``
     - stopped on the DRAM model's check of write data ahead of its address
       once ``awready`` was throttled; the model checked the order of the
       handshakes instead of the presentation, which is what the DRAM
       interface page rules, and now accepts data beats before their
       address; not run since
   * - ``top-random_3``
     - the image is bit-exact (15 triggers, one write and two read error
       responses, one table swap), but the delay monitor reports 21,376
       mismatches, exactly the lanes of channels 64 to 127 in the two events
       on the phased probe, as in ``top-mixed64``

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
     - met in the model: whole lines 56.7 to 61.2 dB (points) and 52.9 to
       56.1 dB (speckle), worst band 51.4 dB; the top-level run with two sets
       is pending
     - ``make -C dv/model accuracy``
   * - Output error at least 40 dB below output RMS up to fs/4
     - met in the model: whole lines 43.8 to 45.0 dB (points) and 40.2 to
       43.5 dB (speckle), worst band 40.2 dB (convex probe, focused, 10 MS/s,
       speckle, depth 0 to 255); the top-level run with two sets is pending
     - ``make -C dv/model accuracy``

   * - Lanes idle no more than 64 cycles per event beyond the sample-period
       slack, over a 64-event mixed sequence
     - 7 of 62 event changes above 64 cycles, worst 1,040 cycles (a compound
       angle at 10 MS/s), mean 92.8, with 8 channel groups and 2 engines,
       seed 1; the definition is in the verification plan
     - ``make top-mixed64``

``make -C dv/model accuracy`` runs the cases of ``make top-accuracy`` in the
model alone. The split of the error shows two causes of about the same size.
The default interpolator table leaves 54 to 56 dB at fs/8 and 39 to 44 dB at
fs/4 on its own, and the 1/128-sample delay step leaves 52 to 57 dB at fs/8
and 46 to 49 dB at fs/4 in speckle. Together they fall up to 1.4 dB short at
fs/8 and 1.7 dB short at fs/4. The fixed-point part (ADC rounding included)
is 53 dB or more everywhere. Speckle is hardest in the first 256 samples,
where the aperture holds few elements and the rounding errors of neighbouring
channels do not average out.

These figures were measured with one interpolator table for every event.
The two default sets selected by ``interp_set`` have been checked only by
``scripts/design_interp.py`` (mean pulse error -73.0 dB at fs/8 with set 0
and -43.7 dB at fs/4 with set 1), and neither accuracy run has been repeated
with them.

Known defects
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Defect
     - Effect
   * - line positions left of element 0
     - ``hbf_geom_line`` compares the line's element index with the unsigned
       ``N_el - 2`` before it clamps it at 0, so a line position below 0 is
       taken from elements ``N_el - 2`` and ``N_el - 1`` instead of 0 and 1.
       ``hbf_geom`` and the span rule both use that origin. The random events
       of the control unit testbench keep every line position at or right of
       element 0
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
   * - directivity in the delay-span rule
     - the checker counts every channel inside the aperture as weighted, so
       it can refuse an event whose weighted channels fit the ring (a phased
       line steered beyond the directivity cutoff)
   * - aperture-limit checkpoints of a moving aperture
     - ``n_low`` and ``n_high`` use the half-width before its limit, so the
       depth at which the limited aperture of a steered linear line reaches
       an array end is not a checkpoint
   * - top-level tests at the reduced size
     - not run: at ``HBF_GROUPS=2`` a frame is two cycles, so ``hbf_dly``
       revisits a tracker state within 2 to 7 cycles, and the checker
       ``a_revisit`` of ``hbf_dly_chk`` fires in ``smoke`` and ``element``
       (engine 0, 20.8 us, seed 1); every top-level test runs at full size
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
