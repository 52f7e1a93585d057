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
       cycle, errors on both report ports in one cycle, repairs, the purge
       of table lines that list cores, requests of a fenced core, a repair
       that takes over the table line of its own line, and the idle output
       with only scrubs in flight and with a request that waits in A behind
       a scrub of its set, and re-encryption checks of lines whose filter
       entry or table line is poisoned and of lines that are not, which
       report a data MAC record and write nothing
   * - ``dv/unit/rcv``
     - recovery controller, recovery clear of the snoop filter
     - the sequence's steps, FlushDone timeouts and fence requests with
       their records, the entries that the clear keeps with and without
       fenced cores, and the lost sets it reports, each in its cycle
   * - ``dv/unit/txn``
     - trackers, snoop engine, data buffer
     - every flow against expected messages, forwarding with and without
       credit, wait lists, parking, timeouts with repair, memory errors, the
       merge read of a partial WriteUnique retried after AXI errors, forwards
       whose owner answers across the timeout, the poisoned flag of the
       merge read of a partial WriteUnique to a poisoned line, the poison
       that a sequencer mark gives the trackers on its line, and a model of
       the abandoned snoops kept per tracker and core that checks every
       snoop's generation and the fence requests in every cycle
   * - ``dv/unit/port``, ``dv/unit/supply``, ``dv/unit/err``
     - ports, tracker supply, error unit
     - credits and initial credit timing, Retry and CreditGrant, grant
       order and bound, record merging, overflow, interrupt, lockdown,
       reports of both pipeline ports in one cycle
   * - ``dv/unit/cry``, ``dv/unit/evt``
     - crypto interface, event counters
     - issue order and completion tags against an engine model, reset in
       mid-traffic with the engine still answering, answers that find no
       tag queued; counts, saturation, clear
   * - ``dv/unit/mem``, ``dv/unit/regs``
     - memory port, register block
     - reordering and interleaving by ID, single and double AXI errors, the
       write-failure match, the cycles the port adds to a read and a write,
       every register's reset value and access, the register header
   * - ``dv/unit/mpdata``, ``dv/unit/reenc``, ``dv/unit/region``
     - memory protection data path (with a metadata model, a stand-in or the
       real counter serializer), its round-robin pick, re-encryption
       sequencer, region state and initialization
     - plaintext, encrypt-only and integrity reads and writes, zero lines,
       MAC and ciphertext flips, reads of lines whose last write failed with
       and without the poisoned flag, a sequencer mark that reaches a read
       waiting for its counter, memory and metadata failures, discards in
       initializing or locked regions, overflow and line operations, the
       mismatch flag that a line operation reports instead of a record, the
       sequencer's checks and their order before its marks, crypto order,
       throughput, reset and the first cycle after it; the
       pick's order, flag and wait bound against a model in both modes;
       epochs, root counters and their faults, initialization sequences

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
counters cached), ``reenc_perf`` (a page re-encryption's time and the
throughput of reads of other pages meanwhile), ``to_reenc_cold`` (a page
re-encryption with its metadata not cached) and ``to_wb_int_throughput``
(encrypted WriteBacks from four cores in integrity mode, against the 0.30
lines per cycle of integrity reads).

Mutants
-------

``make mutants`` applies one-line faults to copies of the RTL and runs each
against the test named for it. The faults are deliberate test bugs. They
never enter the product. ``dv/mutants/draw.py`` draws lines with ``shuf``
from a unit's files, half in control logic where the unit allows it, and
applies the first operator of a fixed list that fits the line. The table
``dv/mutants/mutants.tsv`` is committed before any run, and later draws only
add rows. A row leaves the table only when it does not build or its line is
gone. A mutant that builds with errors or runs into the wall-clock limit is
never counted as caught. Edits above a drawn line move it, so the runner
follows the line through the file's history and finds it by its text (white
space folded), at the occurrence nearest its drawn place. A split file keeps
its rows, because the runner finds a line that moved to another file of the
same folder when its text stands there alone.

The table holds 59 rows: 26 drawn over the plaintext units, 10 over the
memory protection units, 10 over recovery and page re-encryption, 8 over
the units that had none (two each over the event counters, the counter
serializer, the region state block and the subsystem wrappers), and 5 over
the units that still had none. Of those 5, three were drawn over the snoop
engine and its records of abandoned snoops and all fell in the records, and
two over the pipeline's commit stage and its table of poisoned lines, which
both fell in the commit stage. Two rows drawn over the data buffer left the
table because their lines are gone. Each fell in a term that the trackers'
rules made redundant (the running check on WriteData and the first-beat
check on a forwarded second beat), and the term was removed. Assertions at
the data buffer's inputs check both rules in every simulation.

A mutant that its test does not catch is given to an equivalence proof of
its module with eqy, which matches the nets of the two netlists by name and
proves every partition between matched nets, for every start state. The
proof passes only if eqy passes and every reset value is unchanged, because
eqy's sat strategy does not see a changed reset value. By default each
partition is proved with the sat strategy by induction of depth 5. A row
listed in ``dv/mutants/proofs.tsv`` takes the settings given there, each
with its reason:

.. list-table::
   :header-rows: 1

   * - Setting
     - Proof
   * - strategy ``pdr``
     - A partition that sat does not settle within 60 seconds is proved
       again with ABC's PDR through SymbiYosys, which is unbounded
   * - prepare commands
     - The Yosys commands run on both netlists after they are read, such as
       ``memory_map``, which turns each memory into one register per word,
       named by its index
   * - unmatched nets
     - The named nets of the module are left out of the matching, so that
       they join the partitions of the outputs and registers that they
       drive. This is for a net that the mutant changes but that reaches no
       output or register, which eqy would otherwise compare on its own and
       find unequal

Mutant 70 is proved with PDR and with the commit stage's decision net
unmatched, in about five minutes. Mutant 41 adds a loop pass that reads one
bit past the grant vector as the condition of an if. SystemVerilog gives
that bit the unknown value and takes the else branch of an if whose
condition is unknown, and the synthesis reader builds no logic for the
pass. The pass still shifts the numbering of generated names, and eqy then
pairs the words of the issue tag FIFO by names that differ between the two
netlists, so the proof runs after ``memory_map``, in about four minutes.

At most two survivors may be waived, each with its reason in
``dv/mutants/waivers.tsv``, and the known-issues list carries them. A
survivor that still owes a test or a proof stands in
``dv/mutants/open.tsv`` with its reason, as a known failing test stands in
its list: the runner reports it as not killed, does not fail for it and does
not try its proof, and the known-issues list carries it until a test kills
it or a proof passes. No row stands there in this release.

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

- M23 holds core 0's agent response channel after the store, so that the
  late dirty SnpResp stays on the link while core 0 reads the line again.
- M24 sets ``FLUSH_TIMEOUT`` to 3,000 cycles and stalls core 1's snoops, so
  that it misses its FlushDone while it holds a dirty line. The entry that
  started the sequence is still uncorrectable at the clear, so every region
  locks down, and the test checks REGION_LOCK, the class 2 record with a
  count of 2 and the interrupt. ``cex_clear_restored_entry`` runs the same
  sequence but flips the two bits back once the SnpFlushAlls are sent. The
  entry that started the sequence still counts as uncorrectable at the
  clear, so every region locks down as in M24, and after region 0 is
  initialized again a full-line WriteUnique of the line that core 1 held
  dirty is read back.
- M25 (``cex_clear_lost_fenced_holder``) has core 1 store every way of one
  set, so the broken way holds one of its dirty lines whichever way the
  filter chose. Core 1 then misses its FlushDone. The test checks
  REGION_LOCK (all ones), the class 2 record of the set with tag zero and a
  count of 2, the class 9 record of the fence, the interrupt, poison for
  every line of the set read by core 2 and the DMA agent, refusals in a
  plaintext region and an encrypt-only region, that core 1's late flush
  WriteBacks get WriteGo and write nothing, and that region 0 serves its
  requests again after its initialization while the others stay locked.
  Because the flush empties every other core before the clear, only a
  fenced core can still send a WriteBack with data to a locked region.
- M26 (``cex_clear_lost_poisoned_entry``) sets ``SNP_TIMEOUT`` to 256 and
  has core 1 take the SnpShared of its dirty line 600 cycles late, so the
  line is poisoned while memory holds the older data. It then flips two
  bits of every way of the line's set, so the line's entry is uncorrectable
  wherever it sits, and a read of the line starts the recovery with no core
  fenced. The set held a poisoned entry when it was last written, so the
  clear must lock every region. The test checks that FENCED reads 0,
  REGION_LOCK (all ones), the class 2 record of the set with tag zero and a
  count of 2, the interrupt, poison for the replayed read and for later
  reads of the line, refusals of a WriteUnique of the line and of requests
  to a plaintext line of region 33, and that after region 0 is initialized
  the line is served with memory's data, a full-line WriteUnique of it is
  read back and region 33 stays locked.
- ``cex_clear_lost_beside_poisoned`` poisons the line in the same way, lets
  core 3 read a second line of the set, and flips two bits of way 0 only,
  where the set's first line, the poisoned one, sits. Core 2's read of the
  second line then writes the lost mark next to a valid entry that is not
  poisoned, and the test expects the same lock, record and refusals as M26.
  The interface leaves the way free, and the test takes the poisoned line
  to sit in way 0 without checking it.
- ``cex_clear_poisoned_other_set`` poisons the line in the same way but
  breaks way 0 of another set, whose only line core 3 read before. That set
  held no poisoned entry when it was last written, so the clear locks
  nothing. The test checks that REGION_LOCK reads 0, that the class 2 record
  has a count of 1, that the replayed read is served with E, that the
  poisoned line still reads as poisoned until a full-line WriteUnique
  writes it, and that region 33 is served.
- ``cex_clear_poison_written_clean`` poisons the line in the same way, then
  writes it with a full-line WriteUnique, lets core 3 read a second line of
  the set and breaks way 0 of the set. The set no longer held a poisoned
  entry when it was last written, so the clear locks nothing, the replayed
  read is served with E and the line reads as written.
- Every recovery test (``dv/rcv``) checks REGION_LOCK against the reference
  model after its sequence. No core is fenced there and no snoop times out,
  so no set holds a poisoned entry and the clear locks nothing although it
  reads the broken entry.
- M19 issues its first four reads together from cores 0, 2 and 3 and the
  DMA agent, so that each holds a tracker of its own, which it checks from
  the snoops' tracker fields. FENCED must then read 0.
- M16 (``cex_victims_all_silent``) issues core 1's two misses together, so
  that both victims are in flight at once, and checks from the snoops'
  tracker fields that they hold two trackers. FENCED must read 0 afterwards.
  ``cex_victims_silent_fence`` issues the misses one at a time, each after
  the timeout of the victim before it, and reads each victim's tracker from
  its snoop. Core 0 must be fenced at the timeout of the first victim on a
  tracker that an earlier victim used, and not before. The test polls
  FENCED against that timeout and checks the class 9 record at line zero
  with port 0, the interrupt, that no snoop reaches core 0 afterwards,
  poison for the victims and for a line that lists core 0 as its Unique
  holder, and the refusals of the Fenced cores table for core 0's
  WriteBack, reads, CleanUnique, WriteUnique and Evict. It tries up to six
  misses and fails when none of them reuses a tracker.

The list holds 35 tests (``TEST_LISTS='dv/cex/tests.list' TEST_JOBS=1
make test``), and all 35 passed in the last run of the list. In M7 and M15
the replayed read gets poisoned CompData, because the timed-out victim put
the line in the table of poisoned lines and the mark survives the clear.

Recovery and re-encryption tests
--------------------------------

The top-level tests of the recovery sequence are in ``dv/rcv/tests.list``.
Each breaks one way of a bank-0 filter set with two flipped bits and checks
from the ports: one SnpFlushAll and then FlushDone per core, no other snoop
while the cores flush, Retry for every new request but WriteBack and Evict
until the last FlushDone, WriteGo for flush-mode WriteBacks and Comp for
Evicts, suspended requests served afterwards without Retry, an empty filter
after the clear, the class 2 record and RECOVERY. No CreditGrant may arrive
from 64 cycles after the check's window opens (a cycle that each test
takes from the ports, after the failing request's decision) to the last
FlushDone. A grant reserved in the cycle of the failing decision can still
arrive in those first 64 cycles, and ``recovery_retry_grant`` checks that
the drain lasts long enough for a grant made during it to be seen.
``recovery_step_arrivals`` sends requests in the flush, settle and clear
steps and just after the end, with core 1 fenced so that it still holds
lines to write back and evict in the settle and clear steps. The
restart of an interrupted purge is not visible at the ports, because the
cleared filter leaves the restarted purge nothing to do.

The top-level tests of page re-encryption are in ``dv/reenc/tests.list``. The
reference model keeps each line's counter and key ID, so it checks the
ciphertext and MAC of every re-encrypted line in DRAM and that no key ID,
address and counter triple is encrypted twice. ``reenc_writeback_during``
sends a WriteBack, reads and a WriteUnique to the page before the overflow,
while the sequencer loads the leaf and key ID lines, while it re-encrypts,
while it updates the leaf, and right after the overflowing write's Comp. It
waits for the load and leaf update steps on the sequencer's state register.

Fault campaign
--------------

The fault campaign injects faults one at a time into running traffic of the
top-level testbench and checks each against the interface specification
through the reference model. ``dv/tb/tb_fault_tests.sv`` holds it. A fault
is caught only when all three of its checks pass:

- Detected. The requester that meets the fault gets poison or an error
  Comp and never wrong data, and a corrected error leaves the data right. In
  an encrypt-only region a changed data line must read as the model's
  decryption of the changed ciphertext, which is what the specification
  promises there.
- Logged. The error records match the model's expected records in class,
  line address, key ID and port (two readers of one bad line give one record
  with a count of 2), or CE_COUNT rises for a correctable error.
- Recovered. Key ID lockdown when the key ID's policy bit is set, a request
  under the locked key ID refused while other key IDs keep running, region
  lockdown on a tree MAC failure with the rest of the region refused, the
  recovery sequence with one SnpFlushAll per core and RECOVERY counted, one
  retry of a single AXI error, a timed-out tracker back in the pool, and the
  fence of a core that drops a second answer of one tracker. After
  each fault the caches are flushed and every line that the model tracks is
  compared with DRAM, the cores' states with the model's, and the record,
  key ID lock and region lock registers with the model.

Each fault uses a fresh page of a target region (integrity region 1,
encrypt-only region 2 or plaintext region 3) and a key ID that turns over
eight values (16 to 23), and up to two agents that the fault does not use
run random traffic under their own key IDs in regions 9 to 11, which lie
under another level-7 node. Faults on the
metadata cache, the epochs and the root counters keep that traffic in the
plaintext region, because they lock down every encrypted region or their
flips cover the whole cache. The reader turns over the four cores, the DMA
agent and the debug port. The scrubber is off, so that the request that meets
a filter error is the one that reports it.

.. list-table:: Fault kinds and their share of the schedule
   :header-rows: 1
   :widths: 14 30 14 42

   * - Class
     - Kind
     - Share
     - Expected outcome
   * - DRAM bit flips
     - one data bit, or 1 to 4 data bits with two readers (integrity)
     - 3 + 2 of 57
     - poison, a data MAC record, key ID lockdown when its policy bit is
       set (every second fault)
   * -
     - 1 to 4 data bits (encrypt-only)
     - 3 of 57
     - the decryption of the changed line, no record
   * -
     - 1 to 3 bits of the data MAC word (integrity)
     - 3 of 57
     - as a data bit
   * -
     - 1 or 2 minor counter bits, a major counter bit or 1 to 3 leaf MAC
       bits (integrity or encrypt-only)
     - 3 of 57
     - poison, a tree MAC record at the page's first line, region lockdown
   * -
     - counter or MAC bits of a node of level 1 to 6, or of level 7 in a
       quarter of the cases
     - 3 of 57
     - poison, a tree MAC record at the node's first line, lockdown of the
       region or of the eight regions of a level-7 node
   * - Replays
     - the old line and its old data MAC line, the old data MAC line, the old
       leaf counter line, or the old line, data MAC, leaf counter, leaf MAC
       and key ID lines together
     - 2 of 57 each
     - a data MAC failure for the first two, a tree MAC failure and region
       lockdown for the others
   * - SRAM bit flips
     - one bit of a filter set, two bits of one way's code
     - 3 of 57 each
     - CE_COUNT of 1 and right data, or the recovery sequence with a class 2
       record at the set's line with tag zero and the reader's key ID and
       port
   * -
     - one bit in every word of the metadata tag RAM or data RAM (the data
       RAM with clean or dirty lines), two bits in every word of the tag RAM
       or data RAM (clean or dirty)
     - 1 of 57 each
     - right data and CE_COUNT rising; class 3 records at lines that the
       fault's metadata covers first, the line fetched again (clean), the
       region locked down (dirty) or every encrypted region locked down with
       a record at address zero (tag)
   * -
     - one or two bits of an epoch's or root counter's code
     - 1 of 57 each
     - CE_COUNT of 1 and the register unchanged, or a class 3 record and
       lockdown of the region or of the root counter's eight regions
   * - Memory errors
     - SLVERR or DECERR once or twice on a data read, a data write, a leaf
       counter or data MAC line read, and a leaf counter line write-back
     - 1 of 57 each
     - one retry and right data, or poison and a memory read record, an
       error Comp or nothing for the writer with a memory write record and
       the line poisoned until a full-line write, or region lockdown for a
       metadata write
   * - Dropped snoop responses
     - a sharer's answer to the SnpInvalidate of a CleanUnique, an owner's
       answer to a forwarding SnpShared, an owner's answer to a victim's
       back-invalidation
     - 3 of 57 each
     - error Comp or poison, a snoop timeout record, the line poisoned until
       written, and the tracker pool whole. A second dropped answer of one
       core on one tracker also fences that core
   * - SRAM bit flips after a set-up
     - two bits of one way's code after the core that the fault does not use
       is fenced by dropped answers, or after a dropped answer has poisoned
       another line of the set whose entry stays valid
     - directed shards only
     - the recovery sequence, and the lock of every region by its clear

A dropped answer never arrives, so its core owes it until the next reset.
The campaign reads the tracker index and generation of every dropped snoop
on the snoop channel and keeps, for each core, the trackers that it owes an
answer. When a core drops a snoop of a tracker that it already owes one, the
specification fences the core (Snoop timeouts, Fenced cores). Such a fault
is recovered as specified only when all of these hold:

- The records hold, besides the fault's own snoop timeout record, a snoop
  timeout record with line address zero, key ID zero and the core's port.
- FENCED reads exactly that core, and ``irq_o`` is high while the records
  are valid.
- The core's requests get the answers of the Fenced cores table. Its
  WriteBack of the line whose snoop it dropped gets WriteGo alone and its
  data never reaches memory (a clean copy is given up with an Evict, which
  gets Comp). For the same line of the next page, which no fault uses,
  ReadShared, ReadUnique, ReadOnce and the reserved opcode get poisoned
  CompData, CleanUnique and WriteUnique get Comp with ``err`` and no
  WriteGo, and Evict gets Comp. None of them writes memory or makes a
  record.
- No snoop reaches the core from the cycle in which FENCED was read until
  the end of the fault.

Every other dropped snoop response must leave FENCED at zero. After a fence,
the full-line WriteUnique that clears the poison comes from the reader when
the fault's second core is the fenced one, and in the tracker probe the
fenced core sends nothing while the DMA agent and the debug port send its
ten requests on top of their own. A drop is always drawn as the schedule
says, whether or not it will fence its core.

Faults whose flips stay in the block (every metadata cache word, an
uncorrectable epoch or root counter) end with a reset of the block and its
agents, and so do a fault that fenced a core and a fault that was missed,
unless the miss was found only by the recovery checks. The reset also
clears the answers that the campaign counts as owed. The tracker probe sends 56 ReadOnce requests from all
six agents while the memory holds every read for 600 cycles. With the eight
trackers of the internal reserve set aside, all of them must find a tracker
and none may be answered Retry. The campaign runs the probe once on the fresh
block before the first fault, where a Retry is an error of the testbench.

A data write that fails twice is injected in the plaintext region only, for
the reason that the known-issues list gives.

The clear at the end of a recovery sequence locks every region when it reads
an uncorrectable entry while a core is fenced, or in a set whose poison flag
is set (Recovery from an uncorrectable filter entry). The reference model
keeps the fenced cores and the lines whose valid filter entry holds the
poison flag. The campaign enters a line there where the specification keeps
its mark in an entry, which is after the repair of a dropped SnpInvalidate
or forwarding snoop that lists the silent core as before, and takes it out
when the silent core's WriteBack or Evict removes the entry. At each
uncorrectable filter fault the model decides the lock from the fences and
from the lines of the broken set, and the log line of the fault says which
cause applies. No core of the campaign misses a FlushDone, so the fences at
the fault are those in effect when the clear starts. Such a fault is caught only when all of these hold:

- The reader's request, which the sequence suspends and replays after the
  clear, is refused.
- The class 2 record at the set's line with tag zero carries the reader's
  key ID and port and a count of 2, because the clear's report merges into
  the reader's. The records of the set-up (a snoop timeout record for every
  dropped answer and the fence's record) are there too.
- Each core that is not fenced gets one SnpFlushAll, and a fenced core
  none.
- REGION_LOCK_LO and REGION_LOCK_HI read all ones. A ReadOnce from the DMA
  agent to one line of each of the 64 regions gets poisoned CompData, and a
  full-line WriteUnique in the plaintext region gets Comp with ``err``, no
  WriteGo and no memory write.
- Without a fence, every region is then initialized again in its mode, as
  firmware would, and REGION_LOCK reads zero. The fault's line and the
  poisoned line, whose mark the initialization has cleared, serve a read and
  a write. A fence lasts until a reset, so a fault with a fenced core ends
  with the reset instead.

The shards of the schedule never meet either case. A fault that fences a
core ends with a reset, and a dropped answer's line is written whole before
its fault ends, so no later filter fault finds a fence or a poisoned entry.
The kinds of each shard follow from its number alone. Two directed shards
(100 and 101) therefore give their kinds in order with ``+order`` and run
the two set-up kinds of the table (three faults after a poisoned entry and
two after a fence) among other filter faults and dropped answers. A fence
by dropped answers takes as many drops as the block needs to give a core's
snoops one tracker twice, because the specification leaves the tracker
free, and the fault counts as missed if eight drops do not fence the core.

Running the campaign
~~~~~~~~~~~~~~~~~~~~

``make faults`` runs the 102 shards of ``dv/fault/campaign.list`` side by
side: 100 shards of 20 faults from the schedule and the two directed shards
of six faults, each on its own seed and 2,012 faults in all, with a limit of an
hour for each shard (``TEST_JOBS`` sets how many run at once). Then
``dv/fault/summary.py`` adds up the shards, prints the count per class and
per kind, every miss and the overall figure, and fails below 99.5%, below
2,000 faults, or when a shard's lines are missing or do not add up. Logs are
in ``build/faults``. ``make test`` runs the first two shards, which
``dv/fault/tests.list`` names. A shard passes when it catches at least 99.5%
of its own faults.

Each miss is printed on a line that begins ``FAULT MISS`` and gives the
shard, the class and kind, the line address, the key ID, the seed and the
check that failed, with the first mismatch found. Each shard ends with one
``FAULT CLASS`` line per class, one ``FAULT KIND`` line per kind and a
``FAULT SHARD`` line with its total.

A shard simulates about 150,000 cycles and takes about a minute on one
core, so the campaign of 102 shards stays out of ``make test``.

Results
~~~~~~~

``make faults`` on the final RTL caught 2,012 of 2,012 faults
(100.00%), with no misses, in 739 s with five shards at a time. Each of the
34 kinds was injected between 2 and 108 times and caught every time.

.. list-table::
   :header-rows: 1

   * - Class
     - Injected
     - Caught
   * - DRAM flips
     - 600
     - 600
   * - replays
     - 280
     - 280
   * - SRAM flips
     - 534
     - 534
   * - memory errors
     - 280
     - 280
   * - dropped snoop responses
     - 318
     - 318

Snoop timeout and fenced core tests
-----------------------------------

The tests in ``dv/to/tests.list`` check the rules for answers that never
come: snoop timeouts, the table of poisoned lines, fenced cores and two
write-path figures. The sequences are in ``dv/tb/tb_to_tests.sv``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``to_lost_snoops``
     - Four cores stream ReadShared (256 lines each, 60-cycle memory), and
       then cores 0, 2 and 3 alone with 21 reads open each, as many as four
       cores keep. Core 1 then loses half of its snoops for good while the
       other three read its dirty lines, until it is fenced. FENCED, polled
       all along, must not read 0 later than SNP_TIMEOUT + 1 cycles after
       the second lost snoop of one tracker left, nor 1 before that
       snoop's request arrived plus SNP_TIMEOUT + 1. Each lost answer must
       count in the record of its line with its reader, the fence must add
       one record at line zero with port 1, and no snoop may go to core 1
       afterwards. Core 1's requests must be refused as the Fenced cores
       table says, and a line whose latest data only core 1 held must read
       as poison. The three cores then stream again, and must keep at least
       95% of their lines per cycle before the losses and of the four
       cores' figure, take at most 5% of their requests more in Retry
       answers, and get a CreditGrant for every Retry
   * - ``to_lost_snoops_per_tracker``
     - After the four-core stream of ``to_lost_snoops``, the owner of the
       dirty lines changes every round and loses half of its snoops for
       good, but never a second one of a tracker, while two cores read the
       lines and the fourth holds 0 to 32 trackers busy with held CompAcks,
       so that the reads run on other trackers. After 72 lost answers, more
       than there are trackers, FENCED must read 0, each lost answer must be
       one count in its line's record, and the four-core stream must keep
       the figures above. Its streams are 1,024 lines per core, because the
       Retry count of a saturated 256-line stream varies from seed to seed
       by more than 5% of its requests (known issues)
   * - ``to_late_dirty``
     - The M owner answers SnpUnique with dirty data after the timeout, at
       the moment its tracker serves another line. The other line's reader
       must get the right data, the late data must not reach memory, and
       every later read must be poisoned until a full-line write. A late
       SnpShared answer leaves the owner in S, and a later reader gets its
       data or poison, never memory's older data
   * - ``to_snoop_credit_held``
     - Core 1 keeps its snoop credits. ReadShared, ReadUnique, ReadOnce and
       WriteUnique of four of its lines must each be answered with poison
       (Comp with ``err`` for the WriteUnique) between 64 and 104 cycles
       after issue with a 64-cycle timeout, with one record each, and none
       of the timed-out snoops may be sent after the credits return
   * - ``to_fenced_core``
     - Core 2 stops taking snoops before a recovery sequence with
       FLUSH_TIMEOUT at 3,000 cycles. FENCED must read 4 within 200 cycles
       after the timeout, with a class 9 record (line 0, key ID 0, port 2)
       and ``irq_o`` high. The clear reads the entry that started the
       sequence as uncorrectable while core 2 is fenced, so REGION_LOCK must
       read all ones, the class 2 record must count 2, and the suspended
       request of core 3 gets poison. Each request of the fenced core gets
       the answer of the specification's table, no snoop goes to it, and its
       late flush WriteBack gets WriteGo with its data dropped. Requests of
       the other cores are refused until region 0 is initialized again, and
       served after that
   * - ``to_same_decision``
     - A DMA ReadShared, a protocol error, reads a set with an uncorrectable
       entry, and both records must stand. A request under another key ID
       than the owner's reads a line beside an uncorrectable entry: either it
       is refused and both records stand, or it is suspended and served after
       the clear
   * - ``to_init_poison_table``
     - A victim's back-invalidation is lost, so its line enters the table of
       poisoned lines with core 1 listed. The initialization of the line's
       region must back-invalidate it from core 1 and clear its mark. Then a
       victim of the next region to be initialized is taken after the purge
       has started, and core 1 leaves its back-invalidation unanswered
       (SNP_TIMEOUT 8,000). Core 1 must be fenced within S + 65 cycles of the
       victim's snoop, polled with the initialization, with the victim's
       record and a class 9 record at line zero with port 1. Core 1 must get
       no further snoop, so it keeps its copy, the dropped dirty data must
       not reach memory, the initialization must end, and the line must then
       read what DRAM holds. A ReadShared of core 1 is refused
   * - ``to_reenc_cold``
     - A page whose 64 lines are written is overflowed after a metadata
       clean-and-invalidate. The time from the engine's answer to the check
       of the page's leaf counter line, the earliest moment of the
       overflowing increment, to the overflowing line's write response must
       be at most 900 cycles
   * - ``to_wb_int_throughput``
     - Four cores write back 128 dirty lines at once in each of four rounds
       in an integrity region (60-cycle memory, counters cached by the reads
       that brought the lines). The rate between the 16th and the 112th data
       write of each round, summed over the rounds, must reach 0.30 lines per
       cycle. A first round in a plaintext region is printed for comparison

Fenced core and late answer tests
---------------------------------

The tests in ``dv/fence/tests.list`` check the causes of a fence other than
a FlushDone timeout, what a fence does to the filter entries that still
list the core, the order point of a fence, and late answers that come back
after their tracker's generation has wrapped. The sequences are in
``dv/tb/tb_fence_tests.sv``. A silent core is a core model that keeps its
snoops queued without answering them, or whose snoops the test takes and
answers by hand. The reference model treats a fenced core's copies as lost,
so its later fills and refused answers are not taken for two writers, and
each test marks the lines whose latest data the fenced core took with it as
poisoned.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``fence_init_silent_core``
     - Core 1 holds ten lines of a region, five of them dirty, and answers,
       which gives T(0) for the region's initialization. Core 2 then holds
       the same lines of another region and answers nothing while that
       region is initialized with no other work (SNP_TIMEOUT 512). The
       initialization must end within T(1) = T(0) + 2 S + 129 cycles, and
       FENCED must read 1 at most S + 65 cycles after the first
       back-invalidation to core 2 (each time with up to 8 cycles of APB
       polling). The class 9 record at line zero with port 2, the records of
       the timed-out back-invalidations, ``irq_o``, DRAM unchanged by the
       dropped dirty data and no snoop to core 2 after the fence are
       checked. A second initialization with core 1 silent runs while cores
       0 and 3 and the DMA agent run random traffic in region 0, which must
       keep its data right and must end, with a record of its own for the
       second fence. The fenced cores' requests are then refused
   * - ``fence_table_full_victim``
     - Sixteen full WriteUniques that fail twice on AXI fill the table of
       poisoned lines. A purge back-invalidation that core 1 leaves
       unanswered must fence core 1 and end the initialization with the
       region unlocked. A capacity victim of core 2's dirty line outside an
       initialization that times out must lock the line's region and fence
       core 2. For both lines the silent core's WriteBack gets WriteGo with
       its data dropped, its ReadShared and ReadUnique get poison, and its
       Evict gets Comp, without a snoop to a core that holds the line.
       Readers of the lost victim get poison until its region is
       initialized
   * - ``fence_late_wrapped``
     - Core 1 leaves a SnpUnique of a dirty line unanswered, then core 2 a
       SnpOnce of the same tracker (SNP_TIMEOUT 64). The DMA agent then
       reads a line that core 1 owns until the tracker's generation has come
       round past core 1's, which must never be started again. Core 1's late
       SnpResp and dirty SnpData are sent while that tracker waits for core
       1's answer to the current SnpOnce, and the DMA agent must get the
       current line, memory must stay unwritten and the first line must read
       as poison. Core 2 then leaves a second snoop of that tracker
       unanswered and must be fenced in the cycle after the timeout, and its
       late answers must be dropped. FENCED is read every four cycles from
       before the second snoop, because the poisoned answer to its read
       comes after the fence. No read may return 0 later than SNP_TIMEOUT + 1
       cycles after the snoop left, and none may return 1 earlier than
       SNP_TIMEOUT + 1 cycles after its request arrived
   * - ``fence_order_1`` to ``fence_order_4``
     - Core 2 is fenced by a silent purge (SNP_TIMEOUT 200) while it sends
       ReadShared, ReadUnique, ReadOnce, WriteUnique, CleanUnique and
       WriteBack requests of fresh lines every three cycles, from 24 cycles
       before its snoop timeout to 90 after. Each must get the usual answer or
       the refusal of the Fenced cores table, each sent once FENCED reads 1
       must be refused, and the requests must straddle the fence. A
       ReadShared of core 2 that waits in a wait list across the fence must
       be refused. The four list lines differ in seed, which sets the phase
       of the requests and the order of the operations
   * - ``fence_shared_entry``
     - Core 2 shares a line with core 0 and holds one line dirty and one
       clean, then is fenced by a silent purge. The shared line must be read
       from memory and lose core 2, so a ReadUnique of core 3 snoops cores 0
       and 1 only. The two Unique lines must give poison to every reader
       until a full WriteUnique writes them, and then the written data. No
       snoop may go to core 2 after its fence, and its own requests are
       refused

Memory protection order and WriteUnique streaming tests
-------------------------------------------------------

The tests in ``dv/mpord/tests.list`` check the order points of memory
protection at the top level and measure WriteUnique streaming. The sequences
are in ``dv/tb/tb_mpord_tests.sv``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``mpord_md_tag_lockdown``
     - Lines of an encrypt-only and two integrity regions are written and
       read, so that their metadata is cached. Two bits are flipped in the
       tag row of one line's leaf counter line, and core 0 reads that line
       while the other five ports send reads and WriteUniques of lines whose
       metadata lies in other rows, in the same cycle and up to four cycles
       later. The burst is run three times, each after a reset, with the
       others sent zero, one and two cycles later. The read that meets the
       bad tag and every request decided after it must be refused (poisoned
       CompData, or Comp with ``err`` and no memory write), with one
       metadata uncorrectable record at address zero and a count of 1, and
       every encrypted region locked. Later requests to every encrypted
       region from every port are refused, plaintext ones are served, and
       after the encrypt-only region is initialized again it serves while
       the other two still refuse
   * - ``mpord_epoch_double``
     - One bit of an epoch's or root counter's code word is flipped, and a
       second bit of the same word one to six cycles later (one to four for
       root counters), once more with the same bit flipped back. The
       testbench notes each edge at which the block writes the word, and at
       least one second flip must fall in the cycle of the repair. Each case
       must raise CE_COUNT by 2 with no record and no lockdown, leave the
       epoch and root counter registers unchanged, and the region must
       still serve a write and a read
   * - ``mpord_first_cycle``
     - Random traffic in a plaintext, an encrypt-only and an integrity
       region is cut by a reset, twice. During the filter clear every port
       queues three accesses (one per region), and firmware loads new keys
       and initializes one of the encrypted regions again. Each port must
       send its first access in the cycle after its first credit. Accesses
       to the initializing region are refused without a record, the others
       are served with the reference model's data (the other encrypted
       region is plaintext until it is initialized too). After both
       initializations every port writes and reads a line in each mode
   * - ``perf_wu_stream_plain``, ``perf_wu_stream_int``
     - The DMA agent writes 512 consecutive lines with WriteUnique, keeping
       48 in flight, in a plaintext or an integrity region with a 60-cycle
       memory. Before the measured pass the cores take every eighth line in
       M, in S with two sharers or in E, so those WriteUniques snoop, and
       every fourth WriteUnique has a random partial mask. The rate between
       the 64th and the 448th completion is printed as ``PERF`` with lines
       per cycle. Every memory write is checked by the reference model, the
       held lines must have been snooped away, and every line is read back

The first-cycle rule of the data path cannot be seen at the ports, because
no request reaches the data path before the snoop filter clear has ended, so
``mpord_first_cycle`` checks the first credit after a reset and relies on
the data path's own assertion for the rest. A region initialization takes
about 2,200 cycles at full size, longer than the 516 cycles to the first
credit, so no encrypted region is active when the first accesses arrive.

``mpord_md_tag_lockdown`` makes two assumptions of its own. The
specification does not say which tag row holds a metadata line, so the test
takes the row as the line's index modulo the number of rows, and checks that
the read of the target line then finds the bad tag. The order point is the
entry into the metadata cache pipeline, which the ports do not show, so the
test takes the order of the decisions of the request pipeline instead,
because a read takes its counter after its decision and a WriteUnique after
its data.

The requirements give no target for WriteUnique streaming, so the two
``perf_wu_stream`` tests check data only and print their figure, which the
README's results table gives.

Meeting-point tests
-------------------

The tests in ``dv/meet/tests.list`` check outcomes that the interface
specification gives where two requests meet on one tracker, page, region or
sequence and no other top-level test checks them. The sequences are in
``dv/tb/tb_meet_tests.sv``. You can run the list alone with ``TEST_LISTS='dv/meet/tests.list'
TEST_JOBS=2 make test``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``meet_wb_no_tracker``
     - The DMA agent's ReadOnce waits for a snoop that core 0 stalls, and
       cores 1 to 3 hold the other 55 port trackers with reads whose CompAcks
       they keep, until three reads are answered Retry. Exactly 55 reads
       must get trackers. Core 0 then sends a WriteBack and, behind it, an
       Evict. Neither may be answered within 300 cycles. Once core 0 answers
       its snoop, one tracker frees, and the WriteBack's WriteGo and the
       Evict's Comp must both come before the first CreditGrant. Core 0 must
       never get Retry, the WriteBack's data must reach memory, and every
       Retry must get its CreditGrant once the CompAcks go
   * - ``meet_two_overflows``
     - Two lines, on a page of an integrity region and a page of an
       encrypt-only region with five other written lines each, are driven to
       minor 127 and then written together by the DMA and debug ports. From
       the AXI port, each page's sequence runs from its first read of the page's
       other lines to the write response of its overflowing line, and the two
       windows must not overlap. Each page must be read five times, take
       major 1 with the model's ciphertext and MACs, and read back
   * - ``meet_init_clean_overlap``
     - A metadata clean-and-invalidate is started and region 6 is initialized
       while it runs, and then region 5 is initialized with dirty lines in the
       cores and a clean-and-invalidate is started while it runs. Each time a
       STATUS read must see both running and both must end. The initialized
       regions must read zeros, and region 13, written on 18 pages, must keep
       its data, its counters, MACs and key IDs in DRAM and a tree that
       verifies
   * - ``meet_init_inflight``
     - Core 2 reads line A of plaintext region 7, which core 1 holds dirty
       while it stalls its snoops, and region 7 is initialized. For 400 cycles
       INIT_BUSY and region 7's initializing bit must stay set, the read must
       stay open and no purge snoop may be sent. Once core 1 answers, the read
       must get A's dirty data with S, and the initialization must end with
       every core invalid for the region's lines
   * - ``meet_init_start_ignored``
     - In the same set-up, a START of region 8 in integrity mode is written
       while region 7 initializes, and a START of region 8 with mode 3 after
       it ends. REGION_INIT must read region 7 in plaintext mode, bit 31 set
       while it runs, REGION_INIT_LO must show region 7 alone, and region 8
       must keep its epoch and mode
   * - ``meet_recovery_init_replay``
     - The DMA agent's ReadOnce meets an uncorrectable filter entry of region
       7, and region 7 is initialized while the sequence waits for core 1's
       FlushDone. The suspended ReadOnce must replay as a request to an
       initializing region, with poisoned CompData and no record, the
       initialization must end, and the class 2 record and RECOVERY must
       stand as in the recovery tests
   * - ``meet_lock_wu_inflight``
     - After a clean-and-invalidate, the minor counter of line b is changed
       in DRAM, and the DMA agent sends 48 full WriteUniques to 12 other pages
       of the integrity region, 12 at a time. Core 1 reads b once six of them
       have completed, which fails the leaf's MAC and locks the region. Each
       WriteUnique must either get Comp without ``err`` after WriteGo, with
       one memory write, or get Comp with ``err`` and leave memory unwritten,
       and each sent after REGION_LOCK showed the lock must get Comp with
       ``err`` and no WriteGo. The burst must have both kinds and requests
       sent after the lock showed
   * - ``meet_leaf_shared``
     - After a clean-and-invalidate, the four cores read four lines of one
       page of the integrity region together. Each read must be served, and
       the AXI port must show one read of the page's leaf counter line. After
       a second clean-and-invalidate the leaf's first minor counter is changed
       in DRAM and the reads run again. Each must get poisoned CompData, the
       leaf must again be read once, and a tree MAC record with a count of one
       or more and the region's lock must follow

The list holds 8 tests, and all 8 passed in the last run of the list
(``TEST_LISTS='dv/meet/tests.list' TEST_JOBS=2 make test``). The data path
unit test ``mpdata_locked_mac_write`` checks alone the case of
``meet_lock_wu_inflight`` in which a new lock refuses a WriteUnique's MAC
write. Such a WriteUnique completes without error with its data in DRAM,
and without a lock the same MAC write failure fails the write.

Edge tests
----------

The tests in ``dv/edge/tests.list`` check the merge read of a partial
WriteUnique when AXI answers it with errors, forwards whose owner answers
close to the snoop timeout, and the POISON event. The sequences are in
``dv/tb/tb_edge_tests.sv``. Each case uses fresh lines of the plaintext
region 0, except the merge cases of the encrypt-only and integrity
regions.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``edge_wu_retry_merge``
     - The DMA agent sends WriteUnique with mask 0x00FF00FF00FF00FF to a
       line with no holder, and then to a line that one core holds in S.
       The first AXI read of the line is answered SLVERR on both beats with
       0xEE in every byte. The write must get WriteGo and Comp without
       ``err``, AXI must show two reads and one write of the line and no read
       while its write waits for BRESP, memory must hold the mask merged over
       the line, the sharer must be invalidated, a later ReadOnce must return
       the merge, and no record may be written
   * - ``edge_wu_merge_fail``
     - The same two writes with the merge read answered DECERR twice. Each
       must get Comp with ``err``, with no AXI write of the line and memory
       unchanged, and a memory read record (class 7) with the DMA port must
       follow. A later ReadOnce must return the unchanged line, or poison
   * - ``edge_fwd_timeout_shared``
     - SNP_TIMEOUT is 120. Core 1 holds a line in M and core 2 sends
       ReadShared. Core 1 sends its SnpResp and SnpData 100 to 122 cycles
       after the snoop reaches it, one line for each delay, so that the
       second beat reaches the block 104 to 126 cycles after the snoop.
       Core 2 must get either S with the latest data, or poison on at least
       its second beat and no copy. Once the timeout has passed, core 3
       stores to the line with ReadUnique, which must snoop every core that
       holds a copy, and no other core may keep one
   * - ``edge_fwd_timeout_unique``
     - SNP_TIMEOUT is 100 and core 1 holds a line in M. Core 2 stores to it
       with ReadUnique while core 1 answers 84 to 104 cycles after the snoop
       (88 to 108 cycles at the block). Core 2 must get M or poison. Once
       the timeout has passed, a core 2 that holds M must get WriteGo for its
       WriteBack, memory must hold its store and a ReadOnce must return it
       without poison. A poisoned line is written with a full-mask
       WriteUnique instead. The same sweep with a DMA ReadOnce (SnpOnce)
       checks that core 1 keeps its M line and that its WriteBack reaches
       memory
   * - ``edge_poison_count``
     - SNP_TIMEOUT is 100. Core 0 holds a line in M, core 1 sends
       ReadShared, and core 0 sends SnpData beat 0 at once and beat 1 and
       its SnpResp 300 cycles later. Core 1 must get poisoned CompData, and
       EVT_27 must read 1. A DMA ReadOnce whose memory read fails twice must
       get both beats poisoned, and EVT_27 must read 1 again. Six reads
       without poison must leave it at 0
   * - ``edge_wu_retry_merge_ports``, ``edge_wu_merge_fail_ports``
     - The merge read cases of ``edge_wu_retry_merge`` and
       ``edge_wu_merge_fail`` from the DMA and the debug port, to a line with
       no holder and to one that a core holds in E and that answers without
       data, in the plaintext, an encrypt-only and an integrity region, with
       the same checks
   * - ``edge_fwd_timeout_clean``
     - SNP_TIMEOUT 100. A core that holds the line in E forwards it to a
       ReadShared, a ReadUnique and a ReadOnce, answering 83 to 99 cycles
       after the snoop. Afterwards core 3's ReadUnique must snoop every core
       that holds a copy, and a requester with poison must hold no copy
   * - ``edge_fwd_timeout_resp_first``
     - The same sweep with a core holding the line in M that sends its
       SnpResp at once and its SnpData late
   * - ``edge_fwd_timeout_wu_dirty``
     - A partial WriteUnique from the DMA and the debug port to a line that
       a core holds in M, with the holder's answer swept across the timeout.
       Either Comp without ``err`` and the merge over the dirty data in
       memory, or Comp with ``err``, nothing written and a poisoned read
   * - ``edge_poison_ports``
     - EVT_27 against the poisoned lines seen on the ports: lines poisoned
       on beat 1 only at cores 1 to 3 and the DMA port, and on both beats
       after a WriteBack and after reads whose memory access fails twice, on
       four ports

A read whose forward meets the timeout between its two beats can get beat 0
with data and a poisoned beat 1 (known issues). The reference model accepts
that for the lines of these tests only, where beat 1 must be zero and beat 0
must be the first half of a value the line held.

State tests
-----------

The tests in ``dv/state/tests.list`` check the state that the block keeps
for a line, for the crypto engine's answers and for STATUS across a
sequence of events. The sequences are in ``dv/tb/tb_state_tests.sv``. You
can run the list alone with ``TEST_LISTS='dv/state/tests.list'
TEST_JOBS=2 make test``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``state_poison_table_fence``
     - With SNP_TIMEOUT 200, core 1 holds plaintext line L in M and keeps its
       answer to core 0's ReadUnique, which must get poisoned CompData. Core
       0 then takes L from core 1 in M. A full-mask DMA WriteUnique W1 snoops
       core 0, which keeps the snoop, and core 1's late SnpResp with
       ``dirty`` arrives while W1 waits. W1 must get Comp with ``err``. Core
       0 then leaves a second snoop of W1's tracker unanswered and must be
       fenced. A full-mask DMA WriteUnique W2 must get WriteGo, one memory
       write and Comp without ``err``, and after 2,700 quiet cycles a
       ReadOnce and a ReadShared of L must return W2's data without poison,
       the ReadOnce from one memory read
   * - ``state_poison_table_snoop``
     - The same with no fence: core 0 writes L back and reads it again, so it
       holds L in E when W1 snoops it, and answers W1's snoop late without
       data. W2 must snoop core 0 once with SnpCleanInvalid and then complete
       as above, and the reads must return W2's data
   * - ``state_cry_stray_clear``, ``state_cry_stray_burst``
     - After a reset, ``cry_rsp_valid_i`` is driven for one cycle (six
       cycles) half way through the snoop filter clear, before any credit and
       with no crypto request sent. No assertion may fire and no record be
       made, and then an integrity and an encrypt-only region are initialized
       and written, read and cleaned as in the memory protection tests
   * - ``state_cry_stray_after_clear``
     - The same with one answer right after the first credit, when the clear
       has ended, with no crypto request outstanding
   * - ``state_idle_scrub_1``, ``state_idle_scrub_8``,
       ``state_idle_scrub_reset``
     - With SCRUB_INTERVAL 1, 8 or its reset value, the four cores read
       eight lines and flush their caches. After 2,000 cycles with no
       traffic, 200 reads of STATUS must each show INIT_DONE and IDLE. With
       the scrubber then stopped, 20 more reads must show the same
   * - ``state_poison_late_ru``, ``state_poison_late_ru_timeout``
     - A late dirty SnpResp's poison mark arrives while a ReadUnique of the
       line waits for its snoop, which is answered in time or times out.
       Each poison test then writes the line with a full-mask WriteUnique,
       and a ReadOnce after 2,700 quiet cycles and a ReadShared must return
       the written data without poison
   * - ``state_poison_late_victim``, ``state_poison_late_victim_timeout``
     - The same mark arrives while the line's victim back-invalidation
       waits, which is answered in time or times out, so that the victim's
       repair meets the new table line
   * - ``state_poison_evict``
     - An Evict removes a poisoned entry. The line must read poisoned, then
       be written and read back as above
   * - ``state_poison_wb_late``
     - A WriteBack writes a poisoned line, and a late dirty mark then enters
       the line in the table
   * - ``state_cry_stray_edges``, ``state_cry_stray_spread``
     - Crypto answers forced in the cycles 1 to 3 and 512 to 516 after reset
       release, or 14 answers spread through the clear, then encrypted
       traffic checked against the reference model
   * - ``state_idle_scrub_traffic``, ``state_idle_scrub_mp``
     - With SCRUB_INTERVAL 1, a snoop held by its core, a slow memory read
       and write, a region initialization, a metadata clean-and-invalidate
       and an integrity read that walks the tree, each in turn. IDLE must
       read 0 while each is in flight and 1 once only the scrubber runs

Poisoned line tests
-------------------

The tests in ``dv/poison/tests.list`` check lines whose memory data is not
valid, because a data write to them failed twice on AXI or a page
re-encryption could not rewrite them. Such a line stays poisoned, and
neither a partial WriteUnique of it nor a re-encryption of its page may
raise a data MAC record, count DATA_MAC_FAIL or lock a key ID. The
sequences are in ``dv/tb/tb_poison_tests.sv``,
``dv/tb/tb_poison_reenc_tests.sv``, ``dv/tb/tb_poison_parked_tests.sv``,
``dv/tb/tb_poison_order_tests.sv`` and ``dv/tb/tb_poison_marked_tests.sv``.
Every agent uses key ID 24, whose KEYID_POLICY bit is set, unless the table
says otherwise. A failed write is a write whose AXI write gets SLVERR, and
SLVERR again on its retry. You can run the list alone with
``TEST_LISTS='dv/poison/tests.list' TEST_JOBS=2 make test``.

The reference model follows such a line. A write that fails twice takes its
increment, which the model finds among the engine's encryptions under the
line's next counter, and memory keeps the older ciphertext. A partial
WriteUnique of the line is then checked on its masked bytes alone, and the
line must read as poison until a full-mask WriteUnique writes it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and check
   * - ``poison_wu_partial_plain``, ``poison_wu_partial_enc``,
       ``poison_wu_partial_int``
     - In a plaintext, an encrypt-only or an integrity region, the DMA port
       writes line L and another line of its page, and then writes L again
       with a write that fails twice. L's WriteUnique must get Comp with
       ``err``, make two AXI writes, leave memory unchanged and make a
       memory write record (class 8) with the DMA port. The debug port then
       sends a WriteUnique of L with mask 0x00FF00FF00FF00FF, which must get
       WriteGo and Comp without ``err``, with no new record, DATA_MAC_FAIL
       at 0 and no key ID locked. ReadOnces of L from both ports must get
       poison, the other line must be served to a ReadOnce and to a core's
       ReadShared, and a full-mask WriteUnique of L must end its poison. The
       case runs again with the two ports swapped
   * - ``poison_full_wu_clears``
     - In each mode, a write that fails twice poisons its line for both
       ports, and a full-mask WriteUnique from the other port writes the line
       and ends its poison, so that a ReadOnce and a ReadShared return the
       written data
   * - ``poison_reenc_int``, ``poison_reenc_enc``
     - In an integrity or an encrypt-only region, L and another line of its
       page are written, 127 full-mask WriteUniques of the debug port take
       line X of the page to minor 127, and L's next write fails twice. The
       128th WriteUnique of X must complete and end the page's
       re-encryption, with the class 8 record alone, DATA_MAC_FAIL at 0 and
       no key ID locked. L must read as poison, X must read its last data
       and the other line its data. Whether the sequence rewrites L is
       left free
   * - ``poison_wb_reenc_int``
     - Core 0's WriteBack of a dirty L fails twice, with a class 8 record for
       port 0. A partial WriteUnique of L from the DMA port and then the
       overflow of X are checked as above
   * - ``poison_fwd_reenc_int``
     - Core 2's ReadShared of L, which core 1 holds dirty, must be forwarded
       with S while the write of the dirty data fails twice, which leaves
       both cores in S, the poison flag in L's filter entry and a class 8
       record for port 2. A DMA ReadOnce and a ReadShared of core 3 must get
       poison, and the overflow of X is checked as above. The full-mask
       WriteUnique of L at the end must invalidate both cores
   * - ``poison_reenc_lost_lines``
     - A re-encryption whose read of one line and write of another fail
       twice must make a class 7 and a class 8 record with the lines' key ID
       and the overflowing writer's port. Partial WriteUniques of both
       lines and a second re-encryption of the page are then checked as
       above
   * - ``poison_reenc_attack``
     - Core 2 writes the last line of a page under key ID 12 and the DMA
       port the others. The line's data is rewritten in DRAM before the
       overflow, and on a second page after the sequence has read line 1
       and before it reads the line. Each must give a data MAC record with
       the line's address, its writer's key ID and the overflowing writer's
       port, and DATA_MAC_FAIL of 1. With the key ID's
       policy bit set, KEYID_LOCK must show it and a read under it must be
       refused. With the bit clear nothing is locked
   * - ``poison_parked_read_int``, ``poison_parked_write_int``
     - In an integrity region, line X of a page is at minor 127 and line M
       of it was written once. The DMA port sends the WriteUnique of X that
       overflows, and core 0 sends a ReadShared of M two cycles after X's
       last data beat, so that the ReadShared is ordered before the page
       lock and waits for its counter behind the overflow. The sequence's
       read of M (its write in the second test) fails twice. The ReadShared
       must get poisoned CompData, with one memory read (or memory write)
       record of M with M's key ID and the DMA port, DATA_MAC_FAIL at 0 and
       no key ID locked. M must then read as poison to a ReadOnce and a
       ReadShared, and X and another line of the page must read their data
   * - ``poison_parked_wu_int``
     - As ``poison_parked_write_int``, with a WriteUnique of M from the
       debug port with mask 0x00FF00FF00FF00FF in place of the ReadShared.
       It must get WriteGo and Comp without ``err``, and M must stay
       poisoned
   * - ``poison_parked_read_enc``
     - As ``poison_parked_read_int`` in an encrypt-only region. The
       ReadShared must get poisoned CompData, and never data other than
       M's last data
   * - ``poison_order_wu_int``, ``poison_order_wb_int``,
       ``poison_order_fwd_int``, ``poison_order_victim_int``
     - In an integrity region, lines M and L of a page are written once and
       line X is at minor 127. In a filter set S1 of the plaintext region,
       cores send 14 or 15 full-mask WriteUniques and 15 or 16 ReadShareds
       of lines that other cores hold dirty, and every one of their writes
       fails twice. The memory holds every write response until L's write
       also waits for its own. L's write is a WriteUnique from the DMA port,
       core 0's WriteBack, the dirty capture of core 1's ReadShared
       forwarded from core 0, or the write-back of core 0's L as the victim
       of a ReadShared in L's set, whose other 15 ways are held by ReadOnces
       of the DMA and debug ports whose snoops core 3 keeps unanswered. It
       fails twice too. The 128th WriteUnique of X follows
       1 to 12 cycles after L's request or L's SnpData. The responses are
       then sent in any order, and reads are answered after 10 to 14
       cycles. Every record must be a memory write record of a failed line
       with its request's port and key ID, and ERR_OVERFLOW must count the
       rest. DATA_MAC_FAIL must read 0 and no key ID may be locked. M must
       be served under key ID 24, and L and every failed line of S1 must
       read as poison
   * - ``poison_rewrite_wu_int``, ``poison_rewrite_wb_int``
     - In an integrity region, lines M and L of a page are written once and
       line X is at minor 127. A full-mask WriteUnique of L fails twice, or,
       while core 0 holds L Modified, the re-encryption's write of L fails
       twice and X is driven to minor 127 again. A full-mask WriteUnique of
       L from the other port, or core 0's WriteBack of L, follows the 128th
       WriteUnique of X by 0 to 20 cycles, or by 0 to 320 cycles after a
       metadata clean-and-invalidate. The re-encryption reads L's old data.
       No record may be made, DATA_MAC_FAIL must read 0 and no key ID may
       be locked. The WriteUnique must get Comp without ``err`` after the
       sequence's last line write, and L must then read back the written
       data and M its own
   * - ``poison_marked_tamper_int``, ``poison_marked_clean_int``
     - In an integrity region, L's write fails twice, a full-mask
       WriteUnique W of L from the DMA port writes it while W's Comp waits
       for a response credit behind two more WriteUniques of the port, and
       the 128th WriteUnique of X follows W's write address or write
       response. When L's ciphertext is changed in DRAM at W's write
       response, the re-encryption must make one data MAC record of L with
       key ID 24 and the debug port, count DATA_MAC_FAIL once and lock key
       ID 24, and otherwise nothing may be recorded or locked and L must
       read back W's data. W must get Comp without ``err``

Whether the request for M is ordered before the page lock, and whether it
still waits for its counter then, depends on timing, so the
``poison_parked`` tests check both from the ports and stop with a set-up
message otherwise. Core 1 first fills M's snoop filter set with 16 lines,
so the ReadShared's decision takes a victim and sends SnpCleanInvalid to
core 1. For the WriteUnique, core 2 holds M, and the decision snoops it.
That snoop must come before the overflowing write's response, because a
request ordered after the lock is decided only once the page is unlocked.
The request must complete after the last line that the sequence writes,
because a request that held its counter before the lock completes before
the sequence writes any line.

The ``poison_order`` tests make the marks of S1 queue in front of L's
mark while the re-encryption reads L soon after L's write has failed. They
stop with a set-up message unless L's write reaches memory while the
responses are held, which it does only when it took its counter before X's
overflow, and unless the re-encryption reads L after L's second error.

The ``poison_rewrite`` tests stop with a set-up message unless three things
hold. L's WriteGo must come before the sequence's last line write, because a
request ordered after the lock is decided only once the page is unlocked.
The sequence must read L. L's write must take (major + 1, 2), which shows
that it took its counter after the lock. You can set the timing with
``+rewrite_offset=N`` and ``+rewrite_cold=0`` or ``1``, and a negative
offset sends L's request first.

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
     - 123 s
   * - ``nhn_trk_supply order``
     - Grants follow a reference FIFO of the Retries and no Retry is
       dropped. A retried request sees at most 80 grants to other ports, and
       a grant goes out in the cycle after a tracker is free for the queue.
       The pool properties also hold.
     - bounded, depth 9
     - 49 s
   * - ``nhn_trk_supply reach``
     - A grant after three or more grants to other ports
     - cover, depth 10
     - 4 s
   * - ``nhn_trk_grant bound``
     - A retried request gets its grant in one of the first
       NumPorts x MaxRetried cycles with room for a grant after its Retry,
       and CreditGrant leaves in the next cycle. The supply's room is a free
       input, so the bound holds whatever the pool does, and the proof runs
       with one retried request per port (a queue of six).
     - induction, k = 3
     - 9 s
   * - ``nhn_trk_grant reach``
     - A grant in the last cycle with room that the bound allows
     - cover, depth 16
     - 1 s
   * - ``nhn_ctr_ser reach``
     - Both increments answered, the later one parked while the page's
       line operations run, and the earlier one deferred behind another
       page's lock
     - cover, depth 20
     - 39 s
   * - ``nhn_ctr_ser order``
     - Of two increments of one line, the later never gets its counter
       before the earlier is answered, through the page lock, the park
       queue, the deferred queue and the hot pages. The metadata is a model
       that answers in issue order and keeps the minors of two lines on each
       of two pages, starting from any value. The sequencer is cut, so it
       may finish in any cycle.
     - bounded, depth 12
     - 23 s
   * - ``nhn_credit slots``
     - Every slot of a link input buffer is a credit owed, a credit on its
       way, a credit the agent holds or a message in the buffer, and the
       agent never overruns it. Every slot of an agent behind a link output
       is a credit the output holds, a message in the agent or a credit the
       agent owes, and the output never overruns it.
     - induction, k = 4
     - 0 s
   * - ``nhn_credit reach``
     - A full link input buffer, and a full agent behind a waiting output
     - cover, depth 16
     - 1 s
   * - ``nhn_txn lines``
     - At most one active tracker per line. A hand-over goes only to a
       waiter of the same line. Only active trackers retire.
     - bounded, depth 6
     - 81 s
   * - ``nhn_txn reach``
     - A wait-list append and a victim, each in the cycle of a hand-over
     - cover, depth 8
     - 62 s
   * - ``nhn_err_unit unique``
     - No two valid records share class and line
     - induction, k = 2
     - 18 s
   * - ``nhn_err_unit account``
     - Every report is counted in a record or in ERR_OVERFLOW, or is still
       in the unit, and none is left in the unit seven quiet cycles later.
       One source sends reports.
     - bounded, depth 14
     - 129 s
   * - ``nhn_err_unit reach``
     - ERR_OVERFLOW rising after a record merged a second report
     - cover, depth 24
     - 2 s

The times are from the ``make formal`` step of one ``.ci/run`` on a clean
clone of the final RTL, on eight cores with the proofs side by side, where
all 14 passed. The step takes about as long as its longest proof.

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
  depth 12, in a run of its own. Twelve cycles reach the lock of a page and
  the deferral of an overflow behind another page's lock (the cover run
  reached it at step 10), but not the release of parked and deferred
  increments after the rekey, which needs about 24 cycles from reset. A deeper run did not finish on this
  machine. The check leaves out failed answers, because a failed answer
  carries no counter, and a later increment whose metadata answer fails can
  be answered while the earlier one waits in the deferred queue.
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
  which the simulations check. ``nhn_trk_supply order`` also shows to
  depth 9 that the grants follow the FIFO order at full size.

Credits, trackers and data buffer slots are meant to be conserved. The
link credits are proved by ``nhn_credit slots``. The trackers are checked
by ``nhn_trk_supply pool`` against the supply's ports, so a tracker that a
snoop timeout returns, whenever it returns, counts as any other release.
The supply returns the sequencer's trackers a cycle late and keeps its
limits in flops, so the proof carries a lemma for those limits.
``formal_top_snoop_timeout`` and ``formal_top_victim_timeout`` run the
supply's assertions through snoop timeouts in simulation. A data buffer
slot belongs to the tracker of the same index, so it is conserved with the
trackers and has no proof of its own. The link input's conservation is also
the link's own assertion ``slots_conserved`` in simulation. The link output's side rests on
the agent model of the proof, and in simulation the agents' models report a
message that arrives without a credit.

Coverage
--------

``make coverage`` builds the top-level testbench once with line, branch and
covergroup coverage, runs every test of the top-level lists in
``COVERAGE_LISTS`` on it, and fails below 90% of the RTL's lines or
branches, or when a cover point bin is neither hit nor excluded. The
coverage document gives the results and what they leave out.
