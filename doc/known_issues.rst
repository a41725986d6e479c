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
grid unless the test sets its own scene. ``.ci/run`` runs every test of
``dv/tests/top_tests.txt`` at its size and seed 1 on echo data, and the tests
below fail.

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

Surviving planted faults
------------------------

Rows of ``dv/mutants/mutants.tsv`` that survive their test, or that cannot be
judged because their test fails without the fault, are listed here.
``make mutants`` reports them and does not fail the run while they are
listed. No row is listed at present. Rows m08, m12, m22, m25 and m31 to
m33 are inactive because the lines they change were rewritten or removed,
and rows m34 to m37 because the script did not draw them. Rows m31 to m33
and m38 to m41 were drawn by the script to replace them, so 30 rows are
active. Row m20, a reset value that no test can show, is waived in its row
because no equivalence check decided it (verification page, "Planted
faults").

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
     - missed. A two-core run of commit 92d605b took 4,047 s and 7,512 s
       of CPU time on a loaded machine: the full-size build ended at 1,580 s,
       the reduced-size build at 2,921 s, the top-level tests at 3,526 s, and
       the planted faults, which start after the unit tests, last
       (verification page, "Continuous integration"). The tree since adds
       two short top-level tests and a longer formal proof of the AFE
       FIFO. Hierarchical verilation, which would compile the engine once,
       is not built
     - ``taskset -c 0,1 bash .ci/run``
   * - Cover points of the verification plan, hit by ``make coverage``
     - missed. ``c_mix_below`` cannot be reached and is listed under
       "Missed cover points". The line and branch targets are met.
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
     - the register manual now specifies the delay-span rule over the lanes
       that the directivity cutoff weights, found with the lanes' own
       fixed-point test (Delay-span rule, Stations), and the engine-lag rule
       counts the readiness lead of the lanes it removes. An empty
       directivity range keeps its place on the array, found on a convex
       probe from the angle about the center of curvature, so a cone that
       crosses the array between two checkpoints is counted. ``make -C
       dv/model span`` shows in C that two phased lines steered past the
       cutoff, which the present rule refuses at 2,233 rows, are accepted at
       119 rows with an exact span of 77, and that ``cone_across_linear`` is
       refused at 2,186 rows (exact 2,175), where the prototype before gave
       11. The register-level checker of the model and the RTL
       (``make unit-ctl``, ``make unit-ctl_reduced``) apply the new rule.
       The rounding of ``D2`` and ``proj`` can also pass the element next to
       the place of an empty range for a depth or two inside an interval
       whose two ends are empty at that place, and the extra element of
       ``[G0, G1]`` is not added there. A search of 10,000 random single-line
       events on linear and convex probes, outside the span check, found 11
       such events, all at the narrowest cutoff (``dir_cos`` 32,764). On a
       linear probe of 11 elements of 0.4 mm (plane wave, 11,660 kHz,
       ``fnum`` 78, ``line_pos0`` 720, ``steer0`` 718) element 3 passes at
       depths 39 and 40 while the stations at 36 and 64 are both ``[4, 3]``.
       Whether this can put the exact span or lag above the rule was not
       searched. Adding the extra element to empty ranges as well raises the
       largest span margin over the random events from 88 to 1,720 rows, so
       the rule is left as it is. Found by a search of random events.
   * - engine rate within an event
     - the register manual now specifies the engine-lag rule (code 11),
       which refuses an event whose windows an engine at its full rate,
       delayed only by waits for data, would read after the ring overwrote
       them, and gives the trigger spacing that its start assumes. The rule
       follows the readiness bound of a line while it has no counted lane.
       ``make -C dv/model span`` shows in C that the rule is never below the
       exact schedule over 1,713 events at both sizes and accepts no event
       whose exact windows would be overwritten, and it refuses the lines
       that reach the array from beside it (``lag_beside_two_elements``,
       ``lag_shared_line``). ``span_moving`` at 39,727 kHz breaks both rules
       (lag 4,523 rows), and 38,414 kHz is the highest rate accepted. The
       exact schedule waits for every lane inside the aperture, whatever its
       window entry, as the readiness bound of the lane page and the engine
       do. Counted only over lanes with a nonzero entry, ``lag_zero_entries``
       (reduced size, rule lag 467) would have an exact lag of 1,354 and
       overwrite windows from depth 10,706. The RTL applies the rule
       (``make unit-ctl``, ``make unit-ctl_reduced``), so an event such as
       ``span_moving`` at 39,727 kHz is refused
   * - delay-span rule between checkpoints
     - the register manual now specifies the rule as a bound over every depth,
       from the chords of the delays between checkpoints and bounds on their
       curvature (Delay-span rule, Bound between checkpoints), with the sets
       over the elements that hold lanes and the near distance of a falling
       element table. ``make -C dv/model span`` shows in C that it is never
       below the exact span over the 96 geometry-sweep events, 1,600 random
       events at both sizes, the quoted cases and the cases of the review,
       at most 21 rows above it over the sweep. The 7-line linear focused
       event that the present rule accepts at 2,048 rows (exact span 2,049
       at depth 1,579) is refused, and so is ``span_falling_table`` (2,100
       rows, exact 2,087). The RTL applies the new rule (``make
       unit-ctl``, ``make unit-ctl_reduced``)
   * - triggers faster than the preparation
     - the trigger hold-off (Registers and event sequencing, Trigger
       hold-off) charges a skipped event a whole preparation whenever its
       preparation can have started before its trigger, because ``hbf_geom``
       does not stop a preparation that has begun. A run of short events
       triggered faster than their preparation allows therefore loses about
       every second event, where about one in a hundred would have to go
       (8 lines at 40 MS/s with ``N = 48`` every 772 cycles, worked through
       the manual's rules). No window is lost. Stopping a preparation when
       its trigger skips it would close the gap
   * - trigger before the last window row
     - an event cut by an early trigger keeps its full engine time in the
       hold-off, so the triggers after it are skipped until that time has
       passed, although the engines leave the cut event at its data end.
       An event of 32 lines at 10 MS/s with ``N = 16,384`` cut 100,000
       cycles after its trigger, followed by 1-line events every 660 cycles,
       loses about 1,060 triggers by the manual's rules
   * - engine time of the hold-off
     - ``E`` is ``F`` plus 16 sample periods, and ``F`` already holds the 16
       periods of the start allowance, so triggers that the engines could
       follow are skipped now and then when they are spaced within 16 sample
       periods of ``E``. This is the manual's spacing rule
   * - start latency of a trigger
     - the bind update of the hold-off uses ``L``, the cycles from a
       trigger's time to its ``evt.start``, which depends on the gather
       window and on when each port's FIFO shows its mark. The front-end
       page does not give it to the cycle, so the top-level testbench gives
       the model a range of five cycles for each trigger and accepts either
       outcome for a trigger whose outcome changes inside that range. The
       unit testbench of ``hbf_ctl`` drives ``evt.start`` itself and checks
       every trigger exactly
   * - reach of an event
     - ``Z`` is ``F + 4``, and ``F`` bounds the rows that the engines wait
       for on the schedule of the engine-lag rule. The readiness bound of a
       lane can lie up to about ``5 + entry_step`` rows past the counted
       window ends (Front end, Ring store). Whether that can put a row that
       an engine waits for at ``B + Z`` or later, so that after a drop of the
       rate right after row ``B + Z - 1`` the engines start the next event
       more than 16 sample periods after its trigger, was not worked
       through. ``Z`` lies up to 1,092 rows above the exact end of the
       furthest window (``make -C dv/model span``), and a drop of the rate
       inside that margin is still taken as a loss of every port. A port
       that stops for good after its rows are in still flags the newest
       event (design review, Z6). Found by the review of the reach
   * - reset handshake of an AFE FIFO
     - the AFE side holds its ready level low for at least two frame edges
       and then runs again without an acknowledgement from the core. The
       core sees the low level and stops reading before the cleared write
       pointer reaches it only because at least two core clock edges fall
       between two frame edges. The formal proof of ``hbf_afe_fifo`` fails
       at step 17 with one core edge and passes its 46 steps with two
   * - compounding at long DRAM latency
     - at 1,500 cycles of latency ``hbf_out`` took about two latencies per
       compounding block, so compounded events of 8 lines stalled the
       stream and the ring overwrote the windows of waiting events. This was
       seen before a read was made to wait only for the newest earlier write
       of its own block. Run again at 1,500 cycles (``make top-throughput
       TOP_ARGS=+dram_latency=1500``, full size, seed 1), the block did not
       hang: the run ended with 4 of its 6 triggers skipped and counted in
       ``SKIP_COUNT``, 1,041 writes and 520 compounding reads, at most 16 of
       each in flight. The model has no timing and expects every event, so
       8,100 of the 8,336 image words differ from it, and the run does not
       show whether the lines of the two events that ran are bit-exact.
       Even without a stall of its own the
       unit cannot carry that stream at 1,500 cycles. Its 16 bursts of 64
       bytes in flight per direction move at most 0.68 bytes per cycle,
       while 8 RF lines at 40 MS/s need 3.84 bytes per cycle of writes and
       as much again of compounding reads. At the 500 ns of the
       requirements (167 cycles) they move 6.1 bytes per cycle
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
   * - readiness lead over lanes without weight
     - the readiness bound counts every lane inside the aperture, including
       those that the directivity cutoff removes and those with a zero window
       entry, so it can lead the largest weighted window end by their delay
       spread (43 rows in the convex pass of ``unit-engine``, more where a
       wide aperture of a steered line is mostly cut). The reduced-size ring
       budget of the store page allows the bound a lead of 5 rows, so there
       an event whose weighted windows fit the ring can be flagged overrun. The engine-lag rule, which
       the RTL applies, counts both the
       spread and the bound of a line without counted lanes, but still
       allows a lead of 5 rows where the ``n - A_n`` term adds up to 4 more
       at 40 MS/s with one slot. At full size the
       ring keeps 2,032 rows beyond the delay span, and ``top-ring_span``
       passes with this bound. Found by reasoning, not seen in a test
   * - rejoin check of ``unit-ctl``
     - the testbench updates its copy of ``TIMING`` when the write response
       is taken, but the register takes a write at the edge at which
       ``BVALID`` rises (register manual, Bus), and ``rejoin_cycles``
       follows two cycles later. When ``BREADY`` stays low for the first two
       cycles of ``BVALID`` after a write that changes ``TIMING.loss``, the
       testbench compares ``rejoin_cycles`` with the old loss. ``unit-ctl``
       and ``unit-ctl_reduced`` therefore fail at seeds 4 and 5 in the
       register tests (seed 4: expected 118, seen 7), on a design that
       follows the manual. CI runs seed 1. Moving the testbench's update of
       ``TIMING`` to the first cycle of ``BVALID`` made seeds 1 to 5 pass at
       both sizes in a trial copy
   * - delays past a probe's last element
     - the top-level delay monitor skips channels at and past the probe's
       element count, whose delays come from table words the tests never
       write. Only ``unit-geom``, which writes all 128 entries, checks them

Synthesis timing
----------------

``make synth`` synthesizes every unit alone at full size and the top with
the units as black boxes (ASAP7, slow corner, 3,000 ps, before placement,
paths from the resets into registers cut), with port delays taken from the register boundary of each
interface. From an empty build folder on commit d34bf7e, three runs side by
side, the top and every unit but ``hbf_ctl`` met 3,000 ps. ``hbf_ctl`` meets
it on 9d8672b (``make synth-unit-hbf_ctl``), and no other unit has changed
between the two commits, but ``make synth`` has not been run as one on
9d8672b. What is open:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Reason
   * - margin of ``hbf_ctl``
     - the unit meets the period with +11.9 ps on its ``ctl.tbl_data``
       output and +152.9 ps inside, from the product of ``u_mul_need``
       through the sag of ``hbf_ctl_span_sets`` (57 cells). Every multiplier
       operand of the checker's own units comes from a register. The
       checker's copy of ``hbf_geom_line``, which ``hbf_geom`` shares, still
       feeds its one time-shared ray multiplier through the select of its
       step, with a subtract in the two interpolation steps. None of its
       paths is among the 20 worst endpoints of the unit, which end at
       +248.2 ps, and a register there would lengthen the preparation of
       every line in ``hbf_geom`` as well
   * - constraints against the layouts
     - only ``hbf_timebase``, ``hbf_engine_seq`` and ``hbf_sum`` are laid
       out clean on the constraints of ``syn/clocks.sdc``, and every other
       unit must be laid out again for sign-off. ``make
       pnr-top-reduced``, which times the block's ports with propagated
       clocks, has not run, because the
       reduced top holds all of ``hbf_ctl`` and ``hbf_geom``, which have no
       size parameter. OpenSTA takes one clock latency for both corners, so
       at the fast corner the hold of registered inputs is checked about
       100 ps too optimistically where the tree there is shorter than the
       200 ps of the hand-off, against 80 ps of hold uncertainty and repair
       margin. The first layout of ``hbf_store`` put its tree at about
       650 ps, and if that holds the hand-off latency must be raised to it
   * - reset distribution
     - the ``rst_n`` pin of every unit alone takes the input delay of the
       block's ``rst_n`` port, so the tree that carries the reset from that
       port to the units is in no budget. The paths from ``rst_n`` through
       the reset gates of the AXI valids and readies to the block's outputs
       keep at least 1,113.0 ps at WC in the synthesis of ``hbf_out`` and
       ``hbf_ctl`` alone, but no layout of the assembled block has measured
       that tree
   * - per-block list of ``make synth-top``
     - the timing step lists the worst 20,000 endpoints, which at full size
       are all direct wires between units at 0.0 ps, so the list names only
       two of the eight engines
   * - the units' timing models in ``make synth-top``
     - each black box carries the port budgets of its unit, not its own
       timing. A path across an interface is covered only if both units
       meet their budgets and the top meets the models

Reduced size
------------

The top level runs at the reduced size (two groups and engines, 32 channels,
rings of 1,008 rows) with frames of 8 cycles. The tests space their
triggers by the engine time as well as the rows of each event (Registers and
event sequencing, Trigger spacing).

Every test of ``dv/tests/top_tests.txt`` was run at the reduced size on
commit ``b363ec3`` (``make top-NAME SIZE=reduced SEED=N``). The 34 tests in
the first row of the table below passed at seeds 1 to 4, and so did the
further runs of its other rows. The 11 tests of the table after it failed at
seed 1 for the reasons given there. Every passing test except
``span_limit``, which checks only the configuration checker, compared the
DRAM image with the model and found it bit-exact. ``entry_step`` and
``mixed64`` are run at full size by CI.

Each test of ``dv/tests/top_tests.txt`` was also run at seed 1 at the size
at which CI does not run it, on 166c901 and again on 957cbea (``make
top-NAME SIZE=...``). Every test passed except the eleven listed below as
not expressible at the reduced size, which stop when the checker refuses
their events (``ring_span`` finds no transmit angle that reaches 2,048
rows at 32 channels, 659 at most). The front-end and reset changes after
957cbea were run only at the sizes of the list and in the tests named in
their commits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Seed
     - Tests passed at the reduced size on ``b363ec3``
   * - 1 to 4
     - ``smoke``, ``element``, ``lines8_10``, ``skew_40``, ``skew_10``,
       ``focal_40``, ``focal_10``, ``clock_stop``, ``rejoin_40``,
       ``rejoin_10``, ``core_reset_dead``, ``desc_ring``, ``ring_wrap``,
       ``all_stop``, ``compound_inflight``, ``rate_change``,
       ``table_swap``, ``random_1`` to ``random_5``, ``resets``, ``fnum4``,
       ``afe_reset``, ``engine_lag``, ``mixed64``, ``fnum05_plane``,
       ``entry_step``, ``dropout_40``, ``span_limit``, ``skip``,
       ``probe_change`` and ``zero_entry``
   * - 6 to 26
     - ``random`` (``make top-random``)
   * - 11 to 18
     - ``random`` with ``TOP_ARGS=+long``, the seeds of ``make
       random-long``
   * - 1
     - ``mixed64`` with ``TOP_ARGS=+long`` (128 triggers, worst lane idle
       12 cycles at an event change)

``skip`` takes its last frame from a different set of events at the reduced
size. At full size its four short events of one line per engine are
prepared in about 700 cycles (``unit-geom``), longer than the triggers that
follow them. At two engines they would have two lines, prepared in about
276 cycles, which is about the least trigger spacing of 32 rows at 40 MS/s
(267 cycles), so the engines never fall a whole event behind and no trigger
is skipped with a context. The reduced frame has four lines of 256 samples
at 20 MS/s near element 5, off the axis of a transmit focused in front of
the array centre. Each reads 149 rows, while the engines take 250 sample
periods for it (Registers and event sequencing, Trigger spacing), so
triggers 8 rows after those rows outpace the engines. At seed 1 the run
binds 28 triggers, skips 7 with a context and 5 with none, and the image is
bit-exact.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test at the reduced size
     - Reason
   * - ``lines8_40``, ``lines32_10``, ``throughput``, ``accuracy``,
       ``delay_sweep``, ``iq_full``, ``axi_errors``, ``geometry_sweep``,
       ``span_moving``, ``aperture_limit``
     - not expressible. Their events need eight engines, 32 lines or the
       full array, and the checker refuses them at two engines with the rate
       or line rule, so each run stops with no context waiting for a
       trigger
   * - ``ring_span``
     - not expressible. Its point is the full-size ring, and at 32 channels
       no transmit angle reaches 2,048 rows (658 at most, at the largest
       angle searched, 20,000). The test then runs that event, two lines of
       3,072 samples under a plane wave steered about 70 degrees, and 12,766
       of its 18,576 image words differ from the model, from sample 1,481 of
       line 0 of the first trigger. Every lane delay matches the model. The
       windows advance fewer rows per depth sample than the engine forms
       frames, so the engine falls behind the ring. A probe of the store
       responses in a scratch copy showed the oldest windows blocked with
       ``RING_OVERWRITTEN`` from committed row 1,739 of the first event on,
       and every line header with wrong samples carries the overrun flag,
       which the model, having no timing, does not expect. The triggers
       follow the rows of each event by 4 rows, less than the engine time of
       3,072 depth samples, so line 0 of the later triggers starts behind
       the ring and is wrong from sample 0. The engine-lag rule
       of the register manual refuses the event with code 11. Its C
       prototype (``hbf_check_event`` and ``hbf_check_exact`` of the model),
       called on this event at the reduced size, gives a lag of 1,473 rows
       (exact 1,467) against the ring of 1,008, and the exact schedule
       overwrites a window first at depth 1,417. The failure was seen on
       the RTL checker before it applied the engine-lag rule, which now
       refuses the event. The test has not been run at the reduced size
       since

The delay-span rule of the checker is the full-size limit of 2,048 samples
at both sizes. At the reduced size the engine-lag rule refuses the events
whose windows the 1,008-row ring cannot hold, in the RTL and in the model's
register-level checker.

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
   * - checker arithmetic
     - the walk of the configuration checker (``hbf_ctl_span`` and its
       units) runs once per swap but has its own pipelined units for every
       step. A generic Yosys count of ``hbf_ctl_span`` alone gives 201
       multiply cells, 90 memories and 34,776 bits of pipeline registers, more
       than a beam engine. One shared datapath with at most 12 multipliers
       and one square root, sequenced over the steps of the walk within
       33 million cycles for the largest table, is not built, so
       ``hbf_ctl`` cannot be laid out as it stands
   * - hierarchical verilation
     - not built. Verilator refuses ``hbf_engine`` as a hierarchical block
       because its ports are interface modports, and ``hbf_dly_lane``
       because its bound checker and cover module reach signals inside it.
       ``hbf_dly_track`` builds as one, but every instance then runs as a
       model of its own behind DPI calls, and ``unit-dly`` ran 2.3 times as
       long for 14% less compile time (verification page, "Continuous
       integration"), so the top level is still verilated flat
   * - ``make synth``
     - bottom-up, every unit alone at full size, then the top with the
       units as black boxes. Every unit and the top meet 3.0 ns on the
       present RTL, from two runs (see "Synthesis timing"), not yet from one
   * - ``make pnr``
     - lays out every unit, those past about 40,000 cells at a reduced size
       of their own parameters (see the synthesis page, "Layout"). Only
       ``hbf_timebase``, ``hbf_engine_seq`` and ``hbf_sum`` have clean
       layouts. ``hbf_xbar`` does not route with its hold buffers, and
       the detailed routing of ``hbf_interp`` was stopped past 10 GB.
       ``hbf_out`` routes with no DRC violation and meets setup at both
       corners and hold at WC, but misses hold at BC by up to 2.8 ps on 15
       registered outputs of its AXI4 master, because its routed tree is
       faster at BC than the estimate of the hold repair by more than the
       margin of 50 ps.
       ``hbf_apod`` at full size meets setup and hold at both corners and
       ends with two router DRC violations (M5 spacing between the ``clk``
       pin and its neighbouring pins at the die edge, first attempt), and
       ``hbf_store`` at its reduced size stopped in clock tree synthesis at
       the resizer's buffer limit, with setup failing at WC by 203.5 ps at
       the ``ring.rsp_valid`` port and 4,213 hold endpoints at the bank
       macros' write data pins (see the synthesis page, "Layout"). ``hbf_ctl``
       and ``hbf_geom`` have no size parameter that brings them near 40,000
       cells, so their layouts would run far longer than two hours.
       ``hbf_out`` is laid out at
       full size (43,725 cells), because two engines give hardly fewer. The
       other units have not finished a layout with the present
       constraints. No netlist of the block
       has run a top-level test. ``make gate-top`` runs ``smoke`` on the
       netlist of the reduced top, but its synthesis (``make
       synth-top-reduced``) had not written one when it was stopped after
       105 minutes on the shared machine, at 8.6 GB and before ABC
       (verification page, "Gate-level simulation")
