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

Every top-level test runs on echo data of the model with noise, on the point
grid unless the test sets its own scene. ``.ci/run`` ran every test of
``dv/tests/top_tests.txt`` at full size and seed 1 while 21 of them still ran
on all-zero samples, and only ``top-accuracy`` failed. Since then the
testbench also compares the windows that start before an event's base and
counts the compounded blocks, and no top-level test has been run at full
size (see "Known defects").

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Reason
   * - ``top-accuracy``
     - The image is bit-exact with the model, and 35 of the 36 depth bands
       meet the output-accuracy target. The first 256 samples of the convex
       focused speckle case at fs/4 and 10 MS/s reach 39.2 dB against 40 dB
       (see "Missed targets"). ``make -C dv/model accuracy`` gives the same
       figures from the model alone.
   * - ``top-span_moving``
     - The checker accepts the event at 39,727 kHz (span 2,048 rows) and
       refuses it at 39,728 kHz, as it should, and all 6,291,456 lane delays
       match the model. The engine of line 0 then falls behind the ring
       until its oldest windows are overwritten (see "engine rate within an
       event"). Line 0 reads about 0.71 rows per depth sample (its largest
       window end is row 6,236 at depth 8,192 and 10,585 at depth 14,336),
       while the engine runs at its full rate of 41.0 M frames/s, about 0.97
       rows per frame, so the oldest window of a frame lies 469 rows behind
       the committed row at depth 256, 4,028 at depth 14,336 and 4,476 at
       depth 16,128. From depth 14,541 on the store blocks the windows more
       than 4,080 rows behind with ``RING_OVERWRITTEN``, and the engine flags
       those 1,833 frames overrun.
       The image has 1,829 wrong words (the testbench prints the first ten):
       1,826 sample words of line 0 from 0x100000e374 (sample 14,541) to the
       line end, word 3 of the line 0 header (0x4, overrun) and words 2 and
       3 of the frame descriptor (``invalid_lines`` and an
       ``invalid_count`` of 1). Probes of the ring requests and responses in
       a scratch copy showed that over depths 14,548 to 14,580 every
       weighted lane of line 0 asks for the model's window row with the
       model's fraction and weight, the 1,596 windows that are not blocked
       return the model's eight samples, and the other 285 lie 4,081 to
       4,090 rows behind. The model has no timing, so it expects neither the
       flag nor the zeroed windows

Surviving planted faults
------------------------

Rows of ``dv/mutants/mutants.tsv`` that survive their test, or that cannot be
judged because their test fails without the fault, are listed here.
``make mutants`` reports them and does not fail the run while they are
listed. No row is listed at present. Rows m08, m12 and m22 are inactive
because the lines they change were rewritten, and rows m31 and m32 were drawn
to replace m08 and m12. Row m20, a reset value that no test can show, is
waived in its row because no equivalence check decided it (verification
page, "Planted faults").

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Best figure
     - Measured by
   * - Output error at least 40 dB below output RMS up to fs/4
     - 35 of 36 depth bands met. Whole lines reach 44.5 to 45.5 dB (points)
       and 39.2 to 43.8 dB (speckle). The first 256 samples of the convex
       focused speckle case at 10 MS/s reach 39.2 dB, with the interpolator
       part at 40.4 dB and the delay step at 46.4 dB. Table 1 has the error of
       a least-squares 8-tap table fitted to the fs/4 pulse alone (lane page,
       "Accuracy limit at fs/4"), so a least-squares table cannot close the
       gap.
     - ``make top-accuracy``
   * - The same targets in the deeper cases of ``top-accuracy +long``
     - 3 of 180 depth bands miss, at the top level (full size, seed 1, image
       bit-exact) as in the model alone. At fs/4 the first 256
       samples of the convex focused and convex plane speckle cases at
       10 MS/s reach 37.1 dB (interpolator part 38.4 dB, delay step
       42.9 dB) and 38.9 dB (interpolator part 40.4 dB), for the cause of
       the fs/4 miss above. At fs/8 samples 1,536 to 1,791 of the linear
       plane speckle case at 40 MS/s reach 49.1 dB with a delay-step part of
       49.4 dB, where the rounding of the exact delays to 1/128 sample alone
       gives 49.6 dB (lane page, "Delay step at fs/8"). Whole lines reach
       55.3 to 64.1 dB (points) and 52.1 to 59.5 dB (speckle) at fs/8, and
       42.7 to 45.6 dB and 37.1 to 44.7 dB at fs/4. The run takes about
       40 minutes and is in neither ``make test`` nor ``make regress``.
     - ``make top-accuracy TOP_ARGS=+long``, ``make -C dv/model
       accuracy-long``
   * - ``.ci/run`` within 30 minutes on two cores
     - missed. A two-core run of this tree was stopped after 4,600 s with
       2 full-size tests and 23 planted faults still to end. The full-size
       build took 2,006 s and the unit builds 2,406 s beside each other, and
       ``ctl_own`` and ``mixed64`` ran out of the wall-clock limits that
       they then had (verification page, "Continuous integration")
     - ``taskset -c 0,1 bash .ci/run``
   * - Cover points of the verification plan, hit by ``make coverage``
     - missed. The points that no run hits are listed under "Missed cover
       points". The line and branch targets are met.
     - ``make coverage``

At fs/8 every band meets its target (whole lines 56.8 to 62.2 dB for points
and 51.5 to 56.7 dB for speckle), with the interpolator part at 76.7 dB or
more, so the 1/128-sample delay step sets the figure. At fs/4 the
interpolator part of table 1 (40.4 to 46.3 dB) and the delay step (45.4 to
55.7 dB) are of similar size. The miss is in speckle near the surface, where
the aperture holds few elements. There the echoes of the channels partly
cancel in the sum while their interpolation errors do not, and the
interpolator part is 40.4 dB below the output against 44.3 dB per channel.

Missed cover points
-------------------

``scripts/coverage.py`` fails on a missed cover point unless it is listed
here, and on a listed point that is hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reason
   * - ``hbf_cov_geom.c_probe_every_change``
     - at seed 1 no reduced-size test, ``random_1`` to ``random_5``
       included, follows every probe kind with every other. ``mixed64``,
       which does, runs at full size, where no coverage is collected
   * - ``hbf_cov_iq.c_mix_below``
     - no input reaches it. An RF sample is at least -2^23 and a cosine
       entry at most 65,536 in magnitude, so the lowest product rounds to
       exactly -131,072, the bottom of the 18-bit range (verification page,
       "Coverage")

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
   * - engine rate within an event
     - the trigger spacing now includes the engine time of each event, so
       the engines no longer fall further behind with every event. Within
       one event they still form one line-sample per frame however few rows
       it reads (1,024 samples read 583 rows in ``fnum4``). An event whose
       windows advance by fewer rows per sample than ``ceil(lines /
       ENGINES) * fs_khz / 40,984``, over more samples than the ring margin
       covers, reads windows that the ring has overwritten, and the checker
       does not bound that lag. The store blocks those windows and the
       lines carry the overrun flag. Line 0 of ``span_moving`` (16,384
       samples at 39,727 kHz) gains about 0.25 rows of lag per depth
       sample, and its windows are overwritten from depth 14,541 on
   * - delay-span rule between checkpoints
     - the rule evaluates the span at its checkpoints only, and between them
       the span of the lanes can exceed it (see the register manual,
       Delay-span rule, Bound between checkpoints), so the checker can accept
       an event whose span is a few rows above 2,048. ``make -C dv/model
       span`` finds the rule one row below the exact span in 8 of its 96
       events, all of 512 samples, and at most 90 rows above it, and fails
       for that reason. Over 1,600 random single-line events the model's rule
       was below the exact span in about 30% of them, by up to 8 rows (convex
       plane wave, 38,578 kHz, 4,276 samples, ``steer0`` -2,692,
       ``line_pos0`` 16,353, f-number code 30: rule 268, exact 276 from
       depth 1,604). A 7-line linear focused event (focus at ``tx_source_x``
       128,000, ``tx_source_z`` 367,750, 40 MS/s, 3,636 samples,
       ``line_pos0`` 12,544, ``steer0`` -8,280, ``steer_step`` 2,760,
       f-number code 26) is accepted at 2,048 rows while its exact span is
       2,049 at depth 1,579. The ring holds 4,080 rows at full size, so none
       of these windows is overwritten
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
   * - event-switch target after a short event
     - the preparation of event ``k + 1`` starts only after every engine
       has left event ``k - 1``, because there are two seed buffers. When
       the engines are due for event ``k + 1`` less than 716 cycles (full
       size, no re-seeds) after the last engine has left event ``k - 1``,
       lanes can idle more than 64 cycles at the change to ``k + 1``
   * - top-level tests at full size on echo data
     - the 21 tests that ran on all-zero samples until every test was moved
       to echo data have not been run at full size since. Seven of them need
       the full size and have not run on echo data at all: ``lines8_40``,
       ``lines32_10``, ``iq_full``, ``throughput``, ``axi_errors``,
       ``delay_sweep`` and ``ring_span``. At the reduced size and seed 1
       (``make top-NAME SIZE=reduced``) ``compound_inflight``,
       ``ring_wrap``, ``rate_change``, ``focal_10``, ``dropout_40``,
       ``resets`` and ``random_1`` to ``random_5`` are bit-exact with the
       model, and ``mixed64``, ``fnum4`` and ``afe_reset`` fail as the
       reduced-size table below says. Their full-size run times on echo
       data, part of the CI budget, have not been measured
   * - readiness lead over lanes cut by directivity
     - the readiness bound counts the lanes inside the aperture that the
       directivity cutoff removes, so it can lead the largest weighted window
       end by their delay spread (38 rows in the convex pass of
       ``unit-engine``, more where a wide aperture of a steered line is
       mostly cut). The reduced-size ring budget of the store page allows the
       bound a lead of 5 rows, so there an event whose weighted windows fit
       the ring can be flagged overrun. The delay-span rule counts every
       channel inside the aperture and so covers the spread, which a rule
       over the weighted channels alone would not. At full size the ring keeps
       2,032 rows beyond the delay span, and ``top-ring_span`` passes with
       this bound. Found by reasoning, not seen in a test
   * - size of ``hbf_out`` at the reduced size
     - 92,984 cells against 48,474 at full size, because each of the 16
       gather banks of ``hbf_out_intake`` holds 16 words of 32 bits there,
       under the wrapper's 1,024-bit macro threshold, and stays in flip-flops
       (9,869 of the intake's 53,600 cells, 7,322 um2 against about 4,640 um2
       at full size). The unit is too large to lay out at the reduced size
   * - delays past a probe's last element
     - the top-level delay monitor skips channels at and past the probe's
       element count, whose delays come from table words the tests never
       write. Only ``unit-geom``, which writes all 128 entries, checks them

Synthesis timing
----------------

``make synth`` synthesizes every unit alone at full size (ASAP7, slow
corner, 3,000 ps, before placement, data pins only). Every unit that
finished meets 3,000 ps (see the synthesis page, "Results"). What the run
does not time:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Reason
   * - the top level and the engine's own pipeline registers
     - the slang frontend refuses a black box with interface ports, so
       neither is synthesized with its units as black boxes. The top holds
       wiring only. The whole engine takes about 110 minutes, and an earlier
       run of it missed by 2,533 ps through one unbuffered tracker RAM
       address net that has since been registered per lane
   * - paths across a unit interface
     - every port of a unit gets the same budget of 600 ps outside the unit,
       because the specification does not state the register boundary of
       each interface. A path with logic on both sides is timed in two
       halves of 2,400 ps each, not as a whole
   * - ``hbf_interp``, ``hbf_ctl``, ``hbf_ingress``, ``hbf_xbar``,
       ``hbf_iq``, ``hbf_store``, ``hbf_dly``, ``hbf_geom``
     - not finished in the first ``make synth`` run when its figures were
       taken. ``hbf_interp`` (the selection of the coefficient set once per
       engine included) and ``hbf_ctl`` were still in ABC after about 40
       minutes on the shared machine. The earlier single-unit figures of
       ``hbf_dly``, ``hbf_geom``, ``hbf_xbar`` and ``hbf_iq`` met
       3,000 ps, ``hbf_geom`` before its pipelined preparation

Reduced size
------------

The top level runs at the reduced size (two groups and engines, 32 channels,
rings of 1,008 rows) with frames of 8 cycles. The tests space their
triggers by the engine time as well as the rows of each event (Registers and
event sequencing, Trigger spacing). Every test of ``dv/tests/top_tests.txt``
except those below passes there at seed 1 (``make top-NAME SIZE=reduced``):
``smoke``, ``element``, ``lines8_10``, ``skew_40``, ``skew_10``,
``focal_40``, ``focal_10``, ``clock_stop``, ``rejoin_40``, ``rejoin_10``,
``core_reset_dead``, ``desc_ring``, ``ring_wrap``, ``all_stop``,
``compound_inflight``, ``rate_change``, ``table_swap``, ``random_1`` to
``random_5``, ``resets``, ``fnum4``, ``afe_reset``, ``engine_lag``,
``mixed64``, ``fnum05_plane``, ``entry_step``, ``dropout_40`` and
``span_limit``. Every one of them except ``span_limit``, which checks only
the configuration checker, compares the DRAM image on the point grid with
noise and finds it bit-exact with the model. ``entry_step`` and ``mixed64``,
which CI runs at full size, were run at the reduced size on this tree's
parts before their last merge and on this tree respectively.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test at the reduced size
     - Reason
   * - ``lines8_40``, ``lines32_10``, ``throughput``, ``accuracy``,
       ``delay_sweep``, ``iq_full``, ``axi_errors``, ``geometry_sweep``,
       ``span_moving``
     - not expressible: their events need eight engines, 32 lines or the
       full array, and the checker refuses them at two engines with the rate
       or line rule, so no context waits for a trigger
   * - ``ring_span``
     - its point is the full-size ring. At 32 channels no transmit angle
       reaches 2,048 rows (658 at most)
   * - ``skip``
     - not expressible: the test requires a trigger skipped with a context
       and gets none (34 triggers bound, 6 found no context, image
       bit-exact). It relies on short events whose first seeds take longer
       than the triggers that follow them. At full size they have eight
       lines, prepared in about 700 cycles (``unit-geom``), while at two
       engines they have two, prepared in 276 cycles, which is about the
       minimum trigger spacing of 32 rows at 40 MS/s (267 cycles), so the
       engines never fall a whole event behind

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
   * - ``make formal``
     - the proofs of the AFE FIFO, the output unit's address guard and the
       order of the sum unit's results are bounded (see the verification
       page, "Formal proofs"), because ``abc pdr`` left the FIFO and the
       result order undecided after 10 minutes each. The guard's port-level
       property does not cover a read that overtakes a write whose address is
       not yet issued. The context allocator proofs take the staged bit from
       the sequencer and do not check the contents of the staging copy.
   * - hierarchical verilation
     - not built. Verilator refuses ``hbf_engine`` as a hierarchical block
       because its ports are interface modports, and ``hbf_dly_lane``
       because its bound checker and cover module reach signals inside it.
       ``hbf_dly_track`` builds as one, but every instance then runs as a
       model of its own behind DPI calls, and ``unit-dly`` ran 2.3 times as
       long for 14% less compile time (verification page, "Continuous
       integration"), so the top level is still verilated flat
   * - ``make synth``
     - bottom-up, every unit alone at full size, two at a time. The first
       complete run had finished ``hbf_timebase``, ``hbf_engine_seq``,
       ``hbf_out``, ``hbf_sum`` and ``hbf_apod``, each meeting 3,000 ps, and
       was still running the others (see "Synthesis timing"). The top and
       the engine as a whole are not synthesized
   * - ``make pnr``
     - lays out ``hbf_timebase``, ``hbf_engine_seq`` and ``hbf_apod`` at full
       size and ``hbf_sum`` at the reduced size. Only ``hbf_engine_seq`` has a
       clean layout so far (see the synthesis page, "Layout"). A layout of
       ``hbf_apod`` with the earlier minimum port delays of 50 ps passed
       clock-tree synthesis with 2,482 hold buffers and was stopped in
       detailed routing, in its second pass with about 2,900 violations left,
       after about three hours on the shared machine. The other units
       are past about 40,000 cells at full size and have no reduced size of
       their own parameters yet. The synthesized netlist of the whole block
       has not run a top-level test, because neither the block nor the
       reduced top has been synthesized whole
