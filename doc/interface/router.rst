Message router
==============

The message router (``sp_msg_router``) connects the cache agent, the I/O
agent and the home agent of a node to each other and to the ring stop. Every
port is an ``sp_msg_if`` channel that moves one whole message (header and
line) per transfer under ``valid`` and ``ready``. Each port carries one
message class.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Class
   * - ``cache_req_out``, ``io_req_out``
     - into the router
     - request
   * - ``cache_rsp_out`` (writebacks and snoop responses), ``home_rsp_out``
     - into the router
     - response
   * - ``home_snp_out``
     - into the router
     - snoop
   * - ``ring_eject_req``, ``ring_eject_snp``, ``ring_eject_rsp``
     - into the router
     - one each
   * - ``home_req_in``
     - out of the router
     - request
   * - ``home_rsp_in``, ``cache_rsp_in``, ``io_rsp_in``
     - out of the router
     - response
   * - ``cache_snp_in``
     - out of the router
     - snoop
   * - ``ring_inject_req``, ``ring_inject_snp``, ``ring_inject_rsp``
     - out of the router
     - one each

Steering
--------

A message from an agent whose ``dst_node`` is another node goes to the ring
inject port of its class. A message whose ``dst_node`` is this node stays in
the node and never enters the ring. Every message ejected by the ring stop
stays in the node. A message that stays goes to the port given by its class:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Port
   * - request
     - every message
     - ``home_req_in``
   * - snoop
     - every message
     - ``cache_snp_in``
   * - response
     - ``msg_to_home(msg_type)`` (WB, SnpRsp)
     - ``home_rsp_in``
   * - response
     - otherwise, ``requester.io`` set
     - ``io_rsp_in``
   * - response
     - otherwise
     - ``cache_rsp_in``

Ordering and arbitration
------------------------

Each output port has a queue of two messages. Each cycle, every output port
picks one of the input ports whose current message is steered to it,
round-robin, and moves that message into its queue when the queue has room.
A message moves in one transfer, so the arbitration is at message granularity.
A message can leave the router in the cycle after it was taken, so the router
adds one registered stage to every path.

Every input port is served in its own order. The router takes the message that
an input port offers and nothing behind it, so a message waits until its own
output port has room, and the messages behind it wait too, even when they are
steered elsewhere. The router never lets a later message of an input port
overtake an earlier one. Messages of one input port that go to one output port
therefore leave in the order they arrived. Since one agent sends one class on
one port, messages of one class between one pair of agents keep their order,
and together with the fixed ring routes this holds between nodes as well.

Note that an output port that is held by its agent can stop an input port.
The agents must not make a class wait for a class that depends on it. Responses
are always taken, snoops are taken once responses flow, and requests are
taken or answered with a retry once responses flow.

Standalone build
----------------

With ``RING_EN = 0`` every message stays in the node, whatever its
``dst_node``. A message that names another node is a protocol error, and the
router's checker asserts on it. The ring inject ports drive ``valid`` low with
a zero header and line, and the ring eject ports drive ``ready`` low.

Reset
-----

While ``rst`` is high, no input port is ready and no output port is valid.
Messages held in the router are lost at reset. The output queues have room
again from the second cycle after reset ends, so a message offered in the
first cycle is taken in the second at the earliest.
