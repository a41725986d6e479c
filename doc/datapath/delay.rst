Delay computation
=================

The applied delay of every lane is computed on the fly from the event's
geometry. ``hbf_geom`` turns the event parameters and the element tables into
a few constants per line and into seeds, one per element, line and block of
256 depth samples. Each engine's ``hbf_dly`` keeps one tracker state per lane,
slot and group. At a seed sample the state is loaded from the seeds, and at
every other depth sample it is advanced by adds and shifts only. The tracker
delivers the receive distance, and the slot's transmit tracker the transmit
distance. Their sum is rounded once to 1/128 sample, half to even.

Every value below is an integer. ``>>`` is an arithmetic shift right
(rounding toward minus infinity), ``floor`` and ``ceil`` round a rational
toward minus and plus infinity, ``isqrt(x)`` is the largest integer whose
square does not exceed ``x``, and every other operation is exact. A model that
uses 64-bit integers, and 128-bit integers where a product exceeds 63 bits,
reproduces every bit.

Units
-----

One unit ``u`` is ``c / (16 fs)``, so that a one-way distance in ``u`` equals
a travel time in 1/16 sample. Coordinates are held in 2^-10 u and distances
in 2^-5 u, four times finer than the applied delay step of 2^-3 u
(1/128 sample). Depth sample ``n`` of a line lies ``8 n`` units from the line
origin, half a sample of round trip per depth sample.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Width
   * - table position (``pos_t``)
     - 1/8 um, signed
     - 24
   * - scaled position, line origin, sample point
     - 2^-10 u, signed
     - 32
   * - direction and transmit angle (sine, cosine)
     - 2^-24, signed
     - 26
   * - angle inside the CORDIC
     - 2^-29 rad, signed
     - 32
   * - squared distance ``D2``, first difference ``g``, second difference
     - 2^-20 u^2
     - 58, 46, 32
   * - residual ``r`` of the tracker
     - 2^-20 u^2, signed
     - 37
   * - tracked distance ``q``
     - 2^-5 u, unsigned
     - 25 (``DIST_W``)
   * - projection on the element normal, its step
     - 2^-14 u, signed
     - 36, 24
   * - transmit base, plane-wave transmit distance and step
     - 2^-22 u, signed
     - 44, 46
   * - applied delay ``D``
     - 2^-3 u (1/128 sample), signed
     - 27

Event constants
---------------

``hbf_geom`` keeps its own copy of the probe and element tables, written from
the table broadcast. It fixes the parameters of context ``c`` when it pulses
``prep_start``: the probe entry is copied then, and ``ctx_cfg[c]`` does not
change until the context is released. Element positions and normals are read
from the table copy whenever seeds are formed, so the element table of a probe
must not be rewritten while an event that uses the probe is in flight.

The scale factor, in 2^-34 u per 1/8 um, is

.. code-block:: text

   scale = floor(fs_khz * 2^32 / (125 * sound_mps))

It is formed by a restoring division that produces two quotient bits per
cycle. A position
``v`` from a table or from the event parameters is scaled to 2^-10 u by

.. code-block:: text

   X(v) = (v * scale + 2^23) >> 24

The element tables hold, per probe ``p`` and element ``e``, the position
``x``, ``z`` (``pos_t`` in bits 23:0 of ``tbl_data``) and the normal ``nx``,
``nz`` (signed Q1.15 in bits 15:0). For element ``e`` of the event's probe

.. code-block:: text

   Ex(e) = X(x(e))        Ez(e) = X(z(e))

Every channel ``e = 0 .. 127`` is seeded, including channels at or beyond the
probe's element count, from whatever the table holds there.

The probe table holds the kind (bits 1:0), the element count ``N_el`` (bits
7:0), the pitch (bits 23:0, 1/8 um) and the convex radius (bits 23:0, 1/8 um).
A convex probe has its center of curvature at ``x = 0``, ``z = -radius``, and
its elements lie on that circle on the side of positive ``z``.

Sine and cosine
---------------

Sine and cosine come from a 28-iteration CORDIC. The rotation of an angle
``theta`` (2^-29 rad) works as follows.

.. code-block:: text

   flip = 0
   if theta >  843314857: theta = theta - 1686629713, flip = 1
   if theta < -843314857: theta = theta + 1686629713, flip = 1
   x = 652032874, y = 0, z = theta
   for i = 0 .. 27:
       if z >= 0: x, y, z = x - (y >> i), y + (x >> i), z - a[i]
       else:      x, y, z = x + (y >> i), y - (x >> i), z + a[i]
   if flip: x, y = -x, -y
   ROT(theta) = ((y + 32) >> 6, (x + 32) >> 6)       (sine, cosine in 2^-24)

The vectoring of a vector ``(X, Y)`` with ``X > 0`` returns its angle from the
``X`` axis toward ``Y`` in 2^-29 rad.

.. code-block:: text

   z = 0
   for i = 0 .. 27:
       if Y >= 0: X, Y, z = X + (Y >> i), Y - (X >> i), z + a[i]
       else:      X, Y, z = X - (Y >> i), Y + (X >> i), z - a[i]
   VEC(X, Y) = z

The intermediate values need 32 bits in the rotation and 52 bits in the
vectoring. The constants are ``a[i] = round(2^29 atan(2^-i))``.

.. list-table::
   :header-rows: 1

   * - i
     - a[i]
     - i
     - a[i]
   * - 0
     - 421657428
     - 14
     - 32768
   * - 1
     - 248918915
     - 15
     - 16384
   * - 2
     - 131521918
     - 16
     - 8192
   * - 3
     - 66762579
     - 17
     - 4096
   * - 4
     - 33510843
     - 18
     - 2048
   * - 5
     - 16771758
     - 19
     - 1024
   * - 6
     - 8387925
     - 20
     - 512
   * - 7
     - 4194219
     - 21
     - 256
   * - 8
     - 2097141
     - 22
     - 128
   * - 9
     - 1048575
     - 23
     - 64
   * - 10
     - 524288
     - 24
     - 32
   * - 11
     - 262144
     - 25
     - 16
   * - 12
     - 131072
     - 26
     - 8
   * - 13
     - 65536
     - 27
     - 4

Lines
-----

Line ``l`` of the event (``0 <= l < lines``) has the position and steering

.. code-block:: text

   pos   = line_pos0 + l * line_pos_step          Q8.8 element index
   steer = steer0 + l * steer_step                2^-14 rad

For a phased probe ``pos = line_pos0`` for every line. The origin is
interpolated between the scaled positions of two neighbouring elements.

.. code-block:: text

   i  = min(max(pos >> 8, 0), N_el - 2)
   f  = pos - 256 * i
   Ox = Ex(i) + ((f * (Ex(i+1) - Ex(i)) + 128) >> 8)
   Oz = Ez(i) + ((f * (Ez(i+1) - Ez(i)) + 128) >> 8)

``f`` can leave 0..255 when ``pos`` lies beyond the end elements, and the
origin is then extrapolated. The line angle ``theta`` is measured from the
``z`` axis toward ``+x``.

.. list-table::
   :header-rows: 1

   * - Probe
     - theta (2^-29 rad)
   * - linear, phased
     - ``steer * 2^15``
   * - convex
     - ``VEC((Oz - Cz) * 2^16, Ox * 2^16) + steer * 2^15`` with
       ``Cz = X(-radius)``

The direction is ``(dx, dz) = ROT(theta)``. From it the line keeps

.. code-block:: text

   N2    = dx^2 + dz^2
   S2    = (N2 + 2^21) >> 22
   diff2 = 2 * S2                                   2^-20 u^2

The sample point of depth ``n`` is

.. code-block:: text

   Px(n) = Ox + ((n * dx + 2^10) >> 11)
   Pz(n) = Oz + ((n * dz + 2^10) >> 11)

Transmit
--------

The transmit origin is ``(Tx, 0)`` with ``Tx = X(tx_origin_x)``. The focused
and diverging modes use the virtual source ``Sx = X(tx_source_x)``,
``Sz = X(tx_source_z)``, which lies in front of the array (``Sz > 0``) when
focused and behind it when diverging. The transmit distance of depth ``n`` is

.. list-table::
   :header-rows: 1

   * - Mode
     - Transmit distance ``T(n)``, 2^-22 u
   * - focused, ``n < focal_sample``
     - ``base - q_tx(n) * 2^17``
   * - focused, ``n >= focal_sample``
     - ``base + q_tx(n) * 2^17``
   * - diverging
     - ``base + q_tx(n) * 2^17``
   * - plane
     - ``T(n)`` from the plane-wave tracker

where ``q_tx(n)`` is the tracked distance from the sample point to the virtual
source in 2^-5 u, obtained exactly as a receive distance with the element
replaced by ``(Sx, Sz)``, and

.. code-block:: text

   DS   = (Sx - Tx)^2 + Sz^2
   R8   = (isqrt(4 * DS) + 1) >> 1                 2^-10 u
   base = +R8 * 2^12   (focused)
   base = -R8 * 2^12   (diverging)

The plane wave leaves the transmit origin at the trigger with the angle
``tx_angle``. With ``(ts, tc) = ROT(tx_angle * 2^15)`` its distance is linear
in ``n``.

.. code-block:: text

   T(n0)  = ((Px(n0) - Tx) * ts + Pz(n0) * tc + 2^11) >> 12
   tstep  = (dx * ts + dz * tc + 2^22) >> 23
   T(n)   = T(n0) + (n - n0) * tstep

Focal crossing
~~~~~~~~~~~~~~

A focused line crosses the focus where the sample point passes the plane
through the virtual source normal to the line. With

.. code-block:: text

   A0 = (Ox - Sx) * dx + (Oz - Sz) * dz

``focal_sample`` is 0 when ``A0 >= 0``, and otherwise the smaller of
``samples`` and ``ceil(-2^11 * A0 / N2)``. It is 0 in the plane and diverging
modes. The transmit distance jumps at ``focal_sample`` by about twice the
distance from the sample point to the source. ``focal_jump`` bounds the jump
in samples.

.. code-block:: text

   focal_jump = (R(DF) >> 8) + 2     if 0 < focal_sample < samples
   focal_jump = 0                    otherwise
   DF = (Px(f) - Sx)^2 + (Pz(f) - Sz)^2  with f = focal_sample

Seeds
-----

The seeds of block ``b`` hold the state of depth ``n0 = 256 b``. For element
``e`` of line ``l``

.. code-block:: text

   Vx   = Px(n0) - Ex(e)
   Vz   = Pz(n0) - Ez(e)
   D2   = Vx^2 + Vz^2
   q    = R(D2)
   r    = D2 - 2^10 * (q^2 - q) - 2^8
   g    = 2 * ((Vx * dx + Vz * dz + 2^10) >> 11) + S2
   proj = (Vx * nx(e) + Vz * nz(e) + 2^10) >> 11
   pstep = (dx * nx(e) + dz * nz(e) + 2^21) >> 22

``g`` is the first difference ``D2(n0 + 1) - D2(n0)``, ``proj`` the projection
of the element-to-point vector on the element normal and ``pstep`` its change
per depth sample. The receive seed carries ``r``, ``g``, ``q``, ``proj`` and
``pstep``. The transmit seed of a point-source mode is the same with
``(Sx, Sz)`` in place of the element (its ``proj`` and ``pstep`` are unused).
The plane-wave seed is ``T(n0)`` and ``tstep``.

Square root
~~~~~~~~~~~

The tracked distance is the integer nearest the true root in 2^-5 u, ties up.

.. code-block:: text

   R(D2) = (isqrt(D2 >> 8) + 1) >> 1

so ``R(D2)`` is the largest ``q >= 1`` with ``2^10 (q^2 - q) + 2^8 <= D2``,
or 0 when ``D2 < 2^8``. The residual ``r`` therefore lies in
``0 <= r < 2^11 q`` when ``q > 0`` and in ``-2^8 <= r < 0`` when ``q = 0``.
``hbf_geom`` has two seed pipelines, one for the even and one for the odd
elements, and each ends in a pipelined digit-by-digit ``isqrt`` of 60-bit
operands with one result bit per stage. The even pipeline also forms ``R8``,
``q_tx`` and the focal distance.

Tracker
-------

Every command of ``hbf_dly`` at depth ``n`` with ``n mod 256 = 0`` loads the
state from the seeds of block ``n / 256``. Every other command advances the
state of depth ``n - 1``.

.. code-block:: text

   D2   = D2 + g
   g    = g + diff2
   proj = proj + pstep
   q    = R(D2)

Equivalently, with ``k = n - n0``,

.. code-block:: text

   D2(n)   = D2(n0) + k * g(n0) + k * (k - 1) / 2 * diff2
   proj(n) = proj(n0) + k * pstep

The transmit tracker of a slot does the same for ``q_tx`` (point-source modes)
or ``T`` (plane wave, ``T = T + tstep``) once per frame.

The hardware holds ``q``, ``g``, ``proj``, ``pstep`` and the residual ``r``
instead of ``D2``. The update forms the residual of the new ``D2`` against the
lowest candidate ``c = q - 512``,

.. code-block:: text

   r' = r + g + 2^10 * (1024 q - 262656)

and finds the new ``q`` by a binary search of 10 steps over the candidates
``q - 512 .. q + 511``. Step ``j`` (``j = 9`` down to ``0``) tries
``c + 2^j``, where ``c`` is the candidate reached so far. It subtracts ``2^10 * 2^j * (2 c + 2^j - 1)`` from the residual,
which is the change of ``2^10 (c^2 - c)``, and takes the trial when the
result is not negative or when ``c + 2^j <= 0``. The residual of the taken
candidate is the new ``r``. The search result equals ``R(D2)`` whenever
``R(D2)`` lies in the candidate range. The distance moves by at most 8 u
(256 steps of 2^-5 u) per depth sample, and by one step more through its
rounding, so the range always holds.

Applied delay
-------------

For lane ``e`` at depth ``n``

.. code-block:: text

   Z = T(n) + q(n) * 2^17                            2^-22 u
   D = RHE(Z / 2^19) + 8 * delay_offset              2^-3 u = 1/128 sample
   out_index = D >> 7
   out_frac  = D - 128 * out_index

``RHE`` rounds to the nearest integer, ties to even, so a tie is a remainder
of exactly ``2^18``. ``delay_offset`` is the signed event parameter in
1/16 sample. ``out_index`` is the integer part of the delay in samples
relative to the event base ``B``. The top four bits of the 7-bit ``out_frac``
are the interpolation phase and the low three the sub-phase.

Time zero of ``T(n)`` is the moment the transmit wave leaves the transmit
origin. In a focused or steered transmit the elements away from the origin
fire earlier, and near the array ``T(n) + q(n)`` can be negative by up to
that lead. A window with ``out_index < 3`` reads rows before ``B``, which
hold the end of the previous event, or zeros after a reset, and never an
echo of the event. ``delay_offset`` is the time from the trigger to the
moment the wave leaves the transmit origin, which is the lead of the first
firing over the origin plus the time from the trigger to the first firing.
A smaller or larger value shifts every applied delay by the difference. To
keep the windows of the shallowest samples after ``B``, the trigger must
come at least 4 samples before the first firing of the array, which covers
the window and the rounding.

Directivity
~~~~~~~~~~~

A lane is inside the directivity cutoff when the angle between the element
normal and the sample point does not exceed ``acos(dir_cos)``.

.. code-block:: text

   out_dir_ok = (q == 0) or (64 * proj >= dir_cos * q)

``dir_cos`` is unsigned Q1.15 (0x8000 is 1.0). An element at zero distance is
always inside.

Line setup
----------

``hbf_geom`` delivers one ``line_setup_t`` per line with its block-0 seeds.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``diff2``
     - ``2 * S2`` (2^-20 u^2)
   * - ``first_bound``
     - ``(D0 >> 7) + 5`` with ``D0 = RHE(Z0 / 2^19) + 8 * delay_offset``,
       where ``Z0`` is ``Z`` at ``n = 0`` for the largest ``q(0)`` over the
       elements ``0 <= e < M`` with ``|e * 2^16 - c| <= 3 * 2^15``. Here
       ``M = min(N_el, CHANNELS)``, the elements that hold lanes
       (``CHANNELS`` is ``16 * GROUPS``), and
       ``c = min(max(ap_center0, 0), (M - 1) * 2^16)`` is the aperture
       center after its own saturation, clamped to them
   * - ``entry_step``
     - ``min(255, (X(pitch) >> 14) + 2)`` samples
   * - ``focal_sample``, ``focal_jump``
     - see `Focal crossing`_
   * - ``ap_center0``
     - signed Q8.16 element index, see below
   * - ``ap_center_step``
     - signed, 2^-24 element per depth sample
   * - ``ap_half_step``
     - ``min(2^24 - 1, floor(64000 * sound_mps * 2^24 / (fnum * pitch * fs_khz)))``

``first_bound`` is the end of the largest read window of the first sample
(``I + 5``) over the aperture at depth 0 and one element on each side. A
neighbouring element differs in delay by at most the pitch, so
``entry_step`` bounds the growth of the largest window end when an element
enters the aperture. The readiness rule of the lane page adds the movement
of the aperture edge and leaves the directivity cutoff out.

The aperture center follows the line as below. The half-width at depth ``n``
is ``n * ap_half_step``, which gives a width of ``depth / F`` with
``F = fnum / 32``.

.. list-table::
   :header-rows: 1

   * - Probe
     - ``ap_center0``
     - ``ap_center_step``
   * - linear, the lateral position of the sample point
     - ``pos * 2^8``
     - ``sgn(dx) * floor(4000 * sound_mps * |dx| / (pitch * fs_khz))``
   * - convex, the element in the line direction seen from the center
     - ``pos * 2^8 + sgn(steer) * floor(4 * |steer| * radius / pitch)``
     - 0
   * - phased, the array center
     - ``(N_el - 1) * 2^15``
     - 0

``ap_center0`` is clamped to the signed 24-bit range.

Seed interface
--------------

``hbf_geom`` writes seeds and setup into the engines over ``hbf_seed_if``.
Context ``c`` uses buffer ``c mod 2``, and line ``l`` goes to engine
``l mod ENGINES``, slot ``l div ENGINES``. For each block of a line it sends,
in this order:

#. one ``wr_valid`` row per group, with the 16 lane seeds (``rx_seed_t``),
#. for block 0 only, ``setup_valid`` with the line setup,
#. ``done_valid`` with the block number and the transmit seed (``tx_seed_t``).

``hbf_dly`` presents the status to its engine on ``hbf_dly_if``.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect in ``hbf_dly``
   * - ``setup_valid``
     - ``setup[buf][slot]`` is written and ``setup_valid[buf][slot]`` set
   * - ``done_valid``
     - ``seed_valid[buf][slot]`` set, ``seed_block[buf][slot]`` written
   * - last command of a frame at ``n = 256 b``
     - ``seed_valid[buf][slot]`` cleared, ``loaded_block[slot] = {buf, b}``
   * - ``done_valid`` of block 0 while ``loaded_block[slot]`` shows ``buf``
       and no load of that slot happens in the same cycle
     - ``loaded_block[slot] = {buf, 127}`` (nothing loaded)
   * - ``release_valid``
     - ``setup_valid[release_buf][*]`` and ``seed_valid[release_buf][*]``
       cleared, and every ``loaded_block`` that shows ``release_buf`` set to
       ``{release_buf, 127}``

``loaded_block`` holds the buffer in its top bit and the block in the other
seven, and ``seed_block`` holds the block number. ``setup_valid`` of the seed
interface is followed by the slot's ``done_valid`` in the next cycle, and rows
of other lines can be written in between.

``hbf_geom`` writes block ``b + 1`` of a line only when the slot's
``loaded_block`` is ``{buf, b}`` and ``256 (b + 1) < samples``, so a seed row
is never overwritten before it is loaded. The release rule above matters
here. Without it, a slot whose last load in a buffer was block 0 of an older
event would match block 0 of the next event in that buffer, and block 1 would
be written over the unloaded block 0.

``hbf_geom`` counts the events it has begun to prepare and, for every engine,
the changes of ``eng_ctx``, each modulo 16. It starts preparing the event with
count ``k`` only when every engine has left at least ``k - 1`` events, so that
each engine has finished the older event in the same buffer, when no seed job
of that buffer is still in flight, and when both have held for 32 cycles.
Comparing ``eng_ctx`` with the context number is not enough, because an engine
three events behind sits on a context of the other buffer. The engine's
``release_valid`` for the older context must arrive within those 32 cycles,
because it clears the status flags of the buffer. Re-seeds of a context being
run have priority over the first seeds of the next one. ``prep_done`` is
pulsed after the last line's block 0 has been collected.

An engine can leave an event before its seeds arrive, for example when the
event is skipped, and its release then clears the buffer before the seeds
land. ``hbf_geom`` therefore sends no ``setup_valid`` and no ``done_valid`` of
a block to an engine whose count of left events shows that it has left the
event, decided two cycles before ``setup_valid`` (or ``done_valid`` when the
block has no setup). The seed rows are still written. A setup or done that is
sent reaches ``hbf_dly`` at most four cycles after the engine left, well
before its release, which follows the leave by ``GROUPS + DLY_LAT + 2``
cycles.

Preparation
-----------

The first seeds of an event are formed in a chain of stages, and every stage
works on a later line while the next stage finishes the one before it. The
event constants start in the cycle of ``prep_start``. The line constants are
formed in two stages, so that a line's direction is being computed while the
divisions of the line before it run. The seed jobs of block 0 then follow in
line order and are the slowest stage, so the line constants of line ``l + 1``
are ready before the job of line ``l`` ends.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Stage
     - Work
     - Cycles
   * - event constants
     - ``scale``, the transmit sine and cosine, ``ap_half_step``,
       ``entry_step``, the scaled source ``(Sx, Sz)`` and pitch, the
       product of pitch and ``fs_khz``, and the base item, which is sent
       into the even seed pipeline
     - starts with ``prep_start`` (cycle 0): ``scale`` at cycle 27, the
       scaled source at 31, the base item at 32, every event constant at 43
   * - ray
     - element index and fraction, two element reads, ``Cz``, the origin,
       for a convex probe the vectoring, the rotation, ``S2`` and ``N2``
     - 20 cycles per line (linear, phased) or 45 cycles (convex), line 0
       from cycle 28. From line 2 on, a line waits for a read token before
       its element reads, and every line waits while the hand-over register
       to the next stage is full.
   * - focal
     - ``focal_sample``, ``ap_center0`` and ``ap_center_step`` from two
       divisions that run side by side, then the write into the line RAM
     - 44 cycles for a line with a focal division, 33 with the aperture
       division only, 6 with neither (a phased line that is not focused
       inward). Two line writes are at least 24 cycles apart.
   * - seed jobs
     - block 0 of each line: table reads, items, rows, setup and done
     - 68 cycles per job, 69 for block 0 of a line whose focal crossing lies
       inside the event, plus one cycle for every table read of the ray stage
       and for the base item that falls in the job

The hand-over register holds one line between the ray and focal stages, and
the line RAM holds every line of the event. From line 2 on, the ray stage
leaves ``R_INDEX`` for its element reads only with a read token, which is set
when a seed job of either buffer reads the line RAM and is taken as the ray
stage leaves ``R_INDEX``. At most one pair of ray reads therefore falls in
each job. Lines 0 and 1 read before the first job of the event. Because the
ray stage is faster than the jobs, line ``l + 2`` is already waiting for the
token when job ``l`` reads the line RAM. It is written at most 89 cycles
after that read, and job ``l + 1`` ends at least 136 cycles after it, so the
line constants still lead the jobs.

The event constants and the ray stage sit in ``hbf_geom_line``, which holds
the focal stage as ``hbf_geom_focal``. The minimum spacing of line
writes exists because the configuration checker runs its own copy of
``hbf_geom_line`` and starts a 34-bit division (19 cycles) at every line
write. That copy has no seed jobs and keeps its read token set.

The line constants are formed once per line, at the pace of the seed jobs,
so each arithmetic unit of the line setup serves several steps in turn.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Unit
     - Steps served
     - Use
   * - ray multiplier (36 by 34 bits, two stages)
     - the two products of ``ap_half_step``, pitch times ``fs_khz`` and the
       three scaled points of the event, then the four element positions,
       ``Cz``, the two interpolation products and the two squares of ``N2``
       of each line
     - one product per cycle, in cycles 0 to 2 and 27 to 29, then nine in
       the ray stage of each line
   * - focal multiplier (36 by 34 bits, two stages)
     - the two products of the focal sum, then the numerator of the
       aperture division
     - three products per line in three cycles
   * - narrow divider (50-bit numerator)
     - ``scale``, then the aperture division of every line
     - from cycle 0 to 27, then from the fifth cycle of each line in the
       focal stage
   * - wide divider (72-bit numerator)
     - ``ap_half_step``, then ``focal_sample`` of every line
     - from cycle 4 to 42, then from the fifth cycle of each line in the
       focal stage
   * - CORDIC (one stage of two iterations)
     - the transmit angle, then the vectoring and the rotation of each line
     - one operation at a time, from cycle 0 to 15, then in the ray stage

The event's divisions and products end before the ray stage and the focal
stage first need their unit. The ray stage starts line 0 in the cycle after
``scale``, and its first product (cycle 30) follows the last scaled point
(cycle 29). The focal stage starts its first division in cycle 52 at the
earliest. The aperture divisor of a linear or phased line (pitch times
``fs_khz``) is an event constant, and ``Cz`` is formed again in a free cycle
of the ray stage of every line, so the event needs only three scaled
points. A new ``prep_start`` restarts every unit and clears every stage.

The CORDIC holds one stage of two iterations and runs it 14 times, with the
shifts and arctangents of each pair chosen by a step count. It returns a
rotation or vectoring 15 cycles after its start and takes the next one in the
cycle of that result. Every division is restoring with two quotient bits per
cycle, and takes ``ceil(W / 2) + 2`` cycles from start to quotient on a
divider of ``W`` numerator bits. A numerator narrower than its divider is
extended with zeros, which leaves the quotient unchanged.

.. list-table::
   :header-rows: 1

   * - Division
     - Numerator bits
     - Divider
     - Cycles
   * - ``scale``
     - 48
     - narrow
     - 27
   * - ``ap_half_step``
     - 52
     - wide
     - 38
   * - aperture (``ap_center_step`` or the convex center offset)
     - 50
     - narrow
     - 27
   * - ``focal_sample``
     - 72
     - wide
     - 38

The ray stage reads the two elements through the even element table port in
the second and third cycle of a line (cycles 29 and 30 for line 0), and the
seed jobs lose those cycles. The event constants take the port in cycle 31,
the cycle before the base item, so that the item finds a free slot in the
pipeline. The two never take the port in the same cycle. As an example, the
first line of a focused linear event whose first line crosses the focus
passes these cycles. The bounds below are the rule.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - ``prep_start``; division of ``scale``, rotation of ``tx_angle`` and
       the first product of ``ap_half_step`` start
   * - 27
     - ``scale`` out of its division
   * - 28
     - ray stage starts line 0
   * - 43
     - direction of line 0 out of the CORDIC
   * - 48
     - focal stage takes line 0
   * - 91
     - line 0 written into the line RAM
   * - 92
     - seed job of line 0 reads the line RAM
   * - 161
     - transmit item of line 0 enters the even seed pipeline
   * - 206, 207
     - ``setup_valid`` and ``done_valid`` of line 0
   * - 208
     - ``prep_done`` (one line)

A convex line spends 25 cycles more in the ray stage, for the vectoring.

For every probe kind and transmit mode, ``setup_valid`` of line ``l`` follows
``prep_start`` by at most ``250 + 71 (l + R)`` cycles, and for an event of
``L`` lines ``prep_done`` follows it by at most

.. code-block:: text

   250 + 71 * (L - 1 + R)

cycles. ``R`` is the number of seed jobs of the other buffer that write at
least one row between ``prep_start`` and that point. Those are re-seeds of
the running event, which have priority. The bound allows 71 cycles per
further line, which is a job of 69 cycles and the one pair of ray reads that
its read token lets in. Without the token the ray stage would run at its own
pace of 45 cycles a line (convex) and land about three reads in a job. At 32
lines and no re-seed the bound is 2,451 cycles.

An event that every engine has left before its ``prep_start`` (a skipped
event) is not prepared. ``hbf_geom`` pulses ``prep_done`` in the cycle after
``prep_start`` and issues no job for it.

The preparation of event ``k + 1`` starts only after every engine has left
event ``k - 1``, and an engine's first command of event ``k + 1`` needs the
block 0 of its slot 0 line, which is line ``ENGINES - 1`` for the last engine.
With the 32-cycle guard, the lanes therefore stay within 64 idle cycles at the
change to event ``k + 1`` only when every engine is due for it at least
``33 + 250 + 71 (ENGINES - 1) - 64`` cycles (716 at full size, without
re-seeds) after the last engine has left event ``k - 1``. A shorter event
``k`` is a limit of the two seed buffers.

Reset
-----

A reset clears every status flag of ``hbf_dly`` (``setup_valid``,
``seed_valid``) and sets every ``loaded_block`` to ``{1, 127}``. It stops the
preparation and the re-seeds of ``hbf_geom``, clears the valid bit of every
preparation stage (event constants, ray stage, hand-over register, focal
stage, CORDIC, dividers, seed pipelines and job queue) and returns its
probe table to
kind linear, 2 elements, pitch 1 and radius 0, so the probe table must be
written again after a reset. The element table, the tracker state and the
seed rows are RAMs and keep their contents, which are not used before new
seeds arrive. Both units use the core reset and are never reset alone.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - command to ``out_valid`` (``DLY_LAT``)
     - 13 cycles
   * - state update loop
     - 8 cycles, the whole revisit interval: state RAM read, update of the
       residual, five cycles of two search steps each (steps 9 and 8, 7 and
       6, 5 and 4, 3 and 2, 1 and 0) and the state RAM write
   * - seeds
     - two lanes per cycle, so a block of a line takes ``8 * GROUPS + 2``
       cycles, and the first seed leaves about 45 cycles after its item
   * - event constants
     - 43 cycles from ``prep_start``, the scaled source after 31
   * - line constants
     - 20 cycles per line (linear, phased) or 45 (convex) in the ray stage
       and from line 2 on at most one line per seed job, at most 44 in the
       focal stage, line 0 written at most 91 cycles
       (116 convex) after ``prep_start``
   * - first seeds of an event
     - at most ``250 + 71 * (L - 1 + R)`` cycles from ``prep_start`` to
       ``prep_done`` (see `Preparation`_)

A cycle holds two search steps. The first step's subtract and both possible
subtracts of the second (one for each outcome of the first) are formed side by
side from the residual and the term, so a pair costs one three-input subtract
and two selects, and the terms of the next pair are formed beside them.
The state written in the eighth cycle is read by the next command of the same
slot and group, which comes at least 8 cycles later at every size, because a
frame is 8 cycles long even where it has fewer than 8 groups.

Every lane holds its own slice of the seed and state RAMs (64 and 32 words of
one ``rx_seed_t``) and registers the command and the seed rows at its input,
so that the address pins of each lane's macros are driven by the lane's own
flip-flops. A shared address would drive the pins of all 16 lanes' macros
unbuffered. A lane therefore reads its RAMs one cycle after the command, and a
seed row is written one cycle after its ``wr_valid``. The transmit tracker
reads the slot's state in the command cycle, and its terms are registered once
more on their way to the lanes. The transmit state of a
slot is advanced by the frame's first command (group
``ENGINE_INDEX mod GROUPS``), and the other commands of the frame use it.

Limits
------

The configuration must keep every receive and transmit distance below
``2^19`` u (``q < 2^24``) and every applied delay ``D`` within 27 bits.
``N_el`` is at least 2, and ``pitch``, ``fs_khz``, ``sound_mps`` and
``fnum`` are not zero. A convex line origin must lie above the center of
curvature (``Oz > Cz``). The line and transmit angles must stay within
3/2 pi rad.

Error budget
------------

The requirement is 1 u (1/16 sample) between the applied delay and the
double-precision round-trip delay of the configured geometry.

.. list-table::
   :header-rows: 1

   * - Source
     - Bound
   * - rounding of ``q`` and ``q_tx`` to 2^-5 u
     - 1/64 u each
   * - final rounding to 2^-3 u
     - 1/16 u
   * - transmit base (2^-10 u)
     - 1/1024 u
   * - scaled positions and origin (2^-10 u)
     - 1/512 u per coordinate
   * - direction (CORDIC and 2^-24 rounding), times the distance from the
       origin to the element
     - below 2^-23 rad, 0.002 u at 2^14 u
   * - sample point rounding
     - 1/512 u
   * - tracker coefficients within a block
     - 1/32 u^2 in ``D2``, 0.004 u at 4 u

The roundings add up to 3/32 u, which leaves most of the 1 u for the
geometry. The final rounding has no mean bias when the fraction of ``Z``
below 2^-5 u varies. In the focused and diverging modes that fraction is the
fixed fraction of the base, which biases the rounding of every delay of the
event by up to 1/64 u. The rounding of ``q_tx`` is also nearly the same at
every depth of a line whose samples pass close to the virtual source, so the
mean error of such a line can reach 1/64 u more.

Verification
------------

Three unit testbenches compare the RTL bit for bit with a C reference model of
this page (``dv/unit/dly/hbf_delay_ref.c``). The same file computes the
double-precision round-trip delay of the configured geometry, from the
physical units and without any fixed-point step, and every applied delay is
checked against it within 1 u (1/16 sample). Errors below are in 1/16 sample,
seed 1.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - What it covers
     - Result
   * - ``make unit-dly``
     - ``hbf_dly`` fed with seeds from the model. Linear probe (128
       elements, 0.3 mm), convex probe (60 mm radius, 0.45 mm pitch) and
       phased probe (64 elements, 0.2 mm). Focused, plane and diverging
       transmits, 10 to 40 MS/s, steering from -0.6 to 0.6 rad, directivity
       cutoffs of 0, 0.5 and 0.71. The first event has its line origin on
       element 40 (zero distance at depth 0). The default run takes one line
       of the 10 MS/s linear and the phased focused events to 16,384 samples
       and stops the others at 3,072.
     - 10,767,360 lane delays bit-exact, 7 of them at zero distance, and
       every one of the 128 fractions applied. Error at most 0.0946, mean
       magnitude 0.0326, rms 0.0383, mean 0.0053.
   * - ``unit-dly`` with ``+sweep``
     - Every line of every event to its full depth (16,384 samples for all
       but the first and a 1,000-sample steered event).
     - 48,516,096 lane delays bit-exact. Error at most 0.0990, mean
       magnitude 0.0325, rms 0.0382, mean 0.0049, none above 1/16 sample.
   * - ``make unit-geom``
     - ``hbf_geom`` and one ``hbf_dly`` from table writes and
       ``prep_valid``: line constants, seed rows, line setup, transmit seeds
       and the lane delays of engine 0 for linear (focused, plane,
       diverging), phased and convex events, with re-seeds, 32 lines at
       10 MS/s, a focal crossing inside a line and a reset in the middle of
       an event with a table write in the first cycle after it. Focused
       events of 1, 8 and 32 lines on each probe kind, again on a convex
       probe with every line crossing the focus, and core resets 60
       and 100 cycles into a preparation, each followed by a new event. The
       setup time of every line and the preparation time of every event
       are checked against the bounds of `Preparation`_. Then lines whose
       aperture center lies off the array (convex lines steered outward at
       both ends, a linear line past the last element, a probe of 64
       elements).
     - 3,328 seed rows, 334 line setups, 416 transmit seeds and 3,076,912
       lane delays bit-exact. All 27 preparations within their bound, every
       line setup at least 18 cycles inside it. 1, 8 and 32 lines take 208,
       697 and 2,377 cycles (linear and phased), 221, 710 and 2,390 cycles
       (convex, steered outward) and 233, 722 and 2,402 cycles (convex,
       every line crossing the focus) from ``prep_start`` to
       ``prep_done``.
   * - ``make unit-seed_load``
     - ``hbf_geom`` with all eight ``hbf_dly`` over seven events of 8, 32, 4,
       16, 32, 8 and 8 lines, each prepared while the one before it runs. The
       engines skip the fifth as soon as its preparation begins, so its seeds
       arrive after their releases, and the seventh then runs in its buffer.
       The preparation time of every event is checked against the bound of
       `Preparation`_, with the re-seeds of the running event counted.
     - 4,632,576 lane delays, 1,568 seed rows and 164 transmit seeds
       bit-exact, 32 rows of the skipped event after the release of engine 0
       and no setup or done sent to an engine after it left. No frame waited
       for re-seeds. All 7 preparations within their bound. The 32-line
       events took 2,345 cycles without re-seeds and 3,322 cycles beside 16
       re-seed jobs (bound 3,587).

The sweep runs with ``./hbf_tb_dly +sweep`` in ``build/unit/dly`` after
``make unit-dly``. ``make unit-geom_reduced`` builds ``hbf_geom`` alone at
the reduced size (two groups and engines, 32 channels) with probes of 64
elements, more elements than the build has channels. It prepares four
focused lines on elements 8 to 17 of a linear probe and four phased lines
whose aperture center (element 31.5) is clamped to element 31. Its 16 seed
rows, 8 line setups and 8 transmit seeds were bit-exact with the
reference. The other testbenches run at
the full size (``GROUPS = 8``) only, and the reduced size passes Verilator
lint and slang. The tracker loop has not been
timed through synthesis.
