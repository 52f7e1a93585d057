Verification
============

The block is verified at two levels. Unit testbenches check the hardest
units against their own models, and one top-level testbench checks the whole
block through its ports against a transaction-level reference model written
from the interface specification. Every test is self-checking, runs on a
fixed seed with assertions on and ends by a cycle watchdog if it hangs.

Running the tests
-----------------

``make test`` runs every line of every ``tests.list`` under ``dv/``. A line
names the test, its top module, its seed, whether it is expected to pass or
is a known failure, and its plusargs. A test passes when the simulator exits
without error and the log holds ``TEST PASSED``. Known failures are counted
apart and each one stands in the known-issues list. The run ends with the
line ``N passed, N failed``. Logs are in ``build/test``.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Directory
     - Unit
     - What it checks
   * - ``dv/unit/common``
     - FIFO, arbiter, SECDED, RAM wrappers, reset synchronizer
     - full and empty, fairness, every single and double bit flip, macro
       mapping
   * - ``dv/unit/sf``, ``dv/unit/sf_layout``
     - snoop filter
     - reads and writes, ECC by bit flips, clear time, scrub cadence, way
       choice against a reference function
   * - ``dv/unit/pipe``, ``dv/unit/pipe_layout``
     - request pipeline with the real snoop filter and modelled trackers
     - the decision of every request in every filter state against a
       reference table, set interlock, carried hits across retirements,
       hand-over of set and way, victims and parking, one operation per
       cycle, errors, repairs
   * - ``dv/unit/txn``
     - trackers, snoop engine, data buffer
     - every flow against expected messages, forwarding with and without
       credit, wait lists, parking, timeouts with repair, memory errors
   * - ``dv/unit/port``, ``dv/unit/supply``, ``dv/unit/err``
     - ports, tracker supply, error unit
     - credits and initial credit timing, Retry and CreditGrant, grant
       order and bound, record merging, overflow, interrupt, lockdown
   * - ``dv/unit/mem``, ``dv/unit/regs``
     - memory port, register block
     - reordering and interleaving by ID, single and double AXI errors, the
       write-failure match, every register's reset value and access, the
       register header

Top-level testbench
-------------------

``dv/tb`` holds four core models with small MESI caches, DMA and debug port
models, an AXI4 memory with latency, reordering, error injection and an
attacker port, a crypto engine model, an APB model, protocol checkers on
every channel, and the reference model with its scoreboard. The tests cover
every request in every filter state, crossing requests, victims, Retry
fairness under saturation, AXI errors, snoop timeouts, reset under traffic,
random traffic with backpressure, a random initial state and the
performance targets. ``dv/tb/tests.list`` names each test.

Performance targets are measured by tests that fail when a target is
missed: ``perf_stream`` (plaintext streaming from four cores with a 60-cycle
memory) and ``perf_fwd`` (cache-to-cache forward latency as the interface
specification defines it).

Mutants
-------

``make mutants`` applies one-line faults to copies of the RTL and runs each
against the test named for it. The faults are deliberate test bugs. They
never enter the product. ``dv/mutants/draw.py`` draws lines with ``shuf``
from a unit's files, half in control logic where the unit allows it, and
applies the first operator of a fixed list that fits the line. The table
``dv/mutants/mutants.tsv`` is committed before any run, and later draws only
add rows. A row leaves the table only when it does not build or its line is
gone. A mutant that a test does not catch is then given to an equivalence
proof of its module, and it passes only if the proof succeeds. A mutant
that builds with errors or runs into the wall-clock limit is never counted
as caught.

Protocol models and proofs
--------------------------

The coherence protocol and the request pipeline are to be model-checked
with Murphi models in ``dv/model`` (``make model``, outside CI). The protocol
model document gives their sizes, run times, what they leave out and the
rules they forced. The tracker supply, line ownership and the error unit are
to get SymbiYosys proofs, which are not in the repository yet.

Coverage
--------

``make coverage`` builds the top-level testbench with Verilator's line and
branch coverage. It is reported and not gated. See the known-issues list
for its state.
