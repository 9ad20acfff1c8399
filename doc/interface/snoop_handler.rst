Remote snoop handler
====================

The remote snoop handler answers the SnpShared and SnpInv that homes send to
this node's cache agent, the local home included. A snoop enters from the
router's ``cache_snp_in``, passes the always-on snoop responder
(``sp_snoop_responder``), and is steered by the handler (``sp_snoop_handler``)
to the bank that holds its line. The bank keeps it in a snoop table, looks it
up in its tag pipeline, and answers from the node state, its miss trackers and
the writeback buffer. When cores hold the line, the bank snoops them through
the coherence engine first. Every answer is one SnpRsp, which the handler
collects from the banks and the responder passes to the cache agent's
``snoop_rsp_in``. The cache agent puts it in the same ordered stream as the
node's WBs.

Snoops to different lines are answered in any order. A snoop that has to wait
never blocks the snoops behind it while its bank has a free table entry.

Ports
-----

The handler and the responder use ``sp_msg_if`` channels. A transfer moves one
whole message when ``valid`` and ``ready`` are both high, and a source holds
its message until it is taken.

.. list-table::
   :header-rows: 1

   * - Unit, port
     - Direction
     - Contents
   * - ``sp_snoop_responder.snoop_in``
     - in
     - Snoop-class messages (SnpShared and SnpInv) from the router's
       ``cache_snp_in``
   * - ``sp_snoop_responder.handler_snoop``
     - out
     - The same snoops, while the cache domain can answer them
   * - ``sp_snoop_responder.handler_rsp``
     - in
     - SnpRsp from the handler
   * - ``sp_snoop_responder.snoop_rsp``
     - out
     - Every SnpRsp of the node, to the cache agent's ``snoop_rsp_in``
   * - ``sp_snoop_responder.cache_reset``, ``cache_ready``, ``cache_off``
     - in
     - The cache domain's reset, the banks' ``init_done``, and the power
       manager's cache-off handover
   * - ``sp_snoop_responder.err``
     - out
     - Protocol error report (``err_report_t``) to the register block
   * - ``sp_snoop_handler.snoop_in``
     - in
     - Snoops from the responder
   * - ``sp_snoop_handler.bank_snoop[b]``, ``bank_rsp[b]``
     - out, in
     - Snoops of bank ``b`` and its answers
   * - ``sp_snoop_handler.snoop_rsp``
     - out
     - Answers of every bank, one message register
   * - ``sp_snoop_handler.idle``
     - out
     - No snoop is held by the handler or sent to a bank and not yet
       answered, and no answer waits to leave
   * - ``sp_bank.snoop_in``, ``snoop_rsp``
     - in, out
     - A bank's snoops and answers

The handler steers a snoop by the bank bits of its line (``addr[2:0]`` at
full size, ``addr[0]`` at the layout size). ``snoop_in.ready`` is the ready of
that bank. The handler takes one answer per cycle from the banks, round robin,
into its output register.

An answer is a SnpRsp header with ``src_node`` = this node, ``dst_node`` = the
snoop's ``src_node``, ``home_txn`` and ``addr`` copied from the snoop,
``state`` (``STATE_S`` or ``STATE_I``), ``has_data`` and, with data, the line
and its ``poison`` bits. The bits come with the line from the data array, the
writeback buffer or the core that answered the engine's snoop. Every other
field is zero. The data is always dirty
data that the home must keep.

Bank snoop table
----------------

Each bank has a table of 12 snoops (``SNOOP_ENTRIES``, the eight trackers
plus four). ``snoop_in.ready`` is high while an entry is free and ``init_done``
is set, and never during reset. An entry holds the line, the snoop type, the
home and ``home_txn``, and the tracker that the snoop waits on.

A home sends a node at most one snoop per line at a time. A snoop for a line
that the table already holds, such as a second snoop held by one tracker
(T12), is logged as ``ERR_PROTOCOL`` and still taken into an entry, so it is
answered like the first and the home that sent it does not wait forever. A
message of any other type on ``snoop_in`` is taken without an entry, logged as
``ERR_PROTOCOL`` and not answered.

.. list-table::
   :header-rows: 1

   * - Entry state
     - Meaning
     - Leaves when
   * - ready
     - Waiting for a tag pipeline slot
     - Chosen by arbitration
   * - pipe
     - Lookup in the tag pipeline
     - Decide stage (table below)
   * - held
     - Held by the miss tracker of its line (T7)
     - The tracker completes, or a Retry reaches it
   * - sleep
     - Waiting for a step that ends without the ring
     - Any tracker completes or ends a pass, the victim register pushes, a
       writeback buffer entry is freed, or the worker finishes
   * - work
     - The bank's worker is snooping the cores for it
     - The worker's finish pass answers it
   * - sent
     - Answered, and bound to a tracker (see below)
     - Its SnpRsp is taken on ``snoop_rsp``

Arbitration takes, in this order: the scrub of a corrected tag, tracker passes
(fills and completions), the worker's finish pass, snoop lookups (round robin
over ready entries), conflict queue replays, new core requests and eviction
hints. A snoop lookup follows the same set rule as every other operation, so
it reads what the operation ahead of it wrote. A bank therefore looks up one
snoop per cycle, and a snoop that needs no core snoop is answered in the
decide stage of its only pass. The decide stage answers only while the
bank's four-entry answer queue has room for it and for the answers still in
the two data stages, and the answer leaves the queue four cycles after the
snoop was chosen. While the worker is active, a lookup also leaves one slot
for the worker's finish pass, which needs only room for itself.

Outcomes of a snoop lookup
--------------------------

The decide stage of a snoop lookup reads the trackers, the victim register and
the writeback buffer in that cycle and takes the first row that applies.
"Tracker" means a tracker of this bank whose line is the snoop's line.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Condition
     - Outcome
   * - Tag double-bit or corrected error in the set
     - Way disabled or tag scrubbed as for a request, looked up again
   * - Tracker with its request to send, sent, or answered and not complete
       (Sent or Fill)
     - Held (T7). Looked up again when the tracker completes (T11, T8) or
       takes a Retry (T6)
   * - Tracker with no home request (core snoops or directory recovery of
       this node)
     - Sleep until a tracker completes
   * - A tracker's victim of this line being back-invalidated or retired, or
       the line in the victim register
     - Sleep until that step ends
   * - Directory double-bit error in the set
     - Recovery tracker allocated as for a request, sleep
   * - Answer queue full
     - Looked up again
   * - Writeback buffer entry of this line, and the bank's ``take_allow``
       low
     - Looked up again
   * - Writeback buffer entry of this line
     - SnpRsp I. The entry is taken one cycle later, and its data arrives
       from the buffer's RAM one cycle after that, in time for the answer.
       If the WB was sent in between, the answer has no data and follows the
       WB
   * - Miss, or a tracker in Backoff on a line that is not in the array
     - SnpRsp I (S2, T10)
   * - Hit, SnpShared, no owner core
     - SnpRsp S, with the array's data when the node state is M. The node
       state becomes S (S4, S6, S8)
   * - Hit, SnpInv, no core-valid bit
     - SnpRsp I, with the array's data when M. The line is invalidated (S5,
       S7, S9)
   * - Hit, SnpShared with an owner core, or SnpInv with core-valid bits
     - Worker, or sleep while the worker is busy

A tracker in Backoff keeps its node copy, so a snoop for its line is answered
from the array at once (T10). When a SnpInv takes the copy of an Upgrade in
Backoff, the tracker is told in the same cycle. It then resends the request as
RdUnique and fills the way with the data that the home sends.

Worker and finish pass
----------------------

Each bank has one worker for a snoop whose cores must answer. It sends one
engine request (``CORE_SNP_SHARED`` to the owner, or ``CORE_SNP_INV`` to every
core with its core-valid bit set) on the bank's engine port, with the snoop
flag set in ``request_tag`` (bit 4). When the engine's done arrives, the
worker asks for a finish pass, which reads the directory word again and:

- for SnpInv, invalidates the line and answers SnpRsp I, with the core's
  dirty line or, when the node state was M, the array's line;
- for SnpShared, writes the node state S with the cores that answered S,
  writes a core's dirty line with its poison into the array, and answers
  SnpRsp S with that line or, when the node state was M, the array's line.

Core requests for the worker's line wait in the conflict queue from the
lookup until the finish pass, and eviction hints for it are dropped. The
worker's way is not chosen as a victim meanwhile, so a miss in the same set
cannot start a back-invalidation of the line that the worker is collecting.

The directory word of an invalidated line is written to zero (node state I)
and its tag is left as it was. A lookup treats a way whose directory word
reads I as empty, unless the word has an uncorrectable error.

Where a snoop meets other work on its line
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - Snoop and this node's request in flight
     - Held until the fill and the core's acknowledgment, then answered from
       the new state, or answered when a Retry arrives. After a Retry the
       resend waits for the answer (below)
   * - Snoop and a request backing off
     - Answered at once. The resend waits for the answer and asks for data
       if the copy was taken
   * - Snoop and a core request arriving at the bank
     - Served in tag pipeline order. A request behind a worker waits for its
       finish pass
   * - Snoop and a fill of a hit (core snoops of other cores)
     - The snoop sleeps until the tracker completes
   * - Snoop and a victim being back-invalidated or retired
     - The snoop sleeps until the victim is in the writeback buffer or gone
   * - Snoop and an unsent WB
     - The snoop takes the data and cancels the WB (S3)
   * - Snoop and a WB sent in the same cycle as the take
     - The WB wins. The answer has no data and enters the response stream
       after the WB
   * - Snoop and a core's WbDirty of the same line
     - The core answers the engine's snoop with its data, and the later
       WbDirty finds the core no longer owner and is dropped
   * - Snoop and directory error recovery
     - The snoop sleeps until the line is in the writeback buffer, then takes
       it (S3)

A snoop is bound to the tracker of its line when the tracker holds it, and
when its lookup finds the tracker in Backoff. A bound snoop is answered like
any other, whether or not the worker has to snoop cores first, but its entry
stays in the table until the SnpRsp is taken on ``snoop_rsp``. The tracker
stays in Backoff, once its backoff count has run out, until that has happened
for every snoop bound to it. At the bank's outputs this means that a resend
after a Retry is taken on ``home_req`` in a later cycle than the SnpRsp of
every snoop that the tracker held when the Retry arrived or that met it in
Backoff. A first request does not wait, because a snoop that finds its
tracker with the request still to send, or sent, is held (T7).

This order holds at the bank's outputs only. The request class and the response class
are not ordered with each other between the bank and the ring, so the resend
can leave the node and reach the home before the SnpRsp. The home then
retries the resend, because the snooping transaction keeps the line busy
until the SnpRsp arrives. As seen on the ring, the SnpRsp of a held snoop
leaves the node after the Data, GrantE, Retry or Comp that answered the
request in flight when the snoop arrived, and before any Data or GrantE for a
later resend of the line reaches the node. An Upgrade whose copy a SnpInv
took is resent as RdUnique, even when the home receives the resend before the
SnpRsp.

Reset and cache off
-------------------

While the cache domain's reset is high, and after it until every bank has set
``init_done``, the responder answers every snoop itself with SnpRsp I and no
data, one snoop per two cycles. The answer is correct because the cache holds
nothing in these states. From the cycle after ``init_done`` is set, snoops go
to the handler. The responder's own answer leaves ahead of the handler's
answers, except that a handler answer that ``snoop_rsp`` has already offered
and not had taken stays on the port until it is taken. The responder sits in
the always-on domain and takes nothing while ``rst`` is high.

The same path serves cache off. The power manager raises ``cache_off`` once
the flush has emptied the cache and the cores and no miss tracker is busy, and
from then on the responder answers every new snoop. Snoops that the handler
took earlier are answered by the handler, and the power manager resets the
cache domain only after the handler reports ``idle``.

A reset of the cache domain clears the handler, every snoop table and every
answer queue, so the power manager must not reset it while any of them holds
a snoop.

While the responder answers, it also takes any message on ``snoop_in`` that is
not SnpShared or SnpInv (any other ``msg_type`` code, defined or not). As for
a snoop, it is taken only while no own answer waits, and it gets no answer. In the cycle it is
taken, ``err`` carries ``ERR_PROTOCOL`` with the message's ``addr`` and a
``more`` of zero, because the responder takes at most one message a cycle.
The register block counts it in the protocol category under source 12. While
the handler has the port, the same message goes to its bank, which logs it as
described under Bank snoop table, so each such message is reported exactly
once. ``err`` is zero in every other cycle.

Bound checkers
--------------

``sp_bank_checker`` asserts that a tracker's resend never leaves on
``home_req`` while a SnpRsp of its line is owed from a snoop that it held at
the Retry or that met it in Backoff.

``sp_bank_snoop_checker`` asserts that a bank takes no snoop before
``init_done`` or during reset, takes only SnpShared and SnpInv, holds each
answer until it is taken, answers only SnpRsp S or I, has at most one snoop
per line, and holds at most one snoop per tracker. The last three flag a home
that breaks the protocol, which the bank also logs, so ``bank_snoops`` turns
assertions off while it sends such messages.
``sp_snoop_responder_checker`` asserts that nothing is taken or sent during
reset, that no snoop reaches the handler while the responder answers, that
the responder's answers are SnpRsp I without data, that an answer offered on
``snoop_rsp`` stays until it is taken, and that every other message taken
while the responder answers is reported once with its line and gets no
answer.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Content
   * - ``bank_snoops``
     - One bank at full size with the bank testbench's models. SnpShared and
       SnpInv to 24 lines the node does not hold, back to back, answered I
       within 40 cycles. Snoops of lines held by the node alone (S, E and M)
       and by a core in M, with the data checked against the reference
       line and the invalidated lines missing again. A snoop held by a tracker
       in flight and answered only after the fill, a snoop answered on a
       Retry before the resend, a second snoop of a held line and a message
       that is not a snoop (two protocol errors, both snoops answered after
       the fill), and 200 snoops among random core traffic on 40 lines
   * - ``bank_wb_take``
     - SnpShared and SnpInv that take an unsent WB (S3), with a read of the
       line waiting for the entry, then snoops among random traffic with WBs
       held in the buffer
   * - ``bank_worker_slot``
     - The worker's answer enters the slot kept for it while other answers
       fill a held answer queue
   * - ``bank_snoop_resend``
     - One bank at full size with ``snoop_rsp`` stopped while each answer
       waits at the output. A held SnpShared of a RdShared miss answered from
       the array on a Retry, a held SnpInv of an Upgrade whose core snoop
       takes 40 cycles (the resend must be RdUnique), and a SnpShared that
       meets a RdShared in Backoff. The resend must be taken on ``home_req``
       after the SnpRsp is taken on ``snoop_rsp``
   * - ``bank_snoop_release``
     - One bank at full size. A SnpShared is sent 40 to 100 cycles after a
       RdShared miss of its line whose request takes a Retry, one line per
       offset, so that at least one lookup is held (T7) in the cycle that the
       Retry releases its tracker. Every snoop must be answered within 2,000
       cycles, and the test fails if no lookup met the release
   * - ``snoop_responder_unit``
     - The responder alone, with a handler model that answers after up to 12
       cycles and random backpressure on every channel. Snoops and other
       messages in cache reset, during the tag walk, with the cache on and
       with the cache off, where every one of the 32 type codes is sent once.
       Own answers are checked field by field and other messages against
       their error reports. The answer port is held for 50 cycles while
       messages wait, the cache goes off while handler answers are in
       flight, 3,000 messages run with random changes of the three state
       inputs, and ``rst`` is asserted in mid-traffic, followed by a snoop in
       the first cycle after it
   * - ``top_remote_dirty_read``
     - SnpShared and SnpInv of an owner whose core holds the line dirty
   * - ``top_upgrade_cross``
     - Upgrades crossing on the ring, a held snoop released by a Retry, and
       the resend as RdUnique
   * - ``top_core_wb_snoop``
     - A snoop that meets a core's WbDirty whose data is held back
   * - ``top_clean_victim_core``
     - A SnpInv that meets the back-invalidation of a clean victim
   * - ``top_hot_lines``
     - Every core of every node on two lines, so snoops meet fills, retries,
       reservations, victims and writebacks
   * - ``top_reset``
     - A reset of the complex in mid-traffic with snoops in flight
   * - ``top_err_snoop_off``
     - A node with its cache off takes a RdShared and an undefined type in
       the snoop class without an answer and logs each under source 12,
       then answers a SnpShared and a SnpInv with SnpRsp I

The bank testbench refuses a quarter of the take requests, so snoops that are
looked up again for want of an allowance run in every bank test. Its model of
the writeback buffer grants takes only in ``bank_wb_take``, so the other bank
tests never see a take hit. The standalone test
``top_sa_snp_init`` reaches the responder during the tag walk through I/O
reads, which snoop the cache in that build. In the ring build no sequence of
port events sends a snoop to a node while its tags are initialized, because
the filter is cleared by the same reset and a node enters it only through its
own requests.

A message other than a snoop reaches the responder only from a home that
breaks the protocol. ``snoop_responder_unit`` sends one in every state, and
``top_err_snoop_off`` puts two on the ring into a node whose cache is off. No
top-level test sends one while a node's tags are initialized.
