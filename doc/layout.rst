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
hold repair ran out of buffers on units with many inputs (the crypto
interface stopped at -80.9 ps at WC). The 100 ps is below the insertion
delay of every unit laid out (about 90 to 570 ps). Before placement every
clock is ideal, so ``make synth`` is unchanged.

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
the requirements lay a block out whole (741,942 cells after synthesis), so
it is laid out unit by unit. Each row gives what ``make pnr
PNR_TOP=<unit>`` measured. Slacks are the worst of each corner in ps and
cells are standard cells after layout. The pins of every unit take every
track, and the crypto interface and the registers, whose dies are set by
their pin count, were run with ``CORE_UTILIZATION=30`` on the make command
line instead of 40. The data path was run with ``HOLD_SLACK_MARGIN=20`` on
the make command line instead of 10, because its first run on the earlier
RTL missed hold at WC by 0.5 ps.

The first group was run on this release's final constraints and on its
RTL after the common encoder change (the metadata cache, the region state
block, the data path, the counter serializer and the tracker supply on the
final RTL, the others before the last changes of those units and the
trackers, which they do not contain). The second group was run earlier in
the release, on the constraints with an ideal port clock and on the RTL
before the common priority encoder and arbiter were rebuilt in two levels,
and was not run again.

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
     - Result
   * - ``nhn_md``
     - 190,427 (5)
     - 280.97
     - 29.23
     - 892.66
     - 10.52
     - 0, 0
     - proved
     - passed
   * - ``nhn_sf``
     - 18,427 (12)
     - 178.73
     - 41.14
     - 575.68
     - 13.25
     - 0, 0
     - proved
     - passed
   * - ``nhn_ctr_ser``
     - 48,922 (0)
     - 174.87
     - 33.10
     - 513.96
     - 14.96
     - 0, 0
     - proved
     - passed
   * - ``nhn_req_pipe``
     - 36,272 (0)
     - 71.46
     - 19.01
     - 462.45
     - 10.27
     - 0, 0
     - proved
     - passed
   * - ``nhn_cry_if``
     - 13,931 (0)
     - 687.73
     - 21.19
     - 759.83
     - 10.15
     - 0, 0
     - proved
     - passed
   * - ``nhn_mp_state``
     - 39,037 (0)
     - 238.44
     - 47.79
     - 543.17
     - 19.46
     - 0, 0
     - proved
     - passed
   * - ``nhn_mp_data``
     - 197,245 (18)
     - -14.99
     - 15.58
     - 442.51
     - 19.55
     - 0, 0
     - proved
     - failed
   * - ``nhn_trk_supply``
     - 4,606 (0)
     - 379.52
     - 38.70
     - 720.10
     - 6.63
     - 0, 0
     - proved
     - passed
   * - ``nhn_txn``
     - 450,179 (8)
     - -113.40
     - 19.14
     - 381.80
     - 8.71
     - 0, 0
     - proved
     - failed
   * - ``nhn_port``
     - 13,178 (0)
     - 662.19
     - 56.15
     - 750.31
     - 16.98
     - 0, 0
     - proved
     - passed (earlier)
   * - ``nhn_mem_port``
     - 27,233 (0)
     - 617.07
     - 54.55
     - 726.14
     - 13.78
     - 0, 0
     - proved
     - passed (earlier)
   * - ``nhn_err_unit``
     - 17,499 (0)
     - 482.72
     - 62.73
     - 1,027.48
     - 18.16
     - 0, 0
     - proved
     - passed (earlier)
   * - ``nhn_regs``
     - 6,951 (0)
     - 589.39
     - 34.93
     - 708.71
     - 22.69
     - 0, 0
     - proved
     - passed (earlier)
   * - ``nhn_evt_ctr``
     - 5,683 (0)
     - 340.61
     - 66.37
     - 588.00
     - 25.94
     - 0, 0
     - proved
     - passed (earlier)
   * - ``nhn_region_init``
     - 3,373 (0)
     - 652.61
     - 31.01
     - 740.16
     - 20.23
     - 0, 0
     - proved
     - passed (earlier)
   * - ``nhn_recovery``
     - 430 (0)
     - 444.51
     - 17.15
     - 754.96
     - 13.64
     - 0, 0
     - proved
     - passed (earlier)

The trackers (``nhn_txn``) were laid out twice. The first run, on the ideal
port clock, built a clock tree with 240 to 570 ps of insertion delay, and
the hold repair against the ports added about 230,000 cells, which cost
setup and still left hold at -378.7 ps (489,882 cells, setup -281.5 ps at
WC, 51 minutes, equivalence proof stopped). Its worst setup path ran from
the memory beat input ``mrd_beat_i`` straight to the CompData output
``hdat_out_o``. The second run, on the final constraints and on RTL whose
CompData outputs come from a register (before the last two changes of the
data buffer and of the CompData output's lock registers), meets hold at both corners and
misses setup at WC by 113.4 ps (total -11,925 ps, 263,854 cells after
synthesis and 450,179 after layout, 12 minutes for the flow and 117 s for
the equivalence proof, which passed). Its worst path runs from the agent
data input ``adat_in_i`` through the held beat's lookup to the beat class
register (-113.4 ps), and the next from the allocation input ``alloc_i``
through stage D's snoop bypass to ``snp_out_o`` (-85.7 ps), a path through
the unit with only 40% of the cycle between its port delays. The data path
(``nhn_mp_data``) missed setup by 23.2 ps and hold by 0.5 ps at WC in its
first run. Its second run, after its port paths were cut, passed (194,218
cells, setup +31.9 ps and hold +28.8 ps at WC, routed netlist proved
equal). A third run on the final RTL, after the data path learned to
report its done writes and to complete a write whose MAC write a lock
refused, misses setup at WC by 15.0 ps (total -34.3 ps) from the
``mwr_req_i`` input to the counter request queue, with hold met and the
routed netlist proved equal. The top-level glue (``nhn_top``, ``nhn_coh_sub``,
``nhn_mp_sub`` and the reset synchronizer) has not been laid out.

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
of CI, because its synthesis (``make synth-layout``, 741,942 cells) takes
about four minutes on eight cores. On this release's final RTL the smoke
test passed on the netlist, with every control output known in each of the
303 cycles after reset release.
