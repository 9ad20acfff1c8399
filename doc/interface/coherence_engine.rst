Coherence engine
================

The coherence engine (``sp_coherence_engine``) snoops the node's cores on
behalf of the cache banks. A bank asks it to snoop a set of cores for one
line, as a back-invalidation of a victim or for a request that other cores
hold. The engine keeps the request in a table of lines in progress, sends one
snoop to each named core through ``sp_core_snoop_if``, collects every answer
and any dirty line, and then answers the bank with one ``done``. Snoops to
different cores and for different lines leave in parallel, one per core per
cycle, and every entry of the table works on its own line at the same time.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Meaning
   * - ``clk``, ``rst``
     - logic
     - in
     - Clock and the cache domain's synchronous reset
   * - ``test_enable``
     - logic
     - in
     - Opens every clock gate for scan
   * - ``bank_engine[cfg_banks(SIZE)]``
     - ``sp_engine_if.engine``
     - in, out
     - One request and done channel per bank
   * - ``snoop``
     - ``sp_core_snoop_if.engine``
     - out, in
     - Snoops to the eight core ports and their answers
   * - ``gate_enable``
     - logic
     - out
     - High in any cycle in which the clock of a table entry is enabled
   * - ``idle``
     - logic
     - out
     - No entry of the table is valid

Table of lines in progress
--------------------------

The table has two entries for each bank, 16 at full size and 4 at the layout
size. A bank uses only its own pair, so a bank's requests never wait for
another bank. Two entries match the bank, which keeps at most two engine
requests outstanding because ``done`` has no backpressure. Each entry holds
the bank's tag, the operation, the line, the cores still to be snooped, the
cores still to answer, the cores that answered S, a dirty flag and the dirty
line.

Each entry is a register bank behind its own ``sp_idle_gate``. Its clock is
enabled in a cycle that writes it (a request taken, a snoop sent, an answer
applied or a done sent, and every cycle of reset) and for ``entry_idle``
cycles after the last of them. ``sp_node`` drives ``entry_idle`` from
``cfg.entry_idle``, whose default of 0 enables the clock only in the cycles
that write the entry. The entry's line has
a second gate, enabled only when dirty data arrives, and the register that
stages an answer's line has one too. Each of these two registers is also
loaded only in that cycle, so it keeps its line while ``test_enable`` holds
its gate open. ``gate_enable`` is the OR of the entry enables, so it is low
whenever the table is idle.

At full size ``make gate_flops`` counts 72 flops behind each entry gate, 514
behind each entry's line gate and 514 behind the answer line gate. The other
637 flops of the engine run on the free clock.

Requests
--------

A bank's request is taken in a cycle in which ``request_valid`` and
``request_ready`` are both high. ``request_ready`` is high when one of the
bank's two entries is free and neither entry holds the same line, and never
during reset. A second request for a line already in the table therefore
waits until the first one's ``done``. The bank's conflict check already keeps
such a request back, and the bound checker flags two entries for one line.
The request goes into the lower free entry of the pair.

A request with an empty core set is answered with ``done`` in the cycle after
it is taken, with no snoop.

Snoops
------

Every core has its own issue stage. In each cycle it picks, round robin, one
entry that still has a snoop for that core and loads the snoop into the
core's output register, if that register is empty or its snoop is being
taken. The snoop is held on ``snoop_valid`` until ``snoop_ready`` is high.
The core port's ``snoop_ready`` already counts its snoop places and the room
for snoop data, so the engine sends no more than it offers.

``snoop_id`` is the entry number, bank × 2 + entry within the bank. An entry
sends at most one snoop to each core and is freed only after every answer, so
an id is never outstanding twice at one core. Because a line has at most one
entry, a core never holds two engine snoops for one line. Snoops for
different lines leave in any order.

Answers
-------

Answers without data are taken in the cycle they are offered, on every core
at once. An answer with data carries the whole line, and at most one such
answer is taken per cycle, round robin over the cores. ``response_ready`` is
low for an answer with data that loses the round. An answer is registered for
one cycle and then applied to the entry named by ``response_id``.

.. list-table::
   :header-rows: 1

   * - Answer
     - Entry update
   * - ``STATE_S``
     - The core joins ``done_shared``
   * - ``STATE_I``
     - The core is dropped from the answers still due
   * - With data
     - The line and its ``response_poison`` bits are stored and
       ``done_dirty`` is set

Only an answer to a SnpShared may be ``STATE_S``. At most one core can hold a
line dirty, so at most one answer with data arrives for an entry, and the
bound checker flags a second.

Done
----

Once every named core has answered, the entry sends ``done`` to its bank with
the bank's tag, ``done_shared``, ``done_dirty`` and, when dirty,
``done_data`` with its poison per beat on ``done_poison``. ``done_data`` and
``done_poison`` have no meaning when ``done_dirty`` is low. A bank
gets at most one done per cycle. When both entries of a bank finish in the
same cycle, their dones go out on consecutive cycles, alternating which goes
first. The bank must take ``done`` in the cycle it is valid, and the entry is
free from the next cycle.

Latency
-------

Cycle 0 is the cycle in which the request is taken, or the cycle in which the
last answer is taken.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - ``done`` of a request with an empty core set
     - 1
   * - First ``snoop_valid``, with no other snoop waiting for that core
     - 2
   * - ``done`` after the last answer
     - 2, or 3 when the bank's other entry sends its done first

Reset
-----

Reset clears the table and the snoop registers. While ``rst`` is high,
``request_ready``, ``response_ready`` and ``done_valid`` are low. A snoop
that was in the output register when reset started is dropped, so reset the
core ports and banks with the engine. A request offered in the first cycle
after reset is taken in that cycle.

Bound checker
-------------

``sp_coherence_engine_checker`` is bound to every instance and keeps its own
record of the requests and snoops in flight. It asserts:

- every answer matches a snoop outstanding at that core;
- every snoop goes to a core that its request names, once, with the request's
  operation and an id that is not outstanding at that core;
- no two table entries hold one line, and no request is taken for a line in
  progress or with a tag already outstanding;
- every done matches an outstanding request, comes after all its named cores
  answered, agrees with their answers, and follows the last answer within
  four cycles;
- at most one core returns dirty data for a request, and its poison bits
  reach the done unchanged;
- a snoop is held until it is taken, and nothing is taken during reset.

Verification
------------

The unit testbench in ``dv/engine`` drives every bank port with a bank model
and every core port with a core port model. A bank model sends random
requests of both operations to random core sets and never has two requests
for one line in flight. A core port model holds up to four snoops, offers
``snoop_ready`` at random and answers after a random delay, in any order,
from a model of the line's state in every core, with the line when it holds
it in M. Each done is checked against the answers that the cores gave:
every named core answered, the shared set, the dirty flag, the line and its
poison bits. A quarter of the lines that a core holds in M are poisoned in
random beats.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``engine_basic``
     - Directed cases at full size: empty core set, unloaded latency, a
       SnpInv to every core with one in M, random sets, every bank at once,
       a second request for one line, a full bank pair, two dones of one
       bank together, two answers with data together, and a request in the
       first cycle after reset
   * - ``engine_random``
     - Random traffic at full size in three phases of snoop backpressure
       (random stalls, no snoop taken until every entry is full, then full
       rate), a drain, then a reset in mid-traffic with a request in the
       first cycle after it, and a check that every entry clock stops once
       the table is empty
   * - ``engine_random_layout``
     - The random test at the layout size
   * - ``engine_test_enable``
     - ``test_enable`` high from reset on. Dirty answers are taken 17 cycles
       ahead of the entry's last answer, and 16 requests of one bank whose
       answers come 0 to 20 cycles after their snoops wait for the bank's
       two entries. The random test then follows

On seed 1, ``engine_random`` completes about 11,000 requests. At full rate the
engine sends 6.9 snoops per cycle to the eight cores. The measured latency
from request to first snoop is 2 cycles unloaded, and from the last answer to
``done`` it is 2 or 3 cycles.
