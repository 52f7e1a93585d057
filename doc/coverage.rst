Coverage
========

Line and branch coverage of the RTL is measured on the top-level tests.
``make coverage`` builds the top-level testbench with coverage for each
shipped configuration, runs every top-level test of ``dv/tb/tests.list`` on
the build whose macros match its line, and sums the RTL files into
``build/coverage/rtl.info``. A branch is a coverage point of the simulator's
line coverage, so each arm of an ``if`` or ``case`` counts once. Coverage is
reported and not gated in this release, and nothing is excluded.

A test that fails stops at its first error and writes no coverage data, so
known failures add nothing to the figures.

Results
-------

The figures come from the default configuration, on the tree after the event
counters were added. The layout build was not finished, so the four tests of
the layout configuration did not run, and ``reg_reset`` failed because its
list of unmapped addresses still held 0x500, where the event counters had
been placed (a later change removed that address from the list). 52 tests
passed and contributed data.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - ``rtl/common``
     - 116
     - 70.7%
     - 1,100
     - 83.2%
   * - ``rtl/cry``
     - 31
     - 100.0%
     - 18
     - 100.0%
   * - ``rtl/err``
     - 88
     - 100.0%
     - 43
     - 97.7%
   * - ``rtl/evt``
     - 19
     - 89.5%
     - 16
     - 87.5%
   * - ``rtl/md``
     - 876
     - 97.0%
     - 342
     - 96.8%
   * - ``rtl/mem``
     - 160
     - 100.0%
     - 74
     - 100.0%
   * - ``rtl/mp``
     - 490
     - 99.4%
     - 249
     - 98.8%
   * - ``rtl/pipe``
     - 485
     - 98.6%
     - 170
     - 98.2%
   * - ``rtl/port``
     - 142
     - 100.0%
     - 437
     - 100.0%
   * - ``rtl/region``
     - 200
     - 96.5%
     - 104
     - 88.5%
   * - ``rtl/regs``
     - 167
     - 94.0%
     - 42
     - 95.2%
   * - ``rtl/sf``
     - 87
     - 94.3%
     - 40
     - 100.0%
   * - ``rtl/top``
     - 42
     - 100.0%
     - 14
     - 100.0%
   * - ``rtl/txn``
     - 813
     - 99.4%
     - 1,019
     - 99.3%
   * - Total
     - 3,716
     - 97.3%
     - 3,668
     - 93.8%

The per-folder figures are sums over the files of ``rtl.info``. The totals
are those of the lcov summary that ``make coverage`` prints.

Gaps in memory protection
-------------------------

The five largest uncovered regions of the memory protection units are
candidates for new tests:

.. list-table::
   :header-rows: 1

   * - File and lines
     - Logic not reached
   * - ``rtl/md/nhn_md_pipe.sv`` 578-585
     - An uncorrectable error in the data of a metadata cache line on access:
       a clean line is dropped and fetched again, a dirty one fails and locks
       its regions
   * - ``rtl/region/nhn_mp_state.sv`` 300-304
     - The error record of the root counter and epoch store, after a
       correctable or uncorrectable error there
   * - ``rtl/md/nhn_md_pipe.sv`` 185-188
     - Walk fields other than the counter: MAC and version words
   * - ``rtl/md/nhn_md_mshr.sv`` 677-681
     - A metadata write-back answered with a memory write error, which fails
       the MSHR and records the loss
   * - ``rtl/md/nhn_md_mshr.sv`` 607-610
     - A metadata fetch answered with a memory read error, which fails the
       MSHR and records it

Smaller gaps are in ``rtl/region/nhn_region_init.sv`` (single branches of the
initialization sequence) and the region error picker of
``rtl/region/nhn_mp_state.sv``, which together leave ``rtl/region`` at 88.5%
of its branches.
