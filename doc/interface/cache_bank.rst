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
     - Entry reservations, dirty victims into the writeback buffer, its
       entries and done events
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
     - Every error of a cycle in one report (see Registers)
   * - ``gate_enable``
     - out
     - Enable of the bank clock gate
   * - ``init_done``
     - out
     - The reset walker has cleared every tag
   * - ``flush_req``, ``flush_groups``
     - in
     - Start a flush of the way groups in the mask (see Way shutdown)
   * - ``flush_busy``
     - out
     - A flush, a way walk after a tag error, or the clear of a woken group
       is running or queued
   * - ``group_sleep``
     - in
     - Per way group, the group's tag, directory and data RAMs sleep
   * - ``ram_shutdown``
     - in
     - Every tag, directory, replacement and data RAM of the bank is shut
       down and loses its contents
   * - ``idle``
     - out
     - Nothing is in progress in the bank and no walk is running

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
       line's owner, with each beat poisoned whose ``req.poison`` bit is set.
       Otherwise the WbDirty is stale and dropped.
   * - Illegal opcode
     - ``CORE_FILL_ERROR``, logged as ``ERR_CORE_OPCODE``
   * - Failed home request
     - ``CORE_FILL_ERROR`` with ``error`` set, to every reader of that miss

``rsp.error`` is also set on a fill whose Data came with ``error``. Poisoned
beats arrive with ``rsp.poison`` set.

Poison follows the data through the bank. A beat of a fill, of a dirty victim
pushed to the writeback buffer (``wb.push_poison``) or of a SnpRsp
(``hdr.poison``) is poisoned exactly when the copy that it is taken from is
poisoned. That copy is the home's Data (``home_rsp.hdr.poison``), a core's
WbDirty (``req.poison``), a core's dirty line returned to a snoop
(``engine.done_poison``), a line taken from the writeback buffer
(``wb.take_poison``) or the data array, which reads back poisoned every beat
written poisoned and every beat with an uncorrectable error.

A core acknowledges every ``CORE_FILL_DATA`` and ``CORE_FILL_GRANT`` on
``req.fill_ack_valid`` with the transaction number of the fill, and
acknowledges nothing else. The bank sends no core snoop to a core for a line
while that core has a fill of this bank unacknowledged. A miss tracker holds
the acknowledgments of its own fills while it is busy. The bank counts the
other unacknowledged fills per core, which are the hit fills and the fills of
trackers that completed before their acknowledgments arrived. It holds a
snoop to a core until that count is zero, and takes no new request from that
core meanwhile, so the wait ends.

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
     - Data array access in the addressed way group
   * - 7
     - data hold
     - Row registered in the way group that read it
   * - 8
     - response
     - Way select and correction, line to ``rsp`` or to the victim register

An unloaded hit therefore asserts ``rsp.valid`` seven cycles after its ``req``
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
stage starts a transfer only when the queue and the three data stages hold
fewer than four. A lookup that finds no room goes to the conflict queue and
is replayed, and a reply pass is tried again.

A transfer waits in the queue only while the bank's four places in the
response crossbar are taken. Because the decide stage counts the three data
stages, the queue holds four transfers only after four cycles in which the
crossbar took no line from the bank. A port that drains data fills has room
for a line every other cycle and takes in turn from the banks that hold lines
for it. At the layout size, with two banks, such a port comes back to a bank
within four cycles, so the queue holds three transfers at most. A second
reader of the bank only takes from it more often.

The queue fills when a port also spends a turn on its own error completion.
The completion of an illegal opcode takes the port's next return buffer place
ahead of the lines in the crossbar (see Core ports), so a port that alternates
between two banks leaves one of them alone for four cycles. To see the queue
full, read hits with one core that has most of its lines in one bank and
every third or fourth line in the other, and send an illegal opcode after
each line of the other bank.

Directory and replacement
-------------------------

Each way has a tag word (valid bit and tag) with SECDED in its own
single-port RAM, so a fill or invalidation writes one way without reading
the others. A snoop invalidates a line by writing its directory word to zero
(node state I) and leaves the tag alone. A way whose directory word reads I
is empty for every lookup, unless the word has an uncorrectable error. Each group of four ways has one directory RAM with one read and
one write port. A directory word holds the node state (S, E or M), an owner
flag and eight core-valid bits, with its own SECDED check bits. Every
directory write rewrites the whole group word from the word read by the same
operation.

The ways that a write updates get their new words. Every other way of the
group is written back as it was read. A word read with a single-bit error is
written corrected. A word read with a double-bit error is written with two
of its check bits inverted, so that it still reads as uncorrectable. A
lookup, snoop or walker pass that later finds it in a valid way handles it as
a directory double-bit error (see Errors). A write to one way of a group
therefore never hides an uncorrectable error in another way.

The owner flag is set only with exactly one core-valid bit, for a core that
was granted E. A read by another core, and a unique request while other core
bits are set, first snoop those cores through the engine.

Replacement uses a tree pseudo-LRU over the 16 ways. A victim is chosen among
the ways whose group is enabled in ``cfg.way_group_enable``, that are not
disabled by a tag error and that no tracker or snoop worker holds, taking a
free way first.
Clearing a group's enable bit stops allocation into it. Lines already in the
group still hit until a flush removes them. A way with a tag double-bit error
also leaves replacement at once.

Misses and trackers
-------------------

A miss allocates one of the bank's eight trackers and sends its request at
allocation, or, when its victim may be dirty, as soon as it holds a writeback
buffer entry reservation. ``txn`` is ``BANK`` times eight plus the tracker index,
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
       written. Retry starts ``cfg.retry_backoff`` cycles of backoff. The
       request is resent with the count plus one, a reserved resend ahead
       of the others, once the backoff has run out and no snoop is bound to
       the tracker
   * - Core snoop
     - none, send, wait, done
     - SnpShared to an owner for a read, SnpInv to the other sharers for a
       unique request
   * - Victim
     - none, snoop, wait, retire, done
     - SnpInv to the victim's cores, then a retire pass that invalidates the
       tag and moves dirty data to the writeback buffer or reports a clean
       victim. A victim that may be dirty first waits for a writeback buffer
       entry reservation (see Held Data answers)
   * - Fill
     - open, installed, replies, acknowledgments
     - The install pass writes tag, directory and data and answers the first
       reader. Merged readers get reply passes that read the data array. The
       tracker completes after its last reply, in the decide stage of the
       pass that sends it if its victim and core snoops are already done.
       Acknowledgments still open then join the per-core fill counts, except
       while a snoop is held in the tracker, which then completes after every
       acknowledgment.

The victim of a miss is handled in parallel with the request:

- A clean victim (S or E) with no core-valid bit set goes in ``victim0`` of
  the request, which leaves at allocation. The retire pass invalidates the
  tag while the request is on its way. Until the tracker completes, which is
  after that pass, core requests for the victim wait in the conflict queue. A
  home that has applied the address sends the node no snoop for that line.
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
worker's finish pass, or a group opening, seen one cycle after
``cfg.way_group_enable`` gains a bit. Woken entries of one line replay oldest first, so
requests to one line are served in their order of arrival at the bank. New
requests are taken only while the conflict queue has room for every new
request already in the pipeline.

The bank relies on these properties of its neighbours:

- ``wb.entry_*`` shows a pushed line from the cycle after the push until the
  cycle before its ``wb.done``.
- ``wb.take_hit`` answers a ``wb.take_valid`` in the next cycle, and the line
  follows on ``wb.take_data`` one cycle after the hit.
- ``home_rsp`` holds a message until the bank takes it.
- ``engine.done_valid`` has no backpressure, so the bank keeps at most two
  engine requests outstanding and holds a done until it is used.

Held Data answers
-----------------

Data for a miss stays at the ``home_rsp`` input until the miss's install pass
writes it. The cache agent queues two answers for each bank, so a held Data
answer stops every answer to the node behind it once a third answer for the
same bank arrives. In
the ring build those answers share the response class with the WBs and snoop
answers that other homes wait for. An install must therefore never wait for
anything that needs the ring to move. The install pass of a tracker waits
only for the following, and each wait ends without the ring:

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
     - The cores' snoop responses, and the dones ahead of its own in the
       engine done queue. A victim's dirty done waits for the victim register,
       as in the next row. A request snoop's dirty done waits for its own
       install, which belongs to a hit with no home request. A home snoop's
       dirty done waits for the worker's finish pass, which always finds room
       in the answer queue.
   * - Retire pass of a dirty victim whose only copy is in the array
     - The victim register, which holds only lines with a reserved writeback
       buffer entry, so it pushes within one turn of the buffer's round robin.

Two rules keep the ring out of these waits.

Writeback buffer reservation. A miss whose victim may be dirty (node state M,
or an owner core that may have written it) reserves a writeback buffer entry
before it sends its request or starts the back-invalidation of its victim. The
retire pass then either pushes the victim into the reserved entry or, when the
victim turned out clean, gives the reservation back. Every line that enters
the victim register holds a reservation. Dirty data that a core returns for a
victim that had none, which a core can only do against the protocol, takes a
reservation before it leaves the head of the engine done queue, and a pass
that loads the victim register for any other reason must also reserve first.
The bank asks the buffer for one reservation at a time from a register, while
a tracker or the engine done queue waits for one, and hands the reservation
out in the cycle in which the buffer takes the request. A reservation that no
one can use in that cycle is kept while a tracker or the engine done queue
still waits for one, and given back otherwise. The bank asks for no other
while it keeps one. A miss with a dirty victim therefore gets its reservation
two cycles after it is allocated at the earliest. A reservation that the
retire pass gives back reaches the buffer one cycle after the pass is issued.
The buffer allows reservations while it has free entries beyond those already
reserved, one bank per spare entry, and the banks take turns. A miss that is
not allowed one keeps its tracker and holds its request back, so no answer for
it can arrive. Its wait can last until homes take the oldest WBs, but nothing
that those WBs need waits for it.

Worker answer slot. While the bank's worker is active, snoop lookups leave
one slot of the four-entry answer queue free for the worker's finish pass, so
the finish pass never waits for answers to drain onto the ring while its dirty
done blocks the engine done queue.

Without the reservation, two nodes could wait on each other under sustained
dirty evictions to remote homes. Node 0 holds Data for a miss whose retire pass
waits for a writeback buffer entry, and the oldest WB is for node 1's home. It
waits on the ring behind an answer for node 1's cache agent, which holds Data
for a bank in the same state whose oldest WB is for node 0's home, behind
node 0's held answer. The worker slot removes the same cycle with snoop
answers in place of WBs.

The bank test ``bank_wb_full`` warms two sets with dirty lines, then leaves
the bank two writeback buffer entries and lets no WB leave for 6,000 cycles
of traffic while every queue of the bank fills. It checks that the bank takes
every home answer within 200 cycles, and that every request completes with the
right data once the WBs drain. The bank test ``bank_worker_slot`` holds the
snoop answer output and checks that the worker's answer still enters the
answer queue when other answers have filled every slot but the kept one.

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
     - The entry is lost, its way leaves replacement and is walked (see Way
       shutdown), lookup replayed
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
   * - Poisoned beat written to the data array
     - Stored with the array's uncorrectable check pattern
     - none
   * - Unexpected home message
     - Consumed
     - ``ERR_PROTOCOL``
   * - Second snoop of a line in the snoop table
     - Answered like the first
     - ``ERR_PROTOCOL``
   * - Message other than a snoop on ``snoop_in``
     - Consumed, not answered
     - ``ERR_PROTOCOL``
   * - Illegal opcode
     - Completed with an error
     - ``ERR_CORE_OPCODE``

Tag errors of a lookup are reported at the corrected address, or at the raw
address of an uncorrectable word. Every error of a cycle is reported two cycles
later in one ``err`` report, with one count for each way whose tag or
directory word failed and one for each class of data error in the line read.

Power and reset
---------------

One clock gate covers the whole bank. It is open while any queue, tracker,
pipeline stage or output holds work, and in any cycle with ``req.wake``,
``req.valid``, a fill acknowledgment, a home message, an engine done or a
``wb.done``. It closes ``cfg.gate_idle`` cycles after the last such cycle.
Because an incoming request opens the gate in the cycle it arrives, waking
adds no cycle to a hit. Each tracker is also clocked only in cycles that
change it and for ``cfg.entry_idle`` cycles after the last of them. The tag, directory and data RAMs sleep after ``cfg.sleep_idle``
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
     - 17,610
   * - Miss tracker entry gate, behind the bank gate
     - 230 per entry, 1,840 for the eight entries
   * - Free-running clock (gate control)
     - 12

The reset walker makes no access while ``rst`` is high. It writes set 0 in
the second cycle with ``rst`` low and then one set per cycle, every tag,
directory and replacement word invalid, so ``init_done`` is first high in the
514th cycle with ``rst`` low at full size (258th at layout size).

``ram_shutdown`` may be high only while ``rst`` is high and no transfer is
offered to the bank. It may rise in the first cycle of a reset only if the
bank is idle, because the pipeline keeps its operations until the end of that
cycle. The power manager raises it together with ``rst`` after the drain step
of cache off has left every bank idle, and lowers it in the cycle in which
``rst`` falls, so the walker's first write comes one cycle after the RAMs
leave shutdown. Under these rules the bank makes no RAM access while
``ram_shutdown`` is high, and the RAM bound checkers assert it.

Way shutdown
------------

Each bank has a flush walker (``sp_bank_flush``) that empties ways while the
bank keeps serving requests. A walk covers a mask of ways: the four ways of
each group named in ``flush_groups``, or the one way of a tag double-bit
error. The walker visits every set of the bank in order, as a tag pipeline
operation of its own, and issues the next set as soon as it is given a slot,
without waiting for the writebacks of the sets before it. Before you pulse
``flush_req``, clear the groups' bits in ``cfg.way_group_enable``, so that no
new line is placed in them.

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
   * - ``flush_req``
     - One-cycle pulse with ``flush_groups``. A pulse during a walk is kept
       and walked after it
   * - ``flush_busy``
     - High from the cycle after ``flush_req``, or after a ``group_sleep``
       bit falls, until every queued walk has finished
   * - ``group_sleep``
     - Set only after the flush of the group has finished. Cleared before
       the group is enabled again
   * - ``idle``
     - High when no request, tracker, snoop, engine operation, queued
       answer or victim is in the bank and ``flush_busy`` is low

The walker's passes take the arbitration slot after conflict queue replays.
When new requests or eviction hints also wait, the walker and they take turns.

Visiting a set
~~~~~~~~~~~~~~

In each pass the walker looks at the valid lines of the set in the walked
ways and handles the lowest one as the table gives. Lines and ways that are
held elsewhere are left alone.

.. list-table::
   :header-rows: 1

   * - Line in a walked way
     - Action in the pass
   * - Clean (S or E), no core-valid bit
     - Directory word written I. In the ring build the line is reported on
       ``clean_victim_*``
   * - Modified, or with core-valid bits
     - A miss tracker takes the line as a victim, as for a miss: SnpInv to
       its cores through the coherence engine, dirty data from a core or
       the array to the writeback buffer, then a retire pass invalidates the
       tag. A clean line is reported as above
   * - Directory double-bit error
     - A tracker takes the line as a dirty victim held by every core,
       reported as ``ERR_DIR_UE``
   * - Way held by a tracker or the snoop worker
     - None
   * - Tag double-bit error
     - None. The entry is lost and reported as ``ERR_TAG_UE`` (see below)

When a walker pass needs a tracker and finds none free, the walker claims
the next one. Until it takes it, a core miss does not take the last free
tracker, so a stream of misses cannot hold the walk up. A set is finished when a pass finds
no valid line and no held way among the walked ways. When a pass of a sweep
leaves its set unfinished, the walker sweeps all sets again once the current
sweep ends. A walk ends after a sweep in which every set was finished and
once the victim register is empty, so every writeback that the walk started
is in the writeback buffer. The walked ways are then out of service until the
group is cleared or, for a tag error, until reset. A walk of ways that hold
nothing takes one sweep, about twice the number of sets in cycles under full
request traffic and the number of sets when the bank is otherwise idle.

The only progress that the bank shows is ``flush_busy``. It does not report
which set the walker has reached.

When the walker meets other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - The walker meets
     - Outcome
   * - A core request for a line of a walked way, before the walker reaches
       the line
     - The request is served as usual. A hit keeps the line in its way, with
       its core-valid bits and state updated, and the walker evicts it later
   * - A core request for a line that a walker's tracker holds
     - The request waits in the conflict queue for that tracker. It then
       misses and places the line in a way that is open for allocation
   * - A snoop for a line of a walked way, before the walker reaches the line
     - The snoop is answered as usual, and the walker finds the line in its
       new state or gone
   * - A snoop for a line that a walker's tracker holds
     - The snoop waits for the tracker. It then takes the line from the
       writeback buffer with its data if the WB has not left, or is answered
       RspI
   * - A fill into the same set, in a way of a walked group
     - Only a miss allocated before the group closed can fill there. The
       walker leaves the set until the tracker completes and evicts the new
       line in a later sweep
   * - A fill into the same set, in an open way
     - No effect on the walk

A group that has been flushed stays out of service after ``flush_busy``
falls. When its ``group_sleep`` bit falls, or when its enable bit is set
again while it is awake, the walker writes the group's tags invalid and its
directory words to I in every set, one set per slot, with ``flush_busy``
high. The group then comes back empty, and its lines are placed again once
its enable bit is set.

Tag double-bit errors
~~~~~~~~~~~~~~~~~~~~~

A lookup, a snoop or a walker pass that finds a tag word with a double-bit
error reports ``ERR_TAG_UE`` at the raw address of the word, and the way
leaves replacement at once. The lookup or snoop is replayed without the
failed entry, which never hits again. A walk of that one way is queued behind
any walk in progress. It writes back and invalidates every other line of the
way with its cores' copies, as for a group, and reports any further entry of
the way with a double-bit error. After the walk the way is out of service in
every set until reset. Only the failed entries are lost, and the cores may
keep copies of their lines, which is why the error is fatal.

A lookup or snoop counts every failed word of its set in one report, and it
never reports a way that has already failed. The walker keeps, for each failed
way, the set of the way's first report. Each walk pass reports the failed
words of the walked ways in its set, except one reported before, with a count
for each word and the address of the lowest of them. Once a whole sweep has
ended after a way failed, the way reports nothing more, so every failed word
is reported exactly once. A word that fails after that sweep has passed its
set is not reported, and its entry is lost with the way.

When every way of the groups set in ``cfg.way_group_enable`` has failed, the
bank has no way left in which to place a line. A RdShared, RdUnique or
Upgrade that misses is then completed with ``CORE_FILL_ERROR`` and ``error``
set, as soon as the response queue has room. It takes no tracker or way,
sends no home request, changes no tag, directory or replacement bits, and is
not reported. Only the lookups that found the failed words report them, as
``ERR_TAG_UE``. Hits, WbDirty and EvictClean are served as usual. While any
way of a set group has not failed, or while no group is set, a miss that
finds no way waits in the conflict queue (see Conflicts).

Snoops from homes
-----------------

Snoops from homes enter on ``snoop_in`` and are answered on ``snoop_rsp``, as
the section on the remote snoop handler sets out. A tracker whose request is
in flight holds a snoop for its line until it completes or is retried. After
a Retry the tracker stays in Backoff until the SnpRsp of every snoop bound to
it has been taken on ``snoop_rsp``, as the remote snoop handler's section
"Where a snoop meets other work on its line" sets out. A SnpInv that takes
the copy of an Upgrade in Backoff turns the resend into RdUnique.

Data for a miss whose dirty victim is still held by a core, or for an
Upgrade whose sharers are still being snooped, stays at the ``home_rsp``
input, and the answers behind it wait too.
