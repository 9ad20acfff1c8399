Ring links and the ring stop
============================

Each node has two ring links, east to node ``node_id + 1`` and west to node
``node_id - 1`` (modulo four). A link carries one bundle in each direction.
The flits of the clockwise ring leave on ``east_out`` and arrive on
``west_in``, and the flits of the counter-clockwise ring leave on ``west_out``
and arrive on ``east_in``.

Link signals
------------

Every bundle has the signals below. The ``*_out_*`` ports of one node are
wired to the ``*_in_*`` ports of its neighbour through the die-to-die PHY,
which is a pure delay of 1 to 12 cycles applied to the whole bundle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``flit``
     - 256
     - Flit payload
   * - ``valid``
     - 1
     - A flit is present this cycle
   * - ``flit_class``
     - 2
     - Message class of the flit (``CLASS_REQ``, ``CLASS_SNP``, ``CLASS_RSP``)
   * - ``last``
     - 1
     - Final flit of its message
   * - ``credit``
     - 3
     - One slot returned, per class, for flits that travel the other way on
       this link
   * - ``wake``
     - 1
     - Asserted in the cycle before any cycle in which ``valid`` or a
       ``credit`` bit is asserted
   * - ``ready``
     - 1
     - The sending stop is out of reset

Messages on a link
------------------

A message is one header flit, followed by two data flits when the header's
``has_data`` bit is set. The header flit holds ``msg_hdr_t`` in its low
``HDR_BITS`` bits, and the rest of the flit is zero. The first data flit
carries line bits 255 to 0 and the second carries bits 511 to 256. The flits of
one message are sent on consecutive cycles and are never interleaved with
another message on the same link direction. Every flit carries the class of
its message, and ``last`` is set on the final one.

Credits count whole message slots, one counter per class for each link
direction. A stop sends the header flit of a message only when it holds a
credit of the message's class for that link, and the credit is spent with the
header. The receiver returns the slot on its ``credit`` output once the
message has left its buffer, whether it was ejected or passed on. Slot counts
per class are parameters of the ring stop (``REQ_SLOTS``, ``SNP_SLOTS``,
``RSP_SLOTS``).

Link start-up and reset
-----------------------

A stop drives ``ready`` low while it is in reset and for the first 16 cycles
after it, and high after that. In reset it also drives ``valid``, ``credit``
and ``wake`` low. The 16 cycles are longer than the longest link
delay, so every flit and credit that a neighbour sent before the reset has
arrived, and been discarded, before the stop uses its links again. While a
stop sees its neighbour's ``ready`` low, or its own ``ready`` is low, it
clears every credit it holds for that link, sends no flit on it, discards the
flits and credits arriving on it and treats all of its own free slots for
that link as not yet returned. Once its own ``ready`` and the neighbour's
``ready`` are both high, it returns its free slots at one per class per cycle
until all of them are returned. A sender therefore starts at zero credits and
never assumes a buffer depth. The four nodes of a complex are reset together,
and their releases can differ by any number of cycles. A message that was cut
short by its sender's reset is discarded by the receiver, and a message that
a stop had started to send when its neighbour's ``ready`` fell is sent again
from its header once the link is back. Messages that were in flight when the
ring was reset are lost. A header that arrives when the receiver has returned
no free slot of its class is a protocol error, and its message is
discarded.

Routing and arbitration
-----------------------

A message is sent to its destination directly when that node is one hop away.
The opposite node is reached clockwise from nodes 0 and 2 and
counter-clockwise from nodes 1 and 3. A message keeps its direction at every
stop it passes, so messages of one class from one source to one destination
arrive in the order they were sent. A message whose destination is the stop's
own node is ejected to the router through the class's eject port. A message
never leaves the ring at any other stop.

At each output, a message already on the ring goes ahead of one being
injected. An injected message needs two free slots of its class downstream,
and a passing message needs one (bubble flow control). An injection that has
waited 16 cycles takes the next message boundary at which it has two credits,
and passing messages of its class are held back until it has gone, so every
injection leaves within a bound. Passing messages of the other classes keep
going, because holding them would make one class wait for another's credits.
When several classes are waiting at one output, each group (waited
injections, passing messages, other injections) is served round-robin by
class. A message leaves on consecutive cycles once its header has gone.

Injection and ejection
----------------------

The ring stop exchanges whole messages with the router through ``sp_msg_if``
channels, one inject port and one eject port per class (``inject_req``,
``inject_snp``, ``inject_rsp``, ``eject_req``, ``eject_snp``,
``eject_rsp``). A transfer carries the header and the line in one cycle under
``valid`` and ``ready``. An injected message must name another node as its
destination. An ejected message can be held by the router for any time. It
then keeps its slot and the slots behind it, and it stays on the eject port
unchanged until the router takes it. The two input links take turns at each
eject port. No inject port is ready, and no eject port is valid, while the
stop is in reset.

Clock gating
------------

The stop's datapath (message buffers and serializers) sits behind a clock
gate. The gate closes when every buffer of the stop is empty and nothing is
being sent, and it opens in the cycle that ``wake`` is seen on either input
link or a router inject port is valid. It also stays open in reset and until
the stop's own ``ready`` rises. After the last such cycle it stays open for
``idle_limit`` more cycles, which ``sp_node`` drives from ``cfg.ring_idle``
(default 0). Because ``wake`` leads every flit and
credit by one cycle, the gate is open in every cycle in which a flit or credit
arrives. The credit counters, the ``ready`` logic and the wake inputs run on
the free-running clock. The stop shows the gate enable on its
``gate_enable`` output for the testbench.

Ring stop ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Direction
   * - ``clk``, ``rst``
     - logic
     - in
   * - ``node_id``
     - ``node_id_t``
     - in
   * - ``test_enable``
     - logic
     - in
   * - ``east_out``, ``west_out``
     - ``sp_link_if.out``
     - out
   * - ``east_in``, ``west_in``
     - ``sp_link_if.in``
     - in
   * - ``inject_req``, ``inject_snp``, ``inject_rsp``
     - ``sp_msg_if.sink``
     - from the router
   * - ``eject_req``, ``eject_snp``, ``eject_rsp``
     - ``sp_msg_if.source``
     - to the router
   * - ``gate_enable``
     - logic
     - out

Parameters and timing
---------------------

A slot holds a whole message. The defaults below keep a link near full rate
at 12 cycles of delay with about three quarters of the flits in the response
class, most of them in three-flit messages.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``REQ_SLOTS``
     - 8
     - Request slots per input link
   * - ``SNP_SLOTS``
     - 4
     - Snoop slots per input link
   * - ``RSP_SLOTS``
     - 12
     - Response slots per input link

A message is stored whole before it leaves a stop. Each class keeps its slots
in a RAM behind the project's 1R1W wrapper, and the oldest message is read
ahead into the RAM's output register, so a message can leave in the cycle
after its last flit is stored and messages of one class can leave back to
back. The latencies below are measured with an idle stop, from port to port.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Header in on a link to header out on the other link, one-flit message
     - 4
   * - Header in to header out, three-flit message
     - 6
   * - Inject transfer to eject ``valid`` one hop away, link delay 0, one-flit
       message
     - 5
   * - The same for a three-flit message
     - 7
   * - A returned slot, from the cycle its message leaves the buffer to
       ``credit`` out
     - 2
   * - ``credit`` in to a header that spends it, out
     - 3
