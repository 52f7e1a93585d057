Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line and a reason each. Work can land with these open. A release has no
entry in the first two tables that concerns data corruption or a hang.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Metadata cache, tree walker, counter serializer, crypto interface
     - Not built. Every region behaves as plaintext. The crypto request
       output and the metadata requests of the memory port are tied
       inactive at the top level
   * - Region initialization and epochs
     - Not built. REGION_MODE registers store and read back only
   * - Recovery sequence for an uncorrectable filter entry
     - Not built. The error is recorded and the entry is treated as
       invalid, which can lose track of a cached line
   * - Root counters and event counters
     - Not built
   * - Page lock and the sequencer's tracker share
     - Not built. The supply's sequencer input is tied low
   * - Layout flow (``make pnr``)
     - Not built
   * - Formal proofs (``make formal``) and the coverage gate
     - Not built
   * - Table of poisoned lines outside the filter (design review 18)
     - Not built. A victim whose back-invalidation times out is recorded
       and its data dropped, and a later reader can get stale memory
   * - Filter clean-up after a poisoned caching read (design review 22)
     - Not built. The requester stays listed in the entry, which costs
       extra snoops in plaintext regions

Failing tests
-------------

None listed yet.

Missed targets
--------------

None listed yet.
