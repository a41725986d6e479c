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
