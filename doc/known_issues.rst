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
       run here (the metadata cache alone has 131,547 cells), so it is laid
       out unit by unit. ``nhn_sf`` and ``nhn_err_unit`` pass, and ``nhn_md``
       misses setup (see Missed targets). The trackers
       (``nhn_txn``), the request pipeline, the memory protection units
       other than the metadata cache, the memory port, the registers and
       the top-level glue have not been laid out. ``doc/layout.rst`` lists
       the results
   * - Coverage in CI (``make coverage``)
     - The target gates at 90% of lines, 90% of branches and every cover
       point bin, over one default-configuration build and every top-level
       list, but no complete run has been made, so neither gate has been
       decided and no exclusion has been judged, and the target is not part
       of ``make ci``. One partial run over 42 of the 127 top-level tests, on
       the design before this release's timeout and fence changes, gave
       94.6% of lines, 91.1% of branches and 65 of 101 bins.
       ``doc/coverage.rst`` gives the time and memory measured and what was
       left out

Failing tests
-------------

Each stands in its ``tests.list`` as ``known-fail``, so ``make test`` runs it
and counts it apart.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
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
   * - ``make model`` runs in under five minutes in all
     - 10 minutes 35 seconds on two threads, 206 s of them building the six
       checkers at ``-O2``, on a shared machine at a load average above 40
     - The searches alone take 429 s, and 172 s of that is the liveness
       check of ``coherence-three`` and ``coherence-recovery``, which runs
       on one thread. The timeout and initialization runs already share one
       checker. Meeting the limit needs smaller configurations, which would
       leave out cases that the runs reach today, or more threads
   * - Layout of the metadata cache (``make pnr PNR_TOP=nhn_md``) with no
       negative setup or hold slack at WC and BC
     - One attempt: every net routed, no router violation, hold met at both
       corners (+22.9 ps WC, +12.3 ps BC), setup -60.8 ps at WC on one
       endpoint, the unit's ``idle_o`` output from the MSHR line registers
       (+694.4 ps at BC). 200,537 cells after layout, 131,547 after
       synthesis
     - The MSHR state and line paths also miss by about 140 ps on an ideal
       clock inside the unit, so they are fixed in the RTL. At the unit's
       boundary ``idle_o`` has only the 666 ps output budget of a port.
       Clock tree synthesis added 32,995 hold buffers on paths from input
       ports, because the tree's insertion delay (180 to 450 ps) stands
       against the 40 ps minimum input delay on an ideal port clock. The
       next step is to time the ports against a virtual clock whose source
       latency is the tree's insertion delay
   * - Reads of other pages keep at least 70% of their throughput during a
       page re-encryption (``reenc_perf``)
     - 69% at the end of this release, with the re-encryption in 790
       cycles. Before it 69.7% (0.276 against 0.396 lines per cycle), with the re-encryption
       in 811 cycles against at most 900. After the memory port was made
       shorter (three cycles on a read and five on a write instead of four
       and seven) and the data path's memory step ends in the cycle of its
       last answer, 69.1% (0.275 against 0.398) and 782 cycles. A trial that
       gave the trackers' reads, MAC requests and decrypts priority over the
       line operations in the data path gave 69.2% (0.272 against 0.393) and
       804 cycles and was not kept. With the data path's registered picks
       the test passed once at 70.0% (218 lines in 792 cycles, 0.275 against
       0.393) and 791 cycles, and after the next changes of the other units
       it missed by less than 0.1% with the same 218 lines in 792 cycles
     - The share did not follow the shorter memory port, most likely
       because a shorter port speeds the stream without a re-encryption as
       much as the stream during one. The next step lies in the number of
       trackers that the ports keep while the sequencer holds its share
   * - Encrypted WriteBack throughput in an integrity region, four cores,
       at least the 0.30 lines per cycle that integrity reads must reach
       (``to_wb_int_throughput``)
     - 0.158 lines per cycle (0.162 to 0.164 in the rounds after the first),
       up from exactly one line per ten cycles (0.100) before the change
       below, and 0.478 for the same traffic in plaintext. The data path
       alone takes 0.319 with the real serializer
       (``mpdata_ser_throughput_seed39``)
     - One round was followed with probes from the trackers' writes through
       the data path, the serializer and the metadata cache to the memory
       port. Every write takes a key ID update, a minor counter increment
       and a data MAC word from the serializer, which reach the metadata
       cache through one client queue. The increment waited at the head of
       that queue until its key ID update was answered (about nine cycles
       through the metadata pipeline) and held every request behind it, so
       the serializer took one increment per ten cycles. Such an increment
       is now set aside while the requests behind it go on. The limit is now
       the metadata pipeline itself: in a round it took a serializer request
       in 47% of the cycles and refused issue in another 29% while stage 4
       wrote its single-port tag or data array (read from the issue
       condition, the split between the two was not measured), and a write
       needs three such requests. The next step is a data array that can be
       read and written in one cycle (two banks, or a 1R1W array)
   * - 450 MHz at the ASAP7 slow corner, full size (``make synth``)
     - -320.2 ps on an ideal clock (+2.7 ps on the synthesis tool's layout
       estimate), 719,666 cells and 130,821 registers, at the end of this
       release. -387.9 ps (674,878 cells) at its start, when 950 of the
       1,000 worst endpoints were the snoop engine's late-answer state.
       Earlier releases: -384.3, -569, -762, -297, -435 and -664 ps
     - The whole block is synthesized flat in one run of about five to
       seven minutes and 4.4 GiB on eight cores, since synthesis runs on
       every core. The worst endpoints of the last run lie in memory
       protection, at the round-robin picks and counters fed by wide
       request vectors: the data path's write done pick (-320.2 ps, from
       the operation table's wants), its line buffer delivery pick
       (-307.5 ps), the counter serializer's operation kinds (-281.7 ps),
       the data path's error and MAC picks (-280.1 and -278.5 ps), the
       re-encryption pick (-268.4 ps), the serializer's metadata queue and
       hot-line counters (-256.4 and -248.5 ps). A run of the state before
       the last tracker change gave -346.8 ps with the region state block's
       report pick first, so the order of the failing groups moves between
       runs. Total negative slack is -484,582 ps. The next step is to
       register the request vectors in front of these picks

.. list-table:: Timing of the changed units on their own, ideal clock (synthesis)
   :header-rows: 1

   * - Unit and path
     - Slack
     - State
   * - Metadata cache (``nhn_md``), led by the ``md_base_i`` input, then
       MSHR state to the root increment (-102 ps), data RAM to the stage 4
       value (-87 ps), MSHR state to the set busy and leaf MAC held flags
       (about -119 ps in an earlier run)
     - -209.3 ps (-90.2 ps before this release's changes)
     - The MSHR match and free results, the spare counts, the stage inputs
       from the MSHRs and pins and the link decode were moved into flops one
       cycle ahead, and the unit got worse as a whole. Next: take the
       operation issued last cycle from the stage 0 register instead of the
       issue arbiter, and split the SECDED correction into its own stage,
       which was not done. The set-aside serializer increments (a
       four-entry choice in front of the client issue) and the stage 2 flag
       for accesses behind a lost tag were added later and have not been
       timed
   * - Region state block (``nhn_mp_state``), from input ports
     - -60.9 ps (-33.5 ps before; +9.7 ps with fast inputs)
     - Corrected epochs and root counters are registered and new values
       encoded from the copies. The flags of owed reports (one more gate in
       front of the round-robin pick) were added later and have not been
       timed
   * - Data path (``nhn_mp_data``)
     - -286 ps, before the last change that takes the held request out of
       its registered pick
     - Registered picks, wait masks and done registers are in. Not timed
       again after the last change
   * - Tracker supply (``nhn_trk_supply``), from the ``seq_active_i`` input
     - -12 ps (+3 ps on the layout estimate)
     - Sequencer releases registered and the port limits kept in flops
   * - Request pipeline (``nhn_req_pipe``), from input ports: ``handover_valid_i``
       to the table of poisoned lines, then ``fenced_i`` to stage D's
       decision register
     - +8.1 ps (-21.4 ps before the fence changes), 26,125 cells against
       25,482
     - Met on the unit's own boundary, where each input arrives 666 ps into
       the period. At the top level ``fenced_i`` comes straight from a
       register. Run before the victim and port takes were registered
   * - Counter serializer (``nhn_ctr_ser``)
     - +102 ps
     - Lock state and key ID failure flags taken off the issue path
   * - Memory port (``nhn_mem_port``)
     - +259 ps
     - Met
   * - Snoop engine (``nhn_snoop_eng`` with ``nhn_snoop_late``), from the
       allocated tracker's index at the stage D input through the choice of
       its next generation to the generation bits of the snoop outputs. In
       the unit alone this input-to-output path has only the 40% of the
       cycle that the input and output delays leave
       (``make pnr-synth PNR_TOP=nhn_snoop_eng``)
     - -33.1 ps (-433.9 ps before, from the agent response input to the
       kept lines of abandoned snoops)
     - Answers are registered before the late-answer match, and the fence
       request is registered. The records' worst endpoint is +117 ps (the
       fence request, from the ``fenced_i`` input) and the worst path
       between flops in the unit is +175 ps. The generation choice is
       unchanged and has not been timed in the whole block
   * - Trackers (``nhn_txn``): data buffer beat steering and wait list
       hand-over
     - not measured
     - Each agent beat's tracker lookup is registered with the beat, and a
       hand-over is applied from a registered one-hot mask. No synthesis of
       the trackers finished

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - The routed metadata cache has no equivalence result
     - Its proof (200,537 cells) was still running after eight minutes
       when this release's results were written, and counts as not passed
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
   * - A data MAC write that fails after the data write succeeded reports
       the write as failed
     - The line in DRAM then holds the new data under a MAC that does not
       match, so its next read is poisoned
   * - Requests to an initializing region take trackers to return poison
     - A steady flood of them keeps the region busy and can delay its
       initialization
   * - A snoop timeout between the two beats of a forwarded line
     - Beat 0 carries data and beat 1 goes out poisoned with state I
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
   * - The AXI memory must be reset with the block
     - A response left over from before a reset would be taken for a new
       transaction on that ID (the assertions flag it)
   * - The reset synchronizer's assertion fires when the clock runs before
       the first reset
     - The testbench asserts reset before the first clock edge
   * - The fault campaign injects a data write that fails twice in the
       plaintext region only
     - The reference model does not follow the counter that such a write
       takes in an encrypted region
   * - The fault campaign does not withhold snoop credits
     - A snoop still waiting for its credit at the timeout is not injected,
       only responses that never arrive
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
   * - An answer in the very cycle of its snoop timeout
     - It is taken, but its core is counted as silent, listed as before and
       the line poisoned. This fails safe
   * - A WriteUnique that snoops writes memory only once its snoops have
       settled
     - It no longer writes in parallel with the snoops, so that a timeout
       with a silent core can still drop its data. The cost in throughput
       has not been measured
   * - A second fault of two or more bits on an epoch or root counter in
       the cycle of its repair
     - The word then holds three or more flipped bits, which SECDED need
       not detect, so the fault can go unreported. The repair still writes
       the value corrected before it
   * - An uncorrectable filter entry whose Unique holder is fenced
     - The clear at the end of a recovery sequence removes an entry that
       reads uncorrectable without a mark, because its line is not known. If
       its holder was fenced for a missed FlushDone while it held the line
       dirty, a later read of the line gets memory's older data without
       poison. This needs an uncorrectable entry and a fenced holder of that
       same entry. The protocol model finds it (M25) when the clear may read
       an entry as uncorrectable (``LostEntries``, a run by hand), and the
       runs of ``make model`` leave that loss out. No test has been written
   * - A poison mark that must enter a full table of poisoned lines outside a
       repair
     - The specification names only repairs (region locked, listed cores
       fenced). A mark that needs a table line when an Evict, WriteBack,
       WriteUnique or poisoned read removes a poisoned entry, when a late
       dirty SnpResp arrives, or when a fenced Unique holder is dropped, has
       no stated outcome. The protocol model locks the line's region, as the
       specification said before (found while writing the model)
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
   * - ``MD_BASE`` is read when MSHR links are decoded
     - It must not change while metadata is in use, as the interface
       specification requires
   * - The coherence subsystem wrapper's port list has no group comments
     - It was written from the top level's declarations when the top level
       was split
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
       60 ps the error unit ran out of hold buffers and still failed by
       17 ps at BC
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
