AFE ports and trigger
=====================

The block receives its echo data on eight AFE ports. Each port carries the
16 channels of one channel group as parallel 14-bit samples, one sample per
channel on every rising edge of the port's own frame clock. Port ``p``
carries channels ``16 p`` to ``16 p + 15``, and lane ``l`` of the port is
channel ``16 p + l``. Every port writes its samples into its own dual-clock
FIFO of 16 entries (``hbf_afe_fifo``), and the core reads them from there.
The transmit trigger is one input shared by all ports.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Clock
     - Description
   * - ``afe_clk[p]``
     - 1 per port
     - own
     - frame clock of port ``p``, 10 to 40 MHz
   * - ``afe_rst_n[p]``
     - 1 per port
     - ``afe_clk[p]``
     - synchronous active-low reset of port ``p``
   * - ``afe_data[p][l]``
     - 14 per lane
     - ``afe_clk[p]``
     - two's complement sample of channel ``16 p + l``
   * - ``tx_trigger``
     - 1
     - ADC clock, falling edge
     - transmit trigger, sampled by every port on its rising frame edge

Timing
------

All eight frame clocks are derived from one ADC sample clock. Within an event
they have the same frequency, between 10 and 40 MHz, and the skew between any
two of them is fixed and below a quarter of the sample period. The frequency
may change between events, after the rows that the newest event reads (Front
end, Rate changes). The core clock ``clk`` (333 MHz) is asynchronous
to every frame clock.

``afe_data[p]`` is sampled on the rising edge of ``afe_clk[p]``, and the
sample taken there is the port's sample for that sample period.

``tx_trigger`` is launched on a falling edge of the ADC clock. It must be low
for at least one sample period before it rises, and it must stay high for at
least one sample period. Because the skew is below a quarter period, every
port samples the trigger at the same ADC edge, with at least a quarter period
of setup and hold at each port. The path from ``tx_trigger`` to the capture
flip-flop of each port is a timed path constrained in the SDC, not a
synchronizer.

Consecutive triggers must be at least 32 sample periods apart. A trigger that
arrives sooner can have its marks discarded as stale (see the front-end
datapath, "Event start").

Marked sample
-------------

Each port captures ``tx_trigger`` with a flip-flop on every rising frame edge.
The marked sample of a port is the sample taken on the first rising edge at
which the captured trigger is high while it was low at the previous rising
edge. It carries a mark bit through the FIFO, and it is sample ``k = 0`` of the
event. The sample taken ``k`` frame periods later is sample ``k``.

The flip-flop that holds the trigger level of the previous edge resets to the
high state. A trigger that is already high when the port leaves reset
therefore marks nothing, and the port waits for the next trigger.

The core also keeps a copy of ``tx_trigger`` through a 2-stage ``hbf_sync``.
It is used for the fallback of the event start only, and its rising edge is
reported as ``evt.core_trigger``.

Resets
------

Each port has a reset handshake between its AFE domain and the core domain.
Either side holds its half of the FIFO, including its pointer synchronizers,
in reset until both sides are out of reset and have seen each other. The
handshake uses one level in each direction, and each level passes through an
``hbf_sync`` of ``SYNC_STAGES`` stages.

.. list-table::
   :header-rows: 1

   * - Level
     - From
     - Meaning when high
   * - core ready
     - core
     - the core is out of reset and has seen the AFE side's ready level low
       since its own reset
   * - AFE ready
     - AFE
     - the AFE side is out of reset and sees the core ready level high

The core side raises its ready level once it sees the AFE ready level low,
and keeps it high until its next reset. Its synchronizer resets to the high
state, so a core reset, however short, is held until the AFE side has
answered it. Each half runs only while both levels are high as seen in its
own domain, and is held in reset otherwise.

The levels and the pointers change in a fixed order, so that neither half
ever sees the other's pointer move back while it runs:

1. The AFE side stops writing at the first frame edge at which it is in
   reset or sees the core ready level low, and drops its ready level at that
   edge with the write pointer held.
2. It clears the write pointer at the next frame edge.
3. It raises its ready level at a later frame edge, once it is out of reset
   and sees the core ready level high.
4. The core side stops reading in the first cycle in which it is in reset or
   sees the AFE ready level low. It clears its read pointer only while it
   sees the AFE ready level low, and holds it otherwise, through a core reset
   included.

The AFE ready level is therefore low for at least two frame edges, a low
level always means an AFE half that writes nothing and whose pointer is
cleared or will be at the next edge, and the write pointer has been zero for
a frame period when the level rises. The handshake sends no acknowledgement
of the AFE low level, so it relies on the ratio of the clocks. At least two
core clock edges must fall between two frame edges, so that the core sees
every low AFE level and stops reading before the cleared write pointer
reaches it. The clock ranges of the block give at least eight (333 MHz
against at most 40 MHz). Each level and each pointer bit may reach the first
stage of its synchronizer up to one core cycle later than another, from
route skew within the 3,000 ps that the SDC allows on these paths or from a
first stage that resolves late.

No sample is accepted into the FIFO while the AFE half is held, and the core
sees the FIFO empty while the core half is held. Both halves leave reset with
both pointers at zero, so no stale entry is ever read.

Reset of one AFE domain alone
  The AFE ready level drops at the first rising frame edge with
  ``afe_rst_n[p]`` low. The core side sees it within ``SYNC_STAGES + 2`` core
  cycles, holds its half and drops the port as for a lost frame clock
  (``evt.port_lost`` if the port was admitted). Until then it reads only
  entries written before the reset, in order. Entries written before the
  reset and not yet read by then are discarded. Once the AFE side is out of
  reset it sees the core ready level after ``SYNC_STAGES`` frame edges and
  raises its own. The first sample it accepts is the one taken on the first
  rising edge after its ready level has risen. The port rejoins at a later
  marked row.

Reset of the core alone
  Every port's core half is held and no port is admitted. The core ready
  level stays low until the AFE side has answered by dropping its ready
  level, so each AFE half is held in reset for at least two frame edges and
  restarts from pointer zero. Every sample taken before the handshake
  completes is discarded. A second core reset that comes before the AFE side
  has raised its level again can take the level still low from the first
  answer as its answer. Both pointers are then at zero when the halves run
  again, as after any answer. A port whose frame clock is stopped cannot
  answer, so it stays out until its clock runs again.

Reset of both
  The halves leave reset together once both sides are out of reset and the
  levels have crossed in both directions.

The AFE half writes one entry on every frame edge while it runs, including
the first edge after its release. The entry holds the sample and the trigger
taken on that same edge, with no register in between, so the sample of the
last edge before a frame clock stops reaches the core like every other. The core half accepts a read in any cycle in
which it runs, including the first one after its release, and returns an entry
as soon as the synchronized write pointer shows one.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - frame clock of an admitted port stops
     - the port is declared lost after its loss timeout without a new entry
       (Front end, Loss timeout), its channels are written as zero and it
       rejoins at a later marked row
   * - every frame clock stops
     - every port is lost and ``evt.data_end`` reports the next row
   * - a port's FIFO is full when a sample arrives
     - the sample is dropped and the next accepted entry carries a gap flag,
       so the core declares the port lost when that entry reaches the head
   * - a port gains or loses a sample between triggers
     - the port is realigned to its mark at the next trigger and reported in
       ``evt.start_realigned``
   * - a port shows no mark for a trigger
     - the port is missing from the marked row and reported in
       ``evt.start_missing``
   * - no port shows a mark within the fallback timeout
     - the event starts with every port missing and ends at once
   * - ``tx_trigger`` high at reset release
     - no mark until the trigger has been low for a sample period
   * - frame clock restarts while ``tx_trigger`` is high
     - the mark on its first edge is discarded and the port waits for the
       next trigger
