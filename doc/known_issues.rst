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
   * - Whole-block synthesis at the layout size and the gate-level smoke
       test (``make synth-layout``, ``make gate``)
     - Not run to the end. The synthesis ran over 75 minutes on a shared
       machine without finishing, and an earlier run was ended by the
       machine running out of memory. ``make gate`` was checked only with
       the RTL in the netlist's place (``smoke`` passed, the control
       outputs were known in every cycle after reset), which proves the
       testbench wiring and not the netlist
   * - Layout of every unit (``make pnr PNR_TOP=<unit>``)
     - The whole block at the layout size is too large to lay out in one
       run here (the metadata cache alone has 131,547 cells), so it is laid
       out unit by unit. ``nhn_sf`` and ``nhn_err_unit`` pass, and ``nhn_md``
       misses setup (see Missed targets). The trackers
       (``nhn_txn``), the request pipeline, the memory protection units
       other than the metadata cache, the memory port, the registers and
       the top-level glue have not been laid out. ``doc/layout.rst`` lists
       the results
   * - Coverage gate and a formal proof of the counter serializer
     - Coverage is reported by ``make coverage`` and not gated, and the
       figure in the README is from before page re-encryption and the
       recovery sequence were built (not rerun). No formal proof covers the
       counter serializer. ``make formal`` runs outside CI; its tracker
       proofs and the supply proofs were rerun after this release's changes
       and pass. The grant bound is proved only over nine
       cycles after reset, so the bound itself is never reached in the proof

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
   * - Mutant 30 (``nhn_trk_table.sv``, CompData of a timed-out tracker),
       waived
     - No test kills it. It only changes the CompData fields of a tracker
       that owes no CompData, which no output reads then (read in the RTL,
       not proved; the equivalence proof ran over 20 minutes without an
       answer)
   * - Mutant 51 (data path, reset value of the read lock), waived
     - Only a tracker read presented in the first cycle after reset could
       see it, and the trackers share the reset, so they cannot present one
       then. The equivalence proof that would settle it fails on the
       changed reset value

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason and next step
   * - A campaign of at least 2,000 injected faults is detected, logged
       and recovered as specified in at least 99.5% of cases
       (``make faults``)
     - 40 of 40 faults in shards 0 and 6, each run alone with
       ``make test`` (``TEST_LISTS``), 2,000 not run
     - The full campaign did not run to its end, see the fault campaign in
       the verification document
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
     - 69.7% (0.276 against 0.396 lines per cycle), with the re-encryption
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
   * - 450 MHz at the ASAP7 slow corner, full size (``make synth``)
     - +4.5 ps on the synthesis tool's layout estimate, -569 ps on an ideal
       clock, with every unit of the block in (the run before the last RTL
       changes of the trackers, pipeline and filter gave +1.7 ps and
       -762 ps; earlier releases -297 ps, -435 ps and -664 ps)
     - No layout has been run, so the estimate is not a sign-off figure.
       The paths below miss on an ideal clock in the last run, with the RTL
       change planned for each. The serializer, data path and metadata
       changes made after that run were timed only as units (serializer met
       with +28 ps, data path -126 ps, metadata subsystem -148 ps on an
       ideal clock)

.. list-table:: Paths that miss on an ideal clock (``make synth``)
   :header-rows: 1

   * - Path group
     - Slack
     - Planned RTL change
   * - Data path operation table to the tracker supply's free count
     - -569 ps
     - Register the sequencer's tracker releases and takes before the
       supply counts them. The data path's part now starts from flops: its
       line operation answers leave from a register and its take of a line
       operation reads the free entries from flops
   * - Metadata MSHR line and state to the MSHR next state, its crypto
       request, the park list heads, the install and operation arbiters,
       the client queues and the pin table
     - -365 to -74 ps
     - Keep the MSHR match and free results in flops, one cycle ahead of
       their use
   * - Metadata MSHR line and pin table to stages 0 and 3 of the metadata
       pipeline, stage 4 to the region busy outputs
     - -234 to -154 ps
     - Register the stage inputs that come from the MSHR and the pin table,
       and the region busy outputs
   * - Region epoch code to the epoch and root counter codes and the pick
       mask of the region state block
     - -219 to -124 ps
     - Correct the epoch code in one cycle and encode the new value in the
       next
   * - Data path operation table to the serializer's metadata queue and
       kinds, the sequencer's marks, the error unit's key ID locks, the
       memory port's write queue and the data path's own arbiters and line
       buffer
     - -168 to -1 ps
     - The RTL now issues from registered picks, starts every pick from
       wait masks registered from the table's next state and sends the
       sequencer's answers and the error reports from registers. Not yet
       timed again
   * - Tracker supply sequencer count to the grant total
     - -159 ps
     - Keep the sequencer's share as a registered count beside the grants
   * - Serializer page lock and sequencer major counter to the key ID
       failure flags, the metadata queue and the hot-page table
     - -81 to -12 ps
     - Register the lock state that those decisions read
   * - Tracker state through the data buffer's beat steering to the
       tracker events, the owed SnpData count, the buffer RAM write port,
       the ports' data credit return, the CompData output lock and data
       register and the held beat tracker
     - -336 to -52 ps
     - Classify each agent beat as it enters the held register (tracker
       view, open snoop beats, generation and requester port looked up in
       the entry cycle and registered with the beat), so that forward,
       slot write and accept decisions start from flops
   * - Hand-over register of the wait lists to the tracker state and the
       snoop deadlines
     - -96 to -30 ps
     - Apply a hand-over to the tracker table from a registered one-hot
       mask
   * - Data path operation table to the tracker state (memory done events)
     - -51 ps
     - The RTL now sends every done event from a register, in the old
       port shape (a slot index that the trackers compare). Not yet timed
       again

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
   * - A page re-encryption with its leaf counter line and key ID line not
       cached takes longer than 900 cycles
     - 1,158 cycles were seen after a metadata clean-and-invalidate
       (``reenc_mac_fail``, printed, not checked). The specification's
       figure is for a page whose counters are cached
   * - Page-waiting trackers wake on any unlock
     - The trackers do not compare pages, so a lock on a second page before
       every waiter of the first has woken holds the rest until it clears
   * - A flush-mode WriteBack leaves a line's poison mark
     - The mark survives the recovery clear, so a line poisoned before the
       sequence still reads as poisoned after its data was written back.
       This fails safe (poison, never stale data)
   * - The error unit's ``unique`` and ``account`` proofs did not finish
     - With seven report sources (the pipeline now has two) both hit the
       900 s limit of ``make formal`` on a heavily loaded machine, so they
       count as failed. Its ``reach`` cover passes, and the simulation runs
       of the same properties (``formal_err_random``, ``formal_err_saturate``)
       pass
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
   * - A snoop answer that never arrives keeps its tracker out of the free
       pool until reset
     - A tracker whose snoop timed out returns only when every late answer
       has arrived, so that its four-bit generation never meets an old
       answer. Each answer lost for good costs one tracker, which shows as
       fewer grants and more Retry answers under load
   * - Snoop latency beyond SNP_TIMEOUT
     - A core that takes a snoop later than the timeout can lose a write
       without poison, so the register must exceed every agent's snoop
       latency
   * - An initialization does not end while a core leaves the
       back-invalidations of a line of the region unanswered
     - The purge takes the line from the table of poisoned lines again after
       each snoop timeout, so the initialization waits one SNP_TIMEOUT per
       attempt for as long as the core stays silent
   * - The purge visits a set again for every transaction on a line of the
       region in that set
     - Requests of an initializing region that keep arriving on one set can
       hold its purge there, although they never enter a line in the filter
       or the table
   * - Several extra error reports of one pipeline cycle are counted but not
       recorded
     - Stage D records one report per cycle, an uncorrectable filter entry
       ahead of the operation's own error, so an ownership or protocol error
       in the same cycle as an uncorrectable entry is lost (not seen in a
       test). The error unit itself records, merges or counts every report
       of one cycle from different sources
   * - A WriteUnique with a Unique holder reads memory only after the holder
       answers without data
     - Correct, but slower than reading in parallel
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
