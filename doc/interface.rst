Naturalist-HN interface specification
=====================================

Naturalist-HN is the home node of a cluster of four cores, a DMA agent and a
debug port. Every agent connects to it through one coherent port with four
credited channels. The home node keeps an inclusive snoop filter of the
cores' caches, orders all requests to a line, snoops the cores, forwards
data between them and reads and writes DRAM through one AXI4 master. In
regions that software sets to encrypt-only or integrity mode it also
encrypts every line through an external crypto engine, keeps replay
counters and MACs in a metadata area of DRAM, and protects them with an
integrity tree whose root is on chip. Software configures it through an
APB4 slave. This document gives what you see at the ports and registers,
and the outcome of every request.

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
The AXI memory must be reset with the block. Snoop filter contents are
invalid after the clear.

Reset also returns memory protection to its starting state. Every region is
plaintext and active with epoch 0, the eight root counters are 0, and no
region initialization or metadata clean-and-invalidate is running. The
metadata cache is emptied during the filter clear, and its dirty lines are
dropped without being written. The metadata in DRAM is therefore stale after
a reset, so a region must be initialized again before it is used in an
encrypted mode. Because epochs and root counters restart at zero, counter
values used before the reset will be used again, so firmware must load new
keys into the crypto engine after every reset and before it initializes an
encrypted region. Crypto engine answers that arrive before the clear ends,
or while no request is outstanding, are ignored.

The memory protection data path, which takes the trackers' memory reads and
writes, takes no request while it is in reset or before its enable. The
enable is a register that is set at the first rising edge of ``clk_i`` after
the internal reset is released. A request, plaintext or encrypted, that is
presented in the first cycle after the release is therefore held and taken
at the second rising edge, and then served as usual. This applies to
plaintext requests too, although the data path passes them to the memory
port without a change. At the ports the rule cannot be seen, because no
request can reach the data path before the snoop filter clear has ended.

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
     - 8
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
     - 6, 8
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
     - 6, 8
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
in S, listed in its presence vector) or Unique (exactly one core in E or M,
where E to M is silent). The entry also holds the owner key ID and a
poison flag. Before the outcome is decided, a request passes the checks in
Rules for memory protection (locks, region initialization and ownership),
which can refuse it.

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
  the memory line. After a single AXI error on that memory read the merge
  takes the retried read's data. A full mask needs no memory read. The Comp
  is sent only after the AXI write response, so a later read of the line
  returns the new data.
- A WriteBack's WriteData with ``valid`` low is dropped and nothing is
  written, and the line is marked poisoned in the cases that Snoop
  timeouts gives.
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
  stays Unique {R}. While the core owes an abandoned snoop of the line, the
  read gets poison instead (Snoop timeouts).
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
only in the recovery sequence, with address, tracker and generation zero,
and drops a FlushDone that it did not ask for without a record.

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
request channel's credit is returned as usual. The home node queues the port
in the cycle it refuses the request, and when a tracker becomes free for the
head of the queue it reserves it for that port and sends CreditGrant. The
agent must then send one retried request again with ``granted`` set, and
that request is never retried. Grants follow the order in which the ports'
requests were refused, lowest port first within a cycle, so a retried
request waits for at most the retries queued before it. A Retry message can
leave later than its refusal. An agent may hold at most 16 retried requests
that it has not yet sent again. A request with ``granted`` set that finds no
grant reserved for its port is treated as a request without it.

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

A line's set is its line address modulo ``SfSets``, and its tag the rest of
the line address.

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
as the line's owner. The one exception is given in Snoop timeouts.

A request that is refused gets poisoned CompData if it is a ReadShared,
ReadUnique or ReadOnce, and Comp with ``err`` and no WriteGo if it is a
CleanUnique or WriteUnique. WriteBack and Evict are never refused.

A request fails when a counter, MAC or metadata line that it needs cannot
be trusted, or its data fails a check. A failed read gets poisoned CompData.
A failed WriteUnique gets Comp with ``err`` and its data is not written.
Whether it got WriteGo before the failure is free, and an agent that gets
WriteGo sends its WriteData as usual. A failed WriteBack completes its
handshake and its data is discarded, and so is the dirty data of a failed
victim or snoop capture.

The table gives every error. Locked regions and key IDs are described in
Rules for memory protection.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Event
     - What the requester sees
     - Record class
     - Lockdown
   * - correctable snoop filter error (request or scrub)
     - nothing, the entry is corrected and written back
     - none, CE_COUNT rises
     - none
   * - correctable error in the metadata cache, an epoch or a root counter
     - nothing, the word is corrected
     - none, CE_COUNT rises
     - none
   * - uncorrectable snoop filter entry
     - the recovery sequence
     - filter uncorrectable (2)
     - none, or every region when the clear of the sequence reads an
       uncorrectable entry while a core is fenced or in a set that held a
       poisoned entry (Recovery from an uncorrectable filter entry)
   * - uncorrectable data in a clean metadata line
     - nothing, the line is fetched again
     - metadata uncorrectable (3)
     - none
   * - uncorrectable data in a dirty metadata line, an epoch or a root
       counter
     - requests that need it fail
     - metadata uncorrectable (3)
     - the regions the line covers, the region of the epoch, or the eight
       regions of the root counter
   * - uncorrectable metadata cache tag
     - requests that need the line fail
     - metadata uncorrectable (3)
     - every encrypted region
   * - data MAC mismatch on a memory read of a data line that is not
       poisoned, including the read of a partial WriteUnique (integrity
       mode)
     - the request fails
     - data MAC (4)
     - the requester's key ID, if its KEYID_POLICY bit is set
   * - MAC mismatch of a leaf counter line, key ID line or node
     - every request waiting on it fails
     - tree MAC (5)
     - the regions the line covers
   * - key ID differs from the line's owner (encrypted region)
     - refused, with no snoop and the filter unchanged
     - ownership (6)
     - none
   * - AXI SLVERR or DECERR on a data read, twice
     - poisoned CompData, or Comp with ``err`` and nothing written for the
       memory read of a partial WriteUnique
     - memory read (7)
     - none
   * - AXI SLVERR or DECERR on a metadata read, twice
     - every request waiting on the line fails
     - memory read (7)
     - none
   * - AXI SLVERR or DECERR on a data write, twice
     - nothing for a WriteBack, Comp with ``err`` for a WriteUnique. The
       line is poisoned as described in Poisoned lines
     - memory write (8)
     - none
   * - AXI SLVERR or DECERR on a metadata write, twice
     - nothing
     - memory write (8)
     - the regions the line covers
   * - snoop response later than SNP_TIMEOUT cycles
     - as described under snoop timeouts
     - snoop timeout (9)
     - none
   * - a core fenced, for one of the causes listed under fenced cores
     - the core is fenced, as described under fenced cores
     - snoop timeout (9), one per core, with line address zero
     - none
   * - request a port may not send
     - Comp with ``err``
     - protocol (10)
     - none
   * - region initialization of a region whose epoch is 0xFFFF
     - nothing, the region is unchanged
     - initialization refused (11)
     - none
   * - request that would take data from memory for a poisoned line
     - poisoned CompData
     - none
     - none
   * - request with a locked key ID, or to a locked or initializing region
     - refused (WriteBack and Evict are served)
     - none
     - none

A single AXI error response is retried once from the same address and
data. A record merges an error with the same class and line address into
one record and counts it. Two readers of one bad line therefore get two
poisons and one record with a count of 2. With all 16 records valid, a new
error only raises ERR_OVERFLOW.

A record's address, key ID and port depend on where the error was found:

.. list-table::
   :header-rows: 1

   * - Error found in
     - Address
     - Key ID and port
   * - a request's data line (classes 4, 6, 7, 8, 9 and 10)
     - the line
     - the request's. For a victim, the owner key ID of its entry and the
       lowest core the entry lists
   * - a snoop filter entry (class 2)
     - the line of the entry's set with tag zero, because the entry's own
       tag cannot be trusted
     - those of the request that read it, zero for the scrubber and for the
       clear of a recovery sequence
   * - a metadata line, an epoch or a root counter (classes 3, 5, 7 and 8)
     - the first data line that the failing line, epoch or root counter
       covers, as given in Address layout
     - zero
   * - a metadata cache tag (classes 1 and 3)
     - zero
     - zero
   * - a refused initialization (class 11)
     - the first line of the region
     - zero

Snoop timeouts
~~~~~~~~~~~~~~

The timeout is there for responses lost on the way back and for cores that
stop answering. The timer of a transaction starts when its snoops are
queued for their cores, so the time a snoop waits for a snoop credit counts
against it. A core that never returns a snoop credit is therefore timed out
like a core that never answers, and a snoop still waiting for its credit at
the timeout is never sent. The snoops are queued in the cycle in which the
request's decision is made, and the timeout fires SNP_TIMEOUT cycles later.
The timer stops once it counts every snooped core's SnpResp and every
announced SnpData as arrived. A core whose snoop was never sent has not answered,
and it owes no answer.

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
       gets poisoned CompData for every beat not yet sent, so a forwarded
       read can get beat 0 with data and beat 1 poisoned, and no read keeps
       the line. A CleanUnique gets Comp with ``err``. A WriteUnique drops
       its WriteData, writes nothing and gets Comp with ``err``

The repair lists every core that has not answered as it was listed before
the snoop and every other core as the decision wrote it, and it removes the
requester. The entry is Unique only if exactly one core is left and that
core was Unique before the snoop or in the decision's write. The poison flag
is set, and the tracker retires only after the repair is written.

A tracker whose snoop timed out returns to the pool of free trackers when
its transaction completes, as every other tracker does, whether or not its
late answers ever arrive. A late answer is never taken as current, even
after its tracker has been given to a new transaction. Each late SnpResp and
SnpData is dropped as it arrives, and late dirty data is never written.
Because the line was poisoned at the timeout, every later request that
would take the line's data from memory gets poison until a WriteBack with
valid data or a full-mask WriteUnique writes it. A reader of the line after
a snoop timeout therefore gets either the latest data written to the line
or poison, and never older data.

A core can take its snoop after the timeout and after a WriteBack of its
own has cleared the poison, and the snoop can then take a newer dirty copy
from it. So a late SnpResp with ``dirty`` set marks its line poisoned again,
as a failed data write does. Until that mark is written, a request on the
line whose owner answers without data gets poison instead of a memory read.

The core's own request for the line travels on the request channel and can
overtake its late SnpResp, so memory can then hold data older than the
core's last store. The home node therefore gives poison instead of memory's
data to a memory read in two cases:

- the read serves a request of a core that the line's entry listed as its
  Unique holder at the decision, and that core still owes the SnpResp of an
  abandoned snoop of the line
- a late SnpResp with ``dirty`` set has arrived for the line, and its poison
  mark has not yet been written

Such a read is answered as a read of a poisoned line, without an error
record: a ReadShared, ReadUnique, ReadOnce or CleanUnique served as
ReadUnique gets poisoned CompData, and a WriteUnique with a partial mask
gets Comp with ``err`` and writes nothing. In the first case a read leaves
the entry listing the core as Unique holder, although the core caches
nothing, so that each further read of the core is poisoned as well until the
SnpResp arrives. A WriteUnique has removed the entry, so it marks the line
poisoned instead, as a failed data write does. A core that the entry does
not list as Unique holder gets memory's data, which is then the latest,
because the core can take a newer copy only after a request that makes it
the Unique holder.

A memory read is checked when the home node issues it. That is at the
earliest in the second cycle after the request's decision, and later when
the read follows a snoop answered without data or waits for the memory
protection data path. The check sees a SnpResp from the second cycle after
it arrives on ``arsp_i``, in both cases. A read decided before the mark is
written and issued after it gets poison too. For a request that reaches
``req_i`` before the SnpResp arrives, the outcome is therefore free, and a
test must accept both.

The Unique holder sends WriteData with ``valid`` low after WriteGo only when
an abandoned snoop has taken the line out of its writeback buffer, and that
snoop's late dirty data is dropped. Such a WriteBack therefore marks its line
poisoned, as a failed data write does, before the next request on the line
is decided. This does not apply in flush mode or to a fenced core.

When the timed-out snoop is a back-invalidation of a line of a region that
is initializing (a back-invalidation of the purge, or of a victim of that
region), every core that has not answered it is fenced, as a core that
misses its FlushDone is (Fenced cores). The back-invalidation's own snoop
timeout record is written as before, and each newly fenced core gets a
record of its own. The repair lists no fenced core, so the line does not
enter the table of poisoned lines for such a core, and the purge does not
visit the line again for it.

Each tracker numbers its transactions with an 8-bit generation, which its
snoops carry and every SnpResp and SnpData returns. A snoop is abandoned
when its transaction times out while the snooped core still owes it an
answer. A core owes a snoop that was sent to it:

- its SnpResp, until the SnpResp arrives
- its SnpData, if the snoop can take data (every snoop but SnpInvalidate),
  until the SnpResp arrives with ``fwd`` clear or the second beat of the
  SnpData arrives

For each tracker and each core, the home node keeps the generation and the
line of at most one abandoned snoop, and whether its SnpResp, its SnpData or
both are still owed. The record is made when the tracker starts its next
transaction, and it is dropped once nothing is owed and the poison mark
asked for by a late dirty answer has been written. A tracker never starts a
transaction with a generation that it keeps for any core, and it skips every
such generation. A late answer that matches a kept tracker, core and
generation is dropped and clears what it answers. A late SnpResp with
``dirty`` set marks the kept line poisoned, as described above. An answer
that matches neither the tracker's current generation nor a kept one is
dropped too. So a late answer can never carry the generation of the
tracker's current transaction, however long it is delayed.

A core can keep only one abandoned snoop per tracker. When a transaction
times out while a core owes one of its snoops an answer, and the same core
still owes an answer to the snoop kept for that tracker, the core is fenced
instead, with the record and interrupt described under Fenced cores. An
answer also counts as owed here until the poison mark that its ``dirty``
flag asks for has been written in stage D. FENCED reads 1 from the second
cycle after the timeout. The transaction itself ends as the table above
says for a core that has not answered, and the fenced core owes neither
snoop anything from then on.

Every SnpResp and SnpData from a fenced core is dropped, from the first
cycle in which FENCED reads 1. A snoop that is still waiting in the home
node then is never sent, so the core gets no snoop on its link after that
first cycle. At its transaction's timeout such a core counts as not having
answered, and it owes nothing.

The timeout sees the answers of earlier cycles only. A SnpResp counts from
the cycle after it arrives, so one that arrives in the timeout cycle counts
as missing. A SnpData beat counts at the earliest from the second cycle
after it arrives, because it first waits in the data input register. A beat
still in that register in the timeout cycle, which includes every beat that
arrives in the cycle before the timeout or later, is late: it is neither
forwarded nor stored. So every beat that the requester gets as data has
been counted by the timeout.

Poisoned lines
~~~~~~~~~~~~~~

A line poisoned by a snoop timeout stays poisoned until a WriteBack with
valid data or a full-mask WriteUnique writes it. Until then every request
that would take the line's data from memory gets poison. The mark survives
every removal of the line's filter entry: an Evict or WriteBack that empties
it, a partial WriteUnique, a victim eviction and the clear of the recovery
sequence.
A repair that leaves no core keeps the poisoned entry in its way, listing no
core, until one of these removes it. The purge of a region initialization clears
the marks of the region's lines, as described in Region initialization.

While a poisoned line has no filter entry, its mark is kept in a table of
poisoned lines outside the filter. The line of a victim whose
back-invalidation times out also enters the table, with the cores that did
not answer listed as before the snoop. The decision reads a table entry as
the line's filter entry, a table entry is never chosen as a victim, and a
repair never takes a victim. A line leaves the table when no core is listed
in it and its poison is cleared. The table holds 16 lines.

When a line must enter the table and all 16 lines are in use, the line's
region is locked down. In the repair of a snoop timeout or of a timed-out
victim, every core that the line would have listed is also fenced (Fenced
cores). So every line that a core can hold has a filter entry or a
table line that lists that core, or the core is fenced and can no longer
read or write.

A line of a region that is initializing is written to the table without its
mark, so it enters only when its entry lists a core. The purge visits a set
again after it takes a victim there, and as long as a transaction or victim
on a line of the region in that set is in flight. A victim whose
back-invalidation times out during the initialization fences the cores that
did not answer (Snoop timeouts), and its repair lists none of them, so its
line does not enter the table for them. A line that lists a fenced core is
never back-invalidated again for that core. Region initialization gives the
time this takes.

A data write that fails twice on AXI also enters the line in the table, or
sets the poison flag of its filter entry. The mark can follow the Comp with
``err`` of a WriteUnique, but it is written before the transaction's tracker
leaves the line, so no later request of the line can reach the old data in
memory.

A line counts as poisoned from the cycle after its data write fails for the
second time, although its mark reaches the filter or the table later. It
also stays poisoned until a WriteBack or a full-mask WriteUnique decided on
its poisoned entry has written it, even though that decision removes the
entry. A page re-encryption that meets the line in either window
treats it as poisoned (Page re-encryption).

A poisoned line's memory data never makes a data MAC record, because after
a failed write it need not match its MAC. The merge read of a partial
WriteUnique takes the data as it is, and a page re-encryption leaves the
line's mark as it is (Page re-encryption). A data write that fails twice
therefore makes one record, of class 8, and locks no key ID.

A line never has a filter entry and a table line at once. A request's
decision can remove the line's entry, for example a WriteUnique, and a late
SnpResp with ``dirty`` set can then enter the line in the table. When the
repair of that request's snoop timeout writes the line's entry, it takes
the table line over: the entry also lists the table line's cores and is
poisoned, and the line leaves the table.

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
   No tracker is reserved for a grant from the cycle after the failing
   request's decision until the end. A grant reserved in that cycle or
   earlier keeps its tracker, and its CreditGrant is still sent once its
   port's home response channel is free. An agent can therefore receive a
   CreditGrant after the answer to the failing request, and the request
   that uses it is suspended as in item 1.
3. Transactions already active complete as usual.
4. WriteBack and Evict are served in flush mode without consulting the
   filter. A WriteBack always gets WriteGo and its WriteData is written if
   it is flagged valid. An Evict gets Comp. They pass the suspended
   requests of their line, also when they were already waiting behind them
   before the sequence began, and wait only for a transaction still active
   on the line.
5. When the active transactions have completed, every core gets SnpFlushAll
   and answers with its WriteBacks, its Evicts and then FlushDone.
   Each core must send FlushDone within FLUSH_TIMEOUT cycles of its
   SnpFlushAll. A core that misses it is fenced, as described below, and
   the sequence goes on as if its FlushDone had arrived. The cycles are
   counted from the cycle in which the SnpFlushAlls are queued, the same
   for every core, so the wait for a snoop credit counts against them. A
   FlushDone that arrives FLUSH_TIMEOUT cycles after that cycle is still in
   time, and a SnpFlushAll still waiting for its credit at the timeout is
   never sent.
6. After every FlushDone has arrived and every flush-mode WriteBack and
   Evict has completed, the filter is cleared as described below, the
   suspended requests are served in their order and grants resume. A region
   initialization that was interrupted restarts its purge.

The clear at the end of the sequence lists no core in any entry. It keeps a
poison mark for every line whose entry is poisoned, and for every line whose
entry lists a fenced core as its Unique holder, because that core may hold
the line dirty and its data will never reach memory. It removes every other
entry. A line that keeps its mark is a poisoned line without holders
(Poisoned lines), so a request that would take its data from memory gets
poison until a WriteBack with valid data or a full-mask WriteUnique writes
it. A Shared entry that lists a fenced core is removed like any other. The
clear uses the fences in effect when it starts, which include every core
fenced for a missed FlushDone of the same sequence, and no fence takes
effect while it runs. An entry that is uncorrectable when the clear reads it
is removed without a mark, because its line is not known. The table of
poisoned lines keeps its lines.

An operation that finds an uncorrectable entry records it once, and the
entry then stays in its way, unused, until the clear. So the clear reads as
uncorrectable the entry that started the sequence, every uncorrectable entry
found while the sequence runs, and every one that no operation has read.

If such an entry listed a fenced core as its Unique holder, that core's
dirty data is lost, and a later read would get memory's older data without
poison. Therefore, when the clear reads an entry as uncorrectable while any
core is fenced, every region is locked down, plaintext regions included, and
a filter uncorrectable record (class 2) is made with the address of that
entry's set with tag zero, key ID zero and port zero. The fences are those
in effect when the clear starts, which include every core fenced for a
missed FlushDone of the same sequence. The record merges, as every record
does, with a record of the same class and address, such as the one that
started the sequence, and the interrupt rises for it as for any record of an
enabled class. Each set that holds such an entry makes one report, however
many of its ways are uncorrectable. A locked region behaves as Locked regions
and key IDs gives, in every mode, until it is initialized again.

A line poisoned by a snoop timeout keeps its mark in the poison flag of its
filter entry, inside the entry's code word. When that entry is
uncorrectable at the clear, the mark is lost with it, and with no core
fenced a later read would get memory's older data without poison. The snoop
filter therefore keeps one flag for every set, outside the code words of
its RAM, that tells whether the set held a poisoned entry when it was last
written. Every write of a set (the decision's write, a repair, the
scrubber's write-back and the clear's write) sets the flag to the OR of the
poison flags of the set's valid entries. A write that leaves an
uncorrectable entry in its way, unused, as described above, also ORs in the
flag's earlier value, because that entry may have been the poisoned one.
This holds for every write of the set while the entry stays there, so the
flag is never lowered before the clear. A reset clears every flag with the
filter. The flags are not held in the RAM, so the RAM bit flips of the
fault model never reach them.

When the clear reads an uncorrectable entry in a set whose flag is set, it
does exactly what it does while a core is fenced: every region is locked
down, plaintext regions included, and a filter uncorrectable record is made
with the address of the set with tag zero, key ID zero and port zero, in the
cycles given below. A set whose flag is set and that holds no uncorrectable
entry at the clear locks nothing. So the clear locks every region when it
reads an uncorrectable entry while a core is fenced, or in a set whose flag
is set, and in no other case.

The lock takes effect before the suspended requests replay, so no request
decided after the clear reads a line of a locked region. In cycles, with
``C`` the cycle in which the clear starts (every FlushDone has arrived or
timed out, every flush-mode WriteBack and Evict has completed and no
request is in the pipeline):

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``C + 1 + s``
     - the clear reads set ``s``, in order from set 0
   * - ``C + 3 + s``
     - the report of set ``s`` is made, when the set holds an uncorrectable
       entry and a core is fenced or the set's flag is set
   * - ``C + 4 + s``
     - every region is locked from this cycle on, and REGION_LOCK_LO and
       REGION_LOCK_HI read all ones
   * - ``C + SfSets + 2``
     - the last cycle of the clear, which takes ``SfSets + 3`` cycles (2,051
       at full size, 259 in the layout configuration)
   * - ``C + SfSets + 3``
     - the latest cycle in which the lock takes effect, for an entry in the
       last set
   * - ``C + SfSets + 4``
     - the sequence ends: suspended requests start to replay and grants
       resume

A report becomes a record as every report does, so the record can appear
after the sequence has ended. A region initialization that is running when
the regions lock clears its region's lock when it completes, as every
initialization does, because its purge drops every line of the region that a
core can hold.

The scrubber and the purge of a region initialization pause while the
sequence runs. An uncorrectable entry found by an operation that was already
in the pipeline when the sequence began is recorded (merged into the first
record when it is the same line) and starts no second sequence, because the
clear at the end covers it. A page re-encryption continues through the
sequence. A reset ends the sequence, and the filter is cleared as after
every reset. RECOVERY counts each sequence when it begins. A WriteBack or
Evict that finds the uncorrectable entry itself is served in flush mode. A
flush-mode WriteBack writes its data but leaves the line's poison mark,
which the clear keeps, so a line that was poisoned before the sequence
still reads as poisoned until it is written after the sequence. A
suspended request to a region whose initialization started during the
sequence is served as a request to an initializing region when it replays.

Fenced cores
~~~~~~~~~~~~

A core that the home node can no longer trust to answer is fenced until the
next reset. These events fence a core:

.. list-table::
   :header-rows: 1

   * - Event
     - Cores fenced
   * - FlushDone later than FLUSH_TIMEOUT cycles in the recovery sequence
     - the core that missed it
   * - a back-invalidation of a line of an initializing region times out
       (Snoop timeouts)
     - every core that has not answered it
   * - the repair of a snoop timeout or of a timed-out victim finds the
       table of poisoned lines full (Poisoned lines)
     - every core that the line would have listed
   * - a snoop times out while the core still owes an answer to an earlier
       abandoned snoop of the same tracker (Snoop timeouts)
     - that core

A fence takes effect in the cycle after the event that sets it, and the
core's bit in FENCED reads 1 from then on. The event of a FlushDone timeout
is the cycle FLUSH_TIMEOUT cycles after the SnpFlushAlls were queued. The
event of a back-invalidation timeout or of a full table is the cycle in
which the request pipeline writes the line's repair, which comes after the
snoop timeout by the time the repair waits for the pipeline. A core that is
already fenced is not fenced again.

For every newly fenced core the home node reports a snoop timeout (class
9) with line address zero, key ID zero and the core's port, so the interrupt
rises as for every record of an enabled class. The reports of cores fenced
in one cycle are made one per cycle, lowest core first, from the second
cycle after the event. Because reports of the same class and line address
merge into one record (Poison and errors), the fences of several cores add
to one record, which keeps the port of the first, for as long as that record
is valid. FENCED tells you every fenced core.

A fenced core is never snooped. Its requests are refused as follows:

.. list-table::
   :header-rows: 1

   * - Request from a fenced core
     - Answer
   * - ReadShared, ReadUnique, ReadOnce
     - poisoned CompData, not counted as an error record
   * - CleanUnique, WriteUnique
     - Comp with ``err``, no WriteGo
   * - WriteBack
     - WriteGo, and the WriteData is dropped, because the core's copy can be
       older than the line's data
   * - Evict
     - Comp
   * - a request a core may not send (the reserved opcode)
     - poisoned CompData, no record

The request pipeline checks the fence of the requesting core at the
decision, so every request of a fenced core that reaches the decision from
the cycle in which the fence takes effect on is refused, including requests
that were waiting in the core's port, in the pipeline or in a wait list. A
refused request leaves the line's entry unchanged. A request decided
earlier completes as usual. The answer to a request that the core sent
before the fence took effect can therefore be either the usual one or the
refusal, and a test must accept both. Every request that it sends once
FENCED reads 1 is refused.

A fenced core listed in a line's filter entry, or in its table line, is
treated by the decision as a core that lost the line without answering.
Every request that is decided and not refused writes the entry without the
fenced core. If the entry was Unique with the fenced core as its holder,
which may have held dirty data, the line is also poisoned (the poison flag
of the entry, or its table line), so a request that would take the line's
data from memory gets poison until a WriteBack with valid data or a
full-mask WriteUnique writes it. A Shared entry only loses the fenced
core's bit, and an entry that is left with no core and no poison is
removed. A victim back-invalidates only the cores of its entry that are not
fenced, and a victim whose Unique holder is fenced enters the table of
poisoned lines with its mark, as a poisoned victim does. A repair never
lists a fenced core. The clear of a recovery sequence applies the same rule
to every entry at once: a line whose Unique holder is fenced keeps a poison
mark, whether the core was fenced during that sequence or before it
(Recovery from an uncorrectable filter entry).

The decision reads the fences of the cores that an entry lists one cycle
earlier than the fence of the requester. A decision made in the cycle in
which a fence takes effect can therefore still address a snoop to the
newly fenced core, or keep it in the entry. The entry is then written
without that core, and the snoop is handled as one queued for the core when
it was fenced. A snoop that is queued for a core when it is fenced is never
sent. It counts as unanswered at its transaction's timeout, which then has
the outcome of Snoop timeouts, and the repair leaves the fenced core out.
While SNP_TIMEOUT is zero such a transaction has no timeout and does not
complete, as with any core that does not answer.

A FlushDone from a fenced core is dropped, and so is every other answer
from it. A fenced core gets no SnpFlushAll in a later recovery sequence and
counts as flushed. Because the line of an uncorrectable entry is not known,
the clear of a recovery sequence that reads one while any core is fenced
locks down every region (Recovery from an uncorrectable filter entry). A
core fenced while a recovery sequence waits for its FlushDone counts as
flushed from the cycle in which its fence takes effect. Only a reset clears
FENCED.

AXI4 memory port
----------------

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - address, data, ID
     - 40, 256 and 5 bits
   * - bursts
     - every transfer is one line, data or metadata: INCR, ``awlen`` and
       ``arlen`` 1, size 5 (32 bytes), ``wstrb`` all ones
   * - outstanding
     - at most one transaction per ID in each direction, up to 32 reads and
       32 writes
   * - read responses
     - accepted in any order and with beats interleaved across IDs
   * - write order
     - no read and no second write of an address is issued while a write to
       it waits for its BRESP
   * - errors
     - SLVERR or DECERR is retried once, then reported as in Poison and
       errors

Address layout
~~~~~~~~~~~~~~

A physical address has 36 bits. Bits 35 to 6 give the line address ``L``,
bits 35 to 12 the page ``P`` (4 KiB, 64 lines) and bits 35 to 30 the region
``R`` (1 GiB, 64 regions). Data lines sit at AXI addresses equal to their
physical address.

The metadata of encrypted regions sits in one area that starts at MD_BASE.
Its lines are numbered from 0 at MD_BASE, so metadata line ``n`` is at AXI
address MD_BASE + 64n. The area holds 0xA449248 lines (about 10.3 GiB). You
must place it below 1 TiB and clear of every data line in use, as the reset
value of 64 GiB does. Set MD_BASE and TREE_KEYID after a reset, before you
initialize the first encrypted region, and leave them unchanged until the
next reset.

In the table, divisions round down and ``mod`` is the remainder.

.. list-table::
   :header-rows: 1
   :widths: 18 26 30 26

   * - Kind
     - Lines from MD_BASE
     - Line for data line ``L``, page ``P``
     - Word or slot within the line
   * - data MAC line
     - 0x0000000 to 0x7FFFFFF
     - L / 8
     - word L mod 8
   * - leaf counter line
     - 0x8000000 to 0x8FFFFFF
     - 0x8000000 + P
     - minor counter L mod 64
   * - leaf MAC line
     - 0x9000000 to 0x91FFFFF
     - 0x9000000 + P / 8
     - word P mod 8
   * - key ID line
     - 0x9200000 to 0xA1FFFFF
     - 0x9200000 + P
     - key ID L mod 64
   * - node, level 1
     - 0xA200000 to 0xA3FFFFF
     - 0xA200000 + P / 8
     - counter P mod 8
   * - node, level 2
     - 0xA400000 to 0xA43FFFF
     - 0xA400000 + P / 64
     - counter (P / 8) mod 8
   * - node, level 3
     - 0xA440000 to 0xA447FFF
     - 0xA440000 + P / 512
     - counter (P / 64) mod 8
   * - node, level 4
     - 0xA448000 to 0xA448FFF
     - 0xA448000 + P / 4096
     - counter (P / 512) mod 8
   * - node, level 5
     - 0xA449000 to 0xA4491FF
     - 0xA449000 + P / 32768
     - counter (P / 4096) mod 8
   * - node, level 6
     - 0xA449200 to 0xA44923F
     - 0xA449200 + R
     - counter (P / 32768) mod 8
   * - node, level 7
     - 0xA449240 to 0xA449247
     - 0xA449240 + R / 8
     - counter R mod 8

A node of level ``k`` with index ``m`` (its line minus the level's first
line) has eight counters. Counter ``s`` covers node 8m + s of level k - 1,
and in level 1 it covers the leaf counter line of page 8m + s. Root counter
``n``, on chip, covers level-7 node ``n``. The counter that covers a line is
its parent counter. The level-6 node of a region holds the region's whole
subtree, and level-7 node ``n`` covers regions 8n to 8n + 7. Every other
metadata line covers data of one region only.

A line is 512 bits, byte ``i`` in bits 8i + 7 to 8i, and the AXI beat at
the lower address carries bits 255 to 0. The metadata lines hold these
fields:

.. list-table::
   :header-rows: 1

   * - Kind
     - Bits
     - Field
   * - data MAC line
     - 64w + 63 to 64w (w = 0 to 7)
     - word ``w``, the data MAC of the line's data line ``w``
   * - leaf counter line
     - 63 to 0
     - major counter of the page
   * -
     - 64 + 7i + 6 to 64 + 7i (i = 0 to 63)
     - minor counter of line ``i`` of the page
   * - leaf MAC line
     - 64w + 63 to 64w (w = 0 to 7)
     - word ``w``, the MAC of the line's leaf counter line ``w``
   * - key ID line
     - 6i + 5 to 6i (i = 0 to 63)
     - key ID of line ``i`` of the page
   * -
     - 447 to 384
     - zero
   * -
     - 511 to 448
     - MAC of the key ID line
   * - node
     - 56s + 55 to 56s (s = 0 to 7)
     - counter ``s``
   * -
     - 511 to 448
     - MAC of the node

An error record of a metadata line, epoch or root counter names the first
data line that it covers:

.. list-table::
   :header-rows: 1

   * - Failing line or counter
     - First data line covered
   * - data MAC line ``j``
     - 8 × j
   * - leaf counter line or key ID line of page ``P``
     - 64 × P
   * - leaf MAC line ``j``
     - 512 × j
   * - node of level ``k`` with index ``m``
     - 2^(3k + 6) × m
   * - epoch of region ``R``
     - 2^24 × R
   * - root counter ``n``
     - 2^27 × n

Crypto engine port
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cry_req_valid_o``, ``cry_req_o``
     - out
     - one request, ``cry_req_t``
   * - ``cry_rsp_valid_i``, ``cry_rsp_i``
     - in
     - one answer, ``cry_rsp_t``

.. list-table:: ``cry_req_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 2
     - ``cry_op_e``: encrypt (0), decrypt (1) or MAC only (2)
   * - ``keyid``
     - 6
     - key ID whose key the engine uses
   * - ``addr``
     - 40
     - AXI address of the line
   * - ``counter``
     - 88
     - counter, composed as in Rules for memory protection
   * - ``data``
     - 512
     - the line

.. list-table:: ``cry_rsp_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``data``
     - 512
     - encrypt: the ciphertext. Decrypt: the plaintext. MAC only: not used
   * - ``mac``
     - 64
     - encrypt: MAC over the ciphertext it produced. Decrypt: MAC over the
       ciphertext it was given. MAC only: MAC over the line it was given

The block sends at most one request per cycle, with ``cry_req_valid_o`` high
for one cycle. The engine answers each request exactly 16 cycles later (a
request in cycle N is answered in cycle N + 16), in request order, with
``cry_rsp_valid_i`` high for one cycle. The block matches answers to
requests by their order, takes every answer in the cycle it arrives and
never stalls the engine. The engine holds one key per key ID, which
firmware loads through the engine's own interface. The block only names the
key ID.

Rules for memory protection
---------------------------

Region modes
~~~~~~~~~~~~

Each 1 GiB region has a mode, set only by its initialization.

.. list-table::
   :header-rows: 1

   * - Mode
     - Data in DRAM
     - Counters, key ID lines and tree
     - Data MAC
     - Ownership check
   * - plaintext (0)
     - as written
     - none
     - none
     - no
   * - encrypt-only (1)
     - ciphertext
     - yes
     - none
     - yes
   * - integrity (2)
     - ciphertext
     - yes
     - yes
     - yes

In a plaintext region reads and writes pass to DRAM unchanged, and a key ID
matters only for the key ID lock. Encrypt-only mode protects the counters
with the tree but has no data MAC, so a change to a data line in DRAM
decrypts to wrong plaintext without an error. Integrity mode adds the data
MAC. A region is also either active or initializing, and it can be locked
down.

Checks before the outcome
~~~~~~~~~~~~~~~~~~~~~~~~~

A request passes these checks when it is ordered, in this order. The first
that applies decides, and a request that passes all of them gets the outcome
of Requests and their outcomes.

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome
     - Record
   * - the requester is a fenced core
     - refused as in Fenced cores
     - none
   * - the port may not send the request
     - Comp with ``err``
     - protocol (10)
   * - the requester's key ID is locked, or the region is locked or
       initializing (WriteBack and Evict excepted)
     - refused
     - none
   * - in an encrypted region, the line's filter entry lists a core and
       its owner key ID differs from the request's (WriteBack and Evict
       excepted)
     - refused, with no snoop and the filter unchanged
     - ownership (6)

The owner key ID of an entry is the key ID of the request that created it.
Sharers added later have passed the check, so they carry the same key ID.

Reads and writes in an encrypted region
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each data line has a 7-bit minor counter in its page's leaf counter line,
beside the page's 64-bit major counter. After its region's initialization
every counter is zero.

A read from memory fetches the line's counter and, in integrity mode, its
data MAC, reads the ciphertext and decrypts it under the requester's key ID.
In integrity mode the MAC that the engine returns is compared with the
stored data MAC, and a mismatch fails the read. A line whose minor counter
is 0 has not been written since the initialization, so a read of it returns
a zero line without a memory access, a decrypt or a MAC check.

A write to memory raises the line's minor counter by one, encrypts the line
under the new counter and the writer's key ID, writes the ciphertext and, in
integrity mode, stores the MAC that the engine returned in the line's data
MAC word. It also records the writer's key ID in the page's key ID line.
The writer's key ID is the request's, and for a victim's write-back the
owner key ID of its filter entry. Writes are WriteBacks with valid data,
WriteUniques, dirty data captured from a snoop and victim write-backs, and
each takes one increment. WriteData flagged invalid takes none. A partial
WriteUnique first reads the line as above (a zero line at minor counter 0)
and merges its bytes over it.

A line therefore decrypts correctly only under the key ID it was written
with. A read under another key ID returns wrong plaintext without an error
in encrypt-only mode, and fails with a data MAC record in integrity mode.
A full-mask WriteUnique reads nothing, so it can write a line under a new
key ID.

Page re-encryption
~~~~~~~~~~~~~~~~~~

A minor counter runs from 1 to 127. A write that finds its line's minor
counter at 127 re-encrypts the line's page (64 lines, one leaf counter line)
under a raised major counter:

1. The page is locked and the write waits with its tracker.
2. Requests to the page that the block orders after the lock wait until the
   page is unlocked and are then served as usual, in their order per line.
   They are neither answered Retry nor poisoned. Transactions of the page
   that already hold their counter complete first. Those still waiting for
   a counter wait behind the overflowing write.
3. Every other line of the page whose minor counter is not 0 is read,
   decrypted with (epoch, major, minor) under the key ID that the page's key
   ID line holds for it, checked against its data MAC in integrity mode,
   encrypted with (epoch, major + 1, 1) under the same key ID and written
   with its new data MAC. Lines at minor 0 and the overflowing line are not
   read.
4. The leaf counter line then holds major + 1, every minor that was not 0
   is 1, and the overflowing line's minor is 1. The write is encrypted with
   (epoch, major + 1, 1) and completes, and the page is unlocked.

A line whose own write reached the block before the lock and waits behind
the overflowing write can be left out of step 3, because that write replaces
the whole line before any other request can read it. It then completes with
(epoch, major + 1, 2), as it would after step 3.

A request that waits for its counter behind the overflowing write, on a line
whose re-encryption fails on AXI and marks it poisoned, is served as a
request of a poisoned line: a read gets poisoned CompData, and a partial
WriteUnique merges over memory data that is not valid and completes with
Comp without ``err``.

The plaintext of every line is unchanged, so every later read returns what
it would have returned without the re-encryption. Each line keeps its key
ID, so a page whose lines were written by several tenants reads back
correctly for each. One page is re-encrypted at a time. A second overflow,
on any page, waits until the first page is unlocked.

At full size and with a 60-cycle memory the re-encryption takes at most
900 cycles, whether
or not the page's leaf counter line, data MAC lines and key ID line are in
the metadata cache. It is counted from the overflowing increment, which is
the cycle in which the page is locked, to the write response of the
overflowing line. The increment reads the leaf counter line first, so a
tree walk that fetches a leaf counter line missing from the metadata cache
comes before the count, as it does for every write to the page. Meanwhile,
also at full size, reads of other pages keep at least 70% of the throughput
they have without it.

Errors during a re-encryption are handled per line, and the page is still
unlocked at the end:

.. list-table::
   :header-rows: 1

   * - Error on a line of the page
     - Outcome
   * - data MAC mismatch (integrity mode) on a line that is not poisoned
     - data MAC record (class 4) with the line's address, its key ID and the
       overflowing writer's port, and that key ID locked if its
       KEYID_POLICY bit is set. The line is written with a MAC that cannot
       match, so every later read of it gets poison and raises the record's
       count
   * - data MAC mismatch on a line that is already poisoned (Poisoned
       lines), or of a region that has been locked or has begun an
       initialization meanwhile
     - no record and no lock. The line keeps its mark and is written with a
       MAC that cannot match
   * - read fails twice on AXI
     - memory read record (class 7). The line is marked poisoned as in
       Poisoned lines
   * - write fails twice on AXI
     - memory write record (class 8). The line is marked poisoned

Every record of a re-encryption carries the line's address, the line's key
ID from the key ID line and the overflowing writer's port.

A region initialization of the region whose page is being re-encrypted
starts at once, so requests to the region get the outcomes of an
initializing region, including those that wait for the page. Its step 3
waits until the re-encryption has ended. Lines that the re-encryption
writes meanwhile, and the overflowing write, are discarded, because the
region is initializing. The overflowing write still completes as it began
(a WriteUnique gets Comp without ``err``). A re-encryption that starts or runs during the
recovery sequence runs to its end, and WriteBacks and Evicts of the locked
page wait for the unlock like every other request.

In a locked region no counter is taken, so no re-encryption starts there.

No key ID, address and counter triple is encrypted twice between two
resets. Every write uses a new minor counter, a write that is not done uses
none, and an initialization raises the epoch that every counter contains.

Metadata and the tree
~~~~~~~~~~~~~~~~~~~~~

Counters, MACs and key IDs live in the metadata area and are cached in the
block. A metadata line in the cache is trusted. A leaf counter line, key ID
line or node read from DRAM is trusted only after its MAC has been checked
against its parent counter, which must be trusted first, so a walk checks
from the top down and stops at the first cached ancestor or the root.
Data MAC lines and leaf MAC lines have no MAC of their own, because a
replayed MAC fails against the current counter.

A leaf counter line or node whose parent counter is zero has not been
written since its region was initialized. The block takes it as all zeros
and trusted without reading DRAM, and it does the same for a key ID line
whose leaf counter line is all zero. After an initialization no metadata of
the region is read from DRAM until some of it has been written back. In a
region that has written metadata back since its initialization, the block
can read a metadata line from DRAM before its parent counter is known, and
drops that data when the counter turns out zero.

Metadata lines are written back when they are evicted from the cache and
by a clean-and-invalidate. Writing back a leaf counter line or a node first
raises its parent counter by one, and the line is then MACed under the new
value. Between two resets no leaf counter line or node is therefore written
to DRAM twice with a MAC under the same counter. The values of node and
root counters depend on the order of evictions, which is free, so a test
checks that each line in DRAM verifies against its parent rather than the
values. The leaf counters, key
IDs and data MACs in DRAM after a clean-and-invalidate follow from the
writes alone.

What the engine receives
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 16 18 16 18

   * - Work
     - Operation
     - Key ID
     - Address
     - Counter
     - Data
   * - read of a data line from memory
     - decrypt
     - the requester's
     - the line's physical address
     - data counter
     - the ciphertext
   * - write of a data line
     - encrypt
     - the writer's
     - the line's physical address
     - data counter after the increment
     - the plaintext
   * - check or write-back of a leaf counter line
     - MAC only
     - TREE_KEYID
     - the line's AXI address
     - tree counter
     - the leaf counter line
   * - check or write-back of a node of level 1 to 6
     - MAC only
     - TREE_KEYID
     - the line's AXI address
     - tree counter
     - the node with bits 511 to 448 zero
   * - check or write-back of a node of level 7
     - MAC only
     - TREE_KEYID
     - the line's AXI address
     - level-7 counter
     - the node with bits 511 to 448 zero
   * - check or write-back of a key ID line
     - MAC only
     - TREE_KEYID
     - the line's AXI address
     - key ID line counter
     - the key ID line with bits 511 to 448 zero

The counter has 88 bits, composed from the most significant bit down.
``epoch`` is the epoch of the region that the line belongs to.

.. list-table::
   :header-rows: 1

   * - Counter
     - Fields, most significant first
     - Bits
   * - data counter
     - zero (1 bit), epoch (16), the page's major counter (64), the line's
       minor counter (7)
     - 87, 86 to 71, 70 to 7, 6 to 0
   * - tree counter
     - epoch (16), zero (16), parent counter (56)
     - 87 to 72, 71 to 56, 55 to 0
   * - level-7 counter
     - zero (32), root counter (56)
     - 87 to 56, 55 to 0
   * - key ID line counter
     - epoch (16), the low bits of the page's major counter (59), the sum
       of the page's 64 minor counters (13)
     - 87 to 72, 71 to 13, 12 to 0

The MAC of a leaf counter line is stored in its leaf MAC line word, and the
MAC of a node or key ID line in its own bits 511 to 448. A key ID line is
MACed with the counters that its leaf counter line holds at that time.
Every data write raises one minor counter, so the key ID line counter rises
with every change of the line.

Region initialization
~~~~~~~~~~~~~~~~~~~~~

You change a region's mode only by initializing it, which also wipes its
contents. You write REGION_INIT with the region, the new mode and START
set. Then:

1. The write starts an initialization only when none is running and the
   mode is not 3. Any other write to REGION_INIT is ignored. From the start
   until the initialization ends, REGION_INIT bit 31 and STATUS.INIT_BUSY
   read 1.
2. If the region's epoch is 0xFFFF, the initialization is refused. It writes
   an initialization refused record (class 11) and ends, and the region
   keeps its mode, epoch, lock and contents. Otherwise the region becomes
   initializing, which its bit in REGION_INIT_LO or REGION_INIT_HI shows.
3. The block waits until no transaction, walk or metadata write-back of the
   region is in flight.
4. The purge back-invalidates every line of the region that the filter
   lists, and every line of the region that the table of poisoned lines
   lists with a core, with SnpCleanInvalid to its holders, and drops the
   dirty data they return. Victims of the region drop their dirty data
   too. The purge visits a set again while a transaction or victim on a
   line of the region in that set is in flight. A back-invalidation that
   times out fences every core that has not answered it (Fenced cores), and
   the line is not back-invalidated again for a fenced core. The poison
   marks of the region's lines are cleared: a table line of the region that
   lists no core leaves the table when the purge passes its set, and while
   the region is initializing, a line of the region is written to the table
   without its mark. The block then waits again until
   no transaction, walk or metadata write-back of the region is in flight,
   and drops the region's cached metadata (its data MAC, leaf counter, leaf
   MAC and key ID lines and its nodes of levels 1 to 6) without writing it
   back.
5. The region's epoch rises by one. For an encrypted mode, the region's
   level-6 node becomes all zero in the cache. The region becomes active in
   its new mode, its REGION_LOCK bit clears, REGION_MODE shows the new mode,
   and its initializing bit and INIT_BUSY clear.

While a region is initializing, its requests get these outcomes and make no
error record:

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
   * - ReadShared, ReadUnique, ReadOnce
     - poisoned CompData
   * - CleanUnique, WriteUnique
     - Comp with ``err``, no WriteGo
   * - WriteBack
     - WriteGo or Comp as usual, and the WriteData is discarded
   * - Evict
     - Comp as usual

After an initialization to encrypt-only or integrity mode every line of the
region reads as zeros until it is written. After an initialization to
plaintext, lines read what DRAM holds. An initialization keeps the error
records but clears the poison marks of the region's lines (Poisoned lines).
Its time grows with the number of the region's lines cached in the
cores and in the metadata cache, not with the region's size.

An initialization ends whatever the cores do, as long as SNP_TIMEOUT is not
zero. A core that stops answering is fenced at most ``S + 65`` cycles after
its first unanswered back-invalidation of the region was queued, where
``S`` is SNP_TIMEOUT: ``S`` cycles to the timeout, at most 64 cycles for the
repair to be written while the initialization is the block's only work,
and one cycle for the fence to take effect. The back-invalidations queued
for it before the fence time out together within ``S + 64`` cycles of the
fence, and none is sent to it afterwards. So while the initialization is
the block's only work, ``n`` cores that stop answering make it last at most

``T(n) = T(0) + n × (2 × S + 129)`` cycles,

where ``T(0)`` is the time the same initialization takes with every core
answering. Other regions keep running throughout, and work on them can
delay the repairs beyond the 64 cycles above.

The epoch saturates, so a region can be initialized 65,535 times after a
reset. Only a reset reopens it after that.

Locked regions and key IDs
~~~~~~~~~~~~~~~~~~~~~~~~~~

A key ID is locked down by a data MAC mismatch on a read under it when its
KEYID_POLICY bit is set. It stays locked until you write 1 to its KEYID_LOCK
bit. A region is locked down by the errors that the error table lists, in
any mode. It stays locked until it is initialized again.

In a locked region a WriteBack completes with the normal handshake but its
data is discarded, and so is dirty data from snoops and from victims of the
region. No counter is taken and no data line of the region is written to
DRAM. Every other request to the region is refused. This holds for a
plaintext region as for an encrypted one. A WriteBack under a locked key ID
to a region that is not locked is written as usual.

A leaf counter line, key ID line or node of levels 1 to 5 of a locked region
that leaves the metadata cache dirty is dropped without being written,
because its parent counter is not raised. The region's data MAC lines, leaf
MAC lines and level-6 node need no counter of the region, so they are still
written back when they leave the cache dirty. The next initialization of the
region makes every one of them stale.

A WriteUnique that was decided before its region was locked down is never
discarded as a WriteBack is. If the lock takes effect before the line is
written to memory, the WriteUnique gets Comp with ``err`` and nothing is
written, even after it got WriteGo and sent its WriteData. Otherwise it gets
Comp without ``err`` once the write has completed. So a Comp without ``err``
always means that the data is in memory. Only a region that is initializing
drops such a write with Comp without ``err``, as Page re-encryption gives.

An initialization does not rebuild level-7 nodes or root counters. A region
that was locked down because of a level-7 node or a root counter can
therefore lock down again after its initialization, when the block next
reads that node, and only a reset recovers it.

Failures in memory protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error table in Poison and errors gives the class and lockdown of each
failure. These rules complete it:

- A data MAC mismatch fails only the read that found it, and each later
  read of the line checks again.
- When a leaf counter line, key ID line or node fails its MAC check, every
  request waiting on it fails and the line is not installed. A walk checks
  from the top down, so when several lines on one path were changed, the
  record names the highest of them. Requests that meet on the failing line
  can produce more than one report, so the record's count is one or more.
- A metadata read that fails twice on AXI fails the requests waiting on it,
  without lockdown. The line is not installed, so the next request fetches
  it again.

Each metadata access enters the metadata cache pipeline when it is issued
into the pipeline's first stage, at most one a cycle, and this order of
entry is the order point of the lockdown after an uncorrectable tag. When
an access finds an uncorrectable tag in any way of the tag row it reads,
the lockdown covers every region that is encrypt-only or integrity in that
cycle, as the error table gives, and it applies to the access that found
the tag and to every access that enters after it:

- Such an access to a data MAC line, leaf counter line, leaf MAC line, key
  ID line or node of levels 1 to 6 of a covered region fails, whether it
  hits a way with a sound tag, finds its line in an MSHR or takes its line
  from an access to the same line ahead of it. It is never answered with
  data or counters of the region, and a change it carries is not applied.
  This holds for the accesses already in the pipeline behind the one that
  found the tag, before REGION_LOCK shows the lockdown, and for every later
  one as for any locked region.
- An access that entered before the one that found the tag is served, or
  fails, by its own checks.
- A level-7 node covers eight regions and is not failed by the lockdown, and
  the zero level-6 node that ends a region initialization is written as
  usual.
- The access that found the tag makes the one record (class 3, address
  zero). The accesses that fail after it make no record of their own, and
  each request that needed one of them fails as the error table gives.

Epochs and root counters
~~~~~~~~~~~~~~~~~~~~~~~~

Every epoch and root counter is kept as a SECDED code word and decoded in
every cycle. In each cycle the block takes up one word that owes a report,
in round-robin order, skipping a word that was written at the last edge. A
word owes a report from the cycle after its decode first shows an error
until it is taken up. The block writes the word back with the value that
the decode of the cycle before corrected, and reports it in the next cycle
by the decode of the cycle before: a correctable error, or no error, raises
CE_COUNT, and an uncorrectable one makes a metadata uncorrectable record
(class 3) and locks down the region of the epoch or the eight regions of
the root counter. An epoch found uncorrectable, and every epoch under a
root counter found uncorrectable, is written as 0xFFFF, so that its region
refuses initialization until a reset. A raise of an epoch waits until its
word decodes without error. An increment of a root counter whose word shows
an error in the cycle of the increment takes the word up in that cycle, out
of turn, and judges it as it is then: a correctable error is reported and
the incremented value written, and an uncorrectable one is reported with
its lockdown and the increment is dropped.

Every error that the decode shows is reported, also when it meets a write
of the word:

- A fault that goes away before the word is taken up (its bit is flipped
  back) is still reported, as a correctable error.
- A second fault that reaches a word in the cycle in which the repair of a
  first, correctable fault is written changes the word's decode in that
  cycle (to uncorrectable, or to no error when it flips the first fault's
  bit back). The repair still writes the value corrected before the second
  fault, so the word is right afterwards, and the second fault is reported
  as a further correctable error of the same word, at the earliest two
  cycles after the report of the first. CE_COUNT therefore rises twice and
  nothing is locked down.
- A fault on an epoch in the cycle in which the loss of its root counter
  writes it as 0xFFFF is reported afterwards as a correctable error of the
  epoch.
- A second fault of two or more bits in the cycle of a repair leaves three
  or more flipped bits, which the code need not detect, so it can go
  unreported, while the repair still writes the right value.
- A word found uncorrectable has lost its value. It is written as above
  whatever it holds in that cycle, and a further fault on it in that cycle
  is covered by its record and lockdown.

Metadata clean-and-invalidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to MD_CMD bit 0 starts a metadata clean-and-invalidate if none is
running. It writes every dirty metadata line back to DRAM and empties the
metadata cache. Each write-back raises a parent counter, so the command
works up the tree and ends with every level in DRAM consistent with the
root counters. MD_CMD bit 0 and STATUS.MD_CMD_BUSY read 1 until it ends.
Requests that run meanwhile are served and can bring lines back into the
cache, so for a complete clean you stop traffic and wait for STATUS.IDLE
before you start it. Firmware runs it before the block is powered down.

The command ends whatever the cache holds, because every dirty line is
either written or dropped:

- A write-back whose parent has left the cache, such as a key ID line whose
  leaf counter line was written back or evicted before it, fetches the
  parent from DRAM and checks it as a walk does, and then goes on as usual.
  If the parent fails its MAC check, or its read fails twice on AXI, the
  record and lockdown that the error table gives follow, and the line is
  dropped without being written.
- A line whose write-back fails twice on AXI is dropped with a memory write
  record (class 8), and the regions it covers are locked down.
- A dirty line of a locked region is written back or dropped as Locked
  regions and key IDs gives.

Because a cached metadata line is trusted, a change to DRAM is found only
when the changed line is next read from DRAM. To test a DRAM fault, you
write the data, run a clean-and-invalidate with no other traffic and wait
for it to end, change DRAM through the memory model, and then access the
line. Data lines are not cached in the block, so a change to a data line
is found at its next read without the command.

.. list-table::
   :header-rows: 1

   * - Change in DRAM
     - Found at
     - Class
   * - data line, or a data line replayed with its data MAC (integrity
       mode)
     - the next read of the line
     - data MAC (4)
   * - data line (encrypt-only mode)
     - never, the read returns wrong plaintext
     - none
   * - data MAC word (integrity mode)
     - the next read of its line
     - data MAC (4)
   * - leaf counter line or leaf MAC word, or both replayed
     - the next read or write of the page
     - tree MAC (5)
   * - key ID line
     - the next write to the page
     - tree MAC (5)
   * - node, or a node replayed with the lines below it
     - the next access below it
     - tree MAC (5)

Order where memory protection work meets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Where requests meet
     - Outcome
   * - one data line
     - Requests are served one at a time in the line's order. Each write
       raises the minor counter by one, and a read uses the counter of the
       last write ordered before it
   * - lines of one page (one leaf counter line and one key ID line)
     - Counter operations complete in arrival order, and operations that
       arrive in the same cycle in tracker index order. Each line has its
       own minor counter and key ID field, so the values do not depend on
       that order. The order of their crypto requests and memory writes is
       free
   * - lines of different pages
     - Counter operations proceed independently, in any order
   * - lines of one data MAC line, pages of one leaf MAC line, children of
       one node
     - Each update changes only its own word or counter. The order is free
   * - one metadata line needed by several requests
     - The line is fetched and checked once. Every waiting request gets the
       same outcome, and on a failure each of them fails
   * - one metadata line written back again
     - The second write is issued only after the first one's BRESP, as the
       AXI write order gives
   * - the crypto engine
     - One request per cycle. Which request goes first is free
   * - a region initialization and requests to the region
     - A request ordered before the region became initializing is served
       in the old mode, and the initialization waits for it. A request that
       arrives within a few cycles of the START write can fall on either
       side, so a test must accept both outcomes
   * - a region initialization and a clean-and-invalidate
     - Both can run at the same time, in any order
   * - a lockdown and requests in flight
     - A request ordered before the lockdown is served or fails by its own
       checks. A request ordered after it is refused, or served as a locked
       region's WriteBack or Evict
   * - a lockdown after an uncorrectable metadata tag and metadata accesses
     - Ordered by entry into the metadata cache pipeline, as Failures in
       memory protection gives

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
     - [0] INIT_DONE, [1] IDLE (no request, snoop, memory access, walk,
       metadata write-back, initialization, clean-and-invalidate or
       recovery sequence in flight. The scrubber's reads and corrections of
       the filter do not count, nor do messages held in a port: a request
       waiting for a slot of the retry queue, queued Retry or CreditGrant
       messages, a Comp, CompData beat or snoop waiting for a credit after
       its tracker has retired, and agent answers in the input buffers),
       [2] IRQ, [3] INIT_BUSY (a region initialization is running),
       [4] MD_CMD_BUSY (a metadata clean-and-invalidate is running)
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
   * - 0x038
     - FLUSH_TIMEOUT
     - RW
     - 0x100000
     - [23:0] cycles a core may take from SnpFlushAll to FlushDone in the
       recovery sequence, 0 disables the timeout
   * - 0x03C
     - FENCED
     - RO
     - 0
     - [3:0] bit ``c`` is set while core ``c`` is fenced
   * - 0x040, 0x044
     - KEYID_LOCK_LO, KEYID_LOCK_HI
     - RW1C
     - 0
     - key IDs 31 to 0 and 63 to 32 locked down. Writing 1 unlocks
   * - 0x048, 0x04C
     - REGION_LOCK_LO, REGION_LOCK_HI
     - RO
     - 0
     - regions 31 to 0 and 63 to 32 locked down. A bit clears when the
       region's initialization completes
   * - 0x050, 0x054
     - KEYID_POLICY_LO, KEYID_POLICY_HI
     - RW
     - 0
     - a data MAC error locks down the key ID
   * - 0x058
     - REGION_INIT
     - RW
     - 0
     - [5:0] REGION, [9:8] MODE, [31] START. Writing START as 1 starts an
       initialization of REGION in MODE when none is running and MODE is
       not 3, and any other write is ignored. Reads return the REGION and
       MODE of the last initialization started, and in [31] whether an
       initialization is running
   * - 0x05C
     - MD_CMD
     - RW
     - 0
     - [0] CLEAN_INV. Writing 1 starts a metadata clean-and-invalidate when
       none is running. Reads 1 while one runs
   * - 0x100 + 4w (w = 0 to 3)
     - REGION_MODE_w
     - RO
     - 0
     - two bits per region, region 16w + i at bits [2i+1:2i]: 0 plaintext,
       1 encrypt-only, 2 integrity. The mode in force, which changes when
       an initialization of the region completes
   * - 0x110, 0x114
     - REGION_INIT_LO, REGION_INIT_HI
     - RO
     - 0
     - regions 31 to 0 and 63 to 32 initializing
   * - 0x200 + 4r (r = 0 to 63)
     - EPOCH_r
     - RO
     - 0
     - [15:0] epoch of region ``r``
   * - 0x300 + 8n (n = 0 to 7)
     - ROOT_LO_n
     - RO
     - 0
     - [31:0] root counter ``n`` bits 31 to 0
   * - 0x304 + 8n
     - ROOT_HI_n
     - RO
     - 0
     - [23:0] root counter ``n`` bits 55 to 32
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
   * - 0x500 + 4e (e = 0 to 28)
     - EVT_e
     - RW
     - 0
     - [31:0] count of event ``e``, saturating. Any write clears it
   * - 0x5FC
     - EVT_CLEAR
     - RW
     - 0
     - [0] ALL. Writing 1 clears every event counter. Reads 0

Error classes are 1 correctable (never recorded), 2 filter uncorrectable, 3 metadata
uncorrectable, 4 data MAC, 5 tree MAC, 6 ownership, 7 memory read, 8 memory
write, 9 snoop timeout, 10 protocol and 11 initialization refused.

Event counters
~~~~~~~~~~~~~~

The block counts the events in the table below in 32-bit counters, which
you read at EVT_e. Every occurrence counts, so several in one cycle (on
different ports, for example) add several. A counter stops at 0xFFFFFFFF
instead of wrapping. Any write to EVT_e clears that counter, and writing 1
to EVT_CLEAR bit 0 clears all of them. Reset clears every counter.

The counters run two cycles behind the events. A read includes every event
seen at least two cycles before its setup phase. A clear takes effect at the
end of the write's access phase, and the events of the cycle before the
access phase are lost with it. Events from the access phase on are counted.

After all traffic has completed, REQ_ACCEPTED_p plus RETRY_p equals the
number of requests that port ``p`` sent.

.. list-table::
   :header-rows: 1

   * - Event
     - Name
     - What counts
   * - 0 to 5
     - REQ_ACCEPTED_p
     - requests of port ``p`` taken to be served, which are those not
       answered with Retry
   * - 6 to 11
     - RETRY_p
     - Retry responses sent to port ``p``
   * - 12
     - CREDIT_GRANT
     - CreditGrant responses sent to any port
   * - 13
     - SNOOP
     - snoop messages sent to the cores
   * - 14
     - FORWARD
     - SnpResp messages received with ``fwd`` set
   * - 15
     - MEM_READ
     - AXI read bursts at addresses below MD_BASE, counted at the AR
       handshake
   * - 16
     - MEM_WRITE
     - AXI write bursts at addresses below MD_BASE, counted at the AW
       handshake
   * - 17
     - MD_READ
     - AXI read bursts at or above MD_BASE
   * - 18
     - MD_WRITE
     - AXI write bursts at or above MD_BASE
   * - 19
     - MD_HIT
     - metadata operations of the counter serializer that found their line in the cache, counted once per operation at its first lookup
   * - 20
     - MD_MISS
     - metadata operations of the counter serializer that did not, because the line was fetched, zeroed or already being fetched
   * - 21
     - MD_WRITEBACK
     - metadata lines written back to memory (each line once, whatever AXI retries it needs)
   * - 22
     - WALK
     - fetches of a leaf, key ID line or node started for a serializer operation
   * - 23
     - CTR_INCR
     - minor counter increments taken by the counter serializer, one for
       each data write in an encrypted region, including the increment of a
       write that then fails. The writes of a page re-encryption take none
   * - 24
     - REENCRYPT
     - page re-encryptions
   * - 25
     - DATA_MAC_FAIL
     - data MAC mismatches of reads and of page re-encryption lines that
       make a data MAC report, one per mismatch, also where error records
       merge them or the report finds every record in use
   * - 26
     - TREE_MAC_FAIL
     - MAC mismatches of leaf counter lines, key ID lines and nodes
   * - 27
     - POISON
     - poisoned lines sent on the home data channel of any port, one per
       line
   * - 28
     - RECOVERY
     - recovery sequences

Not in this release
-------------------

These parts of the design are not built in this release:

.. list-table::
   :header-rows: 1

   * - Feature
     - What this release does instead
   * - an event for refused requests
     - a request refused for a lock or an initialization counts as accepted
       and has no event of its own
