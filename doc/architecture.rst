Naturalist-HN microarchitecture
===============================

Naturalist-HN orders every coherent access to DRAM in one request pipeline.
The pipeline reads the snoop filter, checks the line CAM of the active
trackers, decides the coherence outcome and hands the transaction to one of
64 trackers, which then drive snoops, memory accesses and responses until the
transaction retires. This document describes the units and the contracts
between them. What an agent sees at the ports is specified in the
Naturalist-HN interface specification.

The block has one clock (``clk_i``, 450 MHz target) and one asynchronous
active-low reset (``rst_ni``), released through ``nhn_rst_sync``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``nhn_port`` (six instances)
     - input FIFOs for request, response and data, output registers for
       snoop (cores only), response and data, link credit counters, Retry
       and CreditGrant answered at the port
   * - ``nhn_trk_supply``
     - free tracker pool, internal reserve, the sequencer's share, grant
       reservations, retry queue
   * - ``nhn_req_pipe``
     - stages A (``nhn_pipe_pick``), R and E (``nhn_pipe_lookup``), C
       (``nhn_pipe_select``) and D (``nhn_pipe_commit``), set interlock, line
       CAM compare, decision table, ownership check, victim choice, region
       purge, the table of poisoned lines (``nhn_pipe_poison``)
   * - ``nhn_sf``, ``nhn_sf_victim``
     - snoop filter banks with SECDED, post-reset and recovery clear,
       scrubber, way selection
   * - ``nhn_txn``
     - 64 trackers, per-line wait lists, page-wait and suspension queues,
       snoop engine with SnpFlushAll, data buffer
   * - ``nhn_recovery``
     - the recovery sequence for an uncorrectable filter entry
   * - ``nhn_mem_port``
     - AXI4 master, ID pool, read steering, SLVERR and DECERR retry
   * - ``nhn_err_unit``
     - 16 error records, overflow, key ID and region lockdown, interrupt
   * - ``nhn_regs``, ``nhn_evt_ctr``
     - APB4 slave, the register map and the 29 event counters
   * - ``nhn_coh_sub``
     - the coherence units above: the six ports, the tracker supply, the
       request pipeline, the snoop filter, the trackers and the recovery
       controller, with the end of the post-reset clear
   * - ``nhn_mp_sub``
     - the memory protection units and the flags of regions with an active
       tracker
   * - memory protection units
     - described in Memory protection below


Request pipeline
----------------

The pipeline takes one operation per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Pick one candidate in the order woken waiter, filter repair, poison
       mark or check of the re-encryption sequencer, port request (round robin),
       scrub, region purge. A purge that has waited four cycles goes first.
       No scrub or purge is taken from the cycle of ``rcv_start`` to the end
       of the recovery sequence. A port request takes the tracker offered by
       the supply. Hold a candidate whose set matches an operation in R, E, C
       or D, and prefer a port whose bank differs from the operation in C
   * - R
     - Snoop filter bank read. Line CAM compare against the active trackers.
       A check of the re-encryption sequencer takes no CAM hit, only whether
       a tracker of its line is marked
   * - E
     - SECDED correction of the 16 ways, free way and victim choice from the
       busy ways and the lines of the page locked in the cycle before
   * - C
     - Tag compare, decision inputs
   * - D
     - Decision, page wait, suspension and flush-mode decisions,
       ``rcv_start``, allocation to the trackers, filter write of the whole
       set (an uncorrectable way is written back invalid), victim hand-off to
       a reserve tracker, first snoop into the core's snoop output register

A write in D and a read in R to the same bank in one cycle let the write go
first and stall R and A. The set interlock keeps two operations on one line
out of R to D at the same time, so the CAM compare in R sees every allocation
of that line and the filter needs no bypass.

Contract between the pipeline and the trackers
----------------------------------------------

Line CAM
   ``cam_valid_o[t]`` and ``cam_addr_o[t]`` list the line of every tracker
   that is the active tracker of its line (requests and victims). Waiting and
   parked trackers are not in the CAM.

Retirement
   ``retire_o[t]`` in cycle N means that active tracker ``t`` leaves the CAM
   at the end of cycle N. If its line has a waiter, ``handover_valid_o[t]``
   is set and ``handover_idx_o[t]`` names the head waiter, which owns the CAM
   entry and inherits ``t``'s set and way from cycle N+1, and is then woken.

Carried hits
   A CAM hit found in R is carried with the operation to D. In every cycle,
   every carried hit on a tracker ``t`` with ``retire_o[t]`` set, including
   the hit just computed in R and the one used by D in that cycle, moves to
   ``handover_idx_o[t]`` or, without a waiter, is dropped. An operation whose
   hit is dropped becomes the active tracker of its line. An operation whose
   carried hit names its own tracker is the active tracker (a woken head
   waiter).

Allocation
   In D every operation that holds a tracker produces one ``alloc_o`` with
   ``alloc_valid_o``. The trackers accept it in the same cycle.
   ``AllocActive`` makes the tracker the active tracker of its line and starts
   ``flow``. ``AllocWait`` appends the tracker to the wait list of the line
   whose active tracker is ``line_trk`` (after this cycle's retirements).
   ``AllocPark`` holds the tracker until any tracker retires and then wakes
   it, used when a caching miss finds every way busy or no reserve tracker.
   Because D decides on a busy-way mask taken in E, a retirement in either
   of the two cycles before the park also wakes the tracker at once.
   A victim hand-off (``victim.valid``) activates reserve tracker
   ``victim.trk`` on ``victim.addr`` in the same cycle, with or without an
   allocation: a region purge hands a victim over without one. The victim
   tracker holds no way, because the requester reuses it at once.

Poisoned lines
   The table of poisoned lines holds 16 lines outside the filter with their
   listed cores, owner and poison. E compares the line with the table and C
   uses a matching table line as the line's entry when the filter misses,
   so the usual poisoned-read path serves it. D writes decisions for such a
   line back to the table. A poisoned victim enters the table in D, and a
   tracker sends a table repair for a victim whose back-invalidation timed
   out and a mark for a data write that failed, before it retires. A line
   that finds the table full locks down its region. D writes a line of an
   initializing region (``region_init_i``) to the table without its poison
   flag, so it is kept only while it lists a core.

Region purge
   A purge operation takes one line of its region per visit. E chooses it
   among the filter ways that no tracker holds. The table lines of the set
   and region that list a core are scanned in R, and E compares the first
   one with the line CAM. C takes that table line when no filter way is
   left and no tracker holds it. D hands the line to a reserve tracker as a
   victim, clears the taken table line and every table line of the set and
   region that lists no core, and raises ``purge_more_o`` while a line of
   the region is left in the set, held or waiting for a reserve tracker.

Busy ways
   ``way_valid_o[t]``, ``trk_set_o[t]`` and ``trk_way_o[t]`` give the filter
   way held by tracker ``t``. C masks these ways out of victim choice.

Idle
   ``empty_o`` is high while no stage from R to D holds an operation.
   ``idle_o`` leaves out the scrubber's operations, except a scrub in the
   cycle in which it starts the recovery sequence (``rcv_start_o``), and
   counts every other one, purges included. It is also low while a port
   offers a request, so that a request held in A behind a scrub of its set
   counts. The coherence subsystem holds
   it low while the recovery sequence runs, and STATUS.IDLE is the AND of it
   with the idle flags of the trackers, the memory port and memory
   protection, and with no region initialization or clean-and-invalidate
   running.

Wake and repair
   A woken tracker re-enters at A with its stored request (``wake_*``). A
   tracker whose snoop timed out asks D to rewrite its entry (``repair_*``):
   D writes the way with the given presence, state and owner and the poison
   flag set, then pulses ``repair_done_o`` for that tracker, which then
   retires. The tracker's decision can have emptied that way (a WriteUnique
   removes the entry), and a late dirty SnpResp can then have entered the
   line in the table of poisoned lines. E looks the repair's line up in the
   table as for any operation, and when it is there C adds the table line's
   cores to the written entry and D drops the table line
   (``table_drop_o``), so that no line is held in a way and in the table at
   once. A caching read from a core whose CompData ends poisoned for any
   other reason (a failed or refused memory read, or a forward from a
   poisoned entry without data) sends a removal instead, with ``remove`` set
   and ``core`` naming the requester. D clears that core's presence bit in the
   entry it finds by tag, frees the entry when no holder and no poison
   remain, and pulses ``repair_done_o`` the same way before the tracker
   retires.

Fenced cores
   ``fenced_i`` is the recovery controller's register of fenced cores. C
   takes the fenced cores out of every way and the table line before the way
   select: a fenced Unique holder leaves its entry poisoned, and a request
   that is served and would leave its entry unwritten writes it back without
   them, or removes it when nothing is left. Victims and repairs never list a
   fenced core. D reads ``fenced_i`` again, as an AND with the requester's
   core mask carried from C, so that a request decided in the cycle in which
   its core's fence takes effect is refused. A refused request is decided
   without the filter and writes nothing to it: a read gets
   ``FlowPoisonData``, CleanUnique and WriteUnique get ``FlowErrorComp``, an
   Evict gets ``FlowEvict``, and a WriteBack gets ``FlowFlushWriteBack`` with
   ``err`` set, also in flush mode. The tracker sends WriteGo for that
   WriteBack and drops its WriteData. No error is reported for these
   requests. D also masks the written entry and a victim's holders with
   ``fenced_i``, for the cores fenced while the operation moved from C to D.

Fence requests
   ``fence_req_o`` is a core mask, valid for one cycle, taken from D's
   registers and the table's full flag. The pipeline keeps one bit per
   tracker that is set when the tracker is taken as a victim and cleared
   when it retires or is taken for a port request. E finds a repair of kind
   ``RepairTable`` from such a tracker whose line's region is initializing,
   and registers its presence, which is the victim's silent cores. C leaves
   those cores out of the repair, and D requests their fence. D also
   requests the fence of the cores of a repair that must enter a new table
   line while all 16 lines are in use. A repair is always placed in D, which
   an assertion checks, so neither request waits for the placement.

Error reports
   Stage D has two report ports, each registered, which feed two sources of
   the error unit. ``err_o`` carries the operation's own error (ownership or
   protocol) and ``set_err_o`` the error found in the set it read (the
   uncorrectable entry, else the lowest corrected way). Both can be valid in
   one cycle, for example for a WriteBack from the DMA port that meets an
   uncorrectable way. ``ce_extra_o`` counts the corrected ways of the set
   beyond the one reported, for CE_COUNT.

Tracker supply
--------------

Freed trackers return to one pool. Counts, not lists, give them to their
uses in the order: internal reserve until it holds eight, the sequencer up to
24 while a page is re-encrypted, grants for the head of the retry queue, and
last new port requests. The sequencer takes trackers beyond the reserve and
the promised ones, or one reserve tracker while it holds none and two are
free, and it is offered the second-highest free tracker. A new port request
may take a tracker only while the
retry queue is empty and the pool holds more than the reserve, the
sequencer's share and the outstanding grants. A port whose request finds no
tracker answers Retry itself and its index joins the retry queue. When a
tracker is free for the head of the queue, it is promised to that port and
the port sends CreditGrant. The port's next request that carries the granted
flag takes the promised tracker. A WriteBack or Evict is never answered
Retry: it waits at its port's request head and takes any tracker beyond the
reserve and the outstanding grants, ahead of the retry queue, and a grant
leaves one tracker for it.

A tracker returns to the pool when its transaction completes, also when a
snoop of it timed out and late answers are still on their way.

Snoop engine
------------

The snoop engine keeps a copy of each core's snoop credits and hands a snoop
to the port's output register only with a credit for it, so the port sends
every snoop in the next cycle and a snoop that waits for a credit waits in
the engine. Stage D writes the first snoop of a core straight into that
register when the register is free and a credit is there. The others wait in
their tracker and are picked into one register per core, which drops a
snoop whose tracker timed out or has moved on.

Each tracker starts its snoop timer in the cycle of its allocation. When it
fires, the snoops still in the engine are dropped and their cores owe
nothing.

Stage D settles an allocation's kind, targets and victim late in its cycle,
after the wait lists' hand-over. The snoops of a start that are not sent
straight away therefore go into a fill register per start (the tracker and
one bit per core) instead of the tracker's queue. The start clears the
tracker's queued and unsent flags, and in the next cycle the fill is added
to them. The pick, the drop check of the picked snoop and the timeout read
the sum, so a queued snoop leaves exactly as early as before, and the late
allocation fields reach the fill instead of the 512 queue flags. The fill is
kept twice: once by start, for the drop check, which compares the fill's
tracker number with the picked snoop's beside its tracker select, and once
by tracker, so that no fill flop drives every tracker. While a flush waits,
the snoop picks hold at their load, so the flush order check runs beside
the arbiter instead of in front of it.

The records of abandoned snoops sit in their own module
(``nhn_snoop_late``) inside the engine. Every tracker keeps two flags per
core for its current transaction: the SnpResp is owed, and a SnpData is
owed (set for every snoop but SnpInvalidate, cleared by a SnpResp without
``fwd`` or by the second SnpData beat). When the tracker is started again,
each core that still owes something gets a kept record for that tracker:
the old generation, the old line, the two flags and a poison mark flag, 41
bits in all, or about 10,500 flops for 64 trackers and four cores. Answers
that match a kept record clear its flags and are dropped, and a dirty
SnpResp asks for a poison mark of its line.

Each SnpResp and SnpData beat of a core that is not fenced is registered as
it arrives, with its tracker, generation and flags. In the next cycle it is
compared with the current generation and the kept generation of every
tracker for its core, one 8-bit compare per tracker and core, and the
tracker index is decoded to one hot, so the match has no adder or counter
and the agent inputs drive only that register. The flags are updated with
the match at the end of that cycle. A decision that reads them in that
cycle (the record made at a start, the fence at a timeout) reads them with
the registered answers already applied, so it sees exactly the answers
that arrived in earlier cycles, as it would if they had been matched on
arrival. An answer that arrives in the cycle of a start is matched a cycle
later against the record that the start made, because the tracker then
runs a new generation.

Each tracker holds its next generation and a candidate after it in
registers. A start takes the next generation, moves the candidate into its
place and steps the candidate on. In every other cycle the candidate steps
on by one while it equals a kept generation of that tracker, so the compare
with the four kept generations and the increment run from flop to flop and
never on the allocation path. The candidate has settled a few cycles after
a start, long before the tracker can be started again (assertion
``candidate_settled``).

When the timer fires while a core owes the current transaction something
and the same core's kept record of that tracker is still owed, or its poison
mark is still on its way, a fence is requested for that core. The request
is registered, so ``fence_req_o`` pulses in the cycle after the timeout. The
recovery controller fences the core from the cycle after the pulse, and the
engine holds its own copy of the fence from that same cycle, so the second
record is never needed.

A late SnpResp with ``dirty`` set asks for a poison mark of its line. The
marks go one at a time through the pipeline's mark input, which they share
with the re-encryption sequencer. From the cycle after such an answer until
its mark has passed stage D, no tracker turns a snoop answered without data
into a memory read, and once the mark is requested every tracker on its
line takes poison, so no read takes the old line in between. In the first
of those cycles the hold is raised by any registered SnpResp with ``dirty``
set, before the match, to keep the match off the trackers' read issue. A
current dirty answer therefore holds such reads for one cycle too.

The trackers' memory read register is compared with the lines of every
kept record and of every timed-out tracker that has not started again, 321
compares of 30 bits, from that register to flops, while the read goes on to
the data path. The result names the read's tracker, whether its line waits
for a mark, and which cores still owe a SnpResp on it. The tracker poisons
the read at its done event if the line waits for a mark, or if its requester
owes the SnpResp and was the entry's Unique holder at the decision, and in
that case it sends no removal, so the core stays listed and its next read is
poisoned too. A read decided before a mark of its line is written and
issued after it is caught by ``mark_hit``. The done event comes two or more
cycles after the read leaves the register (assertion
``read_done_after_compare``), so no memory read takes a cycle more. A
WriteBack of the Unique holder whose WriteData comes without data sends a
mark of its line before it retires, and so does a partial WriteUnique whose
read is poisoned for its requester's owed SnpResp.

A fenced core (``fenced`` from the recovery controller, or a fence requested
here) gets no snoop. Stage C takes fenced cores out of the entry, so a new
snoop can name a fenced target only when the fence took effect in the cycle
of the decision. Such a target is left out of the snoops that are sent and
of the records of owed answers, but it is still loaded into the tracker's
pending targets, so it counts as silent at the timeout and the tracker
repairs and poisons the line as for any silent core. A snoop already queued
for a core when it is fenced is dropped when picked and counts as silent in
the same way. The pending targets are loaded from stage D without the fence,
and only the snoops to send are masked with the registered fence, so the
fence adds no logic to the path into the pending targets. Every SnpResp and
SnpData beat of a fenced core is dropped, and its kept records keep only a
poison mark already asked for.

Snoop filter
------------

Each bank is a single-port RAM whose word is one set of 16 coded entries.
An entry holds valid, unique, a four-bit presence vector, the owner key ID,
the poison flag and the tag, with SECDED over the entry. After reset the
clear writes all four banks each cycle, one set per bank, and takes
``SfSets / 4`` cycles. Ports return their first credits only after it ends.

Beside the banks the filter keeps one flop per set (``set_poisoned_q``,
2,048 at full size and 256 at the layout size) that tells whether the set
held a valid poisoned entry when it was last written. A stage D write
(decision, repair or scrub write-back) is registered as its set, the OR of
the written ways' poison flags and whether any way holds the lost mark, and
the flag is written in the next cycle: the OR alone, or the OR together with
the flag's earlier value when a lost mark is written. Only the set, two bits
and an enable leave stage D, so the flag decode and the read-modify-write
stay off the path through the decision. The lost mark is the only invalid
entry with the poison flag, which an assertion on the write port checks, so
a way is taken as lost from two bits of the entry. The recovery clear writes
the flag of each set it writes from the ways it keeps. A reset and a plain
clear empty every flag. The flags are flops, so the RAM flips of the fault
campaign never reach them.

Data buffer
-----------

The buffer holds one line slot per tracker, indexed by tracker number, in two
1R1W banks of 64 by 256 bits, one per beat. Memory read beats, write data and
snoop data are written by beat. CompData and AXI write data are read by beat.

Each agent beat first enters a held register per port. What it needs of its
tracker (whether the tracker takes it, its requester port, forward and merge
modes and the beats already in) is looked up in the same cycle and
registered with it, as it will be in the next cycle. The lookup adds this
cycle's retirements, timeouts and memory beats by tracker, and this cycle's
agent beats by comparing tracker numbers first and taking the accept
decisions last. A tracker that starts in
this cycle takes no beat of its old flow. Its start is compared by tracker
number with the beat and applied after the lookup, because a victim's start
comes late from stage D. A beat that stays in the register is looked up
again, so the forward, slot write and accept decisions start from registers.

A tracker that is not running wants no WriteData, and a port locks a tracker
only as its first CompData beat leaves, so WriteData is taken on the want
mask alone and a second beat is forwarded on the lock alone. Assertions at
the buffer's inputs check both rules.

A forward that also writes its slot needs a bank with no merged write in
that cycle, and it goes ahead of a memory beat, which waits a cycle, so that
the memory port's inputs stay off the forward decision. Among the rest,
memory beats go first unless an agent beat lost to one last time.

Each port's CompData leaves from an output register that the port sees
alone. A staged or read beat goes ahead of a forward. A forward is offered
the output whether or not the register is free, and a forward that it cannot
take waits in a staging register, so no path runs from an input of the
trackers to ``hdat_o`` and the port's ready reaches neither the forward
decision nor the output. This costs one cycle on every CompData beat.
The buffer's read grant comes behind the arbitration with the memory port's
write data reads, so it sets only the valid bits of the output's read, lock
and taken-line registers. Their tracker fields load without it, and while no
line is locked the lock follows the forward or the picked line.

Memory port
-----------

``nhn_mem_port`` has a read side and a write side, each with its own pool of
32 AXI IDs and a round-robin choice between the trackers (through the data
path) and the metadata cache. A request is accepted only when an ID is free
and no retry waits, and both are known from flops a cycle ahead.

A read takes the lowest free ID as it is accepted and enters a two-entry AR
queue, so AR leaves in the next cycle. Read beats enter a two-entry queue
together with the owner of their ID, and leave it toward the owner's slot.
The done event follows one cycle after the last beat.

A write enters a two-entry command queue. The command at its head reads its
two beats from the data buffer or the MSHR on consecutive cycles, sends AW
with the first, and the data reaches a four-entry W queue a cycle after each
read. A write response enters a two-entry queue together with its owner and
whether it is to be retried, and the done event leaves from the head of that
queue.

.. list-table:: Cycles added by the memory port on an idle port
   :header-rows: 1

   * - Transfer
     - Before the bus
     - After the bus
     - Total
   * - Read (request to AR, last R beat to done)
     - 1
     - 2
     - 3
   * - Write (request to last W beat, B to done)
     - 4
     - 1
     - 5

The unit test ``mem_latency_seed8`` (``make test``) fails if the port adds
more than these against a fixed 60-cycle memory. SLVERR and DECERR are
retried once from the ID's held address, ahead of new requests.

Memory protection
-----------------

Memory protection sits between the trackers and the memory port. The
trackers keep their plaintext flows and issue the same memory reads and
writes for every region. The data path unit takes each of them, passes those
of plaintext regions to the memory port unchanged, and runs those of
encrypted regions through counters, the crypto engine and MACs before it
answers the tracker. Counters, MAC lines, key ID lines and tree nodes live in
the metadata subsystem, which holds only trusted lines. The top level
instantiates the units below in one module, ``nhn_mp_sub``.

.. code-block:: text

   nhn_txn --read/write/buffer--> nhn_mp_data --read/write/buffer--> nhn_mem_port
                                   |  counter and MAC requests            ^
                                   v                                      |
                                  nhn_ctr_ser --metadata ops--> nhn_md ----+ metadata reads, writes
   nhn_mp_data, nhn_md --crypto clients--> nhn_cry_if --> crypto engine
   nhn_region_init --> purge in stage A to D, region ops of nhn_md, nhn_mp_state
   nhn_mp_state: region modes and states, epochs and root counters with SECDED

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``nhn_mp_data``
     - the data path: intake of tracker requests and re-encryption line
       operations, counter and MAC requests, done events and error reports
   * - ``nhn_mp_optab``
     - the data path's operation table: steps, counters, MACs, slot map,
       region busy and page drain
   * - ``nhn_mp_mreq``
     - the trackers' plaintext requests and the data path's own reads and
       writes to the memory port, done routing
   * - ``nhn_mp_lbuf``
     - line buffers, beats, buffer reads and crypto requests
   * - ``nhn_ctr_ser``
     - the counter serializer: every counter read and increment and every
       data MAC access, in arrival order, turned into metadata operations;
       counters composed with the region epoch
   * - ``nhn_md``
     - the metadata subsystem: the metadata cache (tags and data with SECDED,
       MSHRs, write-back) and the tree walker (fetch and update walks)
   * - ``nhn_cry_if``
     - the crypto interface: one request per cycle from its clients, issue
       tags, results routed back in order, MAC compare
   * - ``nhn_mp_state``
     - region modes and states, region epochs and the eight root counters,
       each with SECDED
   * - ``nhn_region_init``
     - the region initialization sequencer and the metadata
       clean-and-invalidate command

Types, layout helpers and counter compositions are in ``nhn_mp_pkg``.

Tracker side of the data path
   The trackers issue ``mrd_req`` (``trk_rd_req_t``) and ``mwr_req``
   (``mem_req_t``: slot, AXI address, the key ID that owns the data, the
   port, and ``unique_wr`` for the write of a WriteUnique) and read their data
   buffer slot through ``buf_rd``. A read carries a ``mem_req_t`` and
   ``poisoned``, which is the tracker's poison state, set when its decision
   found the line poisoned. ``nhn_mp_data`` looks up the region of each
   request. A plaintext request passes to the memory port in the same cycle,
   and its beats and buffer reads pass back unchanged. No request is taken,
   and none passes through, before the unit's enable register is set at the
   first rising edge after reset. Every done event to the trackers leaves
   from a register, so a plaintext done reaches the tracker
   one cycle after the memory port reports it. For an encrypted
   region the unit answers the tracker itself: it writes plaintext beats into
   the slot through the ``mrd_beat`` path and reports ``mrd_done``, or it
   serves the memory port's ``buf_rd`` of the slot from its own line buffer
   and reports ``mwr_done`` after the write response and the MAC update.
   A read with ``poisoned`` set reads no data MAC and asks the engine for no
   MAC compare, because the memory data of a poisoned line is not valid (a
   data write that failed twice leaves the old ciphertext under a raised
   counter and a new MAC). It is decrypted and delivered without ``err``, so
   a partial WriteUnique merges over it and completes without ``err``, and
   nothing is recorded or locked. The flag is a field of the operation entry,
   taken with the request.
   ``mem_done_t.mp_fail`` with ``err`` means that memory protection failed
   the transfer and has recorded it, so the tracker poisons without a record
   of its own. A write to a region that is initializing or locked is
   discarded and reported done without error. So is a write whose region
   becomes initializing or locked after the data path took it and before its
   encrypt result returns. A write with ``unique_wr`` is reported done with
   ``err`` and ``mp_fail`` instead, unless its region is initializing, so
   that the WriteUnique gets Comp with ``err``. The operation table registers
   that choice per entry beside the blocked flag. The unit keeps one operation
   entry per tracker, so it never refuses a request, and two pairs of
   line-buffer RAMs: ciphertext from memory, and results of the engine for
   delivery and for the memory port's write reads. Beats that it delivers to
   the trackers leave from flops. A write's plaintext is fetched from the
   data buffer into a ring of four staging lines, which are loaded, fetched
   and encrypted in order, so that fetches overlap the engine requests of
   earlier lines.

Operation table picks
   Every shared step (memory read and write, MAC request, plaintext fetch,
   decrypt, encrypt, delivery, done events, error reports) waits in a mask
   that is registered from the table's next state, so that each pick starts
   from flops. The memory and MAC requests are issued from a registered pick
   that is held until taken, and the done events, line operation answers and
   error reports leave from registers. Each of these costs one cycle.

   Every pick of the data path and of the region state block is
   ``nhn_mp_pick``, a round-robin pick in two levels. It finds the lowest
   request of each group of eight entries, at or after the pointer and
   anywhere, then the lowest group, and moves the pointer past the winner,
   which gives the same order as the common arbiter, whose flat 64-wide
   encoder synthesis builds as a long ripple chain. Its one-hot grant and a
   flag of the winner are built beside the index, not from it. The table
   takes the done events, error reports and fetches by the grant, and the
   delivery uses the flag for the zero flag of its line. The pick is either
   shown at once (the done events, error reports, fetch, decrypt, encrypt
   and delivery) or registered and held until taken (memory and MAC
   requests).

Counter serializer port
   ``ctr_req_t`` and ``ctr_rsp_t``, ``mac_req_t`` and ``mac_rsp_t``, each a
   valid and ready request and a valid-only response matched by tag. The data
   path takes a counter before it issues any memory access for the line. An
   increment returns the new counter and, in the same operation, records the
   writer's key ID in the page's key ID line. An increment that finds its
   minor counter at 127 is held until its page has been re-encrypted, so
   ``overflow`` is never set in an answer. All operations on one leaf line
   complete in arrival order.

Metadata operations
   ``md_req_t`` and ``md_rsp_t`` on a valid and ready port per client
   (serializer, region initialization). Operations on one line complete in
   arrival order, and responses to different lines may come back in any
   order. A line of a verified kind (leaf, key ID line, node) is returned only
   once it is trusted. A miss parks the operation on the line's MSHR until the
   walker installs the line. ``MdOpIncrMinor``, ``MdOpSetKeyId`` and
   ``MdOpSetWord`` are read-modify-writes done in the cache's own pipeline.
   Accesses to one set follow each other every cycle. Each stage takes the
   tag row that a later stage writes, and an access takes its line from an
   access to the same line one or two stages ahead instead of the data
   array. A read of a line whose write-back is in flight is answered from
   its MSHR, while changes to the line wait for the write response. Each
   ``MdOpSetKeyId`` of the serializer pins its key ID line until the
   increment of the same page is answered, and the increment waits for it,
   so that a key ID line never leaves the cache between the two. The
   increment is answered only after its key ID update, and the serializer
   relies on that order. An increment that finds its update unanswered at
   the head of the serializer's queue is set aside in one of four entries
   and offered again once a registered check finds the update answered, so
   that the requests behind it go on meanwhile. A request of a leaf or key
   ID line of a page whose increment is set aside waits at the head of the
   queue, which keeps the order of each line and at most one unanswered
   update per key ID line. ``MdOpRekeyLeaf`` first touches the page's key ID
   line, which pins it and marks it dirty, so that the line is written back
   under the leaf's new version, and then raises the leaf's major counter
   and sets every minor that is not zero to one. A fetch whose parent
   misses too reads DRAM at once in a region that has written metadata back
   since its initialization, and a line whose parent counter turns out zero
   is taken as zero. Victims are chosen in this order: invalid, clean, a
   dirty MAC line, a dirty leaf or node whose parent is cached (a per-way
   hint), any dirty line. ``md_region_busy_o`` marks every region with a
   walk, a fetch or a metadata write-back in flight.

Metadata cache pipeline
   An operation is issued into stage 0, reads the tag array for stage 1 and
   looks up the MSHRs and the pins there, and compares tags and chooses the
   action and victim in stage 2 (``nhn_md_decide``), which also reads the data
   array. Stage 3 (``nhn_md_apply``) corrects the data and applies the access,
   and stage 4 (``nhn_md_finish``) writes both arrays, answers, parks the
   operation and sends the MSHR command. The wide counter increments (a
   node counter and a leaf's major counter) are split over stages 3 and 4.
   Stage 3 registers, beside the access, the eight-bit groups of the
   counter that the carry enters, and stage 4 only carries within those
   groups and flips the bits before the line is written, answered, handed
   to an MSHR or forwarded, so that no carry chain follows the correction.
   Stage 3 also sums a leaf's minor counters in groups of eight for a key
   ID version, and stage 4 adds the eight group sums. Each line's region is
   decoded as it enters stage 2.

   An access to a line that an access one or two stages ahead holds takes
   the line from that access instead of the data array. Stage 2 compares
   the lines a cycle early, as the operations move into stages 2 to 4, so
   the choice starts from flops. An access right behind takes the raised
   line of stage 4 as it stands, and one two stages behind takes a copy made
   as it passed stage 2. Both take the dropped and failed flags of the
   access ahead from stage 4's registers. Stage 3 takes the operation in stage 2 even in a cycle that stalls, so
   that the stall reaches only the valid flag and no register enable.

   Synthesized alone at the layout size (``make pnr-synth PNR_TOP=nhn_md``),
   the unit has -11.6 ps of slack on an ideal clock at 450 MHz. The worst
   path runs from stage 4's valid flag to the MSHRs' counter registers.

   An uncorrectable tag found in stage 3 locks every encrypted region, and the
   lock reaches ``region_locked_i`` three cycles later through the error
   unit. Until it does, the pipeline holds the covered regions in a mask,
   and stage 2 registers for stage 3 whether the access it passes on falls
   under it, so that stage 3 fails every covered access behind the one that
   found the tag with one more flop input on its outcome. The victim choice in stage 2 works
   from flops: stage 1 registers the pinned ways and the dirty and client
   flags of the operation's MSHR. The MSHR lines are compared with the
   operation in stage 2 against the lines they will hold in stage 3, and the
   lowest free MSHR is registered for stage 4, leaving out an entry taken
   in the same cycle.

MSHR entries
   Each MSHR (``nhn_md_mshr``) keeps what its line links to: the parent and
   leaf MAC lines of its walk steps, the MSHRs that a walk to the parent
   keeps free, its root counter, AXI address and first data line. The
   pipeline decodes these in stage 2 for the operation's line and in stage 3
   for its victim, and hands them over with the MSHR command.
   The offers of walk accesses (``nhn_md_mshr_arb``) use registered checks.
   Each entry's two walk lines are compared with every operation in the
   pipeline in a register, and with stage 0 as it stands, which holds the
   operation issued in the last cycle. The issue choice therefore never
   reaches these compares. The spare MSHRs and park entries are counted less
   the operation issued, so that the checks hold a cycle later. An entry
   that waits to free uses the same split compare of its own set. Installs
   and replays of parked operations are offered only for entries whose set
   the pipeline lets them into, compared on the MSHR lines beside the
   round-robin picks, since every operation parked on an entry is an access
   to its line. The replay compare is registered for stages 0 to 3, whose
   operations all stay in the pipeline for the next cycle, and for the
   install or sequencer operation being issued, which is compared beside
   the issue choice. A line check of an MSHR after the edge compares the
   command's line and the entry's own line apart, and the entry that takes
   the command chooses between them last. A
   walk access is offered only while more MSHRs are spare than its line
   keeps free for the levels above it: eight for a client
   request, seven for a leaf or key ID line, six for a leaf MAC line and a
   level-1 node, and one fewer for each level up. The leaf MAC line keeps
   what the leaf's parent keeps, because a leaf that took the last MSHR its
   own level allows must still be able to fetch it
   (``md_kid_burst_seed1``). The unit registers ``MD_BASE`` and reads the
   copy as the links are decoded, which is why it must not change while
   metadata is in use.

Root counters and the unit boundary
   A level-7 write-back raises its root counter itself. The entry is picked
   in a register. The next cycle registers the low half of its root counter
   plus one with the carry, and in the cycle after the entry takes the sum
   with the high half, so that no carry runs through all 56 bits in one
   cycle. The raise reads a copy of the root counters that the unit
   registers from ``root_i``. A root counter changes only through the one
   entry that holds its level-7 node, and it is read again only once that
   entry has written the node back and freed, so the copy has followed long
   before. The region
   mark that lets a cold walk read DRAM at once is set one cycle after the
   write-back is taken. Every output of ``nhn_md`` leaves from a register,
   except the client queues' ready, which is one gate from their counts.
   ``idle_o`` is registered from the idle state of the cycle before, cleared
   when that cycle took a client request, so it shows idle only when the
   unit also holds nothing in the cycle it is seen (an assertion checks
   this). It rises one cycle after the unit has become idle.

MSHR reserves
   An access is issued only while more MSHRs are spare than it keeps back
   for the steps that may follow it. Client accesses and the sweep's
   write-backs keep back 8. A key ID line's access to its leaf keeps back 7,
   a leaf's access to its level-1 node 6, and each level above one fewer,
   down to 0 for a level-6 node's access to its level-7 parent. An access to
   a leaf MAC line keeps back none, because a MAC line is checked against
   nothing and its fetch ends on its own. Every step therefore keeps back
   fewer MSHRs than the step that took its entry, so the entry taken last
   can always go on, and the walks and write-backs in flight cannot hold
   each other. The unit test ``md_clean_refetch`` leaves dirty key ID lines
   whose leaves have left the cache on consecutive sets, where a MAC access
   that kept back 7 would stop a clean-and-invalidate with 7 MSHRs free.

Region state
   ``nhn_mp_state`` keeps each epoch and root counter as a SECDED code word.
   The corrected words and their flags are registered every cycle, and the
   repair of one faulty word per cycle, a raise and a root increment are
   encoded from these copies. A word written at the last edge is shown and
   used with its written value until its copy catches up. Every region
   encodes its own raised epoch, and every root its current value and its
   successor, so the region of a raise and the index of a root increment
   only choose which word is written. Every root also keeps its value and
   its successor of the last cycle in registers of its own, written or not,
   and encodes both, so a root written at the last edge takes its codes
   without a select by the increment's index or by the pick. The increment is split
   over two cycles: the copies register each eight-bit group plus one and
   which groups are all ones, and the next cycle takes a group's sum where
   every group below it is all ones. A forced pick closes the round-robin
   pick through nine group gates, and a raise checks only its own epoch's
   decode. Raise readiness
   and the increment of a faulty root look at the code word as it is now,
   so that a fault is reported before a write replaces the word. A register
   of owed reports keeps one flag per word. It is set for a flagged word
   that was not picked, for a word whose decode changed in the cycle of its
   own repair (a second fault, which the repair overwrites with the value
   corrected before it) and for an epoch that shows an error while a lost
   root saturates it, and it is cleared when the word is picked. The pick
   takes the registered flags and the owed flags, so every fault that the
   decode showed is reported once.

Crypto clients
   ``cry_client_req_t`` and ``cry_client_rsp_t``. A client asks only when it
   has room for the result, because the engine cannot be stalled. The
   interface grants one client per cycle, keeps a FIFO of issue tags and
   hands each result, with its MAC compare, back to its client.

Metadata layout and counters
   Lines are counted from MD_BASE: data MAC lines, leaf counter lines, leaf
   MAC lines, key ID lines and tree levels 1 to 7, at the bases in
   ``nhn_mp_pkg``. A leaf holds the 64-bit major counter in bits 63 to 0 and
   minor ``i`` in bits ``64 + 7i`` upwards. A node holds counter ``i`` in bits
   ``56i`` upwards and its MAC in bits 511 to 448. A key ID line holds key ID
   ``i`` in bits ``6i`` upwards and its MAC in bits 511 to 448. A MAC line
   holds MAC ``i`` in word ``i``. Data lines are encrypted with the counter
   (epoch, major, minor). Leaves and nodes of levels 1 to 6 are MACed under
   TREE_KEYID with (epoch, parent counter), level 7 with the root counter
   alone. A key ID line is MACed with (epoch, version), where the version is
   the low 59 bits of its leaf's major counter followed by the 13-bit sum of
   its minors. Every data write raises one minor, so the version rises with
   every change of the key ID line, and the line is checked against its
   trusted leaf. The leaf MAC covers the key ID line through that version.

Page re-encryption
------------------

The sequencer (``nhn_reenc_seq``) sits in the counter serializer's unit. An
increment that finds its minor counter at 127 is held by the serializer, and
every later operation on the same leaf line stays queued behind it. The
serializer locks the page and hands the sequencer the leaf line, the page's
key ID line, the overflowing line and the region's epoch.

Page lock
   ``page_lock_valid`` and ``page_lock_page`` (a ``page_addr_t``) come from
   the serializer unit. They are set two cycles after the metadata port
   delivers the later of the answers of the overflowing increment and its
   key ID update, because the serializer registers each answer before it
   decodes it, and cleared in the cycle after the held increment is
   answered. Stage D gives
   ``AllocPageWait`` to a request on the locked page that would become the
   active tracker of its line (a CAM miss, a dropped hit or a woken head
   waiter). A request that hits the CAM joins the wait list as usual, so the
   order of one line's requests is kept. A tracker in page wait is not in
   the CAM, and it hands the line to its head waiter as a retiring tracker
   does. While the lock is low the trackers wake page-waiting trackers one
   at a time in the order they were parked, and each re-enters at A. A lock
   on a second page before the last one has woken holds the rest until that
   lock clears too. Stage E leaves lines of the page locked in the cycle
   before out of victim choice, and stage D parks (``AllocPark``) a request
   whose victim is on the page locked in its own cycle.

Draining the page
   ``nhn_mp_data`` reports ``lock_page_busy`` while any tracker operation on
   the locked page is between the cycle after its counter response and its
   done event to the tracker. Its page compare is registered, so it also
   reports busy in the first cycle of every lock. An operation still waiting
   for its counter is not busy, because it waits behind the held increment.
   The serializer therefore never raises the lock while a counter response
   for the page is on its way to the data path.
   The sequencer starts its line operations when the page is not busy.

Sequencer trackers
   The supply offers a tracker to the sequencer (``seq_avail``, ``seq_idx``,
   ``seq_take``) ahead of grants and new port requests, within a share of 24,
   and from the internal reserve when nothing else is free. The sequencer
   holds at most the trackers that take the page's lines through in three
   rounds (21 for 63 lines), because a line operation takes about 200
   cycles and more trackers would not end the page sooner but would take
   them from the ports. It returns a tracker through the supply's
   ``seq_release`` input, beside the trackers' own releases, so the supply
   knows how many it holds. The supply registers these releases and returns
   the trackers to the pool one cycle later, because they follow the data
   path's done picks. ``seq_active`` is high while the sequencer asks for a
   tracker, so the supply keeps trackers back from the ports only then. The
   supply keeps in flops the margins of free trackers over the reserve with
   the outstanding grants, alone and with what the sequencer still lacks of
   its share. The margins and the free count take stage A's take a cycle
   later through a flop, which the offers allow for. The lowest and the
   highest free tracker are worked out a cycle ahead, for both outcomes of
   stage A's take and for the victim's and the sequencer's takes, and
   offered from flops.

Line operations
   For every line of the page except the overflowing one whose minor is not
   zero, the sequencer sends ``reenc_req_t`` to ``nhn_mp_data`` on one of its
   trackers. The data path reads the line on that tracker's slot and AXI
   ID, decrypts it with ``old_ctr`` (checking its data MAC in integrity
   mode), encrypts it with ``new_ctr``, writes it and its new MAC, waits for
   BRESP and answers ``reenc_done_t``. These operations bypass the line CAM.
   Their MAC reads and writes never wait behind the held increment, because
   MAC lines are not leaf lines. ``ctr_req_t`` carries the writer's port,
   which the records of the line operations use. A line whose MAC fails is
   written with the engine's MAC inverted, so it cannot match, and its done
   carries ``fail`` and ``mismatch``. The data path makes no data MAC record
   for it. The sequencer sends a check of that line (``line_mark_t`` with
   ``check`` set, the line's key ID and the writer's port) through the
   pipeline's mark input. Stage C decides a report of class data MAC unless
   the line is poisoned, as the decision reads its entry or table line, or
   marked by one of its trackers, or its region is locked or initializing,
   and stage D sends it to the error unit from registers and writes nothing.
   A tracker is marked (``cam_mark_o``) from the first cycle in which it owes
   its line a poison mark, and from its start when it is a WriteBack or
   WriteUnique decided on a poisoned entry. It stays marked until it is
   released, or until its data write has completed without error while no
   mark or repair of it is pending or in flight, because memory then holds
   the new data under a matching MAC, so a check of the line while the
   WriteUnique still waits to send its Comp reports a mismatch. It keeps
   its line in the CAM until its mark has passed stage D, so a check that
   comes before the mark, which nothing else orders, still sees the line as
   poisoned. A line whose read or write fails
   twice on AXI is marked in the table of poisoned lines through the same
   input. Such a mark also sets the poison of the trackers on its line and
   the poisoned flag of the data path's reads of the line that still wait for
   their counter, both from registered compares, so that a request ordered
   before the lock and waiting behind the overflowing write reads no data MAC
   and ends poisoned. Checks go out before marks, so that a line with both is checked
   before its own mark is written, and the page is unlocked only after every
   check and mark has passed stage D. A done is given only
   after its record has gone to the error unit. A line operation whose
   region is initializing or locked when it is taken does nothing and is
   answered with neither ``fail`` nor ``err``. A line whose data MAC cannot
   be read gets ``fail`` without ``mismatch`` and without a data MAC record,
   because the metadata failure is already recorded, and a read refused for
   a recorded failed write gets ``err`` without a new record.

MAC line fetch
   The first MAC request of the data path on the locked page, which only a
   line of an integrity region sends, makes the serializer read the page's
   other seven data MAC lines, ahead of the data path's requests. The later
   rounds of line operations then find their MAC lines cached when the
   page's metadata was cold. The answers of these reads are dropped. A cold
   leaf counter line is fetched by the overflowing increment itself before
   the lock, and its key ID update reads the key ID line, so both are cached
   when the lock starts.

Serializer queues
   An operation on the locked page that arrives after the lock waits in a
   64-entry park queue in arrival order. One that the metadata answered
   just before the lock joins the same queue: a read, or an increment whose
   minor was 0, is answered after the rekey with the new counter, and any
   other increment is sent again after the rekey. Such a write's key ID
   entry already names the new writer, so its line is left out of the
   re-encryption and its write, which replaces the whole line, completes
   with (major + 1, 2). A second overflow waits in a deferred queue and is
   sent again, key ID update and increment, once no page is locked. A flop
   holds whether the locked page has operations held (the lock, or entries
   in the park queue), so the serializer's issue decision compares only the
   request's page with the locked one. The
   deferred queue holds serializer tags, whose operations stay in the tag
   tables until they are sent again. When a page is locked, the serializer
   scans the queue one entry a cycle for lines of that page before the
   sequencer starts. On up
   to eight pages whose leaf has been seen with a minor at 127, increments
   go one at a time, so that an overflow seldom finds a later increment of
   its page already in the metadata. If the leaf or key ID line cannot be
   read, nothing is re-encrypted and the held and queued operations are
   answered with ``fail``.

Serializer registers
   The serializer's issue decision and its answer decode each start from
   flops, so that neither runs through a table read first. The following
   registers cut them:

   .. list-table::
      :header-rows: 1

      * - Register
        - What it holds
        - Cost
      * - deferred head
        - the head of the deferred queue and its operation, read from the
          tag tables over two cycles before the head may be sent again
        - a deferred increment can leave two cycles after the unlock at the
          earliest, instead of in its first cycle
      * - park head
        - the head of the park queue, refilled from the queue only while
          it is empty
        - parked operations are released at most every other cycle
      * - table write
        - each issued operation, written into the tag tables in the next
          cycle, so that the issue drives a few dozen flops instead of
          every table entry
        - none, because an answer arrives at least two cycles after its
          issue (assertion ``rsp_after_table_write``)
      * - answer fields
        - the kind, line, key ID, port, data path tag and paired key ID
          update of an answer, read from the tag tables as the answer
          arrives
        - none
      * - hot pages
        - the answered page, its tag and whether its leaf holds a minor of
          127, registered before the eight hot-page entries are matched
        - an increment waiting on a hot page starts one cycle later
      * - deferred scan
        - the tag of the scanned entry, whose line is compared with the
          locked page a cycle after it is read
        - the sequencer may start one cycle later
      * - raised major
        - major + 1, the low half in the cycle after the lock starts and
          the high half with its carry in the cycle after that
        - none, because the page's reads take longer

   An increment sent in the cycle that its hot-page entry is taken for
   another page is not counted against it, so that the choice of an entry
   does not wait for the issue decision.

End of the sequence
   When every line operation has completed, the serializer sends
   ``MdOpRekeyLeaf`` for the leaf, which raises the major counter and sets
   every minor that is not zero to one. The held increment is then answered
   with (major + 1, 1) and the operations queued behind it proceed. The page
   stays locked until the data path reports the overflowing write done,
   after its write response. One page is re-encrypted at a time, and a
   second overflow waits in the serializer until the first page is
   unlocked.

Recovery sequence
-----------------

The recovery controller (``nhn_recovery``) runs the sequence for an
uncorrectable filter entry.

Start
   Stage D raises ``rcv_start`` when an operation finds an uncorrectable way
   in its set (request, repair, poison mark, scrub or purge) and writes that
   way back as a lost mark (``SfLostEntry``: invalid, poison set, every other
   field zero), so it is recorded once and the clear still finds it. E puts
   the mark in place of every uncorrectable way it reads. No other write
   leaves an invalid entry with the poison flag, and two assertions in D
   check that a decided entry is never the mark and that a mark is written
   only during a sequence. The request gets
   ``AllocSuspend``, unless it is a WriteBack or an Evict (decided in flush
   mode) or it hits the CAM (it joins the wait list and is suspended when it
   comes back as the head waiter). A repair or mark is applied, a scrub
   ends, and a purge ends and asks for its set again. ``rcv_active`` is high
   from the next cycle to the end of the sequence.

Suspension and flush mode
   While ``rcv_active`` is high, stage D gives ``AllocSuspend`` to every
   request that would become the active tracker of its line except WriteBack
   and Evict, and decides WriteBack and Evict without the filter (WriteGo for
   every WriteBack, Comp for every Evict) and writes no filter set. A request
   that hits the CAM joins the wait list as usual. A suspended tracker is not
   in the CAM and hands its line to its head waiter, so a WriteBack or Evict
   waiting behind it passes it. Stage A takes no scrub and no purge
   operation. The supply grants nothing and opens no new port request, so
   the ports answer Retry to every request except WriteBack, Evict and those
   with ``granted`` set.

Drain, flush and clear
   ``drain_busy`` from the trackers is a register, high while any tracker is
   active, waiting, woken or being allocated. Parked, page-waiting and
   suspended trackers do not count. When it is low, the controller raises
   ``flush_snp_req`` for every core that is not fenced. The snoop engine sends one SnpFlushAll (address, tracker and
   generation zero) to each core after the snoops already queued for it and
   reports ``flush_snp_sent`` one cycle after the send, and it reports each
   FlushDone on ``flush_done`` one cycle after taking it. A FlushDone that
   was not asked for is dropped. A core whose FlushDone has not come
   FLUSH_TIMEOUT cycles after the request is fenced: the controller sets its
   bit of ``fenced``, drops its request, counts it as done and sends a snoop
   timeout record of the core through the trackers' error output. When every core has sent FlushDone,
   ``drain_busy`` is low and no stage from R to D holds an operation
   (``empty_o``), the controller clears the
   filter with ``clear_req``. The recovery clear keeps each entry that is
   poisoned or whose Unique holder is fenced (line, owner and a poison mark,
   with no core listed) and takes ``SfSets + 2`` cycles. It reads ``fenced``
   with each set, in the cycle after the set's read, next to the
   uncorrectable flag. ``fenced`` is a register, and no fence can take effect
   during the clear because no transaction is active then (an assertion in
   the snoop filter checks it).

Lost entries
   In the cycle after a set's read, the clear also looks for a lost way, one
   that decodes uncorrectable or holds the lost mark. The set's poison flag
   is read into a register in the cycle of the set's read, beside the RAM.
   When the clear finds a lost way and any core is fenced or the set's flag
   is set, the filter raises ``lost_valid`` with the set, from a register,
   one cycle per set. The flag register runs beside the RAM's read latency,
   so a report comes in the same cycle whichever of the two causes it. The coherence subsystem sends it to the error
   unit as a class 2 report of the set with tag zero on the pipeline's set
   error port, which is idle because the clear holds stage A, and as
   ``lock_all``, which the top level ORs into every bit of the error unit's
   ``region_lock_i``. ``region_locked_q`` therefore shows every region locked
   in the next cycle. The last report comes in the last cycle of the clear,
   and ``rcv_active`` falls two cycles later, so every lock is in effect
   before a suspended tracker wakes. Assertions check that the set error port
   is free, that the report falls within the clear and that every region is
   locked in the next cycle. The region lock refuses requests in C through
   ``nhn_pipe_own`` and blocks memory access in the data path whatever the
   region's mode, so plaintext regions need nothing more.

End
   ``rcv_active`` falls, the trackers wake suspended trackers in the order
   they were suspended, the supply resumes grants and an interrupted region
   initialization restarts its purge from the first set
   (``purge_restart``).

Fences
   ``fence_req_i`` is the OR of the request pipeline's and the trackers'
   fence requests. The controller fences a requested core, or a core whose
   FlushDone timed out, in the next cycle, in or out of a sequence. Each newly
   fenced core gets one snoop timeout record, lowest core first, one per
   cycle, from the second cycle after the request. A core fenced while the
   sequence waits for its FlushDone counts as done, and a core fenced in the
   cycle the SnpFlushAlls are requested is not asked. ``fenced`` goes to the
   request pipeline, the snoop engine, the snoop filter's recovery clear and
   FENCED, and only a reset clears it.
