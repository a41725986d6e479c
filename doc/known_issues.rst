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
     - The image is bit-exact with the model, and 35 of the 36 depth bands
       meet the output-accuracy target. The first 256 samples of the convex
       focused speckle case at fs/4 and 10 MS/s reach 38.7 dB against 40 dB
       (see "Missed targets").
   * - ``top-mixed64``
     - Nine events start before the ring holds their first bound (seed 1,
       full size), which the event-switch measurement counts as errors.
       Everything else in the run passes: the DRAM image is bit-exact with
       the model (117,008 words), ``SKIP_COUNT`` reads 0, ``DROP_COUNT``
       matches the model, and 18,604,480 lane delays match. The nine early
       starts are not diagnosed.

Surviving planted faults
------------------------

Rows of ``dv/mutants/mutants.tsv`` that survive their test, or that cannot be
judged because their test fails without the fault, are listed here.
``make mutants`` reports them and does not fail the run while they are
listed. No row is listed at present. Rows m08 and m12 are inactive because
the lines they change were rewritten, so 28 rows run, and no rows have been
drawn to replace them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Best figure
     - Measured by
   * - Output error at least 40 dB below output RMS up to fs/4
     - 35 of 36 depth bands met. Whole lines reach 43.7 to 44.8 dB (points)
       and 38.7 to 43.6 dB (speckle). The first 256 samples of the convex
       focused speckle case at 10 MS/s reach 38.7 dB, with the interpolator
       part at 39.7 dB and the delay step at 46.4 dB.
     - ``make top-accuracy``
   * - Lanes idle no more than 64 cycles per event beyond the sample-period
       slack, over a 64-event mixed sequence
     - not met while the nine early starts of ``top-mixed64`` count as
       errors (see "Failing tests"). The idle cycles themselves are within
       the target at full size (seed 1): 61 event changes measured, worst 14
       cycles (trigger 17), mean 4.9, none above 64, and no trigger
       skipped. Only seed 1 has been run. The definition is in the
       verification plan, and the case of a short preceding event is a known
       defect.
     - ``make top-mixed64``
   * - ``.ci/run`` within 30 minutes on two cores
     - missed. The last run limited to two cores, on the shared machine
       at a load average of 13 to 24, was stopped during its top-level
       tests. Lint took 243 s and the reduced elab 575 s, and the kernel
       stopped the full-size elab at 13 GB for lack of memory (its peak is
       15,360 MB when it completes). The 14 unit builds with the model check
       took 1,595 s summed over two slots. The full-size build waited
       1,926 s for a free build slot and then took 1,777 s, of which 809 s
       were verilation on one core. The planted faults, run alone on two
       other cores with the same cache, took 1,963 s (28 killed, m20
       waived). Of that, m05 and m06 ran side by side for 533 s and 400 s
       until the testbench's own watchdog, where planted faults now stop
       at 300 s.
     - ``taskset -c 0,1 bash .ci/run``

At fs/8 every band meets its target (whole lines 56.7 to 62.0 dB for points
and 51.5 to 56.8 dB for speckle), with the interpolator part at 72 dB or
more, so the 1/128-sample delay step sets the figure. At fs/4 the
interpolator part of table 1 (39.7 to 45.3 dB) and the delay step (45.4 to
55.7 dB) are of similar size. The miss is in speckle near the surface, where
the aperture holds few elements and the rounding errors of neighbouring
channels do not average out.

Known defects
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Defect
     - Effect
   * - directivity in the delay-span rule
     - the checker counts every channel inside the aperture as weighted, so
       it can refuse an event whose weighted channels fit the ring (a phased
       line steered beyond the directivity cutoff)
   * - near distance of steered phased lines in the delay-span rule
     - the nearest-element bound below the array is loose for steered phased
       lines, so a phased event steered about 42 degrees at 16,384 samples,
       whose real window span is 459 rows, is refused
   * - engine rate against rows
     - the rate rule counts one line-sample per sample period, but an event
       of N depth samples reads fewer rows than N (1,024 samples read 583
       rows in ``fnum4``). With triggers spaced by the rows an event reads,
       an engine with one line at 40 MS/s starts every event 190 to 370 rows
       later than the one before (``afe_reset`` and ``fnum4`` at the
       reduced size), and only the ring margin limits how many such events
       run before windows are overwritten
   * - aperture-limit checkpoints of a moving aperture
     - ``n_low`` and ``n_high`` use the half-width before its limit, so the
       depth at which the limited aperture of a steered linear line reaches
       an array end is not a checkpoint
   * - readiness bound at the reduced size
     - in ``top-random_1`` at the reduced size (seed 1, first event, phased
       probe, diverging wave, f-number 0.97) engine 0 starts depths 72 to 74
       before their rows are in the ring: at 30,989 ns channel 28 asks for
       rows 109 to 116 while the committed row is 107, and the line headers
       carry the unwritten flag. The cause found there was in ``hbf_geom``:
       the element count was compared in 6 bits at the reduced size, so a
       probe of 64 elements put no element into the first bound. The first
       bound now takes the elements below ``min(N_el, CHANNELS)`` around the
       clamped aperture center, and ``unit-geom_reduced`` passes, but
       ``top-random_1`` has not been rerun at the reduced size. The nine
       early starts of ``top-mixed64`` at full size were measured before
       this change
   * - reset handshake of an AFE FIFO
     - an AFE domain reset alone drops its ready level for ``SYNC_STAGES +
       1`` frame edges and then runs again without waiting for the core's
       acknowledgement. The core sees it only because its clock rises at least
       once between two frame edges. The formal proof of
       ``hbf_afe_fifo`` fails at step 19 without that clock ratio and passes
       with it
   * - compounding at long DRAM latency
     - at 1,500 cycles of latency ``hbf_out`` took about two latencies per
       compounding block, so compounded events of 8 lines stalled the
       stream and the ring overwrote the windows of waiting events. This was
       seen before a read was made to wait only for the newest earlier write
       of its own block, and has not been measured since
   * - random initial state of arrays
     - Verilator 5.052 gives every word of an unpacked array the same random
       value under ``+verilator+rand+reset+2``, so no testbench sees RAM
       words that differ from each other before they are written
   * - coverage of skipped triggers
     - the top-level tests pace their triggers by free contexts, because the
       model cannot predict a skip that depends on timing, so skipped
       triggers are covered by ``unit-ctl`` only. The testbench's context
       probe is written for exactly 4 contexts
   * - event-switch target after a short event
     - the preparation of event ``k + 1`` starts only after every engine
       has left event ``k - 1``, because there are two seed buffers. When
       the engines are due for event ``k + 1`` less than 716 cycles (full
       size, no re-seeds) after the last engine has left event ``k - 1``,
       lanes can idle more than 64 cycles at the change to ``k + 1``
   * - delays past a probe's last element
     - the top-level delay monitor skips channels at and past the probe's
       element count, whose delays come from table words the tests never
       write. Only ``unit-geom``, which writes all 128 entries, checks them

Synthesis timing
----------------

Units are synthesized alone at full size with ``make synth-unit-NAME`` (ASAP7,
slow corner, 3,000 ps, before placement, data pins only). Before placement,
synthesis buffers a net only where it feeds logic inside a module, so a net
wired straight to the address pins of many RAM macros carries all of them
unbuffered.

An earlier run of ``hbf_engine``, made before the 17-row interpolator table
was merged, had 530,743 cells, 91,276 um2 and 119 macros and missed by
2,533 ps. All of its 81 failing endpoints were reached from the engine input
``sched.issue_frame_start`` through one read-address bit of the tracker RAMs,
which drove 102 macro address pins (5 fF each) and six other loads for
3.3 ns. Every other path met, the tightest being the tracker's first stage at
+59 ps. The engine now registers ``sched`` at its input and its commands at
the sequencer's output, and every delay lane has its own tracker RAMs and
command registers (see the lane and delay pages). The whole engine has not
been synthesized since.

.. list-table::
   :header-rows: 1
   :widths: 18 14 12 56

   * - Unit
     - Cells, area
     - Worst slack
     - Worst path
   * - ``hbf_engine_seq``
     - 4,024, 499 um2
     - +1,532 ps
     - ``ctl.ctx_run`` to ``target_3`` (readiness target)
   * - ``hbf_dly``
     - 264,084, 53,222 um2, 112 macros
     - +907 ps
     - ``command`` to ``u_tx_track/stage`` (transmit tracker's first stage),
       the lanes' first stage +1,511 ps
   * - ``hbf_geom``
     - 273,802, 47,039 um2, 48 macros
     - +305 ps
     - ``u_line/element_z`` to ``u_line/g_mul[1].u_mul/high_part``
   * - ``hbf_xbar``
     - 158,864, 20,770 um2
     - +1,779 ps
     - ``group.committed_row`` to ``engine.committed_row`` (feed-through)

Not run: ``hbf_engine`` as a whole after the changes (a run takes about
110 minutes on the shared machine), ``hbf_interp`` since its second table,
``hbf_ingress`` and ``hbf_store``.

Reduced size
------------

The top level runs at the reduced size (two groups and engines, 32 channels,
rings of 1,008 rows) with frames of 8 cycles. Of the 38 top-level tests, 20
pass there at seed 1: ``smoke``, ``element``, ``lines8_10``, ``skew_40``,
``skew_10``, ``focal_40``, ``focal_10``, ``clock_stop``, ``rejoin_40``,
``rejoin_10``, ``core_reset_dead``, ``desc_ring``, ``ring_wrap``,
``all_stop``, ``rate_change``, ``table_swap``, ``dropout_40``,
``fnum05_plane``, ``random_2`` and ``span_limit``. Every one of them except
``span_limit``, which checks only the configuration checker, compares the
DRAM image and finds it bit-exact with the model. These results were taken
before the testbench's context labels, the paced triggers of the random
tests, the output unit's newest-write guard and the registered engine
commands were merged. The tests rerun at the reduced size since then are
named in the README.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test at the reduced size
     - Reason
   * - ``lines8_40``, ``lines32_10``, ``throughput``, ``accuracy``,
       ``delay_sweep``, ``iq_full``, ``axi_errors``, ``geometry_sweep``
     - not expressible: their events need eight engines, 32 lines or the
       full array, and the checker refuses them at two engines with the rate
       or line rule, so no context waits for a trigger
   * - ``span_limit``, ``ring_span``
     - their point is the full-size ring, so they run at full size only.
       ``ring_span`` finds no transmit angle that reaches 2,048 rows over
       32 channels (658 at most)
   * - ``fnum4``, ``afe_reset``
     - one line of the last event has the overrun flag in its header (word
       3 reads 0x4, and the frame descriptor flags it) where the model
       expects none. At one line-sample per frame an engine needs about
       1,000 rows for the 1,024 samples of each event, while the events read
       only 583 (``fnum4``) or about 800 rows (``afe_reset``) and the tests
       fire their triggers at that spacing. The engines therefore start each event later than the one
       before (in ``fnum4`` 467 rows after the second marked row and 835
       after the third), until a window is read 1,017 rows behind the
       newest row (engine 0, depth 0 of the third event, 73,571 ns, seed 1).
       The full-size ring of 4,080 rows hides the same lag. The model has
       no timing, so it cannot predict the flag.
   * - ``random_1``, ``random_3``, ``random_4``, ``random_5``
     - line headers carry the unwritten flag (word 3 reads 0x8, for example
       at 0x100040000c in ``random_1``) where the model expects none. In
       ``random_1`` (seed 1) engine 0 starts depths 72 to 74 of the first
       event (phased probe, diverging wave, f-number 0.97) before their rows
       are in the ring: at 30,989 ns channel 28 asks for rows 109 to 116
       while the committed row is 107. The readiness bound is short by at
       least 10 rows there. ``random_4`` also reads 7 from register 0x0050
       where the model expects 8. Not diagnosed further.
   * - ``resets``
     - lines of triggers 2 and 6 are flagged where the model expects none,
       and header words of a later line are never written. Not diagnosed.
   * - ``compound_inflight``
     - the angle mask of the frame's lines reads 0x1 instead of 0xf, the
       same fault as at full size (see "Failing tests")
   * - ``mixed64``
     - engines 0 and 1 start trigger 23 at slot 2, and the delays of
       trigger 19, line 1, depth 0 equal those of trigger 23 (channel 16
       shows 1,669/128 where the model expects 219/128). Trigger 19 and 23
       share context 3 and its seed buffer. At full size the same test
       reports trigger 23 starting at slot 1.

The delay-span rule of the checker is the full-size limit of 2,048 samples
at both sizes, so at the reduced size it accepts events whose windows the
ring cannot hold. Such an event is flagged overrun instead of refused.

Not built
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature or check
     - State
   * - ``make coverage``
     - not written
   * - ``make formal``
     - the context allocator of ``hbf_ctl`` has no proof. The proofs of the
       AFE FIFO, the output unit's address guard and the order of the sum
       unit's results are bounded (see the verification page, "Formal
       proofs"), because ``abc pdr`` left the FIFO and the result order
       undecided after 10 minutes each. The guard's port-level property does
       not cover a read that overtakes a write whose address is not yet
       issued.
   * - ``make synth``
     - written, but no full-size run has completed in two attempts. The
       first was stopped after 40 minutes in the flow's coarse passes, the
       second stopped after 57 minutes at the flow's 4,096-bit memory check
       on the interpolator's lane arrays, which are now packed. The slang
       frontend makes every engine and ring bank a module of its own, and
       one engine alone takes about 110 minutes, so a full-size run takes
       many hours. Units are synthesized alone with ``make synth-unit-NAME``
       instead (see "Synthesis timing").
   * - ``make pnr``
     - not written
