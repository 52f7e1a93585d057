Coverage
========

Line and branch coverage of the RTL, and the test plan's cover points, are
measured on the top-level tests. ``make coverage`` builds the top-level
testbench once with Verilator, runs every top-level test of the lists in
``dv/tb``, ``dv/cex``, ``dv/err``, ``dv/rcv``, ``dv/reenc`` and ``dv/to`` on
that build, sums the RTL files with lcov and reports the covergroups. It
fails when lines or branches are below 90%, when a covergroup bin is neither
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
inlines every task into its caller. In the earlier build this gave one
function of about three million lines, which took about 35 minutes and
18 GiB to compile without optimization. The build now compiles a copy of the
testbench, made by ``dv/coverage/outline.awk``, in which each task carries
the simulator's directive to stay out of line. The run dispatchers, and the
two tasks that call the region state's epoch preset hook, stay inlined,
because that hook triggers a nonblocking event, which the simulator accepts
only inside a process. The generated C++ is split into functions of at most
2,000 statements and files of 20,000, and compiled with ``-O1``.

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
       with a new request arriving then (WriteBack or Evict, or another)
   * - ``cg_reenc_step``
     - the steps of a page re-encryption (page locked, leaf and key ID lines
       loading, lines re-encrypted, leaf updated and unlock) crossed with a
       read, WriteUnique or WriteBack of the locked page arriving then
   * - ``cg_retry_full``
     - Retry and CreditGrant when no tracker is left for new requests, and
       when the agent already holds 15 or 16 retried requests

The steps of the recovery sequence and of a page re-encryption are taken
from the state registers of the recovery controller and the re-encryption
sequencer, and the filter state from the decision that stage D hands to the
trackers. These names belong to the RTL, so a change there needs the same
change in ``tb_cover.sv``.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists every exclusion with its reason. It
holds none in this release.

Results
-------

No complete ``make coverage`` run has been made yet, so the gate has not been
decided. The figures below come from one partial run of the same build and
the same test commands, on the design as of the specification change that
returns timed-out trackers (before the trackers, pipeline and recovery
changes that implement it). The machine was shared, with a load average of
100 to 150 on 8 cores, and the run was stopped after 42 of the 127 tests had
passed. They are the first 40 default-configuration tests of
``dv/tb/tests.list`` less ``mp_mixed_random``, with ``recovery_waiter``,
``recovery_writebacks`` and ``to_same_decision``. No
test of ``dv/cex``, ``dv/err`` or ``dv/reenc`` finished. Seven tests gave no
data: ``to_snoop_credit_held``, ``to_fenced_core``, ``to_late_dirty`` and
``to_init_poison_table`` failed against that design, and ``to_lost_snoops``,
``to_reenc_cold`` and ``to_wb_int_throughput`` ran into the run's wall-clock
limit of 1,500 s under that load. The other tests were stopped.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Gate
   * - RTL lines
     - 94.6% (4,537 of 4,794)
     - 90%
   * - RTL branches
     - 91.1% (3,826 of 4,198)
     - 90%
   * - Cover point bins
     - 65 of 101 hit, none excluded
     - every bin

``cg_request_state`` and ``cg_region_mode`` were hit in full. The missed bins
are every bin of ``cg_reenc_step`` (no page re-encryption test had run), the
metadata uncorrectable, tree MAC and refused initialization classes (their
tests are in the lists that did not run), the drain, settle and clear steps
of the recovery sequence and most of their crosses, and Retry or CreditGrant
to an agent that holds 15 or more retried requests.

Run time and memory
-------------------

These were measured on the shared machine above, so the wall times are long
and the processor times are the better guide.

.. list-table::
   :header-rows: 1

   * - Step
     - Measured
   * - Generating the C++
     - 1 min 42 s, 85 s of processor time, 1.0 GB
   * - Compiling the C++ (1.85 million lines in 319 files)
     - 30 min on 6 jobs for the last 1.27 million lines without
       optimization, 1,117 s of processor time, at most 0.74 GB per
       compiler process. The first 0.58 million lines had been compiled at
       ``-O1`` in an attempt that was stopped, and its time was not kept
   * - Running 42 tests
     - about 830 s of processor time, 20 s a test on average, 68 s for the
       longest (``wu_race``)

From these, the whole build takes about 1,700 s of processor time without
optimization, that is about 6 minutes on 8 free cores and 16 minutes on 2,
with 6 GB of memory at 8 compile jobs and under 2 GB at 2. The earlier build
took 18 GiB. If the 85 tests that did not run take as long as those that did,
the runs take about 45 minutes of processor time, 6 minutes on 8 cores and 23
on 2, but the long random, performance and re-encryption tests are among
those that did not run, so this is a lower bound.

To fit the half hour of CI on 2 cores, run the whole list once a night and
a subset in each CI run. ``verilator_coverage --rank`` over the data files
of a whole run orders the tests by what each adds, and ``COVERAGE_ONLY``
selects the tests of a run by a regular expression. The C++ of the build
changes only with the sources, so a compiler cache between CI runs takes
most of the compile time away. Neither has been set up yet.
