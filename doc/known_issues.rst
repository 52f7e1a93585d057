Known issues
============

This list holds every failing test, missed target, feature not yet built and
known weakness, one line and a reason each. Work can land with these open. A
release has no entry here that concerns data corruption or a hang.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Layout of every unit (``make pnr PNR_TOP=<unit>``)
     - The whole block at the layout size is too large to lay out in one
       run here (731,003 cells), so it is laid out unit by unit, every unit
       on the final constraints (``doc/layout.rst`` lists the results). The
       top-level glue and the reset synchronizer have not been laid out, so
       the wire from the synchronizer to the units' reset inputs is timed
       only through the units' input delay

Failing tests
-------------

Each stands in its ``tests.list`` as ``known-fail``, so ``make test`` runs it
and counts it apart.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``state_poison_table_fence``, in the coverage build
     - It passes in the simulator (``make test`` counts it as fixed), and in
       the coverage build it stops with a set-up message: none of 200
       ReadOnce requests of the debug port got its snoop from the tracker of
       the held WriteUnique, so the test cannot reach the second abandoned
       snoop that fences core 0. The specification leaves free which tracker
       a request gets. The cause of the difference between the two builds
       has not been found
   * - ``reenc_perf``
     - Reads of other pages keep less than 70% of their throughput during a
       page re-encryption (see Missed targets)
   * - ``to_wb_int_throughput``
     - Encrypted WriteBacks from four cores in an integrity region reach
       0.158 lines per cycle against 0.30 (see Missed targets)
   * - Mutant 30 (``nhn_trk_table.sv``, CompData of a timed-out tracker),
       waived
     - No test kills it. It only changes the CompData fields of a tracker
       that owes no CompData, which no output reads then (read in the RTL,
       not proved; the equivalence proof ran over 20 minutes without an
       answer)
   * - Mutant 63 (``nhn_mp_sub.sv``, loop bound of the region busy flags),
       waived
     - The mutant's extra loop pass reads bit 64 of a 64-bit vector, which
       reads as unknown in simulation, and an unknown condition takes no
       branch, so no test can see it. Its equivalence proof over the whole
       memory protection subsystem did not finish

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason and next step
   * - CI (``.ci/run``) in about ten minutes
     - 1,872 s (31 minutes) on eight cores for ``make ci`` on a clean clone:
       about 1.5 minutes of lint, 6 of test, 4 of mutants, 2 of formal and
       17 of coverage
     - The coverage step runs every top-level test again on an instrumented
       build, where a test takes about three times as long. Running it on a
       subset of the tests, or beside the other steps, would shorten the run
   * - ``make model`` runs in under five minutes in all
     - 7 minutes 56 seconds and 938 s of processor time, on two threads
       with two searches side by side, on a shared machine at a load average
       between 4 and 7
     - Two threads cannot bring 938 s of processor time much under 7.8
       minutes. About 300 s of it builds the six checkers, and the liveness
       checks at the end of ``coherence-three`` and ``coherence-recovery``
       run on one thread. A third start state in the timeout and
       initialization checker for the recovery run would save one build,
       about 70 s of processor time. Meeting the limit needs smaller
       configurations, which would leave out cases that the runs reach
       today, or more threads
   * - Reads of other pages keep at least 70% of their throughput during a
       page re-encryption (``reenc_perf``)
     - 69%, or 0.271 against 0.391 lines per cycle without a
       re-encryption. The reads delivered 216 lines in the 796 cycles from
       the overflowing write's last data beat until the test saw its write
       response. The re-encryption itself took 795 cycles, from that data
       beat to the write response
     - The sequencer holds up to 21 trackers during the re-encryption. A
       faster memory port speeds the stream without a re-encryption about as
       much as the stream during one, so it leaves the share near 69%. The
       next step lies in the number of trackers that the ports keep while
       the sequencer holds its share
   * - Encrypted WriteBack throughput in an integrity region, four cores,
       at least the 0.30 lines per cycle that integrity reads must reach
       (``to_wb_int_throughput``)
     - 0.158 lines per cycle (0.162 to 0.164 in the rounds after the
       first), against 0.478 for the same traffic in a plaintext region. The
       data path alone passes its own 0.30 check for encrypted writes with
       the real serializer (``mpdata_ser_throughput_seed39``, ``make test``)
     - Every write takes a key ID update, a minor counter increment and a
       data MAC word from the serializer, which reach the metadata cache
       through one client queue, so a write needs three metadata pipeline
       issues. In one round followed with probes outside the make targets,
       from the trackers' writes through the data path, the serializer and
       the metadata cache to the memory port, the metadata pipeline took a
       serializer request in 47% of the cycles and refused issue in another
       29% while stage 4 wrote its single-port tag or data array (read from
       the issue condition, the split between the two was not measured).
       The next step is a data array that can be read and written in one
       cycle (two banks, or a 1R1W array)
   * - 450 MHz at the ASAP7 slow corner, full size (``make synth``)
     - -183.4 ps on an ideal clock (+6.0 ps on the synthesis tool's layout
       estimate), 757,548 cells and 138,351 registers, total negative slack
       -19,443 ps
     - The whole block is synthesized flat in one run of three to seven
       minutes on eight cores. The groups that lead are the trackers' port
       output register (``lock_valid_q`` of port 5) to the data path's
       delivery masks (-183.4 ps over 31 cells, through nets of fan-out 29
       and 57), the error unit's record clear register to its records
       (-156.7 ps, through nets of fan-out 33 to 57) and the trackers' port
       outputs to the memory port's read take (-119.5 ps). The synthesis
       meets its own layout estimate and trades spare time for area, so
       paths of this depth move by up to about 250 ps when unrelated logic
       changes. The next step is to take the data path's delivery picks and
       the error unit's record writes from registers

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - The equivalence proofs of the layout match registers freely
     - ``make pnr`` proves each routed netlist equal to its RTL with free
       registers and the RTL's power-up state chosen to suit. A
       register-by-register job on ``nhn_sf`` ended without an answer,
       because layout renames and merges registers
   * - The metadata victim tier "dirty leaf or node whose parent is cached"
       is a hint
     - Each way keeps a flag and a 4-bit hash of its parent. A hash
       collision clears extra flags, and a parent dropped between a child's
       check and its install leaves a wrong flag. Only the victim choice is
       affected
   * - A cold tree walk reads ahead only in regions that have written
       metadata back since their initialization
     - A freshly initialized region must read nothing from DRAM. Each
       level's MSHR is allocated one pipeline pass after its child misses,
       so the reads start a few cycles apart, and the leaf MAC word is
       fetched after the leaf counter line
   * - Page-waiting trackers wake on any unlock
     - The trackers do not compare pages, so a lock on a second page before
       every waiter of the first has woken holds the rest until it clears
   * - A flush-mode WriteBack leaves a line's poison mark
     - The mark survives the recovery clear, so a line poisoned before the
       sequence still reads as poisoned after its data was written back.
       This fails safe (poison, never stale data)
   * - The protocol model clears a line's poison on a flush-mode WriteBack
       with data
     - The specification keeps the mark (the row above). The model's rule
       gives less poison than the block, never older data, so the model
       checks the data of such a line's later reads where the block
       poisons them (by reasoning, not checked)
   * - The counter serializer's park queue holds 64 full operations
     - About 6,000 cells. Parking tags instead would cost tags during a
       re-encryption
   * - Invalidating a region's metadata does not look at MSHRs and keeps
       level-7 nodes
     - The initialization waits until no walk or write-back of the region is
       in flight, so no MSHR holds one of its lines then
   * - Clean-and-invalidate holds every client operation while it runs
     - Firmware uses it when the block is quiet
   * - A data path read retried after an AXI error is not tested with four
       beats
     - The unit test's memory sends two beats per read
   * - A data MAC write that fails, in a region that is not locked, after
       the data write succeeded reports the write as failed
     - The data write does not wait for the MAC write, so the line in DRAM
       then holds the new data under a MAC that does not match, and its next
       read is poisoned. A MAC write refused because the region was locked
       meanwhile does not fail its write, which completes without ``err``
   * - A write already in its memory step when its region locks still
       writes its data
     - It then completes without ``err``, so Comp without ``err`` always
       means that the data is in DRAM. The specification does not say in
       which cycle a lock takes effect for a write in flight. Dropping the
       write when its memory request is issued would close the window and
       is not built
   * - ``to_lost_snoops`` compares Retry counts of 256-line streams
     - Its margin of 5% of the requests lies inside the seed-to-seed
       variation of a saturated stream's Retry count. It passes in the simulator and in the
       coverage build
   * - The specification leaves open whether dirty data forwarded to a
       read ordered before its region's initialization reaches DRAM
     - The block drops the write, as for every write of an initializing
       region. ``meet_init_inflight`` does not check it
   * - A request with ``granted`` set and no grant reserved is not tested
     - The agent models cannot send one. The specification treats it as an
       ordinary request
   * - The data buffer keeps two inputs and one tracker view field that only
       assertions read
     - ``cd_issue_mask_i`` and ``cd_issue_beat_i`` and the view's
       ``cd_first_out`` stay for the assertions that a second beat leaves
       after its first and that a port locks a tracker only after its first
       beat. Synthesis removes their logic
   * - Requests to an initializing region take trackers to return poison
     - A steady flood of them keeps the region busy and can delay its
       initialization
   * - A snoop timeout between the two beats of a forwarded line
     - Beat 0 carries data and beat 1 goes out poisoned with state I, so the
       requester drops the line, and the repair takes a caching requester
       out of the entry
   * - The purge visits a set again for every transaction on a line of the
       region in that set
     - Requests of an initializing region that keep arriving on one set can
       hold its purge there, although they never enter a line in the filter
       or the table
   * - A WriteUnique with a Unique holder reads memory only after the holder
       answers without data
     - Correct, but slower than reading in parallel
   * - A WriteUnique failed by a region lockdown marks its line poisoned
     - The trackers treat every failed write as a lost one and send a poison
       mark, which takes a line of the table of poisoned lines while the line
       has no filter entry. In a locked region the mark cannot be seen, because
       every read is refused until an initialization clears it, but many such
       failures can fill the table
   * - A read poisoned because its line is owed still reads memory
     - The compare runs beside the read's issue so that no read waits for it,
       and the data that arrives is dropped
   * - The Unique holder's own read is poisoned while it owes any abandoned
       snoop of the line
     - This holds also when the late answer will turn out clean, and for an
       answer that is lost for good it holds while the entry lists the core,
       until the core is fenced or the block is reset
   * - A page re-encryption makes no data MAC record for a line that is
       already poisoned, whatever made its MAC fail
     - The specification gives this, because a failed data write leaves
       memory data that need not match its MAC. A line poisoned by a snoop
       timeout or a fence and then rewritten in DRAM by an attacker is
       therefore not recorded by the re-encryption. It still returns only
       poison until a WriteBack with valid data or a full-mask WriteUnique
       writes it
   * - The reset synchronizer's assertion fires when the clock runs before
       the first reset
     - The testbench asserts reset before the first clock edge
   * - The fault campaign injects a data write that fails twice in the
       plaintext region only
     - The campaign's step for this fault does not call the reference
       model's account of such a write (the counter that it takes in an
       encrypted region and the poison of its line), which the poisoned-line
       tests use, so it keeps the fault in the plaintext region. Widening
       the fault to the encrypted regions is not built
   * - Only the two directed shards of the fault campaign meet an
       uncorrectable filter entry while a core is fenced or a set holds a
       poisoned entry
     - A fault that fences a core ends with a reset, and a dropped answer's
       line is written whole before its fault ends, so the shards of the
       schedule never reach the clear's lock of every region. The directed
       fence needs the block to give one core's snoops a tracker twice in
       eight drops, which the specification leaves free
   * - The fault campaign does not withhold snoop credits
     - A snoop still waiting for its credit at the timeout is not injected,
       only responses that never arrive
   * - The trackers' layout meets setup at WC by 1.66 ps
     - In ``make pnr PNR_TOP=nhn_txn`` with ``HOLD_SLACK_MARGIN=15``, the
       worst path runs from the input ``adat_in_i`` to a register of the
       data buffer. The unit's clock tree has an insertion delay of about
       500 ps, while its inputs are launched from the port clock at 100 ps,
       so the hold repair puts chains of buffers on those inputs, and a
       small change of the unit can make such a path miss setup. In the
       whole block these inputs come from registers of other units on the
       same tree. Laying out the top level with its reset synchronizer, or
       registering the unit's inputs at its boundary, would time them from
       the registers that drive them
   * - A metadata clean-and-invalidate has been seen not to end after an
       AXI error on a leaf counter line read
     - In fault campaign runs with fault timings that the present schedule
       no longer gives, the set-up of fault 10 of shard 15 (seed 9115) had
       core 0 write line ``0100b212`` of the integrity region and then run
       the command with no other traffic, and the command was still running
       100,000 cycles later. Fault 11 of shard 24 (seed 9124) showed the same
       after core 1 wrote line ``0100c22b``. The cause was not found, and no
       test reproduces it
   * - A metadata cache fault of the campaign flips bits in every word of
       the tag or data RAM at once
     - The specification does not give the word that holds a line, so one
       such fault is a flip of the whole RAM, as in the metadata flip tests
   * - The campaign's uncorrectable filter flips take way ``w`` to sit at bits
       ``w`` times the code width of the bank word
     - The recovery sequence ran after every such flip seen, which a flip of
       two ways (two correctable errors) would not start
   * - A pending mark from a late dirty answer holds memory reads
     - While such a mark waits for the pipeline, every tracker holds its
       memory read after a snoop answer without data. Every SnpResp with
       ``dirty`` set, late or not, holds them for the cycle after it
       arrives, before it is matched. This costs performance only
   * - A SnpResp in the very cycle of its snoop timeout, or SnpData that
       leaves the data input register only then
     - The SnpResp is taken, but its core is counted as silent, listed as
       before and the line poisoned. The SnpData is dropped as late, and a
       read gets poison for it. Both fail safe
   * - A WriteUnique that snoops writes memory only once its snoops have
       settled
     - It does not write in parallel with the snoops, so that a timeout
       with a silent core can still drop its data. The cost in throughput
       has not been measured
   * - A second fault of two or more bits on an epoch or root counter in
       the cycle of its repair
     - The word then holds three or more flipped bits, which SECDED need
       not detect, so the fault can go unreported. The repair still writes
       the value corrected before it
   * - A recovery clear that finds many sets with lost entries while a core
       is fenced, or in sets whose poison flag is set, can lose some of their
       reports
     - The clear reports one set per cycle on the pipeline's set error port,
       whose queue in the error unit holds four reports. Sets with lost
       entries in a row can fill it, and a report that finds it full is
       counted in ERR_OVERFLOW instead of recorded. The lock of every region
       does not pass through the queue and is never lost
   * - A lost entry in a set that holds any poisoned line locks every region
     - The set's poison flag cannot tell which way held the poisoned line, so
       an uncorrectable entry of another line of the set locks every region
       as well, as the specification gives. This costs availability only
   * - The bound on an initialization with silent cores allows 64 cycles from
       a timeout to its repair in stage D
     - The figure comes from the pipeline's priorities with at most eight
       victims in flight, not from a measurement
   * - Freedom from deadlock of the metadata MSHR reserves rests on
       reasoning, not on a proof
     - Every walk step keeps back fewer MSHRs than the step that took its
       entry, as the architecture document gives. A client line whose
       install takes over a dirty victim starts that victim's write-back on
       an entry taken earlier, which the argument does not cover. No test
       has shown a hang from it
   * - An uncorrectable epoch that the loss of its root counter saturates
       before the epoch is taken up
     - It is counted later as a correctable error instead of making its own
       record, because the saturated word decodes clean. Its region is
       locked and recorded through the root counter (found by reading the
       RTL, not seen in a test)
   * - The proofs of ``make formal`` are bounded or abstracted where they
       say so
     - The grant bound is proved by induction (depth 3) with one retry per
       port, and the full-size bound is checked only in simulation. The
       serializer's increment order per counter line is proved to depth 12,
       which reaches the page lock and a deferred overflow but not the
       release of parked and deferred increments (about 24 cycles). The
       tracker proof cuts the snoop engine, so the late-answer records have
       no proof. Data buffer slots are one per tracker and have no proof of
       their own
   * - ``MD_BASE`` is registered and read when MSHR links are decoded
     - It must not change while metadata is in use, as the interface
       specification requires
   * - The coherence subsystem wrapper's port list has no group comments
     - Its ports stand in one list without labels, so the ports of each
       unit are found by their names alone
   * - The testbench's APB master serves waiting tasks in no fixed order
     - A task that reads in a tight loop, such as the wait for the end of a
       region initialization, takes the bus again before a second task gets
       it, so a second poller in parallel can wait until the loop ends.
       Tests that poll two registers at once do it by turns in one task
   * - The cover points sample signals inside the RTL
     - ``dv/tb/tb_cover.sv`` reads the allocation, error reports, recovery
       state, sequencer state and supply by hierarchical name, so a rename
       in the RTL needs the same change there
   * - The hold constraint of the layout carries 20 ps of clock uncertainty
       against 60 ps for setup
     - Launch and capture of a hold check share one clock edge, so no
       jitter margin applies, and the layout times the real skew. With
       60 ps, ``make pnr PNR_TOP=nhn_err_unit`` ran out of hold buffers and
       still failed hold by 17 ps at BC
   * - ``reenc_random`` at the layout size does not reach its second page
       re-encryption on every seed
     - On seed 3404 (``+define+NHN_LAYOUT``, not in a list) the second
       overflowing write is a WriteBack that the final flush sends after the
       test counts the re-encryptions, so the test stops with a set-up
       message. Every data and counter check of that run passes
   * - The fault campaign's background lines can share the set of a filter
       fault at the layout size
     - The DMA agent's background lines fall in other sets at full size only.
       At the layout size (256 sets) seed 3633 with a shard weighted to
       dropped answers and filter faults (not in a list) has a background
       WriteUnique find the bad entry first, so the record names the DMA
       port and its key ID, which is correct, and the campaign counts a miss.
       ``make faults`` runs at full size
   * - The simulator compiles a macro that is not defined to nothing, with
       only a warning
     - A test module that uses a macro defined in another test module's file
       can leave out a step without failing, because ``run_tests.sh`` does
       not fail a test on that warning
   * - No test sweeps a forward at the snoop timeout for a CleanUnique, a
       victim or a purge back-invalidation
     - The core model sends CleanUnique only for a line that it holds in S,
       so it cannot cross another core's ReadUnique there. The data buffer's
       assertion that no SnpData beat is taken in its timeout cycle runs in
       every test, including the random and victim tests
   * - STATUS.IDLE does not count messages held in the ports
     - IDLE can read 1 while a request waits in a port's buffer for a slot of
       the retry queue, while Retry or CreditGrant messages are queued, while
       a Comp, CompData beat or snoop waits in a port's output register for a
       credit after its tracker has retired, or while agent answers sit in
       the input buffers, as the register's description gives (found by
       reading the RTL, not run). Firmware that waits for IDLE before a
       clean-and-invalidate can still meet such a request, which the command
       then holds. The next step is an idle output of each port, ANDed into
       STATUS.IDLE
   * - STATUS.IDLE is not tested during a recovery sequence or a metadata
       write-back that a cache eviction starts alone
     - The IDLE tests cover the other activities that the register's
       description names, each with the scrubber at interval 1
   * - The simulator restarts a run at a slower level under heavy machine
       load
     - Runs then print "starting anew" and take about ten times as long,
       so they can hit the 300 s limit of ``make test``. It was seen only
       with far more runs than cores
   * - The second sweep of ``err_same_cycle_reports`` moves each read to a
       new tracker by holding others busy
     - Core 1 loses the read's snoop in every step and may lose only one
       per tracker, or it is fenced. The specification leaves free which
       tracker a request gets, so core 2 holds one more tracker in each
       step, which moves the read to a new tracker while free trackers are
       given out in index order. With another order core 1 would answer a
       snoop, and the test would fail with a set-up message
