Formal proofs
=============

SymbiYosys proves the ring stop credits, the ordering of one message class
and the miss tracker address match at small sizes. Each harness instantiates
the product RTL from ``rtl/ring`` and ``rtl/cache`` unchanged, and each
property is one expression over the harness state, written once as an
immediate assertion for the proof and once as a concurrent assertion in a
bound checker. The same harness then runs under random stimulus in
Verilator with the checker bound, as a test of ``make test``.

Running the proofs
------------------

You run every proof with ``make formal``. It runs two proofs at a time and
closes with the same ``N passed, N failed`` summary as ``make test``. A task
passes only when SymbiYosys returns the status that its file expects, which is
``PASS`` for every task except the reach task, which must find its trace. A
failed, undecided or timed-out task (600 s each, ``FORMAL_TIMEOUT``) fails
the target. You run one proof with ``make <target>`` from the table below. The
work folders are under ``build/formal``.

One run of ``make formal`` took 546 s, with two proofs at a time on a shared
machine whose load average stayed above 30 on 8 cores. The order task took
406 s of it and the tracker proof 247 s.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/formal/ring.sby``, ``dv/formal/ring.f``
     - Ring stop tasks and their read options
   * - ``dv/formal/sp_ring_formal.sv``
     - Ring stop harness with the proof assertions
   * - ``dv/formal/sp_ring_formal_checker.sv``
     - The same properties as concurrent assertions
   * - ``dv/formal/sp_ring_formal_sim.sv``
     - Random stimulus for the ring stop harness
   * - ``dv/formal/tracker.sby``, ``dv/formal/tracker.f``
     - Miss tracker tasks and their read options
   * - ``dv/formal/sp_tracker_formal.sv``
     - Tag pipeline and miss tracker harness with the proof assertions
   * - ``dv/formal/sp_tracker_formal_checker.sv``
     - The same properties as concurrent assertions
   * - ``dv/formal/sp_tracker_formal_sim.sv``
     - Random stimulus for the miss tracker harness
   * - ``dv/formal/sp_clock_gate_open.sv``
     - Clock gate wrapper that passes the clock, for proofs only

Ring stop harness
-----------------

Two ``sp_ring_stop`` instances (node 0 and node 1) are linked in a line, and
the outer links of the line are tied off. The links are a register stage in
the credit and gate tasks and plain wires in the order and reach tasks, which
shortens the start-up that the bounded order task must pass through. Each
class has two slots per input link, the least that bubble flow control
allows. The router side of both stops is free: any message of any class can
be offered on any inject port in any cycle, and every eject port can hold off
a message for any time. The harness forces only what the ring link
specification requires of these ports, which is that an injected message
names another node. All stops are reset together in the first cycle and
again at any later cycle, and each is released from reset at a cycle of its
own. Every link signal is driven by the neighbouring stop, so the proofs
assume nothing of the link bundle.

The order task marks two messages of one stream, chosen at each ring reset
from every class, source and destination. It checks, up to its bound, that
the first marked message leaves the destination's eject port once, that the
second leaves only after the first, and that a marked message stays held in
some stop or on some link until it leaves. Together these mean that messages
of one class between one source and destination are neither reordered, lost
nor duplicated within the bound.

Miss tracker harness
--------------------

The harness contains the bank's ``sp_tag_pipe`` and ``sp_miss_tracker``
wired as in ``sp_bank``. Core requests, hints, conflict queue replays, engine
events, home answers and acknowledgments are free inputs. Addresses are
narrowed to 16 lines (bank 0, two sets and eight tags), and in the proofs
only cores 0 and 1 issue, with transaction number 0.

The tag, directory and replacement arrays are cut at their outputs, so the
proofs see any array contents, including single- and double-bit errors on
any way. The cut array is held to two facts that the real array shows after
its reset walk: every tag lies among the 16 lines in use, and a line held by
a busy tracker appears in no way of its set other than the tracker's own.
The simulation asserts both facts on the real array (``array_in_own_way``).

Clock gates
-----------

The proofs replace ``sp_clock_gate`` with a wrapper that passes the clock,
because a gated clock would need the multiclock model. Each gate task proves
that no register behind a gate would change in a cycle in which its enable
is low, so the open gate gives the same behaviour as the real one. The
simulation tests use the real wrapper.

Results
-------

The ring stop credit and gate proofs use ``abc pdr``, which proves a
property for every reachable state. The tracker proofs use k-induction with
``smtbmc`` at depth 6, which is also a proof for every reachable state. The
order task did not close under ``abc pdr`` in runs of three to six minutes,
even with one stream, one reset and no release skew, so it is a bounded model
check with ``abc bmc3``. A bounded result holds for every input sequence up to
its depth, counted in clock cycles from the first reset. The reach task and
the tracker cover task show that the order check and the tracker proofs
reach the behaviour they speak of.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Make target
   * - ``credit_loop``: credits held, returning and spent on headers in
       flight, with the receiver's occupied and unreturned slots, never
       exceed the slots of the class
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_credit``
   * - ``credit_range``: the credit counter never exceeds the receiver's slots
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_credit``
   * - ``spend_held``: a header is sent only with a credit held or arriving,
       so the counter never underflows
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_credit``
   * - ``header_room``, ``commit_room``: a message is written only into a
       buffer with a free slot
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_credit``
   * - ``framed``: every flit that arrives while the link is up is taken as it
       was sent, a header into a returned slot and a data flit into its
       message
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_credit``
   * - ``first_once``: the first marked message leaves once
     - ring stop
     - abc bmc3
     - 38 cycles
     - no failure
     - ``formal_ring_order``
   * - ``second_after_first``: the second marked message leaves only after
       the first
     - ring stop
     - abc bmc3
     - 38 cycles
     - no failure
     - ``formal_ring_order``
   * - ``marked_held``: a marked message is held in a stop or on a link until
       it leaves
     - ring stop
     - abc bmc3
     - 38 cycles
     - no failure
     - ``formal_ring_order``
   * - Gate: no register behind the datapath gate changes while the enable is
       low
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_gate``
   * - Reach: a marked pair is delivered within the bound of the order task
       (the task expects a trace and fails if it finds none)
     - ring stop
     - abc bmc3
     - 38 cycles
     - reached at cycle 34
     - ``formal_ring_reach``
   * - ``tracker_unique``: no two busy trackers hold one line
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - ``alloc_fresh``: a tracker is allocated only when free, and only for a
       line that no busy tracker holds
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - ``compare_exact``: the compare stage match names exactly the busy
       trackers whose address equals the lookup address
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - ``decide_current``: at the decide stage the match still names every
       busy tracker that holds the line
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - ``merge_into_match``: a merge goes only into a busy tracker that holds
       the line, and never with an allocation
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - A tracker that takes merges has not installed its line (needed by the
       merge proof)
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - ``entry_gate``: a tracker entry changes only in cycles that open its
       clock gate
     - miss tracker
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_tracker``
   * - Cover: a merge, an allocation beside a busy tracker, a recovery after a
       directory error, and a lookup that meets a tracker
     - miss tracker
     - smtbmc
     - 16 cycles
     - reached
     - ``formal_tracker_cover``

Simulation of the same properties
---------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Harness
     - Stimulus
   * - ``formal_ring_sim``
     - three stops, registered links
     - 20,000 cycles of random injections with three-phase eject
       backpressure, and ring resets in mid-traffic with skewed releases
   * - ``formal_ring_sim_wire``
     - two stops, links wired directly
     - the same
   * - ``formal_tracker_sim``
     - tag pipeline and trackers with the real arrays, all cores
     - 20,000 cycles of requests to 16 lines, engine and home answers, a
       reset in mid-traffic

Limits
------

The proofs cover these sizes and no others: two stops in a line with a link
delay of one cycle (zero for the order task) and two slots per class, and one bank's eight trackers at
the layout size over 16 lines. Passing through a middle stop, longer link
delays and the wrap of the ring are covered only by the simulation tests and
the ring stop testbench.

The order task is weak. A stop holds its link down for 16 cycles after reset,
so the first marked pair reaches its eject port at cycle 34, and the 38-cycle
bound covers little more than the first pair after the first reset. Ordering, loss and
duplication after that rest on the simulation tests and on the scoreboard of
the ring stop testbench.

The tracker proofs rest on the two facts assumed of the tag array, which the
simulation checks but no proof does.
