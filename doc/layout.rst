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

From clock tree synthesis on, the ports are timed against a virtual clock
(``clk_io``) with a source latency of 100 ps. The flops that drive and take
a unit's ports sit on the same clock tree as the unit's own flops, so they
see the clock after an insertion delay too. Against an ideal port clock,
each input would launch a whole tree ahead of the flops it feeds, and the
hold repair would run out of buffers on units with many inputs. The units laid out have insertion delays of about 90 to 570 ps, so the
100 ps lies at the low end of that range. Before placement every clock is
ideal, so ``make synth`` is unchanged.

The block's reset input enters a two-flop synchronizer, so the path from
``rst_ni`` of ``nhn_top`` is false. Every unit takes the synchronizer's
output, a flop on the same clock, on its own ``rst_ni``, so a unit laid out
alone times its reset input like any other input (666 ps maximum and 40 ps
minimum delay against the port clock). Before placement the reset is one
unbuffered net, so the recovery and removal checks of the registers' reset
pins are left out. The flow reads ``syn/nhn.sdc`` again at clock tree
synthesis, where the cells are placed, and from there on these checks are
timed at both corners. They form the path group ``asynchronous``, and the
layout fails if a corner has none.

Pass criteria
-------------

``syn/pnr/report.py`` reads the flow's reports and fails on a missing report
or section, on a line that it cannot read, and on any of these conditions:

- a signal net with two or more pins that has no wire,
- a violation left by the detailed router,
- a negative setup, hold, recovery or removal slack at either corner,
- no recovery or removal check at either corner.

``syn/pnr/signoff.tcl`` runs at the end of the flow and writes the worst
slack of each corner and the count of unrouted nets into ``6_signoff.rpt``,
which the report reads. The equivalence proof passes only with a proof of
equivalence. A difference, a time-out or no answer fails.

Results
-------

The whole block at the layout size is far past the 40,000 cells up to which
the requirements lay a block out whole (731,003 cells after synthesis), so
it is laid out unit by unit. Each row gives what ``make pnr
PNR_TOP=<unit>`` measured on the final RTL and constraints. Slacks are the
worst of each corner in ps, the recovery and removal columns the worst of
both corners, and cells are standard cells after layout. Every unit has
every net routed, no router violation, and its routed netlist proved equal
to its RTL. The pins of every unit take every track, and the crypto
interface and the registers, whose dies are set by their pin count, were
run with ``CORE_UTILIZATION=30`` on the make command line instead of 40.
The data path was run with ``HOLD_SLACK_MARGIN=30`` on the make command
line, because the hold repair of its paths from RAM read data needs that
margin at WC. The trackers' run is described below the table. The
trackers, the request pipeline, the metadata cache, the region state, the
tracker supply, the snoop filter and the registers were laid out on the
final RTL. The RTL of every other unit is the same as in its run, apart
from types added to the packages that the unit does not use.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Worst recovery
     - Worst removal
     - Result
   * - ``nhn_md``
     - 189,524 (5)
     - 284.07
     - 45.02
     - 898.50
     - 10.69
     - 512.24
     - 83.10
     - passed
   * - ``nhn_sf``
     - 19,511 (12)
     - 136.51
     - 49.00
     - 558.33
     - 12.92
     - 984.59
     - 102.67
     - passed
   * - ``nhn_ctr_ser``
     - 50,320 (0)
     - 153.00
     - 32.87
     - 508.47
     - 10.88
     - 766.61
     - 75.55
     - passed
   * - ``nhn_req_pipe``
     - 37,034 (0)
     - 62.01
     - 26.84
     - 455.24
     - 8.04
     - 768.67
     - 89.04
     - passed
   * - ``nhn_cry_if``
     - 14,864 (0)
     - 691.13
     - 26.15
     - 761.38
     - 17.16
     - 1,421.48
     - 40.90
     - passed
   * - ``nhn_mp_state``
     - 39,808 (0)
     - 286.78
     - 42.69
     - 567.41
     - 17.91
     - 562.50
     - 132.73
     - passed
   * - ``nhn_mp_data``
     - 212,150 (18)
     - 9.72
     - 12.17
     - 457.33
     - 28.97
     - 345.28
     - 100.61
     - passed
   * - ``nhn_trk_supply``
     - 5,105 (0)
     - 252.19
     - 41.14
     - 683.07
     - 5.35
     - 1,237.78
     - 80.63
     - passed
   * - ``nhn_txn``
     - 433,968 (8)
     - 1.66
     - 26.81
     - 428.33
     - 10.32
     - 188.28
     - 130.66
     - passed
   * - ``nhn_port``
     - 10,019 (0)
     - 662.83
     - 19.77
     - 750.46
     - 11.95
     - 1,227.92
     - 37.77
     - passed
   * - ``nhn_mem_port``
     - 22,316 (0)
     - 650.84
     - 25.16
     - 740.06
     - 13.60
     - 1,234.19
     - 37.68
     - passed
   * - ``nhn_err_unit``
     - 15,072 (0)
     - 452.78
     - 17.90
     - 957.04
     - 13.98
     - 1,215.72
     - 47.95
     - passed
   * - ``nhn_regs``
     - 7,125 (0)
     - 547.60
     - 61.19
     - 696.07
     - 8.87
     - 1,278.35
     - 61.19
     - passed
   * - ``nhn_evt_ctr``
     - 5,353 (0)
     - 372.58
     - 32.21
     - 602.19
     - 26.01
     - 1,156.60
     - 98.75
     - passed
   * - ``nhn_region_init``
     - 3,374 (0)
     - 647.12
     - 59.50
     - 738.75
     - 10.43
     - 1,314.95
     - 63.96
     - passed
   * - ``nhn_recovery``
     - 467 (0)
     - 382.28
     - 58.77
     - 742.03
     - 10.31
     - 1,306.11
     - 70.36
     - passed

The trackers were run with ``HOLD_SLACK_MARGIN=15`` on the make command
line. Their worst setup path at WC runs from the input ``adat_in_i`` to a
register of the data buffer and has 1.66 ps to spare, and the known-issues
list gives its cause. The top-level glue
(``nhn_top``, ``nhn_coh_sub``, ``nhn_mp_sub`` and the reset synchronizer)
has not been laid out, so the wire from the synchronizer to the units'
reset inputs is timed only by the units' input delay.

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
of CI, because its synthesis (``make synth-layout``, 731,003 cells) takes
about three minutes on eight cores. The smoke test passed on the netlist
of the final RTL, with every control output known in each of the 303 cycles
after reset release.
