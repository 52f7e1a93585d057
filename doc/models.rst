Protocol and pipeline models
============================

Two Murphi models check the coherence protocol and the request pipeline of
Naturalist-HN at the smallest sizes at which requests collide. The message
model (``dv/model/coherence.m``) holds the cores, the channels and the home
node with its snoop filter, and treats every message that a state does not
expect as an error. The pipeline model (``dv/model/pipeline.m``) runs stages
A, R, E, C and D cycle by cycle with the line CAM, the wait lists, the busy
ways, the page lock and the tracker supply. Both are checked with rumur.

Running the models
------------------

You run every model with ``make model``, in the configurations below. It
fails if a search reports an error, misses a cover point or does not
finish. Each run sets some constants over the defaults in its model file.
``coherence-timeout-init`` also searches from a second start state with
fault budgets of its own (the ``Second`` constants), so one checker
searches both configurations, because building a checker takes longer than
either search. Its states are those of the two searches together.
The generated checkers and their logs go to ``build/model``, or to the
folder you give as ``BUILD=<dir>``, and a failing run's log holds its full
counterexample trace. ``THREADS`` runs (2 unless you set it) are built and
searched side by side, each on one thread.

.. list-table::
   :header-rows: 1

   * - Run
     - Constants
     - States
     - Search
   * - ``coherence-three``
     - 3 cores, 3 trackers, at most 2 cores with a request in flight, 4
       requests per run, no faults
     - 962,353
     - 231 s, passed
   * - ``coherence-timeout-init``
     - 2 cores, 3 trackers. Start state one: two snoop timeouts, 3 requests
       per run. Start state two: one region initialization, one core that
       can go mute, 2 requests per run
     - 202,348
     - 29 s, passed
   * - ``coherence-recovery``
     - 2 cores, 3 trackers, any number of uncorrectable filter entries,
       entries that the clear reads as uncorrectable (``LostEntries``), one
       snoop or FlushDone timeout, 3 requests per run
     - 1,080,738
     - 164 s, passed
   * - ``coherence-late``
     - 1 core, 3 trackers, one snoop timeout, 5 requests per run
     - 93,405
     - 7 s, passed
   * - ``pipeline-four``
     - 4 trackers, 4 requests per run
     - 1,552,303
     - 108 s, passed
   * - ``pipeline-deep``
     - 3 trackers, 5 requests per run
     - 1,834,135
     - 95 s, passed

The times are from one ``make model`` run with two threads on an 8-core
machine shared with other jobs, at a load average between 4 and 7. The run
misses its five-minute limit, and the known-issues list gives its time. Make
builds every checker before it starts the first search. Building the six
took 157 s of the run's elapsed time, two at a time, and about 300 s of its
processor time, because generating each message model checker takes about
20 s and compiling it at ``-O2`` about 50 s on one thread, while the two
pipeline checkers take a few seconds. The checkers keep their states
unpacked, which took 8 to 11% less processor time than packed states when
three of the checkers were each run both ways by hand.

Each search runs on one thread, two side by side, because rumur's liveness
check at the end of a search runs on one thread whatever the checker's
thread count, so a second thread of the same search would wait during that
check.

``coherence-recovery`` sets ``LostEntries``, which lets the recovery clear
read an entry as uncorrectable, as the rules for lost entries need (M25,
M26). It then searches 1,080,738 states, against 856,010 in a run without
it, and its search on one thread takes 164 s against 132 s. The whole of
``make model`` does not take longer for it, because the searches on the
other thread, ``coherence-three`` and then ``pipeline-deep``, end last
either way.

Both models end every run after a fixed number of requests. A run that ends
with nothing outstanding may step forever, and rumur's deadlock check then
flags every other state that has no step that changes it. This is the
"no deadlock" property: every state has a successor or is quiescent.

Message model
-------------

The model has three cores and two lines that share one set of one way, so
that every caching miss on the other line takes a victim. A table of
poisoned lines outside the set has one slot. Each channel is a FIFO per core
and direction: request, snoop, home response, home data, agent response and
agent data. Messages on one channel stay in order, and nothing orders two
channels. A line moves as one data message. Cores take their snoops in the
order of the snoop channel.

The home node takes a request, compares the CAM, reads the filter and
decides in one step, as stage D would. A request that finds its line busy
joins the line's wait list and is decided again when it is woken. The home
node writes the expected final state at once, sends the first snoops, reads
memory, and then reacts to each response as it arrives. Memory reads and
writes complete at once, which is safe because a tracker holds its line
until its write is done.

It covers every request (ReadShared, ReadUnique, CleanUnique, ReadOnce,
WriteUnique, WriteBack, Evict), every snoop (SnpShared, SnpUnique, SnpOnce,
SnpInvalidate, SnpCleanInvalid, SnpFlushAll) and every response (Comp,
WriteGo, Retry, CreditGrant, CompData, SnpResp, SnpData with its dirty flag,
CompAck, FlushDone, WriteData with its valid flag). Retry and CreditGrant run
with three trackers and a reserve of one. A core answers snoops from its
writeback buffer, and a WriteBack or Evict can cross any snoop.

Each core has a snoop queue in the home node. The first ``SnpCredits``
snoops of the queue (one) hold the core's snoop credits and are on the
link, and the others wait for a credit. A snoop carries its tracker's
generation, and every SnpResp and SnpData returns it. The home node keeps,
for each tracker and core, at most one abandoned snoop: its generation, its
line, and whether the SnpResp and the SnpData are still owed. A new
transaction takes the lowest generation that its tracker keeps for no core,
which stands for the hardware's next generation, because generations are
only compared for equality. With one more value than cores a free one
always exists, so the generation wraps as often as it can.

Faults are nondeterministic events, each run with a budget:

- A snoop timeout can fire for a tracker with an answer outstanding at any
  time after its snoops were queued. A snoop that still waits for its
  credit is taken out of the queue and never sent, and its core owes
  nothing. A core that was sent a snoop owes its SnpResp, and its SnpData
  unless the snoop is a SnpInvalidate, and the tracker keeps the record. A
  core that already owes that tracker an earlier answer is fenced instead.
  Late answers are checked against the kept records, and a late SnpResp
  with ``dirty`` set marks its line poisoned. A memory read for a core that
  the entry listed as Unique holder at the decision gets poison while that
  core owes the SnpResp of a kept record of the line, and the core stays
  listed. A WriteBack whose WriteData comes without data marks its line.
- A core can go mute and never take a snoop again. Every snoop to a mute or
  fenced core then times out without using the budget.
- An uncorrectable filter entry can be found at any decision. It starts the
  recovery sequence: suspended waiters, WriteBack and Evict in flush mode,
  SnpFlushAll, FlushDone, the filter clear and the replay. A FlushDone can
  time out, which fences its core. The clear keeps a poison mark for every
  line whose entry is poisoned or lists a fenced core as its Unique holder.
  An uncorrectable entry found by a decision keeps its contents. With
  ``LostEntries`` set, as ``coherence-recovery`` sets it, the clear can
  also read a valid entry of the set as uncorrectable, and it removes that
  entry and its poison flag without a mark. While a core is fenced, or when
  the set's poison flag is set, such a clear locks every line's region
  before the replay.
- With ``LostEntries`` set, the set also has its poison flag outside the
  entries. Every step that writes the set (a decision, a repair, a poison
  mark, the removal of a poisoned reader after its CompAck, the purge and
  the end of an initialization) sets it to the OR of the poison flags of
  the set's valid entries. While a recovery sequence runs, the set holds
  the uncorrectable entry that started it, because the model has one set,
  so each of these writes keeps the flag's earlier value as well. The
  clear's write leaves no entry and lowers the flag. In runs without
  ``LostEntries`` nothing reads the flag, and it stays undefined.
- Software can initialize a region. Each line is a region of its own, so
  the other line keeps running. Requests to the initializing line are
  refused, the purge waits until the line has no transaction, then
  back-invalidates it from a reserve tracker and drops its dirty data. A
  back-invalidation of the line that times out, whether of the purge or of
  a victim, fences every core that has not answered. The initialization
  ends when no entry lists the line, and its wipe counts as the line's
  latest write.

A fenced core is never snooped, its answers and FlushDone are dropped, and
its requests get the refusals of the Fenced cores table. The decision writes
an entry without a fenced core, and poisons the line when that core was the
Unique holder. A victim snoops only the cores that are not fenced.

The table of poisoned lines has one slot. It holds the lines of timed-out
victims that list cores, and the marks of poisoned lines without an entry.
When a victim's repair finds it full, the line's region locks and every core
that the line would list is fenced. A poison mark that finds it full locks
the region. A locked region refuses every request but WriteBack and Evict,
drops their data and dirty snoop data, and opens again when it is
initialized.

Data is one bit per copy of a line that says whether it holds the latest
write. A write marks every other copy stale, so the model checks these
properties:

- one writer or many readers per line, among the cores that are not fenced;
- every cached copy in a core that is not fenced holds the latest write,
  and every read that does not return poison returns it (a ReadOnce is
  checked where its data is taken, at the memory read or at the owner's
  snoop unless that snoop is late);
- every line that a core that is not fenced holds is listed in the filter
  or the table, except while a snoop to that core is outstanding or the
  core's own request on the line is in flight, and outside recovery;
- a late answer is never taken as current, and a current one never as
  late;
- the table never holds more lines than its capacity;
- outside recovery, the set's poison flag is the OR of the poison flags of
  its valid entries (with ``LostEntries``), which shows that no step that
  writes the set leaves the flag behind;
- no deadlock, and from every state a state can be reached in which no
  tracker is busy, no initialization runs and no recovery runs (rumur's
  liveness check), so every transaction and every initialization ends.

Cover points show that a run reaches the cases that it is there for. A
cover point that a run does not reach fails it. Each run turns on the
groups of its faults (``CoverTimeouts``, ``CoverLate``, ``CoverInit``,
``CoverRecovery``):

.. list-table::
   :header-rows: 1

   * - Run
     - Cover points
   * - ``coherence-timeout-init``
     - a snoop waits for the credit that a timed-out snoop holds (M19), a
       second abandonment fences a core, a silent core is fenced in an
       initialization, and an initialization ends after that fence
   * - ``coherence-late``
     - a late snoop takes a newer dirty copy (M21), and its dirty SnpResp
       is on its way
   * - ``coherence-recovery``
     - a missed FlushDone fences a core, the clear finds an entry whose
       Unique holder is fenced (M24), an uncorrectable entry at the clear
       locks every region after such a fence (M25), and a clear is ready
       while no core is fenced, the set's poison flag is set and the set
       holds a poisoned entry that it can read as uncorrectable (M26)

What the message model leaves out:

- key IDs, the ownership check, region modes, counters, MACs, epochs, the
  metadata of a region and the crypto path;
- AXI errors, memory latency and the error records (poison is one mark per
  line, cleared by a WriteBack with valid data or by an initialization);
- link credits other than the snoop credit, except that stage D waits while
  a snoop queue is full;
- cycles: the order point of a fence and the cycle of a timeout are not
  modelled, and a fence takes effect at once, before any later decision;
- the DMA and debug ports (a core sends ReadOnce and WriteUnique from I in
  their place), more than one request per core, and the full-mask
  WriteUnique, whose merge check the partial mask covers;
- stores after a line is installed (a core stores when it takes E or M, or
  never);
- a table of 16 lines (it has one), more than one initialization per run, an
  initialization during recovery, and regions of more than one line;
- faults with three cores, and more than two snoop timeouts per run;
- a second set, so the clear never reads a lost entry in a set whose flag
  is clear while another set's flag is set.

Pipeline model
--------------

The model has two sets of one way, two lines per set and pages of two lines
placed so that the lines of a set lie on different pages, as at full size.
Four trackers (three in ``pipeline-deep``), a reserve of one and a
sequencer share of one serve two ports. A request either needs a filter entry (a caching read) or removes one
(WriteBack, Evict, WriteUnique). A removal that misses stands for a ReadOnce,
an active tracker without a way.

Each rule is one clock cycle. Stage A picks a woken waiter first, then any
port that can take a tracker. It holds every candidate whose set is in R, E,
C or D. Stage R compares the CAM, C builds the busy-way mask and chooses a
free way, a victim or a park, and D waits, activates, takes a victim tracker
from the reserve or parks. Both sets share one bank, so a filter write in D
stalls R and A. An active tracker may retire in any cycle, one per cycle.
Its CAM entry, set and way pass to the head waiter, and every carried hit
on it moves with them. A port without a tracker answers Retry and joins the
retry queue, and the supply grants trackers in the order reserve, sequencer,
grants, new requests.

A page lock can start at any active write. Every tracker active on the
locked page then waits until the sequencer has run its line operation, and
C chooses no victim on the locked page.

The model checks that a line has at most one active tracker, that two
trackers never hold one way, that every operation in E, C or D carries the
current CAM holder of its line, that every waiter waits behind an active
tracker, and that no state deadlocks. Removing the carried-hit move, the way
inheritance or the set interlock from a copy of the model makes
``pipeline-four`` fail (checked by hand).

What the pipeline model leaves out:

- presence, state and ECC of filter entries (stage E is only a delay),
  filter repairs and the scrubber at stage A;
- snoops, memory and every other part of a transaction's flow (an active
  tracker may retire in any cycle);
- a preference among ports, since both sets share one bank;
- counters (a page lock blocks every tracker on the page), region
  initialization, and more than one sequencer operation per lock;
- more than one retirement per cycle;
- fences, so the order point of a fence at stage D is checked by the
  pipeline's own tests and not here.

Counterexamples
---------------

Each counterexample below was found by a run of the models while they were
built, and is written as a directed test. Cores are C0 to C2. A and B are
two lines of one set that is full, so a miss on one evicts the other. The
outcome is the one the rules in the next section give. Where the resolved-by
column says model, the model's check was stricter than the design needs and
was corrected, and the test still holds. The last column names the top-level
test, and the verification document says how the tests build each case.

.. list-table:: Message model
   :header-rows: 1
   :widths: 4 40 30 10 16

   * - #
     - Stimulus
     - Expected
     - Resolved by
     - Test
   * - M1
     - C1 ReadShared A (gets E). C2 ReadShared B, which evicts A. C1 takes
       the SnpCleanInvalid only after C2 has its data
     - C1 answers SnpResp I, C2 gets B in E, a later ReadShared A gets E
       from memory
     - model
     - ``cex_victim_late_snoop``
   * - M2
     - C1 ReadShared A (E). C2 ReadUnique A. C1 is slow to take the
       SnpUnique
     - C2 gets the forwarded line in E (M if C1 had written it)
     - model
     - ``cex_slow_forward``
   * - M3
     - C1 ReadShared A (E). C2 ReadShared B evicts A. Drop C1's SnpResp to
       the SnpCleanInvalid
     - snoop-timeout record for A. A enters the table of poisoned lines with
       C1 listed. Reads of A from memory return poison until a WriteBack of
       A with valid data
     - R6
     - ``cex_victim_timeout``
   * - M4
     - C1 ReadShared A (E). C0 ReadOnce A (SnpOnce to C1). C1 stores to A
       right after forwarding
     - C0's data is C1's line before the store
     - model
     - ``cex_readonce_store``
   * - M5
     - C1 ReadShared A (E). C0 WriteUnique A with a partial mask. C0 sends
       its WriteData. Drop C1's response to the SnpCleanInvalid
     - WriteGo, then Comp with ``err``. Nothing is written. A is poisoned
     - R7
     - ``cex_wu_timeout``
   * - M6
     - C1 ReadShared A (E). C0 ReadShared A. C1's SnpData arrives, its
       SnpResp is dropped
     - C0 gets CompData S with the data and stays listed. A snoop-timeout
       record is written, and A is not poisoned
     - R3
     - ``cex_fwd_resp_lost``
   * - M7
     - C0 holds A. C2 ReadShared B evicts A. C1's ReadShared A is suspended
       by an uncorrectable entry. The victim times out
     - the recovery drain completes and C1's request replays
     - R6
     - ``cex_recovery_victim_timeout``
   * - M8
     - C0 and C1 hold A in S. C1 CleanUnique A. Drop C0's SnpResp
     - C1 gets Comp with ``err`` and drops A. C0 stays listed. A is
       poisoned
     - model, R9
     - ``cex_cleanunique_timeout``
   * - M9
     - C1 holds A in M. C0 ReadOnce A. C1's SnpResp arrives, its SnpData is
       dropped. Then C2 WriteUnique A
     - C0 gets poison. C1 stays the Unique holder, so C2's WriteUnique sends
       it SnpCleanInvalid, not SnpInvalidate
     - R4
     - ``cex_readonce_data_lost``
   * - M10
     - C1 holds A in M. C0 WriteUnique A. C1's SnpResp arrives, its SnpData
       is dropped. Then C2 ReadOnce A
     - C0 gets Comp with ``err``. C2 gets poison, although A has no filter
       entry
     - R5
     - ``cex_wu_data_lost``
   * - M11
     - C1 holds A in M and sends WriteBack A. Before its WriteGo, C2
       ReadOnce A, then C0 ReadOnce A
     - both ReadOnce get C1's data. C1's WriteData is valid and memory
       holds its line
     - R11
     - ``cex_readonce_wb_buffer``
   * - M12
     - C0 and C1 hold A in S. C1 CleanUnique A, held behind another request
       on A. An uncorrectable entry starts recovery
     - on SnpFlushAll C1 drops A without an Evict. After recovery its
       CleanUnique gets CompData E
     - R12
     - ``cex_recovery_cleanunique``
   * - M13
     - C1 ReadShared A (E). C1 Evict A while its CompAck is outstanding. C2
       and then C0 ReadShared A, which wait behind the Evict
     - the Evict removes A's entry. C2 reuses the way it inherited and gets
       E. C0 follows after C2's CompAck
     - R17, R18
     - ``cex_evict_before_compack``
   * - M14
     - Every tracker but the reserve is busy and the retry queue is not
       empty. C0 Evict A. An uncorrectable entry starts recovery
     - the Evict is never retried. It waits for a tracker, completes, and
       recovery ends
     - R15
     - ``cex_recovery_evict_saturated``
   * - M15
     - as M7, with the victim's response dropped during the drain
     - as M7
     - R6
     - ``cex_recovery_drain_timeout``
   * - M16
     - C0 holds every line of a full set. C1's misses evict them one by one.
       Drop every C0 response
     - each victim's line enters the table. No repair evicts another line.
       A victim on a tracker whose earlier victim C0 still owes fences C0
       instead
     - R6, R24
     - ``cex_victims_all_silent``, ``cex_victims_silent_fence``
   * - M17
     - C1 holds A in E. C0 ReadShared A. C1 answers, then sends CleanUnique
       A. Drop C1's answers
     - C1's CleanUnique is served as ReadUnique and gets poisoned CompData
     - R8
     - ``cex_cleanunique_after_drop``
   * - M18
     - as M17, checking the filter between the poisoned CompData and the
       CompAck
     - C1 leaves the entry before the tracker retires
     - model
     - ``cex_poison_removal_order``
   * - M19
     - C1 is listed as owner of A and stops taking snoops. Six ReadOnces
       of A are served one after the other. The first four come together
       from C0, two other cores and the DMA agent, so that each holds its
       own tracker, and their snoops use C1's credits and time out. C0 sends
       the last two, and C1 takes snoops again after the fifth one's timeout
     - the first four ReadOnces get poison, and C1 is not fenced because it
       owes one snoop on each of four trackers. The fifth read's snoop waits
       for a credit, so it times out unsent and the read gets poison with a
       record. The sixth gets C1's line or poison. The home node sends no
       snoop to C1 without a credit and never sends the timed-out one. When
       a tracker is used again while C1 still owes it an answer, that
       timeout fences C1 instead, and every later read gets poison without
       a snoop (``coherence-timeout-init`` reaches a snoop that waits for the
       credit of a timed-out one, and a fence on a second abandonment)
     - R24, R27
     - ``cex_slow_owner_credits``
   * - M20
     - C1 holds A in M. C0 ReadOnce A is suspended by an uncorrectable
       entry. C1's flush WriteBack gets WriteGo, C1 sends FlushDone, its
       WriteData is delayed
     - recovery ends only after the WriteData. C0's ReadOnce returns C1's
       data
     - R14
     - ``cex_recovery_late_writedata``
   * - M21
     - C0 holds A in M. C0 ReadShared B evicts A. C0 sends WriteBack A and
       takes the SnpCleanInvalid only after the timeout, after WriteBack,
       a new ReadShared A and a store
     - the old snoop takes the new copy and the store, and its late dirty
       SnpResp marks A poisoned again (``coherence-late`` reaches it). A
       reader that snoops C0 gets the store or poison, because C0's late
       SnpResp is ahead of its answer on one channel. That reader is not
       modelled (the run is one core), and C0's own read is M23
     - R2
     - ``cex_snoop_beyond_timeout``
   * - M22
     - C1 holds A in M. C0 ReadShared A is suspended by recovery. C1 sends
       FlushDone right after its flush WriteBack
     - not allowed (R13). With it, C0 reads stale memory
     - R13
     - ``cex_recovery_flushdone_order``
   * - M23
     - as M21, and C0's late dirty SnpResp is still on its way when C0
       reads A again (ReadOnce, or ReadShared)
     - the read overtakes the SnpResp on another channel. The entry still
       lists C0 as the Unique holder and C0 owes the SnpResp of the
       abandoned snoop of A, so the read gets poison instead of memory's
       older line. C0 stays listed, and its further reads of A get poison
       until the SnpResp arrives
     - R30 (Snoop timeouts)
     - ``cex_late_snoop_own_read``
   * - M24
     - C1 holds A in M. C0 meets an uncorrectable entry. C1 never takes its
       SnpFlushAll, misses FLUSH_TIMEOUT and is fenced. The sequence ends.
       C0 ReadOnce A
     - the clear keeps a poison mark for A, because its entry lists the
       fenced C1 as Unique holder and C1's dirty data never reaches memory.
       C0's ReadOnce gets poison (``coherence-recovery`` reaches the clear
       with a fenced Unique holder)
     - R29 (Recovery from an uncorrectable filter entry)
     - ``cex_flush_fence_dirty_line``
   * - M25
     - C1 holds A in M. C0 ReadOnce A finds A's entry uncorrectable and is
       suspended. C1 never takes its SnpFlushAll and is fenced. The clear
       reads A's entry as uncorrectable
     - the clear removes A's entry without a mark, but because a core is
       fenced it locks down every region before the replay, so the replayed
       ReadOnce and every later read get poison instead of memory's older
       line. The same happens when the entry is found by a request to
       another line of its set
     - R29
     - ``cex_clear_lost_fenced_holder``
   * - M26
     - C1 holds A in M. C0 ReadShared A, and C1's SnpData for the
       SnpShared comes after the timeout (the test delays both answers), so
       A is poisoned and C1 keeps it in S while memory holds the older
       line. A's entry reads uncorrectable at C0's next request,
       which starts a recovery. C1 evicts A in the flush, and no core is
       fenced
     - the clear removes A's entry with its poison flag, but the filter
       keeps one flag per set outside the RAM's code words that tells
       whether the set held a poisoned entry when last written, so the
       clear locks down every region before the replay and the replayed
       read gets poison
     - R29 (the per-set flag)
     - ``cex_clear_lost_poisoned_entry``, ``cex_clear_lost_beside_poisoned``

.. list-table:: Pipeline model
   :header-rows: 1
   :widths: 4 40 30 10 16

   * - #
     - Stimulus
     - Expected
     - Resolved by
     - Test
   * - P1
     - A caching miss chooses a victim in C. In the next cycle a write on
       the victim's page overflows and locks the page
     - the victim runs on the locked page and waits for its counter. The
       block does not deadlock
     - R20
     - ``cex_victim_page_lock``
   * - P2
     - The only busy way's tracker retires in the cycle in which a caching
       miss of its set is in C
     - the miss parks in D and is woken at once, then takes the way
     - R19
     - ``cex_park_retire_same_cycle``
   * - P3
     - A woken waiter misses in a set whose ways are all busy, with another
       waiter behind it
     - the woken waiter parks and keeps its CAM entry. The waiter behind it
       follows after it
     - R18
     - ``cex_woken_waiter_parks``
   * - P4
     - A WriteBack removes A's entry and retires. The head waiter, a
       ReadShared A, inherits the way
     - the ReadShared reuses the inherited way and does not park
     - R17
     - ``cex_writeback_way_inherit``

Decisions
---------

The models forced these rules or chose them where the documents were silent.
The last column names the run that fails when the rule is reverted in a copy
of the model. Those reverts were run by hand and are not part of
``make model``.

.. list-table::
   :header-rows: 1
   :widths: 5 75 20

   * - #
     - Rule
     - Revert fails in
   * - R1
     - Messages on one channel arrive in the order they are sent. Nothing
       orders two channels.
     - modelling choice
   * - R2
     - The snoop timer starts when the snoops are queued, and a snoop still
       waiting for its credit at the timeout is never sent. A core that
       takes a snoop after its timeout can lose a write, so its late dirty
       SnpResp marks the line poisoned (M21). A read by that core that
       overtakes the SnpResp is covered by R30.
     - not reverted with R30 in place
   * - R3
     - A snooped core has answered once its SnpResp or its SnpData has
       arrived. A timeout in which every snooped core has answered and no
       announced data is missing writes a record but no repair and no
       poison, and the requester keeps what it got.
     - ``coherence-timeout-init``
   * - R4
     - The repair lists every core that has not answered as before the
       snoop and every other core as stage D wrote it, and removes the
       requester. The entry is Unique only if exactly one core is left and it
       was Unique before the snoop or in D's write. A repair is made when a
       core has not answered or when data announced by a SnpResp with ``fwd``
       did not arrive.
     - ``coherence-timeout-init``
   * - R5
     - Such a timeout poisons its line until a WriteBack with valid data (or
       a full-mask WriteUnique) writes it. The mark survives every removal of
       the entry (Evict or WriteBack emptying it, WriteUnique, victim, a
       repair that leaves no core, the recovery clear) and is kept in the
       table of poisoned lines while the line has no entry. A memory read of
       a poisoned line returns poison.
     - not reverted (M10 shows the failure)
   * - R6
     - A timed-out victim's line enters the table of poisoned lines with the
       cores that did not answer listed as before the snoop. Stage D reads a
       table entry as the line's filter entry, a table entry is never a
       victim, and it leaves the table when no core is listed. A repair never
       takes a victim.
     - not reverted (M3, M15 and M16 show the failures)
   * - R7
     - A WriteUnique whose snoop times out drops its WriteData, writes
       nothing and completes with ``err``.
     - none (under R2 the merge would also be safe)
   * - R8
     - A CleanUnique to a poisoned line is served as ReadUnique, whatever the
       requester's presence bit says, because a repair can list a core that
       has lost its copy.
     - ``coherence-timeout-init``
   * - R9
     - A CleanUnique answered with an error Comp leaves the requester without
       its copy (it caches nothing), and the repair removes it.
     - ``coherence-timeout-init``
   * - R10
     - A caching read that ends in poison removes its requester from the
       entry when its CompAck arrives, before the tracker retires.
     - none (it matters for the owner key ID, which the model leaves out)
   * - R11
     - A SnpOnce that hits a line in the writeback buffer forwards it and
       leaves the buffer entry. The later WriteData is sent with ``valid``
       high.
     - ``coherence-three``
   * - R12
     - On SnpFlushAll a core invalidates every line. It sends WriteBack for
       a dirty line and Evict for a clean one, except that a clean line with
       the core's own request outstanding is dropped without an Evict. That
       request then finds the core absent.
     - not reverted (M12)
   * - R13
     - A core sends FlushDone only after every WriteBack it has sent got its
       WriteGo and its WriteData went out, and every Evict got its Comp.
     - ``coherence-recovery``
   * - R14
     - Recovery clears the filter and replays the suspended waiters only
       after every FlushDone has arrived and every flush-mode WriteBack and
       Evict has retired.
     - ``coherence-recovery``
   * - R15
     - WriteBack and Evict are never answered Retry. Without a tracker they
       wait at the port, ahead of grants, and take one while the pool holds
       more than the reserve and the outstanding grants, whatever the retry
       queue holds.
     - ``coherence-recovery``
   * - R16
     - A request with ``granted`` set that arrives during recovery takes its
       reserved tracker and becomes a suspended waiter (or is served in flush
       mode if it is a WriteBack or Evict). It is never retried.
     - not reverted
   * - R17
     - The busy-way mask of an operation leaves out the way held by its own
       tracker, so a woken waiter can reuse the way it inherited.
     - ``coherence-three``, ``pipeline-four``
   * - R18
     - A woken waiter that parks keeps its CAM entry and its way, and the
       waiters of its line stay behind it. A request without a CAM entry
       holds none while parked.
     - ``pipeline-four``
   * - R19
     - A request parked in D is woken by any retirement from the cycle in
       which it was in C, so a retirement during its C or D cycle sends it
       back to A at once.
     - ``pipeline-four``, ``pipeline-deep``
   * - R20
     - Stage C chooses no victim on the page locked in that cycle. A lock
       that starts between C and D leaves the victim on the locked page,
       where it waits for its counter. This cannot deadlock, because the
       victim's requester is in the same set and therefore on another page.
       D does not check the page again.
     - none (both pipeline runs pass with it)
   * - R21
     - In flush mode a WriteBack or Evict passes a suspended holder of its
       line, and one already waiting behind it, and waits only for a tracker
       still draining on the line.
     - ``coherence-recovery``
   * - R22
     - Every operation records its hit way in C, including one that is then
       suspended.
     - none (with R6 no victim is taken during recovery)
   * - R23
     - A ReadShared that finds a Shared entry listing only the requester is
       served like a miss: memory, grant E, entry Unique {R}.
     - modelling choice
   * - R24
     - A tracker keeps at most one abandoned snoop per core, and a snoop that
       times out while its core still owes that tracker an earlier answer
       fences the core. Answers of a fenced core are dropped, so its kept
       records are dropped when it is fenced. The model makes the record at
       the timeout, where the specification makes it when the tracker starts
       its next transaction, which nothing can tell apart.
     - not reverted
   * - R25
     - A snoop to a fenced core counts as unanswered, so its transaction
       times out whether or not a fault was injected. This holds as well for
       a forwarding owner fenced after its SnpResp with ``fwd`` and before
       its SnpData, whose data is then dropped.
     - ``coherence-timeout-init`` (deadlock, seen in a first version of the
       model)
   * - R26
     - A poison mark that must enter a full table of poisoned lines outside
       a repair (an Evict, WriteBack, WriteUnique or poisoned read that
       removes a poisoned entry, a late dirty SnpResp, a fenced Unique holder
       dropped from an entry, the recovery clear) locks the line's region,
       as Poisoned lines gives. No core is fenced for it, because the line
       lists none.
     - ``coherence-timeout-init`` (table capacity, seen in a first version of
       the model)
   * - R27
     - A region initialization ends whatever a core does. A back-invalidation
       of the initializing region that times out fences the cores that did
       not answer, and the purge never snoops a fenced core.
     - not reverted
   * - R28
     - A victim's repair that finds the table full locks the region and
       fences every core the line would list, so every line that a core
       holds is listed or the core is fenced.
     - not reverted
   * - R29
     - The clear at the end of a recovery sequence keeps a poison mark for
       every line whose entry is poisoned or lists a fenced core as its
       Unique holder, with the fences in effect when it starts, and removes
       every other entry, a Shared entry that lists a fenced core included.
       An entry that reads uncorrectable is removed without a mark, and
       when any core is fenced every region locks down before the replay,
       because that entry may have listed the fenced core as holder of a
       dirty line (M25). Every region also locks down when the set's poison
       flag is set, because that entry may have been poisoned (M26). The
       flag is the OR of the poison flags of the set's valid entries at its
       last write, and keeps its earlier value while an uncorrectable entry
       stays in the set. The specification gives the rule in Recovery from
       an uncorrectable filter entry and Fenced cores.
     - ``coherence-recovery``, at M24, at M25 for the lockdown with a
       fenced core (after 120,258 states) and at M26 for the set's poison
       flag (after 454,752 states). A copy whose flag drops its earlier
       value passes (1,077,511 states), because a lost entry keeps its
       contents in the model, so the OR of the set's entries still holds its
       poison flag
   * - R30
     - A memory read that serves a request of the core that the entry
       listed as Unique holder at the decision gets poison while that core
       owes the SnpResp of an abandoned snoop of the line, and the entry
       keeps listing the core. Such a core's partial WriteUnique fails and
       marks the line. A WriteBack whose WriteData comes without data marks
       its line, except in flush mode or from a fenced core, because only an
       abandoned snoop can have taken the line from the writeback buffer. A
       core that the entry does not list as Unique holder gets memory's
       data. The specification gives the rule in Snoop timeouts.
     - ``coherence-late`` (M23)

The message model's three-core run has at most two requests in flight and
four requests, so it does not reach the case of R18, and its fault runs end
after two to five requests. Both cases were found by runs without those
limits.
