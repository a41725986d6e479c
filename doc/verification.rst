Verification
============

The block is verified at two levels. Unit testbenches check the hardest
units against references of their own, and the top-level testbench checks the
whole block, at full size and through its pins, against one transaction-level
reference model. The model and the top-level tests are written from this
specification alone. Every test is self-checking, runs from a fixed seed,
has a cycle watchdog and prints ``TEST PASSED`` only when its checks ran and
passed. Concurrent assertions in bound checker modules (``rtl/hbf_chk.f``)
are compiled into every simulation.

Reference model
---------------

``dv/model`` is a C model of the block, bit-true at every rounding point of
the datapath pages. It decodes the register writes of a test, decides which
event runs at each trigger, and predicts the DRAM image: line headers, sample
blocks, compounding and descriptors. It also generates the echo data of a test
(point-target grids, points on the lines of the event and speckle phantoms,
with the event's transmit pulse and geometry) and carries a double-precision
delay-and-sum beamformer with exact delays and the exact echo, from which the
delay and output accuracy are measured. ``make -C dv/model check`` runs the
model's own checks, such as its delays against the double-precision delays
over a sweep of probes and transmit modes, and the tracker's residual search
against the closed form of the delay page.

The output error is split into three parts that add up to it:

.. list-table::
   :header-rows: 1

   * - Part
     - Compared signals
   * - delay step
     - the exact echo at the applied delays against the exact echo at the
       double-precision delays
   * - interpolator
     - the loaded table, with its rows blended exactly by the sub-phase, in
       double precision on the unrounded echo, against the exact echo at the
       applied delays
   * - fixed point
     - the bit-true output against that filter (ADC rounding, the blend and
       output roundings and saturation)

The test pulse is a Gaussian-modulated cosine with a fractional bandwidth of
60% at -6 dB, the pulse of the lane page. ``make -C dv/model accuracy`` runs
the top-level accuracy cases in the model alone, without RTL simulation, and
``accuracy-long`` the cases of ``+long``.

``make -C dv/model span`` compares the delay-span rule and the engine-lag rule
of the register manual, as prototyped in the model, with the exact figures of
the lanes. The exact span is, at every depth of the event, the largest window
row less the smallest over every channel that the aperture and the directivity
cutoff weight, plus the 8 taps, and the exact lag comes from the engine
schedule of the lag rule run depth by depth. That schedule waits for the
window ends of every lane inside the aperture, whatever its window entry,
and, for a line with no lane inside its aperture at a depth, for its
readiness bound at the least latency less the lead that the ring budget
holds. It takes the events of
``geometry_sweep`` and of its ``+heavy`` set at 10 and 40 MS/s, with 3 and 7
lines and 512 and 16,384 samples, and the phased events steered 39 degrees at
both depths as well (96 events), 800 random events at each size, the cases
of the register manual's margin table and the failing cases of the design
review of the span rule under their own names (``lag_beside_two_elements``,
``lag_beside_linear``, ``lag_shared_line``, ``span_reduced_lanes``,
``cone_across_linear``, ``cone_across_convex``, ``cone_place_convex``,
``span_falling_table``, ``lag_zero_entries``, ``lag_zero_entries_40`` and
``lag_zero_entries_full``). Over the sweep the exact span must also equal
that of the model's own lane walker. Both rules must never be below the
exact figures, no event whose exact windows would be overwritten may be
accepted, and over the 96 sweep events the span rule must stay within 128
rows of the exact span. The review
cases must also be refused where the exact figures pass the limits, the span
of ``span_reduced_lanes`` must stay within 128 rows of the exact span, and in
``cone_across_convex`` and ``cone_place_convex`` every element that the
lanes pass between two checkpoints (16 and 36, 784 and 900) must lie in the
set that the rule forms for that interval. The stations of the prototype
(``hbf_check_station``) must give exactly the aperture and directivity range
of the lanes' own tests at every depth of a stretch of the three cone cases,
and the bounds of single intervals (``hbf_check_interval``) must give the
span of the whole rule in the sweep, the quoted and review cases and one
random event in eight. It runs outside CI. The register-level checker of
the model applies both rules by calling the same prototype, so the top-level
tests expect their verdicts. The RTL applies both rules.

For every entry of an accepted request the register-level checker also forms
the hold-off figures of the register manual (Registers and event sequencing,
Hold-off figures) from the same walk: the engine time, the preparation term,
the change time, the headroom and the reach ``Z``. It keeps them per bank, so
they change roles with the table, and they travel with an entry to the
trigger that binds it. The model runs the trigger hold-off of the register
manual on them. It takes the cycle of every trigger from the testbench and
predicts which triggers the hold-off skips, the predicted start delay (``HOLD_DELAY``), and
for the next trigger the first cycle at which it is bound with no delay and
the last cycle before which it is skipped. Skips of the backstop and
triggers that find no context cannot be predicted without timing, so the
testbench gives the model those outcomes as it sees them. A trigger that
finds no context is tested and updates the state like any skip.

``make -C dv/model check`` compares the reach of every event that its own
cases run with the end of the event's furthest weighted window, as the
model's lane walker finds it. ``Z`` must never be below that end nor above
``F + 4``, and the log gives the least and largest margin. ``make -C dv/model
span`` makes the same comparison against the exact figures for every accepted
event of its sets. The top-level testbench takes ``Z`` of a trigger from the
model to decide whether a gap of a port is timed against ``loss_cycles`` or
``rejoin_cycles`` (Front end, Loss timeout). A gap that a test draws within
4 cycles of the timeout that applies stops the test, because its outcome
would depend on the synchronizer.

The start latency ``L`` of a trigger, from its time to its ``evt.start``,
enters the update of the preparation time, but the pins do not show it and
the register manual gives it only through the event start path of the front
end, whose read side has no stated cycle count. The testbench therefore
gives the model a range for every trigger. The nominal value runs from the
trigger's time to the first core edge after the earliest frame edge of the
mark, plus ``SYNC_STAGES``, the gather window and one cycle, and the range
reaches one cycle below it and three above, assuming a batch with room. The
model keeps one hold-off state at each end of the range. Because the test
and every update never fall as ``L`` grows, a skip at the least latency and a
bind at the most are certain and are checked. A trigger whose outcome
differs within the range is open, its outcome is accepted and followed by
both states, and it is listed in the log. ``HOLD_DELAY`` is compared only
while both states agree. The unit testbench of ``hbf_ctl`` drives
``evt.start`` itself, so it uses the exact latency.

Unless a test sets its own scene, every top-level test runs on the point grid
of the model (points every 5 mm from 5 to 150 mm deep, 2,000 codes peak) with
noise of 3 codes rms, seeded by the test's seed, so that no image is all
zeros. The random tests draw a scene for each table, and the accuracy test
sets one for each case. The model renders a trigger's samples scatterer by
scatterer: the round-trip delay of a scatterer to each channel is computed
once, and its pulse (about 50 samples at fs/8) is added to the channel's
samples at that delay. The cost of an event therefore grows with its
scatterers and channels, and with its depth only through the noise and
rounding of each sample. The testbench gives the model the spacing of every
trigger to the next, also where it lies past the event's last row, so that the
windows of an event that start before its base are compared with the rows of
the event before.

Every image comparison counts the compounded blocks. A 64-byte block that the
DRAM model saw read back counts as compared when any of its words was compared
with the model, whose value is the sum over the angles written to it. It
counts as having met a write in flight when the previous write of the block
had its response after the newest trigger before the read, which is seen at
the AXI4 ports alone. The log gives both counts and the number of read-back
blocks left out of the comparison.

Top-level testbench
-------------------

.. list-table::
   :header-rows: 1

   * - Component
     - Function
   * - ADC and AFE port models
     - one ADC clock per event of 10 to 40 MHz, eight frame clocks with their
       own skew below a quarter period, clock stops and restarts, AFE-domain
       resets, the trigger launched on the falling ADC clock edge
   * - AXI4-Lite master
     - random valid and ready timing; register sequences written in C with
       ``sw/hbf_regs.h`` and mirrored to the model
   * - DRAM model
     - AXI4 slave with programmable latency (500 ns), ready and valid
       throttling on every channel, read and write error injection and
       protocol assertions; write data can be accepted ahead of its address
       but must never be presented ahead of it; the whole memory image is
       compared with the model's
   * - delay monitor
     - bound into every ``hbf_dly``; compares every lane delay with the
       model's bit-true delay in 1/128 sample, and every delay of a lane with
       a nonzero weight with the double-precision delay within 1/16 sample,
       and reports the largest, mean and mean magnitude error
   * - context probe
     - bound into ``hbf_ctl_if`` for any number of contexts; keeps the
       context and engine state of the last 64 cycles, judges every trigger
       against the trigger rule and the model's hold-off prediction (see
       "Skipped triggers") and tells the model whether it was bound, skipped
       with a context or skipped with none
   * - trigger cycle
     - the core clock edge that first samples ``tx_trigger`` high, found from
       the time at which the testbench raises it and the period of ``clk``,
       with an edge at the same instant taken as sampling the old level; it
       is given to the model as the trigger rises

Top-level tests
---------------

The tests are listed in ``dv/tests/top_tests.txt`` and run with
``make top-NAME``. Failing tests are listed in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``smoke``
     - one focused line on a linear probe, RF, 40 MS/s
   * - ``element``
     - an image point on an element: zero distance, single-element aperture
   * - ``lines8_40``, ``lines8_10``, ``lines32_10``
     - multiline at 40 and 10 MS/s, up to 32 lines
   * - ``delay_sweep``
     - steering, line positions, focal depths and depths to 16,384 samples;
       every delay against the double-precision delay, maximum and mean error
   * - ``accuracy``
     - output error against the double-precision beamformer per case and depth
       band of 256 samples, split into delay step, interpolator and fixed
       point: linear, convex and phased probes, focused and plane-wave
       transmits, 40 and 10 MS/s, points on the lines and speckle, pulses
       centred at fs/8 (target 50 dB, interpolator set 0) and fs/4 (target
       40 dB, set 1), each scene scaled to an echo peak of at most 6,000
       codes so that the ADC never clips. A band more
       than 30 dB below the rms of its whole line is shown but not judged.
       Every case sets ``delay_offset`` to the lead of the first firing of
       the array over the transmit origin plus 4 samples, as for a trigger
       at the first firing, and the test fails if a weighted window reads a
       row before its trigger, because such a row holds no echo of the
       event. ``+long`` runs twelve deeper cases with more lines
   * - ``throughput``
     - 8 lines at 40 MS/s with compounding, 500 ns latency, write-ready low
       half the time; fails if a read-back block is left out of the image
       comparison
   * - ``ring_wrap``
     - windows that cross the ring wrap
   * - ``skew_40``, ``skew_10``
     - frame-clock skew swept with the trigger at varying phase
   * - ``rejoin_40``, ``rejoin_10``
     - a port rejoining after a lost clock
   * - ``core_reset_dead``
     - the first trigger after a core reset with one port dead
   * - ``afe_reset``
     - resets of single AFE domains, short and long, in mid-traffic
   * - ``clock_stop``, ``all_stop``
     - one frame clock or every frame clock stopping mid-event
   * - ``fnum4``
     - f-number 4 with a small aperture on lines that read fewer rows than
       they have samples, with the next trigger at the least spacing
   * - ``focal_40``, ``focal_10``
     - focused multiline with lines off the focal axis through the crossing
   * - ``compound_inflight``
     - four angles of two lines of 32 samples in a frame, so that every
       compounding read meets the previous angle's write in flight and the
       last angle's reads are still in flight when the next frame opens; two
       frames at 400 cycles of DRAM latency and two at 1,500, each trigger
       given once a context waits and the previous event has started on
       every engine; it counts the reads whose block's previous write was
       still without its response when the newest trigger came, and the
       reads of a frame's slot in flight or issued after the next frame's
       first trigger, and fails if either count is zero, if a read-back
       block is left out of the image comparison, or if no compared block
       met a write in flight
   * - ``desc_ring``
     - a descriptor ring with one free entry while a frame's end overlaps the
       next frame's start
   * - ``rate_change``
     - sample rate and line count changing between consecutive events
   * - ``table_swap``
     - table swaps at several points before a trigger
   * - ``axi_errors``
     - AXI read and write error responses
   * - ``iq_full``
     - 8 lines at 40 MS/s with I/Q, decimation 1 and 64 taps
   * - ``geometry_sweep``
     - linear, convex and phased probes with focused, plane-wave and
       diverging transmits, lines steered to both sides, one event to 16,384
       samples; the middle line of every event starts on an element (zero
       distance, one-element aperture); delay monitor and DRAM image.
       ``+heavy`` takes every event to 16,384 samples with nine lines, at 40
       and at 10 MS/s
   * - ``mixed64``
     - 64 events in one table, eight frames of eight, in which probe,
       steering, sample rate, line count, depth, f-number, centre frequency,
       decimation, RF or I/Q output and transmit mode change from one event
       to the next, with a compound set of three angles in every other frame;
       measures the event-switch idle cycles (below) and fails if a read-back
       block is left out of the image comparison
   * - ``random_1``, ``random_2``, ``random_3``
     - constrained-random sequences on fixed seeds (below)
   * - ``resets``
     - each AFE domain reset alone in mid-event, short (1 frame cycle) and
       long (48), each followed by a clean event and a register read as it
       ends; then five core resets, each with the DRAM bursts stopped at one
       point (write address accepted and no data, two of four write beats
       sent, write responses due and held, read address accepted and no
       data, two of four read beats returned), AXI outputs checked through
       the reset, a register access in the first cycle after it (a read held
       through the reset or a write presented with the release, accepted at
       the second edge that samples ``rst_n`` high), and a clean event on
       freshly written tables
   * - ``fnum05_plane``
     - plane waves at f-number 0.5 and 40 MS/s, steered by -12, 0 and 12
       degrees, with the next trigger 4 rows after the last row read, so that
       elements enter the aperture at the highest rate; no line may carry the
       unwritten flag
   * - ``entry_step``
     - the convex line of the readiness rule's entry case (lane page,
       readiness), one line per engine, three triggers each spaced by the
       rows read plus the samples of the event, so that every line ends
       before the next trigger and only the readiness bound keeps the ring
       ahead; no line may carry the unwritten flag. At the reduced size the
       line is mirrored onto the connected elements
   * - ``dropout_40``
     - a 10-sample frame-clock dropout in 40 MS/s events that follow 10 and
       20 MS/s events, longer than the event's loss timeout and shorter than
       the previous event's
   * - ``span_limit``
     - the delay-span rule of the checker: two lines at the ends of a linear
       probe 76.8 mm wide (0.6 mm pitch at full size, 2.4 mm at the reduced
       size) under a plane wave whose angle gives a bound of exactly 2,048
       rows, accepted at full size and refused with code 11 at the reduced
       size, the next angle refused with code 10, and a table whose refused
       entry sits between two good ones; ``CHECK_SPAN`` read against the model
   * - ``ring_span``
     - an event whose span equals the ring's delay span (2,048 rows at full
       size), three times back to back, with no overrun
   * - ``span_moving``
     - three steered linear lines under a plane wave, the last of whose
       apertures slides off the array at depth after it stops growing;
       refused with code 10 at 39,727 kHz and with code 11 at 35,000 kHz,
       and accepted at 38,414 kHz, where it runs with the image bit-exact and
       no overrun flag
   * - ``aperture_limit``
     - the event of ``span_moving`` ended at 10,240 samples, past the depth
       of 9,614 at which the limited aperture of its last line reaches
       element 0; the highest sample rate that the model's rules accept runs
       with the image bit-exact and no overrun flag, and the next one up is
       refused with the model's code
   * - ``probe_change``
     - seven drawn events whose probes run linear, convex, phased, linear,
       phased, convex and linear, so that every probe kind follows every
       other at the reduced size
   * - ``skip``
     - triggers faster than the contexts free (below): a table of a compound
       set of three angles, a focused event, a compound set of two angles on
       the phased probe and a frame of four short events, each trigger a few
       rows after the rows of the event before, first at 200 cycles of DRAM
       latency and then at 1,500 with write-ready low 60% and responses
       throttled 40%; fails unless triggers are skipped both with a context
       and with none. At the reduced size the four short events have two
       lines per engine at 20 MS/s and 256 samples, placed near element 5
       off the axis of a transmit focused in front of the array centre, so
       that they read fewer rows than the engines take sample periods
   * - ``engine_lag``
     - triggers faster than the engines: eight events of lines off the axis
       of a focused transmit, each trigger 4 rows after the rows of the
       event before and short of its engine time, then eight at the least
       spacing; fails unless a trigger is skipped while the engines are
       outpaced, if any of the last four is skipped, or unless
       ``STATUS.SKIPPED`` and ``irq`` are set and clear again
   * - ``fast_trigger``
     - triggers faster than the engines, skipped by the hold-off (below): a
       table of a compound set of eight plane-wave angles at 40 MS/s and a
       frame of events at 10, 40 and 20 MS/s and of one longer than the ring
       (1,264 samples at the reduced size), then a table of four short
       1-line events swapped for a table of four short 8-line events. The
       first 24 triggers come 1% short of the engine time of the event
       before. Then follow, each drawn from the model's state, the cycle at
       which the trigger is bound with no delay, the first cycle at which it
       is bound over the whole latency range and the last at which it is
       skipped over that range, triggers at 80% of the engine time
       in a row after a skip, a trigger 40 sample periods after the last, a
       trigger 64 rows before the last window row of the long event, a
       trigger one cycle before its no-delay cycle at the first 8-line event
       after the swap, a stop of every frame clock for 40,000 cycles, and 12
       triggers at the normal spacing. The ADC clock is stretched by at most
       6 ns per sample, which stays inside the loss timeout of a 40 MS/s
       event while the clock already runs at 10 MS/s, so that each drawn
       trigger lands on its cycle, and the test fails if a drawn cycle is
       missed. The figures of
       every entry of the first table are read through ``FIGURE_INDEX``,
       each trigger is compared with the model's prediction, ``HOLD_DELAY``
       is read after each drawn trigger, and the test fails on a skip of the backstop, on
       a line header with ``overrun``, unless ``STATUS.SKIPPED`` and ``irq``
       are set and clear again, or if any image word differs. With the headroom comparison of ``hbf_ctl_seq`` changed from ``>`` to
       ``>=`` in a copy of the tree (a deliberate test bug, not a planted
       fault), the test fails at seed 1 at the reduced size: trigger 48,
       placed at the limit, is skipped where the model binds it with a delay
       equal to its headroom (7,774 cycles).
   * - ``zero_entry``
     - two triggers of a reduced-size event of two lines at 30 MS/s and
       16,384 samples on a linear probe of 128 elements of 0.5 mm under a
       plane wave at -30 degrees (``tx_angle`` -8,580), with ``fnum`` 16,
       ``dir_cos`` 0 and the Hann window. Line 1 lies over element 95, and
       from depth 1,250 its only lane inside the aperture is element 31 on
       the aperture edge, with window entry 0. Triggers keep the spacing of
       the other tests, and the image must be bit-exact with no line flagged
   * - ``rate_drop``
     - a 40 MS/s event with ``loss_cycles`` 20, the frame clocks dropped to
       10 MHz six sample periods before the trigger of a 10 MS/s event with
       ``loss_cycles`` 200, and back to 40 MHz for a third trigger. Every rate
       change must come after row ``B + Z - 1`` of the event before, and the
       log gives the row. Every event must form in full with no flag,
       ``STATUS.PORT_LOST`` and ``PORT_MISSING`` must stay clear, and the
       image must be bit-exact. At the reduced size the windows of the first
       event all lie before its base, and its ``Z`` is 138 (``F + 4``), so
       the drop after row 148 comes 10 rows after the rows are in
   * - ``rate_rise``
     - a 10 MS/s event with ``loss_cycles`` 60, the frame clocks raised to
       40 MHz six sample periods before the trigger of a 40 MS/s event with
       ``loss_cycles`` 20. Both events are one plane-wave line of 120
       samples. Both must form in full with no flag, ``STATUS.PORT_LOST`` and
       ``PORT_MISSING`` must stay clear, and the image must be bit-exact
   * - ``dropout_short``
     - one port misses one frame edge at 10 MS/s and two and three edges at
       40 MS/s, each gap longer than the event's legal ``loss_cycles`` and
       before the port has delivered row ``B + Z - 1``. The port must be
       declared lost, the event's lines flagged invalid, and the next event
       must run with the port and be bit-exact
   * - ``reach_edge``
     - 10 MS/s events of one plane-wave line of 120 samples, whose entries
       alternate ``loss_cycles`` of 40 and 200, so ``rejoin_cycles`` is 200.
       ``FIGURE_REACH`` of both entries is read and compared with the model.
       One port misses two frame edges, a gap of about 100 cycles, from row
       ``B + Z - 1`` of the first event and from row ``B + Z`` of the third.
       The first gap must be a loss, with the event flagged invalid and
       ``STATUS.PORT_LOST`` set. The second must not be, so the third event
       must be complete, unflagged and bit-exact, and the fourth event must
       be realigned and flagged invalid. The log names the rows used
   * - ``short_reset``
     - core resets of 8 cycles, 19 high and 1 or 2 low with the frame clocks
       stopped, then resets of one and two cycles at every phase of the
       super-frame, in mid-traffic, between events and with the clocks
       stopped. Each reset ends with a register access in its first cycle and
       a check of the reset values, and every 13 resets the block is set up
       again and an event runs bit-exact. The bound assertions are on
   * - ``holdoff_plane``
     - the checker case of a linear probe of 3 mm pitch with a plane-wave
       line whose transmit term at the line origin exceeds 2^16 u
       (``line_pos0`` -48 x 256, ``tx_origin_x`` 822,640, ``tx_angle``
       7,852, ``delay_offset`` -179, 33,566 kHz), followed by a 100-sample
       entry at the spacing of the rules. ``FIGURE_ENGINE`` must be the
       model's 586, the second trigger must be bound, and the image
       bit-exact
   * - ``axi_reset``
     - core resets at both sizes with the AXI ports idle, with a register
       response waiting for its ready and with DRAM bursts outstanding.
       First ``rst_n`` is low for 8 cycles, high for 19 and low again on an
       idle bus. Then a read of ``IRQ_MASK`` is accepted with
       ``s_axil_rready`` held low and a write with ``s_axil_bready`` held low,
       and each is cut by a reset while its response is valid. Last come
       three resets in the second event of a compounded pair of one line per
       engine, 300 samples at 40 MS/s on the linear probe, with a DRAM
       latency of 60 to 160 cycles and every slave ready high, once the
       compounding reads have begun and three or more bursts are
       outstanding. One of them starts after a rising edge and two at the
       falling edge of a cycle in which ``m_axi_wvalid`` or ``m_axi_arvalid``
       is high. Resets last 1 to 8 cycles, and the lengths, the delays and
       the order of the three points are drawn from the seed. Every valid
       and ready of both ports is read in the first cycle of each reset and
       must be 0. Each reset ends with a register access in its first cycle
       and a read of the reset values, an abandoned register response must
       not come back, and a final compounded pair must match the model bit
       for bit. The AXI4 and AXI4-Lite bus checkers require the same outputs
       to be 0 in every cycle with ``rst_n`` low in every test, the first
       included, and the closing line gives the resets and the cycles they
       checked

Event-switch idle cycles
~~~~~~~~~~~~~~~~~~~~~~~~

The requirement that lanes idle no more than 64 cycles per event beyond the
sample-period slack is measured at the tracker commands of every engine
(``hbf_dly_if.cmd_valid``), against the readiness rule of the lane page and
the committed row of ``hbf_ring_if``. The specification does not define
the idle cycles of an event change, so the testbench uses this definition.

For every engine with lines in an event, the first command of the event is
the command of slot 0 at depth 0. The engine is due to start it at the latest
of three cycles: ``FRAME_CYCLES - GROUPS + 1`` cycles after its last command
of any earlier event (the cycle after it at full size, so that the idle cycles
of a padded frame are not counted at the reduced size), the cycle in which
the event's marked row appears on ``hbf_evt_if``, and the first cycle in
which ``committed_row`` reaches ``B + first_bound`` of the engine's line, with
``first_bound`` from the model's line setup. When the next trigger has already
set the event's end row, the cycle in which ``committed_row`` reaches the end
row, but not before that trigger, replaces the last one if it comes first. The cycles from that
point to the first command are the engine's idle cycles for the event, and
the event's figure is the largest over its engines. Waiting for rows that
have not arrived is the sample-period slack and is not counted. Waiting for
seeds, for result credits and for the frame boundary is counted. An event
whose first command comes before its first bound is committed is counted as
an error.

``mixed64`` fails when any event change after the first trigger exceeds 64
cycles, or when fewer than three quarters of the changes could be measured.

The monitors find the trigger of a command from the trigger count that the
run state of its context holds (``ctx_run[c].trigger_count`` on
``hbf_ctl_if``, set when the context is triggered or skipped), counted from
the last core reset. A trigger that is skipped because no context can be
allocated binds none, so it moves no context's label.

Skipped triggers
~~~~~~~~~~~~~~~~

The context probe judges every trigger at the clock edge at which
``evt.start`` is sampled, from the state the block shows at that edge, and
reads the outcome in the next cycle. A context waits when it is allocated and
neither triggered nor skipped. The newest triggered context is the one bound
last, and an engine has started it once it has shown it in ``eng_ctx`` with
``eng_busy`` set or moved ``eng_ctx`` away from it, both counted up to and
including that edge. A context can be allocated when the next context in
cyclic order is free, ``prep_done`` has been seen for its previous
allocation, and the staged entry is ready. The staging register is not
visible at the ports, so the entry counts as staged from the 19th cycle after
the last allocation and as not staged before the 14th, and a trigger between
the two, or one that meets a ``prep_done`` in the same cycle, may find a
context or not. The probe reports how many triggers met such a state.

A trigger must be bound when a context waits or can be allocated and the
newest triggered context has been started by every engine or is free. It must
be bound and skipped when one waits or can be allocated and the newest has
not been started by every engine. It must find no context when none waits
and none can be allocated. The probe also checks that the bound context holds
the trigger's count and its marked row.

A skip by the trigger hold-off is allowed only where the model predicts it,
and a trigger that the model predicts skipped must not be bound. A skip that
the model does not predict comes from the backstop, and it is an error
except in ``skip``, which runs the DRAM slower than its specified latency.
The testbench gives the model every skip it saw, with or without a context,
so that the model consumes the same entries, applies the frame rules to the
same events and predicts the descriptors and the image exactly. Only
``skip``, ``engine_lag`` and ``fast_trigger`` expect skipped triggers. Every
other test spaces its triggers so that none should be skipped, and a skip
there is an error, but the model still runs it, so that the rest of the image
is compared as usual. Unless a test sets its own spacing, a trigger follows
the one before by the rows of that event plus 48, or by ``F + 16`` sample
periods of the trigger rule (Registers and event sequencing, Trigger spacing)
where that is longer, and never before the cycle at which the model's
hold-off binds it with no delay, which keeps the engine and preparation
rules.

Random tests
~~~~~~~~~~~~

``random_N`` runs seed ``N``. Each test draws two tables of 3 to 6 events with
``randomize()`` on scalar fields only (probe, transmit mode, sample rate,
lines per engine and lines, depth, f-number, I/Q or RF, decimation, taps,
filter set, centre frequency, speed of sound, directivity cutoff, line
placement, steering and focal depth), within the checker's limits, and groups
some of them into compound sets of 2 or 3 angles. The testbench settings are
drawn the same way: the AXI4-Lite gaps (0 to 6 cycles), the DRAM latency (20
to 250 cycles), the ready and valid throttling of every DRAM channel with runs
of 1 to 4 low cycles, a limit for the frame-clock skews (up to 3.6 ns) and a
phase step of the ADC clock against the core clock (0 to 3 ns). Per-port
values, the skew of each frame clock, are filled in ``post_randomize`` from
the drawn limit. The skews are applied once before the first trigger, and the
other settings are redrawn after each table. Each table also draws its scene:
the point grid or speckle, with its own seed, a level of 500 to 3,000 codes
and noise of 0 to 8 codes rms. The first compounding angle gets
a read error response on one block of one of its lines, and about one other
event in eight gets a read or write error response. A planned error hits the
block from the planned angle's access on, and every later access of it,
because the DRAM model counts the writes of the block since the frame's first
trigger and an earlier angle's access is never failed. Each trigger is given
once a context waits and the previous event has started on every engine, so
that no trigger is skipped. Each table runs twice, the second is swapped in
after the first has drained, and every image word, descriptor and line flag is
compared with the model. A test that ran a compounding angle fails if no
compounded block was compared. ``make random-long`` runs eight seeds with six tables
each and is not part of CI.

Cover points
~~~~~~~~~~~~

The sequence tests print every event they draw, so the points below can be
read from their logs. Each is hit by the named test on its fixed seed.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit by
   * - every probe kind after every other, every transmit mode after every
       other
     - ``mixed64``, ``probe_change`` (probe kinds)
   * - sample rate changing by more than 4 MS/s between events, 10 and
       40 MS/s both present
     - ``mixed64``, ``random_N``
   * - 1 line, and the most lines the rate allows (32 at 10 MS/s at full
       size)
     - ``mixed64``
   * - RF and I/Q alternating, decimation changing between events
     - ``mixed64``
   * - compound set of 2 or 3 angles inside a frame
     - ``mixed64``, ``random_N``
   * - read error on a compounding read, write error on a block
     - ``random_N``
   * - table swap taking effect at the next frame start of a running
       sequence
     - ``random_N``
   * - AFE reset of every port, short and long, in mid-event
     - ``resets``
   * - core reset with a write address accepted and no data, a write burst
       partly sent, write responses pending, a read address accepted and no
       data, a read burst partly returned
     - ``resets``
   * - compounding reads still in flight when the next frame opens
     - ``compound_inflight``
   * - delay span equal to the ring's delay span, and one row above the
       checker's limit
     - ``ring_span``, ``span_limit``, ``span_moving``
   * - trigger at the first cycle that the hold-off binds, and at the last
       cycle that it skips, over the latency range
     - ``fast_trigger``
   * - a run of triggers 1% short of the engine time, several short
       triggers in a row, and short triggers after a skip
     - ``fast_trigger``
   * - a trigger before the last window row of an event longer than the ring
     - ``fast_trigger``
   * - the first event after a swap from 1-line to 8-line entries bound one
       cycle before its no-delay cycle
     - ``fast_trigger``
   * - every frame clock stopped for longer than any engine time between two
       triggers
     - ``fast_trigger``, ``all_stop``

Register comparison
~~~~~~~~~~~~~~~~~~~

The model predicts every register bit except those whose value depends on
the block's timing. ``SWAP_STATUS.checking`` lasts for the checker's walk and
``pending`` until an allocation that waits for a free context, so both are
left out of the comparison. Tests wait for ``checking`` to clear before they
compare the result, index and reason, and they check where the swap took
effect through ``SWAP_TRIGGER``. ``CHECK_SPAN`` is compared after every
request. After a refusal by the span or lag rule it holds the largest
``span(n)`` up to and including the first interval that breaks either rule,
which the model finds by bisection over the entry's checkpoints, because the
intervals up to a checkpoint ``n`` are exactly those of the entry cut to
``n + 1`` samples. ``HOLD_DELAY`` is compared with the model's predicted
start delay after every trigger whose cycle the model has, and the
``FIGURE_*`` registers with the figures of the selected entry, which the
model leaves out of the comparison after reset and after a refused request,
where the register manual does not promise them.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Reference
   * - ``afe_fifo``
     - the dual-clock FIFO at random clock ratios with the skewed
       synchronizer model, AFE resets of 1, 2 and more frame edges, core
       resets of 1, 2 and more cycles and two core resets close together,
       each once in mid-traffic and then at random, resets of both sides,
       access in the first cycle after reset, stopped clock, 2 and 3
       synchronizer stages
     - frame count of each entry, in order, and no entry read after the
       reset that discards it
   * - ``ingress``
     - alignment, gather window, rejoin, loss, realignment, test patterns,
       the block buffer at every take
     - ADC model of the testbench
   * - ``store``, ``xbar``
     - ring writes and window reads, statuses, windows across a half-word, a
       word and the ring wrap, a window just written, windows at the ring
       depth read in the take cycle, rows never written since reset, full
       batches, crossbar rotation, 64-word banks and 72-word banks
     - array model of the testbench
   * - ``dly``, ``geom``, ``seed_load``
     - trackers, seeds, line setup and re-seeding for every probe and
       transmit mode; the delay sweep against double-precision delays
     - a C model of the delay page
   * - ``engine``, ``apod``, ``interp``
     - frame order, start conditions, data end, credits; aperture and
       reciprocal; interpolator
     - testbench references of the lane page
   * - ``sum``, ``iq``
     - accumulation, rounding, stream order; mixer and decimating filter,
       cross-checked with SciPy's filter design and ``resample_poly``
     - integer references of the page and the SciPy case file
   * - ``out``
     - blocks, compounding, hazard guard, frame and descriptor rings, errors,
       resets with transfers pending (below)
     - an image model of the DRAM page, and the rule of its Reset section
   * - ``ctl``, ``ctl_reduced``
     - register access, SLVERR, write-one-to-clear against a hardware set,
       tables, checker and its delay-span and engine-lag rules, the hold-off
       figures and the reach of every entry of every accepted table read
       through ``FIGURE_INDEX`` while the block is disabled, swap, contexts, skipped
       triggers with the hold-off of the register manual run on the
       testbench's own cycle count of each ``evt.core_trigger`` pulse and
       ``HOLD_DELAY`` compared, core resets while a response waits for its
       ready or a request is held, and a chain of requests without a reset
       between them (below), at full size and at two groups and engines
       with rings of 1,008 rows
     - a register model of the testbench, and the model's C prototype of the
       span and lag rules and of the hold-off figures, with its exact figures
       on the tables the testbench writes (``dv/unit/ctl/hbf_span_ref.c``)
   * - ``ctl_cone``
     - the directivity range of every line at every checkpoint of 3 events
       of the design review (S7 on a linear and a convex probe, S10) and of
       240 random events of every probe kind, transmit mode and cutoff (90,
       60, 45 and 30 degrees) at 128 and 32 channels, with rising and
       falling element tables, requests back to back and with random gaps,
       and a reset in mid-traffic followed by a request in the first cycle
     - the checker prototype of the C model (``hbf_check_station``)
   * - ``ctl_span``, ``ctl_span_reduced``
     - the checkpoints, stations, interval sets and sags, interval ends and
       line setups of the span walk over 2,000 random events and the quoted
       cases, each unit alone, and the bound of both rules fed from the
       prototype's stations and ranges over the first 600 of them, with span,
       lag and verdict compared, and a second interval-end unit fed the
       intervals of 200 further events as one stream, back to back and with
       random gaps
     - the checker prototype of the C model and its exported checkpoints,
       stations and intervals

``unit-ctl`` writes each case of the delay-span and engine-lag rules to entry 0
of the shadow copy, requests a swap and compares the result, the refused entry,
the reason code and ``CHECK_SPAN`` with the model's prototype, which also gives
the interval at which the walk stops. An accepted case is compared with the
exact figures of the lanes as well. Both rules must be at or above them, a
case whose exact windows would be overwritten must be refused, and over the 96
events of the geometry sweep the span rule must stay within 128 rows of the
exact span. The directed cases must also tell the rules from the former rule,
which counted every channel inside the aperture at fewer checkpoints and had no
lag rule (``hbf_span_rule`` of the model). The former rule must give another
verdict, or accept with another ``CHECK_SPAN``, and the testbench fails a case
that does not. The table gives what ``make unit-ctl`` saw on the RTL checker
before it applied the new rules.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Case
     - Event
     - Former rule in the RTL
   * - ``aperture_limit_2048``, ``aperture_limit_2049``
     - two lines over elements 0 and 127 of a linear probe of 128 elements of
       0.6 mm, steered -2,000, ``fnum`` 39, 39,651 kHz, 8,000 samples, under
       a plane wave whose angle gives 2,048 and 2,049 rows at depth 4,819,
       the last before the aperture stops growing. The accepted angle is the
       first towards the axis at which the former rule gives 2,047 rows
     - accepted with ``CHECK_SPAN`` 2,047, and accepted at 2,048 rows where
       the rule refuses with code 10
   * - ``entry_step``
     - the convex line of the top-level test ``entry_step`` (128 elements of
       0.3 mm on a 60 mm radius, plane wave at 0 degrees, 40 MS/s,
       ``line_pos0`` 16,256, ``steer0`` 2,564, ``fnum`` 16, ``dir_cos`` 0),
       one line per engine, 256 samples, accepted with 243 rows
     - accepted with ``CHECK_SPAN`` 269
   * - ``phased_30``, ``phased_42``, ``phased_45``
     - two lines steered to minus and plus 30, 42 and 45 degrees from the
       center of a phased probe of 128 elements of 0.5 mm, focused at
       (8 mm, 40 mm), 1,300 m/s, ``fnum`` 16, a cutoff of 30 degrees, 40 MS/s
       and 16,384 samples, accepted with 1,445, 1,835 and 1,926 rows (exact
       1,432, 1,816 and 1,896)
     - refused with code 10 (``CHECK_SPAN`` 2,121, 2,554 and 2,675)

At the end of ``unit-ctl`` the checker runs a chain of requests with a core
reset only before the first and after the last, each compared with the
prototype. A table of seven entries changes the probe kind, the sound speed
and the rate from entry to entry, and holds entries of one and of the most
lines, of one and two samples, lines on element positions (on the convex
probe along an element normal, where a cross product of the convex test is
zero) and lines that start past the end of the array. A refusal at the first
interval is followed at once by another request, with ``SEQ_LEN`` written
while the refused walk runs, and a refusal at the last interval, found by
halving the sample count, is followed at once by the same entry one sample
shorter, which is accepted. The most lines run over 16,384 samples while the
shadow figures are loaded, and the figures of the active copy are read after
each swap. Every request prints its walk time beside the bound of the
register manual (Walk time) and fails past it. At the reduced size an entry
breaks the lag rule at its first interval and another breaks it before the
span rule.

The quoted cases of the register manual and the cases of the design review
run with the codes that the register manual gives for them. At the reduced
size the aperture-limit cases, the sweep and the former-rule condition of
the phased cases are left out, because they need the full array.

``unit-out`` resets the unit 24 times in the middle of a three-angle
compounding frame, for 1 to 8 cycles at a point drawn from the seed. Each
reset waits until one kind of transfer is pending (a read address, a write
address, write data, a read beat, a write response, or none), with the
slave's readies held high in half of the resets and low in the other half.
The reset is driven just after the falling edge on which the testbench's
slave drives its outputs, so the slave serves the first reset cycle as a
slave with its own synchronous reset would. In each cycle with ``rst_n`` low,
at these and at the other resets of the test, ``arvalid``, ``awvalid``,
``wvalid``, ``rready`` and ``bready`` must be low, and ``strm.ready`` from
the second such cycle on (DRAM interface, Reset). After each reset a
two-angle frame is offered from the first cycle and its image is compared with the model, which starts again
from the contents of the memory. The test fails unless the first reset
cycles include a pending read address, write address and write data, each
once with the slave's ready low and once with it high, a read beat and a
write response.

On the output unit as it was before its valids and readies took ``rst_n``
(every file of ``rtl/out``), all 24 resets at seed 1 failed in their first
cycle and in no other.

``unit-ctl`` checks that every ready and valid of the register slave is low in
each cycle of a core reset, from the first cycle with ``rst_n`` low, and in
the cycle before the first edge that samples ``rst_n`` high (register
manual, Reset). It runs 32 resets of 1 to 8 cycles, in turn while a read
response waits with ``RREADY`` low, while a write response waits with
``BREADY`` low, while both wait, and while a read and a write are presented.
The reset length, the cycles before it and the requests presented are drawn
from the seed. A request presented before or with the reset is held through it
and must be accepted at the edge after the first edge that samples ``rst_n``
high. A held read returns the reset value that the register manual gives, and
the responses that waited at the reset are dropped, so no other response may
follow. The reset in mid-traffic at the end of the test is checked from its
first cycle as well. With the slave's ``RVALID`` and ``BVALID`` taken from
their registers alone, as before they were gated with ``rst_n``, the first of
these resets fails in its first cycle, and so does the bound check
``a_reset_ready``. Run to the end at seed 1, with the registers started at
zero, assertions off and these checks only reported, all 24 resets with a
waiting response fail and the 8 with requests alone pass, because the readies
were gated already. With the registers started at random (seed 1),
``a_reset_ready`` fails already at the first edge of the power-on reset.

Planted fault m44, chosen by hand and so inactive in the table as m42 and m43
are, removes the gating of ``RVALID`` again. ``python3 scripts/mutants.py run DIR m18 m44``
killed it in 134 s, with ``a_reset_ready`` failing at the first edge of the
power-on reset of seed 1. With the registers started at zero
(``+verilator+rand+reset+0``) the first reset of the cases above stops it
instead, on ``RVALID`` high in its first cycle. Row m18 still finds its line
in ``hbf_ctl_regs`` and was killed in the same run (125 s), by the table
broadcast check. Both ran with ``PARALLEL=2`` on the shared machine.

Regression
----------

Every simulation starts from random initial state. The testbenches are built
with ``--x-initial unique`` and ``--x-assign unique`` and run with
``+verilator+rand+reset+2 +verilator+seed+N``, where ``N`` is the same seed
as the test's own ``+seed``. A design that relies on an initial value then
fails as it would on silicon, and the failure repeats with its seed.

Each unit testbench and each size of the top-level testbench is built once
and shared by every test and seed that uses it, by the coverage report and,
through ccache, by the planted faults. Make rebuilds a binary only when an
RTL, testbench, coverage or Makefile source is newer, and ccache, where it is
installed, keeps the objects of unchanged files and of the Verilator runtime.
The top-level testbench is verilated without the model, which is linked in
as a library, so a change in ``dv/model`` rebuilds the library and relinks
the binary without verilating again. The unit testbenches and the
reduced-size top-level testbench carry line, branch and cover-point coverage
(see "Coverage"), and the full-size build carries none.

Every generated C++ file is compiled on its own (``--output-groups 0``), so
that a rebuild recompiles only the files whose text changed. The design is
compiled at ``-O1`` (``CXX_OPT``). The generated files that mostly hold
testbench processes (the coroutines of ``initial`` blocks and forks, listed by
``scripts/process_files.awk``) are compiled without optimization, as
Verilator compiles its slow files, through ``scripts/verilated_process.mk``.
Verilator inlines every task of the top-level test sequence into one
coroutine of about 140,000 lines, and gcc takes about 16 minutes over it at
``-O1`` against one minute at ``-O0``. The code that is simulated is the
same either way.

``dv/tests/top_tests.txt`` has one test per line, its name and optionally its
size in CI, ``full`` (the default) or ``reduced`` (``REDUCED_DEFS`` of the
Makefile). A test runs at full size when it measures a target of the
128-channel block (``throughput``, ``accuracy``, ``geometry_sweep``,
``delay_sweep``, ``mixed64``) or needs eight engines, 32 lines, 128 channels
or the full-size ring, and also while it fails at the reduced size. Every
other test runs at the reduced size. At the reduced size the directed tests scale the line counts and
element positions that they give for the full size by ``ENGINES / 8`` and
``CHANNELS / 128`` (``sized_lines`` and ``sized_element`` of the testbench),
so that every engine carries the load it has at full size and every line
keeps its place in the array. A test whose point needs eight engines, 32
lines, 128 channels or the full-size ring is not run at the reduced size.
``doc/known_issues.rst`` lists the tests that fail at that size.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make test``
     - every unit testbench, the model check and every listed top-level test
       at its size, seed 1
   * - ``make regress``
     - the same at seeds 1 to 4 (``REGRESS_SEEDS``), every top-level test at
       full size and the tests listed as ``reduced`` at the reduced size as
       well (``top-NAME:reduced``); not part of CI
   * - ``make coverage``
     - every unit testbench and the reduced-size top-level tests, then the
       coverage report over their data
   * - ``make ci``
     - lint, elab and formal beside ``make test``, ``make mutants`` once the
       unit tests have run, beside the top-level build and tests, and the
       coverage report over the data of the test runs; the last line gives
       the passed and failed counts
   * - ``make unit-NAME SEED=N``, ``make top-NAME SIZE=full SEED=N``
     - one test

A test in the failing-tests table of ``doc/known_issues.rst`` is run and
reported but does not fail the run, and it fails the run once it passes at
every seed, so that it leaves the table. A test that cannot run (a failed
build, a missing list, a time-out) fails. A test is stopped after 1,200 s of
CPU time (``TEST_TIMEOUT``) or three times that in wall-clock time, and a
build after 5,400 s (``BUILD_TIMEOUT``). The limit of a test is CPU time
because on two cores the other jobs of a CI run can stretch a test to four
times its run time alone (``top-lines8_40`` took 179 s against 44 s). The
full-size build took 1,947 s in a two-core run, and 3,600 s was not enough
for it on the development machine with two other CI runs and four layout
and synthesis runs beside it.

Gate-level simulation
---------------------

``make gate-top`` runs a top-level test on the synthesized netlist of the
reduced top (``REDUCED_DEFS``, two channel groups and two engines). ``make
synth-top-reduced`` builds that netlist bottom-up with the stock flow and
``syn/config.mk``, from the shell of the top and one run per unit, linked
into one file (see the synthesis page, "Netlist of the reduced top"). ``make
gate-top`` then builds the top-level testbench around the linked netlist
under Verilator and runs the test named by ``GATE_TEST`` (``smoke`` by
default) at ``SEED``.

Verilator cannot read the ASAP7 cell models, whose flip-flops are
user-defined primitives. Yosys therefore writes the cells as plain Verilog
from the functions of the RVT liberty files of the slow corner, and the
macros are the testbench models of ``dv/lib/asap7``. The simulation has no
delays and starts from random register and memory contents, as every RTL run
does.

The testbench is built with ``HBF_TB_GATE`` and without anything that reaches
inside the design: the bound checkers of ``rtl/hbf_chk.f``, the cover
modules, the delay and idle monitors and the probes of ``hbf_ctl_if``,
``hbf_evt_if`` and ``hbf_ring_if``. Every check at the pins stays. Register
reads are compared with the model, the DRAM model checks the AXI4 protocol,
and the whole DRAM image is compared with the model word by word, with no
write outside it. Without the context probe every trigger is taken as bound,
so a skipped trigger fails the test through ``SKIP_COUNT``, which must read
0, and through the image. Lane delays are not compared, because the delay
monitor is bound inside the lanes. Tests that need the probes (skipped
triggers, idle cycles, the sequence tests) cannot pass on a netlist.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make synth-top-reduced``
     - not finished. Run on four shared cores at a load average of about 35,
       yosys got 38 minutes of CPU time in 105 minutes and was stopped in
       the ``opt`` after technology mapping, before ABC, at a peak of 8.6
       GB. The two ``opt`` passes of the coarse and fine steps each repeated
       their loop 30 times over the whole design and took about 40 of the
       105 minutes
   * - ``make gate-top``
     - not run, because no netlist was written

The testbench built with ``HBF_TB_GATE`` has also run ``smoke`` at seed 1
around the RTL of the reduced top with ``HBF_ASAP7_MACROS`` defined, so that
the RAM wrappers use the macro models (a hand-run build, not a make target).
It passed with 1,056 of 1,056 image words equal to the model in 20,000
cycles. The RTL runs of ``make top-smoke SIZE=reduced`` are unchanged by the
switch.

Lint and elab
-------------

``make lint`` runs Verilator ``-Wall`` and slang on the full and reduced
builds of ``rtl/hbf_rtl.f``, with the waivers of ``rtl/lint/hbf_waivers.vlt``.
``make elab`` (``scripts/elab.sh``) reads the RTL twice with the slang
frontend of Yosys and fails on a latch, a combinational loop, an undriven or
multiply driven net, or an initial value.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Run
     - Reads
     - Finds
   * - full size
     - each unit under ``hbf_top`` (``hbf_ctl``, ``hbf_ingress``,
       ``hbf_store``, ``hbf_xbar``, ``hbf_geom``, ``hbf_engine``,
       ``hbf_sum``, ``hbf_iq``, ``hbf_out``, ``hbf_timebase``) alone as its
       own top, flattened, so the eight engines are read once
     - every fault inside a unit. An output port of the unit is not counted
       as undriven, because a unit drives only its own part of a shared
       interface array
   * - reduced size
     - ``hbf_top`` whole, flattened
     - the same inside every unit, and also loops across units and interface
       parts that no unit drives

The full-size ``hbf_top`` is not read whole, because flattened it needs
about 15 GB. Each engine at full size is read with ``ENGINE_INDEX`` 0, so a
fault that only another index would produce is found at the reduced size
only, where the two engines have indices 0 and 1. On the shared development
machine the full-size run took 149 s and the reduced run 115 s, with a peak of
2.1 GB (``make elab`` under ``/usr/bin/time -v``).

Planted faults
--------------

``dv/mutants/mutants.tsv`` lists deliberate one-line faults.
``python3 scripts/mutants.py draw N UNIT=TEST...`` draws N lines with
``shuf`` across the units named, half of them in control logic by the
script's keyword rule, and takes each fault from the script's fixed list of
operators. Each ``--exclude GLOB`` given before the units leaves the files
whose path matches the pattern out of the draw. ``make mutants`` applies
each active row to a copy of the tree, rebuilds only the unit testbench
named in its row and runs only the test of its row. ``python3 scripts/mutants.py run DIR ID...`` runs only the rows
named. The copies share the ccache of the test run, so a fault recompiles
only the generated files that it changes. Each line of the output gives the
row, its unit and test, its run time and its outcome.

A fault is killed when its test fails, and a stop by the testbench's cycle
watchdog counts as a failure. A build error is no kill, and neither is a
time-out. A test still running after 1,800 s of CPU time, above the slowest
watchdog stop seen (1,077 s of wall-clock time), or after three times that
of wall-clock time, fails the run. The table is only ever
extended. A line moved by edits above it is found again by its text. A row
whose line is gone, or that does not build, fails the run until it is set
inactive. A surviving fault fails the run unless it is listed in
``doc/known_issues.rst`` or waived in its row with a reason, and at most two
rows may be waived. A fault whose test is itself a known failing test cannot
be judged, and it fails the run unless it is listed as well.

Rows m08, m12, m22, m25 and m31 to m33 are inactive because the lines they
change were rewritten or removed. Rows m31 and m32, then m33, were drawn with
the same script and operators to replace the first three. Rows m34 to m37
are inactive because their lines were chosen by hand and not drawn by the
script. Rows m38 to m41 were drawn in their place, with the same script,
random source and operators, by the command below. It names every unit that
has a unit testbench, and it leaves out the configuration-checker and
line-geometry files whose lines were being rewritten at the time, so that
the new rows would not lose their lines at once. The draw landed in
``hbf_engine_seq``, ``hbf_afe_port`` and ``hbf_ingress_batch``, and the 30
drawn active rows hold 15 control and 15 data faults.

.. code-block:: text

   python3 scripts/mutants.py draw 4 --exclude 'rtl/ctl/hbf_ctl_span*.sv' \
     --exclude rtl/ctl/hbf_ctl.sv --exclude rtl/ctl/hbf_ctl_seq.sv \
     --exclude rtl/ctl/hbf_ctl_check.sv --exclude rtl/ctl/hbf_ctl_regs.sv \
     --exclude rtl/geom/hbf_geom_line.sv --exclude rtl/geom/hbf_geom_cordic.sv \
     --exclude rtl/geom/hbf_geom_div.sv --exclude rtl/geom/hbf_geom.sv \
     apod=unit-apod ctl=unit-ctl dly=unit-dly engine=unit-engine \
     geom=unit-geom ingress=unit-ingress interp=unit-interp iq=unit-iq \
     out=unit-out store=unit-store sum=unit-sum xbar=unit-xbar

The planted-fault stage of one ``.ci/run`` on this tree's last tested state,
beside the top-level build and tests on the 8-core development machine, took
1,012 s. It killed 29 rows, and m20 survived and is waived. That run
predates rows m38 to m41, and the whole table has not been run since. Those
four were run alone with ``python3 scripts/mutants.py run build/mutants m38
m39 m40 m41`` and ``PARALLEL=1`` on the shared machine. Rows m39, m40 and
m41 were killed by ``unit-engine`` and ``unit-ingress`` in 107 to 139 s
each. Row m38, which subtracts ``entry_step`` instead of adding it in the
readiness bound of a line that has no reference frame yet, survived, because
no pass checked that bound exactly. The zero-edge pass of ``unit-engine``
now checks it (lane page, "Verification"), and the rerun of m38 was killed
in 81 s. An earlier run of the whole table with ``PARALLEL=2`` on the shared
machine, at a load average of 20 to 30, took 4,245 s, with rows m05 (1,077
s) and m19 (963 s) stopped by the cycle watchdog of ``unit-geom``.

Rows m42 and m43 were chosen by hand, so they are inactive in the table as
m34 to m37 are, and ``make mutants`` does not run them. Each takes ``rst_n`` out of one output of ``hbf_out_xfer`` (``arvalid`` and
``wvalid``), a fault that only a check in the first cycle of a reset can
show. Rows m09, m10, m11, m28, m42 and m43 were run alone with
``python3 scripts/mutants.py run DIR m09 m10 m11 m28 m42 m43`` and
``PARALLEL=2`` on the shared machine, and ``unit-out`` killed all six in 43
to 52 s each. Rows m42 and m43 were stopped by ``a_reset_quiet`` of
``hbf_out_chk``, m42 in the reset at power-up, where the register behind
``arvalid`` starts at a random value, and m43 in the reset of the older
mid-traffic case. With assertion failures counted instead of stopping the run
(``+verilator+error+limit``), the reset monitor of the testbench stopped them
in the first and the third reset case.

A fault that no test can show may be proved equivalent instead.
``dv/mutants/hbf_geom.eqy`` compares the original and a faulty ``hbf_geom``
with eqy at the reduced size, through ``dv/mutants/hbf_geom_equiv.sv``,
which gives the unit flat ports. It is run from a folder holding the two
trees as ``gold/`` and ``gate/``. ``dv/mutants/hbf_geom_module.eqy`` is the
same check on the unit's own logic, with ``hbf_geom_line``,
``hbf_geom_seed`` and ``hbf_geom_tables`` as black boxes and
``prep_buffer`` left unmatched, proved by the sby strategy to depth 8.

Row m20 changes the reset value of ``prep_buffer``, and no check has
decided it. The whole-unit check did not finish partitioning in 40 minutes.
The one-module check was stopped after 30 minutes, still partitioning its
8,815 partitions. Yosys ``equiv_induct -seq 4`` on the same logic, with the
black boxes turned into ports (``expose -evert``) and ``prep_buffer``
excluded from matching, was stopped after 15 minutes with 88,692 ``$equiv``
cells to prove. Neither check could prove the fault if it finished,
because both start from any state rather than from reset, and the fault
changes only the state that reset leaves. At the module level the
reset value also reaches the inputs of ``hbf_geom_line`` (``kind``,
``count``, ``pitch`` and ``radius`` of the other buffer) before the first
preparation, so a proof has to include how that unit ignores them while it
is idle. The row is waived with the reason found by inspection.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` through
``dv/formal/run.sh``, then builds and runs the same properties as concurrent
assertions under Verilator (``dv/formal/sim.sh``). Each proof has a wrapper
module that instantiates the unit, drives its inputs from free inputs and
holds the properties. Yosys takes only immediate assertions, so every
property is written twice in its wrapper: as an immediate assertion under
``FORMAL`` and as a concurrent assertion for Verilator. The target fails when
a proof fails, ends in an error, is left undecided or runs past its limit of
20 minutes, and when a simulation fails or shows too little traffic. Each line of its output names the proof,
its result, whether it is full or bounded, its depth and its run time. The
run times below are those of one ``make formal`` on the shared development
machine at a load average of about 30 on its 8 cores, so they are longer
than on an idle machine. The whole target, the Verilator builds and runs
included, took 6 minutes there. The ``afe_fifo`` time is from a later
``make formal`` at a load average of about 9, in which the whole target took
7 minutes. The ``sum_order`` and ``out_guard`` times
are those of the proofs alone (``dv/formal/run.sh``) at load averages of 35
and 12. ``sum_order`` moved from yices to bitwuzla, which needs 20 s of CPU
time for it against 74 s.

.. list-table::
   :header-rows: 1
   :widths: 12 24 34 10 10 10

   * - Proof
     - Unit and size
     - Properties
     - Engine
     - Depth
     - Run time
   * - ``afe_fifo``
     - ``hbf_afe_fifo`` at ``DEPTH`` 4 and ``SYNC_STAGES`` 2 with the skewed
       synchronizer model, both clocks and both resets free
       (``multiclock on``)
     - data in order, nothing lost or duplicated, no read of an empty FIFO,
       no write of a full FIFO while the core half runs, fill never above
       the depth
     - smtbmc bitwuzla
     - bounded, 46 steps
     - 261 s
   * - ``out_guard``
     - ``hbf_out_xfer`` at full size, job and AXI inputs free
     - no read address is accepted for a block whose write address has been
       accepted and whose write response has not
     - smtbmc bitwuzla
     - bounded, 16 cycles
     - 67 s
   * - ``sum_credit``
     - one ``hbf_sum_engine`` at full size (8 result credits, frames of 8
       cycles)
     - the credits held by the engine and the results queued for it always
       add up to the credit count, so credits never exceed it and never go
       negative, and a result is shown only when one is owed
     - abc pdr
     - full
     - 19 s
   * - ``sum_order``
     - the same
     - results leave in the order of their frames, with none lost or
       repeated
     - smtbmc bitwuzla
     - bounded, 40 cycles
     - 65 s
   * - ``ctl_own``
     - ``hbf_ctl_seq`` with ``hbf_ctl_regs`` at two groups and two
       engines (4 contexts, 64 table entries)
     - a context is allocated only while it is free and only as the next in
       cyclic order, it is bound to at most one trigger, it stays allocated
       and bound to the same trigger while an engine that has found it
       runnable is in it, it is released only while allocated, and it reads
       as free for at least one cycle after its release
     - abc pdr
     - full
     - 179 s
   * - ``ctl_trigger``
     - the same
     - every trigger is bound to the context that the allocation rules name
       or is skipped, and is skipped exactly in the two cases of the trigger
       rules. The ``skipped`` flag of each context, the ``skipped`` status
       cause, ``SKIP_COUNT`` read over the bus, ``TRIGGER_COUNT``,
       ``CTX_STATE`` and the started bits of ``ENGINE_STATE`` all agree with
       the reference model
     - smtbmc yices (induction) beside abc pdr
     - full, 4-step induction
     - 7 s
   * - ``ctl_prep``
     - the same
     - ``prep_valid`` rises once for every allocation and is held until its
       ``prep_start``, and ``prep_ctx`` follows allocation order
     - smtbmc yices (induction) beside abc pdr
     - full, 4-step induction
     - 5 s
   * - ``ctl_entry``
     - the same
     - every allocation takes the entry that the sequence pointer and the
       swap rule name, a skipped trigger consumes that entry where the
       trigger rules say so, and a swap takes effect at the first such entry
       with ``frame_first`` set. ``seq_index``, ``SEQ_STATUS``, the checking
       and pending bits of ``SWAP_STATUS``, the ``swap_done`` status cause and
       ``SWAP_TRIGGER`` all agree with the reference model
     - smtbmc yices (induction) beside abc pdr
     - full, 4-step induction
     - 8 s
   * - ``ctl_progress``
     - the same
     - while a table is active, ``CTRL.enable`` is set, no context waits for
       a trigger and the next context is free with ``prep_done`` seen for its
       last allocation, that context is allocated within 16 cycles, unless a
       trigger or an accepted swap restarts the staging copy
     - abc pdr
     - full
     - 6 s

In ``afe_fifo`` every write carries its sequence number as data. A core run
expects the first entry of the AFE run it is paired with, and then every
following number once, so a lost, repeated, reordered or stale entry is read
with the wrong number. Entries of an AFE run that ends before the core sees
its reset may still be read. Both resets are registered on their own clocks.
With ``multiclock on`` a step is one tick of the global clock of the proof,
and a rising edge takes two steps.

The proof, its Verilator run and the ``afe_fifo`` unit testbench replace
``hbf_sync`` with a skewed model (``dv/formal/hbf_sync_skew.sv``). Each bit
of a level or a pointer reaches the first stage at once or one clock of the
destination late, chosen anew at every edge, so the pointers and the levels
of the reset handshake cross with independent latencies up to one core cycle
apart. The choice is a free input in the proof (``setundef -anyseq``) and
random in simulation. A value that has moved by more than one bit since the
previous edge arrives whole, either old or new. Such a move comes from the
read pointer stepping several times within one frame period, where a skew of
up to one core cycle can mix only two neighbouring Gray values, or from a
pointer clear, which must not reach a running half at all. The Verilator run
draws frame periods of 8 to 100 ns against a core period of 3 ns, so that
frame edges with only two core edges between them occur there too.

The proof makes two assumptions. Each reset is held until its clock has
risen under it once, as a power-on reset is. At least two core edges fall
between two frame edges (``CORE_EDGES``), where the clock ranges of the block
give eight. With one core edge the proof fails at step 17, because the core
can miss a low AFE ready level. A cover run of the same wrapper (``COVER``
defined, ``mode cover``, 137 s) reaches a read of the first entry written
after an AFE reset that followed a read at step 44, and a read after a core
reset that followed a read at step 38. The 46 steps therefore hold a whole
AFE reset and a whole core reset in mid-traffic, from power-up to the first
read after the handshake.

In ``out_guard`` the wrapper keeps the block address of every write from its
address handshake to its response, in order, because one AXI ID is used per
direction. The DRAM side is free except for three AXI4 rules: a write
response comes only after the write's address and last data beat, read data
comes only for an accepted read, and the last read beat is the fourth. The
guard never looks at data, so the wrapper holds every data field at zero,
and the frame strides are fixed powers of two so that the address
multipliers reduce to shifts. Note that the property covers writes whose
address has been issued. A compounding read that overtakes an older write
whose address is not yet issued is covered only by ``a_hazard`` of
``hbf_out_chk`` in simulation. Sixteen cycles cover the address pipeline from
job intake to read issue, but not a full table of 64 slots or 16 outstanding
transfers.

In ``sum_credit`` and ``sum_order`` the wrapper plays the engine and the
merge. It starts a frame only with a credit in hand, as the engine's
readiness rule requires, and gives it the frame's sequence number as its
depth. It pops only a valid head, as the merge does, and takes a credit back
with every pop. The lanes and the shift are held at zero, because neither
property depends on them. Forty cycles hold three results in the queue, but
not a full queue of eight.

The ``ctl_`` proofs share one wrapper. It holds a reference model of the
allocation and trigger rules of the "Registers and event sequencing" page
("Sequencer and contexts" and "Triggers"), written from that page, and plays
the units around the sequencer within what their pages promise:

* ``hbf_geom`` starts a preparation only while ``prep_valid`` is high and
  never two at once, and pulses ``prep_done`` only for a running one.
* Each engine takes the contexts in cyclic order from context 0. It enters a
  context once the context is allocated and triggered or skipped and the
  engine has not finished it, may raise ``eng_busy`` only in an entered
  context that is not skipped, and leaves at any time. Its finished marks
  clear while a context is free.
* ``hbf_out`` releases contexts in allocation order, each once every engine
  has left it.
* The checker answers each start once and accepts only a sequence length of
  1 to 64, and event-table writes are refused while a swap is in progress.

Triggers, ``CTRL.enable``, swap requests, ``SEQ_LEN``, event-table writes
with their ``frame_first`` bits, reset and the timing of every handshake are
free. The event data reach no property, so the banks read as zero, and data
ends, port losses, realignment and the channel mask are held inactive. The
register file is included so that ``SKIP_COUNT`` is read through the bus, at
random times.

The model takes the staged bit (``SEQ_STATUS.staged``) from the sequencer,
and the banks read as zero, so the contents of the staging copy are not
proved, and its timing only through the bound of ``ctl_progress``. Bits of
``frame_first`` that were not written since reset count as clear, as in the
sequencer, where the register page leaves them undefined. The register page
does not say whether an engine that shows a context busy in the same cycle
as a trigger has started it. The model counts what an engine shows in one
cycle for triggers from the next cycle on, as the sequencer does. The 16
cycles of ``ctl_progress`` are one cycle to begin the staging copy, the 14
cycles of the copy and the allocation cycle.

The port-level equalities of ``ctl_trigger``, ``ctl_prep`` and
``ctl_entry`` are not inductive alone. These runs therefore also compare the
state that no port shows with the model by hierarchical name: the waiting
context, the preparation flags and pointers, the previous ``eng_ctx`` of each
engine, the skip counter and read stage of the register file, both copies of
``frame_first``, the pending length, the entry and swap flag of the staging
copy, and the first-of-new-table flags. With these the induction closes at
4 steps. abc pdr runs beside it, because a failed induction step is not a
trace, and finds the faults below. ``ctl_own`` depends on the wrapper's
engines and releases and is left to abc pdr.

Every proof was checked to fail on a fault. ``dv/formal/faults.py`` applies
each one-line fault of ``dv/formal/faults.tsv`` to a scratch copy of the tree
and runs its proof, which must fail.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Proof
     - Fault
     - Result
   * - ``afe_fifo``
     - the empty flag compares the binary read pointer with the synchronized
       Gray write pointer
     - a read of an empty FIFO at step 28; the Verilator run also fails
   * - ``afe_fifo``
     - the write pointer is cleared at the frame edge at which the AFE ready
       level drops, instead of one edge later
     - a read of an empty FIFO at step 26, when the cleared pointer reaches
       the core one cycle before the low level; the Verilator run fails on
       ``a_wptr_one_bit``
   * - ``out_guard``
     - the slot that commits in the same cycle is left out of the guard
       (``commit_match``)
     - a read of a held block at cycle 11; the Verilator run at seed 1
       passes, so the simulation does not show this fault
   * - ``sum_credit``
     - the count of the result queue (``hbf_fifo`` in ``hbf_sum_engine``)
       ignores pops
     - a result shown with none owed at cycle 17
   * - ``sum_order``
     - the read pointer of the result queue steps by two
     - a result out of order at cycle 24; the Verilator run also fails
   * - ``ctl_own``
     - allocation ignores whether the next context is still allocated
     - at step 86 a context is allocated again while an engine is in it;
       the Verilator run also fails
   * - ``ctl_trigger``
     - a trigger counts as pending only while no engine has started the
       newest context, instead of while not every engine has
     - ``CTX_STATE.pending`` differs from the model at step 24; the
       Verilator run also fails
   * - ``ctl_prep``
     - ``prep_start`` clears the pending flag of the context prepared before
       instead of its own
     - the preparation flags differ from the model at step 43; the
       Verilator run also fails
   * - ``ctl_entry``
     - a skipped trigger at which a swap takes effect wraps the pointer at
       the old length instead of the new one
     - ``SEQ_STATUS`` differs from the model at step 6; the Verilator run
       also fails
   * - ``ctl_progress``
     - the staging copy waits for a word past the last one it reads
     - no allocation within 16 cycles at step 23; the Verilator run
       also fails

The Verilator runs drive each wrapper for a fixed time at seed 1. The FIFO
testbench runs a 333 MHz core clock against a frame clock of 24 to 100 ns
with jitter, resets either side at random and requires 1,000 reads. The
output testbench sends random jobs over two lines, one frame entry and
two blocks, so that compounding jobs often meet earlier writes, answers
with random stalls and requires 100 compounding reads and 200 writes. The
sum testbench starts frames and pops results at random, resets the engine
now and then in mid-traffic and requires 5,000 results. The sequencer
testbench alternates phases of 2,000 cycles with sparse triggers, dense
triggers, slow releases and slow preparation, resets now and then, and
requires 500 allocations, binds and releases, 20 skips of each kind, 20
swaps taking effect and 1,000 reads of ``SKIP_COUNT``.

Coverage
--------

The unit testbenches and the reduced-size top-level testbench are built with
Verilator's ``--coverage-line`` and ``--coverage-user``, with the cover
modules of ``dv/coverage`` bound into the units that they observe
(``scripts/cover_files.sh`` picks those whose bind target is part of the
build). A run that passes leaves its data beside its log (``cov-SEED.dat``
of a unit, ``NAME-SEED.dat`` of a top-level test), and a run that fails
leaves none. ``scripts/coverage.py`` merges the seed-1 data of every unit
test and of every reduced-size test of ``dv/tests/top_tests.txt`` that is not
in the failing-tests table, with ``verilator_coverage``, so CI reports
coverage without building or running anything again. ``make coverage`` runs
those tests first, where their data is not there yet. The full-size tests
add no data.

Lines and branches are Verilator's line and branch points, counted per source
line of ``rtl/`` and taken as covered when any instance of the module
reaches them in any run. Testbench code is not counted. The report fails when
the data of an expected run is missing, when the line or branch figure of a
unit folder or of the whole is below 90%, and when a cover point is missed
and not listed in the missed-cover-points table of ``doc/known_issues.rst``,
or listed there and hit. It prints the runs, one table of figures and the
cover points with the runs that hit each.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` holds one rule a line: a file pattern, the
kinds of point it applies to, a regular expression for the source text of the
point's lines and the reason. The report drops every matching point and
writes the dropped points with their counts to ``coverage/excluded.txt`` in
the build folder.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Excluded
     - Reason
   * - bound checkers (``rtl/*/*_chk.sv``)
     - assertion code, not design logic
   * - the arms of a function that end in a ``return``: ``saturate`` of
       ``hbf_interp``, ``sat_mix`` of ``hbf_iq_mixer``, ``window_index`` of
       ``hbf_apod``, ``later_end`` of ``hbf_engine``, and ``window_mapped``
       and ``reg_mapped`` of ``hbf_ctl_regs``
     - Verilator 5.052 never increments their count. In a small test of a
       clamping function the arm ending in ``return`` read zero, while the
       same function written with an assignment counted the ten calls that
       took the arm. Each of these arms is counted instead by a cover point
       on its condition (below), which fails the target like any other
   * - ``cheapest_macro`` of ``hbf_pkg``, which the RAM wrappers call, and
       ``build_seed_table`` of ``hbf_apod``
     - constant functions that set a localparam, which Verilator evaluates
       while it elaborates, so their lines never count at run time
   * - the ``default`` arms of the state machines of ``hbf_geom``,
       ``hbf_geom_line``, ``hbf_geom_focal``, ``hbf_ctl_span`` and
       ``hbf_sum_merge``, and of the
       word-kind case of ``hbf_out_intake``
     - the case lists every value of its enum, and a reset state register
       holds no other value
   * - the ``default`` arms of ``hbf_iq_cos_rom``
     - the table index never exceeds a quarter turn (1,024), and every block
       below it lists all of its 128 entries

Results
~~~~~~~

The figures below come from one run of the steps of ``make coverage`` at
seed 1 on this tree (``scripts/run_tests.sh`` with ``TOP_SIZES=reduced``,
then ``scripts/coverage.py``), in which the 17 unit tests, the model check
and the 21 reduced-size top-level tests passed, and the report passed. On the
shared development machine, at a load average of about 30 on its 8 cores,
the reduced-size top-level testbench took 2,256 s to build with coverage,
and its 21 tests took 6 to 82 s each. The two-core CI run below built it in
695 s.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit folder
     - Lines
     - Branches
   * - ``apod``
     - 74 of 74 (100%)
     - 83 of 83 (100%)
   * - ``ctl``
     - 1,082 of 1,085 (99.7%)
     - 1,286 of 1,290 (99.7%)
   * - ``dly``
     - 231 of 231 (100%)
     - 258 of 258 (100%)
   * - ``engine``
     - 272 of 273 (99.6%)
     - 334 of 337 (99.1%)
   * - ``geom``
     - 889 of 902 (98.6%)
     - 1,060 of 1,081 (98.1%)
   * - ``ingress``
     - 199 of 199 (100%)
     - 248 of 249 (99.6%)
   * - ``interp``
     - 43 of 43 (100%)
     - 48 of 48 (100%)
   * - ``iq``
     - 1,197 of 1,203 (99.5%)
     - 1,231 of 1,238 (99.4%)
   * - ``lib``
     - 26 of 26 (100%)
     - 34 of 34 (100%)
   * - ``out``
     - 462 of 462 (100%)
     - 541 of 542 (99.8%)
   * - ``store``
     - 80 of 80 (100%)
     - 99 of 99 (100%)
   * - ``sum``
     - 204 of 204 (100%)
     - 236 of 236 (100%)
   * - ``top``
     - 7 of 7 (100%)
     - 12 of 12 (100%)
   * - ``xbar``
     - 25 of 25 (100%)
     - 32 of 32 (100%)
   * - total
     - 4,791 of 4,814 (99.5%)
     - 5,502 of 5,539 (99.3%)

The lines that no run reaches are in ``hbf_iq_cos_rom`` (6), ``hbf_geom_cordic``
(5), ``hbf_geom`` (4), ``hbf_ctl_span`` (3), ``hbf_geom_line`` (2),
``hbf_geom_issue``, ``hbf_geom_collect`` and ``hbf_engine_seq`` (1 each).
``coverage/design.info`` in the build folder lists them.

Cover points
~~~~~~~~~~~~

Each point is a ``cover property`` in a module of ``dv/coverage`` bound into
the unit named in its first part. An event is counted when its context is
triggered and not skipped, and "consecutive" means the event before it that
ran.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Point
     - Reached when
     - Hit by
   * - ``hbf_cov_store.c_window_wrap``
     - a window that starts in the last bank word and ends in word 0 is read
       with status OK
     - ``ring_wrap``, 18 other top-level tests, ``unit-store``, ``unit-xbar``
   * - ``hbf_cov_dly_lane.c_zero_distance``
     - a tracker state holds a receive distance of zero (an image point on
       an element)
     - ``element``, 11 other top-level tests, ``unit-dly``, ``unit-geom``,
       ``unit-seed_load``
   * - ``hbf_cov_apod.c_one_element``
     - the aperture is held at its minimum of one element
     - every top-level test but ``span_limit``, ``unit-apod``,
       ``unit-engine``
   * - ``hbf_cov_seq.c_clock_stop_mid_event``
     - an unmasked port is lost while the newest event has no data end yet
     - ``clock_stop``, ``all_stop``, ``rejoin_40``, ``dropout_40``,
       ``unit-ctl``
   * - ``hbf_cov_seq.c_all_stop_mid_event``
     - every port is lost (data end) in the same state
     - ``all_stop``, ``unit-ctl``
   * - ``hbf_cov_out_xfer.c_read_waits_for_write``
     - a compounding read waits for the write response of its block
     - ``compound_inflight``, ``unit-out``
   * - ``hbf_cov_out.c_reads_across_frame``
     - a frame's first event is triggered while compounding reads are
       outstanding
     - ``compound_inflight``
   * - ``hbf_cov_seq.c_rate_and_lines_change``
     - sample rate and line count both differ from the consecutive event
     - ``rate_change``, ``table_swap``, ``dropout_40``, ``random_2``,
       ``unit-ctl``
   * - ``hbf_cov_seq.c_rate_step``
     - the sample rate differs by more than 4 MS/s from the consecutive event
     - the same
   * - ``hbf_cov_seq.c_rate_10``, ``c_rate_40``
     - an event at 10 MS/s, and one at 40 MS/s
     - ``rate_change``, ``lines8_10``, ``focal_10``, ``dropout_40``; most
       top-level tests
   * - ``hbf_cov_seq.c_one_line``, ``c_most_lines``
     - an event of one line, and one of ``MAX_LINES`` lines
     - 11 top-level tests and ``unit-ctl``; ``lines8_10``, ``focal_10``,
       ``rate_change``
   * - ``hbf_cov_geom.c_probe_linear``, ``c_probe_convex``,
       ``c_probe_phased``
     - an event prepared for each probe kind
     - ``random_2`` and ``unit-geom`` for all three
   * - ``hbf_cov_geom.c_probe_every_change``
     - each probe kind has followed each other kind
     - ``probe_change``
   * - ``hbf_cov_seq.c_tx_focused``, ``c_tx_plane``, ``c_tx_diverging``
     - an event of each transmit mode
     - ``random_2`` and ``unit-ctl`` for all three
   * - ``hbf_cov_seq.c_tx_every_change``
     - each transmit mode has followed each other mode
     - ``unit-ctl``
   * - ``hbf_cov_seq.c_rf_iq_alternate``, ``c_decim_change``
     - RF after I/Q or I/Q after RF, and a decimation change between two I/Q
       events
     - ``random_2``, ``unit-ctl``
   * - ``hbf_cov_seq.c_compound_2``, ``c_compound_3``
     - the last angle of a compound set of 2, and of 3
     - the set of 2 is missed; ``random_2`` for the set of 3
   * - ``hbf_cov_seq.c_skipped_trigger``
     - a trigger is skipped
     - ``unit-ctl``
   * - ``hbf_cov_seq.c_swap_running``
     - a table swap takes effect at a trigger after the first since reset
     - ``table_swap``, ``random_2``, ``unit-ctl``
   * - ``hbf_cov_out.c_read_error``, ``c_write_error``
     - an error response on the read data channel, and on the write response
       channel
     - ``random_2``, ``unit-out``
   * - ``hbf_cov_out.c_reads_full``, ``c_writes_full``
     - 16 reads, and 16 writes, outstanding at the AXI4 port
     - ``unit-out``; ``lines8_10``, ``focal_10``, ``rate_change``,
       ``unit-out``
   * - ``hbf_cov_ingress.c_afe_reset_short_every_port``,
       ``c_afe_reset_long_every_port``
     - every port has had an AFE reset of at most 4 frame cycles, and one of
       at least 32, after the first marked row since the core reset
     - missed
   * - ``hbf_cov_out.c_reset_aw_no_data``, ``c_reset_w_partial``,
       ``c_reset_b_due``, ``c_reset_ar_no_data``, ``c_reset_r_partial``
     - a core reset with a write address accepted and no data beat, a write
       burst partly sent, a write response due, a read address accepted and
       no data beat, a read burst partly returned
     - ``c_reset_b_due`` by ``core_reset_dead`` and ``unit-out``,
       ``c_reset_r_partial`` by ``unit-out``; the other three are missed
   * - ``hbf_cov_interp.c_interp_above``, ``c_interp_below``
     - a scaled lane sum of the interpolator above 32,767 or below -32,768
       (the arms of ``saturate``)
     - ``unit-interp``
   * - ``hbf_cov_iq.c_mix_above``, ``c_mix_below``
     - a rounded mixer product above, and below, the 18-bit range (the arms
       of ``sat_mix``)
     - ``unit-iq`` for ``c_mix_above``. ``c_mix_below`` cannot be hit, see
       below
   * - ``hbf_cov_apod.c_window_index_below``, ``c_window_index_above``
     - a centred window index below 0, and above 255 (the clamps of
       ``window_index``)
     - every top-level test but ``span_limit``
   * - ``hbf_cov_engine.c_later_end_second``
     - ``later_end`` takes its second operand
     - every top-level test
   * - ``hbf_cov_regs.c_page_interp``, ``c_page_window``,
       ``c_page_offset``, ``c_page_probe``, ``c_page_iq``,
       ``c_page_element``, ``c_page_event``, ``c_page_other``
     - an AXI4-Lite access to each page that ``window_mapped`` decodes, and
       to any other page
     - every top-level test
   * - ``hbf_cov_regs.c_reg_mapped``, ``c_reg_unmapped``
     - an access to a mapped and to an unmapped address of the register page
     - every top-level test; ``smoke`` for the unmapped address
   * - ``hbf_cov_check.c_span_at_limit``, ``c_span_refused``
     - a table accepted with a delay span of exactly 2,048 rows, and one
       refused by the delay-span rule
     - ``span_limit``, ``unit-ctl``

The hits above are those of the merged data described under "Results".
The eight points that it misses are listed in ``doc/known_issues.rst`` with
their reasons.

Continuous integration
----------------------

``bash .ci/run`` installs the tools that it uses and runs ``scripts/ci.sh``,
the steps of ``make ci``, with as many parallel jobs as the machine has
cores. Lint, elab and formal start at once, beside the test builds. The
full-size top-level testbench builds first in its own slot, then the
reduced-size one, and the tests of each size start as soon as its build is
done, so the full-size tests run beside the reduced-size build. The unit
testbenches and the model check build and run one at a time in the other
slot, and the planted faults start once the unit tests have run. The coverage
report reads the data that the unit and reduced-size runs left. Lint, elab
and the planted faults run at a lower priority (``nice``), so that on two
cores the full-size build and its tests, the longest chain, take the cores
first. Formal keeps the normal priority, because the limit of each proof is
wall-clock time. Each stage counts its checks, and the last line gives the
passed and failed totals. Before it, the run lists the wall time and the CPU
time of each stage, and ``logs/times.txt`` in the build folder holds those of
each build and test.

The C and C++ compiles of the unit and top-level builds, and of the model
library beside them, go through ccache, with the cache in the build folder. The Makefile sets ``CCACHE_BASEDIR`` to the tree, so that
ccache hashes the absolute include paths relative to the build folder, and
each planted-fault copy builds in a folder of the same relative name as the
build that holds the copies (``build/ci`` in CI). A copy then compiles only
the generated files that its fault changes and takes the other objects, the
precompiled headers among them, from the unit build of the same run. The
baseline run of a row with a seed of its own uses an unchanged copy built
the same way.

CPU time
~~~~~~~~

CPU time below is user and system time summed over every process of a step,
from ``/usr/bin/time`` or, in ``scripts/ci.sh`` and ``scripts/run_tests.sh``,
from the ``time`` keyword of bash. The wall time of a step on the shared
development machine depends mostly on the other jobs there, so the CPU time
is the figure to compare. The steps of the table were run one at a time
with ``JOBS=2`` in a clean clone, and each planted fault after the build of
its unit, as in CI. "Before" is the tree ahead of the ccache change above,
in which every copy missed on all but the Verilator runtime and rebuilt its
unit whole.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Before
     - After
   * - planted fault m02 (``unit-engine``), copy, build and test
     - 47 s
     - 11 s
   * - planted fault m05 (``unit-geom``), whose test runs to the watchdog
     - 153 s
     - 112 s
   * - planted faults m09 and m10 (``unit-out``)
     - 70 s for m09
     - 24 s for both
   * - planted fault m14 (``unit-sum``)
     - 34 s
     - 8 s

In the two-core run below, the planted faults took 1,723 s of CPU time in
all. Rebuilding each row's unit whole would have added the build times of
that run for the units of the 30 active rows, 2,517 s, of which ``unit-ctl``
(three rows at 279 s) is the largest share.

The 21 unit testbenches took 1,166 s of CPU time to build and 277 s to run
at ``-O1``. The largest builds are ``unit-ctl`` (193 s, and 106 s to run),
``unit-ctl_reduced`` (143 s), ``unit-seed_load`` (129 s), ``unit-store``
(89 s) and ``unit-xbar`` (87 s). At ``-O0``, ``unit-engine`` took 35 s to
build against 43 s and 56 s to run against 6 s, and ``unit-afe_fifo`` and
``unit-apod`` built in the same time at either level. A planted-fault copy
must use the level of the unit build to hit the cache, and most rows run
their test to a failure, so the unit builds stay at ``-O1``.

The reduced-size top-level build took 657 s: 280 s to verilate, on one
thread in effect, and 377 s to compile. Of the compile time, the file of
testbench processes took 75 s at ``-O0``, the two precompiled headers 15 s,
and 81 files of under a second each 58 s in all, so larger output files
would save little. With ``--stats``, Verilator spends 427 of the 471 s of
its conversion in its gate optimization (stage ``077_gate``), and 318 s
with ``-fno-dedup``. The full-size build in the run below verilated in
477 s of its 1,139 s. The verilation options are unchanged, because a
change of the generated code has not been checked against the results of
the tests.

Two-core run
~~~~~~~~~~~~

A run of ``bash .ci/run`` in a clean clone of commit 92d605b, before the
reach and the AFE FIFO handshake were added, with an empty ``HOME`` and limited to two cores (``env -i HOME=$(mktemp -d) PATH=$PATH
TERM=xterm CI=true taskset -c 0,1 bash .ci/run``), took 4,047 s and reported
103 passed and 0 failed, with ``top-accuracy`` and ``top-rate_drop``
failing as listed. It used 7,512 s of CPU time. Other builds, synthesis
and layout runs kept the load of the eight-core machine near 10
meanwhile, and a build under that load took up to half again the CPU time
that it took alone above (``unit-ctl`` 279 s against 193 s).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Stage
     - Wall time
     - CPU time and result
   * - lint
     - 299 s
     - 41 s, passed
   * - elab
     - 492 s
     - 80 s, passed
   * - formal
     - 438 s
     - 183 s, passed (``ctl_own`` 218 s of wall time)
   * - 21 unit builds and the model check, one at a time
     - 1,872 s
     - 1,513 s
   * - unit tests
     - 621 s
     - 300 s, all passed
   * - full-size top-level build
     - 1,580 s
     - 1,139 s, of which 477 s to verilate
   * - reduced-size top-level build, after it
     - 1,341 s, done at 2,921 s
     - 881 s
   * - top-level tests, two at a time
     - ended at 3,526 s
     - 1,637 s, all passed except ``accuracy`` and ``rate_drop``, which
       fail as listed. The longest were ``mixed64`` (280 s), ``fast_trigger``
       (132 s), ``accuracy`` (124 s) and ``delay_sweep`` (118 s)
   * - planted faults, from the end of the unit tests
     - 1,540 s, done at 4,034 s
     - 1,723 s, 29 killed and m20 waived
   * - coverage
     - 3 s
     - 3 s, passed

The planted faults ended last, about 500 s after the top-level tests. A run in
a clean clone of commit 15d8375 on all eight cores, with an empty ``HOME``,
took 1,787 s and about 8,300 s of CPU time and reported 108 passed and 0
failed, with ``top-accuracy`` failing as listed, 99.8% of lines and 99.5%
of branches covered and 56 of 57 cover points hit. The two-core time of
that tree was not measured.

The induction proofs of ``ctl_entry``, ``ctl_prep`` and ``ctl_trigger`` end
in seconds with yices, and ``abc pdr`` beside it runs only for those
seconds. ``sum_order`` takes 20 s of CPU time with bitwuzla against 74 s
with yices, and ``out_guard`` with yices had not passed step 4 after 14
minutes against 51 s with bitwuzla.

Hierarchical verilation
~~~~~~~~~~~~~~~~~~~~~~~

The top level is verilated flat. Three modules that are placed many times
were tried as hierarchical blocks (``hier_block``) in the top-level
testbench at the reduced size.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Block
     - Placed at full size
     - Outcome
   * - ``hbf_engine``
     - 8
     - refused: Verilator accepts no modport at the boundary of a
       hierarchical block, and the engine's five unit ports are interface
       modports. Each engine also has its own ``ENGINE_INDEX``, so the eight
       would be eight blocks
   * - ``hbf_dly_lane``
     - 128
     - refused: the binds of ``hbf_dly_lane_chk`` and ``hbf_cov_dly_lane``
       name signals inside the lane (``stage``, ``state_next``), and the
       build around a hierarchical block sees only its ports
   * - ``hbf_dly_track``
     - 136
     - builds, and ``top-smoke`` passes with a bit-exact image and the
       tracker's coverage points, but Verilator runs every instance as a
       model of its own behind DPI calls, each with its own thread
       (35 threads at the reduced size)

As a hierarchical block, ``hbf_dly_track`` cut the CPU time of the
``unit-dly`` build (17 trackers) from 97 s to 83 s and raised that of its
run from 18 s to 41 s. At the top level and the reduced size (34
trackers), ``top-smoke`` took 9.6 s of CPU time against 8.0 s flat, and
``top-random_1`` 53.5 s against 43.7 s, both with the same bit-exact image.
In the flat full-size build the files that mostly hold the trackers took
357 of the 1,378 s of compile time. The cut would save at most that on each
top-level build and cost about a fifth more on every top-level test, which
together take more CPU time than the builds, so it is not used.

No input reaches ``c_mix_below``. An RF sample is at least -2^23 and a cosine
table entry is at most 65,536 (2^16) in magnitude, so a mixer product is at
least -2^39. Rounding adds 2^21 and shifts right by 22, which gives at least
-131,072, the lowest 18-bit value, so the lower arm of ``sat_mix`` is never
taken.

Not run
-------

A top-level test on a synthesized netlist is not run, because the synthesis
of the reduced top has not finished (see "Gate-level simulation") and the
whole block has not been synthesized. The gate-level reset
checks of ``dv/gate`` (``make gate-NAME``) have run on the laid-out
``hbf_engine_seq`` before its ``bound_any`` port was added, and on the
synthesized netlists of ``hbf_sum`` (reduced size), ``hbf_apod`` and
``hbf_timebase`` (see the synthesis page). ``make regress`` and ``make
model`` were not run on this tree.
