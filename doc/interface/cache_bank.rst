Cache bank
==========

Each bank of the shared cache (``sp_bank``) holds the lines whose bank bits
select it. It takes core requests from the core ports, looks them up in its
tag array and core-valid directory, answers hits from its data array, and
keeps eight miss trackers for the lines that it requests from their homes. A
bank has one tag pipeline, so it starts at most one lookup and reads at most
one line per cycle.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``SIZE``
     - ``SIZE_FULL`` (512 sets) or ``SIZE_LAYOUT`` (256 sets), 16 ways
   * - ``BANK``
     - Bank number, used in the line addresses of victims and in ``txn``
   * - ``RING_EN``
     - 1 in the ring build, 0 in the standalone build

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``req``
     - in
     - Core requests, one handshake per core, early ``wake``, fill acknowledgments
   * - ``rsp``
     - out
     - One line or completion per transfer to the response crossbar
   * - ``home_req``
     - out
     - RdShared, RdUnique and Upgrade toward the line's home
   * - ``home_rsp``
     - in
     - Data, GrantE, Retry and Comp for this bank's trackers
   * - ``wb``
     - out, in
     - Dirty victims into the writeback buffer, its entries and done events
   * - ``engine``
     - out, in
     - Core snoops asked of the coherence engine, and their completion
   * - ``snoop_in``, ``snoop_rsp``
     - in, out
     - Snoops from homes for this bank's lines, and their SnpRsp answers
       (see Remote snoop handler)
   * - ``clean_victim_valid``, ``clean_victim_addr``
     - out
     - A clean line that has left the node, for the next request to its home
   * - ``err``
     - out
     - One error report per cycle, with the line address
   * - ``gate_enable``
     - out
     - Enable of the bank clock gate
   * - ``init_done``
     - out
     - The reset walker has cleared every tag

Requests
--------

Each core has its own two-entry queue at the bank, so a bank that is busy
holds up only the requests sent to it. ``req.ready[c]`` depends only on the
state of that queue, except in two cases in which it depends on ``req.valid``
and ``req.op`` of the same cycle:

- A WbDirty also needs one of the bank's four writeback data slots, which are
  given out in core order within a cycle.
- An EvictClean never waits. It goes to a two-entry hint queue of its core,
  which drops its oldest hint when full. A request of the same core for the
  same line drops any hint for that line still queued.

``req.valid`` must not depend on ``req.ready``. The bank takes no request
until ``init_done`` is set.

The bank answers every request with exactly one ``rsp`` transfer, except
EvictClean, which gets none.

.. list-table::
   :header-rows: 1

   * - Request
     - Answer
   * - RdShared
     - ``CORE_FILL_DATA`` in S, or in E when no other core may hold the line
       and the node may write it
   * - RdUnique
     - ``CORE_FILL_DATA`` in E
   * - Upgrade, core-valid bit set
     - ``CORE_FILL_GRANT`` in E, or ``CORE_FILL_DATA`` in E when the home
       answered the Upgrade with Data
   * - Upgrade, core-valid bit clear
     - Served as RdUnique
   * - WbDirty
     - ``CORE_FILL_WB_COMP``. The data is written only when the core is the
       line's owner. Otherwise the WbDirty is stale and dropped.
   * - Illegal opcode
     - ``CORE_FILL_ERROR``, logged as ``ERR_CORE_OPCODE``
   * - Failed home request
     - ``CORE_FILL_ERROR`` with ``error`` set, to every reader of that miss

``rsp.error`` is also set on a fill whose Data came with ``error``. Poisoned
beats arrive with ``rsp.poison`` set.

A core acknowledges every ``CORE_FILL_DATA`` and ``CORE_FILL_GRANT`` on
``req.fill_ack_valid`` with the transaction number of the fill, and
acknowledges nothing else. The bank sends no core snoop to a core for a line
while that core has a fill of this bank unacknowledged. It counts the
unacknowledged hit fills per core, holds a snoop to a core until the count is
zero, and takes no new request from that core meanwhile, so the wait ends.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 1
     - queue
     - ``req`` handshake into the core's input queue
   * - 2
     - arbitration
     - One operation is chosen and registered
   * - 3
     - read
     - Tag array, directory and replacement bits read for the set, or a tag
       written
   * - 4
     - compare
     - Tag compare, ECC checks, conflict check, victim choice
   * - 5
     - decide
     - Hit, miss, wait or merge, directory and replacement writes, data array
       request, tracker allocation
   * - 6
     - data read
     - Data array access
   * - 7
     - response
     - Corrected line to ``rsp``, or to the victim register

An unloaded hit therefore asserts ``rsp.valid`` six cycles after its ``req``
handshake, and takes one tag array access. Directory updates use the
directory's own write port in the decide stage.

Arbitration takes, in this order: the scrub of a corrected tag, tracker passes
(fills, their replies, victim invalidations and engine results, round robin
over the trackers), the finish pass of a snoop whose cores have answered,
snoop lookups (round robin over the snoop table), replays from the conflict
queue (oldest first), new requests (round robin over the cores), and eviction
hints.

Operations on one set never overlap between the read and decide stages. An
operation is not chosen while an operation on the same set is in the read or
compare stage, so every lookup reads the tags, directory words and
replacement bits that the operation ahead of it wrote, and sees the tracker
that it allocated. Reply passes touch only the data array and are exempt.

The bank keeps four finished transfers in its response queue. The decide
stage starts a transfer only when the queue and the two data stages hold
fewer than four. A lookup that finds no room goes to the conflict queue and
is replayed, and a reply pass is tried again.

Directory and replacement
-------------------------

Each way has a tag word (valid bit and tag) with SECDED in its own
single-port RAM, so a fill or invalidation writes one way without reading
the others. A snoop invalidates a line by writing its directory word to zero
(node state I) and leaves the tag alone. A way whose directory word reads I
is empty for every lookup, unless the word has an uncorrectable error. Each group of four ways has one directory RAM with one read and
one write port. A directory word holds the node state (S, E or M), an owner
flag and eight core-valid bits, with SECDED. Every directory write rewrites
the whole group word from the word read by the same operation.

The owner flag is set only with exactly one core-valid bit, for a core that
was granted E. A read by another core, and a unique request while other core
bits are set, first snoop those cores through the engine.

Replacement uses a tree pseudo-LRU over the 16 ways. A victim is chosen among
the ways whose group is enabled in ``cfg.way_group_enable``, that are not
disabled by a tag error and that no tracker or snoop worker holds, taking a
free way first.
Clearing a group's enable bit stops allocation into it. Lines already in the
group still hit until a flush removes them.

Misses and trackers
-------------------

A miss allocates one of the bank's eight trackers and sends its request at
allocation. ``txn`` is ``BANK`` times eight plus the tracker index,
``requester`` and ``src_node`` are this node, ``dst_node`` is the line's home
in the ring build and this node in the standalone build, and ``retry_count``
counts the Retries of this request. A read that finds a RdShared miss of the
same line before its fill is written merges into the tracker. Any other
request for a line held by a tracker waits in the conflict queue.

.. list-table::
   :header-rows: 1

   * - Part
     - States
     - Meaning
   * - Home request
     - none, send, sent, backoff, data, done
     - ``data`` holds Data at the ``home_rsp`` input until the fill is
       written. Retry starts ``cfg.retry_backoff`` cycles of backoff, then
       the request is resent with the count plus one, a reserved resend
       ahead of the others
   * - Core snoop
     - none, send, wait, done
     - SnpShared to an owner for a read, SnpInv to the other sharers for a
       unique request
   * - Victim
     - none, snoop, wait, retire, done
     - SnpInv to the victim's cores, then a retire pass that invalidates the
       tag and moves dirty data to the writeback buffer or reports a clean
       victim
   * - Fill
     - open, installed, replies, acknowledgments
     - The install pass writes tag, directory and data and answers the first
       reader. Merged readers get reply passes that read the data array. The
       tracker completes after every acknowledgment.

The victim of a miss is handled in parallel with the request:

- A clean victim (S or E) with no core-valid bit set goes in ``victim0`` of
  the request. Its tag is invalidated first, so the request leaves a few
  cycles after allocation.
- Otherwise its cores are invalidated through the engine. Dirty data returned
  by a core, or the array's data of an M line, goes to the writeback buffer.
  A clean victim is reported on ``clean_victim_*`` once its cores have
  answered and its tag no longer holds it.
- In the standalone build no clean victim is reported.

The fill may take the victim's way while the victim's cores are still being
invalidated, except when the array holds the only copy of dirty victim data.

Conflicts
---------

A lookup waits in the conflict queue (eight entries) when its line is held
by a tracker, as its line or its victim, by a writeback buffer entry or the
victim register, by the snoop worker, or by an older request in the conflict
queue. An entry is woken only by the event it waits for: the completion of
its tracker, a ``wb.done`` for its line, or, when it found no free tracker or
way or waits for the snoop worker, the completion of any tracker or of the
worker's finish pass. Woken entries of one line replay oldest first, so
requests to one line are served in their order of arrival at the bank. New
requests are taken only while the conflict queue has room for every new
request already in the pipeline.

The bank relies on these properties of its neighbours:

- ``wb.entry_*`` shows a pushed line from the cycle after the push until the
  cycle of its ``wb.done``.
- ``home_rsp`` holds a message until the bank takes it.
- ``engine.done_valid`` has no backpressure, so the bank keeps at most two
  engine requests outstanding and holds a done until it is used.

Held Data answers
-----------------

Data for a miss stays at the ``home_rsp`` input until the miss's install pass
writes it, and the cache agent steers answers to all banks through one
register, so a held Data answer stops every answer to the node behind it. The
install pass of a tracker waits only for the following:

.. list-table::
   :header-rows: 1

   * - Wait
     - What ends it
   * - Arbitration
     - Tracker passes go ahead of replays and new requests, round robin among
       trackers, and a set hazard lasts at most two cycles.
   * - Tag slot
     - None is needed. The way was chosen and excluded from replacement when
       the tracker was allocated.
   * - Response queue room
     - None is needed. Without room the install pass still writes the line and
       frees the input, and the answer goes out later in a reply pass.
   * - The tracker's own core snoop
     - The cores' snoop responses, and room in the engine done queue. A dirty
       victim's done at the head of that queue waits for the victim register,
       as in the next row. A request snoop's dirty done at the head waits for
       its own install, which belongs to a hit with no home request.
   * - Retire pass of a dirty victim whose only copy is in the array
     - A free victim register, which needs a free writeback buffer entry,
       which needs the oldest WB to be taken by its home.

In the standalone build the last wait always ends. A WB reaches the home on a
router input that carries no answers, and the home takes it once a writeback
slot is free, which depends only on the memory port. The same holds in the
ring build while the oldest WB is for the node's own home.

A WB to a remote home can close a cycle across nodes in the ring build. It
arrives at the home's node on the ring's response class, behind answers for
that node's cache agent, and a held eject message keeps the slots behind it.
The following cycle was found by reading the RTL and has not been run:

1. Node 0, bank 2, holds Data for a miss whose dirty victim still waits for
   its retire pass, because the writeback buffer is full and its oldest WB is
   for node 1's home.
2. That WB waits on the ring behind an answer that node 1 ejects for its cache
   agent.
3. Node 1's cache agent holds an answer for its bank 5, which holds Data for a
   miss in the same state as step 1, with its oldest WB for node 0's home.
4. That WB waits behind an answer for node 0's cache agent, which waits for
   bank 2 (step 1).

The cycle needs a full writeback buffer in every node of the cycle, so it can
only form under sustained dirty evictions to remote homes. It can be broken by
reserving a writeback buffer entry when a miss with a dirty victim is
allocated, so that a retire pass waits only for its own bank's victim register.
This is not built.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Report
   * - Tag single-bit error
     - Corrected tag written back, lookup replayed
     - ``ERR_TAG_CE``
   * - Tag double-bit error
     - Way disabled in every set of the bank until reset, lookup replayed
     - ``ERR_TAG_UE``
   * - Directory single-bit error
     - Corrected word written back with the lookup's own update
     - ``ERR_DIR_CE``
   * - Directory double-bit error
     - Every core is invalidated, the line is written back and its tag
       invalidated before any request for it is served
     - ``ERR_DIR_UE``
   * - Data single-bit error
     - Corrected
     - ``ERR_DATA_CE``
   * - Data double-bit error
     - Line sent with poison
     - ``ERR_DATA_UE``
   * - Unexpected home message
     - Consumed
     - ``ERR_PROTOCOL``
   * - Illegal opcode
     - Completed with an error
     - ``ERR_CORE_OPCODE``

Tag errors of a lookup are reported at the corrected address, or at the raw
address of an uncorrectable word. A source that reports twice before its
first report has left drops the second one.

Power and reset
---------------

One clock gate covers the whole bank. It is open while any queue, tracker,
pipeline stage or output holds work, and in any cycle with ``req.wake``,
``req.valid``, a fill acknowledgment, a home message, an engine done or a
``wb.done``. It closes ``cfg.gate_idle`` cycles after the last such cycle.
Because an incoming request opens the gate in the cycle it arrives, waking
adds no cycle to a hit. Each tracker is also clocked only in cycles that
change it. The tag, directory and data RAMs sleep after ``cfg.sleep_idle``
idle cycles.

Each tracker's own gate is fed from the bank's gated clock, so a closed bank
gate stops the trackers too. The flops of one bank at full size, counted in
the elaborated design by ``make gate_flops`` (memories that are not macros
count as flops), are split over the gates as follows:

.. list-table::
   :header-rows: 1

   * - Clock
     - Flops
   * - Bank gate
     - 14,587
   * - Miss tracker entry gate, behind the bank gate
     - 228 per entry, 1,824 for the eight entries
   * - Free-running clock (gate control)
     - 12

After reset the walker writes every tag and directory word invalid, one set
per cycle (512 cycles at full size), then sets ``init_done``.

Snoops from homes
-----------------

Snoops from homes enter on ``snoop_in`` and are answered on ``snoop_rsp``, as
the section on the remote snoop handler sets out. A tracker whose request is
in flight holds a snoop for its line until it completes or is retried, and it
stays in Backoff until a snoop answered from that state has left. A SnpInv
that takes the copy of an Upgrade in Backoff turns the resend into RdUnique.

Data for a miss whose dirty victim is still held by a core, or for an
Upgrade whose sharers are still being snooped, stays at the ``home_rsp``
input, and the answers behind it wait too.
