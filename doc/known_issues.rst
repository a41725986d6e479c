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
``dv/tests/top_tests.txt`` at its size and seed 1 on echo data, and only
``top-accuracy`` and ``top-span_moving`` failed.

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
     - missed. A two-core run of this tree, before its last RTL change,
       took 5,089 s: the unit builds 2,125 s and the full-size build
       1,947 s beside each other, the top-level tests ended at 4,126 s and
       the planted faults took 2,791 s beside them (verification page,
       "Continuous integration"). Hierarchical verilation, which would
       compile the engine once, is not built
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
       directivity range keeps its place on the array, so a cone that
       crosses the array between two checkpoints is counted. ``make -C
       dv/model span`` shows in C that two phased lines steered past the
       cutoff, which the present rule refuses at 2,233 rows, are accepted at
       119 rows with an exact span of 77, and that ``cone_across_linear`` is
       refused at 2,186 rows (exact 2,175), where the prototype before gave
       11. The RTL and the register-level checker of the model do not yet
       apply the new rule, so they still refuse the first kind of event
   * - engine rate within an event
     - the register manual now specifies the engine-lag rule (code 11),
       which refuses an event whose windows an engine at its full rate,
       delayed only by waits for data, would read after the ring overwrote
       them, and gives the trigger spacing that its start assumes. The rule
       follows the readiness bound of a line while it has no counted lane.
       ``make -C dv/model span`` shows in C that the rule is never below the
       exact schedule over 1,709 events at both sizes and accepts no event
       whose exact windows would be overwritten, and it refuses the lines
       that reach the array from beside it (``lag_beside_two_elements``,
       ``lag_shared_line``). ``span_moving`` at 39,727 kHz breaks both rules
       (lag 4,523 rows), and 38,414 kHz is the highest rate accepted. The
       exact schedule waits for that bound only where no lane lies inside
       the aperture. The engine also holds to an older reference where every
       lane inside the aperture has a zero window entry, which neither
       follows. Counted that way, full random event 307 of the span check
       would have an exact lag of 492 against the rule's 490. Found by
       reasoning. The RTL does not yet apply the rule, so an event such as
       ``span_moving`` is still accepted, and its lines carry the overrun
       flag from depth 14,541 on, where the store blocks the windows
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
       rows, exact 2,087). The RTL does not yet apply the new rule, so it
       can still accept an event whose span is a few rows above 2,048. The
       ring holds 4,080 rows at full size, so none of those windows is
       overwritten
   * - open review rows of the new checker rules
     - a second review of the specified rules found two faults, rows S9 and
       S10 of the design review. Where every lane inside the aperture of a
       line has a zero window entry (entry 0 of a Hann table, on the
       aperture edge), the engine holds an older readiness reference that
       the lag rule does not follow. At the reduced size the rule gives a
       lag of 467 rows and accepts an event whose windows are overwritten
       from depth 10,706 (exact lag 1,354), and the trigger spacing ``F`` is
       short by the same amount. On a convex probe of small radius with a
       narrow cutoff the place of an empty directivity range can lie on the
       wrong side of its least-``D2`` element, so an element weighted only
       between two checkpoints is left out of the interval's set. No case
       was found where that puts the exact span above the rule. Both must be
       fixed in the specification before the rules' RTL is written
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
   * - readiness lead over lanes cut by directivity
     - the readiness bound counts the lanes inside the aperture that the
       directivity cutoff removes, so it can lead the largest weighted window
       end by their delay spread (38 rows in the convex pass of
       ``unit-engine``, more where a wide aperture of a steered line is
       mostly cut). The reduced-size ring budget of the store page allows the
       bound a lead of 5 rows, so there an event whose weighted windows fit
       the ring can be flagged overrun. The present delay-span rule of the
       RTL counts every channel inside the aperture and so covers the
       spread. The engine-lag rule of the register manual counts both the
       spread and the bound of a line without counted lanes, but still
       allows a lead of 5 rows where the ``n - A_n`` term adds up to 4 more
       at 40 MS/s with one slot. At full size the
       ring keeps 2,032 rows beyond the delay span, and ``top-ring_span``
       passes with this bound. Found by reasoning, not seen in a test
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

``make synth`` synthesizes every unit alone at full size and the top with
the units as black boxes (ASAP7, slow corner, 3,000 ps, before placement,
data pins only), with port delays taken from the register boundary of each
interface. Every unit with figures on this RTL meets 3,000 ps (see the
synthesis page, "Results"). What is still open:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Reason
   * - ``hbf_geom``
     - no figures on this RTL. Its run did not start before the session's
       runs ended
   * - ``make synth-top`` at full size
     - not finished. The flat top holds the product multipliers of all
       eight engines, and ABC was given 350,149 generic gates in one module.
       The run was stopped after about 20 minutes at a load average of about
       40. The reduced size (two engines) meets 3,000 ps
   * - ``make synth`` as a whole
     - not run from a clean clone on this RTL. The unit figures come from
       single-unit runs (see the synthesis page, "Results")
   * - the units' timing models in ``make synth-top``
     - each black box carries the port budgets of its unit, not its own
       timing. A path across an interface is covered only if both units
       meet their budgets and the top meets the models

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
``mixed64``, ``fnum05_plane``, ``entry_step``, ``dropout_40``,
``span_limit``, ``skip`` and ``probe_change``. Every one of them except ``span_limit``, which checks only
the configuration checker, compares the DRAM image on the point grid with
noise and finds it bit-exact with the model. ``entry_step`` and ``mixed64``,
which CI runs at full size, were run at the reduced size on this tree's
parts before their last merge and on this tree respectively.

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
triggers 8 rows after those rows outpace the engines. At seed 1 (``make
top-skip SIZE=reduced``) the run binds 28 triggers, skips 7 with a context
and 5 with none, and the image is bit-exact.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test at the reduced size
     - Reason
   * - ``lines8_40``, ``lines32_10``, ``throughput``, ``accuracy``,
       ``delay_sweep``, ``iq_full``, ``axi_errors``, ``geometry_sweep``,
       ``span_moving``, ``aperture_limit``
     - not expressible: their events need eight engines, 32 lines or the
       full array, and the checker refuses them at two engines with the rate
       or line rule, so no context waits for a trigger
   * - ``ring_span``
     - its point is the full-size ring. At 32 channels no transmit angle
       reaches 2,048 rows (658 at most)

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
     - bottom-up, every unit alone at full size, two at a time, then the top
       with the units as black boxes. It has not been run as a whole from a
       clean clone on this RTL. ``hbf_geom`` has no figures on it (see
       "Synthesis timing")
   * - ``make pnr``
     - lays out every unit, those past about 40,000 cells at a reduced size
       of their own parameters (see the synthesis page, "Layout"). Only
       ``hbf_timebase`` and ``hbf_engine_seq`` have clean layouts, and
       ``hbf_store`` at its reduced size stopped in clock tree synthesis at
       the resizer's buffer limit, with setup failing at WC by 203.5 ps at
       the ``ring.rsp_valid`` port and 4,213 hold endpoints at the bank
       macros' write data pins (see the synthesis page, "Layout"). ``hbf_ctl``
       and ``hbf_geom`` have no size parameter that brings them near 40,000
       cells, so their layouts would run far longer than two hours, and
       ``hbf_interp`` has no size parameter. ``hbf_out`` is laid out at
       full size (48,474 cells), because fewer engines make it larger. The
       other units have not finished a layout with the present
       constraints. No netlist of the block
       has run a top-level test. ``make gate-top`` runs ``smoke`` on the
       netlist of the reduced top, but its synthesis (``make
       synth-top-reduced``) had not written one when it was stopped after
       105 minutes on the shared machine, at 8.6 GB and before ABC
       (verification page, "Gate-level simulation")
