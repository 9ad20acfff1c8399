Power manager
=============

The power manager (``sp_power``) sits in the always-on domain and is reset by
``rst`` alone. It owns the ``WAY_ENABLE``, ``POWER_CTRL`` and
``POWER_STATUS`` registers and the SoC power handshake, and it runs the power
sequences of the cache: way shutdown, group wake, cache off and cache on. It
runs one sequence at a time. Register writes to ``WAY_ENABLE`` and
``POWER_CTRL`` and requests from the SoC power controller reach it through
one arbiter, so every request is decided against the state that the request
before it left.

Domains and resets
------------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Units
     - Reset
   * - Always-on
     - Ring stop, message router, home agent and snoop filter, memory port,
       I/O port, registers, power manager, snoop responder, and the WB
       counters and response stream of the cache agent
     - ``rst``
   * - Cache
     - Core ports, banks with their miss trackers, writeback buffer, the
       request side of the cache agent, snoop handler and coherence engine
     - ``rst_cache``, which is high while ``rst`` is high and while the power
       manager holds the cache off

A reset of the node resets both domains. The power manager leaves it with the
cache on and no sequence running, and the banks write every tag invalid
before ``core_active`` rises, as after every reset of the cache domain.
Outside a node reset, the cache domain is reset only in the cache-off state.
While it is held in reset, its RAMs are shut down, the always-on domain keeps
serving this die's memory to the other dies and to I/O, and the snoop
responder answers every snoop for this node with SnpRsp I.

While the cache domain is held in reset its outputs are isolated (clamped
low): ``core_active`` and every valid and credit output of the core ports,
and every status signal that the power manager reads from the cache domain
(``flush_busy``, ``idle``, ``init_done``, ``quiesced`` and the idle outputs
of the other cache units). The message paths and error reports from the
cache domain into the always-on domain are held idle by the reset itself.

States
------

``POWER_STATUS`` shows the cache state, whether a sequence is running and
which step it is in.

.. list-table::
   :header-rows: 1

   * - ``CACHE_STATE``
     - Name
     - Meaning
   * - 0
     - On
     - The cache serves the cores. A way shutdown or group wake may be
       running
   * - 1
     - Flushing
     - A cache-off sequence is running
   * - 2
     - Off
     - The cache domain is held in reset and its RAMs are shut down
   * - 3
     - Waking
     - A cache-on sequence is running

.. list-table::
   :header-rows: 1

   * - ``STEP``
     - Name
     - The manager waits for
   * - 0
     - Idle
     - Nothing, no sequence is running (``BUSY`` = 0)
   * - 1
     - Quiesce
     - The core ports to report ``quiesced`` and every bank to be drained of
       core requests
   * - 2
     - Flush
     - Every bank's ``flush_busy`` to be low
   * - 3
     - Drain
     - Every bank to have read idle, and the coherence engine, writeback
       buffer, cache agent, snoop handler and core ports to be idle
   * - 4
     - Stop
     - One cycle, in which the core ports drop ``core_active``
   * - 5
     - Initialize
     - Every bank's ``init_done`` after the cache domain leaves reset
   * - 6
     - Group wake
     - Every bank's ``flush_busy`` to be low after the woken groups' RAMs
       leave sleep

``BUSY`` is high exactly when ``STEP`` is not 0. ``GROUP_ACTIVE`` shows the
way groups whose RAMs are awake (``group_sleep`` low) while the cache is not
off, and it is 0 while the cache is off. When no sequence is running and the
cache is on, ``GROUP_ACTIVE`` equals ``WAY_ENABLE.GROUP`` and every group in
it is open for allocation.

Way shutdown and group wake
---------------------------

A write to ``WAY_ENABLE`` while the cache is on and no sequence is running
compares the new value with the old one. Groups whose bits are cleared are
shut down, and groups whose bits are set are woken, in that order, as one
sequence. When the new value keeps none of the open groups, no group is open
for allocation from the close until the set groups open, and misses wait for
them in the conflict queue.

1. Close. From the cycle after the write is granted, no bank allocates into a
   cleared group (``cfg.way_group_enable`` loses its bit). Lines already in
   the group keep hitting until the flush takes them.
2. Flush (``STEP`` 2). From that same cycle the manager pulses ``flush_req``
   to every bank, in the first cycle in which no bank shows ``flush_busy``,
   with ``flush_groups`` set to the cleared groups. From the next cycle it
   waits until no bank shows ``flush_busy``. The walkers write back dirty lines,
   back-invalidate the cores and invalidate the group's entries, and wait for
   any tracker that holds a victim in the group.
3. Sleep. In the cycle after the last ``flush_busy`` falls, ``group_sleep``
   rises for the cleared groups in every bank and ``GROUP_ACTIVE`` loses
   their bits.
4. Group wake (``STEP`` 6), for set bits only. ``group_sleep`` falls for the
   set groups and ``GROUP_ACTIVE`` gains them. The banks write the woken
   groups' tags and directory words invalid, showing ``flush_busy`` from the
   cycle after ``group_sleep`` falls until they are done. Once no bank shows
   ``flush_busy``, the groups open for allocation (``cfg.way_group_enable``
   gains their bits). A woken group holds no valid line.

When the last step ends, ``BUSY`` falls and ``IRQ_STATUS.POWER`` is set. A
write that changes no bit, or a write of 0 (which is ignored), starts no
sequence and raises no interrupt. A write to ``WAY_ENABLE`` while the cache is
off only stores the value, which takes effect at the next cache on.

Cache off
---------

A write that sets ``POWER_CTRL.CACHE_OFF`` while the cache is on, or an
accepted SoC request to turn the cache off, starts the cache-off sequence.
``CACHE_STATE`` reads 1 until the cache is off.

1. Quiesce (``STEP`` 1). ``quiesce`` rises at the core ports. They stop
   returning request credits and stop passing requests on to the banks.
   Requests already passed on complete, and the cores keep receiving and
   answering snoops. The manager marks a bank drained in the first cycle in
   which it reads ``bank_idle``, counting only cycles after the first cycle
   in which the ports report ``quiesced``. The step ends in the first of
   those later cycles in which every bank is marked drained or reads idle and
   the ports report ``quiesced``. No miss tracker then holds a core request.
2. Flush (``STEP`` 2). Every group closes for allocation, and ``flush_req``
   is pulsed with ``flush_groups`` set to every awake group. The step ends
   when no bank shows ``flush_busy``. The cache and the cores now hold no
   line.
3. Drain (``STEP`` 3). ``cache_off`` rises at the snoop responder, which from
   this cycle answers every new snoop with SnpRsp I. Snoops that the banks took
   earlier are answered through the snoop handler. A bank is marked drained in
   the first cycle of this step in which it reads idle. The step ends in the
   first cycle in which every bank is marked drained or reads idle, the
   coherence engine, the writeback buffer, the cache agent's request side and
   the snoop handler are idle, and the core ports report ``quiesced``.
4. Stop (``STEP`` 4). The core ports drop ``core_active`` at the end of this
   cycle. Requests that a core sent with its remaining credits and that the
   port kept are dropped, and the core sends them again after
   ``core_active`` rises.
5. Off. In the next cycle the cache domain's outputs are isolated,
   ``rst_cache`` and ``ram_shutdown`` rise, and ``CACHE_STATE`` reads 2,
   ``BUSY`` 0 and ``GROUP_ACTIVE`` 0. ``IRQ_STATUS.POWER`` is set.
   ``cache_off`` stays high while the cache is off.

``ram_shutdown`` puts every tag, directory, replacement and data RAM of every
bank in shutdown, and no RAM of the cache domain is accessed until the cache
is turned on. ``group_sleep`` keeps its value while the cache is off.

The drained marks keep both waits free of remote snoop traffic, which can
keep some bank busy in every cycle. A bank that reads idle once the ports
have stopped passing requests on holds no core request and no busy miss
tracker, and it gets no core request afterwards. A snoop allocates a miss
tracker only to recover a line whose directory word has a double-bit error
(Remote snoop handler, Outcomes of a snoop lookup), and the drain step waits
for that tracker. The quiesce step therefore ends once the requests passed on
before the ports stopped have completed and their fills have left the ports.
In the drain step no bank takes a new snoop, so it ends once the banks have
answered the snoops they took earlier and the writebacks of the flush have
been sent. A bank that is still answering snoops when the quiesce step ends
goes on doing so beside its flush walker.

Cache on
--------

A write that clears ``POWER_CTRL.CACHE_OFF`` while the cache is off, or an
accepted SoC request to turn the cache on, starts the cache-on sequence.
``CACHE_STATE`` reads 3 until the cache is on.

1. Initialize (``STEP`` 5). ``rst_cache`` and ``ram_shutdown`` fall,
   ``group_sleep`` falls for every group and the isolation is released. From
   the next cycle the banks' reset walkers write every tag, directory and
   replacement word invalid, and then each bank sets ``init_done``. The snoop
   responder keeps answering until then.
2. On. In the cycle after every bank shows ``init_done``, ``cache_off``
   falls, ``quiesce`` falls and the core ports are enabled, so
   ``core_active`` rises at the end of that cycle and the request, write data
   and response credits are granted afresh from the next. The groups in
   ``WAY_ENABLE.GROUP`` open for allocation, and ``CACHE_STATE`` reads 0.
3. Flush (``STEP`` 2), only when ``WAY_ENABLE.GROUP`` leaves groups out. A
   bank leaves reset with every group in service, so the groups left out are
   flushed as in a way shutdown, although they hold nothing, and then sleep.

When the last step ends, ``BUSY`` reads 0 and ``IRQ_STATUS.POWER`` is set.

SoC handshake
-------------

The SoC power controller raises ``power_req_valid`` with ``power_req_on`` set
to ask for the cache on, or clear to ask for it off, and holds both until the
node answers. The node answers with a one-cycle pulse on ``power_accept`` or
``power_deny`` in the cycle after the arbiter grants the request. The request
is granted in the first cycle in which it is valid, unless a register write is
granted in that cycle, and then in the next cycle. The controller must lower
``power_req_valid`` in the cycle after the answer, because a request that is
still valid then counts as a new one. Both answers are low while ``rst`` is
high, and a request that is valid in the first cycle after reset is decided
normally.

The request is decided against the state in its grant cycle, in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Answer
     - Effect
   * - A sequence is running (``BUSY`` = 1)
     - deny
     - none
   * - Off request while ``POWER_CTRL.HOLD_ON`` = 1
     - deny
     - none
   * - Off request, cache on
     - accept
     - ``POWER_CTRL.CACHE_OFF`` is set and the cache-off sequence starts
   * - On request, cache off
     - accept
     - ``POWER_CTRL.CACHE_OFF`` is cleared and the cache-on sequence starts
   * - Off request with the cache off, or on request with the cache on
     - accept
     - none

Register writes
---------------

A write to ``WAY_ENABLE`` or ``POWER_CTRL`` is granted in its first access
cycle when no sequence is running, and is applied at the end of that cycle,
so the transfer has the usual single wait state. While a sequence is running
the write waits, with ``apb_pready`` low, until the first cycle with ``BUSY``
low, and it is granted and applied then. ``apb_pready`` rises in the cycle
after the grant. Reads of the power registers, and accesses to every other
register, never wait.

A write to ``POWER_CTRL`` stores ``HOLD_ON``. Setting ``CACHE_OFF`` while the
cache is on starts the cache-off sequence, and clearing it while the cache is
off starts the cache-on sequence. ``HOLD_ON`` applies to SoC requests only,
so software can turn the cache off itself while it holds it on.

When the arbiter has a register write and a SoC request in the same cycle, the
write is granted first and the request in the next cycle. A write that sets
``HOLD_ON`` in the cycle in which an off request arrives therefore has the
request denied, and a write that starts a sequence has a request of that cycle
denied because the sequence is running.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``WAY_ENABLE`` or ``POWER_CTRL`` write and SoC request in one cycle
     - The write is applied first, and the request is decided in the next
       cycle against the new state
   * - Register write while a sequence runs
     - Waits until the sequence ends, then applied as if it arrived then
   * - SoC request while a sequence runs
     - Denied
   * - SoC request while a register write waits for a sequence
     - Denied, because the sequence is running. The write is applied when
       the sequence ends
   * - ``WAY_ENABLE`` write while the cache is off
     - Stored, applied by the next cache on
   * - ``HOLD_ON`` set while the cache is off
     - Stored. The cache stays off, SoC off requests are denied and SoC on
       requests are accepted
   * - ``CACHE_OFF`` written with its current value
     - No sequence, ``HOLD_ON`` is stored
   * - ``rst`` during a sequence
     - Every register, the sequence and the cache domain are reset. The
       cache comes up on after the tag walk, with every group enabled
   * - SoC request in the first cycle after reset
     - Granted in that cycle unless a register write is granted too. An
       accepted off request waits in the quiesce step until the banks have
       finished their tag walk

Interrupt
---------

``IRQ_STATUS`` bit 7 (``POWER``) is set at the end of the first cycle in
which ``BUSY`` reads 0 after a sequence, so a read whose first access cycle
is one cycle later sees it. ``IRQ_ENABLE`` bit 7 enables it onto ``irq``. It
is cleared by writing 1, like the error bits, and a write that clears it in
the cycle in which it is set leaves it set.

Clock gating
------------

Every clock gate closes after an idle count from the ``GATE`` register. A
count of 0 closes the gate in the first cycle with nothing to do.

.. list-table::
   :header-rows: 1

   * - Gate
     - Domain
     - Open while
     - Idle count
   * - Bank (tag pipeline, data array controller, tracker slice)
     - cache
     - the bank holds work or a request, wake or message arrives
     - ``GATE_IDLE`` (default 8)
   * - Miss tracker entry
     - cache
     - the entry changes
     - ``ENTRY_IDLE`` (default 0)
   * - Coherence engine entry
     - cache
     - the entry changes
     - ``ENTRY_IDLE``
   * - Home tracker entry
     - always-on
     - the entry changes
     - ``ENTRY_IDLE``
   * - Home agent pipeline (ingress, filter pipeline, writeback slots,
       reservations, output registers)
     - always-on
     - a wake or message arrives, or a stage, slot, tracker output or output
       register holds work
     - ``HOME_IDLE`` (default 0)
   * - Ring stop datapath
     - always-on
     - a wake or inject arrives or a buffer holds a flit
     - ``RING_IDLE`` (default 0)
   * - Bank RAM sleep
     - cache
     - the bank holds work
     - ``SLEEP_IDLE`` (default 256)

With the defaults the entry, home pipeline and ring stop gates close in the
first cycle with nothing to do. A gate's idle count never delays its opening.
The gates of the coherence engine's line registers and of the tracker data
lines have no idle count, because each opens only in the cycle that writes its
register.

Each gate opens ahead of its work. The core port's classification stage wakes
the bank, the upstream stop wakes the ring stop a cycle before a flit or
credit, and the message router wakes the home pipeline a cycle before it
offers a message from the ring stop, the cache agent or the I/O port. The
Home agent section lists the terms of the home gate. Nothing in the cache-off
state holds the home gate closed, because its wake and enable terms all come
from the always-on domain.

The gating figure (``make perf_gating``) is the share of the flops of the
banks with their miss trackers, the home agent with its tracker file and the
coherence engine that sit behind a closed gate, 32 cycles after the last
transfer on any port of the node. A gate domain counts as closed in a cycle in
which its gate enable is low, and a miss tracker entry also while its bank
gate is closed. The flops per domain are those that ``make gate_flops`` counts
in the elaborated design at full size, which the testbench carries in a
generated file. The target is at least 90%, and waking must add at most 2
cycles to a hit, and to a request that finds the home idle, against the same
request with every gate held open by ``test_enable``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - Clock and node reset
   * - ``way_enable_write``, ``power_ctrl_write``
     - in
     - 1
     - A register write waits for its grant, held until ``write_grant``
   * - ``write_data``
     - in
     - 32
     - Write data
   * - ``write_grant``
     - out
     - 1
     - The write is applied at the end of this cycle
   * - ``registers``
     - out
     - ``power_regs_t``
     - ``WAY_ENABLE``, ``POWER_CTRL`` and ``POWER_STATUS`` as read, the
       groups open for allocation (``cfg.way_group_enable``), and the
       one-cycle pulse that sets ``IRQ_STATUS.POWER``
   * - ``power_req_valid``, ``power_req_on``
     - in
     - 1
     - SoC request
   * - ``power_accept``, ``power_deny``
     - out
     - 1
     - SoC answer
   * - ``flush_req``
     - out
     - 1
     - Pulse to every bank, with ``flush_groups``
   * - ``flush_groups``, ``group_sleep``
     - out
     - ``WAY_GROUPS``
     - Same for every bank
   * - ``flush_busy``, ``bank_idle``, ``init_done``
     - in
     - banks
     - From every bank
   * - ``engine_idle``, ``agent_idle``, ``handler_idle``
     - in
     - 1
     - Idle outputs of the coherence engine, the writeback buffer and
       cache agent request side, and the snoop handler
   * - ``quiesce``
     - out
     - 1
     - To the core ports
   * - ``quiesced``
     - in
     - 1
     - The core ports pass nothing on, offer nothing to the banks, and have
       no fill in flight. Snoops at the cores do not count
   * - ``core_enable``
     - out
     - 1
     - The core ports may raise ``core_active`` (ANDed into their
       ``init_done`` input in ``sp_node``)
   * - ``cache_off``, ``cache_isolate``, ``rst_cache``
     - out
     - 1
     - Snoop responder handover, output isolation and the cache domain reset
   * - ``ram_shutdown``
     - out
     - 1
     - Shutdown of every RAM of the banks, high exactly while the manager
       holds the cache domain in reset

``flush_groups``, ``group_sleep``, ``quiesce``, ``core_enable``,
``cache_off``, ``cache_isolate``, ``ram_shutdown`` and the hold part of
``rst_cache`` are registers. ``rst_cache`` is ``rst`` OR the held reset. ``flush_req`` is a
register ANDed with no bank showing ``flush_busy``, because a tag error can
start a walk at any time, so a flush waits for such a walk to end and is
pulsed in the first cycle with no ``flush_busy``.

Verification
------------

``make power_unit`` (eight banks) and ``make power_unit_layout`` (two banks)
run the power manager with the register block against a model of the banks,
core ports and cache units. A reference model written from this section
checks the APB answers, the SoC answers, ``irq`` and every output of the
power manager in every cycle. The cache model checks that no group sleeps
and no reset comes before its flush, and that ``ram_shutdown`` is high
exactly while the cache domain is held in reset. The tests cover every
sequence, each deny case, a register write waiting for a sequence, a SoC
request and a register write in the same cycle, a SoC request in the first
cycle after reset, and a cache off while every bank takes new work in the
cycle after it reads idle.
