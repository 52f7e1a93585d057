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
   * - Metadata cache, tree walker, counter serializer, crypto interface
     - Not built. Every region behaves as plaintext. The crypto request
       output and the metadata requests of the memory port are tied
       inactive at the top level, and the ownership check sees every region
       as plaintext
   * - Region initialization, epochs, root counters
     - Not built. REGION_MODE registers store and read back only. The rules
       of the interface specification's memory protection section (design
       review 17, 19 and 20) are not yet implemented
   * - Recovery sequence for an uncorrectable filter entry
     - Not built. The error is recorded and the entry is treated as
       invalid, which can lose track of a cached line. The flush mode of the
       tracker supply only stops grants, and the rule of design review 21 is
       not implemented
   * - Page lock and the sequencer's tracker share
     - Not built. The supply's sequencer input is tied low, and its share is
       a flat 24 that does not yet shrink by the trackers the sequencer holds
   * - Event counters
     - Not built
   * - Table of poisoned lines outside the filter (design review 18)
     - Not built. A victim whose back-invalidation times out is recorded and
       its data dropped, and a later reader can get stale memory without
       poison. A poisoned entry chosen as a victim loses its poison flag
   * - Layout flow (``make pnr``)
     - Not built; the target says so and fails
   * - Rules forced by the protocol models
     - ``make model`` passes, but the interface specification does not yet
       carry the rules the models forced on snoop timeouts, poisoned lines,
       SnpOnce to a writeback buffer, SnpFlushAll and FlushDone, and
       WriteBack and Evict never answered Retry, and the RTL and testbench
       do not yet follow all of them. No model counterexample has become a
       directed test yet. The protocol model document lists both
   * - Snoop latency beyond SNP_TIMEOUT
     - A core that takes a snoop later than the timeout can lose a write
       without poison, so the register must exceed every agent's snoop
       latency
   * - Formal proofs (``make formal``) and the coverage gate
     - Not built. Coverage is reported by ``make coverage`` and not gated

Failing tests
-------------

None. Every test in the lists passes.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason and next step
   * - 450 MHz at the ASAP7 slow corner, full size (``make synth``)
     - +5 ps on the synthesis tool's layout estimate, which ``make synth``
       checks. On an ideal clock the design misses by 201 ps
     - No layout has been run, so the figure is an estimate. The ideal-clock
       groups that fail, and the RTL change planned for each, are listed
       below

.. list-table:: Paths that miss on an ideal clock (``make synth``)
   :header-rows: 1

   * - Path group
     - Slack
     - Planned RTL change
   * - APB inputs to the error unit's counters and records
     - -201 ps
     - Give the error unit registered clear pulses and keep a read that
       follows a clear consistent by stalling it one cycle
   * - Tracker state to the data buffer's beat steering
     - -163 ps
     - Classify each agent beat as it enters the held register and
       arbitrate it the next cycle
   * - Tracker state to CompData issue
     - -67 ps
     - Register the per-port due bits and give CompData reads fixed read
       slots
   * - Hand-over flops through stage D to the filter RAM write data
     - -66 ps
     - Encode the new entry in stage C, with the filter taking pre-encoded
       rows
   * - Tracker state to the slot merge register
     - -40 ps
     - As for the beat steering
   * - Stage C victim choice
     - -25 ps
     - Find the free and victim ways in stage E

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - A write-failure record becomes visible to the memory port about three
       cycles after its report
     - A read of the same line issued inside that window is not refused.
       The line's next tracker normally starts later than that, but nothing
       enforces it
   * - A write failure is only counted as overflow when all 16 records are
       valid
     - Later reads of that line are then not poisoned. The specification
       has no second store for write failures
   * - Correctable errors take error records
     - A scrubber that finds many can push serious errors into overflow.
       Locks still apply, because they are taken on arrival
   * - Tracker generations are four bits
     - A snoop response delayed across 16 reallocations of its tracker
       would be taken as current
   * - A snoop timeout between the two beats of a forwarded line
     - Beat 0 carries data and beat 1 goes out poisoned with state I
   * - The snoop timer starts at allocation
     - Time that a snoop waits in its queue for a credit counts against the
       timeout
   * - A WriteUnique with a Unique holder reads memory only after the holder
       answers without data
     - Correct, but slower than reading in parallel
   * - The AXI memory must be reset with the block
     - A response left over from before a reset would be taken for a new
       transaction on that ID (the assertions flag it)
   * - The memory port keeps a copy of each metadata write line
     - 8,192 flops that a read path into the metadata MSHRs would remove.
       The metadata paths are tested at unit level only, because they are
       tied off at the top
   * - The reset synchronizer's assertion fires when the clock runs before
       the first reset
     - The testbench asserts reset before the first clock edge
   * - Several extra error reports of one pipeline cycle are counted but not
       recorded
     - Stage D records one report per cycle. Extra corrected ways are added
       to CE_COUNT, other reports of that cycle are lost
