Design review
=============

The architecture was checked against concrete failing cases before any RTL
was written: operations that meet on the same state, full queues, errors and
mode changes in mid-operation, and the budgets recomputed. Rows R1 to R14 come
from that check, and the rows from R15 on were found later and fixed the same
way. Each row gives a fault that could be shown with a case, the change made
to the design, and the tests or runs that cover it.

Every test in the last column is a make target. ``model`` is ``make model``,
with its counterexamples numbered as in the protocol specification.
``perf_*`` and ``ring_util`` run under ``make perf`` and every other test
under ``make test``. Outside the open rows, the tests that a row gives as
covering it are not known issues, and a test that has not run or misses its
target is named as such. The README's results give each figure with the make
target that measured it. A row marked open has no passing test or run that
shows the fix, and the row gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Nodes 1 and 2 hold a line in S and node 3's I/O port writes part of it.
       A masked memory write with no snoop leaves both nodes reading the old
       bytes.
     - serious
     - WrPtl sends SnpInv to every holder, like WrFull, and the masked write
       follows the responses.
     - ``model`` (partial write merge check), ``home_io``,
       ``top_io_partial_shared`` and ``top_io_partial_sharers`` (a line of
       each home)
   * - R2
     - A retry count kept per requester is cleared whenever another request of
       that requester is accepted, so a node starved on a hot line never
       reaches the limit, while two other nodes take turns at the line.
     - serious
     - Each request carries its own retry count. The home keeps one
       reservation per requester agent and grants the reservations of a line
       in the order taken.
     - ``model`` (reservation order assertion), ``home_reserve`` with the
       home agent's reservation bound checker, ``top_retry_starvation``
       (three nodes and their I/O ports on one line, every reservation
       granted with at most eight other answers of the line passing it, and
       the cycles from reservation to grant printed)
   * - R3
     - Clean lines leave silently, so warm caches fill every filter set with
       stale entries and nearly every miss evicts one with SnpInv, about four
       ring messages per remote miss. A 16-way filter indexed at random also
       overflowed with live lines.
     - serious
     - The filter is indexed by the cache set bits that are not home bits,
       with 64 ways, so it covers the four caches exactly. Clean victims are
       reported in request headers. Eviction remains as a fallback.
     - ``home_filter`` (filter exact under clean-victim traffic, evictions
       counted), ``top_snp_set_evict`` (no snoop reaches a node for a line it
       dropped clean or dirty), ``top_random_footprint`` (filter sets filled past their ways by stale
       entries after cache off, way shutdown and held writes, every eviction
       checked), ``perf_ring_messages_stores0_layout`` and
       ``perf_ring_messages_stores10_layout`` (ring messages per remote miss
       within the target at layout size). The full-size
       ``perf_ring_messages`` has not run, because its four-node build has
       not been completed
   * - R4
     - A node evicts a modified line and reads it again, and the read reaches
       the home ahead of the WB. The home waits for the WB, which finds the
       line busy, so it either deadlocks or writes memory after the read.
     - serious
     - A WB for a line whose tracker waits on that node's writeback count
       merges into the tracker.
     - ``model``, ``home_wb_merge``, ``top_wb_reread``,
       ``top_snp_wb_overtake`` (the reread reaches the home ahead of its WB)
   * - R5
     - A core evicts a modified line while a snoop for it is in flight. The
       WbDirty beats hold the core's write data channel and the snoop data
       that the coherence engine waits for sits behind them.
     - serious
     - Snoop data uses room reserved when the snoop is sent, apart from the
       writeback credits.
     - ``coreport_snoop`` (snoop data sent with no write data credits),
       ``top_sa_core_wb_snoop``, ``top_core_wb_snoop``,
       ``top_snp_wb_credits`` (snoop data sent while the core holds no write
       data credit) in the ring build
   * - R6
     - A double-bit error in the directory word of a line held M by one core
       turns the lookup into a miss. The home does not snoop the requester,
       so another core reads stale memory. A filter error read as "present,
       no owner" does the same across nodes.
     - serious
     - A tag error is fatal and disables the way. A directory error makes the
       node collect the line and write it back (row R20). A filter error
       snoops every other node as a possible owner and applies the writeback
       wait.
     - ``model`` (filter error), ``bank_ecc`` (tag and directory
       errors), ``bank_dir_group_ue`` (a directory error that a write to
       another way of its group must keep), ``top_err_dir_ue``,
       ``top_err_filter_ue``,
       ``top_err_corrected``, ``top_err_tag_ue`` (the other lines of the
       failed way written back by the flush walker)
   * - R7
     - A poisoned dirty line written to memory over AXI4 returns clean to the
       next reader.
     - serious
     - Poison per beat travels on the ring, on WUSER and RUSER, and as a fixed
       uncorrectable pattern in the data array.
     - ``data_array_ecc`` (poisoned beats read back poisoned),
       ``memport_errors``, ``top_err_poison``, ``top_err_data_ue``,
       ``coreport_basic`` and ``coreport_snoop`` (``core_wdata_poison`` reaches
       the bank and the engine), ``engine_random``, ``bank_poison``,
       ``top_poison_core_wb`` and ``top_poison_snoop`` (poison written back
       and snooped from a core), with their standalone forms
   * - R8
     - A node reset alone loses passing messages and doubles its neighbour's
       credits. Cache off resets the writeback numbers. Cores keep credits
       across a cache-domain reset.
     - serious
     - The complex resets together, each link has a ready handshake that
       clears credits, writeback numbers are always-on, and each core port
       has an active output.
     - ``ring_reset`` and ``ring_reset_seed4`` (skewed release),
       ``top_reset`` (request in the first cycle after ``core_active``
       rises), ``cache_agent_basic`` (writeback numbers kept across a
       cache-domain reset), ``power_unit`` (``core_active`` dropped a cycle
       before the cache-domain reset, which comes only after the flush and
       drain), ``top_cache_off_traffic`` and ``top_sa_cache_off_traffic``
       (request in the first cycle after ``core_active`` rises again)
   * - R9
     - Two banks finish lines for one core in the same cycle. With no output
       buffering, the second line and the hits behind it for other cores
       wait, and streaming hits reach about 67% of the bandwidth.
     - serious
     - Each bank output holds four lines and sends any of them, and each core
       port buffers four lines.
     - ``coreport_crossbar`` (every fill channel at least 80% busy on
       average with every core streaming, and lines for other cores passing a
       waiting line for a busy core), and ``perf_stream`` (eight cores
       streaming read hits against the 80% target)
   * - R10
     - Node state in the single-port tag array costs a stored line three
       lookups and a read line two, so a bank reaches 1/3 to 1/2 line per
       cycle.
     - serious
     - Node state moves to the directory word with its own write port, and
       EvictClean becomes a hint that is dropped when no slot is free.
     - ``bank_hits`` (one tag slot per hit in a stream of hits from every
       core), ``top_store_stream`` and ``top_sa_store_stream``.
       ``perf_stream`` prints the tag slots per line read and per line stored
       at the top level
   * - R11
     - The ring budget left out writebacks, which add 3d flits per remote
       miss, so links saturate at a dirty fraction of 0.24.
     - minor
     - The budget states it.
     - ``ring_util`` (link utilization at the ring stop),
       ``perf_ring_messages_stores0_layout`` and
       ``perf_ring_messages_stores10_layout`` (the load of every link
       direction under the four-node random workload at layout size) and
       ``top_random_footprint``. The 25% and 49% store forms report the load
       too but miss their message target, and the full-size
       ``perf_ring_messages`` has not run
   * - R12
     - A tracker held past the miss latency covers less than 27 bytes per
       cycle.
     - minor
     - The request leaves at allocation, in parallel with victim handling,
       also when its clean victim rides in ``victim0``. A tracker completes
       after its last reply and hands open fill acknowledgments to the
       per-core fill counts, unless it holds a snoop.
     - Open, because ``perf_sa_miss_bandwidth`` measures 22.0 bytes per
       cycle against 27, with a tracker held 30.4 cycles on average from its
       Data being offered to its release, and the cause of that hold has not
       been found. ``perf_sa_miss_bandwidth_dirty`` has not been measured on
       this tree, and ``perf_miss_bandwidth`` has not run (known issues)
   * - R13
     - Credit slots were sized for the three classes together, but the
       response class carries three quarters of the flits.
     - minor
     - Slots are sized per class.
     - ``ring_util`` (response-heavy traffic on links of 12 cycles, with the
       load of every link direction and the flit share of each class
       printed)
   * - R14
     - A SoC power request and a software write of the hold bit in the same
       cycle, with the deny check using the old value.
     - minor
     - SoC requests and power register writes pass through one arbiter.
     - ``power_unit`` and ``power_unit_layout`` (a SoC request in the first
       access cycle of a ``HOLD_ON``, ``WAY_ENABLE`` and ``CACHE_OFF``
       write), ``top_power_arbiter`` and ``top_sa_power_arbiter``
   * - R15
     - Node A holds V in S and core 3 holds it too. A miss picks V as a clean
       victim and reports it in its request while core 3 is still being
       back-invalidated. The home clears A, node B gets V in M with no snoop
       and writes it, and core 3 reads the old value.
     - serious
     - A request carries a victim only if no core-valid bit is set. Otherwise
       the address is queued after every core has acknowledged and the tag is
       invalid.
     - ``model`` (counterexample C1), ``top_clean_victim_core``
   * - R16
     - Standalone build: the home's writeback wait depends on the filter's
       owner field, which this build does not have. A WB waits behind a full
       memory write queue, a later RdShared from the same cache passes it, and
       the home reads stale memory.
     - serious
     - Without a filter the home treats the cache as a possible owner of every
       line. Cache requests always wait for the writeback count, and I/O
       requests always snoop the cache.
     - ``model`` standalone run (counterexample C2),
       ``home_counterexamples_standalone``, ``top_sa_wb_reread``
   * - R17
     - A device writes D and then a flag F with the same AXI ID. Comp for D is
       sent before node 1 has dropped its S copy of D, so a core reads the new
       F and then the old D.
     - serious
     - Comp is sent only after every snoop response of the write has arrived
       and the memory write is queued, and the I/O port issues a write only
       after the Comp of the earlier one with the same ID.
     - ``model`` (counterexample C3), ``home_io`` (Comp after every snoop
       response), ``top_io_posted_order``, ``top_io_posted_rounds``
   * - R18
     - Cache off keeps ``core_active`` high during the flush, because cores
       must answer back-invalidations. Cores can still send requests, and
       those are lost when the cache domain resets.
     - serious
     - The core port first quiesces (no new requests taken, outstanding ones
       completed, snoops still answered). Then the flush runs, the miss
       trackers, snoop handler and writeback buffer drain, snoops pass to the
       responder, and only then does ``core_active`` drop. The core port and
       power manager carry most of this change.
     - ``top_cache_off_traffic`` and ``top_sa_cache_off_traffic`` (cache off
       with core traffic running), ``coreport_basic`` (quiesce under traffic,
       with ``quiesced`` checked against the traffic at the ports)
   * - R19
     - In a full filter set, a miss whose victim's WB or clean address has not
       arrived yet finds no free way and evicts a live line with SnpInv. With
       warm caches every set is full, so this happens on ordinary dirty
       evictions.
     - minor
     - Each filter bank has a 16-entry overflow buffer, searched with the set,
       for new entries whose set is full. Eviction happens only when it is
       full.
     - ``home_filter`` (overflow and eviction phase), ``top_random_footprint``
       (filter sets past their ways and overflow entries in three phases,
       every eviction counted and checked)
   * - R20
     - After a directory double-bit error the node marks the line M with every
       core bit and the owner flag, so a later RdUnique from a core is granted
       locally while another node holds the line in S.
     - serious
     - The line is treated as possibly dirty but not writable. The node
       collects core copies, writes the line back and invalidates it before
       serving any request, and the home drops WB data from a node that is
       not the owner. Because that WB can be overtaken by the node's next
       request, the home waits for the writeback count whenever the
       requester's presence bit is set, not only for the owner.
     - ``model`` (counterexamples C4 and C5), ``home_counterexamples``
       (C5), ``top_err_dir_ue``, ``top_dir_error_shared`` (C4)
   * - R21
     - Ring build, found by reading the RTL. Node 0 holds Data for a miss
       whose dirty victim waits for a writeback buffer entry, and its oldest
       WB is for node 1's home. That WB waits on the ring behind an answer for
       node 1's cache agent, which holds Data for a miss in the same state
       whose oldest WB is for node 0's home. A full snoop answer queue closes
       the same cycle through a worker's dirty engine done.
     - serious
     - A miss whose victim may be dirty reserves a writeback buffer entry
       before its request leaves, and every line in the victim register holds
       a reservation. While a bank's worker is active, one answer queue slot is
       kept for its finish pass.
     - ``bank_worker_slot`` (the worker's answer enters a held answer queue),
       ``bank_wb_full`` (every home answer taken within 200 cycles while no WB
       leaves), ``wb_buffer_basic`` (reservations), and at the top level
       ``top_snp_wb_full`` (a miss held back while every writeback buffer
       entry is held) and ``top_snp_worker_slot`` (the worker's answer beside
       three others with the bank's output blocked)
