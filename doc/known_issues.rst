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
   * - Page re-encryption on minor counter overflow, page lock, the
       sequencer's tracker share (design review 1, 8, 16 and the sequencer
       part of 17)
     - Not built. A write that finds its minor counter at 127 is refused and
       recorded as a memory write failure of the line, so no counter value
       is used twice and later reads of the line return poison while the
       record is valid. The supply's sequencer input is tied low, and its
       share is a flat 24. The crypto interface's sequencer client is tied
       off
   * - Recovery sequence for an uncorrectable filter entry (design review
       3, 4, 21)
     - Not built. The error is recorded and the entry is treated as
       invalid, which can lose track of a cached line. The flush mode of the
       tracker supply only stops grants, and the filter's clear request is
       tied low
   * - Event counters of the metadata subsystem, page re-encryption and
       recovery
     - The counters of metadata hits, misses, write-backs and walks,
       re-encryptions and recoveries read 0
   * - Layout flow (``make pnr``)
     - Not built; the target says so and fails
   * - Coverage gate and the counter order proof
     - Coverage is reported by ``make coverage`` and not gated. No formal
       proof covers the counter serializer yet. ``make formal`` passes its
       eight proofs in about 11 minutes and runs outside CI. The grant bound
       is proved only over nine cycles after reset, so the bound itself is
       never reached in the proof

Failing tests
-------------

Each stands in its ``tests.list`` as ``known-fail``, so ``make test`` runs it
and counts it apart.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``cex_recovery_victim_timeout``, ``cex_recovery_cleanunique``,
       ``cex_recovery_drain_timeout``, ``cex_recovery_late_writedata``,
       ``cex_recovery_flushdone_order``
     - The recovery sequence is not built
   * - ``cex_recovery_evict_saturated``
     - The recovery sequence is not built
   * - ``cex_victim_page_lock``
     - The page lock and page re-encryption are not built, so the write that
       finds its minor counter at 127 is refused
   * - Mutant 30 (``nhn_trk_table.sv``, CompData of a timed-out tracker),
       waived
     - Since the snoop timeout changes no test kills it. It only changes the
       CompData fields of a tracker that owes no CompData, which no output
       reads then (read in the RTL, not proved; the equivalence proof ran
       over 20 minutes without an answer)
   * - Mutant 34 (``nhn_md_pkg.sv``, parent line of a tree node), waived
     - Not equivalent. It moves the parent of the first node of tree levels 2
       to 6 out of the layout, which only a walk from page 0 of region 0
       reaches, and no metadata test touches that page yet

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason and next step
   * - 450 MHz at the ASAP7 slow corner, full size (``make synth``)
     - +1.6 ps on the synthesis tool's layout estimate, -297 ps on an ideal
       clock, with every unit of the block in (earlier runs with memory
       protection: -151 ps and -664 ps, then -167 ps and -435 ps)
     - No layout has been run, so the estimate is not a sign-off figure. The
       paths below miss on an ideal clock, with the RTL change planned for
       each

.. list-table:: Paths that miss on an ideal clock (``make synth``)
   :header-rows: 1

   * - Path group
     - Slack
     - Planned RTL change
   * - Metadata MSHR line and state to the root counter and epoch registers
       of the region state block, to the MSHR next state and to the park
       lists
     - -297 ps
     - Register the root increment and the region outputs in the metadata
       subsystem, and keep the MSHR free count in a register
   * - Metadata MSHR line to stage 0 of the metadata pipeline
     - -215 ps
     - As above
   * - Metadata response register to the counter serializer's response
       register
     - -189 ps
     - Decode the counter from a registered response in the serializer
   * - Memory port read queue to the snoop engine (the worst path on the
       layout estimate)
     - met on the estimate
     - None needed yet; watch after layout
   * - Metadata data RAM row select through SECDED correction and the
       field select
     - within the groups above
     - The field select now only extracts. Applying the access in a stage of
       its own is still open, because a first attempt changed which ways
       report correctable tag errors
   * - Tracker state to the data buffer's beat steering, CompData issue and
       slot merge, stage D to the filter write data, stage C victim choice
       (from the synthesis before memory protection landed)
     - -163 to -25 ps
     - As planned before: classify agent beats as they enter the held
       register, register the per-port due bits, encode the new entry in
       stage C, find free and victim ways in stage E

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - A write refused at minor counter 127 still records its key ID in the
       key ID line
     - The key ID update goes ahead of the increment, so that the key ID
       line is checked before its leaf's version rises. The line then names
       a key ID whose data was never written, which matters once page
       re-encryption uses the key ID line
   * - Read-modify-writes on one metadata line wait for the previous one to
       leave the metadata pipeline
     - Reads that hit let the next access follow every other cycle, but the
       forwarding of read-modify-write results that the architecture
       describes is not built
   * - A cold tree walk reads one missing level after another
     - The walk issues a DRAM read only once the parent counter is known, so
       that a zero parent gives a zero child without a read
   * - The victim order of the metadata cache lacks the tier "dirty leaf or
       node whose parent is cached"
     - Lines fetched for walks take an invalid or clean way, and otherwise a
       clean line is dropped or a dirty one is written back at once
   * - Operations on a metadata line whose write-back is in flight wait for
       its BRESP
     - The plan lets them read the line from its MSHR
   * - Invalidating a region's metadata does not look at MSHRs and keeps
       level-7 nodes
     - The initialization waits until no walk or write-back of the region is
       in flight, so no MSHR holds one of its lines then
   * - Clean-and-invalidate holds every client operation while it runs
     - Firmware uses it when the block is quiet
   * - The data path stages a write's plaintext in one line register
     - Encrypted writes are taken about one per five cycles. Write
       throughput has not been measured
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
   * - A core that never returns a snoop credit is not timed out
     - The timer starts when the core takes the snoop, so the transaction
       waits for the credit
   * - Snoop latency beyond SNP_TIMEOUT
     - A core that takes a snoop later than the timeout can lose a write
       without poison, so the register must exceed every agent's snoop
       latency
   * - Lines of a purged region that the table of poisoned lines still
       lists are dropped without a back-invalidation
     - A core can keep such a line after its region's initialization
   * - A timed-out victim's entry that reaches the table of poisoned lines
       after the purge has passed its set is not cleared
     - The line then stays poisoned in its new region until it is written
   * - Correctable errors take error records
     - A scrubber that finds many can push serious errors into overflow.
       Locks still apply, because they are taken on arrival
   * - Several extra error reports of one pipeline cycle are counted but not
       recorded
     - Stage D records one report per cycle. The error unit itself records,
       merges or counts every report of one cycle from different sources
   * - A WriteUnique with a Unique holder reads memory only after the holder
       answers without data
     - Correct, but slower than reading in parallel
   * - The AXI memory must be reset with the block
     - A response left over from before a reset would be taken for a new
       transaction on that ID (the assertions flag it)
   * - The reset synchronizer's assertion fires when the clock runs before
       the first reset
     - The testbench asserts reset before the first clock edge
