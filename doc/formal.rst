Formal proofs
=============

SymbiYosys proves the ring stop credits, the ordering of one message class,
the output arbitration of the ring stop and the miss tracker address match at
small sizes. Each harness instantiates the product RTL from ``rtl/ring`` and
``rtl/cache`` unchanged, and each property is one expression over the harness
state, written once as an immediate assertion for the proof and once as a
concurrent assertion in a bound checker. The same harness then runs under
random stimulus in Verilator with the checker bound, as a test of ``make
test``.

Running the proofs
------------------

You run every proof with ``make formal``. It runs two proofs at a time and
closes with the same ``N passed, N failed`` summary as ``make test``. A task
passes only when SymbiYosys returns the status that its file expects, which is
``PASS`` for every task except the reach tasks, which must find their trace.
A failed, undecided or timed-out task fails the target. Each task has 600 s
(``FORMAL_TIMEOUT``), except ``formal_tracker`` and the three-stop ring
tasks, which have 1,800 s. You run one proof with ``make <target>`` from the
table below. The work folders are under ``build/formal``.

The ring stop tasks flatten the harness and split it into single bits before
the proof, so that the message payloads and the header fields that no
property reads are removed. The harness keeps the widths of the product, and
only bits that no property or assumption depends on are removed, so the
result is that of the full-width harness. The order task is left with 537
single-bit registers. Of each header it keeps
the fields that steer the stop (class, destination, data flag) and the two low
transaction bits that carry the marks.

The last whole run of ``make formal`` on this tree, in which the message slots
of the ring stop sit in the RAM wrapper, passed all eleven tasks in 217 s of
wall-clock time and 395 s of processor time. It ran two tasks at a time on a
shared 8-core machine at a load average of 8 to 11. The times below are the
wall-clock seconds of each task in that run. The 1,800 s limit of the
three-stop tasks is needed on a loaded machine. In a whole run on an earlier
tree, at a load average of 30 to 33, ``formal_ring_credit_three`` took 601 s
under ``abc pdr``, and an earlier run stopped it and
``formal_ring_order_three`` at the 600 s that they had then.

.. list-table::
   :header-rows: 1

   * - Make target
     - Engine
     - Depth
     - Seconds
   * - ``formal_ring_credit``
     - abc pdr
     - unbounded
     - 32
   * - ``formal_ring_gate``
     - abc pdr
     - unbounded
     - 67
   * - ``formal_ring_order``
     - smtbmc k-induction
     - unbounded
     - 35
   * - ``formal_ring_reach``
     - abc bmc3
     - 40 cycles
     - 28
   * - ``formal_ring_credit_three``
     - smtbmc k-induction
     - unbounded
     - 30
   * - ``formal_ring_order_three``
     - smtbmc k-induction
     - unbounded
     - 93
   * - ``formal_ring_reach_three``
     - abc bmc3
     - 48 cycles
     - 41
   * - ``formal_output_priority``
     - abc pdr
     - unbounded
     - 2
   * - ``formal_output_bound``
     - abc pdr
     - unbounded
     - 10
   * - ``formal_tracker``
     - smtbmc k-induction
     - unbounded
     - 66
   * - ``formal_tracker_cover``
     - smtbmc
     - 16 cycles
     - 27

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
   * - ``dv/formal/output.sby``, ``dv/formal/output.f``
     - Ring output tasks and their read options
   * - ``dv/formal/sp_output_formal.sv``
     - Ring output harness with the proof assertions and the bound's
       assumptions
   * - ``dv/formal/sp_output_formal_checker.sv``
     - The same properties as concurrent assertions
   * - ``dv/formal/sp_output_formal_sim.sv``
     - Random stimulus for the ring output harness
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
the outer links of the line are tied off. The tasks whose names end in
``_three`` link three stops (nodes 0 to 2), so that the messages between the
ends pass through the middle stop. Each link is a register stage. Each class
has two slots per input link, the least that bubble flow control allows. The
router side of every stop is free: any message of any class can
be offered on any inject port in any cycle, and every eject port can hold off
a message for any time. The harness forces only what the ring link
specification requires of these ports, which is that an injected message
names another node. All stops are reset together in the first cycle and
again at any later cycle, and each is released from reset at a cycle of its
own. Every link signal is driven by the neighbouring stop, so the proofs
assume nothing of the link bundle.

The order task marks two messages of one stream, chosen at each ring reset
from every class, source and destination. It proves that the first marked
message leaves the destination's eject port once, that the second leaves only
after the first, and that a marked message stays held in some stop or on some
link until it leaves. Together these mean that messages of one class between
one source and destination are neither reordered, lost nor duplicated. With
three stops the stream can pass through the middle stop, where it shares the
input buffer with messages for that stop and the output with its injections.

Order proof
-----------

The order task is a k-induction with ``smtbmc`` and yices at depth 3. The
three properties alone are not inductive, because the induction can start
from a state that no trace from reset reaches, such as a state with two
copies of a marked header, or a marked header in a slot that the buffer
pointers do not cover. The harness therefore proves eleven lemmas in the same
task, and each lemma also runs as a concurrent assertion in the simulation
tests of the harness.

A header of the stream is held in one of these places, oldest first: the
head of the receiver's buffer (the read register of its slot RAM, or the
input's stage registers in the cycle after the message was committed), a
committed slot behind the head, the message being assembled in the stage
registers, the receiver's input register, the link register, the sender's two
output stages and the sender's injection queue. A middle stop holds the header in its input
buffer, as a receiver does, and then in the two stages of its output toward
the destination. The head of a queue or of a middle stop's buffer is not
counted while its data flits are being sent, because its header is already
further on.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Statement
   * - ``lemma_ready``
     - A stop's ready counter is at most 16 and is zero in the cycle after a
       reset. A stop that its neighbour sees as ready, in the neighbour's
       input register or on the link register, is ready. The ends of the line
       are never seen as ready.
   * - ``lemma_quiet``
     - An output whose link is not up is not sending and holds no flit and
       no credit. An input whose link is not up holds no flit, message or
       slot. While a receiver's link is not up, its sender has nothing in
       flight and no credit is on its way back to the sender.
   * - ``lemma_pointers``
     - In every buffer and injection queue the write pointer is the read
       pointer plus the count, and the count is at most the depth. A queue is
       ready only when it is not full, and its valid flag is set exactly when
       its count is not zero.
   * - ``lemma_occupied``
     - The occupied slots of a class are its committed messages plus the
       message being assembled in it.
   * - ``lemma_head``
     - A buffer whose head is taken from the input's stage registers holds
       exactly one message, its input is not assembling another, and the
       message's slot holds the same destination and marks. At most one class
       of an input takes its head from the stage registers.
   * - ``lemma_sending``
     - An output sends data flits only for the message at the head of its
       injection queue or, when it passes a message on, at the head of the
       opposite input's buffer, which is then addressed to another node. The
       class registers of valid flits and messages hold one of the three
       classes.
   * - ``lemma_header_marks``
     - The harness marks a flit as a header only when the flit is valid.
   * - ``lemma_tag_place``
     - A marked header is held only on the path and class of the ordered
       stream, and in an injection queue only at the source. It names the
       stream's destination and carries one of the two marks.
   * - ``lemma_tag_count``
     - Each marked message is held exactly once while it is sent, and not at
       all before or after.
   * - ``lemma_tag_order``
     - On the stream's path the first marked header is ahead of the second.
   * - ``lemma_marks``
     - The mark and stream registers hold legal values, and the second
       message is marked only after the first.
   * - ``lemma_frame``
     - The flits in flight on each link direction continue the message
       that the receiver is assembling and end where the sender's serializer
       stands (three-stop credit task only, see Credit proofs).

The order and reach tasks also assume the five properties of the credit task
(``credit_loop``, ``credit_range``, ``spend_held``, ``header_room`` with
``commit_room``, and ``framed``). ``formal_ring_credit`` and
``formal_ring_credit_three`` prove them on the same harness with the same
parameters, as described under Credit proofs. A fact that holds in every
reachable state removes no reachable behaviour when it is assumed, so each
order result stands only together with a passing credit task of the same
size. All of them run in ``make formal``.

Credit proofs
-------------

At two stops, ``formal_ring_credit`` proves the five credit properties with
``abc pdr`` and no lemmas. At three stops with the slots in the RAM wrapper,
``abc pdr`` did not converge (it was at frame 24 after 17 minutes).
``formal_ring_credit_three`` therefore proves the five properties by
k-induction with ``smtbmc`` and yices at depth 3, in one task with eight
lemmas: the seven lemmas of the order proof that do not read the marks
(``lemma_ready`` to ``lemma_header_marks``) and ``lemma_frame``. The task
assumes nothing that another task proves, so the order tasks that assume its
properties do not make the argument circular.

``lemma_frame`` follows each link direction from the receiver to the sender.
It starts from the receiver's assembly state (no message, expecting the low
data flit, or expecting the high data flit) and steps through the valid
flits in the receiver's input register, on the link register and in the
sender's two output stages, oldest first. A flit that arrives with no message
open must be a header, and it opens a message unless its last flag is set. A
flit inside a message must be a data flit of the message's class, with the
last flag set exactly on the high flit. The state left after the last flit
must be where the sender's serializer stands: no message when it is not
sending, or the message of its class and half when it is. While the
receiver's link is up, the receiver is not discarding.

The reach tasks run the same harness with the same assumptions and must find
a trace in which the second marked message of a stream from one end of the
line to the other leaves the eject port. This shows that the assumptions do not contradict
each other and that the order properties speak of pairs that are delivered.

The three-stop reach task lets only the stream from node 0 to node 2 inject,
because the bounded check of the full harness had checked only 39 cycles
when it was stopped after 7 minutes. A trace with one stream injecting is also a trace of the full
harness, so the trace it finds meets the same assumptions.

Ring output harness
-------------------

One ``sp_ring_output`` with two slots per class is driven directly. Passing
messages, ``pass_waiting``, injections and the slots handed back are free
inputs, and so are reset and ``link_up`` in the priority task. A credit can
arrive only for a slot that the output does not hold, which is what the
credit loop proof shows of a real downstream stop. The harness keeps its own
count of the cycles that each queue head has waited without being served (a
head is served in a cycle in which its header is picked or one of its data
flits is sent). A head that has waited 16 cycles is called patient below.

The priority task proves the following at every output and in every cycle:

- An injected header is picked only if no passing message could go (one
  with a credit, of a class without a patient injection), or if a patient
  injection with two credits is waiting.
- An injection is not picked while ``pass_waiting`` shows a passing message
  of its class, unless it is patient.
- A passing message is not picked while an injection of its class is
  patient.
- At a message boundary, something is picked whenever a passing message, a
  patient injection or any other injection could go.

The bound task proves that an injection waits at most 33 cycles at the head
of its queue before its header is picked, under two assumptions:

- The link stays up and the output is not reset after the first cycle.
- The downstream stop returns a credit of each class within 4 cycles of the
  last one, or of the cycle the output started to hold fewer than all slots
  of that class. In other words, the downstream router takes every message
  that it is offered within a few cycles.

The bound of 33 cycles is tight for these assumptions, because the task
fails at 32. It is made up of the 16 cycles of patience, the wait for two
credits while passing messages of its class are held back, and the messages
of other patient classes that the round-robin serves first. It is proved for
a gap of 4 cycles only.

The second assumption is a fairness assumption on the rest of the ring, and
the design does not enforce it. It holds only while every router downstream
takes the messages offered at its eject ports within a few cycles, so that
the downstream stop frees its slots. A router can hold an eject port for any
time and so keep every slot of a class full, and then no injection bound
exists. The bound therefore says how long an injection waits when the ring
drains, not that it is served under any traffic. The priority task makes no
such assumption.

Miss tracker harness
--------------------

The harness contains the bank's ``sp_tag_pipe`` and ``sp_miss_tracker``
wired as in ``sp_bank``. Core requests, hints, conflict queue replays, engine
events, home answers and acknowledgments are free inputs. So are the snoop
entries of the bank's snoop unit (ready, line, type and home), the snoop
response count, the snoop worker (active, line, way, cores and the tracker it
is bound to), the worker's finish pass and the mask of trackers that snoops
keep from resending (``snoop_block``). A snoop lookup can therefore be held
by a tracker, take the copy of a tracker in backoff (``snoop_lost``), recover
a directory error with a new tracker, or pass to the worker. The finish pass
is built from the worker's line and way as the snoop unit builds it. Addresses are
narrowed to 16 lines (bank 0, two sets and eight tags), and in the proofs
only cores 0 and 1 issue, with transaction number 0.

The snoop signals are free inputs rather than the outputs of
``sp_bank_snoop``, and the proofs keep them so, because free inputs allow
every value that the unit can send in any cycle, and more. A property that
holds with free snoops therefore holds with the unit. The harness limits
them only in ways that the unit keeps as well:

- The snoop response count is at most ``SNOOP_RSP_DEPTH``, because in the
  unit it is the count of a FIFO of that depth.
- The finish pass is requested only while the worker is active, because the
  unit requests it only in the worker's finish state.
- The finish pass carries the worker's line and way, as in the unit.
- Snoop and worker lines are narrowed to the 16 lines in use, like every
  other address of the harness.

The harness leaves the entry index, home and home transaction of the finish
pass at zero, which the unit takes from the snoop entry. These fields reach
only the snoop response header and the index returned to the snoop unit, and
no property reads them. Note that a cover can be reached with snoops that the
unit would not send, so the cover task shows that the proofs are not vacuous
but not that the unit produces each case.

The tag, directory and replacement arrays are cut at their outputs, so the
proofs see any array contents, including single- and double-bit errors on
any way. The cut array is held, for lookups and for snoops alike, to two
facts that the real array shows after its reset walk: every tag lies among
the 16 lines in use, and a line held by a busy tracker appears in no way of
its set other than the tracker's own.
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

The two-stop credit proof, the gate proof and the ring output proofs use
``abc pdr``, which proves a property for every reachable state. The order
tasks, the three-stop credit task and the tracker proofs use k-induction with
``smtbmc`` (depth 3, 3 and 6), which is also a proof for every reachable
state. The order task did not close under
``abc pdr`` in runs of up to 47 minutes without the lemmas. The reach tasks
and the tracker cover task are bounded. A bounded result holds for every
input sequence up to its depth, counted in clock cycles from the first reset.
They show that the order proofs and the tracker proofs reach the behaviour
they speak of.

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
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_ring_order``
   * - ``second_after_first``: the second marked message leaves only after
       the first
     - ring stop
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_ring_order``
   * - ``marked_held``: a marked message is held in a stop or on a link until
       it leaves
     - ring stop
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_ring_order``
   * - The eleven lemmas of the order proof
     - ring stop
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_ring_order``
   * - The five credit properties above, at three stops, with
       ``lemma_frame`` and the seven lemmas of the order proof that do not
       read the marks
     - ring stop
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_ring_credit_three``
   * - ``first_once``, ``second_after_first``, ``marked_held`` and the eleven
       lemmas, at three stops
     - ring stop
     - smtbmc k-induction
     - unbounded
     - proved
     - ``formal_ring_order_three``
   * - Gate: no register behind the datapath gate changes while the enable is
       low
     - ring stop
     - abc pdr
     - unbounded
     - proved
     - ``formal_ring_gate``
   * - Reach: a marked pair is delivered under the assumptions of the order
       task (the task expects a trace and fails if it finds none)
     - ring stop
     - abc bmc3
     - 40 cycles
     - reached at cycle 39
     - ``formal_ring_reach``
   * - Reach at three stops: a marked pair is delivered from node 0 to node 2
       through the middle stop, with only that stream injecting
     - ring stop
     - abc bmc3
     - 48 cycles
     - reached at cycle 44
     - ``formal_ring_reach_three``
   * - ``ring_first``: an injected header is picked only when no passing
       message could go, or when a patient injection could
     - ring output
     - abc pdr
     - unbounded
     - proved
     - ``formal_output_priority``
   * - ``queued_first``: an injection that is not patient waits while a
       passing message of its class is queued
     - ring output
     - abc pdr
     - unbounded
     - proved
     - ``formal_output_priority``
   * - ``waited_holds_pass``: no passing message of a class with a patient
       injection is picked
     - ring output
     - abc pdr
     - unbounded
     - proved
     - ``formal_output_priority``
   * - ``no_idle_boundary``: a message boundary with a message that could go
       picks one
     - ring output
     - abc pdr
     - unbounded
     - proved
     - ``formal_output_priority``
   * - ``inject_bound``: an injection waits at most 33 cycles at the head of
       its queue, under the assumptions of the ring output harness
     - ring output
     - abc pdr
     - unbounded
     - proved
     - ``formal_output_bound``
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
       directory error, a lookup that meets a tracker, a snoop held by a
       tracker, and a snoop that takes the copy of a tracker in backoff
     - miss tracker
     - smtbmc
     - 16 cycles
     - all six reached by cycle 10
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
   * - ``formal_output_sim``
     - one ring output
     - 20,000 cycles of passing traffic in bursts, injections and credits
       within the bound's gap, a reset in mid-traffic and then a link that
       drops now and then (the bound is not checked after a drop)
   * - ``formal_tracker_sim``
     - tag pipeline and trackers with the real arrays, all cores
     - 20,000 cycles of requests to 16 lines, engine and home answers,
       snoops that are held, sleep, wake and go to a worker, and a reset in
       mid-traffic

The lemmas of the order and three-stop credit proofs are checked in both
ring stop simulation tests.

Limits
------

The proofs cover these sizes and no others: two and three stops in a line
with a link delay of one cycle and two slots per class, one ring output with
two slots per class (a credit gap of 4 cycles for the bound), and one bank's
eight trackers at the layout size over 16 lines. The gate task runs at two
stops only. Longer lines, longer link delays and the wrap of the ring are
covered only by the simulation tests and the ring stop testbench. The
round-robin order inside each group of the output is not proved.

The order proofs rest on the credit facts that they assume, and a change to
the ring stop must pass both credit tasks as well. The lemmas name
registers inside ``sp_ring_stop`` and its submodules, so a renamed register
breaks the read of the harness, which fails the target.

The tracker proofs rest on the two facts assumed of the tag array, which the
simulation checks but no proof does. The snoop entries, the snoop worker and
``snoop_block`` are free inputs in the proofs rather than the bank's snoop
unit, which allows more than the unit does. In ``formal_tracker_sim`` no snoop
took the copy of a tracker in backoff, so that case is reached only by the
cover task.
