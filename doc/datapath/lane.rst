Beam engine and lanes
=====================

A beam engine (``hbf_engine``) forms one line-sample per frame. A frame is
``FRAME_CYCLES`` (8) cycles of which the first ``GROUPS`` are group cycles
(see the core schedule), and in group cycle ``k`` of the frame the
engine's 16 lanes work on channel group ``g = (k + e) mod GROUPS``, where
``e`` is the engine index. Lane ``j`` of group ``g`` handles channel and
element ``i = 16 g + j``. Each lane gets its delay from ``hbf_dly``, its
weight from ``hbf_apod``, reads an 8-sample window from its ring, filters it
in ``hbf_interp`` and multiplies the result by the weight. The 16 products of
each cycle go to ``hbf_sum``, which adds the frame.

The engine decides at each frame boundary whether to start a frame. Once a
frame has started nothing stalls it, so every latency below is fixed.

In this page ``>>`` is an arithmetic shift right (rounding toward minus
infinity), ``floor`` rounds toward minus infinity, ``satW(v)`` clamps ``v`` to
the range of a ``W``-bit two's complement number, and every other operation is
exact integer arithmetic. Row numbers are compared through their wrapped
difference (``row_diff``).

Frames, lines and contexts
--------------------------

Lines and slots
~~~~~~~~~~~~~~~

Line ``l`` of an event is formed by engine ``l mod ENGINES`` in slot
``l div ENGINES``. For an event with ``L = ctx_cfg[c].lines`` lines, engine
``e`` owns the slots ``s = 0 .. S - 1`` with

.. code-block:: text

   S = min(SLOTS, floor((L + ENGINES - 1 - e) / ENGINES))    if L > e
   S = 0                                                     otherwise

Every line runs over depth samples ``n = 0 .. N - 1`` with
``N = max(ctx_cfg[c].samples, 1)``, unless it ends early at the data end.

Frame order
~~~~~~~~~~~

An engine steps depth ``n`` through its slots in increasing order before it
moves to ``n + 1``. A slot whose line has ended is passed over. The engine
never reorders frames: when the next frame in this order cannot start, the
engine waits at the frame boundary.

Context order
~~~~~~~~~~~~~

After reset an engine works on context 0, and it takes the contexts in cyclic
order 0, 1, 2, 3, 0 and so on. The context it works on or waits for is
``eng_ctx``. Context ``c`` becomes runnable for the engine when
``ctx_allocated[c]`` is set, ``ctx_run[c].triggered`` or
``ctx_run[c].skipped`` is set, and the engine has not already finished the
allocation. The engine marks a context finished when it leaves it and clears
the mark while ``ctx_allocated[c]`` is low, so a context must be seen free for
at least one cycle between its release and its next allocation.

Once a context is runnable:

* If ``ctx_run[c].skipped`` is set or ``S = 0``, the engine has no lines in
  the event. It leaves the context in the next cycle without raising
  ``eng_busy``.
* Otherwise ``eng_busy`` is asserted and the frames are started in frame
  order. The engine leaves the context once every one of its lines has ended
  on the issue side. A line has ended on the issue side when its frame at
  ``n = N - 1`` has started or when its data end has been detected.

On leaving a context the engine deasserts ``eng_busy``, moves ``eng_ctx`` to
the next context, and pulses ``release_valid`` on ``hbf_dly_if`` with
``release_buf = c mod 2`` ``GROUPS + DLY_LAT + 2`` cycles later, after the
last command of the context has passed ``hbf_dly``. Frames of the old context
still in the pipeline complete normally, and frames of the next context may
start at the following frame boundary.

Until its release has been sent, a buffer still shows the seeds and setup of
the context that was left. The engine therefore does not enter a context while
a release of the same buffer is pending. This matters when it passes through
a skipped or line-less context and reaches the next context of the first
buffer within ``GROUPS + DLY_LAT + 2`` cycles.

Start conditions
~~~~~~~~~~~~~~~~

The next frame (context ``c``, slot ``s``, depth ``n``) starts at a frame
boundary (``sched.issue_frame_start``) only if all three conditions hold.

#. The ring holds every window the sample can need.
#. A result credit is free.
#. At a seed sample, the seeds are present.

**Readiness.** The window of lane ``i`` covers rows ``B + I - 3`` to
``B + I + 4``, so its end (the first row past it) is ``I + 5`` relative to
the base row ``B = ctx_run[c].base``. A lane counts toward readiness when it
lies inside the aperture (``inside`` of `Window index`_), whatever its window
entry and whether or not it passes the directivity cutoff. The engine keeps, per slot, a reference end
``R_end`` with its depth ``R_n``, and the depth ``A_n`` of the newest frame of
the line whose delays and weights are complete. When a line starts,
``R_end = setup.first_bound`` and ``R_n = A_n = 0``. When the delays and
weights of a frame of the line are complete, ``A_n`` becomes its depth, and if
at least one lane of the frame counts, ``R_end`` becomes the largest ``I + 5``
of those lanes and ``R_n`` the depth. The bound for depth ``n`` is

.. code-block:: text

   bound = setup.first_bound                                            if n = 0
   bound = R_end + (n - R_n) + (n - A_n) + 1 + setup.entry_step + jump  if n > 0
   jump  = setup.focal_jump   if R_n < setup.focal_sample <= n, else 0

The sample is ready when ``row_diff(ring.committed_row, B + bound) >= 0``, or
when ``ctx_run[c].end_valid`` is set and
``row_diff(ring.committed_row, ctx_run[c].end_row) >= 0``. The end row is
set at the next trigger, which can come up to a batch before the rows in
front of it are committed, so a known data end alone does not make a window
ready. Once those rows are in, every window either lies in written rows or
reaches the end row and is blocked as the data end.

The bound is at least the window end of every lane with ``w != 0`` at depth
``n``, provided that the element table follows the probe kind and the
f-number is at least 0.5. The counted lanes of a frame are the elements of the
aperture that lie on the array, so they always form one run. The argument has
two parts.

* The distance from a point to the elements of a line or of a circle falls
  and then rises along the array, so over a run of elements the largest delay
  is that of one of its ends. Every lane between the outermost counted lanes
  of the reference frame therefore ends its window at most at
  ``R_end + (n - R_n) + 1``. The term ``n - R_n`` allows the delay to grow by
  one sample per depth step, and the extra row covers the rounding of the
  delay to 1/128 sample, which can move the integer part by two samples in
  one step.
* Any other lane enters the counted part of the aperture through one of its
  edges. An edge moves by at most ``ap_half_step + |ap_center_step|``
  elements per depth step, which is at most ``1 / (4 F) + |dx| / 2`` samples
  of delay and so at most one for ``F >= 0.5``. A lane that enters therefore
  lies at most one element and ``n - A_n`` rows of delay beyond the run, and
  ``entry_step`` is at least the delay across one pitch plus one row.

Lanes outside the directivity cutoff count because the cutoff can sweep
several elements in one depth step near a convex array. A convex probe of
128 elements (pitch 2,400, radius 480,000) with a plane wave at 0 degrees,
40 MS/s, ``line_pos0`` 16,256, steer 2,564, f-number code 16 and ``dir_cos``
0 needs a window end of 268 at depth 39, where a bound taken over the
weighted lanes alone gives 265 with a reference three frames old. The price
is a bound that can lead the largest weighted window end by the delay spread
of the lanes inside the aperture that the directivity cutoff removes. The
delay-span rule of the configuration checker counts only weighted lanes, so
the ring must hold that lead on top of the delay span, and the engine-lag
rule of the checker counts it (Registers and event sequencing, Engine-lag
rule). A line without a counted lane keeps its reference, so its bound grows
by one row per depth sample once ``A_n`` advances, and the engine-lag rule
follows that bound as well.

Lanes with a zero window entry count for the same reason. A window table may
hold zero entries outside the run that holds entry 128 (entry 0 of a Hann
window lies on the aperture edge), and a line whose aperture holds only such
lanes would otherwise keep an old reference while its aperture moves on, so
its bound would run ahead of the rows and hold the engine back for the rest
of the event.

``first_bound``, ``entry_step``, ``focal_sample`` and ``focal_jump`` come from
the slot's line setup (``line_setup_t``) in ``hbf_dly_if.setup[c mod 2][s]``,
in rows and depth samples.

``first_bound`` must be at least the largest ``I + 5`` at ``n = 0`` of the
lanes near the aperture centre, with the centre clamped to the elements that
have a channel, as the "Line setup" section of the delay computation page
defines it.

**Credits.** The engine has ``SUM_CREDITS`` credits after reset, takes one at
every frame start and gets one back for every cycle with ``prod.credit``
asserted and for every frame it drops at a data end.

A credit is held from the frame start until it comes back from ``hbf_sum``,
``PROD_LAT + GROUPS + 7`` cycles later at the earliest (48 at full size, 41
at the reduced size), and it can be used from the next frame boundary on. An
engine with one slot at 40 MS/s must start a frame at nearly every boundary,
so ``SUM_CREDITS`` must be at least
``ceil((PROD_LAT + GROUPS + 8) / FRAME_CYCLES)``, which is 7 at full size and
6 at the reduced size. With fewer credits the engine falls behind the ring by
about half a row per row at 40 MS/s, and the lag carries over into the next
event until windows are overwritten.

**Seeds.** At ``n = 256 b`` the frame starts only if
``seed_valid[c mod 2][s]`` is set and ``seed_block[c mod 2][s] = b``. At
``n = 0`` the engine also needs ``setup_valid[c mod 2][s]``.

The engine registers ``sched`` where it enters and decides a frame start one
cycle after ``sched.issue_frame_start``. The conditions are evaluated from
registered copies that may be up to four cycles old, and after every frame
start, context change or data end the engine lets four cycles pass before it
starts again. Each condition only
becomes easier to meet with time, so the delay can cost a frame but never
starts one early.

Lane pipeline
~~~~~~~~~~~~~

In every group cycle of a started frame the engine issues one command on
``hbf_dly_if``: ``cmd_ctx = c``, ``cmd_slot = s``, ``cmd_depth = n`` and
``cmd_group = g``. The issue cycle is the cycle in which ``sched.issue_k``
equals ``k``. The command leaves the sequencer's registers ``ISSUE_LAT``
(2) cycles after it, so that the command bus that fans out to ``hbf_dly``,
``hbf_apod`` and the lane pipeline is driven by flip-flops. The cycles below
are counted from the issue cycle of the same group.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``ISSUE_LAT`` (2)
     - command to ``hbf_dly`` and ``hbf_apod``
   * - ``ISSUE_LAT + DLY_LAT`` (15)
     - delay ``I``, fraction ``f`` and ``out_dir_ok`` from ``hbf_dly``
   * - ``ISSUE_LAT + max(DLY_LAT, 13) + 1`` (16)
     - weight ``w`` complete
   * - ``RING_REQ_LAT`` (20)
     - window request for every lane with ``w != 0``
   * - ``RING_REQ_LAT + RING_RSP_LAT`` (24)
     - window data and status
   * - 30
     - interpolator output
   * - 31
     - weighted product
   * - ``PROD_LAT`` (33)
     - product on ``hbf_prod_if``

``PROD_LAT`` is ``RING_REQ_LAT + RING_RSP_LAT + max(GROUPS + 1, 8)``, so the
first product of a frame leaves 33 cycles after the issue cycle of the frame's
first group at full size and 32 cycles after it at the reduced size. The
frame's statuses are all known by then, which lets the engine turn the frame
into a tag-only frame before its first product leaves. ``hbf_apod`` forms the
weight 13 cycles after the command, and the weight then waits for
``out_dir_ok``. The request point therefore needs
``ISSUE_LAT + max(DLY_LAT, 13) <= RING_REQ_LAT - 2``.

Ring requests
-------------

At cycle ``RING_REQ_LAT`` the engine asserts ``req_valid`` and, for each lane
with ``w != 0``, ``req_enable`` with

.. code-block:: text

   req_row = B + I - 3        (modulo 2^ROW_W)

``req_limit_valid`` is ``ctx_run[c].end_valid`` and ``req_limit`` is
``ctx_run[c].end_row``, both sampled one cycle before the request. A lane with
``w = 0`` issues no request and reports no status.

Data end
--------

The store blocks a window that contains the end row or any row after it,
that is one with ``row_diff(B + I + 4, end_row) >= 0``, and returns
``RING_DATA_END`` for it. The store blocks a window this way only when the
request carries the limit, and ``hbf_ctl`` must set ``end_valid`` no later
than the ring write cycle that commits the end row. With that, whether a
window reaches the data end depends only on its delay and the end row.

A line ends at the first depth ``n`` at which any lane with ``w != 0``, in any
group of the frame, gets ``RING_DATA_END``. That frame becomes a tag-only
frame: it keeps its ``GROUPS`` valid cycles but carries zero products, with
``tag_only = 1``, ``line_end = 1``, ``depth = n`` (the number of valid samples
of the line) and ``ended_early`` and ``invalid`` set. The frames of the same
line that had already started after it are dropped. They leave no cycle on
``hbf_prod_if``, and their credits return to the engine in the cycle their
first product would have left. No further frame of the line is started.

A model can therefore predict the end of every line from the delays, the
weights and the end row alone. If the data end first falls in the last frame
(``n = N - 1``), the line ends there with the same tag-only frame.

Output frames
-------------

Every started frame that is not dropped leaves as ``GROUPS`` consecutive
cycles with ``prod.valid``, ``first`` on the first and ``last`` on the last.
Cycle ``k`` carries the products of group ``(k + e) mod GROUPS``, lane ``j``
in ``prod.lane[j]``. The tags hold for the whole frame.

.. list-table::
   :header-rows: 1

   * - Tag
     - Value
   * - ``ctx``, ``slot``, ``depth``
     - ``c``, ``s`` and ``n`` of the frame
   * - ``line_end``
     - 1 for the frame at ``n = N - 1`` and for a tag-only frame
   * - ``tag_only``
     - 1 when the frame met the data end
   * - ``flags``
     - flags of this frame alone, see below

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - ``overrun``
     - a lane with ``w != 0`` got ``RING_OVERWRITTEN``
   * - ``unwritten``
     - a lane with ``w != 0`` got ``RING_UNWRITTEN``
   * - ``ended_early``, ``invalid``
     - the frame met the data end
   * - ``read_error``
     - never set by the engine

Flags of every group of the frame are combined. The engine does not add
``ctx_run[c].invalid``, which ``hbf_sum`` adds at the line end.

Aperture and weight
-------------------

``hbf_apod`` computes the weight of every lane from the line setup of the
slot, the depth and the probe's element count. Its arithmetic is the same
for every group of a frame, so the aperture is fixed per line and depth.

Setup fields
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Format
     - Meaning
   * - ``ap_center0``
     - signed, 16 fraction bits
     - aperture centre at ``n = 0``, in elements
   * - ``ap_center_step``
     - signed, 24 fraction bits
     - centre movement per depth sample, in elements
   * - ``ap_half_step``
     - unsigned, 24 fraction bits
     - half-width growth per depth sample, in elements

The element count ``E`` is bits 7:0 of ``TBL_PROBE`` word ``probe * 4 + 1`` for
``probe = ctx_cfg[c].probe``, with values above 128 taken as 128. The element
counts reset to zero.

Centre and half-width
~~~~~~~~~~~~~~~~~~~~~

All positions are in units of ``2^-24`` element.

.. code-block:: text

   C    = ap_center0 * 2^8 + n * ap_center_step
   Hraw = n * ap_half_step
   H    = max(2^23, min(Hraw, E * 2^23))

The half-width is therefore at least half an element and never more than half
the array, so the aperture is never wider than the probe.

Reciprocal
~~~~~~~~~~

The reciprocal of the half-width is formed from its normalized mantissa with
a seed table and one Newton-Raphson step.

.. code-block:: text

   k  = floor(log2(H))                 23 <= k <= 30
   sh = k - 15
   X  = H >> sh                        2^15 <= X < 2^16
   j  = (X >> 9) mod 64
   Y0 = floor(2^23 / (129 + 2 j))      seed, 32896 .. 65027
   T  = (X * Y0) >> 15
   U  = 2^17 - T
   Rc = (Y0 * U) >> 16                 32768 .. 65532

``Rc`` approximates ``2^31 / X`` within a relative error of ``7.3e-5`` and
always fits 16 bits. The seed table is a constant of the RTL.

Window index
~~~~~~~~~~~~

For lane element ``i``:

.. code-block:: text

   D      = i * 2^24 - C
   inside = (i < E) and (-H <= D <= H)
   Dn     = D >> sh
   idx    = min(255, max(0, ((Dn * Rc) >> 24) + 128))

``idx`` maps the aperture from ``-H`` to ``+H`` onto the 256 window entries,
with the element at the centre on entry 128. It is used only when ``inside``
is true, and then ``Dn`` lies between ``-2^16 - 1`` and ``2^16``.

Weight
~~~~~~

.. code-block:: text

   w = W[idx]     if inside and out_dir_ok
   w = 0          otherwise

``W`` is the window table (``TBL_WINDOW``, 256 entries of bits 15:0,
unsigned, 1.0 is 0x8000). Each lane holds its own copy in a 256 x 16
single-port RAM, so a weight read that meets a table write in the same cycle
returns stale data. Tables must therefore be written while no context is
allocated. The window RAMs are not reset.

A lane whose table entry is zero counts as a lane with ``w = 0`` everywhere in
this page.

Interpolator
------------

``hbf_interp`` filters the window of each lane with an 8-tap filter for the
lane's delay fraction ``f``, the 7 bits below the sample index, in 1/128
sample. The upper 4 bits are the phase ``p`` and the lower 3 bits the
sub-phase ``s``.

.. code-block:: text

   p    = f >> 3                                   0 .. 15
   s    = f mod 8                                  0 .. 7
   x[t] = sample at row B + I - 3 + t              t = 0 .. 7, 14-bit signed
   c[t] = (8 - s) * h[p][t] + s * h[p + 1][t]      19-bit signed, exact
   S    = sum over t = 0 .. 7 of c[t] * x[t]       36-bit signed, exact
   y    = sat16((S + 2^15) >> 16)

The interpolator holds two coefficient tables (sets 0 and 1), and every
frame is filtered with the table named by ``ctx_cfg[c].interp_set`` of the
frame's own context ``c``. Nothing else selects the table, so the output of a
frame follows from that field and the table contents alone. A table ``h`` has
17 rows of 8 taps. Row ``r`` is meant to delay the window by ``r / 16``
sample, so that row 16, the delay of exactly one sample, gives phase 15 its
upper neighbour inside the same window. ``h[r][t]`` of set ``k`` is
``TBL_INTERP`` word ``k * 256 + r * 8 + t``, bits 15:0, signed Q1.14. Tap 0
multiplies sample ``I - 3``, and all lanes of an engine share the tables.

The coefficients of the two rows are blended before the filter, so the
applied delay moves in steps of 1/128 sample while the table keeps 16
phases. The blend and the sum are exact, and the only rounding is the final
one, half up, with saturation to 16 bits. With ``s = 0`` the result is that of
row ``p`` alone, ``sat16((sum of h[p][t] * x[t] + 2^12) >> 13)``. A filter of
unit gain (one coefficient of 16384) gives twice the sample scale.

The interpolator takes 6 cycles from window data to output, one more than
the filter alone, for the blend. At full size this costs no latency, because
the products wait for the statuses of the last group of the frame in any case
(``PROD_LAT`` stays 33). Each lane carries two more coefficient sets and one
more window than the filter alone between pipeline stages, about 7,000
flip-flops per engine. Each set is held in its own array of reset flip-flops
(17 x 8 x 16 bits, 2,176 bits per engine). The set is selected once for the
engine, ahead of the row selection, so each lane selects rows ``p`` and
``p + 1`` from one table only. The set bit is read from
``ctx_cfg`` of the command's context and travels with the line-sample down
the engine pipeline to the interpolator, in ``RING_REQ_LAT + RING_RSP_LAT``
flip-flops (24 at full size).

In both sets rows 0 to 15 reset to zero, and row 16 resets to the one-sample
delay, 16384 in tap 4 and zero in the other taps. Rows 0 to 15 of a set must
be loaded before a context that selects the set is allocated, and row 16 only
when a table needs another one-sample row. The rule for writes while events
run is given with the table windows in the register description.

Default tables
~~~~~~~~~~~~~~

The default tables are written by ``scripts/design_interp.py`` to
``dv/tests/cases/interp_coefs.txt``, one value per line (272 values), set 0
and then set 1, each in the order ``r * 8 + t``. In both sets rows 0 and 16
are the impulses for the delays of 3 and 4 samples. Rows 1 to 15 are fitted
jointly, by weighted least squares, to the 128 filters that the blend forms
from them, each against the delay ``3 + f / 128`` of its own fraction, and
their coefficients are then rounded to Q1.14. A row fitted alone to the delay
``3 + r / 16`` leaves the blend error of the fractions between rows, which is
the larger part of the set 0 error at fs/8 (-73.0 dB mean against -78.6 dB
with the joint fit).

Software is expected to select set 0 for an event whose centre frequency is
at most 3 fs/16 and set 1 above 3 fs/16. This is a convention only, because
an event carries no centre frequency that the block could use. Set 0 is
designed for centres from fs/32 to fs/8 and set 1 for centres from
25 fs/128 to fs/4. Set 0 still meets the fs/4 target with 13 dB to spare at
3 fs/16, and a set 1 designed from 17 fs/128 up, for a changeover at fs/8,
would lose 0.7 dB at fs/4.

The weighting is the power spectrum of the test pulse, summed over the
centre frequencies of the set's band in steps of fs/128. The test pulse is a
Gaussian-modulated cosine with a fractional bandwidth of 60% at -6 dB, which
is typical of the conventional probes the scanner drives. The weight of each
centre frequency is adjusted by the script until the smallest margin of the
interpolation error to the interpolator's share of the output-accuracy
targets is maximised. The share is what the largest error of the
1/128-sample delay step in the cases of ``top-accuracy`` (51.9 dB below the
output at fs/8 and 45.4 dB at fs/4) leaves of each target, which is 54.5 dB
up to fs/8 and 41.5 dB above. Because the share is constant within each
design band, it sets the reported margin but not the tables.

The error figure is the energy of the difference between the test pulse
filtered by the blended, quantized filter and the same pulse ideally delayed,
relative to the pulse energy, averaged over the 128 delay fractions (mean) or
taken at the worst fraction. The script prints it for both sets at every
centre from fs/32 to fs/4 in steps of fs/128, and fails when the set that
software selects for a centre misses the target there. The design points are
below.

.. list-table::
   :header-rows: 1

   * - Centre
     - Set 0 mean
     - Set 0 worst
     - Set 1 mean
     - Set 1 worst
     - Target
   * - fs/32
     - -79.8 dB
     - -75.5 dB
     - -19.1 dB
     - -16.1 dB
     - -50 dB
   * - fs/16
     - -85.6 dB
     - -79.9 dB
     - -21.7 dB
     - -18.7 dB
     - -50 dB
   * - 3 fs/32
     - -82.9 dB
     - -75.3 dB
     - -26.0 dB
     - -23.0 dB
     - -50 dB
   * - fs/8
     - -78.6 dB
     - -71.3 dB
     - -31.8 dB
     - -28.8 dB
     - -50 dB
   * - 17 fs/128
     - -77.4 dB
     - -70.2 dB
     - -33.4 dB
     - -30.4 dB
     - -40 dB
   * - 5 fs/32
     - -69.1 dB
     - -65.7 dB
     - -38.1 dB
     - -35.1 dB
     - -40 dB
   * - 3 fs/16
     - -53.0 dB
     - -49.7 dB
     - -43.6 dB
     - -40.5 dB
     - -40 dB
   * - 25 fs/128
     - -49.6 dB
     - -46.4 dB
     - -44.7 dB
     - -41.7 dB
     - -40 dB
   * - 7 fs/32
     - -40.8 dB
     - -37.7 dB
     - -47.5 dB
     - -44.4 dB
     - -40 dB
   * - fs/4
     - -31.5 dB
     - -28.6 dB
     - -44.5 dB
     - -41.5 dB
     - -40 dB

Only the set that software selects for a centre counts against the target.
Set 1 has at least 3.0 dB of margin to the interpolator's share everywhere
in its band, with the least at fs/4.

Accuracy limit at fs/4
~~~~~~~~~~~~~~~~~~~~~~

The fs/4 figure of set 1 is what a least-squares 8-tap table reaches for the
test pulse. A table fitted to the fs/4 pulse alone gets the same -44.5 dB
mean and -41.5 dB at the worst fraction, while a single table for the whole
band from fs/32 to fs/4 gets only -54.8 dB at fs/8 and -41.3 dB at fs/4. Of
the -44.5 dB, the error common to all fractions is -45.4 dB. It acts as one
filter on the beamformed line, so it keeps its ratio to the output. The
rest, -51.6 dB, changes with the fraction and therefore from channel to
channel. The rounding of the coefficients to Q1.14 contributes -88 dB. With a
pulse of 70% bandwidth the fs/4 figure of set 1 drops to -38.9 dB.

In speckle the echoes of the channels partly cancel in the sum, but their
interpolation errors do not cancel in the same way. In the first 256 samples
of the convex focused speckle case of ``top-accuracy`` at 10 MS/s (f-number
1.5, Hann window) the weighted sum of the channel powers is 3.2 dB above the
output power, and the interpolator part is 40.4 dB below the output against
44.3 dB per channel. With the 1/128-sample delay step at 46.4 dB that band
reaches 39.2 dB and misses the 40 dB target. Because set 1 already has the
per-channel error of a table fitted to the fs/4 pulse alone, a least-squares
table cannot close the gap.

Delay step at fs/8
~~~~~~~~~~~~~~~~~~

At fs/8 the 1/128-sample delay step sets the output error. Rounding the
double-precision delays to the nearest 1/128 sample, with no other error,
puts the error of one channel 55.0 dB below its echo. In speckle the echoes
of the channels partly cancel in the sum while their rounding errors do not,
as at fs/4. In samples 1,536 to 1,791 of the linear plane speckle case of
``top-accuracy +long`` at 40 MS/s the weighted sum of the channel powers is
5.4 dB above the output power, so the rounding alone gives 49.6 dB and
misses the 50 dB target.

The applied delays of that band differ from the double-precision delays by
a mean of 0.00002 sample and an rms of 0.00233 sample, against 0.00226
sample for the rounding alone. Their weighted mean over the channels of an
output sample has an rms of 0.00065 sample (0.00035 sample for the rounding
alone). The error that the tracker and the plane-wave transmit term add to
the rounding is therefore small and costs 0.2 dB, and the delay-step part of
the band is 49.4 dB. A step of 1/256 sample would lower the rounding part by
6 dB. ``make -C dv/model accuracy-long`` prints these figures for every band
that misses its target.

Weighting and product
---------------------

.. code-block:: text

   P = y * w      if w != 0 and the window status is RING_OK
   P = 0          otherwise

``y`` is signed and ``w`` unsigned, and every product fits 32 bits, so ``P``
is exact. A tag-only frame carries ``P = 0`` in every lane.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``sched`` (``hbf_sched_if.engine``)
     - in
     - frame boundaries and the group of each group cycle
   * - ``ctl`` (``hbf_ctl_if.engine``)
     - in
     - contexts, run state and table writes
   * - ``seed`` (``hbf_seed_if.engine``)
     - in
     - seeds and line setup, taken by ``hbf_dly``
   * - ``ring`` (``hbf_ring_if.requester``)
     - out, in
     - window requests, responses and ``committed_row``
   * - ``prod`` (``hbf_prod_if.engine``)
     - out, in
     - frames to ``hbf_sum``, credits back
   * - ``eng_ctx``, ``eng_busy``
     - out
     - context progress
   * - ``loaded_block``
     - out
     - seed block loaded per slot, from ``hbf_dly``

Verification
------------

Each unit has its own testbench with a reference written from this page.
Every test is self-checking and runs with a fixed seed (``+seed=N``).

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``make unit-interp``
     - every lane output and ``out_valid`` against a reference filter, for
       the reset tables, random tables, tables that saturate the output,
       tables near unit gain and smooth tables, with extreme samples, every
       lane at every one of the 128 fractions of either set, a set loaded
       while the other set is in use and then selected (both ways), words in
       the gaps and past the two sets and other tables' words ignored, and a
       reset in mid-run
   * - ``make unit-apod``
     - every weight and every lane's ``inside`` against the reference
       aperture, reciprocal and window index, over random centres, steps,
       depths, element counts (0 to 255) and window tables with zero entries
   * - ``make unit-engine``
     - frame order, tags, flags and every lane product of five events
       (f-number 4 apertures with a data end just past their windows, a data
       end that cuts two lines, a focal jump, a skipped event, an event without
       lines for the engine and a reused context), with rows arriving more
       slowly than the engine can use them so that readiness decides most
       starts, data ends known seven rows before the rows in front of them
       are committed (the engine meets the end of event 1 at the front edge
       of the ring), windows reported overwritten, late credits, credit
       stalls and a reset in mid-event, and that ``SUM_CREDITS`` covers the measured
       credit loop at one frame per boundary. A third pass gives the skipped
       event its setups and lets event 4 find its rows written, so the engine
       reaches event 4 in buffer 0 while the release of that buffer is still
       pending. A fourth pass runs five events of the convex line of the
       readiness section on delays from the delay reference and checks the
       bound of every frame against the largest window end of its weighted
       lanes. A fifth pass runs a line whose aperture centre lies 63.5
       elements beyond element 0, so that from depth 65 its only lane is
       element 0 with a zero window entry, with rows arriving every 80
       cycles. Every frame that starts at least 64 cycles after the one
       before it finds ``A_n = n - 1``. When a lane lies inside the aperture
       at ``n - 1``, it also finds ``R_n = n - 1`` and must have a bound of
       exactly the largest ``I + 5`` over those lanes plus
       ``3 + entry_step``. While no lane has yet been inside the aperture,
       ``R_end`` is still ``first_bound`` with ``R_n = 0``, and the bound
       must be exactly ``first_bound + n + 2 + entry_step``

The engine testbench replaces ``hbf_dly`` with a behavioural stand-in whose
delays, with every phase and sub-phase, follow a simple rule known to the
reference, or in the fourth pass come from the delay reference of
``unit-dly``, and it drives the ring responses and the context state itself. A
window that is read before it is written fails the test through its
``unwritten`` flag. Before the reset events 1 and 4 select set 1. After the
reset only event 4 does, set 1 is loaded while the set-0 events run, and
event 4 follows set-0 event 3 directly. The testbench selects
the engine index with ``+define+HBF_TB_ENGINE=e`` (1 by default).
