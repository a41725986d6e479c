Front end
=========

The front end turns the eight AFE sample streams into rows and stores them in
one ring per channel. ``hbf_ingress`` reads one sample from every admitted
port in the same core cycle, forming a row of ``CHANNELS`` samples, checks
the ADC test pattern, subtracts the channel offset and applies the channel
mask. It aligns the ports to the transmit trigger and reports the row of each
trigger as the event base ``B``. ``hbf_store`` writes the rows into the rings
in batches of up to eight and answers 8-sample window reads, and ``hbf_xbar``
connects the engines to the rings in a fixed rotation. A ring sits in eight
single-port RAMs whose words hold two samples each, so every bank is one
ASAP7 macro.

In this section ``d(a, b)`` is the wrapped difference ``row_diff(a, b)`` of
two row numbers, a signed ``ROW_W``-bit value, and ``sat14`` clamps a value to
the 14-bit two's complement range.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``AFE_FIFO_DEPTH``
     - 16
     - entries per port FIFO
   * - ``BATCH_ROWS``
     - 8
     - rows per batch, at most one per bank
   * - ``STALE_ROWS``
     - 8
     - rows after which a held mark of a port that is not admitted is
       discarded
   * - ``FALLBACK_CYCLES``
     - 1,024
     - core cycles from the core copy of the trigger to the fallback start
   * - ``WORD_SAMPLES``
     - 2
     - samples per bank word
   * - ``BANK_WORDS``
     - 256 (64 at the reduced size)
     - words per bank
   * - ``BLOCK_ROWS``
     - ``8 * WORD_SAMPLES`` (16)
     - rows per block, one word of every bank, and rows held by the ingress
   * - ``RING_DEPTH``
     - ``BLOCK_ROWS * (BANK_WORDS - 1)`` (4,080)
     - readable samples per ring
   * - ``RING_RSP_LAT``
     - 4
     - core cycles from a request at the engine side of ``hbf_xbar`` to its
       response

Rows
----

Rows are numbered by a free-running ``ROW_W``-bit counter that is zero after a
core reset and increments by one for every row. Every port is either admitted
or not. After a core reset no port is admitted, and a port is admitted only
by joining a marked row.

A FIFO entry holds the 16 samples of one frame edge, a mark bit and a gap bit.
The entry at the read end of a port's FIFO is its head. A head is marked when
its mark bit is set.

In every cycle in which no gather window is open, a row is popped when all of
the following hold:

* at least one port is admitted,
* every admitted port has a head and none of those heads is marked,
* the current batch has room (see "Batches").

The row takes the head of every admitted port, and every other channel of the
row is zero. Rows stop while no port is admitted.

A port that is not admitted discards its head in every cycle in which the
head is not marked. It keeps a marked head until the head joins a marked row
or is discarded as stale.

A port that is not admitted accepts a mark only after it has delivered an
unmarked entry since the latest of these: its core FIFO half was held in
reset, it was declared lost by the timeout, or its stillness count (see
"Loss and rejoin") reached ``rejoin_cycles``, where ``rejoin_cycles`` is
nonzero. Until then a marked head is discarded like an unmarked one. A frame
clock that restarts while the trigger is high would otherwise mark its first
edge, because the port's trigger flip-flops still hold the low level from
before the stop.

Event start
-----------

The gather window
~~~~~~~~~~~~~~~~~

A gather window opens in a cycle in which no window is open and either an
admitted port has a marked head, or no port is admitted and any port has a
marked head. A marked head of a port that is not admitted does not open the
window while other ports are admitted, because the admitted ports may still
have rows in their FIFOs ahead of their own marks. The held mark waits for
their window instead.

While the window is open, no unmarked row is popped, and every port, admitted
or not, discards an unmarked head in each cycle. An admitted port that
discards an entry in the window is realigned.

The window closes ``gather_cycles`` cycles after it opens, or later if the
batch has no room, and in its closing cycle the marked row is popped. The
marked row takes the marked head of every port that has one at that moment.
Those ports form the new admitted set, and every other channel of the row is
zero. The row number of the marked row is the event base ``B``, and row
``B + k`` holds sample ``k`` of every port that joined. If no port has a
marked head when the window closes, which happens only when the port that
opened it was lost meanwhile, the event starts as in a fallback start.

An admitted port that has no marked head when the window closes leaves the
admitted set and is realigned. From then on it behaves as a port that is not
admitted, so it discards samples up to its mark and rejoins at a later marked
row. A port that lost a sample shows its mark one row early and opens the
window itself, and the other admitted ports then discard one sample each. In
that case the other ports are the ones reported as realigned, and the data of
the event is aligned all the same.

Stale marks
~~~~~~~~~~~

A port that is not admitted and holds a marked head while no window is open
counts the rows popped since the head became marked. When the count reaches
``STALE_ROWS`` the mark is stale and the head is discarded. A mark that
arrives after its own window has closed therefore never starts a second
event. A held mark that is not stale joins the next marked row.

Fallback start
~~~~~~~~~~~~~~

The rising edge of the 2-stage core copy of ``tx_trigger`` arms a timer, and
the next event start disarms it. When the timer has run ``FALLBACK_CYCLES`` cycles
while armed and no window is open, the event starts without a marked row.
``evt.start_row`` is the number of the next row, every port with an unmasked
channel is reported missing, every admitted port leaves the admitted set and
is reported realigned, and ``evt.data_end`` follows in the next cycle with the
same row. The event therefore has no rows. ``FALLBACK_CYCLES`` exceeds the
latest a mark can reach its head, which is the trigger capture, a full FIFO
of 16 entries at 10 MS/s, the synchronizers and the longest gather window.

Event outputs
~~~~~~~~~~~~~

``evt.start`` is asserted for one cycle, in the cycle after the marked row is
popped or after the fallback timer expires.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value while ``evt.start`` is asserted
   * - ``start_row``
     - ``B``, the number of the marked row
   * - ``start_missing[p]``
     - port ``p`` is not in the marked row and has at least one channel whose
       ``chan_mask`` bit is clear
   * - ``start_realigned[p]``
     - port ``p`` was admitted when the window opened and either discarded an
       entry in the window or is not in the marked row

Loss and rejoin
---------------

The core watches the write pointer of every port as seen through its
synchronizer. A stillness count per port counts the core cycles since the
pointer last changed. It restarts when the pointer changes, while the core
FIFO half is held in reset, and in the cycle in which the port joins a marked
row. An admitted port is declared lost in any of these cases:

* its stillness count has reached its loss timeout (see "Loss timeout"),
  where that timeout is nonzero (zero turns it off),
* its core FIFO half is held in reset by the reset handshake,
* its head carries the gap bit, which the AFE side sets on the first entry
  accepted after it had to drop a sample into a full FIFO.

A lost port takes no part in a row of the cycle in which it is declared lost,
and its channels are zero in every later row. In the next cycle it has left
the admitted set and ``evt.port_lost[p]`` is asserted for one cycle. A lost
port rejoins like any port that is not admitted, at a later marked row.

The restart at the marked row gives a joining port the full timeout of the
new event, although its count ran while the gather window was open and the
new ``loss_cycles`` reaches the ingress only one cycle after ``evt.start``. A
port that joins a marked row is declared lost in the ``evt.start`` cycle at
the earliest, so its ``evt.port_lost`` comes at least one cycle after
``evt.start`` and flags the new event. A port whose ``evt.port_lost``
coincides with ``evt.start`` is not in the marked row.

``evt.admitted`` shows the admitted set.

Loss timeout
~~~~~~~~~~~~

The sequencer supplies two timeouts and a row figure with the newest event
(Registers and event sequencing, Data end and loss). ``loss_cycles`` suits the
sample rate of the newest event. ``rejoin_cycles`` is longer than a sample
period plus ``SYNC_STAGES + 2`` cycles at the rates of both the newest entry
and the entry that the next trigger would bind, and short enough at the
faster of the two that the other ports' FIFOs do not fill while a stopped
port is still counted. ``reach_rows`` is the reach ``Z`` of the newest
event's entry (Registers and event sequencing, Hold-off figures). No window
of the event reads row ``B + Z`` or a later row. An event that reads no rows,
because its trigger was skipped or consumed its entry without binding it,
has a reach of 0.

An admitted port is timed against ``loss_cycles`` until the rows of the
newest event are in for it, and against ``rejoin_cycles`` from then on. The
rows are in for port ``p`` when

.. code-block:: text

   reach_rows != REACH_NONE  and  event_rows + fill[p] >= reach_rows

with the values below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Value
     - Meaning
   * - ``REACH_NONE``
     - 2\ :sup:`17` - 1, a ``reach_rows`` that never switches, so that
       ``loss_cycles`` decides alone
   * - ``event_rows``
     - rows popped since the latest event start, the marked row included,
       17 bits, saturating at ``REACH_NONE``. A marked row sets it to 1 and a
       fallback start to 0. It is zero after a core reset.
   * - ``fill[p]``
     - entries of port ``p`` that the core sees through the synchronizer and
       has not yet read, 0 to ``AFE_FIFO_DEPTH``, and 0 while the core FIFO
       half is held in reset

Because an admitted port takes part in every row, ``event_rows + fill[p]`` is
the number of entries that the port has delivered since its marked entry,
less those it discarded in a gather window. The rows are therefore in for
``p`` from the cycle in which its entry of row ``B + Z - 1`` becomes visible
to the core, which is the cycle in which its stillness count restarts for
that entry, whether or not the row has been popped. With a reach of 0 they
are in from the start of the event. The choice is registered and follows the
values by one cycle. It changes only after a new entry, a marked row or a new
``reach_rows``, which arrives two cycles after the marked row, so every
change meets a stillness count of at most 2. The register therefore never
changes whether or when a port is declared lost, because both timeouts are
longer than that.

The admitted ports hold the same number of entries ahead of their marks
unless one of them has missed samples. The gather window of the next trigger
therefore discards entries of an admitted port only when another admitted
port shows its mark early, and then as many entries as that port missed. The
discarding port is left with the count of the port that missed samples,
which has delivered every entry up to its mark, so the rows stay in for the
discarding port as long as they are in for the port that missed samples.

The figure applies to the rows from the latest event start of the ingress. A
trigger while ``CTRL.enable`` is clear brings no new figure, and the figure
in force is counted from the new base. A fallback start has no rows and
leaves no port admitted, and the next marked row restarts ``event_rows``, so
its figure is never used.

Rows stop while an admitted port has no head, so ``event_rows`` cannot pass a
port that has stopped delivering. A port whose first missing sample is row
``B + Z - 1`` or an earlier row is therefore timed against ``loss_cycles`` and
is declared lost from that sample whenever its stillness count reaches
``loss_cycles``, even if the next event has a longer timeout. The event is
flagged invalid (Registers and event sequencing, Data end and loss) and the
port rejoins at the next marked row. A gap that ends before the count
reaches ``loss_cycles`` is not a loss. The port stays admitted, its later
samples sit in earlier rows to the end of the event with no flag, and the
next trigger realigns the ports (see "Stops after the rows of an event"). At
40 MS/s one missed edge keeps the pointer still for 16 or 17 cycles, so it is
a loss at every phase of the core clock only when ``loss_cycles`` is 16 or
less.

Rate changes
~~~~~~~~~~~~

The frame clocks may change rate between events, that is after every port has
delivered its entry of row ``B + Z - 1`` of the newest event and before the
marked edge of the next trigger. A longer frame period is then timed against
``rejoin_cycles``, which is longer than the new period plus the synchronizer
delay, so it is not a loss. The newest event keeps its rows and is not
flagged, and a mark on the first edge at the new rate is accepted. A trigger
spacing that keeps the engine rule (Registers and event sequencing, Trigger
spacing) leaves at least 11 sample periods of the newest event's rate between
the frame edge of row ``B + Z - 1`` and the next marked edge.

A drop of the rate that comes before the ports have delivered their entries
of row ``B + Z - 1`` is not told apart from a loss. Every admitted port is
declared lost at the first frame period longer than ``loss_cycles``, which
sets ``STATUS.PORT_LOST`` and flags the newest event invalid while it is
allocated, and the data of that event ends there. Each port then accepts the
next mark after one unmarked entry at the new rate, so a mark on the first
edge at the new rate is discarded by every port and that event starts by the
fallback with no rows.

A port that is not admitted is timed against ``rejoin_cycles`` alone. It
decides only when such a port counts as stopped, because the frame clocks may
change rate anywhere between the rows that an event needs and the mark of the
next. A stop of a port that is not admitted is seen only if it lasts
``rejoin_cycles``, and a mark on the first edge after a shorter stop is
accepted.

Stops after the rows of an event
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the rows are in, a port that misses frame edges is declared lost only if
the gap reaches ``rejoin_cycles``. A shorter gap leaves the port admitted, and
its later entries are late by the samples it missed. No window of the newest
event reads those rows. At the next trigger the port shows its mark early and
the other ports are realigned in the gather window. They are reported in
``evt.start_realigned``, so the next event is flagged invalid, although its
data are aligned.

A port that stops for good after its rows are in is declared lost
``rejoin_cycles`` cycles after its last entry became visible. Rows stop
meanwhile, so the entries of the other ports wait in their FIFOs, and no FIFO
fills, because ``rejoin_cycles`` is at most 8 sample periods of the faster
entry. The
loss flags the newest event while it is allocated, as every loss does,
although its rows are complete, and the next event runs without the stopped
port.

Data end
--------

When the admitted set becomes empty after an event has started,
``evt.data_end`` is asserted for one cycle with ``data_end_row`` equal to the
number of the next row. This happens once per event at most, and only for
the newest event. Because rows stop while no port is admitted, the next
marked row also gets this number.

Sample processing
-----------------

Every sample of a port that is in a row passes, in order, the ADC test-pattern
check on its raw value, the offset subtraction and the channel mask:

.. code-block:: text

   sample = chan_mask[ch] ? 0 : sat14(raw - offset[ch])

``raw`` and ``offset[ch]`` are 14-bit two's complement values, and the
difference is formed in 15 bits before ``sat14``. A channel whose port is not
in the row is zero and is not checked.

Offsets are table writes with ``tbl_id == TBL_OFFSET``, ``tbl_index`` the
channel and ``tbl_data[13:0]`` the offset. A write with an index of
``CHANNELS`` or more is ignored. Offsets are zero after a core reset. A write
applies to every row popped in a later cycle.

Test pattern check
~~~~~~~~~~~~~~~~~~

The check runs on every channel of every port in a row, masked channels
included. A mismatch asserts ``pattern_error[ch]`` for one cycle, two cycles
after the row is popped.

.. list-table::
   :header-rows: 1

   * - ``pattern_mode``
     - Pattern
     - Mismatch when
   * - 0
     - off
     - never
   * - 1
     - ramp
     - ``raw != expected``, then ``expected = expected + 1`` modulo 2\ :sup:`14`
   * - 2
     - toggle
     - ``raw != expected``, then ``expected = ~expected``
   * - 3
     - fixed
     - ``raw != pattern_word``

The expected value of a channel is seeded by its first checked sample, which
is the first sample after ``pattern_mode`` changes and the first sample after
the channel's port was absent from a row. In ramp mode the seed sample is not
checked and sets ``expected = raw + 1``. In toggle mode the seed sample is a
mismatch unless it equals ``pattern_word`` or its complement, and it sets
``expected = ~raw``. Fixed mode needs no seed.

Batches
-------

``hbf_ingress`` keeps the newest ``BLOCK_ROWS`` rows for ``hbf_store`` in a
block buffer. Row ``r`` is held in slot ``r mod 16`` until row ``r + 16``
replaces it, so ``data[slot][ch]`` is channel ``ch`` of the newest row whose
number is ``slot`` modulo 16. The rows ``first_row`` to ``first_row + count -
1`` have not been taken yet and form the batch. They are consecutive. The
other slots hold rows already taken, which the store needs to complete the
words of the batch (see "Ring store").

The store asserts ``take`` in its write slot, which is two cycles after each
ring write cycle, and takes the batch as it stands in that cycle, ``count`` =
0 included. A row reaches the buffer two cycles after it is popped, and a row
that reaches it after the take cycle belongs to the next batch. A row is
popped only if the batch, the row in the processing pipeline and the new row
together hold at most ``BATCH_ROWS`` rows. A batch therefore never holds more
than eight rows, so it has at most one row in each bank, and a new row never
replaces a row that a row of the batch still needs to complete its word.
Rows that cannot be popped wait in the FIFOs. At 40 MS/s at most 7.8 rows
arrive per super-frame of 65 cycles, so a backlog drains slowly, by about
0.2 rows per super-frame.

Ring store
----------

Each channel has a ring held in 8 banks. A bank is one single-port RAM of
``BANK_WORDS`` words, and a word holds ``WORD_SAMPLES`` samples of 14 bits.
Row ``r`` is placed in bank ``r mod 8`` at word ``floor(r / 16) mod
BANK_WORDS``, in the low half (bits 13 to 0) when ``floor(r / 8)`` is even and
in the high half (bits 27 to 14) when it is odd. A block of 16 rows that
starts at a multiple of 16 therefore fills one word of every bank, and any 8
consecutive rows occupy one half-word of each bank, so a window that crosses
the end of the ring needs no special case. At the full size a bank is the
macro ``fakeram7_256x32``, and bits 31 to 28 are written as zero. At the
reduced size it is ``fakeram7_64x28``.

The macros have no write mask, so every write stores a whole word. In the
take cycle bank ``b`` is written if the batch has a row ``r`` in it, at word
``floor(r / 16) mod BANK_WORDS``, with the low half from slot ``r mod 8`` and
the high half from slot ``r mod 8 + 8`` of the block buffer. For a row in the
high half the low half is row ``r - 8``, which was taken in this or an
earlier batch, so the word is complete. For a row in the low half the high
half is row ``r - 8`` as well, which does not belong there. That half is
written again with row ``r + 8`` later, but the row of the previous pass that
it held is lost up to 8 rows early. A request in the take cycle is read after
that cycle's write, which covers up to 8 more rows. The banks hold ``16 * BANK_WORDS`` rows (4,096), and the store
counts 16 of them as never readable, so ``RING_DEPTH`` is 4,080 (1,008 at the
reduced size).

The reduced size is built for layout and for tests at that size only. A
window is read at most ``lag + entry_step + 24`` rows behind ``W``, where
``lag`` is the figure of the engine-lag rule of the configuration checker
(Registers and event sequencing, Engine-lag rule). While the engine keeps up
with the rows, ``lag`` is the span from the weighted window starts to the
window ends of every lane inside the aperture, the lanes that the
directivity cutoff removes included, because the readiness bound counts
them, and to the readiness bound of every line that has no counted lane at
that depth. The 24 rows are 5 rows by which the readiness bound can lead the
largest counted window end, 8 rows of a batch committed before the frame
starts, 8 rows of a batch committed between the frame start and its request,
and 3 rows for the spread of one depth sample over the frames of its lines.
The checker refuses an event for which this distance can exceed
``RING_DEPTH``, so at the reduced size it refuses events whose delay span is
within 2,048 rows but whose windows the 1,008-row ring cannot hold. The rule
assumes that result credits never hold the engine, and engine lag from output
backpressure is not bounded by it. An event that is held longer runs, and
lines whose windows have been overwritten are flagged overrun. The tests of
the delay-span rule (``span_limit`` and ``ring_span``) run at full size only.
``CONFIG`` reports ``GROUPS`` and ``ENGINES``, from which software tells the
two builds apart.

The store keeps the committed row ``W``, the number of rows written since the
last core reset (modulo 2\ :sup:`ROW_W`), and the number of valid rows
``V = min(rows written since reset, RING_DEPTH)``. The rows ``W - V`` to
``W - 1`` hold written samples. A ring starts empty after a core reset, and
until it has been filled once the rows ``W - RING_DEPTH`` to ``W - V - 1``
read as zero, so the first event after a reset is not flagged for rows that
precede it. ``ring.committed_row`` shows ``W``. In the take cycle the batch
must start at row ``W``, the banks are written, and ``W`` and ``V`` advance by
``count`` at the end of that cycle, so rows are readable by every request
from the next cycle on.

Every channel group keeps its own copy of ``W``, ``V``, the block counter and
the write slot, and every lane its own copy of the write slot, which selects
the write address and enables of its eight banks. The copies change in the
same cycles and always agree, and those of group 0 drive ``row.take`` and
``ring.committed_row``. They keep the load of each register within its
group, because a single write slot register would drive every bank of the
store.

The read side needs no further copies. Every lane registers its own block
distance, first bank, half and blank count in the request cycle, so the word
addresses and enables of a lane load only its own eight banks. The block
counter of the requests is a registered copy per group, which loads the
address adders of the 16 lanes of its group.

Word addresses are formed without a divide. The store keeps
``floor(W / 16) mod BANK_WORDS`` as a counter, and the word of a requested row
is that counter less the block distance ``floor(W / 16) - floor(R / 16)``,
plus ``BANK_WORDS`` if the result is negative, and one word further, modulo
``BANK_WORDS``, for a tap that crosses into the next block.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - rows arriving per super-frame at 40 MS/s
     - 7.8, against 8 per batch
   * - read cycles per super-frame
     - 64 of 65, 41.0 M line-samples/s per engine against 40 M at 8 lines
   * - row popped to row readable
     - at most 67 cycles, because a row that is in the buffer in the take
       cycle joins that batch
   * - ring margin over the 2,048-sample span
     - 2,032 rows (51 us at 40 MS/s) for the readiness lead, engine lag within
       an event and engine backpressure
   * - block buffer
     - 16 rows of 128 channels, 28,672 flip-flops
   * - bank macros
     - 1,024 of ``fakeram7_256x32`` (256 of ``fakeram7_64x28`` at the
       reduced size)

Window reads
------------

A request names, per lane, the row ``R`` of the window start (the sample
``I - 3`` of the lane's delay). The window is rows ``R`` to ``R + 7``, and tap
``i`` of the response is row ``R + i``. Only lanes with ``req_enable`` set are
read, answered and given a status. Requests arrive only in group cycles of
the ring side.
With ``W`` and ``V`` taken in the request cycle and ``D = d(W, R)``, the
status is the first of these that applies:

.. list-table::
   :header-rows: 1

   * - Priority
     - Status
     - Condition
   * - 1
     - ``RING_DATA_END``
     - ``req_limit_valid`` and ``d(req_limit, R) <= 7``, so the last row of
       the window is at or beyond ``req_limit``
   * - 2
     - ``RING_OVERWRITTEN``
     - ``D > RING_DEPTH``, so row ``R`` is no longer held
   * - 3
     - ``RING_UNWRITTEN``
     - ``D < 8``, so row ``R + 7`` is not yet written
   * - 4
     - ``RING_OK``
     - otherwise

A window with any status other than ``RING_OK`` is blocked. It reads no RAM
word and returns eight zero samples. In a ``RING_OK`` window, tap ``i``
returns zero without a RAM read when ``d(W, R + i) > V`` (a row never written
since reset). The margin in ``RING_DEPTH`` covers the write of the take
cycle, so a window that is ``RING_OK`` in its request cycle returns the rows
it names.

The response is valid ``RING_RSP_LAT`` cycles after the request at the engine
side of ``hbf_xbar``. Of those cycles ``hbf_xbar`` takes one on the request
path and one on the response path, and ``hbf_store`` takes two, one to form
the word addresses and one for the RAM read. A ring write cycle sends no
request, so the banks have no read two cycles later, and that is the store's
write slot.

Crossbar
--------

``sched.ring_k`` is the ``k`` of a group cycle on the ring side, and
``sched.ring_read`` is asserted in group cycles only, so idle and write cycles
carry no request. In group cycle ``k``, engine ``e`` is connected to group
``g = (k + e) mod GROUPS``, and lane ``l`` of the engine reads channel
``16 g + l``. Each group is therefore read by at most one engine per cycle.
With fewer engines than groups, a group that no engine is connected to gets
no request. The response is routed back with the ``k`` of its request.
``committed_row`` is passed to every engine unchanged.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Core cycles
   * - row popped
     - ``evt.start`` of a marked row
     - 1
   * - row popped
     - ``pattern_error``
     - 2
   * - row popped
     - row held in the batch
     - 2
   * - take
     - rows readable (``committed_row``)
     - 1
   * - request at the engine side
     - response at the engine side
     - ``RING_RSP_LAT``

Configuration limits
--------------------

The FIFO of 16 entries absorbs the pauses of the row pops, and the following
limits keep it from filling. ``T`` is the sample period in core cycles
(8.33 at 40 MS/s, 33.3 at 10 MS/s).

.. list-table::
   :header-rows: 1

   * - Setting
     - Limit
   * - ``gather_cycles``
     - at least the skew in core cycles plus ``SYNC_STAGES + 4``, and at most
       ``4 T``
   * - ``loss_cycles``
     - more than ``T + SYNC_STAGES + 2``, and at most ``8 T``
   * - trigger spacing
     - at least 32 sample periods

A gather window that is too short leaves late ports missing from the marked
row. One that is long holds the rows back, and at 40 MS/s the backlog drains
slowly. A loss timeout that is too long lets the other ports' FIFOs fill, and
they are then declared lost through the gap bit. A single setting of 16 for
``gather_cycles`` covers a skew of a quarter period at every rate.

``rejoin_cycles`` has no setting of its own. The sequencer forms it from the
``loss_cycles`` and the rates of the newest entry and the next (Registers and
event sequencing, Data end and loss), more than ``T + SYNC_STAGES + 2`` at
both rates and at most ``8 T`` at the faster one.
