Block design
============

Hornblende-BF is a delay-and-sum receive beamformer with 128 channels, eight
beam engines of 16 lanes and one output stream to DRAM. Samples from eight AFE
ports are aligned to the transmit trigger and written once into one ring per
channel. Every engine reads the rings through a rotating crossbar, so that in
one frame of eight core cycles it visits all 128 channels for one line at one
depth sample. Delays and weights are computed in the lanes while the samples
are read. The summed RF is optionally mixed to baseband and decimated, and is
then written to DRAM, with read-modify-write when transmit angles are
compounded.

.. code-block:: text

   afe[8] --> hbf_ingress --> hbf_store (rings) <--> hbf_xbar <--> hbf_engine x 8 --> hbf_sum --> hbf_iq --> hbf_out --> AXI4
                                                                    ^  (hbf_dly, hbf_apod, hbf_interp)
                                                       hbf_geom ----+  seeds and line setup
              hbf_ctl (AXI4-Lite, tables, event sequence, contexts, status) configures every unit

Sizes
-----

The design is built from the constants of ``hbf_pkg``. The shipped full size
and the reduced size differ only in three macros. The reduced size is built
for layout, which the flow cannot run on the full block, and for top-level
tests that build and run in a fraction of the full-size time. It keeps the
frames, the super-frames and the fixed latencies ``RING_REQ_LAT``,
``RING_RSP_LAT`` and ``DLY_LAT`` of the full size. Two figures that follow
from the number of groups are shorter at the reduced size: the first product
of a frame leaves 32 cycles after the frame start instead of 33
(``PROD_LAT``), and a result credit comes back after 41 cycles instead of 48.
``SUM_CREDITS`` covers both.

.. list-table::
   :header-rows: 1

   * - Constant
     - Full size
     - Reduced size
     - Meaning
   * - ``GROUPS`` (``HBF_GROUPS``)
     - 8
     - 2
     - channel groups of 16, one per AFE port
   * - ``ENGINES`` (``HBF_ENGINES``)
     - 8
     - 2
     - beam engines, at most ``GROUPS``
   * - ``BANK_WORDS`` (``HBF_BANK_WORDS``)
     - 256
     - 64
     - words of two samples per ring bank, so a ring holds
       ``16 * (BANK_WORDS - 1)`` readable samples
   * - ``LANES``
     - 16
     - 16
     - lanes per engine and channels per group
   * - ``SLOTS``
     - 4
     - 4
     - lines per engine
   * - ``CONTEXTS``
     - 4
     - 4
     - events in flight
   * - ``FRAME_CYCLES``
     - 8
     - 8
     - core cycles per frame
   * - ``SUPER_CYCLES``
     - 65
     - 65
     - core cycles per super-frame
   * - ``SUM_CREDITS``
     - 8
     - 8
     - result credits per engine

Clocks and resets
-----------------

Everything after the AFE FIFOs runs on the core clock ``clk`` with the
synchronous active-low reset ``rst_n``. Each AFE port has its own frame clock
and synchronous reset. Every crossing between a frame clock and the core clock
goes through the dual-clock FIFO of its port or through ``hbf_sync``. The
storage of each FIFO sits behind the dual-clock wrapper ``hbf_ram_2clk``,
written on the frame clock and read without a clock on the core side. Control
state is reset; no register relies on an initial value.

The registers of the core take their reset values at the first edge that
samples ``rst_n`` low, so a register output still shows its old value in the
cycle before. Every valid and ready of the AXI4 master and the AXI4-Lite slave
is therefore gated with ``rst_n`` after its register and is low in every cycle
in which ``rst_n`` is low. These gates put a path from the ``rst_n`` port to
the block's outputs, which is timed with the block's port delays. Handshakes
between units need no gate, because both sides are reset by the same edge.

Core schedule
-------------

``hbf_timebase`` counts super-frames of ``SUPER_CYCLES = 8 * FRAME_CYCLES +
1`` cycles. Cycles 0 to ``8 * FRAME_CYCLES - 1`` are read cycles, grouped into
eight frames of ``FRAME_CYCLES`` cycles, and the last cycle is the ring write
cycle. A frame is 8 cycles at every size. Its first ``GROUPS`` cycles are
group cycles, numbered ``k = 0 .. GROUPS - 1``, and the remaining
``8 - GROUPS`` cycles (six at the reduced size, none at full size) are idle.
In group cycle ``k`` of a frame, engine ``e`` works on channel group
``(k + e) mod GROUPS``, so each ring sees exactly one reader per group cycle.
An idle cycle issues no tracker command, and the ring-side cycle
``RING_REQ_LAT`` later carries no ring request. Pipelines advance in every
cycle, so every latency is counted in core cycles, and products on
``hbf_prod_if`` are not aligned with the group cycles of either side.
``GROUPS`` must be a power of two no larger than ``FRAME_CYCLES``. In the
first cycle after a core reset the issue side is in cycle 0 of a super-frame
and the ring side in cycle ``SUPER_CYCLES - RING_REQ_LAT``.

The frame is padded rather than shortened at the reduced size so that every
loop that closes once per frame keeps its full-size length. The tracker state
of a slot and group is read again at least 8 cycles after its last read (see
the delay tracker's latency table), the transmit state of a slot advances
once per frame, and the readiness and seed registers of an engine have the
same cycles to settle between frame boundaries. The engines' frame rate, and
with it the rate rule of the configuration checker, is also the same at both
sizes.

The schedule is seen at two points of the lane pipeline. The issue side
(``issue_*`` of ``hbf_sched_if``) is where an engine starts a frame and issues
its tracker commands. The ring side (``ring_*``) is the same schedule
``RING_REQ_LAT`` cycles later, which is when the requests of those commands
reach ``hbf_xbar``. On each side, ``issue_read`` or ``ring_read`` is asserted
in group cycles only, ``issue_k`` or ``ring_k`` gives their ``k``, and
``issue_frame_start`` marks group cycle 0. The ring write cycle therefore
always falls in the bubble that the issue side left between two super-frames,
and a frame never spans a write cycle. A ring response follows its request by
``RING_RSP_LAT`` cycles. Both latencies are fixed constants of ``hbf_pkg``.
Because the write cycle sends no request, the ring banks have no read two
cycles later, and ``hbf_store`` writes its batch of up to eight rows in that
cycle.

At 40 MS/s one engine needs one frame for each of 40 M line-samples per
second, against the 41.0 M frames per second (328 M read cycles) that the
schedule leaves, and at most 7.8 rows arrive per super-frame against the 8
that a write can store. At the reduced size the same figures hold, and the
lanes are busy in two of the eight cycles of a frame.

Event contexts
--------------

An event is one transmit and the lines received from it. ``hbf_ctl`` keeps up
to ``CONTEXTS`` events in flight in contexts that are used in cyclic order
0, 1, 2, 3, 0 and so on. A context holds the event's entry of the sequence
table (``event_cfg_t``) and its run state (``ctx_run_t``): trigger, base row,
data end and flags. Its configuration never changes between allocation and
release, so every unit that reads it sees the same event.

.. list-table::
   :header-rows: 1

   * - Step
     - Done by
     - What happens
   * - allocate
     - ``hbf_ctl``
     - the next context in cyclic order is free and no allocated context is
       waiting for a trigger: the entry at the sequence pointer is copied into
       it and ``prep_valid`` is raised with its number
   * - prepare
     - ``hbf_geom``
     - pulses ``prep_start`` when it begins and ``prep_done`` when the first
       seeds and line setup of every line are in the engines
   * - trigger
     - ``hbf_ingress``, ``hbf_ctl``
     - the marked row of the next trigger becomes the base row ``B`` of the
       oldest allocated context that has no trigger yet
   * - data end
     - ``hbf_ingress``, ``hbf_ctl``
     - the next event's base row, or the row at which every port was lost,
       becomes the context's end row
   * - run
     - engines
     - every engine works through its lines of the context, then moves on to
       the next context in cyclic order
   * - release
     - ``hbf_out``
     - the event's last line and all its write responses are done; the
       context becomes free

Samples are addressed by row. A row is one sample of every channel, and rows
are numbered by a free-running ``ROW_W``-bit counter. Row ``B + k`` of an event
holds the samples taken ``k`` sample periods after the trigger edge. All row
comparisons are made on the wrapped difference of two row numbers.

Configuration checker
---------------------

``hbf_ctl_check`` walks the shadow copy of the event table when software
requests a swap. A first walk applies the range and rate rules to words 0 to 2
of every entry. A second walk, in ``hbf_ctl_span``, applies the delay-span and
engine-lag rules to every entry that passed. It keeps its own copy of the
element positions and normals from the table broadcast and forms the event and
line constants in its own instance of ``hbf_geom_line``. The checker shares no
arithmetic unit with ``hbf_geom``, so seeds are never delayed by a walk. The
rules and the walk time are specified in the register manual (Configuration
checker).

An entry passes through these units in turn.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - Work
   * - ``hbf_ctl_span_event``
     - the table copies, the event and line constants, and the transmit
       origin, convex centre and array surface in scaled units
   * - ``hbf_ctl_span_depths``
     - the checkpoints in rising order, each once, with the aperture breaks
       from two dividers
   * - ``hbf_ctl_span_setup``
     - per line, the first readiness bound, the focal jump and the speed
       ``v2`` with its root, one line every 8 cycles
   * - ``hbf_ctl_span_cone``
     - the directivity range of one line at one checkpoint
   * - ``hbf_ctl_span_station``
     - the sample point, transmit term and aperture ends of one line at one
       checkpoint, one every other cycle
   * - ``hbf_ctl_span_sets``
     - the counted and weighted sets and the sags of one line over one
       interval
   * - ``hbf_ctl_span_ends``
     - the delay bounds of one line at both ends of an interval, one every 18
       cycles, on its own square root
   * - ``hbf_ctl_span_bound``
     - the extremes over the lines of an interval, the engine schedule and
       the verdict of both rules at both ends

``hbf_ctl_span_walk`` runs the stream. It sends every line of every
checkpoint to the directivity unit and queues up to 64 requests, so that the
loop of that unit stays full. As the ranges return in order, the stations are
formed, four at most in flight, and each station is paired with the one of the
same line at the previous checkpoint, which a RAM of one word per line holds.
The pair goes through the sets and the ends in ``hbf_ctl_span_interval``, and
the bound closes an interval after its last line. The line setup and the
stations use one square root in turn, because the setups of an entry end
before its first station. A span break stops the walk. A lag break freezes
``CHECK_SPAN``, and the walk goes on to the end of the entry only to look for
a span break, whose code is the lower.

The directivity range of one line at one checkpoint (Delay-span rule,
Stations) is formed by ``hbf_ctl_span_cone``. A request carries the line
constants, the depth and the line index. It makes 17 passes around a loop of
50 cycles, and each pass reads two elements from the checker's element table
copy and tests both as the lanes do, from the closed form of the tracker, in
two copies of the seed arithmetic with a square root of 60-bit operands each.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Pass
     - Elements read
     - Use
   * - 0
     - ``0`` and ``M - 1``
     - whether the array ends pass
   * - 1 to 7
     - ``i`` and ``i + 1``
     - one step of the search for ``m``, the element of least ``D2``
   * - 8
     - ``m``, and ``m + 1`` or at the last element ``m - 1``
     - the first pivot candidates and the place ``y`` of an empty range
   * - 9
     - ``m - 1``
     - the last pivot candidate
   * - 10 to 16
     - one element of each search
     - one step of the searches for ``s`` and ``p``, side by side

A pass whose search has already ended reads and discards. The loop has one
slot per cycle of its length, and a request enters a slot as the request in it
leaves after its last pass. Every request therefore takes the same 850 cycles,
and the ranges leave in request order. Once the loop is full the unit forms
one range every 17 cycles. Over the events of more than 50 requests sent back
to back, ``make unit-ctl_cone`` (seed 1) measured 14.55 cycles per range after
the first. The terms of a request that depend only on the line and the depth
(the sample points of depth ``n`` and of its block start, the direction, ``k``
and ``k^2 S2``) are formed once on entry and kept per slot in a register file.

Lines and engines
-----------------

Line ``l`` of an event is formed by engine ``l mod ENGINES`` in slot
``l div ENGINES``. An engine steps depth sample ``n`` through its slots in
order before it moves to ``n + 1``. Each engine holds two seed buffers, and
context ``c`` uses buffer ``c mod 2``, so the next event's seeds are written
while the current event runs.

Interfaces between units
------------------------

.. list-table::
   :header-rows: 1

   * - Interface
     - From
     - To
     - Carries
   * - ``hbf_ctl_if``
     - ``hbf_ctl``
     - every unit
     - global registers, channel mask, contexts, table writes, preparation
       handshake, engine progress, context release, status causes
   * - ``hbf_evt_if``
     - ``hbf_ingress``, ``hbf_ctl``
     - ``hbf_ctl``, ``hbf_ingress``
     - marked rows with missing and realigned ports, data end and port loss
       to ``hbf_ctl``, and back to ``hbf_ingress`` the rejoin timeout
       (``rejoin_cycles``, 8 bits) and the reach of the newest event
       (``reach_rows``, 17 bits), which is driven from a register and changes
       with ``loss_cycles`` of ``hbf_ctl_if``
   * - ``hbf_sched_if``
     - ``hbf_timebase``
     - engines, ``hbf_xbar``, ``hbf_store``
     - super-frame schedule at the issue side and at the ring side
   * - ``hbf_row_if``
     - ``hbf_ingress``
     - ``hbf_store``
     - the newest 16 rows, of which up to eight are new and form the batch,
       taken in the store's write slot
   * - ``hbf_ring_if``
     - engines, ``hbf_xbar``
     - ``hbf_xbar``, ``hbf_store``
     - 8-sample window requests by absolute row, responses with status, and
       the committed row count
   * - ``hbf_seed_if``
     - ``hbf_geom``
     - engines
     - tracker seeds, transmit seeds and line setup, and the block each slot
       has loaded
   * - ``hbf_dly_if``
     - engine sequencer
     - ``hbf_dly``
     - per-cycle tracker commands, lane delays and the seed status
   * - ``hbf_prod_if``
     - engines
     - ``hbf_sum``
     - weighted lane samples of one frame with its tags, and credits back
   * - ``hbf_strm_if``
     - ``hbf_sum``, ``hbf_iq``
     - ``hbf_iq``, ``hbf_out``
     - event, sample and line-end words, one per cycle at most
   * - ``hbf_axil_if``, ``hbf_axi_if``
     - top ports
     - ``hbf_ctl``, ``hbf_out``
     - the AXI4-Lite slave and the AXI4 master

Table writes are broadcast on ``hbf_ctl_if`` one word per cycle, with no
backpressure, and each unit keeps its own copy of the tables it uses.

Register boundary
-----------------

Every signal of an interface between units is driven from a register of its
driving unit, except the signals below. These leave logic that follows the
driver's last register, so a path through them has logic on both sides of
the interface and its period is shared. The receiving side of each is given
as register, where the signal enters a register with at most the enable and
reset gating in front of it, or as logic. The same holds for the connections
between the four parts of an engine, which run through the engine's own
pipeline registers except where listed. Any new signal or change of driver
must keep to this table, because the synthesis constraints of each unit are
taken from it.

.. list-table::
   :header-rows: 1
   :widths: 20 30 25 25

   * - Interface
     - Signals with logic at the driver
     - Driver
     - Receiving side
   * - ``hbf_sched_if``
     - ``issue_frame_start``, ``issue_read``
     - ``hbf_timebase``, decoded from its cycle counter
     - register in the engine sequencer
   * - ``hbf_sched_if``
     - ``ring_write``, ``ring_read``
     - ``hbf_timebase``, decoded from its cycle counter
     - register in ``hbf_store`` (``ring_write``). No unit uses
       ``ring_read``, and ``hbf_xbar`` does not use ``ring_write``
   * - ``hbf_ctl_if``
     - ``loss_cycles``
     - ``hbf_ctl``
     - logic in ``hbf_ingress``
   * - ``hbf_ctl_if``
     - ``prep_valid``
     - ``hbf_ctl``, the pending flag of the preparation pointer
     - logic in ``hbf_geom``
   * - ``hbf_evt_if``
     - ``core_trigger``
     - ``hbf_ingress``
     - ``hbf_ctl``, which does not use it
   * - ``hbf_ring_if``, store to crossbar
     - ``rsp_data``, ``rsp_status``
     - ``hbf_store``, the bank read data selected after the RAM
     - logic in ``hbf_xbar``
   * - ``hbf_ring_if``, crossbar to engines
     - ``committed_row``
     - ``hbf_xbar``, which passes the register of ``hbf_store`` through
     - logic in the engine sequencer
   * - ``hbf_strm_if``, ``hbf_iq`` to ``hbf_out``
     - ``valid``, ``data``
     - ``hbf_iq``, the head of its output FIFO
     - logic in ``hbf_out`` (``valid``), register (``data``)
   * - ``hbf_strm_if``, ``hbf_iq`` to ``hbf_out``
     - ``ready``
     - ``hbf_out``, from its intake count
     - logic in ``hbf_iq``
   * - ``hbf_dly_if``
     - ``seed_valid``, ``seed_block``, ``setup_valid``, ``setup``
     - ``hbf_dly``, the entry of the buffer and slot asked for
     - logic in the engine sequencer, and through the engine's selection
       by slot, registers in ``hbf_apod`` (``in_center0``,
       ``in_center_step``, ``in_half_step``)
   * - engine sequencer inputs
     - ``end_valid``, ``credit_drop``
     - logic of the engine at its emit stage
     - logic in the engine sequencer

The ports of the block itself take the block's own delays, in the
constraints of the top and in the runs of the units that drive them. The
AXI4-Lite ``arready``, ``awready`` and ``wready`` are driven by logic in
``hbf_ctl``, and the AXI4 ``wvalid``, ``wdata`` and ``wlast`` by logic in
``hbf_out``. Every other valid and ready of the two AXI ports leaves its
register through the reset gate of `Clocks and resets`_, so it has a path from
``rst_n`` as well, which only the runs of ``hbf_ctl`` and ``hbf_out`` alone
can time, because the top's timing models each unit by its port budgets.

Output stream
-------------

The stream from ``hbf_sum`` through ``hbf_iq`` to ``hbf_out`` carries words of
type ``strm_t`` with a valid and ready handshake. For every event it carries
one ``STRM_EVENT_START``, then the samples of its lines ordered by depth
sample and then by line, each line closed by ``STRM_LINE_END`` with its real
length in ``depth`` and its flags, and finally ``STRM_EVENT_END``. Markers
carry the context number, so a unit reads the event's parameters from the
context exactly at the boundary.

Numeric formats
---------------

.. list-table::
   :header-rows: 1

   * - Point
     - Format
     - Rounding
   * - ring sample
     - 14-bit signed
     - offset subtraction saturates
   * - delay
     - integer sample index relative to ``B`` and 4-bit phase
     - transmit plus receive distance in quarter units, rounded half to even
       once
   * - interpolator output
     - 16-bit signed
     - round half up, saturate
   * - window weight
     - 16-bit unsigned, 1.0 is 0x8000
     - table value
   * - weighted lane sample
     - 32-bit signed
     - exact
   * - engine accumulator
     - 40-bit signed, 16-input tree then 8 passes
     - exact
   * - RF output
     - 24-bit signed
     - per-event shift, round half up, saturate
   * - mixer output
     - 18-bit signed I and Q
     - round half up
   * - I/Q output
     - 16-bit signed I and Q
     - 40-bit FIR accumulator, per-event shift, round half up, saturate
   * - compounded word
     - 32 bits
     - saturating add per 16-bit half (I/Q) or on the sign-extended 24-bit RF

Distances are held in quarter units. One unit ``u`` is ``c / (16 fs)``, so a
distance in units equals a one-way travel time in 1/16 sample, and depth
sample ``n`` lies ``8 n`` units along its line.
