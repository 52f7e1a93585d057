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
memory), ``perf_fwd`` (cache-to-cache forward latency as the interface
specification defines it), ``mp_perf_int_stream`` (integrity streaming with
counters cached) and ``reenc_perf`` (a page re-encryption's time and the
throughput of reads of other pages meanwhile).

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
proof of its module. It passes only if the proof succeeds and every reset
value is unchanged, because the proof's sat strategy does not see a changed
reset value. A mutant that builds with errors or runs into the wall-clock
limit is never counted as caught. Edits above a drawn line move it, so the
runner follows the line through the file's history and finds it by its text
(white space folded), at the occurrence nearest its drawn place. At most two
survivors may be waived, each with its reason in ``dv/mutants/waivers.tsv``,
and the known-issues list carries them. The table holds 50 rows: 28 drawn
over the plaintext units, 10 over the memory protection units and 12 over
recovery and page re-encryption.

Protocol models
---------------

The coherence protocol and the request pipeline are model-checked with
Murphi models in ``dv/model`` (``make model``, outside CI). The protocol
model document gives their sizes, run times, what they leave out and the
rules they forced.

Counterexample tests
--------------------

Every counterexample of the models is a directed top-level test in
``dv/cex/tests.list``, and the protocol model document names the test of
each. ``make test`` runs them with the rest. You can run them alone with
``TEST_ONLY='^cex_' tools/run_tests.sh``. The sequences are in
``dv/tb/tb_cex_tests.sv`` and use the top-level testbench as it is, with
these additions:

- A response or data lost on the way back is made by taking the snoop from
  the core model, applying it to the core's cache as the core would, and
  leaving out the SnpResp or the SnpData. A core that never takes a snoop
  keeps its line.
- A full set in which line A is the victim is made by another core that
  fills the other 15 ways and holds its CompAcks, so those ways stay busy
  and A is the only line that can be evicted.
- An uncorrectable filter entry is two flipped bits of one way in the filter
  RAM of A's set.
- In the recovery cases every core answers SnpFlushAll by hand as rules R12
  and R13 state, except that M20 holds core 1's write data for 100 cycles
  after its FlushDone.
- A same-cycle case of the pipeline model (P2) is swept over eight cycles
  between the miss's arrival and the retirement.
- The timeout cases set ``SNP_TIMEOUT`` to 64 cycles (1,000 in the recovery
  cases, so that the victim still waits when recovery starts, and 256 in
  M21).

All 26 tests pass. In M7 and M15 the replayed read gets poisoned CompData,
because the timed-out victim put the line in the table of poisoned lines and
the mark survives the clear.

Recovery and re-encryption tests
--------------------------------

The top-level tests of the recovery sequence are in ``dv/rcv/tests.list``.
Each breaks one way of a bank-0 filter set with two flipped bits and checks
from the ports: one SnpFlushAll and then FlushDone per core, no other snoop
while the cores flush, no CreditGrant and Retry for every new request but
WriteBack and Evict until the last FlushDone, WriteGo for flush-mode
WriteBacks and Comp for Evicts, suspended requests served afterwards without
Retry, an empty filter after the clear, the class 2 record and RECOVERY. The
restart of an interrupted purge is not visible at the ports, because the
cleared filter leaves the restarted purge nothing to do.

The top-level tests of page re-encryption are in ``dv/reenc/tests.list``. The
reference model keeps each line's counter and key ID, so it checks the
ciphertext and MAC of every re-encrypted line in DRAM and that no key ID,
address and counter triple is encrypted twice.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal`` side by side
(``FORMAL_JOBS``, eight by default) and fails unless every one passes. A
proof that fails, stays undecided or runs past its limit of 15 minutes
counts as failed. The results, with the kind of proof and its time, go to
``build/formal``. Each proof harness binds the unit as it is, with free
inputs that follow the unit's contract as assumptions. The same properties
are written as concurrent assertions, which ``dv/formal/nhn_props_bind.sv``
binds into the units, or stand in the unit's own assertions, and the
simulations in ``dv/formal/tests.list`` run them in the unit testbenches and
the top-level testbench with ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 18 12

   * - Proof
     - Properties
     - Kind
     - Time
   * - ``nhn_trk_supply pool``
     - Takes stay within the free trackers and never take a busy one. Every
       tracker is free, held by a transaction, held by the sequencer or on
       its way back from the sequencer, and the free count matches. The
       internal reserve and the promised trackers never go to new requests,
       and promised trackers never go to victims. Grants are one-hot and
       match the promised counts. Grants are assumed to answer Retries,
       which the order proof checks.
     - induction, k = 2
     - 2,296 s alone
   * - ``nhn_trk_supply order``
     - Grants follow a reference FIFO of the Retries and no Retry is
       dropped. A retried request sees at most 80 grants to other ports, and
       a grant goes out in the cycle after a tracker is free for the queue.
       The pool properties also hold.
     - bounded, depth 9
     - stopped at 900 s
   * - ``nhn_trk_supply reach``
     - A grant after three or more grants to other ports
     - cover, depth 10
     - 158 s
   * - ``nhn_trk_grant bound``
     - A retried request gets its grant in one of the first
       NumPorts x MaxRetried cycles with room for a grant after its Retry,
       and CreditGrant leaves in the next cycle. The supply's room is a free
       input, so the bound holds whatever the pool does, and the proof runs
       with one retried request per port (a queue of six).
     - induction, k = 3
     - 561 s
   * - ``nhn_trk_grant reach``
     - A grant in the last cycle with room that the bound allows
     - cover, depth 16
     - 37 s
   * - ``nhn_ctr_ser reach``
     - Both increments answered, the later one parked while the page's
       line operations run, and the earlier one deferred behind another
       page's lock
     - cover, depth 14
     - stopped at 900 s
   * - ``nhn_ctr_ser order``
     - Of two increments of one line, the later never gets its counter
       before the earlier is answered, through the page lock, the park
       queue, the deferred queue and the hot pages. The metadata is a model
       that answers in issue order and keeps the minors of two lines on each
       of two pages, starting from any value. The sequencer is cut, so it
       may finish in any cycle.
     - bounded, depth 12
     - 1,218 s alone
   * - ``nhn_credit slots``
     - Every slot of a link input buffer is a credit owed, a credit on its
       way, a credit the agent holds or a message in the buffer, and the
       agent never overruns it. Every slot of an agent behind a link output
       is a credit the output holds, a message in the agent or a credit the
       agent owes, and the output never overruns it.
     - induction, k = 4
     - 22 s
   * - ``nhn_credit reach``
     - A full link input buffer, and a full agent behind a waiting output
     - cover, depth 16
     - 21 s
   * - ``nhn_txn lines``
     - At most one active tracker per line. A hand-over goes only to a
       waiter of the same line. Only active trackers retire.
     - bounded, depth 6
     - stopped at 900 s
   * - ``nhn_txn reach``
     - A wait-list append and a victim, each in the cycle of a hand-over
     - cover, depth 8
     - stopped at 900 s
   * - ``nhn_err_unit unique``
     - No two valid records share class and line
     - induction, k = 2
     - stopped at 900 s
   * - ``nhn_err_unit account``
     - Every report is counted in a record or in ERR_OVERFLOW, or is still
       in the unit, and none is left in the unit seven quiet cycles later.
       One source sends reports.
     - bounded, depth 14
     - stopped at 900 s
   * - ``nhn_err_unit reach``
     - ERR_OVERFLOW rising after a record merged a second report
     - cover, depth 24
     - 199 s

The times are from one ``make formal`` on the 8-core machine shared with
other jobs at a load average of about 130, which took 1,466 s and failed,
because nine proofs ran into their 15-minute limit. The grant bound, the
credit proofs and four covers passed. In that run ``nhn_ctr_ser reach``
reached the deferred increment at step 10 before its limit. The earlier
release's run of the supply, transaction unit and error unit proofs, at a
load average between 20 and 60, took 643 s with each proof in turn, and
each passed then. ``make formal`` now runs the proofs side by side, so at a
low load it takes about as long as its longest proof. It runs outside CI,
like ``make model``.

The supply's cover of its reserve edge (a new request taking a tracker while
nine are free) is left out of ``nhn_trk_supply reach``. It needs 55 takes
from a full pool, about 30 cycles, and the cover search did not get past 19
cycles in 15 minutes. The edge is reached in the simulations
``formal_supply_saturate``, ``formal_supply_random`` and
``formal_top_retries``, which a run with a temporary print showed and which
no check of the suite repeats.

A bounded proof holds for every input sequence of its depth from reset and
says nothing about longer runs. An induction proof holds for every reachable
state. A cover run shows that the listed cases are reachable within its
depth, so that the checks above are not vacuous.

The requirements ask for three properties:

- One active tracker per line is proved for the transaction unit to depth
  6, with four lines, the data path cut away and every tracker flow allowed
  to finish in any cycle. It is bounded only.
- The arrival order of counter increments is proved per line, bounded to
  depth 12, in a run of its own (1,218 s at a load average of about 130).
  Twelve cycles reach the lock of a page and the deferral of an overflow
  behind another page's lock (the cover run reached it at step 10), but not
  the release of parked and deferred increments after the rekey, which
  needs about 24 cycles from reset. A deeper run did not finish on this machine.
  The first run found that a later increment whose metadata answer fails
  can be answered while the earlier one waits in the deferred queue. A
  failed answer carries no counter, so the check leaves failed answers out.
  The order does not hold per counter line: an overflow that finds another
  page locked is deferred, and a later increment of another line of its
  page can reach the metadata and be answered first. The later increment
  then gets (major, minor + 1), the deferred one locks the page afterwards
  and re-encrypts that line, so no counter is used twice.
- The grant of every retried request within a bound is proved for every
  reachable state by ``nhn_trk_grant bound``, with the supply's room for a
  grant as a free input. The bound counts cycles with room, because the
  pool fills only as transactions retire. It is proved with one retried
  request per port. At full size, where a port holds up to 16, the same
  bound (96 cycles with room) is an assertion of ``nhn_trk_supply_props``,
  which the simulations check. ``nhn_trk_supply order`` still shows to
  depth 9 that the grants follow the FIFO order at full size.

Credits, trackers and data buffer slots are meant to be conserved. The
link credits are proved by ``nhn_credit slots``. The trackers are checked
by ``nhn_trk_supply pool`` against the supply's ports, so a tracker that a
snoop timeout returns, whenever it returns, counts as any other release.
The supply now returns the sequencer's trackers a cycle late and keeps
its limits in flops, so the proof carries a lemma for those limits. It
passed in a run of its own (2,296 s at a load average of about 130). ``formal_top_snoop_timeout``
and ``formal_top_victim_timeout`` run the supply's assertions through snoop
timeouts in simulation, and the first of them fails in its own data check
(a known failure). A data buffer slot belongs to
the tracker of the same index, so it is conserved with the trackers and has
no proof of its own. The link input's conservation is also the link's own
assertion ``slots_conserved`` in simulation. The link output's side rests on
the agent model of the proof, and in simulation the agents' models report a
message that arrives without a credit.

Coverage
--------

``make coverage`` builds the top-level testbench with line and branch
coverage for each shipped configuration and runs every top-level test of
``dv/tb/tests.list`` on it. Coverage is reported and not gated in this
release. The last run covered 97.3% of the RTL lines (3,617 of 3,716) and
93.8% of its branches (3,442 of 3,668), in the default configuration only,
with 52 passing tests. The coverage document gives the figures per unit, the
tests that did not run and the largest gaps in memory protection. The build
takes about 35 minutes and about 18 GiB of memory for one configuration,
because the testbench's tasks are compiled into one function, so build the
two configurations one after the other.
