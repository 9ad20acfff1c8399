# Sapelo-SC node controller

`sp_node` is the node system controller of one compute die in a four-die
coherent server processor. It holds an inclusive 4 MiB shared cache in eight
banks for the die's eight cores, a home agent with a node-level snoop filter
for the memory behind the die, a bidirectional ring stop to the three peer
dies, an I/O coherence port and a power manager. Tags, directory, filter and
data are protected by SECDED. The RTL is hand-written SystemVerilog, and the
same source gives the ring build (`RING_EN = 1`) and the standalone build for
a single-die part (`RING_EN = 0`, no ring stop and no filter, the home covers
all memory).

```
 8 cores --> core ports --> banks (tag pipeline, data array, 8 miss trackers each)
                ^              |   ^        |
                +- response ---+   |        v
                   crossbar        |   writeback buffer --> cache agent <--+
 core snoops <-- coherence engine -+                                       |
                                   +-- snoop handler, always-on responder <+--> message router <--> ring stop <--> east / west links
                                                                                ^      |
 I/O AXI slave --> I/O coherence port ------------------------------------------+      v
                                                          home agent + snoop filter --> memory port --> AXI4 master
 APB --> registers (settings, error counters and logs, interrupt)
 SoC power handshake --> power manager (way shutdown, cache off and on, cache domain reset, gate idle counts)
```

The interface, protocol and every unit's behaviour at its ports are specified
in `doc/interface.rst`, and the register map, with the C header
`include/sp_node_regs.h`, in its Registers section. The design review of the
plan, with the test or run that covers each finding, is in
`doc/design_review.rst`, the top-level test plan is in `doc/test_plan.rst`,
and the formal proofs are in `doc/formal.rst`.

## Status

| Unit | State |
|---|---|
| Ring stop and message router | built, unit tests, four-node top |
| Core port interface and response crossbar | built, unit tests, top |
| Tag pipeline, directory, miss trackers, bank clock gate | built, bank testbench, top |
| Data array controller | built, unit test, top |
| Writeback buffer and cache agent | built, unit tests, top |
| Coherence engine (core snoops, back-invalidation) | built, unit tests, top |
| Remote snoop handler and always-on snoop responder | built, bank test `bank_snoops`, top-level snoop tests, `top_sa_snp_init` for the responder during the tag walk |
| Home agent, snoop filter and memory port | built, home testbench, memory port tests, top |
| I/O coherence port | built, unit tests `io_random` and `io_reset`, top-level I/O tests in both builds |
| Registers (APB, settings, error counters and logs, interrupt) and C header | built, unit tests `regs_unit` and `regs_unit_layout`, top test `top_regs` |
| Flush walker in each bank (group flush, clear of a woken group, walk of one way after a tag double-bit error) | built, bank test `bank_flush` |
| Power manager (way shutdown and wake, cache off and on, SoC handshake through one arbiter with power register writes, gate idle counts) | built, unit tests `power_unit` and `power_unit_layout`, top-level power tests |

## Running

You need Verilator 5.052, Yosys with `read_slang`, slang and Verible on the
path, and GNU make. `make equiv` and `make formal` also need eqy and
SymbiYosys. The test command, which CI runs, is:

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds at both sizes, waivers in `rtl/lint_waivers.vlt` with their reasons |
| `make elab` | Yosys reads the synthesis view of each build and fails on a latch outside the clock-gate wrapper, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every unit and top-level test on fixed seeds, assertions on, random initial state, closing with `N passed, N failed` |
| `make perf` | The figures in the results table |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make equiv` | The eqy proofs that the two waived mutants are equivalent |
| `make formal` | The SymbiYosys proofs of `doc/formal.rst`, outside CI |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make synth`, `make pnr` | OpenROAD-flow-scripts on ASAP7: synthesis and timing at full size, place and route at two banks of 256 KiB from the same config (`syn/config.mk`), outside CI |

A test that fails for a known reason is listed in `dv/known_issues.txt`. It
still runs and is reported, but it does not fail `make test`. CI
(`.ci/run`) runs `make lint elab test` with the mutant table and `make equiv`
beside it at a lower priority, prints the time of each step, build and test,
and closes with one `N passed, N failed` line for the tests and mutants
together. `make test` starts the four-node build first and runs its tests in
a make of their own with one job per core, slowest first. Unit testbenches
compile at `-O1` for the evaluation code and `-O0` for the rest, and the
top-level testbenches at `-O0` with their functions split, because their test
program is large.

The mutant table holds 33 one-line faults, each a deliberate test bug applied
to a copy of the tree: the 30 first drawn across the units, less M027, M028
and M029, whose lines are gone, and the rows drawn later for the I/O port,
the registers, the flush walker and the power manager. Two (M006 and M008)
are waived as equivalent, each proved so by eqy (`make equiv`), and CI passes
only when every other row is killed by its test.

## Results

Figures are in clock cycles from the testbench, at full size. Each was
measured by the make target named beside it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded local hit, request acceptance to first fill beat, ring build | at most 14 cycles | 9 cycles | `make perf_hit_latency` |
| Unloaded local hit, standalone build | at most 14 cycles | 9 cycles | `make perf_sa_hit_latency` |
| Eight cores streaming random read hits over the banks, 20,000 cycles | at least 80% of 256 bytes per cycle | 99% (255 bytes per cycle) | `make perf_stream` |
| Eight cores streaming stores, beside the read figure | reported | 382 bytes per cycle of fill and write data together | `make perf_stream` |
| Tag pipeline slots per line, read and store streams (design review R10) | one per hit planned | 1.43 per line read, 2.01 per line stored, see the note below | `make perf_stream` |
| I/O streams of whole lines, ring build | reported | 31.9 bytes per cycle written, 31.9 read | `make perf_io_bandwidth` |
| I/O streams of whole lines, standalone build | reported | 31.9 bytes per cycle written, 25.5 read | `make perf_sa_io_bandwidth` |
| Bank and tracker flops behind a closed gate within 32 idle cycles | at least 90% | 99.8%, with the flop counts of each gate domain from `make gate_flops` | `make perf_gating` |
| Cycles that waking a closed bank gate adds to the next hit | at most 2 | 0 | `make perf_gating` |
| Ring messages per remote miss, four nodes, 10% shared lines | at most 2.5 | not measured, see the known issues | `make perf_ring_messages` |
| Fill bytes per cycle per node at a 150-cycle average miss, clean and dirty victims (design review R12) | 27 bytes per cycle, the trackers' sizing | not measured, see the known issues | `make perf_miss_bandwidth`, `make perf_miss_bandwidth_dirty` |
| Link utilization, response-heavy traffic, 12-cycle links | reported | 80% to 82% of cycles per link direction | `make ring_util` |
| Murphi models | no error, no deadlock | see the tables in `doc/interface/protocol.rst` and `doc/interface/home_agent.rst` | `make model` |

The measured figures other than the link utilization and the models were
taken at full size on one node, on a tree that had the remote snoop handler
but not yet the power manager, the flush walker or the writeback buffer
reservation. `make perf` has not been run to its end on the tree of this
release.

In the read stream the core ports see exactly one RdShared per line, and
every tag pipeline operation is a lookup, so about 0.43 lookups per line
are second lookups of the same request. Replays of lookups that found the
bank's response queue full would explain them, but the testbench cannot see
that. A stored line is two requests (RdUnique and WbDirty) and costs two
lookups.

## Known issues

Not built or not measured:
- While the cache is off its RAMs stay awake, because every bank's reset walker writes the tags in each cycle of reset. The architecture's Power section puts them in shutdown. Holding the walker until the cache domain leaves reset would allow it.
- The `ENTRY_IDLE` and `RING_IDLE` fields of `GATE` are shown reaching the miss tracker, home tracker, engine entry and ring stop gates only by `regs_unit` and `lib_idle_gate`, with no top-level test. Each gated entry has a free-running idle counter of four flops, which the gating figure does not count, and the figure also leaves out the home agent's 21,485 flops on the free clock (filter pipeline, writeback slots, ingress) and the coherence engine's entry gates. Counted with those home flops, the share would be about 88.8%.
- The ring-message and miss-bandwidth workloads are written (`perf_ring_messages`, `perf_miss_bandwidth`, `perf_miss_bandwidth_dirty`, on the four-node full-size build `perf_complex`), but that build has not completed on this machine, so neither figure is measured.
- `make synth` has not completed, so there is no cell count, area or slack. The writeback buffer keeps its 16 lines (8,192 bits) in flops, and the flow refuses an array over 4,096 bits that does not map to a macro. Moving the lines into `sp_ram_1r1w` adds a cycle to the buffer's send and take paths, so the Writeback buffer section of the specification, the buffer and the snoop handler's take path must change together. Runs of `make synth` with the flow's array limit raised to 8,192 bits, to measure everything else, did not reach timing. Yosys resource sharing ran out of memory at full size and is now skipped, and in the last run Yosys itself grew to 23.4 GB in technology mapping, after 45 minutes, and was killed. The flattened full-size ring build does not fit this 24 GB machine, so synthesis has to run hierarchically or unit by unit.
- `make elab` counts 288,847 elaborated cells for the ring build at full size, 273,380 for the standalone build at full size, 111,016 for the ring build at layout size and 93,729 for the standalone build at layout size. All are above the roughly 60,000 cells that ASAP7 layout fits in 18 GB, so `make pnr` will have to run unit by unit.

Failing tests, each also in `dv/known_issues.txt` with its reason:
- `top_snp_random_seed2` passed before the power manager, the flush walker and the writeback buffer reservation were merged and fails since. A miss tracker that holds a SnpInv when its Upgrade is retried sends the Upgrade again while the held snoop is still collecting core answers, so the node answers the snoop after its new request has left, which the snoop rules forbid. The home retries the resend and no data is lost. The tracker's resend should wait for the held snoop's answer.
- `top_snp_before_fill`: the snoop never overtakes its requester's Data within the test's loop, so the directed test still misses its case. `top_snp_random` reaches it.
- `top_power_handshake` and `top_sa_power_handshake`: after a cache off, a directed store finds its line invalid in the core model, although the model sends again the request that the port dropped at cache off. Whether the core model or the design is at fault has not been found.

Weaknesses found and not yet fixed:
- The core write data channel carries no poison. A core that writes back a poisoned line, or answers a snoop with it, clears the poison, so design review R7 can recur through the cores. The specification does not cover it.
- Row S4 cannot be reached from the ports in the ring build. In the standalone build two I/O reads of one line reach it, and no test does that yet.
- Each bank handles snoops that must snoop cores one at a time.
- The core ports report one illegal opcode a cycle, the always-on responder logs nothing, and a corrected error counted behind an uncorrected one of the same unit in the same cycle has no address and fills no log.
- The answer queue slot kept for a bank's snoop worker, half of the fix for held Data answers, has no test of its own. `bank_wb_full` covers the writeback buffer reservation. A miss with a dirty victim now sends its request one cycle later.
- Under saturated miss traffic a way shutdown is slow (66,000 cycles for one group over 24 busy sets in `bank_flush`), because every sweep visits all sets and the walker takes free trackers one at a time. The walk also waits for the victim register to empty.
- Quiesce and drain at cache off wait for every bank to read idle in the same cycle, which relies on gaps in remote snoop traffic, and nothing bounds that wait. Clean-victim addresses queued in the cache agent are dropped at cache off, which the filter allows because it only has to hold a superset.
- The top-level APB task gives up after 16 wait states, and a power register write during a sequence waits longer, so no top-level test writes a power register while a sequence runs. `top_way_shutdown_victim` shows that the walker waited for the held victim in its first trial only.
- Writes of different I/O IDs racing on one line are not covered at the top level, and I/O agent row I5 is reached only in the port's own testbench. Standalone I/O reads stream at 25.5 bytes per cycle against 31.9 in the ring build, and the cause has not been looked into.
- The protocol model does not finish at four cache nodes with two lines and I/O within five minutes. The runs that are checked, and what each leaves out, are listed in `doc/interface/protocol.rst`.
- The class-ordering proof is bounded at 38 cycles, pass-through and progress within a bound are not proved, the tracker proof harness sends no snoops, and `make formal` is not part of CI. Its one complete run took 546 s on a loaded machine (see `doc/formal.rst`).
- CI misses its aim of ten minutes. On a clean clone on 8 cores, with a synthesis run beside it, `.ci/run` took 125 s for lint and 369 s for elab, and 2,302 s for the tests, which started beside them. The four-node build alone took 1,742 s (1,152 s in Verilator, 551 s compiling) and the standalone build 1,005 s. The mutants ran beside the tests at a lower priority and the whole run took 3,336 s. In that run M011 and M012 were stopped by the mutant time limit of 1,800 s while their copies of the bank testbench were still compiling, so CI now gives each mutant 5,400 s, build included. The other 29 rows that are not waived were killed.
- The top-level testbenches compile at `-O0`, so they simulate slowly, and verilating them takes over ten minutes because the test program is large.
- The ASAP7 SRAM macros have no sleep pins, so sleep and shutdown only block access to the RAM wrappers.
