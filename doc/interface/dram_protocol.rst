Compounding protocol
====================

The compounding read-modify-write, the hazard guard, the two rings and the
error handling of ``hbf_out`` form a memory-ordering protocol. Its rules are
stated here once, as the two Murphi models in ``dv/model/murphi`` check them,
and they complete the DRAM interface section above. ``make model`` runs the
models with rumur. It is not part of CI.

Rules
-----

Every block and header takes one of the 64 places in stream order and keeps
it until its write response. The hazard guard holds the block address of a
place for that whole time, which includes the time before its compounding read
is issued. A compounding read whose address is held by an earlier place waits
until that place has its write response. Holding the address only from the
moment the write data is formed is not enough. A later angle can then read a
block whose read by the previous angle is still outstanding, and both angles
merge onto the same old content, so the earlier of the two is lost. In the
message model, with two reads outstanding, this needs a line that ends before
its first sample, whose header is its only place. With three reads it also
happens to a line of one block.

A block leaves the gather buffer when it takes a place. ``strm.ready`` is low
while the next sample of a line falls in a gather block that is still waiting
for a place. No rule lets a place wait for a later stream word, so the stream
cannot stall the writes that would free it.

The header of a line is written after every sample block of the same line and
event. Reads return in issue order, so when a compounding header is merged the
read errors of its line's sample blocks in the same event are already known,
and ``read_error`` is set from them. A read error on the header read itself
merges against zero. The header then keeps only the angles and flags from that
angle on, and ``read_error`` marks it.

A frame is accepted only while ``U + V < N - 1``. Without the spare entry a
frame can be accepted with ``N - 1`` entries owned by software. Its
descriptor then makes ``W`` equal to ``R``, and software sees an empty ring.

A descriptor is written only after every block and header write of its frame
has its response, and the frame's entry and buffer slot are never written while
software owns them. An error response to a descriptor write advances ``W``
all the same, and the entry keeps its old content. Software can tell this case
from the frame number, which is then not larger than that of the previous
descriptor it consumed, and from ``out_write_error``.

Contexts are released without waiting for descriptors. An incomplete frame is
closed only by the next event with ``frame_first``, and that event needs a free
context, so a release that waited for the descriptor could stop the stream.

Software must give every angle of a compound set the same lines with the same
depth. A later angle whose line is longer than the first angle's compounds onto
the old content of the buffer slot. Only a line that ended early shows it, by
the flags that its first angle left in the header. The models assume this rule.

Models
------

The message model (``hbf_out_msg.m``) has the stream source, the output unit at
transaction level, a DRAM slave and software. The stream is a sequence of
events with ``frame_first``, ``frame_last`` and ``skipped`` chosen freely. The
angle of an event is 0 with ``frame_first`` and one more than the previous
event otherwise, so every frame is one compound set. A line either runs to its
full length or ends earlier with a flag. Contexts are allocated in cyclic
order and freed by the unit's release. The slave samples a read at any time
between its address and its response, commits writes in issue order at any
time before their responses, and can answer any one read and any one write
with an error. Software consumes descriptors at any time. A stream word, a
read response or a write response that the receiving state does not expect
is an error.

The pipeline model (``hbf_out_pipe.m``) steps the unit one clock cycle at a
time. Each cycle chooses the next stream word, ``arready``, ``awready`` (with
the write data), a read response, a write response and an error on either.
Every decision of the cycle is made on the registered state, so a write
response frees its address for the read issue in the next cycle, not in the
same one. The stream delivers one frame of two angles. A read samples the
memory at its address handshake and a write commits at its response, the order
in which a read that passes a write sees stale data. The model holds a gather
block until the write response of its block, the longest that the stall rule
allows. A second run (``pipe_rtl``) uses the rules of the unit described
under Comparison with the RTL. With two angles no block ever has two earlier
places, so a third run (``pipe_rtl_3``) checks the unit's rules with three
angles of one line, where a read must wait for the newer of two writes of its
block, and covers that case.

Both models check:

* ownership: no read is issued while another operation on its block is in
  flight (a read not yet answered, a merge not yet written, or a write not yet
  answered)
* data: no angle is added twice to a block, and when the descriptor is issued
  every block and header of the frame holds exactly the angles that reached
  it, unless the header carries a flag or the frame is flagged incomplete or
  with a write error
* order: a header write never ahead of its line's blocks, responses matching
  the oldest outstanding request, and in the message model descriptors in
  frame order and ring order
* reservations, in the message model: software-owned and reserved entries
  never exceed ``N - 1``, and no write lands in a slot that software owns
* deadlock: no reachable state is stuck, including with full read, write and
  place queues, a response held for any number of cycles and an error
  response at any step. The message model proves that every reachable state
  can drain, with a rumur liveness property. That pass takes several minutes
  on the pipeline model, so there rumur's deadlock check is used instead. A
  run has only a finite number of cycles that change the state without moving
  a word, request or response, so a state from which nothing can move again
  always leads to one in which every cycle leaves the state unchanged, which
  that check reports.

A run without a change must also reach every cover property of its model: all
places taken, all reads and all writes outstanding, a read held by the guard,
read errors on a block and on a header, write errors, and in the message model
a dropped frame, a frame closed by the next one, and skipped and discarded
events, and in the pipeline model a stream word held by a gather block. With
two entries a frame is accepted only while software owns none, so a frame
accepted beside owned entries is left to ``ring_full`` of ``unit-out``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Message model
     - Pipeline model
   * - lines per event
     - 1
     - 2
   * - sample blocks per line, samples per block
     - 1, 1
     - 2, 1
   * - angles
     - 3
     - 2
   * - events per run
     - 3
     - 2
   * - descriptor ring entries ``N``
     - 2
     - one frame, no ring
   * - contexts
     - 2
     - released in order, not reused
   * - places, reads, writes outstanding
     - 4, 2, 2
     - 3, 2, 2
   * - gather blocks per line
     - not modelled
     - 1, held until the write response (until the block takes a place in
       ``pipe_rtl``)
   * - error responses per run
     - one read and one write
     - one, read or write

Both models restart from reset when they have drained, so every state of a
run is also checked after any earlier run. What they leave out:

* the message model has one line per event and one block per line. With two
  lines, an earlier version of the model had not finished after five minutes
  at 25.9 million states. With one line of two blocks, or with four events,
  the search ended at about 5.3 million states but the liveness pass had not
  finished after five minutes. The interleaving of lines and blocks is
  covered by the pipeline model.
* the pipeline model has one frame, so it has no descriptor ring, dropped or
  incomplete frames, and a read never samples late nor a write commits early.
  The message model covers them. With two error responses per run it took
  1,294,762 states and 251 s, too close to five minutes on a loaded machine,
  so ``make model`` runs one.
* neither model has data values, saturation, partial blocks, the header
  fields other than the angle mask and the flags, frame numbers past the run,
  or a reset in mid-traffic.

Results
-------

``make model`` runs each model and then the negative controls, two threads
each, and reports every run with its state count and time. A negative control
changes one constant of a model and must fail with the named check, which
shows that the check can fail. The figures below are from one run of ``make
model`` on the shared development machine. A control stops at its first error,
and where that happens varies from run to run with the order in which the two
threads search.

.. list-table::
   :header-rows: 1

   * - Run
     - Change
     - Result
     - States
     - Rules fired
     - Time
   * - ``msg``
     - none
     - no error, every cover property reached
     - 684,592
     - 1,887,865
     - 23 s
   * - ``pipe``
     - none
     - no error, every cover property reached
     - 501,828
     - 3,367,229
     - 99 s
   * - ``pipe_rtl``
     - the guard and gather release of the unit
     - no error, every cover property reached
     - 643,221
     - 4,500,308
     - 121 s
   * - ``pipe_rtl_3``
     - as above, with three angles of one line
     - no error, every cover property reached
     - 95,612
     - 672,343
     - 20 s
   * - ``msg_guard_from_data``
     - address held from the formed write data
     - two operations in flight on one block
     - 66,872
     - 160,474
     - 0 s
   * - ``msg_lost_angle``
     - as above, without the ownership checks, three reads
     - block or header misses an angle
     - 332,246
     - 858,240
     - 4 s
   * - ``msg_ring_spare``
     - frame accepted while ``U + V < N``
     - reservations within the ring
     - 249
     - 341
     - 0 s
   * - ``msg_early_descriptor``
     - descriptor not waiting for the frame's responses
     - header of another frame
     - 85
     - 102
     - 0 s
   * - ``pipe_no_guard``
     - no hazard guard
     - two operations in flight on one block
     - 2,903
     - 10,362
     - 1 s
   * - ``pipe_early_descriptor``
     - descriptor not waiting for the frame's responses
     - header misses an angle
     - 14,714
     - 62,994
     - 2 s
   * - ``pipe_oldest_match``
     - ``pipe_rtl_3`` with a read that waits for the oldest earlier place
       of its block
     - two operations in flight on one block
     - 31,308
     - 164,653
     - 4 s

Each counterexample is a directed case of ``unit-out``:

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Case
   * - two angles read the header of a line without samples while the first
       read is outstanding
     - ``header_hazard``: three angles, lines that end at depth 0, the first
       compounding header reads held for 1,200 and 2,500 cycles
   * - the same on a one-block line with three reads outstanding
     - ``short_lines``: three angles of lines of 1 to 16 samples, block reads
       held for 900 and 2,000 cycles
   * - a frame accepted into the last free entry
     - ``ring_full``
   * - a descriptor written before the responses of its frame
     - every case, because the DRAM model of the testbench fails a
       descriptor write that finds an earlier write unanswered
   * - full queues with a response held
     - ``held_read`` and ``held_write``: a read, then a write response, held
       for 20,000 cycles, with 16 reads and then 16 writes outstanding
   * - error responses on a header write and a descriptor write
     - ``write_errors``

The ownership check of the models is also made by the DRAM model of the
``unit-out`` testbench in every case: it fails a read of a block whose write
or whose earlier read is still outstanding.

Comparison with the RTL
-----------------------

``hbf_out_xfer`` keeps the places in a table of 64 slots with fill, commit,
read-pass, write-address, write-data and response pointers. The slots from
the response pointer up to the commit pointer are exactly the places that
wait for their write responses. A compounding read is issued only when no
slot from the response pointer up to its own holds the same block address, so
it waits until the newest earlier write of its block has its response, exactly
as the rules above require. The match is made at the read pass, against the
addresses that the slots took at commit, so an address is held from the
commit of its place. The unit is stricter in one place, which the DRAM
interface section allows: a descriptor takes a slot and waits until every
earlier slot has its write response.
``hbf_out_intake`` frees a gather block when the transfer unit takes its job
into a slot, through a job queue of four entries that the models do not have.
The address of a job is formed in a four-stage pipeline of ``hbf_out_guard``
and written into its slot at commit, which the models do not have either.
Its run ``pipe_rtl`` has the guard of the unit, with the address held from
the moment the place is taken and the read held until no earlier place has
the same address, and frees a gather block when its block takes a place. It
finds no error, so the unit's rules add no deadlock at the model's size.

With the guard of a copy of ``hbf_out_guard`` disabled (``pass_blocked`` tied
low) and the bound checkers left out, ``header_hazard`` run first fails at its
first compounding header read, where the DRAM model of the testbench finds a
read of a block whose write is still outstanding. The unmodified unit passes
every case of ``unit-out``.
