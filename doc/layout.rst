Layout
======

The block is laid out on ASAP7 at a reduced size, with 256 snoop filter sets
and an 8 KiB metadata cache, selected by the macro ``NHN_LAYOUT``. The RTL and
the timing constraints (``syn/nhn.sdc``) are the same as at full size. Arrays
over 4,096 bits become ASAP7 RAM macros behind the RAM wrappers when
``NHN_ASAP7_MACROS`` is defined, and smaller arrays stay as flops.
``make synth`` times the full size, and ``make pnr`` lays out the reduced
size. ``tools/README.rst`` names the tool that runs each step.

Running the flow
----------------

``make pnr`` synthesizes the design at the layout size, places and routes it
with the stock OpenROAD flow scripts (``$FLOW_HOME``) on the configuration in
``syn/pnr/config.mk``, proves the routed netlist equal to its RTL and reads
the flow's reports. The whole block is the default top. You can lay out one
unit from the same configuration and constraints by naming its module:

.. code-block:: sh

   make pnr PNR_TOP=nhn_sf

Results are in ``build/pnr/<top>``: the synthesis reports in ``synth``, the
flow's folders in ``flow``, the equivalence job in ``prove`` and the summary
in ``summary.rpt``. ``PNR_CORES`` sets the threads of the flow (8 by
default).

The flow reads the slow (WC) and the fast (BC) corner of the cells. The RAM
macros have one Liberty file, which serves both corners and is read after
the cells, because the macros' time unit is the nanosecond. Macros get a
halo of 2 um.

Constraints
-----------

The clock is 450 MHz (2,220 ps). Every input and output port has a maximum
delay of 666 ps (30% of the period) and a minimum delay of 40 ps (inputs) or
0 ps (outputs). Setup has 60 ps of clock uncertainty for jitter and the skew
of the tree. Hold has 20 ps, because launch and capture share one clock edge.

The reset is released through a synchronizer, so the path from the reset
input is false. Before placement the synchronized reset is one unbuffered
net, so the recovery and removal checks of the registers' reset pins are left
out. The flow reads ``syn/nhn.sdc`` again at clock tree synthesis, where the
cells are placed, and from there on these checks are timed.

Pass criteria
-------------

``syn/pnr/report.py`` reads the flow's reports and fails on a missing report
or section, on a line that it cannot read, and on any of these conditions:

- a signal net with two or more pins that has no wire,
- a violation left by the detailed router,
- a negative setup or hold slack at either corner.

``syn/pnr/signoff.tcl`` runs at the end of the flow and writes the worst
slack of each corner and the count of unrouted nets into ``6_signoff.rpt``,
which the report reads. The equivalence proof passes only with a proof of
equivalence. A difference, a time-out or no answer fails.

Results
-------

The whole block at the layout size is far past the 40,000 cells up to which
the requirements lay a block out whole (the metadata cache alone has 131,547
cells after synthesis), so it is laid out unit by unit, starting with the
units that hold the RAM macros. Each row gives what ``make pnr
PNR_TOP=<unit>`` measured. Slacks are the worst of each corner in ps, cells
are standard cells after layout, and a unit not listed was not laid out.
These runs were made before the latest changes to the shared package (a
seventh error source and wider tracker generations), the metadata cache and
the request pipeline were merged, and they were not rerun.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Unrouted nets, router violations
     - Equivalence
   * - ``nhn_sf``
     - 23,251 (12)
     - 69.66
     - 35.95
     - 491.79
     - 1.04
     - 0, 0
     - proved
   * - ``nhn_md``
     - 200,537 (5)
     - -60.82
     - 22.89
     - 694.37
     - 12.25
     - 0, 0
     - not finished
   * - ``nhn_err_unit``
     - 15,782 (0)
     - 533.23
     - 59.11
     - 1,034.70
     - 17.93
     - 0, 0
     - proved

The metadata cache misses setup at WC on one endpoint, its ``idle_o`` output,
so its layout does not pass. The known-issues list gives the reason. Its
equivalence proof had run for over eight minutes without an answer when
these results were written, so it is open.

The equivalence checker proves each routed netlist against the RTL with the
registers matched freely and the RTL's power-up state chosen to suit, which
is weaker than a register-by-register match. A register-by-register job on
``nhn_sf`` ended without an answer, because layout renames and merges
registers.

Gate-level simulation
---------------------

``make gate`` runs the top-level ``smoke`` test on the synthesized netlist of
the whole block at the layout size, with the cell models of the PDK and no
timing. Every register of the netlist starts unknown. ``dv/gate/nhn_top.sv``
stands in for the home node under the testbench. It holds the netlist and
checks at every clock from the first reset release on that every control
output is known (credits, valids, AXI ready outputs, the APB response and
the interrupt). The testbench is built with ``NHN_GATE`` defined, which
leaves out the test modules and cover points that reach inside the design,
so only the tests of ``dv/tb/tb_tests.sv`` run on a netlist. The filter RAM
that one of those tests flips is absent from a netlist, so the stand-in
gives it a task that fails the test if it is called. The target is not part
of CI, because its synthesis (``make synth-layout``, 666,000 cells) takes
about twelve minutes on eight cores.
