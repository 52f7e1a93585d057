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
     - free tracker pool, internal reserve, grant reservations, retry queue
   * - ``nhn_req_pipe``
     - stages A, R, E, C and D, set interlock, line CAM compare, decision
       table, ownership check, victim choice
   * - ``nhn_sf``, ``nhn_sf_victim``
     - snoop filter banks with SECDED, post-reset clear, scrubber, way
       selection
   * - ``nhn_txn``
     - 64 trackers, per-line wait lists, snoop engine, data buffer
   * - ``nhn_mem_port``
     - AXI4 master, ID pool, read steering, SLVERR and DECERR retry
   * - ``nhn_err_unit``
     - 16 error records, overflow, lockdown, interrupt, write-failure match
   * - ``nhn_regs``
     - APB4 slave and the register map

The metadata cache, tree walker, counter serializer, crypto interface,
recovery sequence and event counters are not built yet. Their outputs are
driven inactive at the top level, and the known-issues list names each.

Request pipeline
----------------

The pipeline takes one operation per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Pick one candidate in the order woken waiter, filter repair, port
       request (round robin), scrub. A port request takes the tracker offered
       by the supply. Hold a candidate whose set matches an operation in R,
       E, C or D, and prefer a port whose bank differs from the operation in C
   * - R
     - Snoop filter bank read. Line CAM compare against the active trackers
   * - E
     - SECDED correction of the 16 ways
   * - C
     - Tag compare, busy-way mask from the trackers' sets and ways, victim
       choice
   * - D
     - Decision, allocation to the trackers, filter write of the whole set,
       victim hand-off to a reserve tracker, first snoop into the core's snoop
       output register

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
   ``victim.trk`` on ``victim.addr`` in the same cycle. The victim tracker
   holds no way, because the requester reuses it at once.

Busy ways
   ``way_valid_o[t]``, ``trk_set_o[t]`` and ``trk_way_o[t]`` give the filter
   way held by tracker ``t``. C masks these ways out of victim choice.

Wake and repair
   A woken tracker re-enters at A with its stored request (``wake_*``). A
   tracker whose snoop timed out asks D to rewrite its entry (``repair_*``):
   D writes the way with the given presence, state and owner and the poison
   flag set, then pulses ``repair_done_o`` for that tracker, which then
   retires. A caching read from a core whose CompData ends poisoned for any
   other reason (a failed or refused memory read, or a forward from a
   poisoned entry without data) sends a removal instead, with ``remove`` set
   and ``core`` naming the requester. D clears that core's presence bit in the
   entry it finds by tag, frees the entry when no holder and no poison
   remain, and pulses ``repair_done_o`` the same way before the tracker
   retires.

Tracker supply
--------------

Freed trackers return to one pool. Counts, not lists, give them to their
uses in the order: internal reserve until it holds eight, the sequencer up to
24 while a page is re-encrypted, grants for the head of the retry queue, and
last new port requests. A new port request may take a tracker only while the
retry queue is empty and the pool holds more than the reserve, the
sequencer's share and the outstanding grants. A port whose request finds no
tracker answers Retry itself and its index joins the retry queue. When a
tracker is free for the head of the queue, it is promised to that port and
the port sends CreditGrant. The port's next request that carries the granted
flag takes the promised tracker.

Snoop filter
------------

Each bank is a single-port RAM whose word is one set of 16 coded entries.
An entry holds valid, unique, a four-bit presence vector, the owner key ID,
the poison flag and the tag, with SECDED over the entry. After reset the
clear writes all four banks each cycle, one set per bank, and takes
``SfSets / 4`` cycles. Ports return their first credits only after it ends.

Data buffer
-----------

The buffer holds one line slot per tracker, indexed by tracker number, in two
1R1W banks of 64 by 256 bits, one per beat. Memory read beats, write data and
snoop data are written by beat. CompData and AXI write data are read by beat.
