Synthesis
=========

The block is synthesized with the stock OpenROAD flow scripts (ORFS) on the
ASAP7 PDK. ``syn/config.mk`` reads the sources in the order of
``rtl/hbf_rtl.f`` through the slang frontend, keeps the hierarchy and maps
the RAM wrappers onto the platform macros. The same config serves synthesis
and layout, of the top and of every unit alone. It needs ``FLOW_HOME`` and
is not part of CI.

``make synth`` is a bottom-up run at full size. Every unit of ``hbf_top`` is
synthesized alone with ``make synth-unit-NAME`` and ``syn/unit.sdc``, and
timed at the slow corner at 3,000 ps with ``syn/synth_timing.tcl``. A unit
that is instantiated several times, such as the engine, is synthesized once.
The engine is synthesized through its four parts (``hbf_engine_seq``,
``hbf_dly``, ``hbf_apod`` and ``hbf_interp``). ``make synth-top`` then
synthesizes the top with every unit as a black box, which leaves the top's
wiring and the engines' own logic between their parts (``hbf_engine_delay``,
the tag pipeline and the slot selection), and times it against the units'
port budgets. The runs are independent, and ``SYNTH_PARALLEL`` of them (2 by
default) run side by side. The flow itself runs serially inside each,
because make runs the flow's two-target synthesis rule twice when the two
share job slots. ``scripts/synth_report.py`` then prints one row per unit and
one for the top (cells, area, macros, worst setup slack with the worst
path's start and end, run time and peak memory) and fails on a missing
report, an unparsed line or negative slack. A unit that does not finish
leaves no report, so it fails the run.

The slang frontend refuses a black box with interface ports ("interface port
on blackbox instance unsupported"), so ``make synth-top`` lets slang
elaborate the whole design, where every interface becomes flat ports, and
``syn/blackbox_units.tcl`` turns the unit modules into black boxes
afterwards. It runs in the canonicalization step of the flow through
``SYNTH_CANONICALIZE_TCL``, and also writes the port declarations of the
black boxes. The flow's hierarchy pass refuses a black box without a cost,
so the top is synthesized with ``SYNTH_HIERARCHICAL=0``, and the script
marks the module of every engine ``keep_hierarchy`` instead. The top's own
wiring is flattened, while the logic of each engine between its parts (the
weight products of its 16 lanes among it) stays a module of its own, so ABC
maps the engines one at a time and never the whole shell at once. OpenROAD cannot
link a cell that has no LEF, so ``syn/shell_timing.tcl`` times the netlist in
OpenSTA alone. It first writes a liberty cell for every black box, whose
arcs carry the same port budgets as ``syn/unit.sdc``, from
``syn/boundary.tcl``. An input of a unit must be
reached by the input delay that the unit's own run assumed, and an output
of a unit is reached when the unit's output delay leaves the rest of the
period. Both arcs give up the setup uncertainty, which each unit's own run
kept. A direct wire between two units therefore has a slack of exactly the
setup uncertainty (150 ps), a wire between a port of the block and a unit a
slack of exactly zero, and a negative slack there means that the budgets
disagree. The block's inputs drive the shell without their driving cell,
because the unit's own run timed it.
``make synth-top SIZE=reduced`` builds the top at the reduced size, with two
engines, and ``make synth-unit-NAME SIZE=reduced`` builds a unit at the
reduced size that its layout uses (see "Layout"), or else at the block's
reduced size.

Unit ports take the interfaces' default parameters, so some port widths
differ from the unit's use in ``hbf_top``. The reduced size is selected by
passing ``HBF_REDUCED_DEFINES`` to the same config.

Netlist of the reduced top
--------------------------

``make synth-top-reduced`` writes one netlist of the whole reduced top for
the gate-level test (see the verification page, "Gate-level simulation").
Synthesized in one run, the reduced top had not reached ABC after 105
minutes at 8.6 GB, so it is built bottom-up from the shell of ``make
synth-top SIZE=reduced`` and one run per unit (``make
synth-top-part-NAME``). In a unit's run, ``syn/unit_in_top.tcl`` lets slang
elaborate the whole reduced top, black-boxes the other units, deletes the
shell's own logic and keeps every instance of the unit. The unit's modules
therefore have the names and ports of the shell's black boxes, with the
interface widths of the top and not the defaults of a unit alone. The shell
nets that lose their driver are tied to zero, and the unit is synthesized
with its hierarchy kept, so no constant reaches its logic. The runs go
``SYNTH_PARALLEL`` at a time, the longest first. ``scripts/link_netlist.py``
then joins the shell and the units' modules into
``results/asap7/hbf_top_reduced/hbf_top.v`` under ``WORK_HOME``. It fails
if a black box has no module of exactly its ports, if a module comes from
two runs, or if a run's top has other ports than the shell. The unit runs
are not timed.

RAM mapping
-----------

Every RAM of the design is an instance of ``hbf_ram_1rw`` (one port),
``hbf_ram_1r1w`` (one read and one write port on one clock) or
``hbf_ram_2clk`` (AFE FIFO storage, written on the frame clock and read
asynchronously on the core clock). Simulation always uses the flip-flop
model of each wrapper. When ``HBF_ASAP7_MACROS`` is defined, which only the
synthesis config does, an ``hbf_ram_1rw`` or ``hbf_ram_1r1w`` of 1,024 bits
or more is built from platform macros instead. The wrapper tiles the array
in depth and width with the macro shape that gives the least total area,
counting the 2 um placement halo around each macro, so no array is ever
mapped onto a macro that cannot hold its share whole.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros
     - Notes
   * - ``hbf_ram_1rw``
     - ``fakeram7_64x21``, ``64x25``, ``64x28``, ``128x64``, ``256x32``,
       ``256x34``, ``2048x39``, ``64x256``, ``256x256``
     - no write mask, so the unused bits of the last column are written as
       zero
   * - ``hbf_ram_1r1w``
     - ``fakeregfile_32x46``, ``64x64``, ``128x64``
     - write mask tied to all ones
   * - ``hbf_ram_2clk``
     - none
     - flip-flops in every build, because no platform macro has two clocks

Read data is registered in the macro and held until the next read, as in the
flip-flop model. A depth-tiled wrapper registers the row of each read and
selects that row's output, so it holds in the same way. The platform ships no
simulation models of the macros. ``dv/lib/asap7`` holds the testbench's own
models, with read data held through writes and idle cycles and, for the
register files, old data returned when a read meets a write of the same word.
``make unit-ram`` checks both wrappers over shapes that cover a single macro,
depth tiling, width tiling, an address narrower than the macro and arrays that
stay flip-flops. ``make unit-ram_macros`` runs the same testbench with
``HBF_ASAP7_MACROS`` defined and the macro models in place.

Constraints
-----------

``syn/constraint.sdc`` holds the clocks, port delays and exceptions of the
block, and ``syn/unit.sdc`` those of a unit synthesized or laid out alone.
Both read the shared values, clocks and port loads from ``syn/clocks.sdc``,
and the AFE frame clocks from ``syn/afe.sdc``. ASAP7 time is given in
picoseconds and capacitance in femtofarads.

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
   * - ``core_clk``
     - ``clk``
     - 3,000 ps (333 MHz)
   * - ``core_io``
     - none (virtual, for the core ports)
     - 3,000 ps
   * - ``afe_clk_0`` to ``afe_clk_7``
     - ``afe_clk[p]``
     - 25,000 ps (40 MHz), one clock per port

Clock latency of the hand-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register of the block hangs on one balanced core clock tree, which is
taken to reach the registers 200 ps after the ``clk`` port
(``tree_insertion``). The core port delays of the block are given against
that edge at the registers, not against the edge at the port, and the unit
layouts assume the same. The integrator's registers on the AXI4-Lite, AXI4,
``rst_n`` and ``irq`` ports must therefore be clocked from the same balanced
tree, or the delays must be moved by the difference. Before the tree is
built, ``core_clk`` carries the 200 ps as its ideal latency. The flow drops
every clock latency at clock tree synthesis, that of a virtual clock too, so
the SDC adds the 200 ps to each port delay against ``core_io`` itself.

.. list-table::
   :header-rows: 1

   * - Ports
     - Reference
     - Maximum
     - Minimum
     - In the SDC, against ``core_io``
   * - core inputs (``rst_n``, AXI4-Lite and AXI4 inputs)
     - ``core_clk`` at the registers
     - 600 ps
     - 50 ps
     - 800 ps and 250 ps
   * - core outputs (AXI4-Lite and AXI4 outputs, ``irq``)
     - ``core_clk`` at the registers
     - 600 ps
     - 50 ps
     - 400 ps and -150 ps
   * - ``afe_data`` and ``afe_rst_n`` of port p
     - ``afe_clk_p``
     - 5,000 ps
     - 1,000 ps
     -
   * - ``tx_trigger``
     - falling edge of every ``afe_clk_p``
     - 6,250 ps (a quarter period of skew)
     - 0 ps
     -

Margins and port loads
~~~~~~~~~~~~~~~~~~~~~~

Every SDC applies the same margins and port loads, from the variables at
the top of ``syn/clocks.sdc``. The clock uncertainty is the only margin
besides the 50 ps of hold repair (``HOLD_SLACK_MARGIN``), because the flow
times each corner with the NLDM libraries alone, without derates for
on-chip variation and without crosstalk.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Setting
     - Value
     - Reason
   * - setup uncertainty of ``core_clk`` and ``core_io``
     - 150 ps
     - 5% of the period: about 50 ps of cycle-to-cycle jitter of the
       on-chip PLL, and 100 ps for on-chip variation and crosstalk on long
       paths, which the flow does not analyse
   * - hold uncertainty of ``core_clk`` and ``core_io``
     - 30 ps
     - a hold check compares one edge with itself, so it carries no jitter,
       only the skew that on-chip variation adds between two branches of
       the tree
   * - setup uncertainty of each ``afe_clk_p``
     - 250 ps
     - 1% of the period. The frame clock comes from the ADC through an LVDS
       receiver and carries more jitter than the core clock
   * - hold uncertainty of each ``afe_clk_p``
     - 50 ps
     - the frame clock tree of a port is small, but its source is off chip
   * - driving cell of every input, clocks included
     - ``BUFx2_ASAP7_75t_R``
     - a mid-size buffer, the platform's own choice for the driver of a
       port, so that the first cell of a unit sees a real slew and a load
       that depends on its fanout
   * - load of every output
     - 4.0 fF
     - the input of such a buffer (0.51 fF) and about 20 um of signal wire
       at the platform's 0.173 fF/um, the reach of a wire to a neighbouring
       unit

The exceptions and their reasons are:

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - maximum delay of one core period between ``core_clk`` (and
       ``core_io``) and each ``afe_clk_p``, both directions, and no hold
       check
     - every crossing goes through a two-stage ``hbf_sync`` (Gray pointers and
       reset handshake levels) or is a FIFO word read only after its pointer
       has been synchronized; the bound keeps the bits of a Gray pointer
       within one core period of each other
   * - false path between two AFE clocks
     - no logic joins two ports
   * - false path from ``tx_trigger`` to ``core_clk``
     - the core copy of the trigger is taken through a two-stage
       ``hbf_sync``
   * - false path from ``rst_n`` and ``afe_rst_n`` to registers, in the
       synthesis timing only
     - the flow removes the buffers that synthesis puts on the reset nets
       and builds the reset trees again at placement, so these paths are
       timed in the layouts

The synthesis timing does time the paths from ``rst_n`` to output ports,
on the reset net as synthesized and without wire delay, and the report of a
unit gives the worst path from each reset port. ``make synth-unit-hbf_out``
on the RTL of commit cc602aa and ``make synth-unit-hbf_ctl`` on that of
commit 9d8672b give:

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Outputs reached from ``rst_n``
     - Worst slack at WC
   * - ``hbf_out``
     - ``axi.arvalid``, ``axi.rready``, ``axi.awvalid``, ``axi.bready``,
       ``axi.wvalid``
     - +1,342.1 ps (``axi.rready``)
   * - ``hbf_ctl``
     - ``axil.bvalid``, ``axil.rvalid``
     - +1,148.3 ps
   * - ``hbf_ctl``
     - ``axil.awready``, ``axil.wready``, ``axil.arready``
     - +1,130.7 ps (``axil.wready``)

Units alone
~~~~~~~~~~~

A unit synthesized or laid out alone has its ports timed against
``core_io`` with the same 200 ps, because its neighbours' registers hang on
the block's tree as its own do. ``hbf_ingress`` also gets the AFE frame
clocks, port delays and exceptions of the block from ``syn/afe.sdc``. A port
wired straight to a port of the block (``rst_n``, ``axil``, ``axi`` and
``irq``, in ``hbf_ctl``, ``hbf_out`` and, for ``rst_n``, every unit) takes
the block's own delays of the table above, so the unit layouts time these
ports exactly as the hand-off states them. The maximum delay of every other
port follows the register boundary of its signal (see the block design,
"Register boundary"), which ``syn/boundary.tcl`` lists per unit. A side that
registers the signal needs 600 ps and leaves the rest of the period to the
other side, and a signal with logic on both sides gives each side half the
period. ``syn/unit.sdc`` stops with an error if a listed port is missing.

.. list-table::
   :header-rows: 1

   * - Port of a unit alone
     - Maximum delay
   * - input from a register of the neighbour, and any input not listed
     - 600 ps
   * - input from logic of the neighbour, into a register of this unit
     - 2,400 ps
   * - input from logic of the neighbour, into logic of this unit
     - 1,500 ps
   * - output from a register, and any output not listed
     - 2,400 ps
   * - output from logic, into a register of the neighbour
     - 600 ps
   * - output from logic, into logic of the neighbour
     - 1,500 ps
   * - ports of the block
     - 600 ps, as in the hand-off

The minimum delay of a port between units is 50 ps (``io_min``), the
earliest a neighbour's register changes after its clock edge. Both delays
are counted from the clock edge at the registers, 200 ps after the port, as
for the block. Before the tree is built, the synthesis timing checks setup
only.

A unit whose own tree is far from 200 ps is given the difference as
``HBF_TREE_LAG`` in ``syn/config.mk``. Its ports, those of the block
included, are then timed against its own tree, because the block's balanced
tree reaches the unit's clock pin that much sooner or later and every
register, the neighbours' included, at one time. ``hbf_store`` has a lag of
450 ps (see "Layout"). ``hbf_timebase`` has 14 registers and a tree of 63 to
69 ps at WC, so it has a lag of -135 ps. Against 200 ps, every registered
output of it had to hold 135 ps longer than on the block's tree, and the
hold repair stopped at its buffer limit (``RSZ-0060``). Once the store is in
the block, the block's tree reaches every register about 650 ps after the
port, and the hand-off latency must follow it.

One latency serves both corners, because OpenSTA takes no latency per
corner. At the fast corner the tree is faster, so a registered input of a
unit is checked at BC against a neighbour that launches later than one on
the same tree would, by the difference between 200 ps and the unit's tree
at BC. The hold uncertainty and the hold margin cover 80 ps of it.

Because a registered output is given only 600 ps, the worst path of a unit
whose logic is short is often the path from its output register to the
port.

Results
-------

``make synth SYNTH_PARALLEL=3`` was run from an empty build folder on commit
d34bf7e, on the present constraints, beside other work at a load average of
3 to 12 on eight cores, and took 92 minutes. Every unit but ``hbf_ctl`` met
3,000 ps at the slow corner before placement. The RTL of ``hbf_ctl`` has
changed since, and its row below is of ``make synth-unit-hbf_ctl`` on the
RTL of commit 9d8672b, on which every multiplier operand of the checker's
own units is taken from a register. No other unit changed between the two
commits. Run time is the wall time of the flow's
synthesis and timing steps, as ``scripts/synth_report.py`` sums it from the
logs, and memory is the largest peak of any step.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 16 32 10

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst setup slack, path
     - Run time, peak memory
   * - ``hbf_timebase``
     - 73
     - 11.0
     - none
     - +287.5 ps, ``issue_cycle`` to the ``sched.issue_k`` output (2 cells)
     - 0.3 min, 0.3 GB
   * - ``hbf_engine_seq``
     - 4,522
     - 571.2
     - none
     - +335.3 ps, the ``eng_ctx`` register to its output (1 cell)
     - 0.7 min, 0.3 GB
   * - ``hbf_apod``
     - 32,518
     - 9,648.8
     - 16 ``fakeram7_256x32``
     - +342.4 ps, the ``out_inside`` register to its output (1 cell)
     - 4.4 min, 0.4 GB
   * - ``hbf_sum``
     - 60,119
     - 9,100.0
     - none
     - +288.3 ps, the stream data register of ``u_merge`` to ``strm.data``
       (2 cells)
     - 4.5 min, 0.5 GB
   * - ``hbf_out``
     - 43,594
     - 12,275.8
     - 24 ``fakeregfile_64x64``, 4 ``fakeregfile_128x64``
     - +334.3 ps, the descriptor write index of ``u_intake`` to
       ``ctl.out_desc_write_index`` (1 cell)
     - 2.5 min, 0.5 GB
   * - ``hbf_xbar``
     - 158,864
     - 20,770.4
     - none
     - +342.4 ps, a response data register of an engine port to its output
       (1 cell)
     - 6.5 min, 1.0 GB
   * - ``hbf_geom``
     - 259,153
     - 45,298.2
     - 32 ``fakeregfile_128x64``, 12 ``fakeregfile_32x46``, 4
       ``fakeregfile_64x64``
     - +233.6 ps, the step register of the iterated CORDIC stage of
       ``u_line`` through one pair of iterations (55 cells)
     - 23.5 min, 1.2 GB
   * - ``hbf_dly``
     - 264,084
     - 53,221.5
     - 64 ``fakeregfile_32x46``, 48 ``fakeregfile_64x64``
     - +313.6 ps, the ``dly.out_frac`` register to its output (2 cells)
     - 22.5 min, 1.3 GB
   * - ``hbf_iq``
     - 344,169
     - 48,936.5
     - 64 ``fakeregfile_32x46``
     - +334.9 ps, the ``rf.ready`` register to its output (1 cell)
     - 31.2 min, 1.5 GB
   * - ``hbf_ingress``
     - 299,376
     - 45,040.4
     - none
     - +334.4 ps on the core clock, the ``evt.admitted`` register of
       ``u_align`` to its output (1 cell), and +2,391.7 ps on the frame
       clocks
     - 8.9 min, 1.7 GB
   * - ``hbf_interp``
     - 492,079
     - 57,017.4
     - none
     - +342.4 ps, an output register to its port (1 cell)
     - 34.5 min, 2.1 GB
   * - ``hbf_store``
     - 271,868
     - 379,123.7
     - 1,024 ``fakeram7_256x32``
     - +307.8 ps, the ``ring.committed_row`` register of group 0 to its
       port (2 cells)
     - 27.0 min, 2.4 GB
   * - ``hbf_ctl``
     - 716,217
     - 113,106.0
     - 58 ``fakeregfile_128x64``, 11 ``fakeregfile_32x46``, 4
       ``fakeregfile_64x64``
     - +11.9 ps, the ``tbl_data`` register of ``u_regs`` to its output
       (1 cell). Inside the unit +152.9 ps, the product of ``u_mul_need``
       through the sag of ``hbf_ctl_span_sets`` to its ``set`` register
       (57 cells)
     - 46.1 min, 2.8 GB
   * - ``hbf_top``, units as black boxes
     - 345,503
     - 57,748.0 (black boxes left out)
     - none
     - 0.0 ps, the wire from ``u_ctl/irq`` to the ``irq`` port (1 cell)
     - 27.6 min, 1.5 GB

In most units the worst path is a register driving its port against the
600 ps left by the neighbour. The worst paths into logic are +403.1 ps in
``hbf_engine_seq`` (``sched.issue_frame_start`` to its register), +429.6 ps
in ``hbf_apod``, +369.7 ps in ``hbf_out`` (``strm.data`` into the input
FIFO of ``u_intake``), +382.8 ps in ``hbf_store``, +507.6 ps in
``hbf_ingress``, +614.4 ps in ``hbf_iq``, +698.8 ps in ``hbf_interp`` (the
set select ``in_set`` to the difference register of a lane, 32 cells),
+757.1 ps in ``hbf_dly``, +1,198.5 ps in ``hbf_xbar`` and +1,341.0 ps in
``hbf_sum``.

In ``make synth-top`` every direct wire between two units has a slack of
exactly zero, because the two budgets fill the period. The timing step lists
the worst 20,000 endpoints, which at full size are all such wires, so the
per-block list names only two of the eight engines. ABC maps the eight
engines one after another. ``make synth-top SIZE=reduced`` (two engines)
gave 85,275 cells, the 17 black boxes included, and met 3,000 ps with 0.0 ps
on the wire from ``u_ctl/irq`` to ``irq``, on the RTL of commit 360a5af,
which has changed since.

Every group of ``hbf_store`` keeps its own copy of the ring state and every
lane its own write slot (Front end, Ring store), because a single write slot
register driving the address of all 1,024 macros missed the period by
8,323.5 ps.

``hbf_out`` has 43,895 cells at full size and 42,972 cells (9,797.7 um2,
28 macros, +494.7 ps) at the reduced size (``make synth-unit-hbf_out
SIZE=reduced``). On the RTL before the three changes below the same flow
gave 48,671 and 93,056 cells, and the full size had 44,777 before the
newest-write guard. The hazard match is made at the read pass, against the
slots from the response pointer up to the read (compounding protocol,
"Comparison with the RTL"), so the match register, the two priority encoders
and a wait pointer per slot are gone. The gather banks of ``hbf_out_intake``
are at least 32 words deep, so the wrapper maps each to one
``fakeregfile_32x46`` at the reduced size. With 16 words of 32 bits a bank
fell under the wrapper's 1,024-bit threshold, and the 16 banks took 9,869
flip-flops and most of the intake's cells. The jobs carry only the fields
of a header or descriptor, 118 bits in place of the 256-bit image of its
first two beats, and the block is laid out when its slot is filled.

.. list-table::
   :header-rows: 1

   * - Module (cells)
     - Full, before
     - Full, after
     - Reduced, before
     - Reduced, after
   * - ``hbf_out_intake``
     - 7,257
     - 6,329
     - 52,857
     - 5,991
   * - ``hbf_out_xfer``, its own logic
     - 34,135
     - 30,190
     - 32,924
     - 29,582
   * - ``hbf_out_guard``
     - 6,924
     - 7,021
     - 6,968
     - 7,044
   * - RAM wrappers
     - 355
     - 355
     - 307
     - 355
   * - ``hbf_out``
     - 48,671
     - 43,895
     - 93,056
     - 42,972

Most of what remains is the slot table of ``hbf_out_xfer``. Its 64 block
addresses, kinds, lines and flags are flip-flops (about 3,000 of the 4,054
of ``hbf_out_xfer``), because the guard compares every address at once and
five pointers (read pass, write address, write data, read and write
response) read the table in the same cycle. ``hbf_out_guard`` holds the 64 address comparators
of 34 bits and the two products of the block address. The block data itself
is in macros: the gather banks, the new block of each slot (8
``fakeregfile_64x64``) and the old block read for compounding (4
``fakeregfile_128x64``).

The submodules of ``hbf_out`` take their control signals as plain ports,
because two instances of one modport would each declare every output and
leave the other's outputs undriven, which the flow's structural check
refuses once the hierarchy is kept.

Layout
------

The whole block is far past 40,000 cells (one engine alone had 530,743), so
it is laid out unit by unit. ``make pnr-unit-NAME`` runs the flow's
synthesis, floorplan, placement, clock tree synthesis, routing and finishing
steps on one unit from ``syn/config.mk`` and ``syn/unit.sdc``, the same
config and SDC as ``make synth-unit-NAME``. ``SIZE=reduced`` builds the unit
at its own reduced size, given by ``PNR_REDUCED_NAME`` in the Makefile.
``syn/pnr_timing.tcl`` then loads the final layout with its extracted
parasitics and records the cell count and area, the signal nets with no
routed wire, the worst setup and hold slack at the slow (WC) and fast (BC)
corners, and the earliest and latest arrival of the clock at a sink at each
corner. ``scripts/pnr_report.py`` prints these with the detailed
router's last violation count and the run time, and fails on an unrouted
net, a router DRC violation, negative slack, or a missing report or
unparsed line. ``make pnr`` lays out every unit in ``PNR_UNITS``, one after
another and each at its layout size, and fails if any of them fails. Layout
runs with 4 threads by default (``PNR_CORES``).

The floorplan takes a core utilization of 40% and a placement density of
0.55. A unit laid out alone brings its whole interface out as pins, which is
far more than its die edge holds at the platform's default spacing
(``hbf_engine_seq`` has 3,218 pins on a core of 35 um square). Pins are
therefore placed on M4 and M6 for horizontal edges and M5 and M7 for
vertical edges, one track apart.

Hold is repaired to 50 ps of slack (``HOLD_SLACK_MARGIN``) and not to zero.
The repair times the clock tree with wires estimated from placement and
global routing, and the routed tree of ``hbf_sum`` reaches its sinks about
30 ps sooner at BC than that estimate. A path between two registers of the
unit keeps most of its slack, because its launch and capture move together.
A registered output is launched on the tree but checked against the ideal
``core_io``, so it loses the whole difference. With a margin of 20 ps,
``hbf_sum`` ended at -9.1 ps of hold slack at BC on such outputs.

The hold repair of clock tree synthesis runs from ``syn/cts_repair.tcl``
(``POST_CTS_TCL``) in place of the step's own (``SKIP_CTS_REPAIR_TIMING``),
with the same arguments and a buffer limit of one per instance
(``HBF_HOLD_BUFFER_PERCENT``), followed by detailed placement and its check
as in the stock step. A unit alone registers most of its input bits straight
from its ports, and each needs two or three hold buffers once its tree is
built. The resizer's default limit of a fifth of the instance count
(``RSZ-0060``) stopped ``hbf_sum`` after 3,408 buffers and ``hbf_xbar``
after 4,876. The flow's own metrics of the step are written before the
hook, so they show the slack before this repair. The repair after global
routing keeps the default limit.

A unit of more than about 40,000 cells at full size is laid out at a reduced
size, chosen to route in about two hours on the shared machine. Only the
size defines of the block are changed (``HBF_GROUPS``, ``HBF_ENGINES`` and
``HBF_BANK_WORDS``), so every pipeline stage and the structure of each lane,
port and engine are kept. Units that have no size parameter are laid out at
full size.

.. list-table::
   :header-rows: 1
   :widths: 18 12 34 14 22

   * - Unit
     - Size
     - Parameters
     - Cells after synthesis
     - Note
   * - ``hbf_timebase``
     - full
     - none
     - 73
     -
   * - ``hbf_engine_seq``
     - full
     - none
     - 4,145
     -
   * - ``hbf_xbar``
     - reduced
     - ``HBF_GROUPS=2``, ``HBF_ENGINES=2``
     - 14,672
     - 9,117 port bits
   * - ``hbf_sum``
     - reduced
     - ``HBF_ENGINES=2``
     - 15,294
     -
   * - ``hbf_apod``
     - full
     - none
     - 32,353
     - 16 macros
   * - ``hbf_store``
     - reduced
     - ``HBF_GROUPS=1``, ``HBF_ENGINES=1``, ``HBF_BANK_WORDS=64``
     - 33,518
     - 128 macros. With two groups it has 65,350 cells and 256 macros
   * - ``hbf_ingress``
     - reduced
     - ``HBF_GROUPS=1``, ``HBF_ENGINES=1`` (one AFE port)
     - 37,434
     - the port's FIFO storage is 18,555 cells
   * - ``hbf_out``
     - full
     - none
     - 43,725
     - 28 macros, 42,972 cells at two engines on earlier RTL
   * - ``hbf_interp``
     - reduced
     - ``LANE_COUNT=1`` (one lane, both coefficient sets)
     - 53,687
     - 492,079 cells at 16 lanes, on earlier RTL
   * - ``hbf_iq``
     - reduced
     - ``HBF_ENGINES=1`` (4 lines)
     - not known
     - 345,115 at full size, on earlier RTL
   * - ``hbf_dly``
     - reduced
     - ``HBF_GROUPS=1``, ``HBF_ENGINES=1`` (4 tracker states per lane)
     - not known
     - 264,084 at full size, on earlier RTL
   * - ``hbf_ctl``
     - reduced
     - the block's reduced size
     - 175,833
     - on earlier RTL
   * - ``hbf_geom``
     - full
     - none
     - 273,802
     - on earlier RTL

With one group, the rotation of ``hbf_xbar`` and the cross-port alignment
of ``hbf_ingress`` have a single member, so ``hbf_xbar`` keeps two groups.
The ingress layout still contains a whole AFE port with its FIFO, both of
its clocks and its synchronizers, and ``syn/afe.sdc`` accepts the one-bit
``afe_clk`` and ``afe_rst_n`` of such a build.

``hbf_ctl`` and ``hbf_geom`` have no size parameter that brings them near
40,000 cells, so their layouts would take far longer than two hours and more
memory than the shared machine has. They need size parameters of their own
in the RTL (fewer table entries or square-root stages), which have not been
added. ``hbf_interp`` still has 53,687 cells at one lane, and its detailed
routing needed more than 10 GB. A count given as not known is that of a
synthesis that had not finished when these figures were taken.

Results
~~~~~~~

The layouts below are of the present constraints. ``hbf_timebase`` and
``hbf_engine_seq`` were laid out one at a time with 4 threads
(``PNR_CORES``) at a load average of 1 to 5, before the hold margin was
raised from 20 to 50 ps and before the hook of the hold repair, which they
did not need. ``hbf_sum`` was laid out on commit 1709e7e with 2 threads at
a load average of 4 to 11. Its floorplan and placement steps are those of
the attempt before it in the same build folder, whose config differed only
in the hold margin, which these steps do not use. ``hbf_out`` was laid out
on commit cc602aa with its lag of 150 ps, at a load average of 1 to 11. The
steps up to global routing ran with 6 threads and the rest with 4, because
detailed routing with 6 threads ran out of memory on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Figure
     - ``hbf_timebase``, full size
     - ``hbf_engine_seq``, full size
     - ``hbf_sum``, reduced size
     - ``hbf_out``, full size
   * - Measured by
     - ``make pnr-unit-hbf_timebase``
     - ``make pnr-unit-hbf_engine_seq``
     - ``make pnr-unit-hbf_sum SIZE=reduced``
     - ``make pnr-unit-hbf_out``
   * - Cells after layout (buffers and clock tree included, fill and taps
       left out)
     - 83
     - 5,411
     - 24,751
     - 62,329 and 28 macros
   * - Cell area, core area, utilization
     - 11.5 um2, 26.6 um2, 43.2%
     - 644.9 um2, 1,416.6 um2, 45.5%
     - 3,084.9 um2, 5,772.6 um2, 53.4%
     - 13,946.3 um2, 31,018.6 um2, 45.0%
   * - Worst setup slack, WC
     - +277.0 ps (``issue_cycle`` register to ``sched.issue_k``)
     - +220.2 ps (``eng_ctx`` register to its port)
     - +202.1 ps (a ``strm.data`` register of ``u_merge`` to its port)
     - +116.0 ps (the ``write_error`` register of ``u_xfer`` to
       ``ctl.out_write_error``)
   * - Worst setup slack, BC
     - +407.1 ps (the same path)
     - +297.7 ps (``sched.issue_frame_start`` to its register)
     - +428.4 ps (the same path)
     - +149.0 ps (``strm.data[39]`` to its register in ``u_intake``)
   * - Worst hold slack, WC
     - +61.2 ps (``rst_n`` to a ``ring_cycle`` register)
     - +68.6 ps (register to register)
     - +97.7 ps (``prod.slot[0]`` to a ``tag_q`` register of engine 0)
     - +126.5 ps (register to register)
   * - Worst hold slack, BC
     - +22.9 ps (register to register)
     - +4.2 ps (a ``release_pending_buf`` register to ``release_buf``)
     - +15.7 ps (a ``strm.data`` register of ``u_merge`` to its port)
     - -2.8 ps (a ``w_data_q`` register to ``axi.wdata[3]``), 15
       outputs failing with -10.7 ps in all
   * - Clock latency at the sinks, WC and BC
     - 62.7 to 68.8 ps, 29.9 to 32.7 ps
     - 161.6 to 186.1 ps, 77.3 to 91.2 ps
     - 204.8 to 234.6 ps, 104.0 to 123.9 ps
     - 299.1 to 532.7 ps, 173.5 to 402.9 ps
   * - Hold buffers
     - none
     - 136, for 50 endpoints, in clock tree synthesis
     - 8,669 for 2,476 endpoints in clock tree synthesis, 30 for 41
       endpoints after global routing
     - 15,728 for 6,255 endpoints in clock tree synthesis, 785 for 310
       endpoints after global routing
   * - Unrouted nets, router DRC violations
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
   * - Layout run time, floorplan to finish
     - 1.1 min
     - 7.6 min
     - 38.9 min, of which detailed routing 26.1 min at 6.4 GB
     - 89.6 min, of which detailed routing 57.5 min at 19.7 GB
   * - Result
     - clean, and ``make gate-timebase`` passes on the final netlist
     - clean, and ``make gate-engine_seq`` passes on the final netlist
     - clean, and ``make gate-sum`` passes on the final netlist
     - missed by hold at BC. There is no gate-level test of ``hbf_out``

Every layout times ``rst_n`` with the block's own delays, and every slack
above includes the clock uncertainty. The worst hold slack at BC of
``hbf_engine_seq`` (+4.2 ps) and of ``hbf_sum`` (+15.7 ps) is below the
margin to which hold was repaired, on a registered output in both, because
the routed tree is faster than the estimate of the repair (see "Layout").
In ``hbf_sum`` the registered lane and tag inputs of both engines needed the
hold buffers, which added 25.5% to its cell area.

``hbf_out`` misses in the same way by more. With its lag, a registered
output must hold until 330 ps after the ideal clock edge, which is the
minimum port delay of 50 ps against a clock 350 ps late, plus the hold
uncertainty. The hold repair after global routing brought every path to
50 ps of slack in its own estimate, which put the sinks 214.5 to 495.1 ps
after the clock port at BC. The routed tree reaches them 41 to 92 ps
sooner, so 15 registered outputs of the AXI4 master end below zero (9 bits
of ``axi.wdata``, 2 of ``axi.awaddr``, 1 of ``axi.araddr``, and
``axi.bready``, ``axi.rready`` and ``axi.arvalid``). A larger hold margin
for this unit or a smaller lag may cover the difference. Neither has been
tried. The hold buffers of the registered outputs are about twice as slow at
WC as at BC, and the worst of these outputs (``ctl.out_write_error``) had
+39.5 ps of setup slack at WC after global routing and +116.0 ps in the
final layout. Against the lag, the routed tree reaches the sinks
around the 350 ps at which the ports are timed at WC (299.1 to 532.7 ps),
and mostly before it at BC (173.5 to 402.9 ps).

The paths from ``rst_n`` to the AXI4 valid and ready outputs and to
``strm.ready`` are timed with the block's port delays. Their slack in the
final layout of ``hbf_out`` is given below. The gate of ``strm.ready`` was
taken out of the RTL after this run, so that path now starts at a register.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Output
     - Setup, WC
     - Setup, BC
     - Hold, WC
     - Hold, BC
   * - ``axi.arvalid``
     - +1,219.3 ps
     - +1,425.5 ps
     - +470.0 ps
     - +278.0 ps
   * - ``axi.rready``
     - +1,324.1 ps
     - +1,479.7 ps
     - +370.1 ps
     - +224.8 ps
   * - ``axi.awvalid``
     - +1,248.7 ps
     - +1,438.1 ps
     - +437.4 ps
     - +261.5 ps
   * - ``axi.wvalid``
     - +1,160.5 ps
     - +1,415.7 ps
     - +505.1 ps
     - +283.3 ps
   * - ``axi.bready``
     - +1,324.2 ps
     - +1,479.8 ps
     - +370.0 ps
     - +224.7 ps
   * - ``strm.ready``
     - +485.5 ps
     - +618.7 ps
     - +319.0 ps
     - +189.3 ps

``hbf_apod`` was laid out on the earlier constraints, alone with 2 threads
at a load average of 4 to 14, on the RTL of e11e41b (``make
pnr-unit-hbf_apod``). It had 33,280 cells and 16 macros, 9,896.7 of
24,371.6 um2 (40.6%). The worst setup slack was +166.5 ps at WC and
+351.9 ps at BC (an ``out_weight`` register to its port), the worst hold
slack +48.9 ps and +23.0 ps, and no net was left unrouted. The layout took
175.2 min, of which detailed routing 139.7 min at 12.5 GB. It missed by two
router DRC violations, so ``make gate-apod`` was not run.

Both DRC violations of ``hbf_apod`` are M5 spacing between the ``clk`` pin
and the pins of ``ctl.ctx_cfg[1178]`` and ``ctl.ctx_cfg[1179]``, one track
away on each side of it at the bottom edge. The router reached these two
in its fifth iteration and kept them through its 61st and last. Every
other net routed clean, so the pin placement, which puts each pin one
track from the next, is the cause and not the design. The clock pin needs free tracks beside it, which has not
been tried. After clock tree synthesis the clock reached the sinks 339 to
448 ps after the clock port at WC (an OpenSTA query of the placed tree,
outside the make target), well past the insertion budget, and the hold
repair added 872 buffers for 302 registered inputs. In the final layout the
report gives 213.8 to 300.3 ps at WC and 136.1 to 187.2 ps at BC. Global
routing used 8.7% of the capacity with no overflow, and the detailed router
had 5,500 violations after its first iteration.

The other layout runs, in this tree or in copies of it and of its earlier state:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make pnr-unit-hbf_timebase``, without the hold margin
     - routed with no DRC violation and all setup met, but -4.6 ps of hold
       slack at BC at ``sched.ring_read``. This run is the reason for
       ``HOLD_SLACK_MARGIN``
   * - ``make pnr-unit-hbf_timebase`` on the present constraints without
       its lag
     - stopped in clock tree synthesis at the resizer's buffer limit
       (``RSZ-0060``) after 102 hold buffers, with -6.1 ps of hold slack
       left at ``sched.ring_k``. Every registered output had to hold until
       150 ps after the edge, and the uncertainty and the margin besides,
       on a tree of 65 ps. This run is the reason for the lag of
       ``hbf_timebase``
   * - ``make pnr-unit-hbf_sum SIZE=reduced``, two engines and two groups,
       minimum port delays of 50 ps
     - stopped in clock tree synthesis. The hold repair found 1,139
       endpoints, the registered lane inputs of both engines, up to
       185.9 ps short, and stopped at the resizer's buffer limit after
       3,384 buffers (``RSZ-0060``). This run is the reason for the
       insertion budget in ``syn/unit.sdc``
   * - ``make pnr-unit-hbf_apod``, minimum port delays of 50 ps
     - passed clock tree synthesis after the hold repair added 2,482 buffers
       for 546 endpoints. It was stopped in detailed routing after about
       three hours, in its second pass with about 2,900 violations left
   * - ``make pnr-unit-hbf_sum SIZE=reduced``, hold margin of 20 ps
     - routed with no DRC violation and all setup met, but -9.1 ps of hold
       slack at BC from the ``prod.credit[0]`` register to its port, and
       -8.7 ps on ``strm.data``. The clock reached that register 137.6 ps
       after the clock port at BC in the timing of global routing and
       106.7 ps in the routed layout. This run is the reason for the margin
       of 50 ps
   * - ``make pnr-unit-hbf_xbar SIZE=reduced`` on commit 1709e7e
     - missed. It passed clock tree synthesis after 16,951 hold buffers for
       7,937 endpoints, mostly the registered ``engine.rsp_data`` and
       ``group.req_row`` inputs, which added 37.4% to the cell area, with no
       setup violation. Global routing then stopped with 149 overflows
       (``GRT-0116``), 78 on M4 and 53 on M2
   * - the same with a core utilization of 28% and a placement density of
       0.40 for this unit, not kept in the config
     - missed. The larger core gave a longer tree (average sink wire
       169.8 um), and the hold repair of clock tree synthesis reached its
       limit of one buffer per instance (``RSZ-0060``) after 24,646 buffers
       for 4,535 endpoints, with +30.6 ps of hold slack left against the
       margin of 50 ps. No setting that routes ``hbf_xbar`` with its hold
       buffers has been found
   * - ``make pnr-unit-hbf_out``, full size, commit e53e730 (stock hold
       repair, margin of 20 ps), without a lag
     - missed. Setup failed at WC on 13 registered outputs after global
       routing, worst -50.6 ps at ``ctl.out_read_error``, because the tree
       reached the sinks 382 to 558 ps after the clock port at WC. This run
       is the reason for the lag of ``hbf_out``
   * - ``make pnr-unit-hbf_interp SIZE=reduced``, one lane, 53,687 cells
       after synthesis, commit e53e730, 1 thread
     - missed. Hold was met with its margin after 1,398 buffers for 1,145
       endpoints in clock tree synthesis, and after global routing (no
       overflow, 13.2% of the capacity) the worst setup slack was
       +101.0 ps at WC. Detailed routing was stopped at 30% of its first
       iteration at 10.8 GB (4.0 GB at 10%, 8.2 GB at 20%), to free memory
       on the shared machine
   * - ``make pnr-unit-hbf_store SIZE=reduced``
     - stopped in clock tree synthesis (``RSZ-0060``, the resizer's buffer
       limit). With a macro halo of 4 um at a core utilization of 20%,
       detailed placement placed all 33,518 cells and the clock buffers
       among the 128 macros. After the tree was built, the setup repair
       left 297 endpoints failing at WC, worst -203.5 ps at the
       ``ring.rsp_valid`` port. The hold repair found 4,213 endpoints, worst
       -403.9 ps at the write data pins of the bank macros, and stopped
       after 10,479 buffers. An earlier run with a halo of 2 um stopped
       earlier, because detailed placement could not place three leaf clock
       buffers (``DPL-0036``) among the macros

The hold and setup failures of ``hbf_store`` have one cause. Its 128 bank
macros spread the clock tree over the whole core, and the tree reached the
macros at least 600 ps after the clock port. The worst hold path ends at a
write data pin fed straight from ``row.data``, whose minimum input delay is
250 ps, and the macro's hold time is 50 ps, so the clock arrived 603.9 ps
after the edge plus the delay of that input path. That is about 450 ps past
the insertion budget. The same late clock launches the registered outputs,
such as ``ring.rsp_valid``, which must reach their port 600 ps after the
edge. No RTL change shortens either path. The block's balanced tree delays the store's neighbours as much as the
store's own registers, so the second attempt times the store's ports 450 ps
later (``HBF_TREE_LAG``). On the same tree and the earlier constraints this would take the worst hold
path to +46.1 ps and ``ring.rsp_valid`` to +246.5 ps, and it takes 450 ps
from every path that starts at an input, compared with the first attempt.
The outputs driven straight from a register (such as ``ring.rsp_valid``,
``row.take`` and ``ring.committed_row``) must then hold until 600 ps after the
edge at BC as well, where the tree is faster, and are expected to need hold
buffers. The second attempt has not been run. Its report gives the earliest
and latest clock arrival at both corners, against which the lag can be
checked.
``hbf_ingress``, ``hbf_iq``, ``hbf_dly``, ``hbf_ctl`` and ``hbf_geom``
have not been laid out at all.

The clean layouts of the present constraints are those of
``hbf_timebase``, ``hbf_engine_seq`` and ``hbf_sum``, and the first two
have not been repeated with the hold margin of 50 ps. ``hbf_xbar``,
``hbf_out`` and ``hbf_interp`` missed as listed above. Every other unit must
be laid out again for sign-off at both corners, and each report's clock
latency must be checked against the unit's lag (200 ps with none).

Assembled block
~~~~~~~~~~~~~~~

The unit layouts time every port of the block with the block's own delays,
each unit against its own tree. They cannot show that the block's tree
reaches every register at the latency that the hand-off states, because the
tree above the units' clock pins exists only in a layout of the assembled
block. ``make pnr-top-reduced`` makes one. It lays out the netlist of
``make synth-top-reduced`` flat, with ``syn/constraint.sdc`` and one clock
tree, and reports it with ``syn/pnr_timing.tcl`` and
``scripts/pnr_report.py`` as for a unit. Its setup and hold slack at both
corners then time the block's ports once with propagated clocks, and its
clock latency is the figure to which ``tree_insertion`` must be set.

``make pnr-top-reduced`` has not run. ``make synth-top-reduced`` has not
written its netlist, and the reduced top holds at least the 175,833 cells of
``hbf_ctl`` and the 273,802 of ``hbf_geom``, which have no size parameter.
That is several times what the shared machine can route.

Gate-level check
----------------

``make gate-engine_seq`` compiles the final netlist of ``hbf_engine_seq``
(``6_final.v``) with ``dv/gate/hbf_gate_engine_seq.sv`` and the platform's
ASAP7 cell models (RVT, typical corner) under Icarus. The flip-flop models
are UDPs with no initial value, and nothing initializes them, so every
register starts at X. The testbench holds ``rst_n`` low for 16 cycles,
drives the timebase schedule and idle values on every other input, and
checks at each of the next 300 cycles that every control output
(``cmd_valid``, ``cmd_first``, ``cmd_last``, ``release_valid``,
``release_buf``, ``eng_ctx``, ``eng_busy``) is 0 or 1. The command payload
is qualified by ``cmd_valid`` and is not checked. The test passes. With
``rst_n`` held high from the start, the same testbench reports unknown
control outputs at every cycle and fails.

``make gate-NAME`` reads the macro models of ``dv/lib/asap7`` with the
netlist and takes the netlist of the unit at its layout size, or at the size
given with ``SIZE``. The testbenches of the other units check the same way.
Where a neighbour's valid or count could hold the outputs at known values
without a reset, it is driven to X until reset ends.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Control outputs checked
     - Inputs held
   * - ``hbf_gate_timebase``
     - every output of ``sched``
     - none besides ``rst_n``
   * - ``hbf_gate_apod``
     - ``out_valid``
     - ``in_valid`` and table writes low
   * - ``hbf_gate_sum`` (two engines)
     - ``prod.credit``, ``strm.valid``
     - ``prod.valid`` low, ``strm.ready`` high
   * - ``hbf_gate_xbar`` (two groups, two engines)
     - ``group.req_valid``, ``engine.rsp_valid``
     - both valids X in reset and low after it, ``sched.ring_k`` toggling
   * - ``hbf_gate_store`` (one group)
     - ``row.take``, ``ring.rsp_valid``, ``ring.committed_row``
     - ``row.count`` and ``ring.req_valid`` X in reset and zero after it,
       one ring write cycle in 65
   * - ``hbf_gate_ingress`` (one AFE port)
     - ``ctl.pattern_error``, every strobe of ``evt``, ``row.count``
     - ``row.take`` X in reset and low after it, a 40 MHz frame clock,
       ``afe_rst_n`` low with ``rst_n`` for 64 core cycles

``make gate-timebase`` and ``make gate-sum`` pass on the final netlists of
the clean layouts above. The other four pass on the synthesized netlist
(``1_2_yosys.v``) of their unit at its layout size, given to the target
with ``GATE_NETLIST``, and have not run on a final netlist, because no
layout of these units has finished. With ``rst_n`` held high from the
start, ``hbf_gate_sum``, ``hbf_gate_store`` and ``hbf_gate_ingress`` fail.
``hbf_gate_xbar`` still passes then, because each of its valid outputs is registered straight from
an input valid one cycle earlier, so it cannot tell a missing reset from a
present one.

The synthesized netlist of the whole block has not run a top-level test,
because neither the whole block nor the reduced top has been synthesized
flat, and a gate-level top would need the netlists of all units joined
through the top's interfaces.
