Cache agent and writeback buffer
================================

The cache agent (``sp_cache_agent``) is the node's requester agent toward the
homes. It takes the miss trackers' requests from the banks, completes their
headers and sends them to the router. It queues the answers for the bank whose
tracker is named by ``txn``. It also merges writebacks and snoop
responses into one ordered stream toward the router. The writeback buffer
(``sp_wb_buffer``) holds the dirty victims of every bank until their WB
messages join that stream, and gives their data to a snoop that asks for it
first.

Every port is an ``sp_msg_if`` or ``sp_wb_if`` channel. An ``sp_msg_if``
transfer moves one whole message (header and line) when ``valid`` and
``ready`` are both high. Unless a section says otherwise, a source holds its
message unchanged until it is taken.

Cache agent ports
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Contents
   * - ``bank_req[b]``
     - in
     - RdShared, RdUnique and Upgrade from bank ``b``, ``txn`` = ``b * 8 +``
       tracker
   * - ``bank_rsp[b]``
     - out
     - Data, GrantE, Retry and Comp for the trackers of bank ``b``
   * - ``clean_victim_valid[b]``, ``clean_victim_addr[b]``
     - in
     - A clean line dropped by bank ``b``, one pulse per line
   * - ``wb_in``
     - in
     - WB messages from the writeback buffer
   * - ``snoop_rsp_in``
     - in
     - SnpRsp messages from the snoop handler or the always-on responder
   * - ``req_out``
     - out
     - Requests to the router's ``cache_req_out``
   * - ``rsp_in``
     - in
     - Answers from the router's ``cache_rsp_in``
   * - ``rsp_out``
     - out
     - WB and SnpRsp, in one ordered stream, to the router's
       ``cache_rsp_out``
   * - ``idle``
     - out
     - The select register, victim staging, request queue and answer queues
       are empty. Queued clean-victim addresses do not count, because they
       are hints that a reset may drop

The writeback buffer has an ``empty`` output, high when it holds no line.

Only ``clean_victim_*[cfg_banks(SIZE)-1:0]`` are used.

Requests
--------

The agent takes one bank request per cycle, round-robin over the banks, into a
select register. In the next cycle it stamps the request and moves it into a
two-request output queue, so a request taken in cycle ``t`` is stamped in
cycle ``t + 1`` and offered on ``req_out`` from cycle ``t + 2``. The select
register takes a new request in the cycle it is stamped, and stamping waits
while the output queue is full. Requests and the response stream below are
not ordered with each other, so a request may leave on ``req_out`` before a
SnpRsp that a bank sent earlier leaves on ``rsp_out``. The bank fills
``msg_type``, ``txn``, ``addr``, ``retry_count``, ``reserved`` and the miss's
own clean victim, if any. The agent fills the rest when it stamps the
request:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``src_node``
     - ``node_id``
   * - ``dst_node``
     - ``home_of(addr)``, or ``node_id`` when ``ring_enable`` is 0
   * - ``requester``
     - ``{io: 0, node: node_id}``
   * - ``wb_count``
     - this node's WB counter for ``dst_node``, counting every WB taken on
       ``wb_in`` before the stamp cycle
   * - ``victim0``, ``victim1``
     - an invalid slot is filled from the clean-victim queue of
       ``dst_node``, ``victim0`` first, oldest address first. A valid slot is
       left as the bank set it

Clean-victim queues
-------------------

The agent keeps a queue of four addresses for each home. A clean victim
reported in cycle ``t`` is staged for one cycle and joins the queue of its
line's home at the end of cycle ``t + 1``, so a request stamped in cycle
``t + 2`` or later can carry it. When several banks report in one cycle, their
addresses join in bank order. When a queue would hold more than four, its
oldest addresses are dropped. A dropped address only leaves a stale presence
bit at the home, which costs a snoop later.

When a request for line ``X`` is stamped, every copy of ``X`` is dropped from
the queue, from the staging register and from the reports of that same
cycle, and ``X`` is never carried in the request's own victim slots. The
addresses that the request carries leave the queue in the same cycle. A
resend of a retried request arrives from the bank with its victim slots
cleared and is filled from the queue like any other request, so an address
that was sent once is never sent again.

A bank must report a clean victim no later than the stamp cycle of a request
for the same line, because a report that arrived later would clear the node's
presence bit at the home while the node holds the line. With
``ring_enable`` low there is no snoop filter, so no report is queued and no
slot is filled.

Answers to the banks
--------------------

Each bank has its own answer queue of two messages. A message on ``rsp_in``
joins the queue of bank ``txn[6:3]`` and is offered on ``bank_rsp`` from the
next cycle if it is at the head. Each queue offers its messages in the order
they were taken, and the queues of different banks move independently.
``rsp_in.ready`` is high when the queue of the bank named by the offered
``txn`` had room at the start of the cycle, so a full queue takes nothing in
the cycle in which it drains, and no queue takes anything in the first cycle
after ``rst``. A message whose ``txn`` names no bank of this size goes to the
bank given by the low bits of ``txn[6:3]``. Its trackers do not expect it, so
the bank consumes it and logs it as ``ERR_PROTOCOL`` (T12).

A bank holds a Data answer at its input until the install pass has written
the line, about 7 cycles. The queues let Data for the other banks pass it,
and a second answer for the same bank waits in its queue behind it. Only a
third answer for that bank stops ``rsp_in``.

Response stream and writeback numbering
---------------------------------------

WB and SnpRsp messages enter a two-message queue, one per cycle. When both
inputs offer a message in one cycle, they alternate, WB first after a reset.
``rsp_out`` sends them in exactly the order they were taken, so a snoop
response produced after a WB was taken always follows that WB. Apart from
``wb_count`` a message leaves with the header and line it came in with, its
``poison`` bits included. The queue, the
WB counters and this arbiter are always-on logic, reset by ``rst_always_on``
only, and they take nothing in the first cycle after that reset.

``wb_in.ready`` depends only on the queue's room, the window below and
``snoop_rsp_in.valid``, never on the WB offered, and it does not reach the
writeback buffer's take decision.

The agent counts, per home, the WBs taken on ``wb_in`` in an 8-bit counter
(``WB_COUNT_BITS``). Taking a WB increments its home's counter, and the WB
leaves with the new value in ``wb_count``, so the n-th WB to a home carries
``n`` modulo 256. A request carries the counter's value in its stamp cycle.
The number is given when the WB joins the queue, not when it leaves
``rsp_out``. The writeback buffer frees the entry at that moment and wakes
requests waiting on that line in the next cycle, and a request for the line must then count
this WB.

The home compares counts modulo 256 and treats a difference of 128 or more as
a count already reached. The comparison stays exact for two reasons:

- Leading WBs are bounded by the agent. It records the ``wb_count`` of every
  request from its stamp cycle until its Data, GrantE, Retry or Comp is taken
  on ``rsp_in``. Every WB waits on ``wb_in`` in any cycle after one in which a
  home's counter was 126 or more above the count of such a request to that
  home. Because the check is made one cycle early on registered state, a WB
  never leads by more than 127. Holding back the WBs to every home keeps
  ``wb_in.ready`` independent of the WB's header, and the case is rare
  enough that the lost bandwidth does not matter. An answer releases the WBs
  two cycles after it is taken. No answer depends on a WB that has not been
  taken, because a snoop takes an unsent WB's data from the writeback buffer,
  so the wait always ends.
- Trailing WBs are bounded by the slots between this node and the home. The
  two messages of this queue count among those slots, which must hold fewer
  than 128 messages in all.

Writeback buffer
----------------

The buffer has ``cfg_wb_entries(SIZE)`` entries (16 at full size, 4 at layout
size) shared by every bank. The valid bits, line addresses and pushing banks
are kept in flops, because every bank searches them. The lines and their
poison bits are kept in an ``sp_ram_1r1w`` of one 514-bit word per entry. At
full size its 8,224 bits are above the flow's limit for an array in flops, so
the wrapper tiles it onto twelve ``fakeregfile_32x46`` macros. At layout size
the 2,056 bits stay in flops. The RAM has one read port, which serves the
snoop takes first and the WB offer otherwise.

.. list-table::
   :header-rows: 1

   * - Signal of ``sp_wb_if``
     - Direction at the buffer
     - Meaning
   * - ``reserve_allow``
     - out
     - The bank may take one entry reservation this cycle
   * - ``reserve_valid``
     - in
     - The bank asks for one reservation. It is taken in a cycle in which
       ``reserve_allow`` is also high, and refused otherwise
   * - ``release_valid``
     - in
     - The bank gives back one reservation that it will not push
   * - ``push_valid``, ``push_addr``, ``push_data``, ``push_poison``
     - in
     - A dirty victim with the poison of its beats, from the data array or
       from the core that returned it, for which the bank holds a
       reservation. The bank holds it until ``push_ready``
   * - ``push_ready``
     - out
     - The push is taken this cycle
   * - ``entry_valid[i]``, ``entry_addr[i]``
     - out
     - Every held entry, the same on every bank's port. Entries
       ``cfg_wb_entries(SIZE)`` to 15 are always invalid
   * - ``done_valid``, ``done_addr``
     - out
     - An entry pushed by this bank was freed in the previous cycle
   * - ``take_request``
     - in
     - A snoop of this bank is in its compare stage and may take in the next
       cycle
   * - ``take_allow``
     - out
     - The snoop in this bank's decide stage may take. High for at most one
       bank a cycle
   * - ``take_valid``, ``take_addr``
     - in
     - A snoop asks for a line of this bank, only in the cycle after
       ``take_allow`` was high
   * - ``take_hit``
     - out
     - In the cycle after ``take_valid``, the line was held and unsent
   * - ``take_data``, ``take_poison``
     - out
     - In the cycle after ``take_hit``, the taken line and its poison bits

A bank reserves an entry before it pushes a line, and every push uses one of
its reservations. Let ``room`` be the free entries less the reservations
held, both as registered at the start of the cycle. Each cycle the buffer
allows ``min(room, banks)`` banks to reserve, taking bank ``(turn + i) mod
banks`` for ``i`` below ``room``, where ``turn`` advances by one every cycle
from 0 after reset. A bank takes at most one reservation a cycle and may
give one back in any cycle. A request made while ``reserve_allow`` is low is
refused and counts nothing, so the bank can drive ``reserve_valid`` from a
register and ask again in the next cycle. The count of reservations never exceeds the free
entries, so a push always finds a free entry.

One push is taken per cycle, round-robin over the pushing banks, into the
lowest free entry. The entry is visible on ``entry_valid`` from the next
cycle. A bank must not push a line that the buffer already holds.

The oldest entry is offered on ``wb_out`` as a WB with ``msg_type`` =
``MSG_WB``, ``src_node`` = ``node_id``, ``dst_node`` = ``home_of(addr)`` (or
``node_id`` when ``ring_enable`` is 0), ``addr``, ``poison``, ``has_data`` = 1,
the line as data and every other field zero. The entry is freed when
``wb_out`` transfers, and the bank that pushed it sees ``done_valid`` with the
address in the next cycle, the first in which the entry is gone from
``entry_valid``.

The offer is made from the RAM output. In a cycle in which the buffer holds
a line, makes no take read and has no line loaded, it reads the oldest entry,
and that entry is offered from the next cycle. A loaded entry stays loaded
until it transfers or a take reads the RAM. A pushed line can therefore be
offered two cycles after its push at the earliest, and one WB leaves at most
every other cycle.

Takes are granted a cycle ahead, because the RAM reads one line a cycle. A
bank raises ``take_request`` for every snoop lookup in its compare stage.
Each cycle the buffer picks one requesting bank, round-robin, and raises its
``take_allow`` in the next cycle, when that snoop is in the decide stage. A
snoop that finds an unsent entry of its line while its bank is not allowed is
looked up again. The round-robin order lets a bank that was refused win
within ``banks - 1`` refusals.

A take from bank ``b`` matches only entries that bank ``b`` pushed. The buffer
registers each take and matches it against its entries in the next cycle, so
no path runs from one bank's take to another bank's outputs. A take that
matches an entry answers ``take_hit`` in that cycle, cancels its WB, frees the
entry (``done_valid`` on bank ``b`` in the cycle after), and reads the line,
which appears on ``take_data`` and ``take_poison`` in the cycle after the hit.
A take of the offered entry wins over its send, because the offer is held in
any cycle in which its bank's take matches, so ``take_hit`` never depends on
``wb_out.ready``. A WB that left before the match makes the take miss, and
the snoop response that follows enters the response stream after the WB.

Three rules make ``wb_out`` differ from a plain source:

- If a take hits the entry that ``wb_out`` is offering, the offer is
  withdrawn. The next oldest entry is
  read in the next cycle and offered in the cycle after.
- If the bank of the offered entry takes any of its entries, ``valid`` is
  low for that cycle, so a bank never sees two entries freed in one cycle.
- If any take hits, ``valid`` is low in the next cycle, because the take read
  replaced the offered line at the RAM output. The same entry is read again
  in the first later cycle without a take read and offered from the cycle
  after that.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst`` (cache domain)
     - Clears the writeback buffer, its reservations and its take
       allowance, the select
       register and output queue of the requests, the victim queues and
       staging, the answer queues and the record of unanswered requests.
       Held WBs and queued addresses are lost. The ports of these parts take
       nothing while it is high
   * - ``rst_always_on`` (node)
     - Clears the WB counters, the response stream and its arbiter

The node's ``rst`` drives both. The power manager holds the cache domain's
``rst`` alone during cache off, after the flush has emptied the writeback
buffer, so the WB numbering carries on across it and the always-on responder
keeps using the response stream.

Verification
------------

``wb_buffer_basic`` and ``cache_agent_basic`` run both sizes against reference
models in their testbenches, with random stalls, a phase with the outputs
stopped until every buffer is full, and a phase draining at full rate.

- ``wb_buffer_basic`` checks the entries every bank sees, oldest-first sending
  and the WB header, the cycles in which a WB is offered, the number of banks
  allowed to reserve in every cycle, reservations given back, push
  arbitration, one take allowance a cycle among the requesting banks, takes
  from every bank including takes of the entry being sent in the same cycle
  and takes that hold the WB back, the taken line one cycle after the hit,
  ``done`` pulses, a reset in mid-traffic with a push in the first cycle after
  it, and the standalone ``dst_node``.
- ``cache_agent_basic`` checks every request header against a model of the
  victim queues and WB counters, the round-robin bound, the answer queue of every bank,
  the order and numbering of the response stream, stray answers at the
  layout size going to the bank of their low bank bits, a WB held back 128 numbers
  ahead of an unanswered request, a cache-domain reset in mid-traffic with the
  WB numbering carried across it, a node reset, and the standalone build.
  Its Data answers grant S, E and M, about a quarter of its Comp answers carry
  ``error`` = 1, and the test fails unless each of these reaches a bank.
