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
       run here (726,597 cells), so it is laid out unit by unit, every unit
       on the final constraints (``doc/layout.rst`` lists the results, and
       Missed targets the trackers, which fail). The top-level glue and the
       reset synchronizer have not been laid out, so the wire from the
       synchronizer to the units' reset inputs is timed only through the
       units' input delay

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
     - 7 minutes 56 seconds on two threads, with two runs side by side on
       one thread each, on a shared machine at a load average between 4
       and 7 (7 minutes 49 seconds in a second run). One run at a time on
       both threads, without lost filter entries, took 9 minutes 28 seconds
       on the same machine at a load average between 10 and 13 (10 minutes
       35 seconds in the previous release)
     - The run takes about 940 s of processor time, so two threads cannot
       bring it much under 7.8 minutes. Building the six checkers takes
       about 300 s of it (20 s to generate and 50 s to compile each message
       model checker at ``-O2``), and the single-thread liveness checks of
       ``coherence-three`` and ``coherence-recovery`` about 160 s. A third
       start state in the timeout and initialization checker for the
       recovery run would save one build, about 35 s of the run. Meeting
       the limit needs smaller configurations, which would leave out cases
       that the runs reach today, or more threads
   * - Layout of the trackers (``make pnr PNR_TOP=nhn_txn``) with no
       negative setup, hold, recovery or removal slack at WC and BC
     - On the final RTL and constraints, with ``HOLD_SLACK_MARGIN=15``:
       every net routed, no router violation, routed netlist proved equal,
       hold, recovery and removal met, setup -75.8 ps at WC (total
       -2,762 ps), 433,018 cells. Two runs on the RTL before the last data
       buffer change: setup -86.2 ps and hold -3.0 ps at WC with the default
       margin of 10 ps, and setup -76.3 ps and recovery -13.7 ps at WC with
       a margin of 20 ps. The previous release's two attempts, with the
       reset input untimed, gave setup -113.4 ps and, on an ideal port
       clock, -281.5 ps
     - Every failing setup path starts at an input port whose delay leaves
       40% of the cycle: ``alloc_i`` to the tracker table's request
       registers, ``adat_in_i`` through the held beat's tracker lookup to
       the data buffer's beat class register, and ``wake_ready_i`` to the
       wait lists' phase registers. In the whole block these inputs come
       from registers of other units, which the unit alone cannot see. With
       a hold margin of 20 ps the hold repair of the reset input's removal
       check put about 20 buffers on ``rst_ni`` and cost the recovery check
       its margin. The next steps are to register the agent beat at the
       unit's boundary before its lookup (one cycle more on a forward, 12
       against the 14 allowed) and to lay out the top level with its reset
       synchronizer, so that the unit's inputs and reset tree are timed from
       the registers that drive them
   * - The whole CI run (``.ci/run``, ``make ci``) in about half an hour
       on eight cores
     - 2,196 s (37 minutes) on an idle machine with eight cores, every step
       passed
     - The coverage step takes about 16 minutes (a 188 s build and 169
       top-level tests in the coverage build), the simulator's tests about
       10 and the mutants and proofs about 10. The top-level tests run once
       in each simulator, because the simulator counts no coverage. A
       two-core machine has not been measured and would take several times
       as long
   * - Reads of other pages keep at least 70% of their throughput during a
       page re-encryption (``reenc_perf``)
     - 69% at the end of this release (216 lines in 796 cycles, 0.271
       against 0.391 lines per cycle), with the re-encryption in 796
       cycles, and 69% with 790 cycles at the end of the previous one.
       Before that 69.7% (0.276 against 0.396 lines per cycle), with the
       re-encryption in 811 cycles against at most 900. After the memory port was made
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
     - -404.8 ps on an ideal clock (+11.1 ps on the synthesis tool's layout
       estimate), 749,274 cells and 135,899 registers, total negative slack
       -128,800 ps, on the final RTL. A run on the RTL before the last two
       mends (the data buffer's merge beat hold and the pipeline's idle
       term) gave -309.3 ps (total -23,336 ps), led by the data path's
       line buffer decrypt pick. The previous release ended at -229.5 ps,
       its best run -217.1 ps. Earlier releases: -320.2, -387.9, -384.3,
       -569, -762, -297, -435 and -664 ps
     - The whole block is synthesized flat in one run of about six
       minutes on eight cores. 621 of the 1,000 worst endpoints are one
       group, from the CompData output's lock register through the data
       buffer's pick of held beats to the tracker table's event registers
       (-404.8 ps, 33 cell levels with unbuffered nets of fan-out 68 to
       128). Every other group is at -99.1 ps or better: the metadata
       pipeline's stage 0 operation from its held requests (-99.1 ps), the
       root code words (-92.5 ps), the data path's re-encryption pick from
       the tracker table (-89.4 ps) and the request pipeline's victim way
       from the filter RAM (-80.5 ps). The order of the failing groups
       moves between runs by up to 170 ps for unchanged logic, because
       synthesis trades spare time for area against its layout estimate,
       which each run meets. The next step is to take the held beats' port
       fit from a register a cycle ahead, so that the output's lock no
       longer reaches the table's events in the same cycle
.. list-table:: Timing of the changed units on their own, ideal clock (synthesis)
   :header-rows: 1

   * - Unit and path
     - Slack
     - State
   * - Metadata cache (``nhn_md``, ``make pnr-synth PNR_TOP=nhn_md``), led by
       the issue choice from stage 0 through the replay pick to the park
       lists (+30.3 ps). The worst path from a port has +122.3 ps
       (``cry_ready_i``). The layout estimate has +25.3 ps, with 145,219
       cells against 141,693 before
     - +30.3 ps with no failing endpoint, from -103.0 ps with 48 (the data
       RAM through the correction and the access to the stage 4 line and to
       the forwarded line, -103.0 and -99.6 ps, stage 4's valid flag to the
       MSHR counters, -90.6 ps, and the stage 3 drop flags, -84.2 and
       -67.0 ps), and -227.1 ps with 104 before the change ahead of that
     - The wide counter increments moved from stage 3 to stage 4, which
       raises the registered line, and stage 3 takes a line forwarded from
       the access right behind from stage 4's registers. These removed the
       four named groups but gave -190.9 ps, led by the stage 2 stall through
       the enables of the stage 3 registers (268 loads on one buffer), and
       walk values to the MSHR counters at -82.7 ps. With stage 3 loaded on
       the stage 2 valid flag alone and the forwarding lines compared a stage
       early, the run gave -84.9 ps, led by the replay sets through the park
       arbiter (-84.9 ps) and the MSHR links of stage 3's line (-48.1 ps,
       +46.6 ps in the run before any change). With the replay sets compared
       a cycle early and the links decoded in stage 2 it gave +2.8 ps, and
       +30.3 ps once the early replay compare left out stage 4. No cycle of
       latency was added, and ``mp_perf_int_stream``, ``to_wb_int_throughput``,
       ``reenc_perf``, ``to_reenc_cold`` and ``perf_wu_stream_int`` print
       the same figures before and after (``make test``). The synthesis trades spare time for area against
       its layout estimate, so figures of unchanged logic moved by up to
       95 ps between these runs, and a margin this small can turn negative
       in another run or in ``make synth``, which has not been run on this
       state
   * - Region state block (``nhn_mp_state``), from the report pick's
       registered requests (``faulty_q``) through the pick to the epoch code
       words (``make pnr-synth PNR_TOP=nhn_mp_state``)
     - +155.7 ps between flops and +140.8 ps from ports, with no failing
       endpoint, 33,502 cells and 4,951 um2 against 4,588 before. In the
       last ``make synth`` the epoch code words, the worst group of the run
       before (-217.1 ps, from the registered epoch lock writes through the
       report pick), are not among the 1,000 worst endpoints, and the root
       code words have -108.1 ps (-116.2 ps before)
     - Each region encodes its epoch repair word from its corrected copy,
       and the report pick's requests are registered, which takes the
       shared epoch select, the shared encoder and the write records off the
       pick. Every root encodes its current and incremented value, and the
       root increment adds its carries in eight-bit groups. No cycle of
       latency was added. The index of a root increment still selects the
       flags of the incremented root in the same cycle, because an
       increment of a faulty root takes the word up at once. The next step
       for the roots is a pick that builds its one-hot grant directly,
       without encoding and decoding the index
   * - Data path (``nhn_mp_data``), from the ``region_init_i`` input through
       the read's region lookup, its plaintext pass and the memory read take
       to the memory read pick's pointer
       (``make pnr-synth PNR_TOP=nhn_mp_data``)
     - -269.4 ps on the ideal clock before any repair, each input arriving
       666 ps into the cycle, and +3.5 ps on the layout estimate, with
       120,565 cells and 19,941 registers. Every one of the 1,000 worst
       endpoints starts at a port, the 1,000th at +103.6 ps. The memory
       beat's slot through the beat's owner, the delivery start and the
       result bank port to the crypto mask has -176.0 ps, and the memory
       port's done input to the wait masks -67.6 ps (-190.1 ps before)
     - Each entry matches the memory port's done events against its own
       slot, ends its memory step from its own flags and that cycle's
       answers, and has its next state selected by its phase. A MAC take
       reaches the table a cycle late while the entry leaves the want mask
       at once, which keeps ``mac_req_ready_o`` off the steps without a
       queue. No cycle was added, and ``reenc_perf``, ``mp_perf_int_stream``,
       ``to_wb_int_throughput`` and ``perf_wu_stream_int`` print the same
       figures before and after (``make test``). A trial that registered the
       done events cost six lines of ``reenc_perf`` (209 against 215) and
       was not kept. The layout passes (see ``doc/layout.rst``)
   * - Tracker supply (``nhn_trk_supply``), from ``free_q`` to
       ``seq_idx_o`` (``make pnr-synth PNR_TOP=nhn_trk_supply``)
     - +118.5 ps (+1.2 ps on the layout estimate), from -33.8 ps on the same
       run of the earlier RTL (``seq_active_i`` to the retry FIFO count)
     - Both limits are compared from flops and the sequencer's state only
       selects. The path from stage A's take to the port limits
       (-125.6 ps in the earlier ``make synth``) is not among the 1,000
       worst endpoints of the last ``make synth``
   * - Request pipeline (``nhn_req_pipe``), from input ports: ``handover_valid_i``
       to the table of poisoned lines, then ``fenced_i`` to stage D's
       decision register
     - +8.1 ps (-21.4 ps before the fence changes), 26,125 cells against
       25,482
     - Met on the unit's own boundary, where each input arrives 666 ps into
       the period. At the top level ``fenced_i`` comes straight from a
       register. Run before the victim and port takes were registered
   * - Counter serializer (``nhn_ctr_ser``), from the ``ctr_req`` input to
       the hot-page entries (``make pnr-synth PNR_TOP=nhn_ctr_ser``).
       Register to register, +245.5 ps in the
       sequencer and +250.5 ps in the serializer itself (metadata answer
       register to the data path answer register), read from a timing
       report of the same netlist restricted to register-to-register paths
     - +89.7 ps, 40,457 cells and 9,369 registers (+17.5 ps, 40,825 cells
       and 9,070 registers before, from the lock state through the deferred
       queue and the tag tables to the metadata queue)
     - The deferred and park heads, the tag table writes, the answer's table
       fields, the hot-page update, the deferred scan and the raised major
       are taken from registers. The serializer endpoints that the last
       ``make synth`` named have these register-to-register slacks in the
       unit alone: operation kinds +1,370 ps, metadata queue +310 ps,
       hot-page valid flags +363 ps and counts +499 ps. The full-size run
       has not been repeated since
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
   * - Trackers (``nhn_txn``, ``make pnr-synth PNR_TOP=nhn_txn``), led by
       the wait lists' phase registers from the ``wake_ready_i`` input
       (-138.4 ps), then the snoop outputs from ``alloc_i`` (-132.4 ps), the
       kept late answers of the snoop engine from ``alloc_i`` (-119.5 ps at
       ``kept_mark_q``, -111.7 ps at ``kept_addr_q`` and ``kept_gen_q``) and
       the held agent beats from the ``mrd_beat_i`` input (-74.3 ps)
     - -138.4 ps (+4.9 ps on the layout estimate), total -24,718 ps, with
       263,499 cells. 586 endpoints fail, each from an input port. Before
       the last change -218.0 ps, total -95,717 ps, led by ``alloc_i`` to
       the kept late answers and ``hdat_out_ready_i`` to the held beats'
       lookups (-172.9 ps) and to the locked line of the output
       (-161.5 ps). Before the registered CompData output -137.8 ps, led by the snoop fill
       through the queued snoops to the flush order flags
     - The CompData outputs come from a register per port, at one cycle
       more on every CompData beat (``perf_fwd`` 11 cycles against 10), and
       a forward that its port does not take waits in a staging register.
       The data buffer's read grant, which comes behind the arbitration
       with the memory port's write data, sets only the valid bits of the
       output's read, lock and taken-line registers, so no path runs from
       the buffer read inputs or ``hdat_out_ready_i`` to the locked line or
       to the held beats' lookups. The queued snoops of a start are kept
       per tracker, and the snoop picks hold while a flush waits. Outputs
       that still have combinational paths from inputs: the snoop outputs
       (the stage D bypass of the forward budget), ``adat_in_ready_o`` and
       ``mrd_beat_ready_o`` from the memory beat, ``buf_rd_ready_o``,
       ``err_o`` and the mark signals. The read grant still reaches the
       trackers' record of issued beats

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
       variation of a saturated stream's Retry count, which made
       ``to_lost_snoops_per_tracker`` fail once in the coverage build before
       its streams were lengthened. It passes in the simulator and in the coverage build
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
   * - The reset synchronizer's assertion fires when the clock runs before
       the first reset
     - The testbench asserts reset before the first clock edge
   * - The fault campaign injects a data write that fails twice in the
       plaintext region only
     - The reference model does not follow the counter that such a write
       takes in an encrypted region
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
     - It no longer writes in parallel with the snoops, so that a timeout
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
   * - ``reenc_random`` at the layout size does not reach its second page
       re-encryption on every seed
     - On seed 3404 (``+define+NHN_LAYOUT``, not in a list) the second
       overflowing write is a WriteBack that the final flush sends after the
       test counts the re-encryptions, so the test stops with a set-up
       message. Every data and counter check of that run passes. The same
       seed fails the same way on the RTL before the last mends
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
       can leave out a step without failing. One probe of the edge tests did
       so while it was written (its SnpData was never sent) and was changed
       before it was committed. ``run_tests.sh`` does not fail a test on
       that warning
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
       the input buffers (found by reading the RTL, not run). A request offered
       to the pipeline counts. The mend is an idle output of each port, ANDed
       into STATUS.IDLE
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
