Data array controller
=====================

Each bank has one data array controller (``sp_data_array``), placed inside
``sp_bank`` and driven by the tag pipeline through ``sp_data_array_if``. It
reads or writes one whole line, both 32-byte beats, per access, and takes one
access every cycle. The array is split into four way groups of four ways
each. Every way group is one ``sp_ram_sp`` of ``cfg_sets(SIZE)`` x 4 rows of
576 bits, and only the group that holds the addressed way is enabled on an
access.

Storage
-------

A row holds one line of one way. The row address is ``{request_set,
request_way[1:0]}`` and the group is ``request_way[3:2]``. Each beat is kept as
four (72,64) SECDED words, encoded with ``sp_secded_enc`` (a Hsiao code whose
data columns are the odd-weight 8-bit vectors of weight three or more, in order
of weight and then of value).

.. list-table::
   :header-rows: 1

   * - Row bits
     - Contents
   * - ``b*288 + w*72 + 63`` to ``b*288 + w*72``
     - data bits ``b*256 + w*64 + 63`` to ``b*256 + w*64`` of the line
   * - ``b*288 + w*72 + 71`` to ``b*288 + w*72 + 64``
     - check bits of that word

Here ``b`` is the beat (0 or 1) and ``w`` the word within the beat (0 to 3).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``clk``
     - in
     - Free-running clock of the sleep registers
   * - ``gated_clk``
     - in
     - The bank's gated clock, for the requests, the macros and the read path
   * - ``rst``
     - in
     - Synchronous reset
   * - ``request_valid``, ``request_write``
     - in
     - One access this cycle, and whether it writes
   * - ``request_set``, ``request_way``
     - in
     - Set (the low ``cfg_set_bits(SIZE)`` bits are used) and way
   * - ``request_data``, ``request_poison``
     - in
     - Line to write, and a poison bit per beat
   * - ``read_valid``, ``read_data``
     - out
     - Corrected line, exactly ``DATA_READ_LATENCY`` (3) cycles after the
       read request
   * - ``read_poison``
     - out
     - Per beat, the beat could not be corrected or was stored poisoned
   * - ``read_corrected``, ``read_uncorrected``
     - out
     - A single-bit error was corrected, or a new uncorrectable error was
       found, in this read
   * - ``group_sleep``
     - in
     - Per way group, the group's macros are asleep
   * - ``shutdown``
     - in
     - Every macro is shut down

Timing
------

A request in cycle ``t`` is registered at the end of that cycle, in flops of
the addressed way group, and the group's macros perform it at the end of cycle
``t + 1``. The row read by the macros is registered at the end of cycle
``t + 2``, again in flops of that way group. In cycle ``t + 3`` the held row of
the group is selected and decoded, and ``read_valid`` is returned with the
corrected data and the flags. ``read_valid`` comes from a register, but the
data, the flags and ``read_poison`` come from the held row through the way
select and the SECDED decode, so you must register them before any further
logic of length. A read in the cycle after a write to the same row returns the
new data. ``read_data``, the flags and ``read_poison`` are zero whenever
``read_valid`` is low.

Every register except the sleep registers is clocked by ``gated_clk``, which
must run from the cycle of a request until its read data is returned. The
bank's gate stays open that long, because a request keeps the bank busy.

Each way group registers its own copy of the enable, write enable and row
address, and its own copy of the row that its macros return, so that no
request net reaches all of the macros and no macro output crosses the bank
in the cycle in which it is read. Note that a bit flipped in a RAM model in
cycle ``t + 1`` is overwritten by a write requested in cycle ``t``.

Errors and poison
-----------------

.. list-table::
   :header-rows: 1

   * - Stored word
     - ``read_data``
     - ``read_poison`` of its beat
     - Flag
   * - no error
     - as written
     - 0
     - none
   * - one bit flipped, data or check
     - corrected
     - 0
     - ``read_corrected``
   * - two bits flipped
     - not corrected
     - 1
     - ``read_uncorrected``
   * - written with its beat's ``request_poison`` set
     - as written
     - 1
     - none

A beat written with ``request_poison`` set is stored with every check bit
inverted. The resulting all-ones syndrome has even weight, so the word always
decodes as uncorrectable, and the beat reads back poisoned. Because the
poison was already reported when the data was first found bad,
``read_uncorrected`` is not raised for a word whose syndrome is exactly all
ones. Note that 8 of the 2556 bit pairs of a word also give that syndrome, so a
real double error on those pairs is delivered poisoned but not flagged. All
four words of a poisoned beat carry the pattern, so a later single-bit error
in one of them still leaves the beat poisoned. Three or more flipped bits in
one word are outside the code's guarantee and may be miscorrected.

The tag pipeline sets ``request_poison`` for every beat whose data came
poisoned, in the home's Data, in a core's WbDirty or in a core's answer to a
snoop. The bank turns ``read_corrected`` and ``read_uncorrected`` into its
error reports. The controller itself logs nothing.

Sleep, shutdown and reset
-------------------------

``group_sleep[g]`` blocks every access to way group ``g`` and keeps its
contents, because the ASAP7 macros have no sleep pins of their own. It is
registered on ``clk``, so it reaches the macros one cycle later whether or not
``gated_clk`` runs, as it must for the bank's idle sleep, which rises after the
bank's gate has closed. While ``gated_clk`` runs, the sleep and request
registers load at the same edge, so a request made in the cycle in which
``group_sleep[g]`` falls is performed. ``shutdown`` blocks every access and
loses the contents, so you must treat every line as invalid after it. You must
not send a request to a group whose ``group_sleep`` bit is set, or while
``shutdown`` is set. The bound checker asserts this, and the request is not
performed. It also asserts that each group's macro sleep input equals its
``group_sleep`` bit of the previous ``clk`` cycle.

While ``rst`` is high every request is ignored, writes included. A request
made in the cycle before ``rst`` rises is dropped as well, and a read whose
data has not been returned by the first reset cycle is dropped. A
request in the first cycle after ``rst`` falls is served normally. The RAM
contents survive ``rst`` but are never relied on.

Verification
------------

The ``data_array_ecc`` test runs both sizes against a reference array in the
testbench. It injects errors by flipping bits in the RAM models through
hierarchical references, and it checks:

- every single-bit position of both beats is corrected and flagged,
- every bit pair of one word per beat, and 1000 random pairs, poisons the
  right beat, with ``read_uncorrected`` predicted from the testbench's own
  copy of the code,
- single errors in two different words are both corrected,
- poisoned writes read back poisoned, also after a further single error,
- ``read_valid`` arrives exactly three cycles after every read and never
  otherwise, and only the addressed group is enabled,
- sleep of each group in turn with ``gated_clk`` running,
- sleep of each group in turn with ``gated_clk`` stopped, where the group's
  macro sleep input follows ``group_sleep`` one cycle later and a read made
  in the cycle that wakes the group and opens the gate returns the stored
  line,
- shutdown, and a reset in mid-traffic followed by a read in the first cycle
  after it.
