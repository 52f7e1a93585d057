Naturalist-HN interface specification
=====================================

Naturalist-HN is the home node of a cluster of four cores, a DMA agent and a
debug port. Every agent connects to it through one coherent port with four
credited channels. The home node keeps an inclusive snoop filter of the
cores' caches, orders all requests to a line, snoops the cores, forwards
data between them and reads and writes DRAM through one AXI4 master.
Software configures it through an APB4 slave. This document gives what you
see at the ports and registers, and the outcome of every request.

All types named here are defined in the package ``nhn_pkg``.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``
     - in
     - the one clock of the block, 450 MHz target
   * - ``rst_ni``
     - in
     - asynchronous active-low reset, released inside through a two-flop
       synchronizer

While ``rst_ni`` is low and for two cycles after it rises, every valid and
credit output is low, ``pready_o`` is low, and the AXI ready outputs
(``m_axi_bready_o``, ``m_axi_rready_o``) are low. After release the block
clears the snoop filter, which takes ``SfSets / 4`` cycles (512 at full size,
64 in the layout configuration). Only then does each port return its initial
credits, one credit per channel per cycle. ``STATUS.INIT_DONE`` reads 1 from
the cycle after the clear ends, and the four credits of each channel arrive
in the four cycles after that. A request can therefore never be sent before
the clear has finished, because no agent holds a credit before then. An
agent must not return its own initial credits before the two synchronizer
cycles have passed, because the block ignores credits while it is in reset.

Reset clears every tracker, queue, credit counter, error record and lock,
and returns every register to its reset value. The home node assumes that
every agent's cache is empty after reset, so agents must be reset with it.
Snoop filter contents are invalid after the clear.

Coherent ports
--------------

Ports 0 to 3 are the cores and can cache lines. Port 4 is the DMA agent and
port 5 the debug port. Both are I/O coherent and never cache, so they have
no snoop channel. Each channel is a vector indexed by port at the top level.

.. list-table::
   :header-rows: 1

   * - Channel
     - Direction
     - Ports
     - Message type
     - Buffer at the receiver
   * - request (``req_valid_i``, ``req_i``, ``req_credit_o``)
     - agent to home
     - 0 to 5
     - ``req_msg_t``
     - 4 messages
   * - agent response (``arsp_valid_i``, ``arsp_i``, ``arsp_credit_o``)
     - agent to home
     - 0 to 5
     - ``arsp_msg_t``
     - 4 messages
   * - agent data (``adat_valid_i``, ``adat_i``, ``adat_credit_o``)
     - agent to home
     - 0 to 5
     - ``adat_msg_t``
     - 4 beats
   * - snoop (``snp_valid_o``, ``snp_o``, ``snp_credit_i``)
     - home to core
     - 0 to 3
     - ``snp_msg_t``
     - set by the agent
   * - home response (``hrsp_valid_o``, ``hrsp_o``, ``hrsp_credit_i``)
     - home to agent
     - 0 to 5
     - ``hrsp_msg_t``
     - set by the agent
   * - home data (``hdat_valid_o``, ``hdat_o``, ``hdat_credit_i``)
     - home to agent
     - 0 to 5
     - ``hdat_msg_t``
     - set by the agent

Messages on one channel arrive in the order in which they were sent.
Nothing orders two channels, so a message can overtake one that was sent
earlier on another channel.

Credits
~~~~~~~

A sender keeps a counter of free buffer slots at the receiver. It may
assert valid for one cycle to send one message (or one data beat) only while
the counter is not zero, and it decrements the counter. The receiver pulses
its credit output for one cycle for each slot it frees, at most one per
cycle. Counters start at zero in reset. The home node returns its initial
credits (4 per channel) after the post-reset clear as described above. An
agent returns its initial credits for the three home-to-agent channels at
any time after reset, at most one per cycle per channel. The home node
counts at most 15 credits per channel, so an agent must not offer more than
15. A message sent without a credit is lost and the behaviour of the block
is then undefined.

Message fields
~~~~~~~~~~~~~~

.. list-table:: ``req_msg_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - ``req_op_e``: ReadShared, ReadUnique, CleanUnique, ReadOnce,
       WriteUnique, WriteBack, Evict (7 is reserved and answered as a
       protocol error)
   * - ``addr``
     - 30
     - line address (physical byte address bits 35 to 6)
   * - ``keyid``
     - 6
     - key ID of the requester
   * - ``txn_id``
     - 8
     - the agent's transaction ID, returned in Comp, WriteGo, Retry and
       CompData
   * - ``granted``
     - 1
     - the request uses a credit granted by CreditGrant
   * - ``mask``
     - 64
     - byte mask of a WriteUnique, bit ``i`` for byte ``i`` of the line.
       Ignored for other requests

.. list-table:: ``snp_msg_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - ``snp_op_e``: SnpShared, SnpUnique, SnpOnce, SnpInvalidate,
       SnpCleanInvalid, SnpFlushAll
   * - ``addr``
     - 30
     - line address (ignored for SnpFlushAll)
   * - ``trk``
     - 6
     - tracker index, returned in SnpResp and SnpData
   * - ``gen``
     - 4
     - tracker generation, returned in SnpResp and SnpData

.. list-table:: ``hrsp_msg_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 2
     - ``hrsp_op_e``: Comp, WriteGo, Retry, CreditGrant
   * - ``txn_id``
     - 8
     - the request's transaction ID (zero for CreditGrant)
   * - ``trk``
     - 6
     - tracker index, returned by the agent in CompAck and WriteData
   * - ``state``
     - 2
     - ``cache_state_e`` granted by a Comp (I, S, E or M)
   * - ``err``
     - 1
     - the request failed (error Comp). The agent caches nothing

.. list-table:: ``arsp_msg_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 2
     - ``arsp_op_e``: SnpResp, CompAck, FlushDone
   * - ``trk``, ``gen``
     - 6, 4
     - tracker index and generation from the snoop (SnpResp) or from the
       Comp or CompData (CompAck, generation ignored)
   * - ``state``
     - 2
     - SnpResp: the snooped core's final state of the line
   * - ``fwd``
     - 1
     - SnpResp: the core sent SnpData for this snoop
   * - ``dirty``
     - 1
     - SnpResp: the data sent was dirty

.. list-table:: ``hdat_msg_t`` (one beat)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``txn_id``
     - 8
     - the request's transaction ID
   * - ``trk``
     - 6
     - tracker index, returned in CompAck
   * - ``state``
     - 2
     - state granted with the data
   * - ``poison``
     - 1
     - the line is poisoned: data is zero and must not be cached or used
   * - ``beat``
     - 1
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - ``data``
     - 256
     - the beat

.. list-table:: ``adat_msg_t`` (one beat)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 1
     - ``adat_op_e``: WriteData (after WriteGo) or SnpData (after a snoop)
   * - ``trk``, ``gen``
     - 6, 4
     - from the WriteGo (generation ignored) or the snoop
   * - ``valid``
     - 1
     - WriteData: the data is still valid. A core whose writeback-buffer
       entry was taken by a snoop sends WriteData with ``valid`` low
   * - ``state``
     - 2
     - SnpData: the responder's final state
   * - ``dirty``
     - 1
     - SnpData: the line was dirty in the responder
   * - ``beat``, ``data``
     - 1, 256
     - as for home data

Beats
~~~~~

A line moves as two beats, beat 0 first. On each data channel the two beats
of one line are sent one after the other with no beat of another line
between them, although cycles without a beat may separate them.

Requests and their outcomes
---------------------------

An agent may have any number of requests outstanding but at most one per
line, and a core issues no request for a line while its WriteBack or Evict
of that line is outstanding. Requests to different lines complete in any
order. The outcome depends on the snoop filter entry of the line, read when
the request is ordered. An entry is either absent, Shared (one or more cores
in S, listed in its presence vector) or Unique (exactly one core in E or M;
E to M is silent). The entry also holds the owner key ID and a poison flag.

Message sequences
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request
     - Home sends
     - Agent then sends
   * - ReadShared, ReadUnique
     - CompData (two beats)
     - CompAck (cores)
   * - CleanUnique
     - Comp with state E, or CompData when the requester no longer holds the
       line
     - CompAck
   * - ReadOnce
     - CompData with state I
     - nothing
   * - WriteUnique
     - WriteGo, then Comp after the memory write completed
     - WriteData (two beats) after WriteGo
   * - WriteBack
     - WriteGo, or Comp with state I when the line was lost to a snoop
     - WriteData after WriteGo
   * - Evict
     - Comp with state I
     - nothing
   * - any request answered Retry
     - Retry, later CreditGrant
     - the same request again with ``granted`` set
   * - a request a port may not send
     - Comp with ``err`` set (CompData is never sent)
     - nothing

A core sends CompAck for every Comp or CompData that answers its
ReadShared, ReadUnique or CleanUnique, including poisoned and error answers.
Ports 4 and 5 never send CompAck. Until the CompAck arrives the line stays
ordered behind the request, so no snoop for it can reach the core before its
data. A core whose CleanUnique is answered with ``err`` drops its copy of the
line, and the home node no longer lists it.

Outcome by filter state
~~~~~~~~~~~~~~~~~~~~~~~

``R`` is the requesting core. "Memory" means the line is read from DRAM.
Where a snoop forwards data, the owner sends SnpData to the home node and the
home node passes it to the requester as CompData.

.. list-table::
   :header-rows: 1

   * - Request
     - Entry absent
     - Shared
     - Unique in core O (O not R)
   * - ReadShared
     - memory, grant E, entry Unique {R}
     - memory, grant S, R added. If the entry lists only R: memory, grant
       E, entry Unique {R}
     - SnpShared to O with forward, grant S, entry Shared {O, R}. Dirty
       data is also written to memory
   * - ReadUnique
     - memory, grant E, entry Unique {R}
     - SnpInvalidate to every sharer but R, memory, grant E, entry
       Unique {R}
     - SnpUnique to O with forward, grant M if the data was dirty,
       otherwise E, entry Unique {R}
   * - CleanUnique, R present and the line not poisoned
     - not possible
     - SnpInvalidate to every sharer but R, Comp with E, entry Unique {R}
     - not possible
   * - CleanUnique, R absent or the line poisoned
     - served as ReadUnique
     - served as ReadUnique
     - served as ReadUnique
   * - ReadOnce
     - memory, CompData with I, no filter change
     - memory, CompData with I, no filter change
     - SnpOnce to O with forward, O keeps its state, CompData with I, no
       filter change
   * - WriteUnique
     - memory write, Comp
     - SnpInvalidate to every sharer, memory write, Comp, entry removed
     - SnpCleanInvalid to O, memory write, Comp, entry removed
   * - WriteBack, R is the Unique holder
     - not applicable
     - not applicable
     - WriteGo, memory write of valid WriteData, entry removed
   * - WriteBack, R is not the Unique holder
     - Comp with I
     - Comp with I, R's presence bit cleared
     - Comp with I, R's presence bit cleared
   * - Evict
     - Comp with I
     - Comp with I, R's presence bit cleared (entry removed when empty)
     - Comp with I, R's presence bit cleared when R is the holder

Further rules:

- A WriteUnique merges the bytes of its mask over the current line, which is
  the dirty data from a SnpCleanInvalid if the holder had it dirty, otherwise
  the memory line. A full mask needs no memory read. The Comp is sent only
  after the AXI write response, so a later read of the line returns the new
  data.
- A WriteBack's WriteData with ``valid`` low is dropped and nothing is
  written.
- A WriteBack of a line in the Unique holder's cache that is clean (state E)
  is not expected. Cores evict clean lines with Evict.
- When a forwarding snoop's owner answers without data (its own WriteBack or
  Evict crossed the snoop), the home node reads memory and grants the same
  state it would for the entry-absent case of a ReadShared (S, since the
  entry already lists the requester as sharer) or E for ReadUnique.
- A snooped core that answers I without data leaves a stale presence bit,
  which its crossing WriteBack or Evict clears. It costs at most one extra
  snoop.
- Only cores (ports 0 to 3) may send ReadShared, ReadUnique, CleanUnique,
  WriteBack and Evict. The same requests from port 4 or 5, and the reserved
  opcode from any port, get Comp with ``err`` set and a protocol record.
- A request from a core that the filter already lists as the Unique holder
  (ReadShared, ReadUnique) is served from memory like a miss, and the entry
  stays Unique {R}.
- A CleanUnique for a poisoned line is served as ReadUnique whatever the
  presence vector says, because a snoop timeout repair can list a core that
  has lost its copy. It therefore gets poisoned CompData.
- A WriteUnique with a partial mask to a poisoned line merges its bytes over
  memory data that is not valid. It completes with Comp without ``err``, and
  the line stays poisoned.

Snoops and snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

A core answers every snoop with exactly one SnpResp, and in addition with
SnpData where the table says so. SnpData and SnpResp of one snoop may arrive
in either order.

.. list-table::
   :header-rows: 1

   * - Snoop
     - Core holding the line
     - Final state
   * - SnpShared
     - SnpData (``dirty`` as held) and SnpResp with ``fwd``
     - S
   * - SnpUnique
     - SnpData (``dirty`` as held) and SnpResp with ``fwd``
     - I
   * - SnpOnce
     - SnpData (``dirty`` as held) and SnpResp with ``fwd``
     - unchanged
   * - SnpInvalidate
     - SnpResp only
     - I
   * - SnpCleanInvalid
     - SnpData only if the line is dirty, and SnpResp
     - I
   * - SnpFlushAll
     - an ordinary WriteBack of every dirty line and an Evict of every clean
       line, then FlushDone
     - I for every line

A core that does not hold the line answers SnpResp with state I and ``fwd``
low. The home node acts on the ``fwd`` and ``dirty`` flags, and the final
state in SnpResp and SnpData is carried for checking only. SnpInvalidate
goes only to cores listed as sharers, so it never finds a line in M or in a
writeback buffer.

A line in a core's writeback buffer (WriteBack sent, neither WriteGo nor
Comp received yet) counts as held dirty:

- SnpOnce forwards it and leaves it in the buffer, so the WriteData that
  follows the WriteGo is sent with ``valid`` high.
- SnpShared, SnpUnique and SnpCleanInvalid forward it as dirty data and take
  it out of the buffer. If a WriteGo later arrives for that WriteBack, the
  core answers it with WriteData flagged invalid.

On SnpFlushAll a core invalidates every line it holds. It sends a WriteBack
for each dirty line and an Evict for each clean one, except that a clean
line for which it has its own request outstanding (a CleanUnique) is dropped
without an Evict, and that request then finds the core absent. SnpFlushAll
gets no SnpResp. The core sends FlushDone only when every WriteBack it has
sent has got either its Comp or its WriteGo followed by the WriteData, and
every Evict it has sent has got its Comp. The home node sends SnpFlushAll
only in the recovery sequence.

Forwarding
~~~~~~~~~~

The owner's SnpData beats are passed to the requester as CompData beats
without waiting for the SnpResp. The granted state is carried in the first
beat. A forwarded ReadShared grants S, a forwarded ReadUnique grants M when
the SnpData was dirty and E otherwise, and a forwarded ReadOnce grants I.
When dirty data is forwarded to a requester that ends in S, the home node
also writes it to memory before the tracker retires.

The forward latency is the cycles from the request's arrival at ``req_i``
to the snoop's appearance on ``snp_o``, plus the cycles from the first
SnpData beat on ``adat_i`` to the last CompData beat on ``hdat_o``, with all
credits available. It is at most 14 cycles.

Retry and CreditGrant
~~~~~~~~~~~~~~~~~~~~~

The home node has 64 trackers. Eight are kept in reserve for internal work
(victim back-invalidations). When a ReadShared, ReadUnique, CleanUnique,
ReadOnce or WriteUnique arrives without ``granted`` and no tracker can be
given to new requests, or while earlier retried requests are still waiting
for their grant, the port answers Retry with the request's ``txn_id`` and
drops it. Retry is sent on the home response channel and the
request channel's credit is returned as usual. The home node then queues the
port, and when a tracker becomes free for the head of the queue it reserves
it for that port and sends CreditGrant. The agent must then send one
retried request again with ``granted`` set, and that request is never
retried. Grants are given in the order of the Retries across all six ports,
so a retried request waits for at most the retries queued before it. An
agent may hold at most 16 retried requests that it has not yet sent again. A
request with ``granted`` set that finds no grant reserved for its port is
treated as a request without it.

WriteBack and Evict are never answered Retry, so that a core can always give
up its lines. When no tracker is free for one, it waits at the head of its
port's request buffer, and the requests behind it on that port wait with it.
It takes a tracker as soon as one is free beyond the reserve and the
trackers already promised to grants, ahead of the next grant and whatever
the retry queue holds.

Order where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~

- Two requests to one line are served one after the other in the order they
  are ordered by the request pipeline. A request that finds the line busy
  waits in that line's FIFO wait list and is served when every earlier
  request to the line has retired. Each request sees the filter state left
  by the one before it.
- Requests to one line from different ports that arrive in the same cycle
  are ordered by the round-robin arbiter. The order is free and a test must
  accept either.
- Requests to different lines of one set, page or region are not ordered
  against each other. A request can be delayed by a busy set (every way held
  by a transaction), which it waits out.
- A caching request that finds its set busy is not yet ordered. It returns
  to the pipeline when any transaction retires, so a later request to its
  line can be ordered ahead of it. A request that was already waiting on its
  line keeps its place in that case, and the requests behind it stay behind
  it.
- A CompAck, WriteData or snoop response is always accepted and never waits
  on another request.
- A WriteBack or Evict that crosses a snoop to the same core and line is
  ordered after the snooping request (it waits in the wait list), so it
  finds the state the snoop left: the WriteBack then gets Comp with I
  instead of WriteGo.

Evictions from the snoop filter
-------------------------------

A caching request that misses in a full set takes a victim way whose line
has no transaction in flight. The victim's holders receive SnpCleanInvalid
and any dirty data is written to memory. The request does not wait for
this. If every way of the set is held by a transaction in flight, or no
reserve tracker is free for the victim, the request waits until any
transaction retires and then tries again.

A caching request that waited behind a WriteBack, Evict or WriteUnique that
removed its line's entry reuses the way that entry held, so it takes no
victim even in a full set.

Poison and errors
-----------------

Poison on a read is CompData with ``poison`` set, zero data and state I. The
requester must not cache the line. When the request was a caching read from
a core, the home node removes the requester from the line's filter entry
after its CompAck arrives and before the next request to the line is
served, so a poisoned read never leaves the requester listed, nor its key ID
as the line's owner. Error records are described in the register map.

.. list-table::
   :header-rows: 1

   * - Event
     - What the requester sees
     - Record class
   * - correctable snoop filter error (pipeline or scrub)
     - nothing, the entry is corrected and written back
     - correctable (1), and CE_COUNT rises
   * - uncorrectable snoop filter entry
     - the recovery sequence below
     - filter uncorrectable (2)
   * - request a port may not send
     - Comp with ``err``
     - protocol (10)
   * - snoop response later than SNP_TIMEOUT cycles
     - as described under snoop timeouts below
     - snoop timeout (9)
   * - AXI SLVERR or DECERR on a read, twice
     - poisoned CompData
     - memory read (7)
   * - AXI SLVERR or DECERR on a write, twice
     - nothing for a WriteBack; the WriteUnique's Comp has ``err`` set
     - memory write (8)
   * - read of a line whose write failed twice (valid record)
     - poisoned CompData without a memory access
     - merged into the write record
   * - read that would take data from memory for a poisoned entry
     - poisoned CompData
     - none
   * - request with a locked key ID (except WriteBack and Evict)
     - poisoned CompData, or Comp with ``err``
     - none

A single AXI error response is retried once from the same address and
data. A record merges an error with the same class and line address into
one record and counts it. Two readers of one bad line therefore get two
poisons and one record with a count of 2. With all 16 records valid, a new
error only raises ERR_OVERFLOW.

Snoop timeouts
~~~~~~~~~~~~~~

The timeout is there for responses lost on the way back, not for slow
agents. Each agent must answer every snoop within SNP_TIMEOUT cycles, so the
register must exceed the worst snoop latency of every agent. A core that
answers a snoop after its timeout can lose a write without poison. The timer
of a transaction starts when its tracker is allocated, so the time a snoop
waits for a snoop credit counts against it.

A snooped core has answered once its SnpResp or its SnpData has arrived.
When the timer expires, the outcome depends on what is missing:

.. list-table::
   :header-rows: 1

   * - Missing at the timeout
     - Outcome
   * - nothing announced is missing (every snooped core has answered, and
       every SnpResp with ``fwd`` has its SnpData)
     - a snoop timeout record only. The requester keeps what it got and the
       entry is not repaired or poisoned
   * - a core has not answered, or a SnpResp with ``fwd`` arrived without
       its SnpData
     - a record, a repair of the entry and poison for the line. A read
       that has not yet got its data gets poisoned CompData. A CleanUnique
       gets Comp with ``err``. A WriteUnique drops its WriteData, writes
       nothing and gets Comp with ``err``

The repair lists every core that has not answered as it was listed before
the snoop and every other core as the decision wrote it, and it removes the
requester. The entry is Unique only if exactly one core is left and that
core was Unique before the snoop or in the decision's write. The poison flag
is set, and the tracker retires only after the repair is written. A response
that arrives after its tracker retired carries an old generation and is
dropped.

Poisoned lines
~~~~~~~~~~~~~~

A line poisoned by a snoop timeout stays poisoned until a WriteBack with
valid data or a full-mask WriteUnique writes it. Until then every request
that would take the line's data from memory gets poison. The mark survives
every removal of the line's filter entry: an Evict or WriteBack that empties
it, a WriteUnique, a victim eviction, a repair that leaves no core and the
clear of the recovery sequence.

While a poisoned line has no filter entry, its mark is kept in a table of
poisoned lines outside the filter. The line of a victim whose
back-invalidation times out also enters the table, with the cores that did
not answer listed as before the snoop. The decision reads a table entry as
the line's filter entry, a table entry is never chosen as a victim, and a
repair never takes a victim. A line leaves the table when no core is listed
in it and its poison is cleared. When the table is full, the region of a
line that cannot enter it is locked down. The table of poisoned lines is not
built in this release.

The correctable record's address is the line address of the corrected
entry. Key ID and port are those of the operation that read it (zero for
the scrubber).

Recovery from an uncorrectable filter entry
-------------------------------------------

An uncorrectable snoop filter entry, found by a request or by the scrubber,
starts the recovery sequence. It empties every core's cache and rebuilds the
filter empty, and agents see it as follows:

1. The failing request and every request behind it in the pipeline are
   suspended, except WriteBack and Evict. So is a request with ``granted``
   set that arrives during the sequence, which takes its reserved tracker.
   Suspended requests are served after the sequence and are never retried.
2. Every other new request, except WriteBack and Evict, is answered Retry.
   No CreditGrant is sent until the end.
3. Transactions already active complete as usual.
4. WriteBack and Evict are served in flush mode without consulting the
   filter. A WriteBack always gets WriteGo and its WriteData is written if
   it is flagged valid. An Evict gets Comp. They pass the suspended
   requests of their line, also when they were already waiting behind them
   before the sequence began, and wait only for a transaction still active
   on the line.
5. When the active transactions have completed, every core gets SnpFlushAll
   and answers with its WriteBacks, its Evicts and then FlushDone.
6. After every FlushDone has arrived and every flush-mode WriteBack and
   Evict has completed, the filter is cleared (as after reset), the
   suspended requests are served in their order and grants resume. A region
   initialization that was interrupted restarts its purge.

The recovery sequence is not built in this release.

AXI4 memory port
----------------

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - address, data, ID
     - 40, 256 and 5 bits
   * - bursts
     - every transfer is one line: INCR, ``awlen``/``arlen`` 1, size 5
       (32 bytes), ``wstrb`` all ones
   * - outstanding
     - at most one transaction per ID in each direction, up to 32 reads and
       32 writes
   * - read responses
     - accepted in any order and with beats interleaved across IDs
   * - write order
     - a write's line stays ordered until its BRESP, so no later read of
       that line is issued before it
   * - errors
     - SLVERR or DECERR is retried once, then reported as above

Data lines sit at AXI addresses equal to their physical address, below
64 GiB. Metadata will start at MD_BASE (reset 64 GiB) and is not accessed in
this release.

Crypto engine port
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cry_req_valid_o``, ``cry_req_o``
     - out
     - ``cry_req_t``: operation, key ID, address, counter (88 bits), line
       data. One request per cycle at most
   * - ``cry_rsp_valid_i``, ``cry_rsp_i``
     - in
     - ``cry_rsp_t``: line data and 64-bit MAC, in request order, 16 cycles
       after the request. The block never stalls it

The engine port is idle in this release (``cry_req_valid_o`` is low).

Rules for memory protection
---------------------------

Memory protection is not built in this release. The rules below bind its
design and its tests.

- Each 4 KiB page has a key ID line in metadata that holds the key ID of
  each of its 64 data lines (six bits each). Every data write updates it,
  and the page's leaf MAC covers it. A page re-encryption decrypts and
  encrypts each line with that line's own key ID.
- A victim tracker drops the dirty data of a line whose region is being
  initialized. After the purge of a region, the initialization waits again
  until no tracker, walk or metadata write-back of the region is in flight,
  and only then invalidates its metadata and raises its epoch.
- In a locked region, a WriteBack completes with the normal handshake but
  its data is discarded, and so is dirty data from snoops and victims of the
  region. No counter is taken and no data is written until the region is
  initialized again.

APB4 slave and interrupt
------------------------

The register map is in the register header (``include/nhn_regs.h``) and
in the table below. ``irq_o`` is a level that stays high while any valid
error record has a class whose IRQ_ENABLE bit is set.

PREADY is low while the block is in reset. Afterwards every access completes
in its access phase with no wait states. PSLVERR is set for an address that
is not listed. Writes to read-only fields are ignored without error, and
reserved bits read 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4E484E01
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] IDLE (no operation in flight), [2] IRQ
   * - 0x00C
     - CTRL
     - RW
     - 0x1
     - [0] SCRUB_EN
   * - 0x010
     - SNP_TIMEOUT
     - RW
     - 0x1000
     - [15:0] cycles a snoop may wait for its response, 0 disables the
       timeout
   * - 0x014
     - SCRUB_INTERVAL
     - RW
     - 0x400
     - [23:0] cycles between two scrubbed sets, 0 stops the scrubber
   * - 0x018
     - MD_BASE_LO
     - RW
     - 0
     - [31:6] metadata base address bits 31 to 6
   * - 0x01C
     - MD_BASE_HI
     - RW
     - 0x10
     - [7:0] metadata base address bits 39 to 32
   * - 0x020
     - TREE_KEYID
     - RW
     - 0
     - [5:0] key ID of metadata MACs
   * - 0x028
     - ERR_OVERFLOW
     - RW
     - 0
     - [15:0] errors lost because every record was valid, saturating. Any
       write clears it
   * - 0x02C
     - CE_COUNT
     - RW
     - 0
     - [15:0] correctable errors, saturating. Any write clears it
   * - 0x030
     - IRQ_ENABLE
     - RW
     - 0
     - [15:0] one bit per error class
   * - 0x034
     - IRQ_STATUS
     - RO
     - 0
     - [15:0] bit ``c`` is set while a valid record of class ``c`` exists
   * - 0x040, 0x044
     - KEYID_LOCK_LO, KEYID_LOCK_HI
     - RW1C
     - 0
     - key IDs 31 to 0 and 63 to 32 locked down. Writing 1 unlocks
   * - 0x048, 0x04C
     - REGION_LOCK_LO, REGION_LOCK_HI
     - RO
     - 0
     - regions 31 to 0 and 63 to 32 locked down
   * - 0x050, 0x054
     - KEYID_POLICY_LO, KEYID_POLICY_HI
     - RW
     - 0
     - a data MAC error locks down the key ID
   * - 0x100 + 4w (w = 0 to 3)
     - REGION_MODE_w
     - RW
     - 0
     - two bits per region, region 16w + i at bits [2i+1:2i]: 0 plaintext,
       1 encrypt-only, 2 integrity. A write of 3 keeps the old value
   * - 0x400 + 16n (n = 0 to 15)
     - ERR_INFO_n
     - RW1C
     - 0
     - [0] VALID (writing 1 clears the record), [7:4] CLASS, [10:8] PORT,
       [21:16] KEYID
   * - 0x404 + 16n
     - ERR_ADDR_LO_n
     - RO
     - 0
     - [31:6] physical address bits 31 to 6 of the line
   * - 0x408 + 16n
     - ERR_ADDR_HI_n
     - RO
     - 0
     - [3:0] physical address bits 35 to 32
   * - 0x40C + 16n
     - ERR_COUNT_n
     - RO
     - 0
     - [15:0] errors merged into the record, saturating

Error classes are 1 correctable, 2 filter uncorrectable, 3 metadata
uncorrectable, 4 data MAC, 5 tree MAC, 6 ownership, 7 memory read, 8 memory
write, 9 snoop timeout and 10 protocol.

Region modes are stored and read back in this release. A region always
behaves as plaintext, because region initialization, the counters and the
crypto path are not built yet.
