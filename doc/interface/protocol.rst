Ring and home protocol
======================

Every line of memory has one home, the node whose memory holds it (PA[13:12]
in the ring build). The home serializes every transaction on its lines and
keeps a snoop filter with the nodes that may hold each line. Requests go from
a requester agent to the home, snoops go from the home to nodes, and the
answers (data, grants, retries, completions, snoop responses and writebacks)
travel in the response class. There is no completion acknowledgment from the
requester. The rules in this section replace it.

Agents and transaction numbers
------------------------------

Each node has two requester agents and one home. The cache agent (``requester``
= ``{io: 0, node}``) sends RdShared, RdUnique and Upgrade for misses of the
shared cache and WB for its dirty victims. It also receives snoops, which its
snoop handler answers. The I/O agent (``requester`` = ``{io: 1, node}``) sends
RdOnce, WrFull and WrPtl for the I/O coherence port. It has no cache, so it is
never snooped.

``txn`` names the requester's transaction. It is the miss tracker index for
the cache agent (0 to 63) and the I/O tracker index for the I/O agent. The
home copies ``requester`` and ``txn`` from a request into every answer to it,
and the receiving node steers the answer to that agent and tracker.

``home_txn`` names a home tracker (0 to 63, 0 to 15 at the layout size). The
home puts it in every snoop, and the snooped node copies it into its snoop
response, which the home steers to that tracker.

A node has at most one request in flight per line from each agent. A message
whose source and destination node are equal goes through the router and never
enters the ring, and every rule below applies to it unchanged.

Messages
--------

.. list-table::
   :header-rows: 1

   * - Message
     - ``msg_type``
     - Class
     - From, to
     - Data flits
   * - RdShared
     - ``MSG_RD_SHARED`` (0x01)
     - request
     - cache agent, home
     - 0
   * - RdUnique
     - ``MSG_RD_UNIQUE`` (0x02)
     - request
     - cache agent, home
     - 0
   * - Upgrade
     - ``MSG_UPGRADE`` (0x03)
     - request
     - cache agent, home
     - 0
   * - RdOnce
     - ``MSG_RD_ONCE`` (0x04)
     - request
     - I/O agent, home
     - 0
   * - WrFull
     - ``MSG_WR_FULL`` (0x05)
     - request
     - I/O agent, home
     - 2
   * - WrPtl
     - ``MSG_WR_PTL`` (0x06)
     - request
     - I/O agent, home
     - 2
   * - SnpShared
     - ``MSG_SNP_SHARED`` (0x08)
     - snoop
     - home, cache agent
     - 0
   * - SnpInv
     - ``MSG_SNP_INV`` (0x09)
     - snoop
     - home, cache agent
     - 0
   * - Data
     - ``MSG_DATA`` (0x10)
     - response
     - home, requester
     - 2
   * - GrantE
     - ``MSG_GRANT_E`` (0x11)
     - response
     - home, cache agent
     - 0
   * - Retry
     - ``MSG_RETRY`` (0x12)
     - response
     - home, requester
     - 0
   * - Comp
     - ``MSG_COMP`` (0x13)
     - response
     - home, requester
     - 0
   * - SnpRsp
     - ``MSG_SNP_RSP`` (0x14)
     - response
     - cache agent, home
     - 0 or 2
   * - WB
     - ``MSG_WB`` (0x15)
     - response
     - cache agent, home
     - 2

A message with data is one header flit and two data flits, low beat first. The
header is ``msg_hdr_t``. A field marked unused in the table below is sent as
zero and ignored on receipt. ``src_node``, ``dst_node``, ``msg_type`` and
``addr`` are used by every message.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - RdShared, RdUnique, Upgrade
     - RdOnce, WrFull, WrPtl
     - SnpShared, SnpInv
     - Data, GrantE, Retry, Comp
     - SnpRsp
     - WB
   * - ``requester``
     - 3
     - sender
     - sender
     - unused
     - copied from the request
     - unused
     - unused
   * - ``txn``
     - 7
     - miss tracker
     - I/O tracker
     - unused
     - copied from the request
     - unused
     - unused
   * - ``home_txn``
     - 7
     - unused
     - unused
     - home tracker
     - unused
     - copied from the snoop
     - unused
   * - ``wb_count``
     - 8
     - writebacks sent to this home
     - unused
     - unused
     - unused
     - unused
     - number of this writeback
   * - ``retry_count``
     - 4
     - Retries this request has had
     - Retries this request has had
     - unused
     - unused
     - unused
     - unused
   * - ``victim0``, ``victim1``
     - 2 x 41
     - clean victims of this home
     - unused
     - unused
     - unused
     - unused
     - unused
   * - ``byte_mask``
     - 64
     - unused
     - bytes written (WrPtl only)
     - unused
     - unused
     - unused
     - unused
   * - ``poison``
     - 2
     - unused
     - per beat (writes)
     - unused
     - per beat (Data)
     - per beat (with data)
     - per beat
   * - ``reserved``
     - 1
     - resend of a reserved request
     - resend of a reserved request
     - unused
     - reservation held (Retry)
     - unused
     - unused
   * - ``state``
     - 2
     - unused
     - unused
     - unused
     - granted state (Data, GrantE)
     - sender's state after the snoop
     - unused
   * - ``has_data``
     - 1
     - 0
     - 1 for writes
     - 0
     - 1 for Data
     - 1 with dirty data
     - 1
   * - ``error``
     - 1
     - unused
     - unused
     - unused
     - failed request (Data, Comp)
     - unused
     - unused

The header fields are packed into the low 231 bits (``HDR_BITS``) of the
header flit as below, and flit bits 255 to 231 are zero.

.. list-table::
   :header-rows: 1

   * - Flit bits
     - Field
     - Layout
   * - 230:226
     - ``msg_type``
     - ``msg_type_e`` value from the table of messages
   * - 225:224
     - ``src_node``
     - Sending node
   * - 223:222
     - ``dst_node``
     - Destination node
   * - 221:219
     - ``requester``
     - ``io`` in bit 221, node in bits 220:219
   * - 218:212
     - ``txn``
     - as in the table above
   * - 211:205
     - ``home_txn``
     - as in the table above
   * - 204:165
     - ``addr``
     - Line address, PA[45:6]
   * - 164:157
     - ``wb_count``
     - as in the table above
   * - 156:153
     - ``retry_count``
     - as in the table above
   * - 152:112
     - ``victim0``
     - Valid in bit 152, line address in bits 151:112
   * - 111:71
     - ``victim1``
     - Valid in bit 111, line address in bits 110:71
   * - 70:7
     - ``byte_mask``
     - Bit 7 + n covers byte n of the line
   * - 6:5
     - ``poison``
     - Bit 5 for the low beat, bit 6 for the high beat
   * - 4
     - ``reserved``
     - as in the table above
   * - 3:2
     - ``state``
     - ``state_e`` value
   * - 1
     - ``has_data``
     - as in the table above
   * - 0
     - ``error``
     - as in the table above

Data grants ``STATE_S``, ``STATE_E`` or ``STATE_M`` to the cache agent and
``STATE_I`` to the I/O agent (RdOnce keeps no copy). GrantE always carries
``STATE_E``. A SnpRsp carries ``STATE_S`` or ``STATE_I``, and it carries data
only when the sender's copy was dirty.

Node-level states
-----------------

The cache agent keeps one node-level state per line in the directory word of
the shared cache, for the node as a whole (array and cores).

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Data relative to memory
   * - I
     - No copy in the array or any core
     - unused
   * - S
     - Read-only copy, other nodes may hold S
     - clean
   * - E
     - Only copy, writable, a core may have modified it without telling the
       node
     - clean in the array, possibly dirty in a core
   * - M
     - Only copy, writable
     - dirty

A node moves E to M on a core's write without a message. A clean line leaves a
node with a clean-victim address in a later request header, or with no message
at all when that address is lost (see Clean victims), and a dirty line leaves
with WB.

Snoop filter
------------

The home's filter holds an entry for each line of this home that any node may
hold. An entry holds the line's tag, a presence bit per node (the home's own
node included), an owner field (valid and node) and SECDED over all of them.
While the owner is valid, the presence bits show the owner alone. Presence
bits without an owner may be stale, because clean lines can leave a node
unreported. The filter is a superset of the holders: every node that holds the
line in S, E or M has its presence bit set, and a node in E or M is the owner.

.. list-table::
   :header-rows: 1

   * - Quantity
     - ``SIZE_FULL``
     - ``SIZE_LAYOUT``
   * - Sets, ways
     - 1024, 64
     - 128, 64
   * - Banks (by set)
     - 4
     - 4
   * - Overflow entries per bank
     - 16
     - 16
   * - Set index
     - PA[17:14], PA[11:6]
     - PA[14], PA[11:6]

A filter set covers exactly the four cache sets, one per node, that can hold
its lines, so its 64 ways are enough whenever the entries are exact. An entry
is briefly in excess while a victim's WB or clean-victim address is on its way
to the home. A new entry whose set is full takes a place in the overflow
buffer of its bank, which is searched on every lookup together with the set.
When a way of that set is freed, the oldest overflow entry of the set moves
into it before any new entry is allocated there. Only when the overflow buffer
of the bank is also full does the home evict an entry of the set (see Filter
eviction).

Normal operation
----------------

A miss to a line that no other node holds costs a request and a Data, and no
snoop. The home reads memory and grants E to RdShared and RdUnique.

When other nodes hold the line, the home snoops them. RdShared sends SnpShared
to the owner, if there is one. RdUnique and Upgrade send SnpInv to every other
node whose presence bit is set. The home waits for every snoop response, then
writes the filter entry and sends the grant. Dirty data from a snoop response
goes to the requester through the home. The home writes it to memory, except
when it hands the line on in M.

A cache agent sends WB for every dirty line that it drops. The home writes the
data to memory and clears the node from the filter.

The I/O agent reads with RdOnce, which snoops only an owner, with SnpShared.
WrFull and WrPtl invalidate every node whose presence bit is set, write memory
and answer Comp.

Protocol rules
--------------

Serialization and retry
~~~~~~~~~~~~~~~~~~~~~~~

A line is busy at the home while a home tracker, a writeback slot or a filter
eviction holds it. The home answers Retry to every request for a busy line and
never queues one behind another. It also answers Retry when it has no free
home tracker. Requests are taken from the home's inputs (two ring directions
and the local router) in an order that is free. A home that has no response
slot for a Retry leaves the request in its input until it has one.

Every request carries its own retry count, the number of Retries that this
request has received, saturating at 15. A requester never shares a count
between requests. It resends a retried request after the backoff set by
register (``retry_backoff`` cycles), and resends a reserved request ahead of
its other resends.

Reservations
~~~~~~~~~~~~

When the home retries a request whose ``retry_count`` is at least the limit
(register ``retry_limit``, default 4), and the requester agent holds no
reservation at this home, the home takes a reservation for that agent, line
and ``txn``. It sets one home tracker aside for it and answers Retry with
``reserved`` = 1. The home holds at most one reservation per requester agent
(four cache agents and four I/O agents), so at most eight trackers are set
aside. The requester marks its resends of that request with ``reserved`` = 1.

Reservations for one line are granted in the order they were taken. While a
line has reservations, the home accepts a request for it only from the agent
whose reservation is the oldest, and retries every other request for it. A
reserved request that finds the line busy is retried with ``reserved`` = 1 and
keeps its reservation. When the reserved request is accepted, the reservation
is released into its tracker.

A reserved request is therefore granted after at most eight other
transactions on its line: the one in progress when the reservation was taken
and one for each older reservation. Each of them ends, because a busy line
never waits for a request.

No snoop of the requester
~~~~~~~~~~~~~~~~~~~~~~~~~

The home never snoops the node whose cache agent made the request, even when
the filter shows it as a holder. An I/O request is not a cache request, so the
home does snoop its own node's cache agent when the filter says so.

An Upgrade from a node that the filter shows as a sharer without an owner is
answered with GrantE. Any other Upgrade is served as RdUnique and answered with
Data, because the requester may no longer hold the line.

Held snoops
~~~~~~~~~~~

A snoop that reaches a node whose miss tracker for that line is in Sent (the
request sent, no Data, GrantE, Comp or Retry yet) or in Fill (the answer
received, the tracker not yet complete) is held in the tracker. The tracker
answers it when the fill completes, including the core's fill
acknowledgment, from the new state. A snoop that arrives after the tracker
completed, with the acknowledgment still open, finds the line in the cache,
and any core snoop that it needs waits for the acknowledgment. If a Retry arrives instead, the tracker
answers the held snoop at once from the node state at that moment, then backs
off. Because a busy line is always retried, every such wait ends. A tracker
holds at most one snoop, because the home sends a node at most one snoop per
transaction and starts the next transaction on the line only after every
response of the last.

A tracker whose node copy was invalidated by a snoop while it backed off
resends its Upgrade as RdUnique.

Writeback numbering and the home's wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each node numbers the WBs it sends to each home with an 8-bit counter per
home, kept in always-on logic and reset only by ``rst``. Sending a WB
increments the counter, and the WB carries the new value in ``wb_count``.
Every request of the cache agent carries the counter's value for its home. A
WB that a snoop cancels before it is sent gets no number.

The home keeps, per node, an 8-bit count of WBs received (taken into a
writeback slot or merged into a home tracker). When the filter shows the
requester as present, as owner or not, the home tracker waits until the
received count has reached the request's ``wb_count`` before it reads memory
or sends a grant. The owner's case covers a dirty eviction followed by a read.
The sharer's case covers the WB that a node sends after a directory error,
when it cannot know whether it was the owner, and which its next request for
the line can overtake. With ``d`` = (``wb_count`` - received) modulo 256, the
tracker waits while ``d`` is between 1 and 127, and proceeds when ``d`` is 0
or at least 128.

The comparison is exact while the received count trails the request's count
by at most 127 and leads it by at most 127:

- A trailing WB was sent before the request and is still on its way. The
  response-class slots between a node and a home (at most two ring hops, the
  router and the home's writeback input) must hold fewer than 128 messages.
- A leading WB was sent after the request and received before the home looked
  at the request. A node never sends a WB to a home whose number is 128 or
  more above the ``wb_count`` of any of its requests to that home that has no
  answer yet. The sender stops sending WBs to that home until the answer
  arrives, which cannot deadlock, because no answer waits for a WB that has
  not been sent (a snoop that meets an unsent WB takes its data).

A home that checks a WB's ``wb_count`` against its received count plus one
logs a mismatch as a protocol error.

A snoop response travels behind every WB that its node sent earlier to the
same home, so a home that receives a response from the owner has received its
WB, if any.

Writeback slots and merging
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A WB for an idle line takes a writeback slot, which holds the line busy until
the filter update and the memory write are queued. WBs never wait for a home
tracker. A WB that finds every slot full, or its line held by another slot,
waits in the home's response input. Slots are freed by the memory write queue
alone, so this wait ends.

A WB for a line busy with a home tracker is merged into that tracker. If the
tracker's filter read shows the sender as owner, the tracker uses the WB data
in place of memory data and queues the memory write itself, or hands the line
on in M. In either case the sender is recorded as no longer present.

The home writes WB data, and uses SnpRsp data, only from the node that the
filter shows as owner, or from any node while the owner is unknown after a
filter error. Data from any other node is dropped, and its WB is still
counted.

Writeback buffer
~~~~~~~~~~~~~~~~

A snoop that hits a writeback buffer entry whose WB has not been sent takes
the data from the entry, cancels the WB and answers SnpRsp with the data and
``STATE_I``. An entry is freed when its WB is sent, and from then on the node
holds nothing for that line.

While a writeback buffer entry holds a line, the node sends no request for
that line. Its WB is therefore sent before any later request for the line.

Clean victims
~~~~~~~~~~~~~

A node that drops a clean line reports its address to the line's home in
``victim0`` or ``victim1`` of a later request to that home. The victim of a
miss always belongs to the miss's home, because the home bits lie in the cache
set index.

- If the victim's node state is S or E and no core-valid bit is set, the
  request of the miss carries the address itself. The node invalidates the
  victim's tag while the request is on its way and holds core requests for the
  victim until then.
- Otherwise the node back-invalidates the cores. If a core returns dirty data
  or the node state is M, the line goes to the writeback buffer. If not, the
  address is queued for the home after every core has acknowledged and the tag
  is invalid.

The node keeps a queue of four addresses per home. The next request to that
home (including a resend) carries up to two of them, oldest first, after the
miss's own victim. An address leaves the queue when it is sent. A queued
address is dropped if the node requests that line before it is sent, and the
oldest address is dropped when a fifth is queued. A dropped address leaves a
stale presence bit, which costs a snoop later and is never wrong.

The home applies each victim address on receipt, before the request itself and
even if it retries the request. If the line is idle and the entry shows the
sender, it clears the sender's presence bit and the owner if the sender is the
owner. An address for a busy line is ignored.

I/O writes and Comp
~~~~~~~~~~~~~~~~~~~

WrFull and WrPtl invalidate every holder. The home sends SnpInv to every node
whose presence bit is set (the I/O agent's own node included), and sends Comp
only after every snoop response has arrived and the memory write is queued.
The memory port orders a later read of the line after a queued write, so any
read that the home serializes after the write returns the new data. The I/O
port sends a write only after the Comp of every earlier write with the same
AXI ID, so writes with one ID become visible in order.

WrFull drops any dirty data returned, because it replaces the whole line. For
WrPtl with dirty data from the owner (SnpRsp or a merged WB), the home merges
the written bytes into that line and writes the whole line. Otherwise it
writes the bytes with ``byte_mask``. A merged beat is poisoned if the write
poisons it, or if the owner's beat was poisoned and the mask does not cover
the whole beat.

Home table
----------

"Present" means the filter's presence bits other than the requester's own. A
request from a node whose own presence bit is set first waits for the
writeback count, then proceeds by the row for its filter entry (H2, H5, H6 or
H8), with a merged WB's data in place of memory. Every accepted request takes
a home tracker, which holds the line busy until the grant, Comp or Data is
sent. The tracker writes the filter entry before it sends the grant.

.. list-table::
   :header-rows: 1
   :widths: 6 14 16 14 30 20

   * - Row
     - Line at home
     - Filter entry
     - Incoming
     - Actions and messages sent
     - Next state
   * - H1
     - idle
     - none, or no one present
     - RdShared from N
     - read memory, Data E
     - owner N, present N
   * - H2
     - idle
     - others present, no owner
     - RdShared from N
     - read memory, Data S
     - present adds N
   * - H3
     - idle
     - owner O (not N)
     - RdShared from N
     - SnpShared to O. Dirty data from the response or a merged WB is
       written to memory and sent, otherwise memory is read. Data S if O
       answered S or another node is present, else Data E
     - present N, and O if it answered S. Owner N on Data E, else none
   * - H4
     - idle
     - none, or no one present
     - RdUnique from N
     - read memory, Data E
     - owner N, present N
   * - H5
     - idle
     - others present, no owner
     - RdUnique from N
     - SnpInv to every present node, read memory, Data E after every
       response
     - owner N, present N
   * - H6
     - idle
     - owner N (the requester)
     - any request from N
     - wait for the writeback count. RdShared: Data E, and merged data is
       written to memory. RdUnique or Upgrade: Data M with merged data and no
       memory write, otherwise read memory, Data E
     - owner N, present N
   * - H7
     - idle
     - owner O (not N)
     - RdUnique from N
     - SnpInv to O. Dirty data in the response or a merged WB: Data M with
       it, no memory write. Otherwise read memory, Data E
     - owner N, present N
   * - H8
     - idle
     - N present, no owner
     - Upgrade from N
     - SnpInv to every other present node, GrantE after every response
     - owner N, present N
   * - H9
     - idle
     - N not present, or owner not N
     - Upgrade from N
     - served as RdUnique (H4, H5 or H7), answered with Data
     - owner N, present N
   * - H10
     - idle
     - no owner
     - RdOnce
     - read memory, Data I
     - unchanged
   * - H11
     - idle
     - owner O
     - RdOnce
     - SnpShared to O. Data in the response or a merged WB: write memory,
       Data I with it. Otherwise read memory, Data I
     - no owner, O present only if it answered S
   * - H12
     - idle
     - any
     - WrFull
     - SnpInv to every present node, drop returned data, queue the full
       write, then Comp
     - entry removed
   * - H13
     - idle
     - any
     - WrPtl
     - SnpInv to every present node. Dirty data from the owner: merge the
       bytes, queue a full write. Otherwise queue a masked write. Then Comp
     - entry removed
   * - H14
     - busy, or reserved for another agent
     - any
     - any request
     - apply the victim addresses of idle lines, Retry (rule on
       reservations for ``reserved``)
     - unchanged
   * - H15
     - idle, no free home tracker
     - any
     - any request
     - apply victim addresses, Retry
     - unchanged
   * - H16
     - idle
     - owner N
     - WB from N
     - count, writeback slot: queue the memory write, remove N
     - entry removed
   * - H17
     - idle
     - N not owner, or no entry
     - WB from N
     - count, drop the data, clear N's presence bit
     - unchanged apart from N
   * - H18
     - busy with a home tracker
     - any
     - WB from N
     - count, merge into the tracker (rule on merging)
     - set by the tracker
   * - H19
     - busy with a writeback slot
     - any
     - WB
     - waits in the response input until the slot is freed
     - unchanged
   * - H20
     - busy with a tracker that snooped N
     - any
     - SnpRsp from N
     - record N's state, keep its data if N is the owner (or the owner is
       unknown), continue when every response is in
     - set by the tracker
   * - H21
     - any other
     - any
     - SnpRsp
     - protocol error, consumed
     - unchanged
   * - H22
     - idle, reserved for the sender's agent
     - any
     - that agent's reserved request
     - accepted with the set-aside tracker, as H1 to H13
     - as H1 to H13

A tracker waiting for snoop responses may read memory in parallel when the
data cannot come from a response (H5, H8), and must read memory only after the
count is reached when it waits for one. Data from a merged WB or a dirty snoop
response replaces memory data in every row. The home drops a request type that
the agent must not send (RdOnce, WrFull or WrPtl from a cache agent, or
RdShared, RdUnique or Upgrade from an I/O agent) and a request whose line
belongs to another home, and answers either with Comp, ``error`` = 1, as a
logged protocol error.

Filter eviction
~~~~~~~~~~~~~~~

A tracker that needs a new entry in a full set with a full overflow bank
evicts one entry of that set, chosen by a rotating pointer per filter bank.
One home tracker is kept for evictions. The new entry takes the evicted way in
the same decision, and the eviction runs on the kept tracker in parallel with
the request. It sends SnpInv to every present node of the evicted line,
merges a WB that arrives for it, writes dirty data to memory and then frees
the line. The evicted line stays busy until the eviction ends, so no request
for it sees the filter without its entry. If the chosen entry's line is busy
or reserved, the request is retried and the pointer moves on to the next way.

Requester tables
----------------

Cache agent tracker
~~~~~~~~~~~~~~~~~~~

One miss tracker exists per line in flight. It sends its request at
allocation, in parallel with the victim handling of the miss.

.. list-table::
   :header-rows: 1
   :widths: 6 14 22 38 14

   * - Row
     - Tracker state
     - Event
     - Actions and messages sent
     - Next state
   * - T1
     - none
     - core RdShared, node I
     - RdShared
     - Sent
   * - T2
     - none
     - core RdUnique or Upgrade, node I
     - RdUnique
     - Sent
   * - T3
     - none
     - core RdUnique or Upgrade, node S
     - Upgrade
     - Sent
   * - T4
     - Sent
     - Data with state g
     - fill the array and the core, node state g
     - Fill
   * - T5
     - Sent
     - GrantE
     - node state E, the core is granted its write
     - Fill
   * - T6
     - Sent
     - Retry
     - latch ``reserved``, answer the held snoop now from the node state
     - Backoff
   * - T7
     - Sent or Fill
     - snoop, none held
     - hold the snoop
     - unchanged
   * - T8
     - Sent
     - Comp with ``error`` = 1
     - complete the core request with an error, answer the held snoop
     - none
   * - T9
     - Backoff
     - backoff expired and no snoop bound to the tracker (reserved first)
     - resend with ``retry_count`` plus one, the current ``wb_count``,
       queued victims and ``reserved``. An Upgrade whose node copy is gone is
       resent as RdUnique
     - Sent
   * - T10
     - Backoff
     - snoop
     - answered at once by the snoop handler
     - Backoff
   * - T11
     - Fill
     - core fill acknowledgment
     - answer the held snoop from the new node state
     - none
   * - T12
     - any
     - Data, GrantE, Retry or Comp not expected, a second snoop held
     - protocol error, message consumed
     - unchanged

I/O agent tracker
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 14 22 38 14

   * - Row
     - Tracker state
     - Event
     - Actions and messages sent
     - Next state
   * - I1
     - none
     - AXI read or write (one line)
     - RdOnce, WrFull (every byte of the line written) or WrPtl, writes with
       their data, after the Comp of every earlier write with the same ID
     - Sent
   * - I2
     - Sent
     - Data (RdOnce) or Comp (writes)
     - return the data or the write response, SLVERR on poison or ``error``
     - none
   * - I3
     - Sent
     - Retry
     - latch ``reserved``
     - Backoff
   * - I4
     - Backoff
     - backoff expired
     - resend, with its data for writes
     - Sent
   * - I5
     - any
     - message not expected
     - protocol error, message consumed
     - unchanged

Snoop handler table
-------------------

The snoop handler answers from the node state, the miss tracker for the line
and the writeback buffer. A victim being back-invalidated, or a line under
directory error recovery, makes the snoop wait until that step ends. Both end
without help from the ring, and the snoop is then answered from the rows
below. Snoop data is always dirty data, and every answer is SnpRsp to the
home.

.. list-table::
   :header-rows: 1
   :widths: 6 10 12 14 12 30 10

   * - Row
     - Node state
     - Tracker
     - Writeback buffer
     - Snoop
     - Response
     - Next state
   * - S1
     - any
     - Sent or Fill
     - none
     - any
     - held (T7)
     - unchanged
   * - S2
     - I
     - none or Backoff
     - none
     - any
     - SnpRsp I
     - I
   * - S3
     - I
     - none
     - entry not sent
     - any
     - SnpRsp I with the entry's data, WB cancelled, entry freed
     - I
   * - S4
     - S
     - none or Backoff
     - none
     - SnpShared
     - SnpRsp S
     - S
   * - S5
     - S
     - none or Backoff
     - none
     - SnpInv
     - back-invalidate the cores, SnpRsp I
     - I
   * - S6
     - E
     - none
     - none
     - SnpShared
     - snoop the owning core, SnpRsp S, with data if the core's copy was
       dirty
     - S
   * - S7
     - E
     - none
     - none
     - SnpInv
     - back-invalidate the cores, SnpRsp I, with data if a core's copy was
       dirty
     - I
   * - S8
     - M
     - none
     - none
     - SnpShared
     - collect a core's dirty copy, SnpRsp S with data
     - S
   * - S9
     - M
     - none
     - none
     - SnpInv
     - back-invalidate the cores, SnpRsp I with data
     - I

A line with a writeback buffer entry has no tracker and node state I, and a
line with a tracker in Sent or Fill has no writeback buffer entry, so the
table has no other combinations. Snoops to different lines are answered in any
order. Snoops to one line cannot overlap, because the home sends the next
only after the response to the last.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - Two requests for one line at its home, any agents
     - The first taken from the home's inputs is served, the other is retried.
       Which is first is free.
   * - Upgrades of one line from two sharers, crossing on the ring
     - The first is served and sends SnpInv to the second node, which holds
       it. The second Upgrade is retried, its node answers the held snoop
       with SnpRsp I and resends as RdUnique. The first gets GrantE.
   * - Snoop at a requester before its Data
     - Held until the fill and the core's acknowledgment, then answered
       from the granted state.
   * - Snoop at a requester whose request will be retried
     - Held until the Retry, then answered from the state at that moment.
   * - WB and a request for the same line from the same node
     - The WB is sent first. If it arrives first, the request finds the line
       busy or the node removed. If the request arrives first, it waits for
       the count and the WB merges into it.
   * - WB and a transaction that snoops its node
     - The WB arrives before the snoop response and merges (H18).
   * - Snoop and an unsent WB
     - The snoop takes the data and cancels the WB (S3).
   * - Snoop and a victim being back-invalidated
     - The snoop waits for the back-invalidation.
   * - Clean-victim address and a busy line
     - The address is ignored and the presence bit stays stale.
   * - Clean-victim address and a new request for that line by the same node
     - A queued address is dropped. An address already sent is applied first,
       because requests from one node to one home arrive in order.
   * - WB and a writeback slot for the same line
     - The WB waits until the slot is freed (H19).
   * - Filter eviction and requests or WBs for the evicted line
     - Requests are retried, a WB merges into the eviction.
   * - Reservation and other requests for its line
     - Retried until the reserved request is accepted.
   * - Home trackers or writeback slots full
     - Requests are retried, WBs wait in the response input.
   * - Memory write and a later read of one line
     - The read returns the written data (memory port ordering).
   * - I/O writes with one AXI ID
     - Issued one at a time, each after the Comp of the one before.
   * - Snoops, requests and responses of different lines or classes
     - Order free.

Errors on the ring
------------------

Data travels with a poison bit per beat (``poison``) in Data, WrFull, WrPtl,
SnpRsp and WB. A receiver keeps the bit with its beat, the home passes it from
the data's source to its destination unchanged, and the memory port stores it
on ``WUSER`` and returns it on ``RUSER``. A node sets the bit of a WB or
SnpRsp beat from the data array, from its writeback buffer or from
``core_wdata_poison`` of the core that supplied the beat, and a message to the
node's own home keeps it the same way through the router. A memory read error
poisons both beats of the Data and sets ``error``. Poison never changes the
protocol actions.

A filter lookup that corrects a single-bit error proceeds normally and logs
it. A lookup that finds an uncorrectable entry invalidates that entry, logs it
with an interrupt and marks its set as unknown until reset (one bit per set).
In an unknown set, a line without a valid entry may be held by any node, so a
request for it snoops every node as an owner, except the node of a cache
requester (SnpShared for RdShared and RdOnce, SnpInv for the rest). A cache
requester waits for its writeback count as in H6, and data from any node is
used. The entry
that results from the responses is exact. A WB for a line without an entry in
an unknown set is written to memory.

After a directory double-bit error at a node, the line may be dirty but is
never writable. The node back-invalidates every core that may hold it,
collecting any dirty data, then sends the line to its home as WB (with the
collected data or the array's data) and invalidates it. It serves no request
for the line before the WB has been sent, and a snoop meanwhile waits for the
back-invalidation and is then answered from the writeback buffer (S3). The
home writes that WB only if the node is the owner (H17). The node's next
request for the line can overtake the WB, and it waits for it through the
writeback count, because the node's presence bit is still set.

A message that the receiver's state does not expect (tables above, rows H21,
T12 and I5) is logged as a protocol error with an interrupt and consumed.

Cache off as seen on the ring
-----------------------------

Before the cache domain is reset, the node stops taking core requests and lets
the outstanding ones complete, while the cores still answer snoops. It then
flushes every way (WBs for dirty lines, clean lines dropped silently) and
waits until no miss tracker is in flight or holds a snoop, the writeback
buffer is empty (every WB sent), and the snoop handler is idle. Only then does
it hand snoops to the always-on responder and drop ``core_active``. A snoop
that arrives before the handover is answered by the snoop handler. After it,
the responder answers SnpRsp I, which is correct because every WB was sent
before the handover and travels ahead of the response.

Clean lines dropped by the flush, and queued clean-victim addresses, are not
reported, so the home keeps stale presence bits for the node. Each costs one
snoop that the responder answers. The writeback counters keep their values.

When the cache comes back on, a walker invalidates every tag before the
snoop handler takes snoops back from the responder and before the core ports
return credits.

Standalone build
----------------

With ``RING_EN`` = 0 the node is its own home for all memory and has no snoop
filter. Every message is local. The home treats the node's cache agent as a
possible owner of every line:

- A cache request always waits for the writeback count (H6), and is never
  snooped (the cache agent is the requester). RdShared and RdUnique are
  answered with Data E, or Data M with merged WB data to RdUnique. Upgrade is
  answered with GrantE, because a retried Upgrade whose copy was invalidated
  is resent as RdUnique.
- RdOnce sends SnpShared to the cache agent, and WrFull and WrPtl send SnpInv
  to it, then proceed as H11, H12 and H13.
- A WB is always written to memory, and merges into a busy line's tracker as
  H18.
- Requests carry no victim addresses.

Retries, reservations, writeback numbering, held snoops, Comp timing and
cache off are as in the ring build.

Protocol model
--------------

The protocol is checked with a Murphi model (``model/sp_protocol.m``) that
``make model`` runs with rumur. The model holds cache agents, each with a
node-level state, a miss tracker (held snoop included), a writeback buffer
entry and a clean-victim address per line, I/O agents that send RdOnce, WrFull
and WrPtl, and the home with its filter entries, home trackers, writeback
counts and reservations. The network keeps order only per source, destination
and class. A message that the receiver's state does not expect stops the
check with an error.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Check in the model
   * - One writer or many readers
     - Invariant over the node states of every line
   * - Every read returns the last value written in the home's order
     - Every valid copy equals a ghost latest value, updated by each store and
       each I/O write. Data from the home and RdOnce data equal it when sent,
       and a WrPtl merges into it.
   * - The filter is a superset of the holders
     - Invariant, except for a line whose entry a filter error removed, until
       a transaction rebuilds it
   * - A reserved request is granted within a bound
     - Assertion that a line with reservations is granted only to the oldest
       one
   * - No deadlock
     - rumur's check for a state with no enabled rule
   * - No livelock
     - Liveness: from every state, a state with every tracker idle can be
       reached
   * - Writeback counts stay inside the window
     - Invariant on the writebacks in flight per node

The model differs from the design in these ways, to keep the state count
down:

- One home serves every line. A line has at most one home tracker, so
  ``home_txn`` is the line. Two home trackers are shared by the lines, and one
  more is kept for filter evictions.
- A writeback slot, the memory write queue and the memory port act in one
  step. A WB for an idle line updates memory and the filter when it is taken.
- Writeback counts run modulo 5 and the home waits while the request leads
  by 1 or 2 (the design uses 256 and 127). Counts are stored relative to the
  home's received count. A node has at most one WB per line in flight, so the
  node's limit on leading WBs never acts and is not modeled.
- The cores of a node are one flag per line, which decides whether an
  eviction must back-invalidate. A write by a core is a store at node level.
- Data is one bit, toggled by each store and set by WrFull.
- The retry limit is 0, so the first Retry of a request takes a reservation
  when its agent holds none. The ``reserved`` flag is not carried, because the
  home finds a reserved request by its agent and line. Backoff lasts any time.
- Filter capacity and the overflow buffer are not modeled. Any idle line
  with a filter entry can be evicted at any time. One filter error can occur
  per run and removes the entry of one line.
- Directory error recovery at a node is one step.
- The cache and I/O agents of a node have separate channels, which allows
  more orderings than a shared link.
- Cache off, poison, illegal requests and the home's wait for a response slot
  are not modeled.

The full size, four cache nodes with I/O agents at two addresses, does not
finish within five minutes (two cache nodes at two lines already exceed
fifteen million states), so ``make model`` checks the cuts below. Each feature
is checked in at least one of them, but no run combines three or more cache
nodes with a second line or with an I/O agent. The four-node run leaves out
filter evictions and I/O. The ring run with two lines has a single cache
node, so what passes between lines (a clean-victim address carried by the
request for the other line, writeback counts over both lines, home trackers
and reservations shared by them) is checked against the I/O agent rather than
a second cache node. Where I/O is enabled, a run has one I/O agent.

.. list-table::
   :header-rows: 1
   :widths: 16 14 40 14 10

   * - Run
     - Cache nodes, I/O agents, lines
     - Features beyond the base protocol
     - States
     - Seconds
   * - ``ring_nodes``
     - 4, 0, 1
     - none
     - 738,060
     - 76
   * - ``ring_evict``
     - 3, 0, 1
     - filter evictions
     - 191,058
     - 17
   * - ``ring_io``
     - 2, 1, 1
     - filter evictions
     - 465,304
     - 22
   * - ``ring_lines``
     - 1, 1, 2
     - core copies (clean victims reported for the other line)
     - 2,251,845
     - 69
   * - ``ring_errors``
     - 2, 1, 1
     - filter evictions, core copies, directory and filter errors
     - 2,812,612
     - 193
   * - ``standalone``
     - 1, 1, 2
     - standalone home
     - 1,409,338
     - 52
   * - ``io_nodes2`` (``make model-scale``)
     - 2, 1, 1
     - none
     - 139,404
     - 17
   * - ``io_nodes3`` (``make model-scale``)
     - 3, 1, 1
     - none
     - 2,690,184
     - 629
   * - ``full`` (``make model-full``)
     - 4, 1, 2
     - none
     - not finished: 20,160,000 reached, at least 3,478,293 of them still
       queued, when the verifier ran out of its 6 GiB
     - 4,580
   * - ``full_no_io`` (``make model-full-no-io``)
     - 4, 0, 2
     - none
     - not finished: 13,590,000 reached, at least 4,073,298 of them still
       queued, when the verifier ran out of 4 GB with two threads, before the
       limit was 6 GiB
     - 2,845

The base protocol is everything above except the listed features: requests,
snoops, held snoops, retries and reservations, writebacks with their counts
and merges, clean-victim addresses and stores. Every run of ``make model``
checks every property in the table above, liveness included, and finds no
error. The times are wall-clock seconds of the verifier with two threads on a
shared eight-core machine, without the minute or so that generating and
compiling each verifier takes. Each run has a limit of 600 s
(``MODEL_TIMEOUT``), except ``ring_errors``, which has 1,800 s. At a load
average near 30 one run of it was stopped at 600 s in the liveness check that
follows the search, and another finished in 546 s.

The full-size runs are make targets of their own, outside ``make model`` and
CI. ``make model-full`` checks the base protocol at four cache nodes, one I/O
agent and two lines, and ``make model-full-no-io`` does the same without the
I/O agent. Each has three hours, four threads and 6 GiB of address space
(``protocol_full_MEMORY`` in ``model/model.mk``). A run that stops on the
memory limit or the time limit has checked no error in the states it
explored, but it is not a pass. Liveness is checked only after the last state
has been expanded, so such a run has not checked it at all.

The cache nodes, the lines and the I/O agents are scalarsets, and rumur's
symmetry reduction is used over all three. The symmetry is sound because the
model's home is not one of the cache nodes, so every cache node has the same
channels to it and the same rules, and no rule compares two nodes or two lines
other than for equality.

rumur has no hash compaction and no bit-state mode. Every reached state is
stored whole, so a run that finishes misses no state, and rumur reports no
probability of a missed state. At this size a state takes 252 bytes. The rumur
options that bear on memory are set as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Option
     - Setting
     - Reason
   * - ``--symmetry-reduction``
     - ``heuristic``
     - ``exhaustive`` gives every state one canonical form, but it tries all
       48 permutations of the nodes and lines for each state and was far
       slower in a short trial, so the run would end on its time limit
   * - ``--pack-state``
     - ``on`` (default)
     - The bound, the previous-state pointer and the scalarset schedule are
       bit-packed beside the state
   * - ``--pointer-bits``
     - 48
     - Correct for x86-64 with 4-level paging. Set ``PROTOCOL_POINTER_BITS``
       higher on a host with 5-level paging.
   * - ``--set-capacity``, ``--set-expand-threshold``
     - defaults
     - The seen set holds one pointer per state and doubles when it is 75%
       full, which is small beside the states themselves
   * - ``--monopolise``
     - not used
     - It sizes the seen set from the memory of the whole machine

In its last run ``make model-full`` ran out of its 6 GiB after 4,580 s with
20,160,000 states reached, and found no error in them. rumur's progress line
counts every state stored as "explored", and the queue that it gives is that
of the reporting thread only, which held 3,478,293 states at the end. The
verifier held 5.8 GB at its last sample, 30 s before the end, which is about
300 bytes for each state stored. The queues grew over the whole run and were
still growing at the end. The base
protocol with the I/O agent at one line grows from 139,404 states at two
cache nodes to 2,690,184 at three (``make model-scale``), and four cache nodes
without the I/O agent at one line already have 738,060 (``ring_nodes``), so
the state space at four cache nodes and two lines is far beyond what 6 GiB can
hold. Leaving out one feature does not change that. The I/O agent is the only
feature of the base protocol with a switch, and ``full_no_io`` stopped at the
same number of states as ``full`` when both had 4 GB, so ``make
model-full-no-io`` was not run again at 6 GiB.

Note that in ``io_nodes3`` the liveness pass after the search took 354 of the
629 s, because no state was proved live during the search. A full-size run
that finished its search would need the same pass over every state.

Counterexamples
~~~~~~~~~~~~~~~

Each counterexample below is a directed test. The model reproduces each one
with the named fix switched off, and ``make model`` runs these and expects the
failure. The first four are cases from the design review, and the last was
found by the model in the protocol as first written.

.. list-table::
   :header-rows: 1
   :widths: 5 45 28 22

   * - Row
     - Trace
     - Fix, model switch and run
     - Directed test
   * - C1
     - Node A holds X clean (S or E) and a core holds it too. A evicts X and
       starts the back-invalidation, and its next request to the home, for
       line Y,
       carries X's address. The home clears A's presence bit while A's core
       still holds X, so a later writer is not made to snoop A.
     - A victim address is sent only after every core has dropped the line
       (``FIX_CLEAN_VICTIM``, ``cx_clean_victim``)
     - ``top_clean_victim_core``
   * - C2
     - Standalone build. The cache agent writes X, evicts it and sends WB,
       then misses on X. The RdShared reaches the home ahead of the WB, the
       home reads memory at once and grants E with the old data.
     - Every cache request waits for the writeback count
       (``FIX_STANDALONE_WAIT``, ``cx_standalone_wait``)
     - ``home_counterexamples_standalone``, ``top_sa_wb_reread``
   * - C3
     - Node A holds X in S. The home takes an I/O write to X (WrPtl or
       WrFull), writes memory and sends Comp at once, while its SnpInv to A is
       still in flight. After the write has completed, A still reads the old
       value.
     - Comp only after every snoop response and the queued memory write
       (``FIX_COMP``, ``cx_comp``)
     - ``home_io``, ``top_io_posted_order``
   * - C4
     - Node A holds X in E. Node B's RdShared sends SnpShared to A, and A
       answers S. A directory error at A then marks X as M, and the home
       grants S to B, so A can write X while B holds it.
     - The line is written back and invalidated (``FIX_DIR_ERROR``,
       ``cx_dir_error``)
     - ``top_dir_error_shared``
   * - C5
     - Nodes A and B hold X in S. A directory error makes A write X back and
       drop it, and A then misses on X. Its RdShared overtakes the WB, and the
       home, which waits for the count only for an owner, grants S at once.
       The WB then arrives from a node that is not the owner, and the home
       clears A's presence bit (H17) while A holds X.
     - The home waits for the writeback count whenever the requester's
       presence bit is set (``FIX_PRESENT_WAIT``, ``cx_present_wait``)
     - ``home_counterexamples``
