Memory port
===========

The memory port (``sp_mem_port``) turns the home agent's line reads and writes
into AXI4 transactions on the node's memory master. Every transaction is one
beat of 512 bits, a whole line. The port keeps reads and writes to one line in
the order the home issued them, which the home relies on when it serializes a
line.

Home side
---------

The home side is ``sp_mem_if.port``.

.. list-table::
   :header-rows: 1

   * - Signal group
     - Rule
   * - ``read_valid``, ``read_addr``, ``read_id``, ``read_ready``
     - A line read. ``read_id`` is the home tracker index, and the home never
       has two reads outstanding with one ID. At most 8 reads wait in the read
       queue, and ``read_ready`` is low while it is full.
   * - ``read_data_*``
     - One cycle per read, in the cycle after RDATA is taken, with the read's
       ID. There is no ready: the home takes it in any cycle.
       ``read_data_poison`` is RUSER and ``read_data_error`` is set when RRESP
       is SLVERR or DECERR.
   * - ``write_valid``, ``write_addr``, ``write_data``, ``write_mask``,
       ``write_poison``, ``write_ready``
     - A line write of the bytes in ``write_mask``. The port tracks up to 64
       writes from acceptance until their write response, and keeps the line
       of up to 8 of them until it is sent on W. ``write_ready`` is low while
       64 writes are tracked or 8 lines wait to be sent.

``read_ready`` and ``write_ready`` are low during ``rst``. ``write_ready`` is
also low in the first cycle after ``rst``. A read and a write taken in the
same cycle count as the read first.

After W a write entry keeps only its line address, which is all that the
ordering rules below need until the write response. The port can therefore
have 64 writes open, one write response latency long, with 8 lines of
storage.

AXI4 master
-----------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - AWLEN, ARLEN
     - 0 (one beat)
   * - AWSIZE, ARSIZE
     - 6 (64 bytes)
   * - AWBURST, ARBURST
     - INCR
   * - WSTRB
     - ``write_mask``
   * - WUSER, RUSER
     - Poison of the low (bit 0) and high (bit 1) 256-bit half of the line
   * - WLAST
     - 1
   * - AWID
     - Write entry (0 to 63)
   * - ARID
     - ``read_id``
   * - BREADY, RREADY
     - 1 outside reset

The channel address drops the home bits in the ring build, because the memory
behind one home is dense. With PA the line's physical address:

.. list-table::
   :header-rows: 1

   * - Build
     - AWADDR and ARADDR
   * - Ring (``RING_EN`` = 1)
     - {2'b00, PA[45:14], PA[11:0]}
   * - Standalone (``RING_EN`` = 0)
     - PA[45:0]

PA[5:0] is always zero.

Poison in memory
~~~~~~~~~~~~~~~~

Your memory controller must keep the poison of every line per 256-bit half
and return it on RUSER with each read of the line. A write sets the poison of
each half by the bytes of that half that WSTRB enables:

.. list-table::
   :header-rows: 1

   * - Bytes of the half enabled
     - Poison of the half after the write
   * - All 32
     - Its WUSER bit
   * - Some but not all
     - Set if it was set before or its WUSER bit is set
   * - None
     - Unchanged

A half that is written in part stays poisoned, because the controller merges
the bytes that WSTRB leaves out from the stored data, which are still bad.
The home writes whole lines, except for a partial I/O write that no holder
answered with data, which it sends as a masked write with WUSER clear. Such a
write therefore clears the poison of a half only when it covers every byte of
that half. The home merges a partial I/O write into an owner's dirty line by
the same rule, as the I/O writes of the Ring and home protocol section give.

Ordering
--------

A read waits until every write to its line taken before it has its write
response, so it returns the written data. A write waits until every read of its
line taken before it has returned its data, and until every earlier write to its
line has its response. Nothing else orders two accesses:

- Reads that are not waiting are issued to AR oldest first, so younger reads to
  other lines pass a read that waits for its line. Two reads of one line with no
  write between them may be issued in either order, because they return the
  same data.
- Writes are issued in the order taken, each with AW and W in any order between
  the two. A write that waits for a read of its line holds the writes behind it.
- Read data returns in any order across IDs.

A read offered on AR stays there, with the same ID and address, until it is
taken, even when an older read becomes ready meanwhile. A waiting read keeps its
place in the read queue, so when all 8 places hold reads that wait, ``read_ready``
is low until one of their writes is answered.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - ``err.kind``
     - ``err.addr``
   * - RRESP SLVERR or DECERR
     - ``ERR_MEM_READ``
     - Line of the read
   * - BRESP SLVERR or DECERR
     - ``ERR_MEM_WRITE``
     - Line of the write

A read error is reported in the same cycle as its ``read_data_valid``, and a
write error in the cycle after its response. When both meet in one cycle, the
read error gives ``err.kind`` and ``err.addr`` and the write error is counted
in ``err.more``. The home does not see write errors. Data with a read error is
still delivered, with ``read_data_error`` set.

Verification
------------

``make memport_order`` and ``make memport_errors`` drive random reads and writes
to four lines through the port in both builds against an AXI4 memory model with
random latency, random ready on every channel, out-of-order read data across IDs
and out-of-order write responses. The model applies a write when it sends the
response and samples a read when it sends the data, so a read or write let
through out of order returns stale data. The order test checks every read
against a line store updated in acceptance order. The error test injects SLVERR
and DECERR on a tenth of the responses and checks that every one is delivered
and reported once. Both tests end by holding the read data in the memory model
and sending a read with each of the 64 IDs, which must all be outstanding at
once.

``make memport_bypass`` holds the write response of one line and reads that
line twice behind the write, then reads 48 other lines. Each of those must be
issued on AR within 4 cycles of acceptance and return while the held line still
waits. The two held reads must be issued only after the write response and
return the written data.
