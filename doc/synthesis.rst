Synthesis
=========

The block is synthesized with the stock OpenROAD flow scripts (ORFS) on the
ASAP7 PDK. ``syn/config.mk`` reads the sources in the order of
``rtl/hbf_rtl.f`` through the slang frontend, keeps the hierarchy and maps
the RAM wrappers onto the platform macros. ``syn/constraint.sdc`` holds the
clocks, port delays and exceptions. ``make synth`` runs the flow's synthesis
of the full-size block, times the netlist at the slow corner with
``syn/synth_timing.tcl`` and prints the figures with
``scripts/synth_report.py``. It needs ``FLOW_HOME`` and is not part of CI.
``make synth-unit-NAME`` synthesizes the unit ``NAME`` alone at full size
with ``syn/unit.sdc``, which times every port against the core clock. Its
interface ports take the interfaces' default parameters, so some port widths
differ from the unit's use in ``hbf_top``. The reduced size is selected by
passing ``HBF_REDUCED_DEFINES`` to the same config.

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

ASAP7 time is given in picoseconds.

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
   * - ``core_clk``
     - ``clk``
     - 3,000 ps (333 MHz)
   * - ``afe_clk_0`` to ``afe_clk_7``
     - ``afe_clk[p]``
     - 25,000 ps (40 MHz), one clock per port

.. list-table::
   :header-rows: 1

   * - Ports
     - Reference
     - Maximum
     - Minimum
   * - core inputs (``rst_n``, AXI4-Lite and AXI4 inputs)
     - ``core_clk``
     - 600 ps
     - 50 ps
   * - core outputs
     - ``core_clk``
     - 600 ps
     - 50 ps
   * - ``afe_data`` and ``afe_rst_n`` of port p
     - ``afe_clk_p``
     - 5,000 ps
     - 1,000 ps
   * - ``tx_trigger``
     - falling edge of every ``afe_clk_p``
     - 6,250 ps (a quarter period of skew)
     - 0 ps

The exceptions and their reasons are:

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - maximum delay of one core period between ``core_clk`` and each
       ``afe_clk_p``, both directions, and no hold check
     - every crossing goes through a two-stage ``hbf_sync`` (Gray pointers and
       reset handshake levels) or is a FIFO word read only after its pointer
       has been synchronized; the bound keeps the bits of a Gray pointer
       within one core period of each other
   * - false path between two AFE clocks
     - no logic joins two ports
   * - false path from ``tx_trigger`` to ``core_clk``
     - the core copy of the trigger is taken through a two-stage
       ``hbf_sync``
   * - false path from ``rst_n`` and ``afe_rst_n`` in the synthesis timing
       only
     - the reset nets are not buffered before placement, so only data pins
       are timed there

Results
-------

The full-size ``make synth`` has not been completed. The flow's synthesis of
the whole block was started once and stopped after 40 minutes, still in its
coarse passes on a shared machine. The slang frontend elaborates every
instance as a module of its own, so the eight engines and the 1,024 ring
banks are each synthesized separately. The units below were synthesized
alone at full size and timed at the slow corner (WC) at 3,000 ps, before
placement.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst setup slack
     - Measured by
   * - ``hbf_iq``
     - 345,115
     - 49,056
     - 64 ``fakeregfile_32x46``
     - +764 ps, into the read enable of a history macro (2 cells); in the
       multiplier arrays +1,034 ps (42 cells, product to first adder level)
     - ``make synth-unit-hbf_iq``
   * - ``hbf_out``
     - 44,777
     - 12,437
     - 24 ``fakeregfile_64x64``, 4 ``fakeregfile_128x64``
     - +1,199 ps, from the line stride register input to the line offset
       product (25 cells), measured before the newest-write guard was added
     - ``make synth-unit-hbf_out``
   * - ``hbf_sum``
     - 60,000
     - 9,101
     - none
     - +1,559 ps, from the event shift input to the rounding register
       (19 cells)
     - ``make synth-unit-hbf_sum``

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
config and SDC as ``make synth-unit-NAME``, and ``SIZE=reduced`` adds the
reduced-size defines. ``syn/pnr_timing.tcl`` then loads the final layout
with its extracted parasitics and records the cell count and area, the
signal nets with no routed wire, and the worst setup and hold slack at the
slow (WC) and fast (BC) corners. ``scripts/pnr_report.py`` prints these
with the detailed router's last violation count and the run time, and fails
on an unrouted net, a router DRC violation, negative slack, or a missing
report or figure. ``make pnr`` lays out every unit in ``PNR_FULL_UNITS`` and
``PNR_REDUCED_UNITS`` of the Makefile, one after another, and fails if any
of them fails. Layout runs with 4 threads (``PNR_CORES``).

The floorplan takes a core utilization of 40% and a placement density of
0.55. A unit laid out alone brings its whole interface out as pins, which is
far more than its die edge holds at the platform's default spacing
(``hbf_engine_seq`` has 3,218 pins on a core of 35 um square). Pins are
therefore placed on M4 and M6 for horizontal edges and M5 and M7 for
vertical edges, one track apart.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``hbf_engine_seq``, full size
   * - Cells after synthesis
     - 4,024
   * - Cells after layout (buffers and clock tree included, fill and taps
       left out)
     - 4,904
   * - Cell area, core area, utilization
     - 573.9 um2, 1,237.7 um2, 46.4%
   * - Worst setup slack, WC and BC
     - +1,552.6 ps, +2,039.7 ps
   * - Worst hold slack, WC and BC
     - +8.3 ps, +24.2 ps
   * - Unrouted nets, router DRC violations
     - 0, 0 (1,036 after the first routing iteration)
   * - Layout run time, floorplan to finish
     - 69.0 min on the shared machine at a load average of 20 to 28
   * - Measured by
     - ``make pnr-unit-hbf_engine_seq``

The worst hold paths start at input ports, whose minimum delay is 50 ps. No
other unit has been laid out. The cell counts below are from the flow's
synthesis of each unit alone at the reduced size.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the reduced size
     - Reason
   * - ``hbf_sum``
     - 15,152, 5,816 port bits
     - under 40,000 cells, but not laid out for lack of time
   * - ``hbf_apod``
     - 32,368 and 16 ``fakeram7_256x32``, 2,722 port bits
     - under 40,000 cells, but not laid out for lack of time
   * - ``hbf_ingress``
     - 74,342
     - past 40,000 cells, because each port's FIFO storage is 18,500 cells
       of flip-flops. It also has the frame clocks, which ``syn/unit.sdc``
       does not describe
   * - ``hbf_out``
     - 92,984 (``u_intake`` 53,600, ``u_xfer`` 39,077)
     - past 40,000 cells
   * - ``hbf_ctl``
     - 175,833
     - past 40,000 cells

The other units synthesized alone at full size (``hbf_dly``, ``hbf_geom``,
``hbf_xbar``, ``hbf_iq``, ``hbf_out`` and ``hbf_sum``) are past 40,000 cells
there. No unit outside the table above has been synthesized at the reduced
size.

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

The synthesized netlist of the whole block has not run a top-level test,
because the whole block has not been synthesized.
