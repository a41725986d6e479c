DRAM interface
==============

``hbf_out`` writes the beamformed lines of every event into frame buffers in
DRAM through the 128-bit AXI4 master. Samples are gathered per line into
64-byte blocks, and each block is written with one burst. The first angle of a
compound set writes its blocks directly. Every later angle reads the block,
adds its own samples and writes the sum back. Each line also has a 64-byte
header that is merged by the same read-modify-write. When the last event of a
frame has all its write responses, a descriptor is written to a ring that
software consumes.

All multi-byte values are little-endian. A block holds 16 words of 32 bits,
and word ``i`` of a block sits at byte offset ``4 i``. Beat ``b`` of a burst
carries words ``4 b`` to ``4 b + 3``, with word ``4 b`` in bits 31 to 0.

Frame buffers
-------------

The frame buffers form a ring of ``N = glb.fb_slots`` slots, and the
descriptor ring has the same ``N`` entries. A frame that is accepted takes the
next entry ``e`` of the descriptor ring and buffer slot ``e`` with it. Line
``L = line_base + line`` of an event is placed in the slot of its frame.

.. list-table::
   :header-rows: 1

   * - Item
     - Byte address
   * - buffer slot ``e``
     - ``fb_base + e * fb_slot_stride``
   * - line header of line ``L``
     - ``fb_base + e * fb_slot_stride + L * fb_line_stride``
   * - sample block ``k`` of line ``L``
     - ``fb_base + e * fb_slot_stride + L * fb_line_stride + 64 (k + 1)``
   * - descriptor entry ``e``
     - ``desc_base + 64 e``

Sample block ``k`` holds depth samples ``16 k`` to ``16 k + 15``, with sample
``n`` in word ``n mod 16``. Addresses are formed modulo 2^40.

Software must keep these rules, and the results are undefined otherwise:

* ``fb_base``, ``fb_slot_stride``, ``fb_line_stride`` and ``desc_base`` are
  multiples of 64.
* ``fb_line_stride`` is at least ``64 (1 + ceil(samples / 16))`` for the
  longest line, and ``fb_slot_stride`` is at least
  ``fb_line_stride * (L_max + 1)``.
* ``N`` is 2 to 63.
* The other ``glb`` fields of the output are changed only while no event is in
  flight. ``desc_read_index`` can be written at any time.

Sample words
------------

A sample word is the stream's data word. An RF word is the 24-bit RF sample
sign-extended to 32 bits. An I/Q word holds I in bits 15 to 0 and Q in bits
31 to 16, each a 16-bit signed value. The format of a line follows
``out_iq`` of its event.

A direct write (angle 0) stores the words as they arrive. When a line ends in
the middle of a block, that last partial block is still written whole. Its
words past the end of the line are written as zero on a direct write and are
added as zero on a compounding write.

Stream input
------------

The unit takes at most one stream word per cycle. Samples are gathered in a
buffer that holds two blocks of every line, and up to 64 blocks and headers
can wait between that buffer and their write responses. ``strm.ready`` is held
low while the next sample of a line would overwrite a block that is still
waiting. Backpressure never drops or reorders a word.

Compounding
-----------

An event whose ``angle`` is 0 writes its blocks and headers directly. An event
whose ``angle`` is not 0 reads every block and header it touches, merges them
with its own data and writes the result back. No other state decides the mode,
so an event with a nonzero angle always compounds onto the current content of
the buffer.

Each sample word is merged with the old word at the same position:

.. list-table::
   :header-rows: 1

   * - Event format
     - Result word
   * - RF (``out_iq`` = 0)
     - ``sext32(sat24(sext(old[23:0]) + sext(new[23:0])))``
   * - I/Q (``out_iq`` = 1)
     - ``{sat16(old[31:16] + new[31:16]), sat16(old[15:0] + new[15:0])}``

``sat24`` and ``sat16`` clamp the exact sum to the signed range of 24 and 16
bits. Bits 31 to 24 of the old RF word are ignored, and the result is always
sign-extended. Blocks that a later angle does not reach, because its line is
shorter, keep their content.

Line header
-----------

Block 0 of every line is its header. Words 5 to 15 are written as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Value written by the event
     - Merge when compounding
   * - 0
     - 10:0
     - ``line``
     - ``L``
     - replaced
   * - 0
     - 31:16
     - ``frame``
     - bits 15 to 0 of the frame number
     - replaced
   * - 1
     - 14:0
     - ``samples``
     - real sample count of the line (``depth`` of ``STRM_LINE_END``)
     - larger of old and new
   * - 1
     - 16
     - ``iq``
     - ``out_iq``
     - replaced
   * - 1
     - 29:24
     - ``angles``
     - ``angles`` of the event
     - replaced
   * - 2
     - 31:0
     - ``angle_mask``
     - ``1 << angle``
     - OR
   * - 3
     - 4:0
     - ``flags``
     - line flags of ``STRM_LINE_END`` (bit 4 ``read_error``, 3
       ``unwritten``, 2 ``overrun``, 1 ``ended_early``, 0 ``invalid``), with
       ``read_error`` also set as described under Errors
     - OR
   * - 4
     - 15:0
     - ``trigger``
     - ``trigger_count`` of the event
     - replaced
   * - 4
     - 21:16
     - ``seq_index``
     - ``seq_index`` of the event
     - replaced
   * - 4
     - 28:24
     - ``angle``
     - ``angle`` of the event
     - replaced

Bits not listed are written as zero. The header of a line is written after the
last sample block of the same line and event, so ``samples`` and ``flags``
describe every angle merged so far.

Frames
------

A frame is the sequence of events from one with ``frame_first`` set to the
next one with ``frame_last`` set. An event with both set is a frame of its
own. Every frame that starts is given the next frame number, a 32-bit count
that starts at 0 after reset and that also counts dropped frames, so a gap in
the numbers shows a drop.

The descriptor ring and the buffer ring are shared with software through two
indices that both run from 0 to ``N - 1``:

* the write index ``W`` (``out_desc_write_index``), the entry after the last
  descriptor written,
* the read index ``R`` (``glb.desc_read_index``), the entry after the last
  descriptor that software has consumed.

Entries from ``R`` up to but excluding ``W`` are owned by software, together
with their buffer slots. Software consumes descriptors in order and must never
move ``R`` past ``W``. Equal indices mean that software owns nothing, so at
most ``N - 1`` entries are ever in use.

A frame reserves its entry when its first event is taken from the stream. Let
``U = (W - R) mod N`` be the entries software owns and ``V`` the entries
reserved by frames whose descriptor has not yet been written. The frame is
accepted when ``U + V < N - 1``. It then reserves entry ``(W + V) mod N`` and
its buffer slot, and ``V`` grows by one. ``V`` shrinks by one, and ``W``
advances by one, when the descriptor's write response arrives.

A frame's descriptor is written after ``STRM_EVENT_END`` of its last event has
been taken and every block and header write of the frame has its response. The
descriptor is the only write to its entry, and it is written directly.
``out_desc_written`` pulses for one cycle when its write response arrives, and
``out_desc_write_index`` shows the new ``W`` from that cycle on. Descriptors
are written in frame order.

Descriptor
----------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - ``frame``
     - frame number
   * - 1
     - 5:0
     - ``slot``
     - buffer slot, equal to the entry index
   * - 1
     - 15:8
     - ``events``
     - events of the frame taken from the stream, skipped events included,
       modulo 256
   * - 1
     - 26:16
     - ``line_span``
     - largest ``L`` of any line end in the frame plus one, 0 if none
   * - 2
     - 0
     - ``write_error``
     - a block or header write of the frame had an error response
   * - 2
     - 1
     - ``incomplete``
     - the frame misses an event of the stream (see below). A trigger
       skipped for lack of a context is not in the stream and does not set
       it.
   * - 2
     - 2
     - ``invalid_lines``
     - at least one line end of the frame had a nonzero flag
   * - 3
     - 15:0
     - ``invalid_count``
     - line ends of the frame with a nonzero flag, modulo 2^16
   * - 4
     - 15:0
     - ``first_trigger``
     - ``trigger_count`` of the frame's first event
   * - 4
     - 21:16
     - ``first_seq_index``
     - ``seq_index`` of the frame's first event
   * - 5
     - 15:0
     - ``last_trigger``
     - ``trigger_count`` of the frame's last event
   * - 5
     - 21:16
     - ``last_seq_index``
     - ``seq_index`` of the frame's last event

Words 6 to 15 and bits not listed are written as zero. The flags counted in
``invalid_lines`` and ``invalid_count`` are those of ``STRM_LINE_END``. Read
errors are reported in the line headers only.

Dropped and incomplete frames
-----------------------------

The frame rules are applied in stream order when ``STRM_EVENT_START`` of each
event is taken, using ``frame_first``, ``frame_last`` and ``skipped`` of its
context:

#. An event with ``frame_first`` set first closes a frame that is still open.
   That frame is flagged ``incomplete`` and its descriptor is written as if
   its last event had ended there.
#. The event with ``frame_first`` then starts a new frame and takes the next
   frame number. The frame is dropped if the event is skipped or if no entry
   is free. A dropped frame reserves nothing, pulses ``out_frame_dropped``
   once and writes nothing to DRAM.
#. An event without ``frame_first`` belongs to the open frame. When no frame
   is open (the frame was dropped, or none was started) the event is
   discarded and writes nothing.
#. A skipped event that belongs to an open frame flags it ``incomplete``.
   When that event is the frame's last, the descriptor is still written.

A discarded or skipped event still has its context released. Note that a
compound set whose angle-0 event was skipped compounds its later angles onto
the old buffer content. Its frame is flagged ``incomplete``, and the content
of the affected lines is undefined.

AXI4 usage
----------

Every transfer is one 64-byte block.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``awid``, ``arid``
     - 0
   * - ``awlen``, ``arlen``
     - 3 (4 beats)
   * - ``awsize``, ``arsize``
     - 4 (16 bytes)
   * - ``awburst``, ``arburst``
     - 1 (INCR)
   * - ``awcache``, ``arcache``
     - 0011 (normal, non-cacheable, bufferable)
   * - ``awprot``, ``arprot``
     - 000
   * - ``wstrb``
     - all ones

Addresses are 64-byte aligned, so no burst crosses a 4 KB boundary. At most 16
read bursts and at most 16 write bursts are outstanding. A read is outstanding
from its address handshake to its last data beat, and a write from its address
handshake to its response. The data beats of a write are never presented
before its write address. ``rready`` and ``bready`` are high from the second
cycle after reset on, because every response already has room reserved.

Ordering and hazards
--------------------

Blocks and headers are issued in stream order. Read addresses are issued in
that order, write addresses in that order, and because each direction uses one
ID, responses return in the same order.

A compounding read may meet an earlier write of the same block that has not
yet had its response. This is the normal case when a line is short and the
next angle reaches a block before the previous angle's write has completed,
and it is also the case when an earlier read of the block is still waiting for
a late response. The read is then held until the response of the newest
earlier write of that block has arrived, and not for the responses of writes
to other blocks. The read therefore always returns the data of every earlier
write to the block, and each angle is added exactly once. Later blocks wait
behind the held read, because reads are issued in order.

Two writes of the same block are issued in stream order and complete in that
order. A direct write never passes an earlier read of the same block, because
writes are issued in order and the earlier read's write comes first.

Errors
------

A read burst with any beat answered SLVERR or DECERR is treated as if the old
block were all zero, and the merge is done against zero. ``out_read_error``
pulses once for that burst. The ``read_error`` flag is set in the header of
the line when the failed read was one of the line's sample blocks of the same
event or its header.

A write with an error response pulses ``out_write_error``. When it was a block
or header write, the ``write_error`` flag of the frame's descriptor is set. An
error response to a descriptor write pulses ``out_write_error`` and advances
``W`` as usual. Neither kind of error stops the stream or changes the order of
later transfers.

Context release
---------------

``release_valid`` pulses for one cycle with ``release_ctx`` when an event's
``STRM_EVENT_END`` has been taken and every block and header write of that
event has its response. Contexts are released in stream order, one per event,
including skipped and discarded events. A descriptor write is not waited for.

Status signals
--------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``release_valid``, ``release_ctx``
     - context released, one-cycle pulse
   * - ``out_read_error``
     - read burst with an error response, one-cycle pulse
   * - ``out_write_error``
     - write with an error response, one-cycle pulse
   * - ``out_frame_dropped``
     - frame dropped, one-cycle pulse
   * - ``out_desc_written``
     - descriptor written, one-cycle pulse
   * - ``out_desc_write_index``
     - write index ``W``

Reset
-----

``rst_n`` clears the unit. After reset ``W``, ``V`` and the frame number are 0
and no frame is open. Software must set ``R`` to 0 at the same time. While
``rst_n`` is low, every AXI valid and ready output is low, the first cycle
included. ``strm.ready`` is low from the first edge that samples ``rst_n`` low
and rises in the second cycle after reset ends. A word offered to ``hbf_out``
at that first edge is dropped by both ``hbf_iq`` and ``hbf_out``, because the
edge resets both. A reset with
transfers outstanding abandons them, so the slave must be reset with the unit.
