Design review
=============

The plan of Naturalist-HN was reviewed before design work by reviewers who
had only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. The plan was then fixed. A
second reading of the plan against the requirements added the cases in the
second table. Each row names the test or run that covers it. A row marked
planned has no such test yet, and the known-issues list carries it.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A write that overflows a minor counter locks its page while a read of
       another line of the page waits behind it in the counter serializer
       and holds that line's CAM entry. The re-encryption of that line waits
       on the CAM, so the three wait on each other. The overflowing line
       would also be re-encrypted and then written with the same counter
     - critical
     - A tracker takes its counter before any memory access. Re-encryption
       bypasses the line CAM under the page lock. Trackers holding a counter
       drain first. The overflowing line is skipped
     - ``reenc_unit_queued``, ``pipe_page_lock``; top-level ``reenc_row1``,
       ``mp_overflow``, ``cex_victim_page_lock``
   * - 2
     - With retried requests queued, every freed tracker becomes a grant.
       Victims then find no spare and granted requests stall, so the block
       deadlocks
     - critical
     - Freed trackers refill the internal reserve first, then the
       sequencer, then grants, then new requests. Victims use the reserve
     - supply unit tests ``supply_saturate``, ``supply_random``; top-level
       test ``retry_fairness``; ``make formal`` (the supply's pool and order
       proofs)
   * - 3
     - In recovery every request but WriteBack is retried, the retry queue
       never empties and flush WriteBacks are retried too
     - critical
     - WriteBack and Evict bypass the retry queue in recovery
     - ``rcv_*`` unit tests; top-level ``cex_recovery_evict_saturated``,
       ``recovery_flush_passes``, ``recovery_dirty_cores``
   * - 4
     - A WriteBack suspended by recovery either blocks FlushDone or is
       dropped after the filter clear
     - critical
     - WriteBack and Evict are never suspended and get WriteGo in flush
       mode. WriteData carries a valid flag
     - top-level ``cex_recovery_late_writedata``, ``recovery_writebacks``,
       ``recovery_flush_passes``
   * - 5
     - A late snoop response is dropped after the timeout while the filter
       already names the requester, so later readers see stale memory and a
       former owner keeps write permission
     - high
     - The timed-out tracker repairs the entry (silent cores kept,
       requester removed, poison set) before it retires
     - ``txn_snoop_timeout``; top-level ``snoop_timeout``
   * - 6
     - A region initialized 65,536 times wraps its epoch and repeats counter
       triples
     - high
     - The epoch saturates and further initialization is refused and
       recorded
     - ``region_init_refuse_seed4``; top-level ``mp_epoch_saturation``
       (epoch preset to 0xFFFE through a simulation-only task)
   * - 7
     - A data write that fails twice is only recorded, so later reads return
       stale data without poison
     - high
     - A read that matches a valid write-failure record returns poison
       without a memory access
     - ``mem_wfail_seed5``; top-level ``axi_wr_err_twice``
   * - 8
     - Under four-core streaming the sequencer holds at most eight
       trackers, so a page re-encryption takes about 1,400 cycles
     - high
     - The sequencer takes freed trackers ahead of grants until it holds 24
     - ``supply_*`` unit tests; top-level ``reenc_perf`` (which misses its
       70% target, see the known-issues list)
   * - 9
     - R reads and D writes collide on one bank a quarter of the time and
       Retry answered from A costs slots, so streaming misses 0.40 lines per
       cycle
     - high
     - A prefers a bank that differs from the operation in C. Retry is
       answered at the port
     - ``pipe_throughput``; top-level ``perf_stream``
   * - 10
     - Counting every register between D and the snoop output gives a
       15-cycle forward
     - medium
     - D writes the first snoop straight into the snoop output register.
       SnpData carries the dirty flag and final state
     - top-level ``perf_fwd`` (SnpResp before and after SnpData)
   * - 11
     - With SnpData ahead of SnpResp the state of a forwarded line is
       unknown, so dirty data can be granted as E and lost
     - high
     - SnpData carries the dirty flag and final state
     - ``txn_fwd_dirty``, ``txn_fwd_stall``; top-level ``perf_fwd``,
       ``readonce_fwd``
   * - 12
     - A CAM hit found in R names a tracker that retires before D, so the
       request joins a dead or reused wait list
     - high
     - The carried hit follows its line to the waiter that takes over, or
       is dropped and the request becomes active
     - ``pipe_retire_stages``, ``cex_evict_before_compack``,
       ``cex_woken_waiter_parks``; pipeline model (``make model``)
   * - 13
     - A handed-over waiter has no way recorded, so a miss victimizes its
       line and two trackers become active on it
     - high
     - The head waiter inherits the retiring tracker's set and way
     - ``pipe_handover_way``, ``cex_writeback_way_inherit``; pipeline model
       (``make model``)
   * - 14
     - A metadata line written back twice on two AXI IDs can land out of
       order and lock down a region with no attack
     - medium
     - A line with a write-back in flight is not changed or written again
       until BRESP
     - ``md_late_bresp_layout_nokid_seed1`` (write responses up to 600
       cycles late, reordered)
   * - 15
     - Clearing the filter through the pipeline takes 2,048 cycles, four
       times the stated time to first credit
     - low
     - The clear runs outside the pipeline and writes all four banks each
       cycle
     - ``sf_clear``; top-level ``smoke`` and ``reset_traffic`` (first credit
       516 cycles after release)
   * - 16
     - During a re-encryption, port requests to the locked page hold every
       port tracker and every reserve tracker is a victim on that page
     - critical
     - The sequencer may use the reserve, and a victim is never a line of
       the locked page
     - ``pipe_page_lock``; top-level ``reenc_row16``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A re-encrypted page holds lines written under different key IDs, and
       no metadata records which. The sequencer re-encrypts every line with
       the key ID of the overflowing write, so another tenant's line is
       silently corrupted
     - critical
     - Each page gets a key ID line (64 six-bit key IDs) that every data
       write updates and the leaf MAC covers. The sequencer uses each line's
       own key ID
     - key ID lines: ``md_kidmac_seed1``, top-level ``mp_keyid_line``; the
       sequencer: ``reenc_unit_basic``, top-level ``reenc_tenants``
   * - 18
     - A victim's back-invalidation times out. Its way already holds another
       line, so there is no entry to repair and no requester to poison, and
       a later reader gets stale memory without poison. Poison of an
       ordinary timeout is lost in the same way when its entry is evicted
     - high
     - Timed-out victims and evicted poisoned entries move to a small table
       of poisoned lines outside the filter, which D checks. The region is
       locked down when the table is full
     - ``cex_victim_timeout``, ``cex_victims_all_silent``,
       ``cex_snoop_beyond_timeout``, top-level ``err_victim_timeout_readback``
       and ``err_wfail_records_full``; marks through the recovery clear:
       ``cex_recovery_victim_timeout``, ``cex_recovery_drain_timeout``
   * - 19
     - A victim's dirty data of a region under initialization is written
       back after the purge finished, so old tenant data reaches the new
       region
     - high
     - Victim trackers drop dirty data of an initializing region. After the
       purge the sequencer waits again until no tracker, walk or metadata
       write-back of the region remains
     - ``region_init_sequence_seed1``, ``mpdata_init_discard_seed8``,
       ``pipe_purge``; top-level ``mp_init_victim_drop``,
       ``reenc_region_init``
   * - 20
     - WriteBacks served in a locked region fetch a stale leaf from DRAM and
       reuse a counter value
     - high
     - In a locked region WriteBack completes its handshake but its data,
       and dirty data from snoops and victims, is discarded. No counter is
       taken
     - ``mpdata_init_discard_seed8`` (the data path discards writes of an
       initializing or locked region without a counter); top-level
       ``mp_locked_region``, ``locked_discard``
   * - 21
     - During recovery a WriteBack joins the wait list behind a suspended
       waiter of its line, so FlushDone never comes
     - critical
     - In flush mode WriteBack and Evict pass suspended waiters and wait
       only for a tracker still draining on the line
     - ``txn_suspend``; top-level ``cex_recovery_flushdone_order``,
       ``recovery_flush_passes``
   * - 22
     - A caching read that ends in poison leaves the requester in the
       filter, so in an encrypted region the entry's owner key ID blocks the
       rightful tenant
     - high
     - The tracker of a caching read that ends in poison removes the
       requester from the entry before it retires
     - ``txn_poison_cleanup``, ``pipe_removal`` (poison from memory errors
       and from forwards without data); top-level ``mp_poison_cleanup``
       (poison from a data MAC failure)
