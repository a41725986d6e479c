Registers and event sequencing
==============================

Software programs the block through an AXI4-Lite slave with a 16-bit byte
address and 32-bit data. The space holds the control and status registers, six
write-only coefficient and position tables, and the shadow copy of the event
sequence table. ``hbf_ctl`` decodes the space, broadcasts table writes to the
units that keep their own copies, runs the event sequencer and the
configuration checker, and drives the interrupt. The C header ``sw/hbf_regs.h``
carries every offset, field and code given here.

Bus
---

Addresses are byte addresses and every register is one aligned 32-bit word.
Address bits 1 and 0 are ignored, as are ``AWPROT`` and ``ARPROT``. The slave
handles one write and one read at a time, and the two run independently.

A write is accepted when ``AWVALID`` and ``WVALID`` are both high, in the same
cycle, with ``AWREADY`` and ``WREADY`` raised together. The write takes effect
at the clock edge at which ``BVALID`` rises, which is two cycles after the
handshake. A read is accepted with ``ARREADY``. Its data are sampled in the
cycle after the handshake, and ``RVALID`` rises two cycles after the handshake
for a register or three cycles after it for the event table. A read answered
``SLVERR`` returns two cycles after the handshake, in the event table window
too. A new request is accepted only after the previous response of the same
direction has been taken.

An access to an unmapped address gets ``SLVERR`` and has no side effect. A read
of an unmapped address returns zero. Writes to read-only registers are ignored
and answered ``OKAY``. Read-write registers honour ``WSTRB`` byte by byte, and
a write-one-to-clear register clears only bits in enabled bytes. Table and
event-table writes ignore ``WSTRB`` and write the whole word, because the
tables are held in RAMs without a write mask.

When a read and a write of the same address are accepted in the same cycle, the
read returns the value from before the write.

Register map
------------

Offsets are relative to the block base. Access types are RO (read-only), RW
(read-write), W1C (write one to clear) and W1S (write one to start, reads as
zero). Unlisted bits read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 58

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x48424600
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000 (major 1 in bits 31:16, minor 0)
   * - 0x0008
     - ``CONFIG``
     - RO
     - build sizes ``GROUPS``, ``ENGINES``, ``SLOTS``, ``CONTEXTS``
   * - 0x0010
     - ``CTRL``
     - RW, W1S
     - enable and swap request
   * - 0x0014
     - ``STATUS``
     - W1C
     - event bits
   * - 0x0018
     - ``IRQ_MASK``
     - RW
     - interrupt enable per ``STATUS`` bit
   * - 0x0020
     - ``PATTERN``
     - RW
     - ADC test pattern mode and word
   * - 0x0024
     - ``TIMING``
     - RW
     - gather window and default loss timeout
   * - 0x0030
     - ``FB_BASE_LO``
     - RW
     - frame buffer base, bits 31:0
   * - 0x0034
     - ``FB_BASE_HI``
     - RW
     - frame buffer base, bits 39:32 in bits 7:0
   * - 0x0038
     - ``FB_SLOT_STRIDE``
     - RW
     - bytes between frame buffer slots
   * - 0x003C
     - ``FB_LINE_STRIDE``
     - RW
     - bytes between lines, bits 23:0
   * - 0x0040
     - ``FB_SLOTS``
     - RW
     - frame buffer and descriptor ring entries, bits 5:0
   * - 0x0044
     - ``DESC_BASE_LO``
     - RW
     - descriptor ring base, bits 31:0
   * - 0x0048
     - ``DESC_BASE_HI``
     - RW
     - descriptor ring base, bits 39:32 in bits 7:0
   * - 0x004C
     - ``DESC_READ_INDEX``
     - RW
     - software's read index of the descriptor ring, bits 5:0
   * - 0x0050
     - ``DESC_WRITE_INDEX``
     - RO
     - last ``out_desc_write_index`` reported by ``hbf_out``, bits 5:0
   * - 0x0060
     - ``SEQ_LEN``
     - RW
     - length of the shadow sequence, bits 6:0
   * - 0x0064
     - ``SEQ_STATUS``
     - RO
     - active sequence length, pointer and table state
   * - 0x0070
     - ``SWAP_STATUS``
     - RO
     - checker and swap state, result, event index and reason
   * - 0x0074
     - ``SWAP_TRIGGER``
     - RO
     - trigger count at which the last accepted table took effect
   * - 0x0078
     - ``CHECK_SPAN``
     - RO
     - largest delay span met by the checker and its entry
   * - 0x0080
     - ``TRIGGER_COUNT``
     - RO
     - triggers counted since reset
   * - 0x0084
     - ``SKIP_COUNT``
     - RO
     - skipped triggers
   * - 0x0088
     - ``DROP_COUNT``
     - RO
     - frames dropped by ``hbf_out``
   * - 0x008C
     - ``FRAME_COUNT``
     - RO
     - frame descriptors written by ``hbf_out``
   * - 0x0090
     - ``CTX_STATE``
     - RO
     - context and sequencer state
   * - 0x0094
     - ``ENGINE_STATE``
     - RO
     - engine progress
   * - 0x00A0 + 4n
     - ``CHAN_MASK[n]``
     - RW
     - channel mask, channel ``32n + i`` in bit ``i``, n = 0 to 3
   * - 0x00B0 + 4n
     - ``PATTERN_CHAN[n]``
     - W1C
     - test pattern mismatch, channel ``32n + i`` in bit ``i``, n = 0 to 3
   * - 0x00D0
     - ``HOLD_DELAY``
     - RO
     - predicted start delay of the newest bound event, core cycles, bits
       23:0 (`Trigger hold-off`_)
   * - 0x00D4
     - ``FIGURE_INDEX``
     - RW
     - entry and copy whose hold-off figures ``FIGURE_*`` show
   * - 0x00D8
     - ``FIGURE_ENGINE``
     - RO
     - engine time of the selected entry, core cycles, bits 23:0
   * - 0x00DC
     - ``FIGURE_HEADROOM``
     - RO
     - headroom of the selected entry, core cycles, bits 23:0
   * - 0x00E0
     - ``FIGURE_TERMS``
     - RO
     - preparation term and change time of the selected entry
   * - 0x00E4
     - ``FIGURE_REACH``
     - RO
     - reach of the selected entry, rows, bits 16:0

Counters are 32 bits wide, wrap at 2^32 and are cleared only by reset. In a
build with fewer than 128 channels, the bits of ``CHAN_MASK`` and
``PATTERN_CHAN`` above the last channel read as zero and ignore writes.

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 12 40

   * - Register
     - Field
     - Bits
     - Reset
     - Meaning
   * - ``CONFIG``
     - ``groups``
     - 7:0
     - build
     - channel groups of 16
   * -
     - ``engines``
     - 15:8
     - build
     - beam engines
   * -
     - ``slots``
     - 23:16
     - 4
     - lines per engine
   * -
     - ``contexts``
     - 31:24
     - 4
     - contexts
   * - ``CTRL``
     - ``enable``
     - 0
     - 0
     - allows allocation and trigger binding (``glb.enable``)
   * -
     - ``swap``
     - 1
     - 0
     - writing 1 requests a swap, reads as 0
   * - ``PATTERN``
     - ``mode``
     - 1:0
     - 0
     - 0 off, 1 ramp, 2 toggle, 3 fixed (``glb.pattern_mode``)
   * -
     - ``word``
     - 29:16
     - 0
     - ``glb.pattern_word``
   * - ``TIMING``
     - ``gather``
     - 7:0
     - 16
     - ``glb.gather_cycles``, core cycles
   * -
     - ``loss``
     - 15:8
     - 48
     - ``glb.loss_cycles``, core cycles, used before the first event
   * - ``SEQ_STATUS``
     - ``length``
     - 6:0
     - 0
     - length of the active sequence
   * -
     - ``pointer``
     - 13:8
     - 0
     - entry of the active table that is staged or allocated next
   * -
     - ``valid``
     - 16
     - 0
     - an accepted table is active
   * -
     - ``bank``
     - 17
     - 0
     - RAM bank holding the active copy
   * -
     - ``staged``
     - 18
     - 0
     - the next entry has been copied and waits for a free context
   * - ``SWAP_STATUS``
     - ``checking``
     - 0
     - 0
     - the checker is walking the shadow copy
   * -
     - ``pending``
     - 1
     - 0
     - accepted, not yet in effect
   * -
     - ``result``
     - 5:4
     - 0
     - result of the last request: 0 none, 1 accepted, 2 refused
   * -
     - ``index``
     - 13:8
     - 0
     - entry that failed on refusal, 0 after an acceptance
   * -
     - ``reason``
     - 19:16
     - 0
     - reason code on refusal, 0 after an acceptance
   * - ``CTX_STATE``
     - per context c
     - 4c+3:4c
     - 0
     - bit 0 allocated, 1 triggered, 2 skipped, 3 invalid
   * -
     - ``next``
     - 17:16
     - 0
     - next context to allocate
   * -
     - ``newest``
     - 19:18
     - 0
     - newest triggered context
   * -
     - ``newest_valid``
     - 20
     - 0
     - the newest triggered context is still allocated
   * -
     - ``waiting``
     - 21
     - 0
     - an allocated context waits for its trigger
   * -
     - ``pending``
     - 22
     - 0
     - the newest triggered context has not been started by every engine
   * -
     - ``prep``
     - 25:24
     - 0
     - ``prep_ctx``
   * -
     - ``prep_valid``
     - 26
     - 0
     - ``prep_valid``
   * - ``ENGINE_STATE``
     - per engine e
     - 4e+3:4e
     - 0
     - bits 1:0 ``eng_ctx``, bit 2 started the newest context, bit 3
       ``eng_busy``
   * - ``FIGURE_INDEX``
     - ``entry``
     - 5:0
     - 0
     - entry of the table
   * -
     - ``shadow``
     - 8
     - 0
     - 1 selects the shadow copy, 0 the active copy
   * - ``FIGURE_TERMS``
     - ``prep``
     - 11:0
     - 0
     - preparation term ``Q``, core cycles
   * -
     - ``change``
     - 25:16
     - 0
     - change time ``W``, core cycles

A write to ``CTRL`` sets ``enable`` from bit 0, so a swap request must be
written together with the current enable value. Every other read-write register
resets to zero. ``CTRL.enable`` is ``glb.enable``, and the remaining fields of
``global_cfg_t`` are taken from the registers of the same name.

Status and interrupt
--------------------

A ``STATUS`` bit is set by a one-cycle cause and stays set until software
writes one to it. When a cause sets a bit in the same cycle as a write clears
it, the bit stays set. ``irq`` is the OR of ``STATUS & IRQ_MASK``, registered,
so it rises one cycle after the status bit and falls one cycle after the last
enabled bit is cleared.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set by
   * - 0
     - ``PATTERN_ERROR``
     - any bit of ``pattern_error``, which also sets the channel's
       ``PATTERN_CHAN`` bit
   * - 1
     - ``PORT_LOST``
     - any bit of ``evt.port_lost``
   * - 2
     - ``REALIGNED``
     - a trigger with any bit of ``start_realigned``
   * - 3
     - ``SKIPPED``
     - a skipped trigger
   * - 4
     - ``SWAP_REFUSED``
     - the checker refusing a swap
   * - 5
     - ``SWAP_DONE``
     - the first trigger counted for the new table
   * - 6
     - ``FRAME_WRITTEN``
     - ``out_desc_written``
   * - 7
     - ``FRAME_DROPPED``
     - ``out_frame_dropped``
   * - 8
     - ``READ_ERROR``
     - ``out_read_error`` (DRAM read error response)
   * - 9
     - ``WRITE_ERROR``
     - ``out_write_error`` (DRAM write error response)
   * - 10
     - ``PORT_MISSING``
     - a trigger whose marked row lacks a port with an unmasked channel

The status causes are taken whether or not ``CTRL.enable`` is set, except those
that come from a trigger, because triggers are ignored while the block is
disabled.

Tables
------

Each table is a window of word addresses. A write to word ``i`` of a window is
broadcast on ``tbl_valid``, ``tbl_id``, ``tbl_index`` and ``tbl_data`` for one
cycle, the cycle in which ``BVALID`` rises, with ``tbl_index`` = ``i`` and
``tbl_data`` the whole written word. There is no backpressure. The units keep
their own copies, so the table windows are write-only and read as zero. A word
beyond a table's size is unmapped. ``TBL_INTERP`` holds two sets of 136 words
with a set stride of 256 words, so its words 136 to 255 and 392 to 1023 are
unmapped and get ``SLVERR`` like any other unmapped address.

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 58

   * - Table
     - Offset
     - Words
     - Index and format
   * - ``TBL_INTERP``
     - 0x1000
     - 2 x 136
     - ``set * 256 + row * 8 + tap`` (set 0 or 1, row 0 to 16), bits 15:0
       signed Q1.14
   * - ``TBL_WINDOW``
     - 0x2000
     - 256
     - window index, bits 15:0 unsigned, 1.0 is 0x8000
   * - ``TBL_OFFSET``
     - 0x3000
     - ``CHANNELS``
     - channel, bits 13:0 signed
   * - ``TBL_PROBE``
     - 0x4000
     - 16
     - ``probe * 4 + field``: 0 kind (``probe_kind_e``), 1 element count
       (1 to 128), 2 pitch and 3 convex radius (1/8 um)
   * - ``TBL_IQ``
     - 0x5000
     - 256
     - ``set * 64 + tap``, bits 15:0 signed
   * - ``TBL_ELEMENT``
     - 0x6000
     - 2048
     - ``probe * 512 + element * 4 + field``: 0 x and 1 z (24-bit signed,
       1/8 um, sign-extended to 32 bits), 2 normal x and 3 normal z (Q1.15)

A table write takes effect in a unit for the samples that unit processes after
the broadcast. No order against the pipeline is promised, so tables should be
written while no context is allocated.

``TBL_INTERP`` is the exception, because every frame uses the set that its
context selects (``interp_set``). A write to set ``k`` affects only frames
whose context selects ``k``. Writing a set that no allocated context selects
is safe and applies to every frame started later, so a set can be loaded
while events that select the other set run, and a later event-table swap can
then move to it. Writing a set that an allocated context selects gives
undefined output for that context.

Register writes, the channel mask
included, reach the units at the clock edge at which ``BVALID`` rises and are
seen by them at once.

Event table
-----------

The event sequence table has 64 entries of ``event_cfg_t`` in an active and a
shadow copy, held in two RAM banks of 1,024 words. Software writes and reads
the shadow copy only, at offset 0x8000. Entry ``e`` occupies 16 words, and word
``w`` is at ``0x8000 + 64 e + 4 w``. Words 13 to 15 are stored and read back
but not used. Sequence length is set in ``SEQ_LEN`` (1 to 64) and belongs to
the shadow copy. While ``SWAP_STATUS.checking`` or ``pending`` is set, every
access to the event table window gets ``SLVERR`` and has no effect, because the
shadow bank is in use by the checker or the sequencer.

.. list-table::
   :header-rows: 1
   :widths: 8 10 22 60

   * - Word
     - Bits
     - Field
     - Format and range
   * - 0
     - 5:0
     - ``lines``
     - lines of the event, 1 to ``ENGINES * SLOTS``
   * -
     - 9:8
     - ``probe``
     - probe of the element and probe tables, 0 to 3
   * -
     - 13:12
     - ``tx_mode``
     - 0 focused, 1 plane, 2 diverging
   * -
     - 16
     - ``frame_first``
     - first event of a frame
   * -
     - 17
     - ``frame_last``
     - last event of a frame
   * -
     - 18
     - ``out_iq``
     - 1 for I/Q output, 0 for RF
   * -
     - 31:24
     - ``loss_cycles``
     - port loss timeout while the event is the newest, core cycles
   * - 1
     - 14:0
     - ``samples``
     - depth samples per line, 1 to 16384
   * -
     - 31:16
     - ``fs_khz``
     - sample rate in kHz, 10000 to 40000
   * - 2
     - 7:0
     - ``fnum``
     - f-number, unsigned Q3.5, 16 to 128 (0.5 to 4)
   * -
     - 12:8
     - ``decim``
     - I/Q decimation, 1 to 16
   * -
     - 22:16
     - ``iq_taps``
     - I/Q filter taps, 1 to 64
   * -
     - 25:24
     - ``iq_set``
     - I/Q coefficient set
   * -
     - 26
     - ``interp_set``
     - interpolator table set, 0 or 1
   * - 3
     - 11:0
     - ``sound_mps``
     - speed of sound, m/s
   * -
     - 31:16
     - ``dir_cos``
     - directivity cutoff, cosine of the angle, Q1.15
   * - 4
     - 15:0
     - ``line_pos0``
     - line origin of line 0, element index, signed Q8.8
   * -
     - 31:16
     - ``line_pos_step``
     - origin step per line, signed Q8.8
   * - 5
     - 15:0
     - ``steer0``
     - steering of line 0, signed, 2^-14 rad
   * -
     - 31:16
     - ``steer_step``
     - steering step per line, signed, 2^-14 rad
   * - 6
     - 23:0
     - ``tx_origin_x``
     - transmit origin, signed, 1/8 um
   * - 7
     - 23:0
     - ``tx_source_x``
     - virtual source x, signed, 1/8 um
   * - 8
     - 23:0
     - ``tx_source_z``
     - virtual source z, signed, 1/8 um
   * - 9
     - 15:0
     - ``tx_angle``
     - plane wave angle, signed, 2^-14 rad
   * -
     - 31:16
     - ``delay_offset``
     - added to every applied delay, signed, 1/16 sample
   * - 10
     - 31:0
     - ``nco_step``
     - mixer phase step per sample, fraction of a turn
   * - 11
     - 4:0
     - ``rf_shift``
     - RF output shift
   * -
     - 12:8
     - ``iq_shift``
     - I/Q output shift
   * - 12
     - 4:0
     - ``angle``
     - angle index within the compound set
   * -
     - 13:8
     - ``angles``
     - angles in the compound set
   * -
     - 25:16
     - ``line_base``
     - frame line of the event's line 0

Each unit defines the use of its own fields. ``hbf_ctl`` only checks the ranges
given below, stores the fields and passes them on in ``ctx_cfg``.

Configuration checker
---------------------

Setting ``CTRL.swap`` while ``SWAP_STATUS.checking`` and ``pending`` are both
clear starts the checker and sets ``checking``. The value of ``SEQ_LEN`` is
taken at that moment. A swap request while either bit is set is ignored.

The checker walks the shadow copy twice. The first walk tests the length and
then reads words 0, 1 and 2 of entries 0 to ``SEQ_LEN - 1`` in order, applying
rules 1 to 9 below. It stops at the first entry that breaks one of them. The
second walk applies the delay-span rule (code 10) and the engine-lag rule
(code 11) to every entry before that one, or to every entry when the first
walk found none, in increasing order, and stops at the first entry that
breaks either. The swap is refused with the index of the lowest entry that
breaks a rule and the lowest reason code that applies to that entry.
Otherwise it is accepted. The first walk takes ``3 * SEQ_LEN + 8`` cycles,
and the second walk's time is given under `Walk time`_.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Name
     - Refused when
   * - 1
     - ``SEQ_LEN``
     - ``SEQ_LEN`` is 0 or above 64 (index 0)
   * - 2
     - ``LINES``
     - ``lines`` is 0 or above ``ENGINES * SLOTS``
   * - 3
     - ``RATE``
     - ``ceil(lines / ENGINES) * fs_khz`` is above 40,984
   * - 4
     - ``SAMPLES``
     - ``samples`` is outside 1 to 16384
   * - 5
     - ``FS``
     - ``fs_khz`` is outside 10000 to 40000
   * - 6
     - ``FNUM``
     - ``fnum`` is outside 16 to 128
   * - 7
     - ``DECIM``
     - ``decim`` is outside 1 to 16
   * - 8
     - ``TAPS``
     - ``iq_taps`` is outside 1 to 64
   * - 9
     - ``TX_MODE``
     - ``tx_mode`` is 3
   * - 10
     - ``SPAN``
     - the bound on the delay span of the event exceeds 2,048 samples
       (`Delay-span rule`_)
   * - 11
     - ``LAG``
     - an engine at its full rate can fall so far behind the ring that a
       window is overwritten before it is read (`Engine-lag rule`_)

The rate limit is the engines' frame rate, f_core x 64/65 / 8 with f_core = 333
MHz, in kHz and rounded down. It is the same at both sizes, because a frame is
8 cycles at both. It is the ``RATE_LIMIT_KHZ`` parameter of ``hbf_ctl``.
``decim`` and ``iq_taps`` are checked whether or not ``out_iq`` is set.

A refusal sets ``STATUS.SWAP_REFUSED`` and leaves the shadow copy and the
active copy unchanged. An acceptance sets ``pending``. The largest span met by
the second walk is reported in ``CHECK_SPAN``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Bits
     - Contents
   * - 0x0078
     - ``CHECK_SPAN``
     - 15:0
     - largest ``span(n)`` of the last request, over every interval end the
       second walk evaluated up to and including the interval at which it
       stopped, saturated to 65535, or 0 when no interval had a weighted line
   * -
     -
     - 21:16
     - lowest entry at which that value was met

``CHECK_SPAN`` is read-only and resets to zero. It is cleared when the second
walk starts, which it does for every request, and holds its value from the end
of the walk until the next request. It is not valid while
``SWAP_STATUS.checking`` is set.

Delay-span rule
~~~~~~~~~~~~~~~

Every ring holds 2,048 samples of delay span plus a margin, so every window
that the lanes of one event read at one depth sample must lie within 2,048
rows. The checker bounds that span from above with its own fixed-point
geometry. It uses the event's words 0 to 9, the probe table and the element
positions and normals of the event's probe, and these tables must not be
written while ``SWAP_STATUS.checking`` is set. The checker keeps its own copy
of them from the table broadcast. A reset returns its probe table to kind
linear, 2 elements, pitch 1 and radius 0, as in ``hbf_geom``, so both tables
must be written again before the next request. The verdict is specified for
entries within the limits of the delay computation (Delay computation,
Limits) and for element tables that follow the probe kind, that is, linear
and phased elements all at the ``z`` of element 0 with the normal (0, 1), and
convex elements on the probe's circle with radial normals. For other entries
it is not specified.

The notation is that of the delay computation and of the lane pages: ``>>`` is
an arithmetic shift right, ``isqrt(x)`` is the largest integer whose square
does not exceed ``x``, and every other operation is exact. Distances are in
2^-10 u, the coordinate unit of the delay computation, so one sample of delay
is 2^14.

For the entry's probe, ``E`` is the element count with values above 128 taken
as 128, and ``M = min(E, CHANNELS)`` is the number of elements that hold
lanes, as in the line setup (Delay computation, Line setup). The element sets
below lie in ``0`` to ``M - 1``, while the aperture terms keep ``E`` because
the half-width of ``hbf_apod`` saturates at half the whole array. ``Ex(i)``
and ``Ez(i)`` are the scaled element positions, ``Cz`` is ``X(-radius)`` and
``Tx``, ``Sx`` and ``Sz`` are the scaled transmit origin and virtual source
(Delay computation, Event constants and Transmit). Every line ``l`` of the
event has the origin ``Ox``, ``Oz``, the direction ``dx``, ``dz``, ``n2 = dx^2
+ dz^2`` and ``focal_sample`` of the delay computation, and ``ap_center0``,
``ap_center_step`` and ``ap_half_step`` of its line setup. ``N`` is
``samples``.

Checkpoints
^^^^^^^^^^^

The checker evaluates every line of the event at the depths below that lie in
``0 <= n < N``, sorted and each taken once.

* ``n = 256 k`` for ``k = 0, 1, ...``, and ``n = N - 1``.
* ``n = 4 k^2`` for ``k = 1`` to ``32``. These are denser near the array,
  where the distances curve most.
* ``n_a - 1``, ``n_a``, ``n_half - 1`` and ``n_half``, with ``n_a =
  ceil(2^23 / ap_half_step)`` and ``n_half = ceil(E * 2^23 / ap_half_step)``,
  if ``ap_half_step > 0``. The half-width of the aperture is held at half an
  element below ``n_a`` and at half the array from ``n_half`` on.
* For every line of a focused event with ``0 < focal_sample < N``,
  ``focal_sample - 1`` and ``focal_sample``, the two sides of the focal
  crossing.

Two neighbouring checkpoints ``n0 < n1`` bound an interval of ``h = n1 - n0``
samples. An entry with ``N = 1`` has the single interval ``n0 = n1 = 0``. The
span is bounded over every interval, ends included, so every depth of the
event is covered.

Stations
^^^^^^^^

At each checkpoint ``n`` the checker forms, for every line, the sample point,
the transmit term, the aperture and the directivity range. The sample point
and the aperture are those of the delay computation and of ``hbf_apod``, with
the aperture ends left unclamped:

.. code-block:: text

   Px = Ox + ((n * dx + 2^10) >> 11)
   Pz = Oz + ((n * dz + 2^10) >> 11)
   C  = ap_center0 * 2^8 + n * ap_center_step
   H  = max(2^23, min(n * ap_half_step, E * 2^23))
   a  = -((H - C) >> 24)
   b  = (C + H) >> 24

The transmit term follows the event's mode, with ``(ts, tc) = ROT(tx_angle *
2^15)``:

.. code-block:: text

   base = isqrt((Sx - Tx)^2 + Sz^2)
   q_s  = isqrt((Px - Sx)^2 + (Pz - Sz)^2)
   T    = base - q_s      focused, n < focal_sample
   T    = base + q_s      focused, n >= focal_sample
   T    = q_s - base      diverging
   T    = ((Px - Tx) * ts + Pz * tc + 2^23) >> 24             plane

The directivity range ``[p, s]`` holds the elements that the lanes' own test
passes at depth ``n`` (Delay computation, Directivity). For element ``i`` the
checker forms ``D2(n)`` and ``proj(n)`` of the lane by the closed form of the
tracker from the seeds of block ``floor(n / 256)`` (Delay computation, Seeds
and Tracker), ``q = R(D2(n))``, and tests ``out_dir_ok``. The passing elements
of a probe whose element table follows its kind are contiguous around the
element of least ``D2(n)``, so the range is found by three bisections over
``0`` to ``M - 1``:

#. The element ``m`` of least ``D2(n)``, from the sign of ``D2(n)`` of
   ``i + 1`` less that of ``i`` (7 steps).
#. The pivot, the first of ``m``, ``m + 1`` and ``m - 1`` that passes. When
   none passes, the range is empty (below).
#. ``s``, the highest passing element at or above the pivot, and ``p``, the
   lowest at or below it (7 steps each, or none when the array end passes).

An empty range keeps its place on the array. It is written ``[y, y - 1]``,
where ``y`` is the number of elements on the low-index side of the cone:

.. code-block:: text

   y = m + 1   if t > 0
   y = m       otherwise
   t = (Px - Ex(m)) * (Ex(j + 1) - Ex(j)) + (Pz - Ez(m)) * (Ez(j + 1) - Ez(j))    linear, phased
   t = sgn(X(m) x P) * sgn(X(j) x X(j + 1))                                         convex

with ``j = m`` below ``M - 1`` and ``j = M - 2`` at the last element, and
``y = 0`` when ``M = 1``. On a convex probe ``X(i) = (Ex(i), Ez(i) - Cz)`` is
the element seen from the center of curvature, ``P = (Px, Pz - Cz)`` is the
sample point seen from there, and ``u x v = ux * vz - uz * vx``. The test asks
whether the sample point lies beside ``m`` towards higher indices, whichever
way the table runs. On a convex probe it compares angles about the center of
curvature, because the chord from ``m`` to ``m + 1`` gives the wrong side once
the sample point lies well outside the circle.

Every cross product of the rule is exact. Because ``u x u = 0``, ``X(i) x
P`` equals ``X(i) x (P - X(i))`` and ``X(i) x X(k)`` equals ``X(i) x (X(k) -
X(i))``. Within the limits of the delay computation ``Ex(i)`` fits in 32
bits signed and ``Ez(i) - Cz`` in 33 bits, the components of ``P - X(i)`` in
30 bits, because every receive distance is below 2^29 in 2^-10 u, and those
of ``X(k) - X(i)`` in 31 bits. A cross product with ``P`` therefore fits in
63 bits signed, and one of two elements in 64 bits.

The lanes test every element with this fixed-point arithmetic, so at a
checkpoint the elements that lie in ``[a, b]``, in ``[p, s]`` and on the array
are exactly the lanes that the directivity cutoff and the aperture pass. A
lane whose window entry is zero reads no window, but the rule takes it as
weighted all the same.

Span over an interval
^^^^^^^^^^^^^^^^^^^^^

For an interval ``[n0, n1]`` each line takes two fixed sets of elements,
formed from its stations at both ends. The counted set ``[A0, A1]`` holds every
element inside the aperture somewhere in the interval, and the weighted set
``[W0, W1]`` every element that is also inside the directivity cutoff there:

.. code-block:: text

   A0 = max(0, min(a(n0), a(n1)))
   A1 = min(M - 1, max(b(n0), b(n1)))
   G0 = min(p(n0), p(n1)) - 1        if min(p(n0), p(n1)) <= max(s(n0), s(n1))
   G1 = max(s(n0), s(n1)) + 1
   W0 = max(A0, G0)
   W1 = min(A1, G1)

An empty range enters as ``[y, y - 1]``. A line with ``A0 > A1`` has no
counted set in the interval, and one with ``W0 > W1`` or with
``min(p(n0), p(n1)) > max(s(n0), s(n1))`` has no weighted set there. Both
ranges empty at the same place leave the line without a weighted set, and
empty ranges at places ``y0 < y1`` give the elements ``y0`` to ``y1 - 1``,
which the cone passed over between the ends. The extra element on each side
of ``[G0, G1]`` covers an element that the rounding of ``D2`` and ``proj``
passes inside the interval and fails at both ends.

At each end ``n`` of the interval, for a set ``[i0, i1]`` of a line:

.. code-block:: text

   r(i)  = isqrt((Px - Ex(i))^2 + (Pz - Ez(i))^2)
   near  = max(0, Pz - Ez(0))                      linear, phased, Px between Ex(i0) and Ex(i1) in either order
   near  = max(0, isqrt(Px^2 + (Pz - Cz)^2) + Cz)  convex, (Px, Pz - Cz) between the arc's ends
   near  = min(r(i0), r(i1))                       otherwise
   r_max = max(r(i0), r(i1))
   r_min = min(r(i0), r(i1), near)

On an element table whose ``x`` falls with the index, ``Ex(i0)`` is the
larger of the two, and the near distance is the same as for the table in
rising order.

On a convex probe the point lies between the arc's ends when ``X(i0) x P``
and ``P x X(i1)`` are both at least zero, or both at most zero, with the same
sign as ``X(i0) x X(i1)``, with ``X(i)`` and ``P`` as in `Stations`_.

The values of the line at that end are

.. code-block:: text

   H_w = T + r_max(W0, W1) + 2^8 + sag_t
   L_w = T + r_min(W0, W1) - 2^8 - sag_r - sag_s
   H_a = T + r_max(A0, A1) + 2^8 + sag_t

The guard of 2^8 on each side covers the difference between ``T + r`` here
and the applied delay of a lane, which tracks the distance with rounded
differences, rounds it to 2^-5 u and rounds the delay to 1/128 sample. The
sags are how far a distance can leave its chord inside the interval (see
`Bound between checkpoints`_):

.. code-block:: text

   v2     = (n2 >> 22) + 1
   cap    = (h * (isqrt(v2) + 1) + 1) >> 1
   sag(x) = 0                                      h <= 1
   sag(x) = cap                                    x <= 0
   sag(x) = min(cap, 2^j)                          otherwise

where ``j >= 0`` is the least integer with ``v2 * h^2 <= 2^(j + 3) * x``.
The distances ``x`` are lower bounds over the interval:

.. code-block:: text

   x_r = min(Pz(n0), Pz(n1)) - Ez(0)                           linear, phased
   x_r = seg(0, Cz, isqrt(Px^2 + (Pz - Cz)^2) + Cz)            convex
   x_s = seg(Sx, Sz, q_s)
   seg(X, Z, f) = f(n0)   if (Px(n0) - X) * dx + (Pz(n0) - Z) * dz >= 0
                = f(n1)   else if (Px(n1) - X) * dx + (Pz(n1) - Z) * dz <= 0
                = 0       otherwise

``sag_r = sag(x_r)`` for every line. In a focused event ``sag_t =
sag(x_s)`` when ``n1 < focal_sample`` and ``sag_s = sag(x_s)`` otherwise,
and in a diverging event ``sag_s = sag(x_s)``. The other sags are 0.

Over the lines that have a weighted set, at each end

.. code-block:: text

   span(n) = ((max(H_w) - min(L_w)) >> 14) + 9

The 9 counts the 8 taps of the windows at both ends (rows ``I - 3`` to ``I +
4``) and one row for the floor of each delay. The entry breaks the rule when
``span(n)`` is above 2048 at either end of any interval, so a span of exactly
2,048 rows is accepted.

Bound between checkpoints
^^^^^^^^^^^^^^^^^^^^^^^^^

The sample point moves along a straight line at ``v = sqrt(n2) / 2^11`` per
depth sample, so the distance from it to any fixed point is a convex
function of depth with a second derivative of at most ``v^2 / d``, where
``d`` is the distance. Over ``h`` samples such a function therefore lies
below its chord, and above it by no more than ``v^2 h^2 / (8 d_min)``, and
no more than ``v h / 2`` because its slope stays within ``-v`` to ``v``.
``sag(x)`` is at least the smaller of the two, with ``x`` a lower bound of
the distance over the interval. The plane and diverging transmit terms and
the term after a focal crossing are convex or affine. Before the crossing the
focused term is ``base - q_s``, which lies above its chord by at most the sag
of ``q_s``. The focal crossing itself is a pair of checkpoints, so no
interval holds both branches.

Between two checkpoints the unclamped aperture ends ``a`` and ``b`` are the
integer parts of affine functions of depth, and so move in one direction,
because the breaks of the half-width are checkpoints. Every element inside
the aperture somewhere in the interval therefore lies in ``[A0, A1]``. An
element passes the directivity cutoff when the sample point lies in the cone
of half-angle ``acos(dir_cos)`` about its normal. On a linear or phased probe
all normals are equal, so the passing part of the array is the segment from
``Px - t (Pz - Ez(0))`` to ``Px + t (Pz - Ez(0))`` with ``t`` the tangent of
the cutoff angle, whose ends are affine in depth. When the range is empty at
an end, that segment lies between elements ``y - 1`` and ``y``, or beyond the
array. It therefore stays there over the interval when the places at both
ends agree, and it can only pass the elements between the two places when
they differ. On a convex probe the ends
of the passing arc are not affine, and the rule relies on their moving in one
direction between checkpoints, which the comparison in C (`Margin`_)
supports but does not prove. The place of an empty range follows the angle
of the sample point about the center of curvature, which moves in one
direction along the line, and the rule relies on an empty cone staying
between the same two elements when the places at both ends agree, which the
comparison and the cone cases of `Margin`_ support but do not prove.
Elements inside the cutoff somewhere in the interval then lie in ``[G0,
G1]``, up to the rounding that the extra element covers, and every weighted
lane of the interval lies in ``[W0, W1]``.

For every lane of a fixed set, its delay ``T + r(i)`` is a sum of the terms
above, so at every depth of the interval it lies below the chord of the
values at the ends plus ``sag_t`` and above that chord less ``sag_r +
sag_s``. The largest delay over the set at each end is ``T + r_max``,
because the distance from a point to the elements of a line or of an arc
falls and then rises along the array, and the least is at least ``T +
r_min``. The chords of ``max(H_w)`` and ``min(L_w)`` over the lines are
affine, so their difference over the interval is largest at an end, which
is where ``span(n)`` is evaluated. The rule is therefore an upper bound on
the span of every weighted lane at every depth.

Engine-lag rule
~~~~~~~~~~~~~~~

An engine forms one line-sample per frame and is given 64 of every 65
frames, so each depth sample of an event takes an engine at least

.. code-block:: text

   rho = ceil(lines / ENGINES) * fs_khz / 40984

sample periods, however few rows the windows advance. The engine also waits
for the readiness bound (Beam engine and lanes, Start conditions), which keeps
it behind the counted lanes. An event whose windows advance by fewer than
``rho`` rows per sample falls behind the ring, and the lag grows until a wait
for data resets it. The engine-lag rule (code 11) refuses an event in which a
window would be overwritten before it is read.

The rule follows the engine on a schedule that is later than that of any
engine of the build. The engine starts the event at most 16 sample periods
after its trigger, which the trigger spacing ensures (`Trigger spacing`_),
and result credits never hold it (Beam engine and lanes, Start conditions),
as at the throughput target. It then forms every depth sample ``rho`` sample
periods after the one before,
unless it waits for the readiness bound of the latest line, in which case
depth ``n`` is formed when the ring holds the counted window ends of depth
``n``. A wait therefore resets the lag of everything before it. Over an
interval ``[n0, n1]`` the rule carries one figure ``g``, the latest time at
which depth ``n`` can be formed, in 2^-10 u of delay before the delay offset
and scaled by 40984 so that ``rho`` stays an integer:

.. code-block:: text

   g       = 40984 * (16 * 2^14 - delay_offset * 2^10)       before the first interval
   g       = max(g, 40984 * max(H_a(n0)))
   lag(n0) = ceil((g - 40984 * min(L_w(n0))) / (40984 * 2^14)) + 9
   g       = max(g + h * ceil(lines / ENGINES) * fs_khz * 2^14, 40984 * max(H_a(n1)))
   lag(n1) = ceil((g - 40984 * min(L_w(n1))) / (40984 * 2^14)) + 9

Maxima are taken over the lines with a counted set, together with the term
below for every other line, and minima over the lines with a weighted set. An
end without a weighted line has no ``lag``. ``g`` is kept from one interval to
the next. The division by the constant ``40984 * 2^14`` is a comparison
against the fixed limit below, so the hardware forms no quotient. When the
engine keeps up with the rows, ``lag(n)`` is the span of the counted window
ends over the weighted window starts.

A window is read at most ``lag(n) + entry_step + 24`` rows behind the newest
committed row, where ``entry_step`` is that of the line setup. The 24 rows are
5 rows by which the readiness bound can lead the largest counted window end,
16 rows of the two batches that the store commits around a frame (Front end,
Ring store), and 3 rows for the spread of one depth sample over the frames of
its lines. At a focal crossing the bound adds ``focal_jump``, which is the
jump of the transmit term itself, so it leads the counted window ends by no
more than elsewhere. The entry breaks the rule when

.. code-block:: text

   lag(n) + entry_step + 24 > RING_DEPTH

at either end of any interval, with ``RING_DEPTH`` the readable rows of the
build (4,080 at full size, 1,008 at the reduced size).

Between checkpoints the counted window ends lie below the chord of
``max(H_a)`` and the weighted window starts above the chord of ``min(L_w)``
(`Bound between checkpoints`_). The latest formed time up to a depth ``n``
inside the interval is then at most the larger of ``g(n0) + (n - n0) rho``
and the chord of ``max(H_a)`` at ``n``, and both are affine in ``n``. Their
difference from the chord of ``min(L_w)`` is therefore largest at an end of
the interval, which is where ``lag`` is evaluated.

A line without a counted lane still holds its engine. Its readiness bound
keeps the reference of the last frame that had one, or ``first_bound``
before the first, and grows by one row per depth sample once ``A_n``
advances (Beam engine and lanes, Start conditions). A single line that
reaches the array late is enough to overrun the ring. The rule therefore
keeps a reference ``U`` for every line of the event. It starts at
``(first_bound - 5) * 2^14 - delay_offset * 2^10``, and after every interval
in which the line has a counted set it becomes the larger of ``H_a(n) - n *
2^14`` at the two ends. The last counted frame lies somewhere in that
interval, and ``H_a - n * 2^14`` follows a chord there, so the larger end
bounds it. ``n_U`` is the start of that interval, or 0 before the first.
At an end without a counted set the line adds

.. code-block:: text

   U + (n + J) * 2^14
   J = focal_jump    focused event with n_U < focal_sample <= n, else 0

to ``max(H_a)``. When the aperture ``[a, b]`` meets the elements ``0`` to ``M
- 1`` at one end of an interval only, the line can be without lanes in part of
it, so the term is added at both ends twice, once with ``U`` and ``n_U`` from
before the interval and once with those after it. The rest of the bound, ``(n
- A_n) + 1 + entry_step``, is the lead that ``entry_step`` and the 24 rows of
the ring test hold, as for a counted line. Inside an interval without a
counted set ``U`` and ``J`` are fixed, so the term is affine in depth. Like
``max(H_a)``, it is taken over every line of the event rather than over the
lines of one engine.

The counted set holds every lane inside the aperture, including those that
the directivity cutoff removes and those whose window entry is zero, because
the readiness bound counts them. The
rule therefore also covers the lead of the bound over the weighted window
ends, which the span rule no longer holds since it counts only weighted
lanes. At the reduced size the rule refuses every event whose windows the
1,008-row ring cannot hold.

Walk time
~~~~~~~~~

The second walk reads words 0 to 9 of each entry and forms the event and line
constants in its own copy of the line-constant unit of ``hbf_geom``. It then
sends every line at each checkpoint through the directivity range, the
station, the interval sets and the interval ends, in a stream that overlaps
the checkpoints. A directivity range takes 17 passes around a loop of 50
cycles, so the first range of an entry is ready 850 cycles after its request,
and the ends of one line over one interval take 19 cycles, which set the pace
once the loop is full. An entry of ``L`` lines with ``K`` checkpoints takes at
most ``1100 + 300 * L + 26 * L * K`` cycles, and ``K`` is at most ``ceil(N /
256) + 37 + 2 * L``. For 64 entries of 32 lines and 16,384 samples (``K =
165``) the walk ends within 9.5 million cycles (29 ms at 333 MHz).

The walk stops at the first interval that breaks the span rule. After an
interval that breaks the lag rule it goes on through the entry, because a
later span break gives the lower code, but ``CHECK_SPAN`` keeps the value it
had at that interval.

Hold-off figures
~~~~~~~~~~~~~~~~

For every entry that the second walk completes without a break, the checker
stores five figures in the figure table of the shadow bank, at the entry's
index. The trigger hold-off (`Trigger hold-off`_) uses four of them, which
are in core cycles, and the loss timeout of the ingress uses the reach, which
is in rows (`Data end and loss`_). All five are formed exactly, with integer
arithmetic, from the entry's fields and from figures of the engine-lag rule,
with the constants below.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Constant
     - Value
     - Meaning
   * - ``CORE_KHZ``
     - 333333
     - core clock in kHz (3.0 ns), used to turn sample periods into cycles
   * - ``R``
     - 40984 * 2^14
     - one row of the scaled engine schedule
   * - ``FIGURE_MAX``
     - 2^24 - 1
     - saturation value of the engine time and the headroom
   * - ``REACH_NONE``
     - 2^17 - 1
     - saturation value of the reach, read by the ingress as no figure

The engine-lag rule of the entry gives ``g0``, the value of ``g`` before the
first interval, ``g_end``, its value after the last interval, and the
largest ``lag(n)`` over every end of the walk that has a weighted line. That
largest lag is written ``lag_max``, and it is taken as 9 when it is below 9
or when no end has a weighted line.

.. code-block:: text

   F      = 17 + ceil((g_end - g0) / R)
   E      = min(FIGURE_MAX, ceil((F + 16) * CORE_KHZ / fs_khz))
   W      = ceil(16 * CORE_KHZ / fs_khz)
   Q      = 283 + 71 * (lines - 1)
   rows_h = RING_DEPTH - 24 - entry_step - lag_max
   H      = min(FIGURE_MAX, floor(rows_h * CORE_KHZ / fs_khz))
   Z      = min(REACH_NONE, F + 4)

``F`` is the figure of `Trigger spacing`_, because ``g0 = 40984 * (16 * 2^14 -
delay_offset * 2^10)``, so the larger term of that figure is the one formed. ``E`` is the engine
time, the engines' time on the event plus the 16 sample periods of the change
to the next event, rounded up. Because ``F`` already contains the 16 sample
periods before the engines start, ``E`` can hold up to 16 sample periods more
than the engines need, which keeps the rule on the safe side. ``W`` is the change time alone, rounded up,
and at most 534. ``Q`` is the preparation term, the guard before a
preparation starts and the preparation bound of ``hbf_geom`` for the entry's
line count without re-seeds (Delay datapath, Preparation), at most 2,484. ``H`` is the headroom,
the number of rows by which every window of the event stays inside the ring
beyond the engine-lag rule's own schedule, rounded down to whole cycles.
``rows_h`` is at least zero for every accepted entry, because the entry
passed the engine-lag rule, and ``entry_step`` is that of the line setup.

``Z`` is the reach, a bound on the number of rows from the base row to the end
of the event's last window. A sample period after the trigger is a row after
the base row, and ``F`` is the time at which the engines leave the event on
the schedule of the engine-lag rule, which forms a depth only once the ring
holds the rows that the depth waits for. ``g`` holds ``max(H_a)``, which
bounds the delay of every counted lane, the lanes that the directivity cutoff
removes included, and the readiness term of every line without a counted
lane, so ``F`` bounds every row that the engines wait for on that schedule.
The guard in ``H_a`` makes the integer delay ``I`` of every lane that reads a
window less than ``F``, and the window ends at ``I + 5`` (Beam engine and
lanes, Start conditions), so no window of the event reads row ``B + Z`` or a
later row. ``E`` holds ``Z + 12`` sample periods. An accepted entry never
reaches ``REACH_NONE``, because its delays stay below 2^16 samples plus the
delay offset. The checker stores ``Z`` beside ``E`` and needs no further
running figure.

The figures are formed beside the walk of the next entry, and those of the
last entry add at most 400 cycles to the walk before ``SWAP_STATUS`` shows
the result. The figures of the shadow bank are valid only after an accepted
request, and the figure table is undefined after reset, like the RAM banks.

``FIGURE_ENGINE``, ``FIGURE_HEADROOM``, ``FIGURE_TERMS`` and
``FIGURE_REACH`` show the figures of entry ``FIGURE_INDEX.entry`` of the copy
that ``FIGURE_INDEX.shadow`` selects. The figures are loaded when ``FIGURE_INDEX`` is written, from the
bank that holds that copy at that moment, and they are not loaded again when
a swap takes effect or the checker writes the table. A read accepted 5 or
more cycles after the write of ``FIGURE_INDEX`` was accepted returns the
loaded figures, and one accepted 3 or fewer cycles after it returns the
figures loaded before that write. A read accepted 4 cycles after it can
return either, because the load waits one cycle when it meets the staging
read of the next entry. A read of the shadow copy while the checker runs returns the table as
it stood at the load, so an entry that the current walk has already passed
shows its new figures and any other entry shows those of the request before.
The four registers reset to zero.

Margin
~~~~~~

``make -C dv/model span`` compares both rules with the exact figures of the C
model, which forms the delay of every lane at every depth, takes the span over
the weighted lanes, and runs the engine schedule of the lag rule depth by
depth, waiting for every lane inside the aperture, whatever its window entry,
and, for a line with no lane inside its aperture, for its readiness bound less
the lead that the ring test holds. The events are the 96 of the top-level
geometry sweep, 800 random events at each size, half of them of one line and
half of 2 to 8 lines, the cases below and the eleven cases of the review of
these rules (Design review, Span rule, readiness bound and trigger spacing).
These are lines that reach the array from beside it, cones that cross it
between checkpoints or that lie between two elements of a convex probe, a
falling element table, a probe with more elements than lanes, and lines whose
lanes inside the aperture all have a zero window entry. The random events
draw the probe (linear, convex or phased), the transmit mode, the rate up to
the rate limit, 16 to 4,096 samples (16,384 in one of eight), the f-number, a
cutoff of 90, 60, 45 or 30 degrees, the line positions, the steering (up to
20 degrees, 45 on the phased probe), the virtual source, the plane-wave angle
and in one of four the delay offset. In every one of the 1,713 events both
rules were at or above the exact figures, and no event was accepted whose
exact windows the ring would overwrite. The run also checks the exported
pieces of the prototype. The stations of the cone cases match the lanes' own
aperture and directivity tests at every depth of a stretch, and the single
intervals give the span of the whole rule in the quoted, review and sweep
events and in one random event in eight. It takes about a minute and a half
of processor time.

.. list-table::
   :header-rows: 1

   * - Events
     - Count
     - Span rule above exact, rows (median, 95%, largest)
     - Lag rule above exact, rows (median, 95%, largest)
   * - geometry sweep, full size
     - 96
     - 1, 11, 21
     - 2, 9, 12
   * - random, full size
     - 800
     - 3, 14, 88
     - 4, 14, 66
   * - random, reduced size
     - 800
     - 3, 10, 85
     - 3, 13, 348

The largest span margins are on the convex probe, where the least distance
over an arc of elements is bounded by the distance to the whole circle when
the sample point lies beside the arc. The largest lag margin, 564 against 216
rows, is on one focused line of the linear probe at the reduced size (random
event 312) whose weighted span is 17 rows. Following the readiness bound of
lines without counted lanes raised the largest lag margin from 51 to 66 rows
at full size and from 84 to 348 at the reduced size, and moved the other
figures by at most two rows. Of the random events, 8 at full size were refused
by the span rule and 3 at the reduced size by the lag rule, and each of the 6
whose exact windows would be overwritten was among them. Waiting for every
lane inside the aperture, whatever its window entry, moved the exact lag of
118 of the events by -1 to 8 rows and changed no rule figure.

The rules take a lane whose window entry is zero as weighted, although it
reads no window. In ``lag_zero_entries`` (reduced size, 2 lines, plane wave
at -30 degrees) line 1 keeps only element 31, whose entry is zero, from depth
1,250 on. The rules give a span of 372 and a lag of 467 rows against exact
figures of 72 and 340, and the event is accepted.

.. list-table::
   :header-rows: 1

   * - Event
     - Rules (span, lag)
     - Exact (span, lag)
     - Verdict
   * - convex plane wave (128 elements of 0.4 mm, radius 50 mm), 38,578 kHz,
       4,276 samples, ``steer0`` -2,692, ``line_pos0`` 16,353, ``fnum`` 30
     - 282, 283
     - 275, 277
     - accepted
   * - 7-line linear focused (128 elements of 0.3 mm), focus at
       ``tx_source_x`` 128,000, ``tx_source_z`` 367,750, 40 MS/s, 3,636
       samples, ``line_pos0`` 12,544, ``steer0`` -8,280, ``steer_step``
       2,760, ``fnum`` 26
     - 2,049, 2,202
     - 2,049, 2,201
     - refused, code 10
   * - 2 phased lines steered to -70 and 70 degrees (128 elements of 0.5
       mm), ``dir_cos`` 28,378, plane wave, 1,100 m/s, 4,096 samples
     - 119, 2,548
     - 77, 2,480
     - accepted
   * - ``span_moving`` at 39,727 kHz
     - 2,073, 4,523
     - 2,049, 4,518
     - refused, code 10
   * - ``span_moving`` at 38,414 kHz
     - 2,014, 4,040
     - 1,981, 4,031
     - accepted
   * - ``span_moving`` at 35,000 kHz
     - 1,881, 4,048
     - 1,880, 4,044
     - refused, code 11

The rule at its former checkpoints gave 268, 2,048, 2,233 and 2,048 rows for
the first four. ``span_moving`` is accepted up to 38,414 kHz, where its lag
plus ``entry_step`` and the 24 rows is exactly 4,080, and at 39,727 kHz the
exact schedule overwrites windows of line 0 from depth 14,481 on. The
top-level test saw them blocked from depth 14,541, so the schedule is later
than the engine by about 15 rows there. At 35,000 kHz the lag is larger
and the event is refused again, and the exact schedule overwrites windows
from depth 16,373, so the accepted rates of an event need not form one
range.

Swap
----

An accepted swap takes effect at the first allocation after acceptance whose
entry, taken from the active sequence at the sequence pointer, has
``frame_first`` set. That allocation, and every one after it, takes its entry
from the new table, starting at entry 0. Until then allocation continues from
the old table. A frame therefore never mixes tables, and every frame that has
started completes from the table it started with. When no table is active yet
(after reset), the next allocation takes effect at once.

At the moment the swap takes effect the banks change roles, ``pending`` clears,
the new length becomes the active length and ``SEQ_STATUS.valid`` sets. The
hold-off figures of every entry (`Hold-off figures`_) are kept per bank, so
they change roles with the table. The
shadow copy then holds the old table, so software must rewrite every entry it
wants changed before the next swap. At the first trigger counted for the new
table, bound or skipped, ``STATUS.SWAP_DONE`` is set and ``SWAP_TRIGGER`` holds
that trigger's count.

A sequence with no ``frame_first`` entry never reaches a point at which a
pending swap can take effect.

A swap request and a trigger in the same cycle do not interact. The trigger is
handled with the table active before the request, and the swap cannot take
effect before the checker has finished.

Sequencer and contexts
----------------------

The sequence pointer walks the active table from entry 0 to ``length - 1`` and
wraps. While the next entry is not yet staged, ``hbf_ctl`` copies the entry at
the pointer (or entry 0 of the new table when a pending swap takes effect
there) into a staging register, which takes 14 cycles. A context is allocated
in one cycle when all of these hold:

* ``CTRL.enable`` is set and an entry is staged.
* The next context in cyclic order (``CTX_STATE.next``) is free, and
  ``prep_done`` has been seen for its previous allocation.
* No allocated context is waiting for its trigger.

Allocation copies the staged entry into ``ctx_cfg[c]``, sets
``ctx_allocated[c]``, clears ``ctx_run[c]`` apart from ``seq_index``, which is
set to the entry index, and advances the pointer. ``prep_valid`` is raised with
``prep_ctx = c`` and held until ``prep_start``. ``ctx_allocated[c]``,
``ctx_cfg[c]`` and ``prep_valid`` all change at the allocation edge. Contexts
are prepared in allocation order. A context is freed, and its run state
cleared, on ``release_valid``.

A skipped event passes the engines without seeds, so it can be released
before ``hbf_geom`` has started to prepare it. Its preparation still runs in
turn, because ``hbf_geom`` counts every event. ``prep_valid`` therefore stays
up through the release until ``prep_start``, and ``ctx_cfg[c]`` is kept until
``prep_done``, which is why the allocation waits for it.

Triggers
~~~~~~~~

A trigger is one ``evt.start`` pulse while ``CTRL.enable`` is set. Triggers,
data ends and port losses act at the clock edge that samples them, so the run
state they change is seen in the next cycle. Triggers while the block is
disabled are ignored and not counted. Every trigger increments
``TRIGGER_COUNT``. The count bound to a context is the value before the
increment, so the first trigger after reset has count 0, and
``ctx_run.trigger_count`` holds its low 16 bits.

The newest triggered context, if it is still allocated, gets ``end_row`` =
``evt.start_row`` and ``end_valid``, unless its end row is already set. Then
the trigger is bound to the context that waits for it. When none waits but the
allocation conditions above hold apart from the wait, the next context is
allocated and bound in the same cycle. The bound context gets ``triggered``,
``base`` = ``evt.start_row`` and ``trigger_count``, and becomes the newest
triggered context. Its ``invalid`` flag is set when ``start_realigned`` has any
bit set, or when ``start_missing`` includes a port with any channel whose
``CHAN_MASK`` bit is clear.

An engine has started a context when it shows it in ``eng_ctx`` with
``eng_busy`` set, or when its ``eng_ctx`` moves from that context to another.
What an engine shows in one cycle counts for triggers from the next cycle on,
so a trigger in the same cycle still finds the context not started by it.
A trigger is skipped by the hold-off (`Trigger hold-off`_) when binding it
would take the predicted start delay past the headroom of its entry, or when
it comes before the latest predicted start of the newest event, bound or
skipped. At most one
triggered event is pending, so a trigger that arrives while the newest
triggered context is allocated and not yet started by every engine is skipped
as well. This check stays as a backstop for DRAM slower than its specified
latency, and at a spacing that the hold-off accepts it finds the newest event
started. In either case the context is bound as above, with ``skipped`` also
set, so that it passes through the pipeline with no lines and the sequence
stays in step with the transmit sequence.

When a trigger finds no context waiting and none can be allocated, it is
skipped as well, and the event that would have been allocated next is consumed.
The pointer advances past it, and if a pending swap would have taken effect at
that entry, the swap takes effect there. When no table is active and no swap
is pending, nothing is consumed. Every skipped trigger increments
``SKIP_COUNT`` and sets ``STATUS.SKIPPED``.

Trigger spacing
~~~~~~~~~~~~~~~

An engine forms one line-sample per frame and is given 64 of every 65 frames,
which is the rate limit of the checker. An event of ``L`` lines, ``N``
samples and rate ``fs_khz`` therefore keeps every engine busy for at least

.. code-block:: text

   P = ceil(ceil(L / ENGINES) * N * fs_khz / 40984)

sample periods, however few rows it reads. The rate rule keeps ``P`` at or
below ``N``, but an event can read far fewer rows than it has samples, for
example on lines off the axis of a focused transmit before its focus. Waits
for data can make the engines take longer than ``P``. On the schedule of the
engine-lag rule the engines leave event ``k`` by

.. code-block:: text

   F = max(P, ceil((g / 40984 + delay_offset * 2^10) / 2^14) + 1)

sample periods after its trigger, where ``g`` is the figure of that rule
after its last interval. Because that schedule starts 16 sample periods after
the trigger, the second term is never below ``P + 16``. ``g`` includes the
readiness bound of lines without a counted lane, so a line that never reaches
the array keeps ``F`` at least ``first_bound + N - 5``.

Software must fire the trigger of event ``k + 1`` at least ``R_k`` sample
periods after that of event ``k``, so that no line meets the data end.
``R_k`` is the reach ``Z`` of event ``k``'s entry (`Hold-off figures`_), the
checker's bound on the number of rows from the base row to the end of the
event's last window. The ingress uses the same figure to decide when the
frame clocks may change rate (Front end, Rate changes), so a spacing that
keeps this rule also leaves the rows of event ``k`` in before a rate change.
With the figures of `Hold-off figures`_, the triggers must also keep, in core
cycles,

.. code-block:: text

   T(k + 1) >= T(k) + E(k)
   T(k + 1) >= max(T(k - 1) + E(k - 1), Y(k), T(k) + L + 18) + Q(k + 1)
   Y(k)      = max(T(k - 2) + E(k - 2), Y(k - 1), T(k - 1) + L + 18) + Q(k)

where ``T`` is the time of a trigger as defined under `Trigger hold-off`_ and
``Y(k)`` is the time at which the seeds of event ``k`` are ready. The first
is the engine rule, and it keeps the ``R_k`` rule as well, because ``E(k)``
holds at least ``R_k + 12`` sample periods. ``E(k)`` holds the 16 sample
periods of the change of event in the engines, so every engine starts event ``k + 1`` within 16 sample
periods of its trigger, which the engine-lag rule assumes. The second is the
preparation rule. ``hbf_geom`` prepares one event at a time, and it starts the
seeds of event ``k + 1`` only after every engine has left event ``k - 1``
(Delay datapath, Preparation), so a run of short events needs the preparation
term of the event being bound on top of the engine time of the event before
the last. The term ``T(k) + L + 18`` is the allocation of the next context,
which waits for the trigger of event ``k`` to bind (`Test and update`_).
At a spacing that keeps both rules the predicted start delay stays
at zero and no trigger is skipped by the hold-off. The spacing is measured between trigger times, which the
synchronizer quantizes to whole core cycles, so software should allow one
cycle more. ``hbf_event_engine_spacing()`` of the register header returns the
least spacing in core cycles from both rules, with that cycle included, and
``hbf_spacing_fire()`` moves its timeline on to the next trigger.

The second rule matters only for short events. With 8 lines at 40 MS/s and
``N = 48``, for example, ``F`` is 63 when the engines never wait, so ``E`` is
659 cycles, while ``Q`` is 780 cycles. Because the preparations run one
after another, a run of such events must be spaced by 780 cycles (93.6
sample periods), where the first rule alone would allow 659.

Trigger hold-off
~~~~~~~~~~~~~~~~

Triggers that come sooner than the rules allow are handled by the hold-off.
``hbf_ctl`` keeps, in core cycles, the start delay ``D`` that the figures
predict for the newest bound event, beyond the 16 sample periods that the
engine-lag rule allows. A trigger that would take ``D`` past the headroom of
its entry is skipped, so a trigger rate slightly too fast costs events and
never a window. A run of triggers 1% too fast binds every trigger until ``D``
has grown to the headroom or to the spacing less the change time ``W``. From
then on a trigger is skipped, and because the skipped event is still reached
by the engines only after the bound one, the trigger after it can be skipped
as well, so two consecutive events are lost at a time. A run limited by the
preparation, such as 8 lines at 40 MS/s with ``N = 48`` at 772 cycles, loses
about every second event in this way, because a skipped preparation that may
have started before its trigger is charged in full.

Trigger time
^^^^^^^^^^^^

The time of a trigger is the core cycle in which ``evt.core_trigger`` is
high for it. ``tx_trigger`` passes a 2-stage ``hbf_sync`` (AFE ports and
trigger, Marked sample), so when the first rising edge of ``clk`` that
samples ``tx_trigger`` high after it was low is edge ``c``, the trigger's
time is the cycle between edges ``c + 1`` and ``c + 2``. A testbench that
changes ``tx_trigger`` at the same instant as a rising edge of ``clk`` must
count that edge as sampling the old level. Only differences of trigger times
are used, so the offset of two cycles drops out. A trigger's time is that of
the last ``evt.core_trigger`` pulse before its ``evt.start``, and pulses of
triggers that the block ignores, while ``CTRL.enable`` is clear, are counted
the same way.

Figures of a trigger
^^^^^^^^^^^^^^^^^^^^

A trigger that finds a context waiting, or that allocates one in the same
cycle, is tested against the figures ``E'``, ``Q'``, ``H'`` and ``W'`` of
that context's entry, and the reach ``Z`` of the entry goes to the ingress
when the trigger binds it (`Data end and loss`_). The figures are read from
the figure table when the entry is staged, from the bank that it is staged from, and travel with the
entry to its context. An entry staged from the new table when a swap takes
effect therefore brings the new table's figures, and the figures of the
event bound last stay in ``hbf_ctl`` whatever table is active.

State
^^^^^

The hold-off keeps the values below. Apart from ``D`` they are times in core
cycles after the time of the last bound trigger, and the newest event is that
of the newest trigger, bound or skipped. ``L`` is the number of cycles from
the time of a trigger to its ``evt.start``, which ``hbf_ctl`` counts.

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Value
     - Meaning
     - After reset
   * - ``D``
     - predicted start delay of the newest bound event
     - 0
   * - ``X1``
     - the engines are free of the newest event, its change included
     - 0
   * - ``X2``
     - the engines are free of the event before the newest
     - 0
   * - ``Y``
     - the next preparation can start, because the preparation of the newest
       event is done and the next context is allocated
     - 0
   * - ``V``
     - latest start of the newest event
     - 0

``g`` is the number of core cycles from the time of the last bound trigger
to the time of the trigger under test. It saturates at 2^26 - 1, and it is
2^26 - 1 until the first trigger after reset has been bound. A skip limits
``X1``, ``Y`` and ``V`` to 2^25 (below), and a bind sets every value to at
most ``FIGURE_MAX`` plus ``E'``. Every value therefore stays more than
``Q'`` below the saturated ``g``, so a trigger at the saturated ``g`` always
binds when its delay is within the headroom, and no run of skips can hold off
every later trigger. Otherwise no value reaches its limit. A swap, a refused or
accepted request, a disable of the block and a data end leave the state
unchanged.

Test and update
^^^^^^^^^^^^^^^

With exact signed arithmetic, the trigger under test forms

.. code-block:: text

   a  = X1 - g
   b  = max(X2, Y) + Q' - g
   D' = max(0, a, b)

``a`` is the engine rule. ``b`` is the preparation rule, because
``hbf_geom`` prepares one event at a time and starts the preparation of an
event only after every engine has left the event two before it and after its
context is allocated. A context is allocated only when the trigger before it
has been bound or skipped. ``hbf_geom`` enters the wait before a preparation
at most 18 cycles after that trigger's ``evt.start``: one cycle for the
allocation, up to 15 for a staging copy that a swap restarted, and two until
``hbf_geom`` takes the context. The preparation term ``Q`` begins at that
wait. This holds when the next context in cyclic order is free at the
trigger, which needs the DRAM within its specified latency. Otherwise the
backstop applies. The trigger
is skipped by the hold-off when either of these holds:

* ``D' > H'``, because the delay would pass the headroom. A delay equal to
  the headroom is bound.
* ``g < V``, because the trigger comes before the latest start of the newest
  event, and binding it would leave two events pending.

A trigger that is bound sets

.. code-block:: text

   D  = D'
   X1 = D' + E'
   X2 = a
   Y  = max(b, L + 18)
   V  = D' + W'

and becomes the last bound trigger, so ``g`` restarts from its time. ``D``
never exceeds ``FIGURE_MAX``, and it is shown in ``HOLD_DELAY``.

A trigger that is skipped, by the hold-off, by the backstop or for lack of a
context, leaves ``D`` and the last bound trigger unchanged. Its context still
passes through the engines, and ``hbf_geom`` skips the preparation of a
context that shows ``skipped`` when the preparation would start. With
``s = max(X2, Y)``, the predicted start of that preparation, and
``d = L - 31``, the latest start that still finds ``skipped`` clear, it sets,
from the values before the trigger,

.. code-block:: text

   X2 = X1
   X1 = max(X1, min(g + W', 2^25))
   y  = s + Q'                          when s <= g + d
   y  = max(g + d + Q', s + Q_SKIP)     otherwise
   Y  = min(max(y, g + L + 18), 2^25)
   V  = max(X1, min(g + W', 2^25))

``Q_SKIP`` is 35 cycles, the wait of 32 cycles, the skip and its
``prep_done``. The rule is conservative, because ``s`` is never earlier than
the real start, a preparation that really starts after ``g + d`` is skipped
and done within ``Q_SKIP``, and one that starts earlier is done by
``g + d + Q'``.

A skip by the hold-off is the same as one by the backstop, and a trigger that
meets both is one skip:

* ``SKIP_COUNT`` counts it and ``STATUS.SKIPPED`` is set, which raises
  ``irq`` when bit 3 of ``IRQ_MASK`` is set.
* ``CTX_STATE`` shows the context triggered and skipped until it is
  released.
* The event writes no lines. Its frame is dropped, or flagged ``incomplete``
  when the frame is already open (DRAM interface, Dropped and incomplete
  frames).

A skipped event consumes its entry of the sequence, so the following events
stay in step with the transmit sequence. A trigger that finds no context
waiting and none that can be allocated is tested and updates the state in the
same way, with the figures of the staged entry that it consumes, so the
hold-off state never depends on when contexts are released. Such a trigger
is skipped whatever the outcome of the test.

The hold-off does not cover the first trigger after ``CTRL.enable`` is set,
because the first context is allocated at that moment. That trigger must come
at least ``Q + 3`` cycles after the write that sets the bit.

Order and timing
^^^^^^^^^^^^^^^^

The test is made in the cycle of ``evt.start``, from values formed in the
cycles before it, and the state is updated within 4 cycles after it. The
outcome is as specified when the trigger's ``evt.core_trigger`` comes at
least 4 cycles after the ``evt.start`` of the trigger before it and at least
2 cycles before its own ``evt.start``. The event start path and the spacing
of 32 sample periods of the AFE interface give both. A trigger whose
``evt.core_trigger`` comes while the fallback timer (Front end, Fallback
start) is armed restarts the timer, so the earlier trigger never gets an
``evt.start``. It is not counted, not skipped and not tested, and the later
trigger is tested with its own time.

When a trigger meets other events in the same cycle:

* A data end still sets the end row of the newest event, and the newest
  event keeps its full engine time in ``X1``. A trigger that comes before
  event ``k``'s last window row cuts event ``k`` at the data end with its
  lines flagged, as without the hold-off.
* Because a cut event keeps its full engine time, the triggers after the cut
  are skipped until ``g`` passes that time. An event of 32 lines at 10 MS/s
  with ``N = 16,384`` (``E`` = 534,100) cut at ``g`` = 100,000, followed by
  1-line events every 660 cycles, loses about 1,060 triggers (2.1 ms) before
  the first bind.
* A swap that takes effect at the allocation that the trigger binds gives
  the entry of the new table, with its figures.
* A swap request does not interact with the trigger (`Swap`_).
* A backstop skip and a hold-off skip are one skip.

An event that is bound runs in full however late it starts. While the
triggers follow the prediction, every event starts within ``D + 16`` sample
periods of its trigger and no window is overwritten before it is read. A
window can still be overwritten when the DRAM is slower than its specified
latency or when a frame clock is lost. Such a window gives its line the
``overrun`` flag, in the line header and in the frame descriptor's count of
invalid lines, and its samples are undefined. The engines never wait for an
overwritten window, so the event ends and the next one starts.

Data end and loss
~~~~~~~~~~~~~~~~~

``evt.data_end`` sets ``end_row`` = ``data_end_row`` and ``end_valid`` of the
newest triggered context if its end row is not yet set. When a data end and a
trigger arrive in the same cycle, the data end row is used. ``evt.port_lost``
sets ``invalid`` of the newest triggered context while it is allocated, if the
lost port has a channel whose ``CHAN_MASK`` bit is clear. A loss in the same
cycle as a trigger flags the context that was newest before that trigger. The
lost port is then not in the marked row of that trigger, because a port in
the marked row shows ``evt.port_lost`` one cycle after ``evt.start`` at the
earliest (Front end, Loss and rejoin), so its loss flags the new context.

The ingress gets two loss timeouts and a row figure, whose use is given in
Front end, Loss and rejoin.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Signal
     - Bits
     - Value
   * - ``loss_cycles``
     - 8
     - the ``loss_cycles`` field of the newest triggered event, taken when it
       is bound, or ``TIMING.loss`` until the first event after reset has
       been bound
   * - ``rejoin_cycles``
     - 8
     - formed from the ``loss_cycles`` fields and change times of the newest
       entry and the entry that the next trigger would bind, as below
   * - ``reach_rows``
     - 17
     - the reach ``Z`` of the newest event's entry when its trigger binds it
       without a skip, 0 after a trigger that is skipped by the hold-off or
       the backstop or that consumes an entry, and ``REACH_NONE`` after a
       core reset

``loss_cycles`` and ``reach_rows`` change together, at the clock edge at the
end of the ``evt.start`` cycle of the trigger, so the ingress sees both from
the cycle after ``evt.start``. ``reach_rows`` is driven from a register. The
reach travels with the entry's other figures (`Figures of a trigger`_). A
trigger that the hold-off or the backstop skips takes ``loss_cycles`` from its
context as a bound trigger does, and sets ``reach_rows`` to 0, because its
event reads no rows. A trigger that consumes an entry without binding it
also sets ``reach_rows`` to 0. It takes the entry's ``loss_cycles`` from the
staged entry if its copy is complete, and otherwise leaves ``loss_cycles``
unchanged, because the ingress forms the rows that follow at that entry's
rate. A trigger that consumes nothing, a staging copy, a swap, a refused or
accepted request, a disable of the block, a data end and a release leave
both unchanged. A core reset sets ``reach_rows`` to ``REACH_NONE``, and
``loss_cycles`` follows ``TIMING.loss`` again, so until a trigger sets
``reach_rows`` ``loss_cycles`` decides loss alone.

Once a trigger after a core reset has taken ``loss_cycles`` from an entry
(a bind, a skip, or a consume whose staged copy is complete),
``rejoin_cycles`` is

.. code-block:: text

   rejoin_cycles = min(255, max0(loss_newest, loss_next),
                       floor((min(W_newest, W_next) - 1) / 2))

where ``loss_newest`` and ``W_newest`` are the ``loss_cycles`` field and the
change time ``W`` (`Hold-off figures`_) of the entry that ``loss_cycles`` was
last taken from, and ``loss_next`` and ``W_next`` those of the entry that the
next trigger would bind. ``max0`` is the larger of its two values, with a
value of zero, which turns the timeout off, counted as larger than every
other. Until then, ``rejoin_cycles`` is the larger of
``loss_cycles`` and ``loss_next``, and while no table is active and no swap
is pending it equals ``loss_cycles``. The entry that the next trigger would
bind is the context that waits for its trigger or, when none waits, the
staged entry. When neither exists while a table is active or a swap is
pending, which is the case while a staging copy is in progress, the values
used last are kept. ``rejoin_cycles`` is formed from the state of two cycles
earlier.

The last term is at most 8 sample periods of the faster entry, so a port
that stops for good after its rows are in is declared lost before the other
ports' FIFOs fill. It is at least 66 cycles, more than a sample period plus
``SYNC_STAGES + 2`` cycles at 10 MS/s (37.3 cycles), so a drop to the slower
rate is not a loss. With the limits of ``loss_cycles`` (Front end,
Configuration limits), ``rejoin_cycles`` is therefore more than a sample
period plus ``SYNC_STAGES + 2`` cycles at the rates of both entries and at
most 8 sample periods at the faster one, and it can be shorter than the
``loss_cycles`` of either entry. For a 40 MS/s entry with ``loss_cycles`` 20
and a 10 MS/s entry with 200 it is 66. A ``loss_cycles`` of zero in either
entry leaves the last term to decide, capped at 255, so a newest entry whose
``loss_cycles`` is zero turns the timeout off only until the rows of its
event are in.

Reset
-----

A core reset returns every register to its reset value, frees every context,
clears the staging register and the swap state, and marks the active table as
not valid, so nothing is allocated until a swap has been accepted. It sets
the hold-off state to the values of `Trigger hold-off`_, so the first trigger
bound after reset has ``D = 0``. The RAM
contents of both banks are undefined after reset and must be written again.
The ``frame_first`` bit of every entry counts as clear until the entry is
written, because the sequencer keeps its own copy of those bits and clears it
at reset. The
slave keeps every ready low while ``rst_n`` is low and until the first clock
edge at which ``rst_n`` is sampled high. ``bvalid`` and ``rvalid`` are low in
every cycle in which ``rst_n`` is low, the first one included, and a response
that was waiting for its ready is dropped. A request presented in the first
cycle after reset, or held through reset, is accepted at the following edge.
