I/O coherence port
==================

The I/O coherence port (``sp_io_port``) turns the bursts of the AXI4 slave
``s_axi_*`` into line operations of the node's I/O agent. A burst is split into
the lines it touches. A read becomes one RdOnce per line, and a write becomes
one WrFull or WrPtl per line. Each line operation is held by one of 16 I/O
trackers from the first beat that opens it until its answer has been passed
back to the AXI master, and the tracker index is the ``txn`` of its messages.
Line operations of different bursts, IDs and lines are in flight together.

The port is always-on logic. It is reset by ``rst`` alone, and it keeps serving
while the cache domain is held in reset. Requests from the I/O agent are never
cache requests, so the home snoops this node's cache agent for them like any
other holder, and while the cache is off the snoop responder answers those
snoops.

AXI4 slave
----------

The port is an AXI4 slave with 256-bit data and 4-bit IDs. It has no
``AxCACHE``, ``AxPROT``, ``AxQOS`` or user signals.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Taken when
   * - Write address
     - ``s_axi_awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awlock``
     - The write address queue (two bursts) has room
   * - Write data
     - ``s_axi_wdata``, ``wstrb``, ``wlast``
     - The burst's address has been taken, and the write data register is
       empty or its beat moves on in the same cycle
   * - Write response
     - ``s_axi_bid``, ``bresp``
     - One per burst, held until ``s_axi_bready``
   * - Read address
     - ``s_axi_arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
       ``arlock``
     - The read address queue (two bursts) has room
   * - Read data
     - ``s_axi_rid``, ``rdata``, ``rresp``, ``rlast``
     - Held until ``s_axi_rready``

A taken write beat waits in the write data register for one cycle or more
before it reaches the trackers. The register passes one beat a cycle, so it
adds a cycle of latency to a write and costs no bandwidth.

No ready output depends on the valid input of its channel. The port waits
for a burst's write address, and for the beats of every earlier write burst,
before it takes that burst's data, so you must not make the write address wait
for the write data. ``WLAST`` is not used
to end a burst, because the port counts the beats from ``AWLEN``. The bound
checker flags a ``WLAST`` that disagrees with that count.

Bursts
~~~~~~

.. list-table::
   :header-rows: 1

   * - Burst
     - Handling
   * - INCR, ``AxSIZE`` 0 to 5, 1 to 256 beats
     - Served. The first beat may be unaligned, and each later beat starts at
       the next ``AxSIZE`` boundary
   * - WRAP, ``AxSIZE`` 0 to 5, 2, 4, 8 or 16 beats
     - Served, wrapping at the boundary of ``AxLEN + 1`` times the beat size
   * - FIXED, WRAP of another length, the reserved burst type, or
       ``AxSIZE`` above 5
     - Not served. SLVERR for the whole burst, with no ring message
   * - Any burst whose address has a bit set at or above ``MEM_PA_BITS``
       (44), so above 16 TiB
     - Outside memory. DECERR for the whole burst, with no ring message
   * - ``AxLOCK`` = 1 (exclusive access)
     - Served as a normal access and answered OKAY, never EXOKAY, because
       there is no exclusive monitor. An exclusive write therefore always
       updates memory

Memory occupies the physical addresses below 2\ :sup:`44` in both builds. An
INCR burst must not cross a 4 KiB boundary. If one does, its addresses wrap to
the start of the same 4 KiB page, and the bound checker flags it. A WRAP burst
must start at an address aligned to ``AxSIZE``, and the port aligns it down if
it does not.

Narrow and unaligned transfers use the byte lanes of their address, as AXI4
defines them. A write strobe outside the lanes of its beat is ignored. A read
beat carries the whole 32-byte half of the line that holds the beat's
address, so the lanes outside the beat hold the neighbouring bytes of that
line.

Line operations
---------------

The port walks each burst one beat per cycle, in beat order, and puts each beat
into a line operation:

- A read beat opens a new operation when it is the first of its burst, when its
  line differs from that of the beat before it, or when its address is lower
  than that of the beat before it (a wrap). Each read operation therefore holds
  beats in ascending address order.
- A write beat opens a new operation when it is the first of its burst or when
  its line differs from that of the beat before it. A WRAP burst that returns
  to its first line opens a second operation for that line.
- A burst that is not served (outside memory, or a burst type, length or size
  that is not served) is one operation, whatever its length.

A read operation becomes RdOnce. A write operation becomes WrFull when all 64
bytes of its line are strobed, WrPtl with ``byte_mask`` set to the strobed
bytes when some are, and sends nothing when none is. A write operation is sent
only after its last beat has been taken. A read operation can be sent from the
cycle after its first beat.

A read operation takes a tracker when its first beat is taken, and a write
operation when its first beat leaves the write data register. When no tracker
is free, the read walk stops, and a write beat that would open an operation
stays in the register, with ``WREADY`` low, until one is free. A beat that
continues the write operation of the beat before it always moves on. A write beat and a read beat
that open operations in the same cycle get two trackers, and the write
operation counts as the older of the two.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Operations that meet
     - Outcome
   * - Two operations on one line, any IDs, reads or writes
     - Sent one at a time, in the order they were opened. The younger is sent
       after the answer (Data or Comp) to the older has been taken, so the
       agent never has two requests in flight for one line.
   * - Write operations of one ID
     - Each is sent only after the Comp of every older write operation of that
       ID. A Comp means that every snoop response has arrived at the home and
       that every later read of the line returns the new data, so writes of one
       ID become visible in order.
   * - Write bursts of one ID
     - B responses in burst order.
   * - Read operations of one ID
     - Sent in any order and in flight together. R beats return in burst
       order and in beat order within a burst.
   * - Reads and writes of one ID, different lines
     - No order, as AXI4 allows.
   * - Different IDs, different lines
     - No order. Up to 16 operations are in flight. R beats of different IDs
       can be interleaved beat by beat.
   * - A burst that is not served
     - Takes its place in the order of its ID like any other, so its B
       response or R beats wait for those of older bursts of the same ID.
   * - No free tracker
     - New operations wait. Operations already held go on.

Requests
--------

The port offers one request at a time on ``io_req``. Among the trackers ready
to send, a reserved resend goes first, and otherwise the order is round-robin.

.. list-table::
   :header-rows: 1

   * - Field
     - RdOnce
     - WrFull
     - WrPtl
   * - ``src_node``, ``requester``
     - ``node_id``, ``{io: 1, node: node_id}``
     - same
     - same
   * - ``dst_node``
     - ``home_of(addr)`` in the ring build, ``node_id`` in the standalone
       build
     - same
     - same
   * - ``txn``
     - Tracker index, 0 to 15
     - same
     - same
   * - ``retry_count``
     - Retries this operation has had, saturating at 15
     - same
     - same
   * - ``reserved``
     - Set on every resend after a Retry with ``reserved``
     - same
     - same
   * - ``byte_mask``
     - 0
     - 0
     - strobed bytes
   * - ``has_data``, data
     - 0, zero
     - 1, the line
     - 1, the line with the unstrobed bytes zero

Every other header field is zero, ``poison`` included, because the AXI slave
carries no poison. A partial write therefore clears the poison of a 32-byte
half of its line only when it strobes every byte of that half, as the Memory
port section gives.

Answers
-------

``io_rsp`` is ready in every cycle outside reset, so answers never wait.

.. list-table::
   :header-rows: 1

   * - Answer
     - Tracker waiting for
     - Action
   * - Data
     - RdOnce
     - The line is kept with its ``poison`` and ``error`` bits until its beats
       have been returned
   * - Comp
     - WrFull or WrPtl
     - The operation is complete, SLVERR for its burst if ``error`` is set
   * - Comp with ``error`` = 1
     - RdOnce
     - Every beat of the operation is answered SLVERR with zero data
   * - Retry
     - any request
     - The tracker waits ``cfg.retry_backoff`` cycles after the Retry is
       taken, then resends with ``retry_count`` plus one. A Retry with
       ``reserved`` = 1 marks every later resend of that operation reserved
   * - Anything else
     - any
     - Consumed and reported as a protocol error, with no change to any
       tracker

An answer is unexpected when its ``txn`` is 16 or above, when its tracker has
no request in flight, or when its type does not fit the request (Data for a
write, GrantE, or Comp without ``error`` for a read). The home decides when a
request is reserved from ``cfg.retry_limit``. The port only carries the count.

Responses on the AXI side
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - ``BRESP``
     - ``RRESP`` of a beat
   * - Outside memory
     - DECERR
     - DECERR, zero data
   * - Burst type, length or size not served
     - SLVERR
     - SLVERR, zero data
   * - Data with ``error`` set, or Comp with ``error`` set
     - SLVERR for the burst
     - SLVERR on every beat of the line
   * - Data with the ``poison`` bit of the beat's half set
     - (not applicable)
     - SLVERR on that beat
   * - Otherwise, exclusive accesses included
     - OKAY
     - OKAY

A write burst's B response is the most severe of its line operations, in the
order DECERR, SLVERR, OKAY.

Errors
------

The port reports on ``err`` (``err_report_t``) every event in the cycle after
the event. When events meet in one cycle, the first in the table order gives
``err.kind`` and ``err.addr``, and the others are counted in ``err.more``, as
the Registers section describes.

.. list-table::
   :header-rows: 1

   * - Event
     - ``err.kind``
     - ``err.addr``
   * - Unexpected answer on ``io_rsp``
     - ``ERR_PROTOCOL``
     - Line of the message
   * - Data with ``poison`` or ``error``, or Comp with ``error``
     - ``ERR_IO_SLVERR``
     - Line of the operation
   * - Write burst outside memory
     - ``ERR_IO_DECERR``
     - Line of the burst address
   * - Read burst outside memory
     - ``ERR_IO_DECERR``
     - Line of the burst address
   * - Burst type, length or size not served, write then read
     - ``ERR_IO_SLVERR``
     - Line of the burst address
   * - Exclusive access, write then read
     - ``ERR_IO_EXCLUSIVE``
     - Line of the burst address

A write burst's event is reported in the cycle after its first beat is taken
on W, so it does not wait for the write data register. A read burst has no
beat on AR, and its event is reported in the cycle after its first line
operation is taken, which can be later than the AR transfer.

Reset
-----

``rst`` clears every tracker, queue and counter of the port. While ``rst`` is
high and in the first cycle after it falls, ``AWREADY``, ``WREADY`` and
``ARREADY`` are low, and ``BVALID``, ``RVALID`` and ``io_req.valid`` are low
from the first cycle of ``rst``. A transfer offered in the first cycle after
``rst`` falls is taken in the second. Bursts that were in progress at the
reset get no response, and their line operations are dropped. Because the
router and the home share ``rst``, no answer to a dropped request arrives
afterwards. The cache-domain reset does not reach the port.

Settings
--------

The port reads ``cfg.retry_backoff`` from the run-time settings. Its reset
default in ``CFG_DEFAULT`` is 8 cycles.

Verification
------------

``make io_random`` and ``make io_reset`` run the unit testbench in
``dv/io``. An AXI4 master model sends random INCR, WRAP and FIXED bursts with
narrow, unaligned and partly strobed beats, exclusive accesses and addresses
outside memory, from four IDs over a small set of lines so that operations
meet on one line. A model of the router answers each request after a random
delay with Data, Comp, Retry or Retry with ``reserved``, and poisons or fails
the lines of its error lists. Every channel is stalled in three phases: random
stalls, then no draining until every queue is full, then full rate. The
testbench checks every request against its own split of the bursts (line,
type, mask, data and per-ID write order), the retry count, ``reserved`` and the
backoff of every resend, every response against the expected code, and every
read byte against the values the line could hold. ``io_reset`` adds resets in
mid-traffic and a burst offered in the first cycle after each reset.
