Coverage
========

Line and branch coverage of the RTL, and the test plan's cover points, are
measured on the top-level tests. ``make coverage`` builds the top-level
testbench once with Verilator, runs every top-level test of the lists in
``dv/tb``, ``dv/cex``, ``dv/err``, ``dv/fence``, ``dv/mpord``, ``dv/rcv``,
``dv/reenc``, ``dv/to``, ``dv/meet``, ``dv/edge``, ``dv/state``,
``dv/poison``, ``dv/fault`` and ``dv/formal`` on that build, sums
the RTL files with lcov and reports the covergroups. It fails when lines or branches are below 90%, when a covergroup bin is neither
hit nor excluded, or when a test listed as ``pass`` fails.

What is measured
----------------

The build is of the default configuration (2,048 filter sets, 32 KiB
metadata cache). The layout configuration (``NHN_LAYOUT``) has no build of
its own, so the four lines of ``dv/tb/tests.list`` that define it are listed
as not run. Its source lines are the same files, so it adds no line to the
figures, only other array sizes.

Each test runs once, with the seed of its line and its plusargs. The
simulator starts every flop from a random value drawn from that seed, so the
two ``random_start`` lines run as the others do. A test that fails writes no
coverage data, so known failures add nothing to the figures.

A branch is a coverage point of the simulator's line coverage, so each arm
of an ``if`` or ``case`` counts once. The figures are over the files under
``rtl/`` that ``rtl/nhn.f`` names, less the file patterns of
``dv/coverage/exclusions.txt``.

Build
-----

The testbench's tasks call each other many levels deep, and the simulator
inlines every task into its caller. Built that way, the testbench gave one
function of about three million lines, which took about 35 minutes and
18 GiB to compile without optimization. The build therefore compiles a copy
of the testbench, made by ``dv/coverage/outline.awk``, in which each task
carries the simulator's directive to stay out of line. The run
dispatchers, and the two tasks that call the region state's epoch preset
hook, stay inlined, because that hook triggers a nonblocking event, which
the simulator accepts only inside a process. The generated C++ is split
into functions of at most 2,000 statements and files of 20,000, and
compiled without optimization.

Writing tests for both simulators
---------------------------------

Every top-level test must pass both in ``make test`` and on this build.
The two simulators order the processes of one time step differently, and
this build starts every flop from a random value, so a test must not rely on
either. These constructs were seen to behave differently and are avoided:

- A delay shorter than the time unit. The build is compiled without a time
  scale and runs in units of 1 ps with no finer precision, so a delay of a
  quarter unit, which ``make test`` runs as 250 ps, becomes zero. A test
  that read a register a quarter cycle after each clock edge never saw the
  edge's write. Read a register at the clock edge for the value it held in
  the cycle before, and at the next falling edge for the value the edge
  wrote.
- ``disable fork`` in the time step of a nonblocking assignment that the
  same process made. A test that released the reset with a nonblocking
  assignment and then disabled its forked processes left the block in
  reset. Disable the forked processes before the reset.
- The order of a task's return and an agent's next message. A request task
  can return in the cycle in which the agent queues its CompAck, or a cycle
  later, so a log cleared right after the request may or may not hold the
  CompAck. Wait until the agent is idle before a log starts.

Cover points
------------

``dv/tb/tb_cover.sv`` holds the test plan's cover points as covergroups
with plain crosses. The simulator's ``get_coverage()`` returns 0, so
``dv/coverage/cover_report.py`` reads the bins from the merged data file.
Every bin must be hit or stand in ``dv/coverage/exclusions.txt`` with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Covergroup
     - Bins
   * - ``cg_request_state``
     - each of the seven requests crossed with the filter state it was
       decided on (miss, Shared, Unique), sampled when stage D gives the
       request an active tracker
   * - ``cg_region_mode``
     - plaintext, encrypt-only and integrity crossed with reads, WriteUnique
       and WriteBack, at the same decisions
   * - ``cg_error_class``
     - the classes 1 to 11 of the error table, as reported to the error unit
   * - ``cg_recovery_step``
     - the recovery sequence's drain, flush, settle and clear steps and the
       64 cycles after the clear in which suspended requests replay, crossed
       with a new request arriving then (WriteBack or Evict, or another).
       The settle step runs from the last FlushDone, or the fence of a core
       that missed it, until the flush-mode WriteBacks and Evicts have
       completed.
       A core gives up every line before its FlushDone, so the WriteBacks and
       Evicts of the settle and clear steps come from a fenced core that
       still holds lines (``recovery_step_arrivals``)
   * - ``cg_reenc_step``
     - the steps of a page re-encryption (leaf and key ID lines loading,
       lines re-encrypted, leaf updated and unlock) crossed with a read,
       WriteUnique or WriteBack of the locked page arriving then. The page
       lock rises in the cycle in which the sequencer starts to load and
       falls as it leaves its last step, so a locked page always has one of
       these steps. ``reenc_writeback_during`` sends its requests in each
   * - ``cg_retry_full``
     - Retry and CreditGrant when no tracker is left for new requests, and
       when the agent already holds 15 or 16 retried requests

The steps of the recovery sequence and of a page re-encryption are taken
from the state registers of the recovery controller and the re-encryption
sequencer, and the filter state from the decision that stage D hands to the
trackers. These names and state values belong to the RTL, so a change there
needs the same change in ``tb_cover.sv``, and in ``tb_reenc_tests.sv``,
which waits for the sequencer's load and leaf update steps to send its
requests in them.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists every exclusion with its reason. It
holds none in this release.

Results
-------

The figures come from the coverage step of ``make ci``, run by ``.ci/run``
on a clean clone of the final RTL, on 8 cores. Of the 237 top-level tests
that ran, 234 passed, and the three known failures (``reenc_perf``,
``to_wb_int_throughput`` and ``state_poison_table_fence``) gave no data. The four lines of ``dv/tb/tests.list`` that
define the layout size were not run.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Gate
   * - RTL lines
     - 99.0% (5,865 of 5,927)
     - 90%
   * - RTL branches
     - 95.3% (5,009 of 5,256)
     - 90%
   * - Cover point bins
     - 97 of 97 hit, none excluded
     - every bin

Run time and memory
-------------------

In that run the coverage step took about 17 minutes, the build 127 s of
them and the 237 tests the rest on 8 jobs. The build compiles
without optimization and needs a few GB of memory at 8 compile jobs. On 2
cores the step should take about three to four times as long, which this
release has not measured.
