Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each row below is a case
that failed on the plan, the fix now in the design, and the test or run that
covers it. The last six rows came from a second reading of the plan. The
coverage column names the test (``unit-`` or ``top-``) where one exists and
says "planned" where none is in the suite yet. Tests that still fail are
listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A port rejoining after a loss shows its mark about 7 core cycles after
       the other ports' marked row was popped (10 MS/s, 20 ns skew), so its
       16 channels join one row late. After a core reset nothing said when
       the first row forms.
     - high
     - A mark at a FIFO head opens a gather window shorter than one sample
       period. Every port whose mark arrives within it joins the marked row.
     - ``top-rejoin_40``, ``top-rejoin_10``, ``top-core_reset_dead``,
       ``unit-ingress``
   * - 2
     - The trigger changes between the frame edges of two ports, so they
       mark different rows and correctly aligned data is realigned.
     - high
     - The trigger is launched on the falling ADC clock edge and captured by
       a plain flip-flop in each port, so every port marks the same edge.
     - ``top-skew_40``, ``top-skew_10``, ``unit-ingress``
   * - 3
     - A two-cycle AFE reset returns the write pointer to zero and the core
       reads 13 stale entries. A short core reset leaves a stale pointer.
     - high
     - Reset handshake per port through ``hbf_sync``. Either side holds the
       other half in reset until both are out and have seen each other. The
       core drops the port.
     - ``top-afe_reset``, ``unit-afe_fifo``
   * - 4
     - A swap accepted after the next event's seeds were built from the old
       table runs that event with old seeds, or idles the lanes while they
       are rebuilt.
     - high
     - An event's table copy is fixed when its context is allocated. A swap
       takes effect at the first context allocated after acceptance that
       starts a frame, and the status names its trigger.
     - ``top-table_swap``, ``unit-ctl``
   * - 5
     - With one free descriptor, the next frame starts while the previous
       frame's descriptor is in flight, takes a buffer software still owns
       and ends without a descriptor.
     - high
     - A frame reserves its descriptor entry and buffer slot when it starts.
       Free entries are N less unconsumed less reserved.
     - ``top-desc_ring``, ``unit-out``
   * - 6
     - At f-number 4 the aperture is three elements, but a zero-weight lane
       still reads a window 810 samples later, so readiness waits on it or
       the store flags a good line.
     - high
     - Lanes with zero weight issue no read, add nothing to readiness and
       report no status.
     - ``top-fnum4``, ``unit-engine``
   * - 7
     - A 2,048-sample ring cannot hold a 2,048-sample span plus the write
       batch and the readiness lag. Checking every 256th depth misses a span
       peak between checkpoints.
     - high
     - Rings of 2,112 samples, now 4,080 with two samples per bank word.
       The checker evaluates the aperture-saturation depth and both sides of
       a focal crossing too.
     - ring size: ``top-ring_wrap``; span rule: ``unit-ctl`` (spans of
       2,048 and 2,049 rows, a peak at a focal crossing and one at the
       aperture limit between checkpoints)
   * - 8
     - A focused transmit's virtual-source distance jumps by 55 samples at
       the focal crossing for a line 1 mm off axis, and a line's first sample
       is judged ready from the previous event. Both read unwritten windows.
     - high
     - ``hbf_geom`` supplies the first-sample bound and the focal-crossing
       sample and jump with the line setup, and readiness uses them.
     - ``top-focal_40``, ``top-focal_10``
   * - 9
     - Every frame clock stops early in a long event. Engines step through
       thousands of blocked samples while the next event overwrites its own
       windows.
     - high
     - At a known data end, later windows count as ready and a line ends at
       its first window at or beyond the end, with its real length and the
       invalid flag.
     - ``top-all_stop``, ``unit-engine``
   * - 10
     - Decimation 1 with 64 taps at 8 lines and 40 MS/s needs 20.5 G
       multiplies per second per rail, twice what 32 multipliers give.
     - high
     - 64 multipliers per rail, one output per cycle at any decimation and
       tap count.
     - ``top-iq_full``, ``unit-iq``
   * - 11
     - Rounding the quarter-unit delay sum half up biases every delay by
       +1/128 sample, -44 dB at fs/8 on its own.
     - high
     - Round half to even.
     - ``top-delay_sweep``, ``unit-dly`` (mean error), ``top-accuracy``
   * - 12
     - Unbiased 1/16-sample rounding leaves 0.018 sample rms per channel,
       -37 dB at fs/8, so the 50 dB target needs about 20 effective
       elements, which shallow depths lack.
     - medium
     - None. The step and the 16 phases are the requirements' own, and the
       target is measured over whole images.
     - ``top-accuracy`` (per depth band)
   * - 13
     - A tracker search one unit at a time needs up to 32 dependent steps,
       about 42 ns against a 24 ns revisit interval.
     - medium
     - Depth step fixed at 8 units, and the new distance found by a binary
       search of shift-and-add compares, now 10 steps at 1/32 unit, two
       steps per cycle.
     - planned: ``make synth`` timing of the tracker loop (the full-size run
       has not completed)
   * - 14
     - The readiness bound follows the largest window end of the weighted
       lanes, but an element entering the aperture or the directivity cutoff
       has a window ending about 5.5 samples later (0.3 mm pitch, f-number
       0.5), so its first window can be unwritten.
     - high
     - ``hbf_geom`` supplies a per-line entry step that the engine adds to
       the bound. The ring margin includes it.
     - ``top-fnum05_plane``
   * - 15
     - A swap or a skipped trigger inside a compound frame leaves a reserved
       descriptor entry that is never released, or lets a later angle add to
       an uninitialized buffer.
     - high
     - Swaps take effect only at a frame's first event. A skipped event still
       passes through the pipeline with no lines, so the output unit drops a
       frame whose first event was skipped and closes a frame whose last
       event was skipped with an incomplete flag.
     - ``unit-ctl`` (swap at a frame's first event), ``unit-out`` (skipped
       first and last events)
   * - 16
     - With one loss timeout for every rate, a port that misses three frame
       edges at 40 MS/s is not declared lost, and its channels stay three
       samples out of step until the next trigger.
     - high
     - The loss timeout is a field of each event, so it follows the event's
       sample rate.
     - ``unit-ingress`` (loss timeout), ``top-dropout_40``
   * - 17
     - The core copy of the trigger opens the gather window before any port
       can have captured its mark, so every port is judged to have lost a
       sample.
     - high
     - The gather window opens on the first mark at a FIFO head. The core
       copy only starts an event after a fallback timeout.
     - ``top-skew_10``, ``unit-ingress`` (fallback start)
   * - 18
     - An event that starts while a port is still lost is summed from 112
       channels with valid headers.
     - high
     - Every event whose marked row lacks a port with an unmasked channel is
       flagged invalid.
     - ``top-core_reset_dead``, ``unit-ctl``
   * - 19
     - A compounding read of a block whose previous read is still outstanding
       is not held by the hazard guard, so two angles read the same old
       block and one contribution is lost.
     - high
     - A block address is held from the cycle its block takes a place in the
       output unit until its write response, and a compounding read waits
       for the newest earlier place of its block.
     - ``top-compound_inflight``, ``unit-out``

Delay resolution of 1/128 sample
--------------------------------

The applied delay step was changed from 1/16 to 1/128 sample, with a
sub-phase interpolation between the rows of the interpolator table, because
the 1/16-sample step alone holds the output error near 36 dB below output RMS
at fs/8 and 31 dB at fs/4. The change was given with the requirements to one
reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Phase 15 has no neighbour inside the window I-3 to I+4. Wrapping to
       row 0 mixes the filters for 0.94 and 0 sample (lane error near
       -8 dB at fs/8), and row 0 one tap later needs sample I+5.
     - high
     - The loadable table has a 17th row, the delay of exactly one sample on
       the same window.
     - ``unit-interp`` (phase 15 at every sub-phase), ``top-accuracy``
   * - D2
     - At fs/4 the 8-tap interpolator sets the output error. The best
       least-squares table reaches about -44 dB for a pulse of 60%
       bandwidth and -39 dB at 70%. At fs/8 the tracker's own rounding
       costs about 1 dB against ideal rounding.
     - high
     - The default table is designed for the fs/4 band, the specification
       states the test pulse, and the accuracy report gives the delay step,
       the interpolator and the fixed point separately.
     - ``top-accuracy``
   * - D3
     - Ten search steps at one step per cycle need 13 cycles against the
       8-cycle revisit of a tracker state.
     - high
     - The residual form does one subtract per step and two steps per
       cycle, so read, update, search and write fit the 8 cycles.
     - ``make synth`` (tracker loop at the slow corner)
   * - D4
     - The readiness bound misses elements entering the aperture (f-number
       1, plane wave: window end 351 against a bound of 347).
     - high
     - ``hbf_geom`` supplies the entry step with the first seeds, and the
       engine adds it to the bound.
     - ``top-fnum05_plane``

Ring words of two samples
-------------------------

The ring banks were changed to words of two samples, so that each bank is one
ASAP7 macro, with whole-word writes completed from a 16-row block buffer in
the ingress. The change was given with the requirements to one reviewer who
had no part in it. The reviewer worked the early loss of the high half at
exact rows, unaligned batches, windows across a 16-row block and across the
ring wrap, a request in the take cycle, rows never written since reset, the
word-address add and the budgets, and found no fault at the full size.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At the reduced size a ring holds 1,008 readable rows, but the span
       limit of the checker is 2,048 samples. An event with a 1,500-sample
       span is accepted and its deep windows read as overwritten.
     - low
     - The specification states that the span limit does not scale, and
       that an event at the reduced size must keep its span within the
       reduced ring.
     - ``unit-store`` (ring depth at both sizes)

Two interpolator tables
-----------------------

A second interpolator table, selected per event by ``interp_set``, was added
because one 8-tap table cannot keep the interpolation error below both
accuracy targets. The change was given with the requirements to one reviewer
who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Table 1 was designed from 5 fs/32 up, but events just above fs/8
       select it. A 60% pulse at 17 fs/128 gets -39.7 dB mean and -36.8 dB
       at the worst fraction.
     - high
     - Table 1 is designed on a continuous band from 17 fs/128 to fs/4,
       and the design script prints both tables at every fs/128 centre and
       fails on a miss.
     - ``scripts/design_interp.py``, ``top-accuracy``
   * - T2
     - The register header had no set argument for the table address and no
       ``interp_set`` field, so software could not reach table 1.
     - high
     - ``HBF_TBL_INTERP(set, row, tap)``, the set constants and the event
       field with its pack and unpack.
     - ``unit-ctl``, every top-level test through the testbench software
   * - T3
     - The text read as if the block chose the table by centre frequency,
       which no event field carries.
     - medium
     - The block uses the table named by ``interp_set`` and nothing else.
       The changeover between the tables (3 fs/16) is a software convention.
     - ``unit-engine``
   * - T4
     - The rule for table writes while events run could never be met and did
       not say what happens to running events.
     - medium
     - A write to set k affects only frames whose context selects k.
       Writing a set that no allocated context selects is safe.
     - ``unit-interp``, ``unit-engine`` (set loaded while the other runs)
   * - T5
     - The address map named a 392-word range of which 272 words are
       mapped.
     - low
     - Two sets of 136 words with a stride of 256, and both unmapped ranges
       named.
     - ``unit-ctl``
   * - T6
     - Both tables as one array would be a 4,352-bit inferred memory, over
       the flow's limit.
     - low
     - Each set is its own array of 2,176 flip-flops.
     - ``make synth``

Frames of eight cycles at every size
------------------------------------

The frame was fixed at eight cycles at both sizes, with idle cycles after the
groups at the reduced size, so that the reduced build keeps the tracker
revisit, the credit loop and the rate rule of the full size. The change was
given with the requirements to one reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - At the reduced size an engine whose last command of an event is in
       cycle 1 of a frame starts the next event at the next frame start,
       cycle 8, and the event-switch definition counted 6 idle cycles that
       the full size does not have.
     - medium
     - The engine is due ``FRAME_CYCLES - GROUPS + 1`` cycles after its last
       command, which is unchanged at full size.
     - ``mixed64``, once the testbench measures with this definition
   * - P2
     - "An idle cycle carries no product" fails for a frame started in
       cycle 40, whose products leave in cycles 72 and 73, and could be read
       as stalling the lane pipelines.
     - low
     - Idle cycles issue no command and, on the ring side, no request.
       Pipelines advance in every cycle and products are not aligned with
       group cycles.
     - ``a_revisit`` of ``hbf_dly_chk`` and the xbar checkers at the
       reduced size
   * - P3
     - The sizes section claimed equal latencies, while ``PROD_LAT`` is 32
       cycles and the credit loop 41 cycles at the reduced size.
     - low
     - The sizes section names the latencies that are equal and gives the
       two that are shorter.
     - specification
   * - P4
     - An event with a span of 1,010 rows passes the 2,048-sample rule at the
       reduced size, and its earliest window is at least 1,017 rows behind
       ``W``, beyond the 1,008-row ring.
     - medium
     - The front-end page gives the read distance, the limit of
       ``RING_DEPTH - 64`` for the reduced size, states that the checker
       applies the full-size rule, and runs the span tests at full size
       only. ``CONFIG`` tells the builds apart.
     - ``span_limit`` and ``ring_span`` at full size
   * - P5
     - The super-frame phase after a core reset was not specified, so a model
       could place frame starts up to 64 cycles off.
     - low
     - The issue side starts in cycle 0 and the ring side in cycle
       ``SUPER_CYCLES - RING_REQ_LAT``.
     - specification

The tracker and transmit revisits, the write cycle, the block buffer and
batches, the reduced ring at its wrap, the crossbar rotation, the credit
count, the result order, the rate rule, the engine capacity, the seed
release and the unchanged full-size figures were worked through with no
fault.

Pipelined seed preparation
--------------------------

The preparation of ``hbf_geom`` was changed to event constants in parallel,
two line-constant stages, an unrolled CORDIC and dividers of two quotient
bits per cycle, so that the first seeds of an event follow at the rate of the
seed jobs. The change was given with the requirements to one reviewer who
had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A 32-sample event of one line at 40 MS/s before an 8-line event
       leaves engine 7 idle for at least 281 cycles, because the next
       preparation waits until every engine has left the event before, and
       only ``prep_done`` was bounded.
     - medium
     - Every line has its own setup bound, and the delay page states how
       long the preceding event must run for the event-switch target to hold.
       A shorter preceding event is a stated limit.
     - ``unit-geom``, ``unit-seed_load``, ``mixed64``
   * - G2
     - The verification table claimed checks of the preparation time that
       the testbenches did not make.
     - medium
     - The checks were written, and the table gives what ran.
     - ``unit-geom``, ``unit-seed_load``
   * - G3
     - A reset at cycle 60 of a 32-line convex preparation, with lines in the
       CORDIC and the dividers, was neither specified nor tested.
     - low
     - A reset clears the valid bit of every preparation stage, and a unit
       case resets in the middle of a preparation.
     - ``unit-geom``
   * - G4
     - The base item and the ray stage's two element reads could meet on
       the even table port in cycles 29 to 31.
     - low
     - The cycles of both are named.
     - specification
   * - G5
     - The cycle table read as exact figures for every event.
     - low
     - The table is an example, and the bounds are the rule.
     - specification
   * - G6
     - A skipped 32-line event that every engine had left still ran its
       whole preparation and delayed the next event by up to 2,451 cycles.
     - low
     - An event that every engine has left at ``prep_start`` is counted and
       issues no seed jobs.
     - ``unit-seed_load``

The stage times, the divider widths, the re-seed priority, the line order,
the hand-over register and job queue depths, the two seed buffers, the
skipped-event delivery, the first event after reset, the configuration
checker's copy of the line stage and the path lengths against 3.0 ns were
worked through with no fault.

Newest-write hazard guard
-------------------------

The output unit's hazard guard was relaxed so that a compounding read waits
only for the newest earlier write of its own block. The rule and its RTL were
given to one reviewer who had no part in them. The RTL was found to follow
the specification, and the faults were in the documents and the model runs.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - The results table of the compounding protocol gave the state count of
       the pipeline model's older guard for ``pipe_rtl``.
     - low
     - The table gives a new run of ``make model``.
     - ``make model``
   * - O2
     - With two angles, no model run reaches a read whose block has two
       earlier places, so a guard that waits for the oldest of them passes
       as well.
     - medium
     - ``pipe_rtl_3`` runs the unit's guard with three angles and a cover
       for that case, and ``pipe_oldest_match`` shows that the oldest-match
       guard fails there.
     - ``make model``
   * - O3
     - Row 19 held the address from the issue of the compounding read. With
       a read held in its queue, the next angle's place would then commit
       with no wait and both reads would merge onto the same old data.
     - medium
     - The row states the rule of the specification and the RTL.
     - ``unit-out``
   * - O4
     - The DRAM page said that ``strm.ready`` falls while all 64 places are
       taken, which the RTL does not do.
     - low
     - The sentence was removed. The places fill through the gather buffer.
     - specification

A block read while the previous angle's write is in flight, a third angle on
the same block, two direct writes of one block, a write whose address has not
issued, error responses, full read and write queues, dropped and closed
frames, the descriptor write, the core reset and the wrap of the slot pointer
were worked through with no fault.

Readiness bound of lines off the array
--------------------------------------

The rule for ``first_bound`` was changed to take the elements near the
aperture centre after clamping the centre to the elements that have a
channel, because a line whose centre lies off the array had no element near
it and its bound fell short once the aperture grew to the end element. The
change was given with the requirements to one reviewer who had no part in
it, who checked the bound over 20,000 random lines with the delay reference.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The lane page required the clamped rule while the line-setup row, the
       RTL and the model still gave the old one (first_bound -86 where 93 is
       needed for a convex line centred 4.16 elements off the array).
     - medium
     - The rule is stated once, in the line-setup row, and the lane page
       refers to it.
     - ``unit-geom``, the model check
   * - R2
     - A 64-element linear probe at full size with the centre clamped to
       element 63 also took lane 64, which is no element and whose seeds come
       from table words that are never written.
     - medium
     - The elements themselves are limited to ``min(N_el, CHANNELS)``.
     - ``unit-geom``
   * - R3
     - A sentence of the lane page required every newly weighted lane to
       neighbour a covered one, which a convex line whose first weighted lane
       is four lanes away breaks while its bound holds.
     - low
     - The sentence was removed.
     - specification
   * - R4
     - The ``entry_step`` term allows one element to enter per reference
       interval while the directivity edge can pass several, so the window
       end exceeds the bound by up to 4 rows at a lag of 3 to 5 frames
       (convex, 128 elements, plane wave, 40 MS/s). No unwritten read
       followed, because the wait for ``first_bound`` leaves the ring ahead.
     - low
     - See the known defects.
     - none

Span rule, readiness bound and trigger spacing
----------------------------------------------

Four changes were given with the requirements to one reviewer who had no part
in them: the checkpoints and near distance of the delay-span rule, the
readiness bound that counts lanes cut by directivity and the movement of the
aperture edge, the trigger spacing by the engine time of an event, and the
delay offset of a trigger at the first firing. The reviewer worked cases
through the model's rule and exact span and through the stated timing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The rule's checkpoints miss the peak of the span between them. A
       7-line linear focused event (40 MS/s, 3,636 samples, ``steer0``
       -8,280) is accepted at 2,048 rows while its exact span is 2,049 at
       depth 1,579. Over 1,600 random single-line events the rule was below
       the exact span in about 30%, by up to 8 rows.
     - high
     - None yet. The ring holds 4,080 rows at full size, so no window is
       overwritten, but the 2,048-sample limit can be passed. Listed in the
       known defects.
     - ``make -C dv/model span`` (fails)
   * - S2
     - The spacing ``max(R_k, P_k + 16)`` leaves out the preparation of the
       seeds of event ``k + 1``, which starts only once every engine has
       left event ``k - 1``. With 8 lines at 40 MS/s and 48 samples the lag
       grows by about 35 cycles an event until a trigger is skipped.
     - medium
     - A second spacing rule over two events in the register manual (Trigger
       spacing). The model's spacing helper and the register header give the
       first rule only.
     - specification
   * - S3
     - A delay offset of the lead plus 4 samples, for a trigger at the first
       firing, delays every applied delay by at least 4 samples against the
       round-trip delay. The accuracy cases cannot show it, because the
       model adds the offset to its echo times as well.
     - medium
     - The delay page gives ``delay_offset`` as the time from the trigger
       to the departure of the wave from the transmit origin, and asks for a
       trigger at least 4 samples before the first firing. The accuracy
       cases keep their offsets, which are those of such a trigger, because
       the model places the echoes with the same offset.
     - ``make top-accuracy``, ``make -C dv/model accuracy``
   * - S4
     - The store page's ring budget gives the readiness bound a lead of 5
       rows, while the new ``n - A_n`` term adds 4 more at 40 MS/s with one
       slot, and the lanes cut by directivity add their delay spread (38 rows
       in the convex pass of ``unit-engine``).
     - low
     - Listed in the known defects (readiness lead over lanes cut by
       directivity).
     - ``unit-engine``
   * - S5
     - The engine-lag rule does not follow the readiness bound of a line
       while it has no counted lane, and that bound grows from
       ``first_bound`` by a row per depth sample. One line is enough, which
       contradicts the statement that events of at most ``ENGINES`` lines
       are not affected. Full size, linear probe of 2 elements of 1 mm,
       plane wave at 0 degrees, 1 line at 40 MS/s, 4,500 samples,
       ``line_pos0`` -19,558, ``steer0`` 20,016, ``fnum`` 16 and ``dir_cos``
       0. The line starts 76 mm beside the array and reaches it near depth
       4,170. With a ``first_bound`` of 2,015 the engine cannot form depth
       4,169 before row 6,213, and the windows at row 1,426 are overwritten
       by then. The rule gives a lag of 2,788 and accepts. A probe of 128
       elements of 0.3 mm (``line_pos0`` -32,000, ``fnum`` 128, 8,000
       samples) gives 3,053 against 4,049, which with its lead of 33 rows
       passes the ring from depth 4,811. When an engine shares a line that
       never has a counted lane (9 lines at 10 MS/s, 64 elements of 0.3 mm,
       plane wave at 60 degrees, ``line_pos0`` 2,560, ``line_pos_step``
       3,072, ``fnum`` 48, ``dir_cos`` 16,384, 16,384 samples), line 0
       reaches a lag of 4,361 against the rule's 163, and windows are
       overwritten from depth 15,152 unless the next trigger ends line 8
       first. Every figure takes the bound at its least latency
       (``A_n = n - 1``, no commit delay).
     - high
     - Fixed in the specification and the C prototype. The RTL does not
       apply it yet. The engine-lag rule keeps a reference for every line,
       ``first_bound`` less 5 rows and then the larger ``H_a - n`` of its
       latest counted interval, and adds it plus a row per depth sample to
       ``max(H_a)`` wherever the line has no counted set or its aperture
       reaches or leaves the array (Engine-lag rule). The model's exact
       schedule waits for the same bound where no lane lies inside the
       aperture. On the three cases the rule now gives lags of 4,886, 4,064
       and 4,353 against exact lags of 4,866, 4,033 and 4,351, and refuses
       all three with code 11. The exact schedule overwrites windows from
       depths 4,169 and 15,192 in the first and third. It leaves the
       bound's lead of ``n - A_n + 1 + entry_step`` to the ring budget, as
       for counted lines, so the second case stays 14 rows inside the ring
       there. A line whose aperture holds only lanes of zero window entry
       is still not followed (known defects, engine rate within an event).
       A second review reran the three cases with ``make -C dv/model span``
       and found the stated figures, every rule figure at or above the exact
       one, and found that a line whose lanes inside the aperture all have a
       zero window entry lets an accepted event overrun the ring (S9).
     - ``make -C dv/model span``: ``lag_beside_two_elements``,
       ``lag_beside_linear``, ``lag_shared_line``
   * - S6
     - At the reduced size the rule forms its element sets over ``E`` = 128
       elements of a 128-element probe, while only elements 0 to 31 have
       lanes. Linear probe of 128 elements of 0.5 mm, plane wave at 45
       degrees (``tx_angle`` 12,868), 2 lines at 40 MS/s, 2,000 samples,
       ``line_pos0`` 2,560, ``line_pos_step`` 28,160, ``fnum`` 16,
       ``dir_cos`` 0 and ``delay_offset`` 9,456. Line 1 (element 120) has no
       lane inside its aperture, yet the rule counts the elements under it
       and refuses with code 11 at a lag of 1,422. The exact lag is 300, so
       the event fits the 1,008-row ring by 670 rows, far above the largest
       margin of 84 given for random reduced events.
     - low
     - Fixed in the specification and the C prototype. The RTL does not
       apply it yet. The sets and bisections run over elements 0 to ``M -
       1`` with ``M = min(E, CHANNELS)``, and ``n_half`` keeps ``E``. The
       span of the case falls from 1,363 to 128 rows (exact 121). The event
       is still refused with code 11 (lag 2,481, exact 2,480), because
       line 1 has no lane and its readiness bound now holds the schedule,
       which both take for every line of the event although line 1 has an
       engine of its own. A second review reran the case and found the
       stated span and lag, both at or above the exact figures.
     - ``make -C dv/model span``: ``span_reduced_lanes``
   * - S7
     - The span rule misses the weighted lanes of a line whose directivity
       cone crosses the array between two checkpoints, because the range is
       empty at both ends and the line then has no weighted set. Full size,
       linear probe of 2 elements of 1 mm, plane wave at 0 degrees, 2 lines
       at 40 MS/s, 4,600 samples, ``fnum`` 16, ``dir_cos`` 32,760,
       ``line_pos0`` -18,022, ``line_pos_step`` 18,150, ``steer0`` 17,157
       and ``steer_step`` -17,157. Line 0 passes over the array between the
       checkpoints 4,096 and 4,352, and its lanes are weighted from depth
       4,173 to 4,334. The rule gives a span of 11 and accepts, while the
       exact span is 2,175 at depth 4,334. The affine ends of the cone do
       not help, because the hull is formed over non-empty ranges only. The
       gap also opens on the convex probe of 128 elements of 0.4 mm (radius
       50 mm): with ``line_pos0`` 27,606, ``steer0`` 20,673 and ``dir_cos``
       28,378, element 109 passes at depth 22 while none passes at the
       checkpoints 16 and 36.
     - high
     - Fixed in the specification and the C prototype. The RTL does not
       apply it yet. An empty directivity range keeps its place ``y`` on the
       array, from the element of least ``D2`` and the side of it on which
       the sample point lies, and the interval's set runs between the
       places at both ends (Stations, Span over an interval). Both rules
       follow. The linear case gives a span of 2,186 (exact 2,175 at depth
       4,333) and a lag of 4,041 (exact 4,025), and is refused with code
       10. On the convex case element 109 passes from depth 22 to 31, and
       the set of the interval 16 to 36 is elements 108 to 110. A second
       review reran both cases and found the stated figures, the rule at or
       above the exact span and lag, and every passing element inside the
       cone set. It found a convex case in which the place of an empty range
       is wrong (S10).
     - ``make -C dv/model span``: ``cone_across_linear``,
       ``cone_across_convex``
   * - S8
     - The C prototype takes the near distance of a linear or phased set
       only when ``Ex(i0) <= Px <= Ex(i1)``, while the text asks for ``Px``
       between the two. On an element table whose ``x`` falls with the
       index it therefore never uses ``Pz - Ez(0)``. Linear probe of 128
       elements of 0.6 mm in that order, 1,100 m/s, 40 MS/s, plane wave at
       -52 degrees (``tx_angle`` -14,870), 2 lines, 3,300 samples,
       ``line_pos0`` 27,648, ``line_pos_step`` -22,528, ``fnum`` 16 and
       ``dir_cos`` 0. The prototype gives a span of 2,033 and accepts, the
       text gives 2,100 and refuses, and the exact span is 2,087 at depth
       2,771.
     - medium
     - Fixed in the specification and the C prototype. The RTL does not
       apply it yet. The prototype tests both orders, and the text says
       that a falling table gives the near distance of the rising one. The
       case gives 2,100 (exact 2,087 at depth 2,771) and is refused with
       code 10. A second review reran the case and found these figures.
     - ``make -C dv/model span``: ``span_falling_table``
   * - S9
     - The engine-lag rule takes a line with a lane inside its aperture as
       counted, but the readiness bound counts only lanes with a nonzero
       window entry, and a legal window table has zero entries (only the
       nonzero run must hold entry 128). The Hann table of the testbench has
       entry 0 at zero, which is the entry of a lane on the aperture edge.
       Reduced size, linear probe of 128 elements of 0.5 mm, plane wave at
       -30 degrees (``tx_angle`` -8,580), 2 lines at 30 MS/s, 16,384
       samples, ``line_pos0`` 4,096, ``line_pos_step`` 20,224, ``fnum`` 16,
       ``dir_cos`` 0, no steering. Line 1 lies over element 95, and from
       depth 1,250 on, where its half-width reaches 64 elements, its only
       lane is element 31 with entry 0, so its bound keeps ``first_bound``
       and grows by a row per depth sample to the end of the event. The
       rule gives a lag of 467 and accepts. The model's exact schedule,
       changed only to wait for such a line as for a line without lanes,
       reaches a lag of 1,354 and overwrites windows from depth 10,706. At 40 MS/s and -20 degrees the
       rule gives 953 (991 of 1,008 rows with the lead) and that schedule
       996, overwriting from depth 15,550. At full size the same layout
       (128 elements of 1 mm, lines over elements 64 and -64, 20 MS/s, plane
       wave at 40 degrees, entry 255 of the window also zero) gives 1,080
       against 1,700 rows, inside the ring. The trigger spacing, which takes
       ``F`` from the same ``g``, is short by the same rows.
     - high
     - Fixed in the product, not in the rule. The readiness bound counts
       every lane inside the aperture, whatever its window entry (Beam
       engine and lanes, Start conditions), so it follows the counted set of
       the rule, whose formulas are unchanged. The register manual no longer
       says that a lane of zero entry does not count, and the model's exact
       schedule waits for every lane inside the aperture. The case now has
       an exact lag of 340 rows against the rule's 467 and overwrites no
       window. The 40 MS/s variant gives 643 against 953 and the full-size
       layout 352 against 1,080. All three are accepted, with the rule at or
       above the exact span and lag. With the former count the model gives
       the exact lags 1,354, 996 and 1,700 of the finding, above the rule,
       and all three cases fail. ``hbf_apod`` gives the engine the inside
       bit of every lane beside its weight, and the engine counts a lane
       when that bit is set (``make unit-apod``, ``make unit-engine``, fifth
       pass, ``make top-zero_entry SIZE=reduced``). A reviewer who had no
       part in the change worked it with the requirements: the bound stayed
       at or above every weighted window end over 3,000 random events at
       both sizes and six window tables (the former count fell below in 27
       events on a table of three runs), the three cases gave the figures
       above, ``make -C dv/model span`` counting every lane inside the
       aperture in the exact schedule failed none of its 1,709 events, with
       exact lags up by at most 8 rows, and the lead on Hann tables grew by
       at most 20 rows. No fault was found.
     - ``make -C dv/model span``: ``lag_zero_entries``,
       ``lag_zero_entries_40``, ``lag_zero_entries_full``
   * - S10
     - The place of an empty directivity range is wrong on a convex probe.
       The test of ``y`` projects ``P - E(m)`` on the chord from ``m`` to
       ``m + 1``, which on an arc gives the side of ``m`` only when the
       sample point is close to the array. Once the point lies well outside
       the circle, a cone that has just passed element ``m`` still gets
       ``y = m`` for part of the gap to ``m + 1``. Convex probe of 38
       elements of 0.5 mm, radius 13 mm, plane wave at 0 degrees, 1 line at
       40 MS/s, 4,096 samples, ``fnum`` 116, ``dir_cos`` 32,764,
       ``line_pos0`` 300 and ``steer0`` 11,058. Element 11 passes the cutoff
       from depth 814 to 894, and from 895 to 905 the range is empty with
       ``y = 11``, although element 12 is the next to pass (from depth
       1,015). The checkpoints 784 and 900 therefore both give ``[11, 10]``,
       the line has no weighted set over that interval, and the weighted
       lanes of element 11 lie outside ``[W0, W1]``, which the bound
       between checkpoints states cannot happen. The gap needs a cutoff
       narrower than about half the angle between elements. A short search
       found no event in which it carries the exact span above the rule.
     - medium
     - Fixed in the specification and the C prototype. The RTL does not
       apply it yet. On a convex probe ``y`` is ``m + 1`` when the signs of
       ``X(m) x P`` and ``X(j) x X(j + 1)`` agree and are not zero, with
       ``j`` as in the linear test, and the text gives the widths of the
       products (Delay-span rule, Stations). Linear and phased probes are
       unchanged. On the case the range at depth 900 is ``[12, 11]``, and
       the cone set of the interval 784 to 900 is elements 10 to 12, which
       holds element 11 at each of its 81 passes. With the chord test the
       same checks fail. No figure of the random or sweep events changed.
     - ``make -C dv/model span``: ``cone_place_convex``

The coverage argument of the readiness bound, phased lines steered 45
degrees at 16,384 samples in all three transmit modes, the flags of a line
disturbed by a fast trigger, and the rounding figure at fs/8 were worked
through with no fault.

Shared line setup
-----------------

The line setup of ``hbf_geom`` was changed to share one iterated CORDIC
stage, two multipliers and two dividers among the steps of every line,
because the line setup runs once per line and its unrolled units were idle
most of the time. The change was given with the requirements to one reviewer
who had no part in it. L1 was already present in the unrolled design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The per-line bound ``250 + 71 (l + R)`` is broken by one cycle at
       lines 16 to 18 of a convex focused event whose lines all cross the
       focus (128 elements, pitch 3,600, radius 480,000, source
       ``(0, 160000)``, 32 lines from ``line_pos0`` 48 x 256 in steps of
       256, 600 samples at 10 MS/s, ``fnum`` 32). The ray stage runs at 45
       cycles a line and lands about three element reads in each 69-cycle
       job, where the bound allows two.
     - high
     - From line 2 on, the ray stage reads the element port only with a
       token that every line read of a seed job sets, so at most one pair
       of its reads falls in a job. The line constants still lead the jobs
       (Preparation). The worst line is now 18 cycles inside its bound, and
       every result is unchanged.
     - ``make unit-geom``
   * - L2
     - The timed convex events are steered outward, and their line 0 does
       not cross the focus, so the slowest line setup was never timed.
     - medium
     - The case of L1 is timed at 1, 8 and 32 lines.
     - ``make unit-geom``
   * - L3
     - The synthesis page describes the unrolled CORDIC as current.
     - low
     - The page gives the figures of the iterated stage.
     - specification

The event constants cycle by cycle, later lines of linear, phased and convex
probes, an event and a line division in the same cycle, a new rotation asked
of the CORDIC while it iterates, resets in the middle of a preparation,
results against the unrolled units over 11 events of every probe kind and
transmit mode, and the timing of the iterated CORDIC stage at 3.0 ns were
worked through with no fault.

Trigger hold-off
----------------

A trigger spaced closer than the engines need was bound as long as every
engine had started the newest event, so the engines fell further behind with
every early trigger until the ring overwrote windows. The sequencer was
changed to skip a trigger when the start delay that the checker's per-entry
figures predict would pass the entry's headroom. A first proposal skipped any
trigger sooner than a fixed interval in rows per entry. It was given with the
requirements to one reviewer who had no part in it, and rows H1 to H6 are its
findings. The register manual's text of the second design (Registers and
event sequencing, Trigger hold-off) was then given to a second reviewer with
the requirements, and rows H7 to H16 are that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Entries of 1,000 rows of spacing triggered every 990 rows. A fixed
       interval binds the first trigger, skips the second and binds the
       third, so every second event is lost and no compound frame of 32
       angles completes.
     - high
     - The predicted start delay accumulates the engine time of the last
       bound event less the interval, floored at zero, and a trigger is
       skipped only when binding it would take the delay past the headroom.
     - ``top-fast_trigger``
   * - H2
     - The preparation term stored for one entry assumed the entry after it.
       After a skip, or across a swap from 1-line to 8-line entries, the
       event bound needed more preparation than was reserved.
     - high
     - Engine time, preparation term and headroom are separate figures, and
       the preparation term is that of the entry being bound.
     - ``top-fast_trigger``
   * - H3
     - Rows misstate engine time across a change of sample rate, so a
       misprogrammed trigger passes at 10 to 40 MS/s and a correct one is
       skipped at 40 to 10 MS/s.
     - high
     - The delay and the figures are in core cycles.
     - ``top-fast_trigger``
   * - H4
     - Rows stop while every frame clock is stopped, so every trigger after a
       long stop looked early and was skipped.
     - medium
     - Core cycles, as H3.
     - ``top-fast_trigger``
   * - H5
     - A trigger before the last window row of event k cut k and, under a
       fixed interval, also skipped event k + 1.
     - medium
     - Event k is cut and flagged as before, and its full engine time stays
       in the prediction (see H10).
     - ``top-fast_trigger``
   * - H6
     - The checker's arithmetic (about 330 multiplies and 28 square roots per
       line and checkpoint) fits the walk time of the largest table only
       with a square root that takes an operand every cycle.
     - note
     - Stated as the checker's budget. The checker is not yet rebuilt to it
       (known issues).
     - ``unit-ctl``
   * - H7
     - The preparation of event k + 1 cannot start before the trigger of
       event k is bound, because its context is allocated only then. After an
       idle gap, a 32-line event at 10 MS/s bound 1,335 cycles after an
       8-line event got its seeds about 1,100 cycles after the start that the
       engine-lag rule assumes, while the predicted delay was zero.
     - high
     - The preparation term starts no earlier than ``L + 18`` cycles after
       the trigger before, where ``L`` is the latency of its ``evt.start``,
       in the hold-off and in the spacing rule and its header helper.
     - ``unit-ctl``, ``top-fast_trigger``
   * - H8
     - A skipped event was charged a whole preparation. Short 8-line events
       at 40 MS/s triggered 1% faster than their preparation allows skipped
       every trigger from about the 100th on, and kept skipping for tens of
       thousands of triggers after the spacing was corrected.
     - high
     - ``hbf_geom`` skips the preparation of a context that is already
       skipped when its preparation would start, and the prediction charges
       a whole preparation only when it can have started before the skip.
       Such a run still loses about every second event (known issues).
     - ``top-fast_trigger``
   * - H9
     - After 2^26 cycles of skips the saturated cycle count stayed below the
       latest start of the newest event, so every later trigger was skipped
       until a core reset.
     - high
     - A skip limits the predicted times to 2^25 and a bind to the figure
       range, so every value stays below the saturated count.
     - specification
   * - H10
     - A trigger that cuts a long event keeps its full engine time, so an
       event of 32 lines at 10 MS/s with 16,384 samples, cut early and
       followed by short events, skips about 1,060 triggers.
     - high
     - Kept, because the prediction must not depend on where the data end
       falls. The cost is stated in the register manual.
     - specification
   * - H11
     - A trigger that found no context left the state unchanged, and the
       release of contexts depends on the DRAM, so the model could not
       predict later outcomes.
     - high
     - Every trigger is tested and updates the state alike, and one that
       finds no context is skipped whatever the outcome.
     - ``unit-ctl``
   * - H12
     - The engine time ``F + 16`` sample periods holds the 16 periods of the
       start allowance twice, so triggers that the engines could follow are
       skipped now and then.
     - medium
     - Kept, as the register manual's own spacing rule, which is
       conservative by up to 16 sample periods. The text says so.
     - specification
   * - H13
     - The text said a run 1% too fast loses one event now and then, where
       two consecutive events are lost.
     - medium
     - The text states the double skip.
     - specification
   * - H14
     - Triggers while every frame clock is stopped, closer than the fallback
       start, had no stated outcome.
     - medium
     - A trigger while the fallback timer is armed restarts it, and the
       earlier trigger is neither counted nor tested.
     - specification
   * - H15
     - A read of the figure registers in the three cycles after a write of
       ``FIGURE_INDEX`` had no stated outcome.
     - low
     - It returns the figures loaded before the write.
     - specification
   * - H16
     - Wording of the skip condition and the register order.
     - low
     - Corrected.
     - specification

The uniform 1% run with a headroom below the engine time, the comparisons at
the headroom and at the latest start, the spacing helper's timeline against
the bind update, rate changes in both directions, a swap from 1-line to
8-line entries in a steady run, a long stop with no triggers, the saturation
of the figures, and the same-cycle meetings with a data end, a swap request
and the backstop were worked through with no fault.

Loss and rejoin timeouts
------------------------

A drop of the frame clocks from 40 to 10 MHz between events made every port
time out against the 40 MS/s event's ``loss_cycles``, and each timeout cleared
the port's fresh state, so no port accepted the next mark and the 10 MS/s
event started by the fallback with no rows. The front end was given a second
timeout, ``rejoin_cycles``, for the mark acceptance of ports that are not
admitted (Front end, Loss and rejoin). That text was given with the
requirements to one reviewer who had no part in it, and rows R1 to R6 are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - The drop to 10 MHz still declares every port lost at the first period
       longer than the 40 MS/s event's ``loss_cycles`` of 20. That sets
       ``STATUS.PORT_LOST``, ends the data of event 0 at the drop and flags
       it invalid while it is allocated, although its rows can be complete.
     - high
     - An admitted port takes the longer timeout once its rows of the newest
       event are in, by the reach of the entry (rows Z1 to Z14).
     - ``top-rate_drop``
   * - R2
     - With a gather window of 24 cycles, or ``loss_cycles`` 17 and the
       default window, the ports of the marked row reach the old timeout in
       the ``evt.start`` cycle, and the loss is charged to event 0. One port
       lost a cycle early leaves event 1 without its 16 channels and with no
       flag.
     - high
     - The stillness count of every port restarts when the port joins a
       marked row, so a loss of a port of that row comes after ``evt.start``
       and flags the new event.
     - ``unit-ingress``
   * - R3
     - A trigger on the first edge at the new rate. Every port was declared
       lost at the drop, so every port discards that mark and the event
       starts by the fallback.
     - high
     - None yet, it follows from R1. Stated in Front end, Loss and rejoin.
     - none
   * - R4
     - A trigger that finds no context consumes its entry without a bind, so
       ``loss_cycles`` stays at the earlier event's value while that entry's
       rate runs.
     - medium
     - A consumed entry sets ``loss_cycles`` as a bind does.
     - ``unit-ctl``
   * - R5
     - A swap that restarts the staging copy while no context waits drops
       ``rejoin_cycles`` to ``loss_cycles`` for the 14 cycles of the copy.
     - low
     - The entry value used last is held while a staging copy runs.
     - ``unit-ctl``
   * - R6
     - After a rise from 10 to 40 MHz a port that stops before the next
       trigger is declared lost only after the 10 MS/s timeout, and the other
       ports' FIFOs can fill meanwhile.
     - low
     - None. The event after it is flagged either way. Listed with R1.
     - none

The event itself after the drop, a rise of the rate with every port running,
a hold-off skip, a port that stops between events or in mid-event, a short
dropout in mid-event with a longer timeout in the next entry, and a core reset
between events were worked through with no fault.

Loss timeout after the rows of an event
---------------------------------------

Timing every admitted port against the newest event's ``loss_cycles`` made
a drop of the frame clocks after the rows of a 40 MS/s event a loss of every
port (R1). The specification was changed to give each entry a fifth figure,
the reach ``Z``, and to time an admitted port against ``rejoin_cycles`` once
it has delivered its entry of row ``B + Z - 1`` of the newest event (Front
end, Loss timeout, and Registers and event sequencing, Hold-off figures and
Data end and loss). That text was given to one reviewer who had no part in
it, and rows Z1 to Z14 are the cases it worked through with its findings. The
reach was then formed from the largest ``max(H_w)`` of the span walk and
``rejoin_cycles`` was the larger ``loss_cycles`` of the newest entry and the
next, under a configuration limit of 8 sample periods of the faster entry.

The cases were worked from the text. For Z1 and Z12 a copy of the C model
formed that reach and the exact end of every weighted window, over the
testbench's linear, convex and phased probes, 36 chosen entries and 1,500
random accepted entries, at full size only. No RTL or top-level test was run,
and no other element table or the reduced size was tried. The review found
that the configuration limit made the customer's rate-drop sequence illegal,
and that without it a port that stops after a rise of the rate costs the
other ports their FIFOs (Z5), that a next entry with a zero ``loss_cycles``
made ``rejoin_cycles`` too short for 10 MS/s (Z13), that the engines wait for
rows past a reach formed from the weighted windows (Z12), and that a consumed
entry kept the old reach (Z9). The reach is now ``F + 4``, ``rejoin_cycles``
is clamped by the change times of both entries with a zero ``loss_cycles``
counted as off, the limit is gone, and a skipped or consumed event has a
reach of 0. Figures of ``Z`` in the findings are those of the reviewed rule.

.. list-table::
   :header-rows: 1
   :widths: 5 29 26 7 19 14

   * - Row
     - Case
     - Finding
     - Severity
     - Fix or reason for none
     - Covered by
   * - Z1
     - Every port running, default probe and tables, entry 0 of 1 line, 120
       samples, 40,000 kHz, ``loss_cycles`` 20, entry 1 of 1 line, 120
       samples, 10,000 kHz, ``loss_cycles`` 200, ``delay_offset`` 64. Trigger
       0 at 40 MHz, the clocks to 10 MHz six periods before trigger 1 and no
       earlier than ``F + 14`` rows after mark 0, back to 40 MHz six periods
       before trigger 2 (entry 0). Three events of 120 samples with no flag
       and ``STATUS.PORT_LOST`` and ``PORT_MISSING`` clear are expected.
     - No fault. Entry 0 has ``Z`` 125 (exact 125), ``F`` 134 and ``E``
       1,250 cycles, entry 1 ``Z`` 130 (exact 129), ``F`` 127 and ``E``
       4,767 cycles. The three events form with no flag, and the stillness
       count stays at about 34 or below. At the least spacing the drop comes
       one or two edges after row ``B + 124``. With a ``delay_offset`` of 64
       in entry 0 (``Z`` 129) the six-period lead comes before the rows are
       in, and every port is lost.
     - none
     - ``Z`` is ``F + 4`` (138 and 131 here), and ``E`` holds ``Z + 12``
       sample periods, so by the manual's rules a lead of six periods at the
       least spacing comes after row ``B + Z - 1``. ``rejoin_cycles`` is 66
       between the two entries (Z5). The review asks for a run at the least
       spacing as well.
     - ``top-rate_drop``, ``unit-ingress``, ``unit-ctl`` (rejoin 66)
   * - Z2
     - A port that misses frame edges at row 100 of an 8-line event of 256
       samples at 40 MS/s, once with a next entry of the same rate and once
       with a next entry of 10 MS/s and ``loss_cycles`` 200. One missed edge
       with ``loss_cycles`` 13 to 16, and two or three with 20. The rows are
       not in, so the port is lost from its first missing sample, the event
       is flagged and the next event runs with the port.
     - The case first gave ``loss_cycles`` 20 for one edge as well. At 40
       MS/s the pointer changes 16 or 17 cycles apart across one missed
       edge, so the stillness count peaks at 17 and the port is never lost.
       Its samples sit one row early to the end of the event with no flag,
       and the next event is realigned and flagged. Two and three edges
       behave as stated.
     - low
     - The case is corrected as above, and Front end, Loss timeout states
       the outcome of a gap shorter than ``loss_cycles``.
     - ``top-dropout_short``, in part
   * - Z3
     - A port whose first missing sample is row ``B + Z - 2``, ``B + Z - 1``
       or ``B + Z``, at 40 MS/s with a batch held for room so that popped
       rows trail the delivered entries. A loss is expected for the first
       two and none for the third, whose gap is timed against
       ``rejoin_cycles``.
     - No fault.
     - none
     - None needed.
     - ``top-reach_edge``, ``unit-ingress``
   * - Z4
     - A drop to 10 MHz whose first long period starts at the frame edge of
       row ``B + Z - 1``, and one that starts an edge earlier, with a skew of
       a quarter period between ports. No loss for the first and a loss of
       every port for the second are expected, port by port, and every
       change of the registered choice must meet a stillness count of at
       most 2.
     - No fault. The registered choice meets a stillness count of at most 2.
     - none
     - None needed.
     - ``unit-ingress`` (rows held back for batch room)
   * - Z5
     - A rise from 10 to 40 MHz after the rows of a 10 MS/s event with
       ``loss_cycles`` 200 and a next entry with 20, then a port that stops
       after the rise, against the FIFO backlog of the other ports.
     - The limit of ``rejoin_cycles`` at 8 sample periods of the faster of
       two consecutive entries made the customer's sequence illegal
       (``rejoin_cycles`` 200 against 66.7). Without it, in events 1 to 2 of
       that sequence with the clocks raised 50 cycles before trigger 2 and
       port 7 stopping at the rise, port 7 is lost only after 200 cycles,
       while the other FIFOs fill after about 133 cycles with mark 2 in
       them. Samples from about row 10 of event 2 are dropped, the gap
       entries take out every port, and event 2 ends after about 10 rows
       instead of running with ports 0 to 6.
     - high
     - ``rejoin_cycles`` is clamped to ``floor((min(W_newest, W_next) - 1) /
       2)``, at most 8 sample periods of the faster entry and at least 66
       cycles, 66 for this pair. The configuration limit is removed.
     - ``top-rate_rise`` (the rise), ``unit-ctl`` (clamp)
   * - Z6
     - A port that stops for good after the rows of a 40 MS/s event, with
       ``rejoin_cycles`` 20 and with 200. Should a loss after the rows are in
       flag the event?
     - The outcomes are as the text gave them. With 20 the port is lost 20
       cycles after its last entry, the complete event is flagged and the
       next event runs without the port. With 200 the other ports are lost
       through the gap bit, as in Z5. The review recommended that such a
       loss set ``STATUS.PORT_LOST`` without flagging the event.
     - note
     - Kept, so that every loss of a port while the newest event is
       allocated flags that event. The clamp of Z5 rules out the case with
       200.
     - planned
   * - Z7
     - A port that misses one edge after its rows are in, with
       ``rejoin_cycles`` 66. It stays admitted, and the next event is
       realigned and flagged invalid with aligned data.
     - No fault. With ``rejoin_cycles`` of 66 or less a slip is at most 7
       entries, the other ports hold the backlog, and they reach their
       marks within a gather window of 16 cycles.
     - none
     - None needed.
     - ``top-reach_edge`` (realigned next event)
   * - Z8
     - A fallback start while every frame clock is stopped, then the clocks
       run and the next trigger comes. ``event_rows`` is 0, no port is
       admitted, and the fallback entry's reach is never used beyond the two
       cycles after the next marked row.
     - No fault.
     - none
     - None needed.
     - planned
   * - Z9
     - A trigger that finds no context, once with the staged copy complete and
       once within the 14 cycles of a staging copy, between entries of 40 and
       10 MS/s, and a trigger while ``CTRL.enable`` is clear.
     - A consumed entry whose copy is incomplete kept the old
       ``loss_cycles`` and reach. With a consumed 10 MS/s entry after a 40
       MS/s event with ``loss_cycles`` 20, every port is lost at the first
       period after the marked row and ``STATUS.PORT_LOST`` is set.
     - medium
     - A trigger that is skipped by the hold-off or the backstop or that
       consumes an entry sets ``reach_rows`` to 0, because its event reads
       no rows, so the rows are in at once.
     - ``unit-ctl`` (consumed and skipped triggers give 0)
   * - Z10
     - A core reset of 1 to 8 cycles between events with the ports running,
       and one in the cycle after ``evt.start`` when ``reach_rows`` would
       change. After it ``reach_rows`` is ``REACH_NONE``, ``event_rows`` 0,
       ``loss_cycles`` is ``TIMING.loss``, no port is admitted before a
       marked row, and the first event after the reset is not bound.
     - No fault, from the text alone.
     - none
     - None needed.
     - ``unit-ctl`` (``REACH_NONE`` after reset)
   * - Z11
     - A swap that takes effect at an allocation between two triggers, and a
       staging copy restarted while no context waits. The reach of the new
       table's entry travels with its figures, and a staging copy changes
       neither ``loss_cycles`` nor ``reach_rows``.
     - No fault, from the text alone.
     - none
     - None needed.
     - planned
   * - Z12
     - ``Z`` against the exact furthest window end of the model and against
       ``F``, over the events of ``make -C dv/model span``,
       ``lag_zero_entries`` and a negative ``delay_offset``. ``Z`` must be at or above the exact figure and at most ``F +
       4`` in every event.
     - The reach of the weighted windows was at or above the exact figure in
       all 1,536 entries (``delay_offset`` down to -2048, the directivity
       cutoff, lines off the array) and at most ``F + 4``, with ``F + 3`` for
       plane waves, and it exceeded the exact figure by up to 204 rows. The
       engines wait for rows beyond it, up to 2,092 rows in the random
       entries. One line of 300 samples, f-number code 16, ``dir_cos``
       32767 at 40 MS/s has ``Z`` 0, a furthest counted window end of 362
       and ``F`` 365. With the clocks at 10 MHz right after the mark, about
       95 rows are in at trigger ``k + 1`` (3,175 cycles), and event ``k +
       1`` starts about 66 periods at 10 MHz after its trigger, where the
       engine rule and the hold-off assume 16. An event ``k + 1`` with less
       than about 50 rows of headroom would then lose windows, although no
       such event was sought.
     - medium
     - ``Z = min(REACH_NONE, F + 4)``. ``F`` already bounds the rows that the
       engines wait for on the schedule of the engine-lag rule, and ``E``
       holds ``Z + 12`` sample periods.
     - ``make -C dv/model check`` (``Z`` at or above the furthest window end)
   * - Z13
     - An entry with ``loss_cycles`` 0 followed by one with 40 at the same
       rate, the two the other way round, and an idle stretch of more than 2^17 rows without
       a trigger.
     - 0 then 40 has no fault, and the saturated ``event_rows`` keeps the
       rows in. With a 40 MS/s entry of ``loss_cycles`` 20 before a 10 MS/s
       entry of 0, ``rejoin_cycles`` is 20. Every port is lost at the first
       long period after event 0's rows and event 0 is flagged, then every
       port that is not admitted reaches ``rejoin_cycles`` before each 10
       MHz edge and discards every mark, so no 10 MS/s event gets rows. The
       ports that are not admitted have the same fault under the rule that
       preceded the reach.
     - high
     - A ``loss_cycles`` of zero counts as larger than every value in
       ``rejoin_cycles``, so the clamp of Z5 decides, 66 for this pair.
     - planned
   * - Z14
     - A port that slipped one sample after its rows were in, so that the
       next trigger's gather window discards entries of the other ports while
       the clocks run at 10 MHz, with the trigger at the least spacing of the
       engine rule. The discards must leave ``event_rows + fill[p]`` at or
       above ``Z``.
     - The argument that the spacing leaves at least 11 entries after row
       ``B + Z - 1`` counted periods at the old rate. A 40 MS/s plane-wave
       entry (``Z`` 1,537, ``F`` 1,534) at the least spacing with the drop
       right after row ``B + Z - 1`` has about 3 entries left before the next
       mark. The outcome still holds, because a port discards only as many
       entries as the slipping port missed.
     - low
     - Front end, Loss timeout states the argument in those terms.
     - planned

The sharing of the synchronized pointer between ``fill[p]`` and the stillness
count, ``fill[p]`` of 0 while the core FIFO half is held in reset together
with the loss of that port in the same cycle, a ``REACH_NONE`` that no entry
within the delay limits reaches, and the core reset, the fallback start and the
staging copy were worked through with no fault.
