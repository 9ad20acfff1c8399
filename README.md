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
| Remote snoop handler and always-on snoop responder | built, bank tests `bank_snoops`, `bank_snoop_resend`, `bank_wb_take` and `bank_worker_slot`, responder test `snoop_responder_unit`, top-level snoop tests, `top_sa_snp_init` for the responder during the tag walk |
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
| `make coverage` | Every unit and top-level test again in coverage builds under `build/coverage`, then line, branch and toggle figures per unit and the cover bins never hit, outside CI (see `doc/test_plan.rst`) |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make equiv` | The eqy proofs that the two waived mutants are equivalent |
| `make formal` | The SymbiYosys proofs of `doc/formal.rst`, outside CI |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make synth`, `make pnr` | OpenROAD-flow-scripts on ASAP7: synthesis and timing at full size, place and route at two banks of 256 KiB from the same config (`syn/config.mk`), outside CI. `make synth SP_TOP=<unit> SP_TOP_PARAMS="..."` synthesizes one unit alone against `syn/unit.sdc` |

`make coverage` is not part of CI. Its builds carry Verilator's coverage
counters and the checkers' cover groups, and on two cores the rebuild and the
slower runs would take CI far past its time limit.

A test that fails for a known reason is listed in `dv/known_issues.txt`. It
still runs and is reported, but it does not fail `make test`. CI
(`.ci/run`) runs `make test`, with `make lint elab equiv` beside it at a
lower priority and the mutant table at the lowest. It prints the time of each
step, build and test, and closes with one `N passed, N failed` line for the
tests and mutants together.

`make test` runs the four-node tests in a make of their own with one job per
core, slowest first, because that build is the longest. A second make runs the
standalone top tests and, as one job per build, every unit build followed by
its tests, bank and home first. Make starts a waiting job in the order it
became ready, so when every test was a job of that second make, each test
waited behind all the builds queued before it. `make lint` runs Verilator and
slang on each build and size as separate jobs, one per core.

Each mutant waits until its test has a result on the unchanged tree, so the
shared compiler cache already holds every file that its fault leaves alone,
and half as many mutants as cores run at once. A bank mutant then compiles
only the few generated files that its fault changes, and the rest come from the
cache. Unit testbenches compile at `-O1` for the evaluation code and `-O0` for the rest,
except the bank testbench, whose test program gcc compiles in minutes at
`-O1` and in about one at `-O0`, so it compiles at `-O0` throughout. The bank
and home testbenches compile file by file. The top-level testbenches compile
at `-O0` with their functions split and four Verilator jobs each (`TOP_JOBS`).
Their tests are static tasks of classes, one class per file, because Verilator
keeps a class method as a function of its own and inlines a module task into
every caller.

The mutant table holds 33 one-line faults, each a deliberate test bug applied
to a copy of the tree: the 30 first drawn across the units, less M005, M027,
M028 and M029, whose lines are gone, and the rows drawn later for the data
array, the I/O port, the registers, the flush walker and the power manager. Two (M006 and M008)
are waived as equivalent, each proved so by eqy (`make equiv`), and CI passes
only when every other row is killed by its test.

## Results

Figures are in clock cycles from the testbench, at full size unless the row
says otherwise. Each was measured by the make target named beside it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded local hit, request acceptance to first fill beat, ring build | at most 14 cycles | 9 cycles | `make perf_hit_latency` |
| Unloaded local hit, standalone build | at most 14 cycles | 9 cycles | `make perf_sa_hit_latency` |
| Eight cores streaming random read hits over the banks, 20,000 cycles | at least 80% of 256 bytes per cycle | 99% (255 bytes per cycle) | `make perf_stream` |
| Eight cores streaming stores, beside the read figure | reported | 383 bytes per cycle of fill and write data together | `make perf_stream` |
| Tag pipeline slots per line, read and store streams (design review R10) | one per hit planned | 1.43 per line read, 2.01 per line stored, see the note below | `make perf_stream` |
| I/O streams of whole lines, ring build | reported | 31.9 bytes per cycle written, 31.9 read | `make perf_io_bandwidth` |
| I/O streams of whole lines, standalone build | reported | 31.9 bytes per cycle written, 25.5 read | `make perf_sa_io_bandwidth` |
| Bank and tracker flops behind a closed gate within 32 idle cycles | at least 90% | 99.6%, every gate closed, see the note below | `make perf_gating` |
| Cycles that waking a closed bank gate adds to the next hit | at most 2 | 0 | `make perf_gating` |
| Ring messages per remote miss, four nodes, 10% shared lines | at most 2.5 | not measured at full size, see the known issues | `make perf_ring_messages` |
| The same at layout size, 49% of core accesses stores | at most 2.5 | 2.90 (request 1.00, Data 0.99, writebacks 0.59, snoops 0.12 with 0.12 answers, retries 0.04 with 0.04 resends, grants 0.01), links 39% busy on average and 44% in the busiest direction | `make perf_ring_messages_layout` |
| Fill bytes per cycle per node at a 150-cycle average miss, clean and dirty victims (design review R12) | 27 bytes per cycle, the trackers' sizing | not measured at full size, see the known issues | `make perf_miss_bandwidth`, `make perf_miss_bandwidth_dirty` |
| The same at layout size, 16 miss trackers a node | reported | clean victims 6.0 bytes per cycle at a 148-cycle miss, 15.7 of 16 miss trackers busy, each held 166 cycles; dirty victims 9.0 at a 151-cycle miss, 15.7 busy, held 112 cycles | `make perf_miss_bandwidth_layout`, `make perf_miss_bandwidth_dirty_layout` |
| Link utilization, response-heavy traffic, 12-cycle links | reported | 80% to 82% of cycles per link direction | `make ring_util` |
| Murphi models | no error, no deadlock | see the tables in `doc/interface/protocol.rst` and `doc/interface/home_agent.rst` | `make model` |

The one-node figures of both builds were taken at full size on this release's
tree before its last changes to the snoop resend, the data array request, the
snoop responder and the top-level testbench. The layout-size four-node figures
were taken on the tree of this release from the `top_ring` binary, with the
same results as before. `make perf` has not been run to its end on the tree
of this release.

The ring-message figure follows the architecture's estimate: an unshared
miss costs two messages and a dirty victim, whose home is remote three times
in four, adds its writeback, so at 49% stores the writebacks alone take the
figure past 2.5. At layout size the miss-bandwidth figure is bounded by its
16 trackers (16 lines of 64 bytes over a 166-cycle hold is 6.2 bytes per
cycle), so it does not show whether 64 trackers reach 27 bytes per cycle.

The gating figure was printed as 99.8% by a `perf_ring` build that still
carried the flop counts of the earlier tree. One open gate would have lowered
that share by at least 0.13 points, so in that run every bank gate, miss
tracker entry gate and home tracker entry gate was closed from 16 idle cycles
on. With the counts that `make gate_flops` gives on this tree, which the
testbench and the Power sections of the specification now carry, the same
closed gates make 99.6%. The idle counters of the home tracker entries (four
flops each) are counted there among the free-running flops of the tracker
file, and those of the miss tracker entries run on the bank's gated clock.

In the read stream the core ports see exactly one RdShared per line, and
every tag pipeline operation is a lookup, so about 0.43 lookups per line
are second lookups of the same request. Replays of lookups that found the
bank's response queue full would explain them, but the testbench cannot see
that. A stored line is two requests (RdUnique and WbDirty) and costs two
lookups.

### Coverage

`make coverage` reruns the tests in coverage builds and prints line, branch
and toggle figures per unit, as defined in the Coverage section of
`doc/test_plan.rst`, where the uncovered lines are listed with their causes.
The aim is 90% of lines and branches. The figures below are from `make
coverage-report` over 109 tests (the unit tests except `io_random`, `io_reset`
and the three formal harnesses, and every standalone top test). No four-node
test is included, see the known issues.

| Unit | Lines | Branches | Make target |
|---|---|---|---|
| Ring stop and message router | 90.1% | 86.7% | `make coverage` |
| Core port interface and response crossbar | 100% | 100% | `make coverage` |
| Tag pipeline, directory, miss trackers, bank clock gate | 96.8% | 94.7% | `make coverage` |
| Data array controller | 100% | 100% | `make coverage` |
| Writeback buffer and cache agent | 100% | 100% | `make coverage` |
| Coherence engine | 100% | 100% | `make coverage` |
| Remote snoop handler and snoop responder | 89.9% | 94.1% | `make coverage` |
| Home agent, snoop filter and memory port | 99.4% | 99.5% | `make coverage` |
| I/O coherence port | 96.7% | 96.5% | `make coverage` |
| Registers | 100% | 100% | `make coverage` |
| Flush walker | 94.1% | 93.8% | `make coverage` |
| Power manager | 100% | 100% | `make coverage` |

Of the 116 cover bins in these builds, 109 were hit.

### Synthesis

`make synth SP_TOP=sp_bank SP_TOP_PARAMS="BANK 0 RING_EN 1"` synthesized one
cache bank of the ring build at full size against `syn/unit.sdc`, with one
clock at 2222 ps and a 550 ps budget on every input. Timing is before
placement, with ideal clocks.

| Figure | Measured |
|---|---|
| Standard cells | 161,514, of which 16,810 flops |
| Macros | 112: 60 `fakeram7_2048x39`, 32 `fakeram_256x64`, 20 `fakeregfile_128x64` |
| Area | 251,696 µm², of which the macros take 231,308 |
| Arrays over 4,096 bits left in flops | none |
| Worst setup slack, slow corner | +83.2 ps, no failing endpoint |
| Worst setup slack, fast corner | +764.6 ps |
| Worst hold slack | −2.7 ps at the slow corner, −42.3 ps at the fast corner |

The worst setup slack of each unit in the bank, in ps: tag pipeline +83.2,
miss trackers +333.8, conflict queue +337.4, snoop +399.3, error logging
+453.8, data array +464.5, input +573.2, engine port +683.4, victim +744.2,
flush walker +872.8, response queue +919.0, clock gate +1,160.6, reset walker
+1,856.0. The worst path into an output port has +126.2 ps. The worst paths
of most units start at the writeback buffer's addresses (`wb.entry_addr`),
whose compare in the tag pipeline's decide stage feeds most of the bank's
decisions. Hold is repaired after clock tree synthesis, which was not run.

The data array registers its request in flops of each way group, so that no
request net reaches all 60 data macros, and it returns the decoded row
without a register, so a read still takes two cycles. The bank registers
every error report before it merges them, so an error reaches the registers
two cycles after it is found.

## Known issues

Not built or not measured:
- The ring-message and miss-bandwidth figures are not measured at full size. Their workloads run on `perf_complex`, four full-size nodes. Neither of two attempts to build it on this 24 GB machine finished: the last was still verilating at 3.6 GB after 35 minutes when it was stopped because the machine ran short of memory. The same workloads run on the four-node build of the tests at layout size (`make perf_ring_messages_layout`, `make perf_miss_bandwidth_layout`, `make perf_miss_bandwidth_dirty_layout`), and their figures are given in the results table as the best ones measured. At layout size a node has two banks of 256 KiB and 16 miss trackers instead of 64, so the miss-bandwidth figure there does not test the trackers' full-size sizing.
- `make synth` of the whole node has no timing figure yet. The flattened full-size ring build needed more than this machine's 24 GB in technology mapping, so synthesis now merges identical module copies and keeps each unit a block of its own (3,256 modules become 201). One full-size bank then synthesizes in 17 minutes with Yosys at 420 MB (see the synthesis results). With `make synth`, the whole ring build at full size then passes Yosys in 98 minutes at a 3.6 GB peak, with 2,945,957 standard cells, 952 macros (480 `fakeram7_2048x39`, 44 `fakeram7_256x256`, 256 `fakeram_256x64`, 160 `fakeregfile_128x64` and 12 `fakeregfile_32x46`) and 2,339,462 µm², of which 131,383 µm² are flops, and no array over 4,096 bits left in flops. Its timing report had not finished when this release was made, so the node has no slack figure. The one bank that was timed, with `make synth SP_TOP=sp_bank SP_TOP_PARAMS="BANK 0 RING_EN 1"`, meets 2222 ps before placement with +83.2 ps, and that margin is thin. The path runs from the writeback buffer addresses through the tag pipeline's decide stage into a directory macro, and placement will add wire to it. The data array returns its decoded read data without a register, so a read's data arrives at the response queue 1,233 ps into the cycle. When the queue is bypassed it reaches the bank's response output after 1,220 ps, which leaves +401.8 ps against the unit's 550 ps output budget. The crossbar and core port behind that output were not timed with it.
- `make pnr` has to run below bank level. One bank is 161,514 standard cells against the roughly 60,000 that ASAP7 layout fits in 18 GB, so layout must take units such as the tag pipeline with its array (about 43,000 cells), the bank input (36,000) and the snoop unit (21,000). The current `make pnr` target places the whole node at layout size and will not fit.
- `make elab` counts 289,301 elaborated cells for the ring build at full size, 111,274 at layout size and 93,987 for the standalone build at layout size. The standalone count at full size was last 273,380, before the writeback buffer moved into a RAM.
- The gating figure leaves out the home agent's 21,565 flops on the free clock (filter pipeline, writeback slots, ingress) and the coherence engine's entry gates. Counted with those home flops, the share would be about 88.6%.
- `make perf_gating` has not been run on a build that carries this tree's flop counts. Its figure in the results table follows from a run with the earlier counts, as the note under the table explains.

Failing tests, each also in `dv/known_issues.txt` with its reason:
- `perf_ring_messages`, `perf_miss_bandwidth` and `perf_miss_bandwidth_dirty` have not run, because `perf_complex` did not build (see above).
- `top_random_footprint` saw no filter eviction in its one run of two phases, and its third phase, with memory writes held at node 0, has not run yet. `top_dir_error_shared` failed in its one run through a fault of the test in its SnpInv half, which is corrected and has not run since. Its Upgrade half passed.
- `perf_ring_messages_layout` misses its target with 2.90 messages per remote miss, and `perf_miss_bandwidth_layout` and `perf_miss_bandwidth_dirty_layout` fall short of the trackers' full-size sizing, for the reasons given under the results table.

Coverage gaps:
- The four-node coverage build has not completed, so no four-node test has coverage figures and the ring-only cover bins (the two-node corner cases, ring credits) have no result. With toggle coverage, Verilator was killed by the kernel at 4 GB when the machine ran out of memory after 29 minutes. Without it, verilation took about 12 minutes and the C++ files compiled at about 3 GB each, 5 of 552 in 14 minutes, when the build was stopped to free memory.
- The ring stop and message router misses the branch aim (86.7%) and the snoop handler the line aim (89.9%). Most of the misses are errors found by snoop lookups and router functions that Verilator folds at elaboration. The uncovered points and their causes are listed in `doc/test_plan.rst`. No test was added for the reachable ones yet.
- Seven cover bins were never hit, among them T8 (a failed request), the S and M grants of Data at the cache agent, and I5 (an unexpected answer at the I/O port).

Weaknesses found and not yet fixed:
- The core write data channel carries no poison. A core that writes back a poisoned line, or answers a snoop with it, clears the poison, so design review R7 can recur through the cores. The specification does not cover it.
- The writeback buffer sends at most one line every other cycle, because its lines are in a RAM with one read port.
- The core ports report one illegal opcode a cycle, and a corrected error counted behind an uncorrected one of the same unit in the same cycle has no address and fills no log.
- The fix for held Data answers costs a miss with a dirty victim one cycle before its request leaves. Each half has a directed test in the bank testbench (`bank_wb_full` for the writeback buffer reservation, `bank_worker_slot` for the answer queue slot kept for the snoop worker) and one at the top level that reaches the case through the node's ports (`top_snp_wb_full`, `top_snp_worker_slot`).
- The specification bounds the wait of a reserved request in transactions on its line (at most eight others), as the home agent's bound checker does, and gives no bound in cycles. `top_retry_starvation` therefore checks the transaction count and only prints the cycles from reservation to grant (at most 371 in its run, 209 on average over 63 reservations).
- Under saturated miss traffic a way shutdown is slow (66,000 cycles for one group over 24 busy sets in `bank_flush`), because every sweep visits all sets and the walker takes free trackers one at a time. The walk also waits for the victim register to empty.
- Clean-victim addresses queued in the cache agent are dropped at cache off, which the filter allows because it only has to hold a superset. `top_way_shutdown_victim` shows that the walker waited for the held victim in its first trial only.
- Writes of different I/O IDs racing on one line are covered in the standalone build (`top_sa_io_id_race`). Its ring form `top_io_id_race` is in `make test` too. I/O agent row I5 is reached only in the port's own testbench.
- Standalone I/O reads stream at 25.5 bytes per cycle against 31.9 in the ring build. At layout size, with `perf_sa_io_bandwidth`, the port held its address channel in 60% of cycles with 19.2 bursts open, and 29.5 cycles passed from an I/O read address to the memory read of its line. Every RdOnce in the standalone build snoops the local cache agent before memory is read, as specified, which accounts for the longer tracker hold. The ring build's breakdown was not measured.
- The protocol model does not finish at four cache nodes with two lines and I/O within five minutes. The runs that are checked, and what each leaves out, are listed in `doc/interface/protocol.rst`.
- The class-ordering proof is bounded at 38 cycles, pass-through and progress within a bound are not proved, the tracker proof harness sends no snoops, and `make formal` is not part of CI. Its one complete run took 546 s on a loaded machine (see `doc/formal.rst`).
- The top-level testbenches compile at `-O0`, so they simulate slowly. Inlined into their callers, the 5,800 lines of test tasks came to about 155,000 lines in one test-program function, counted over the call sites, so the tests are now static tasks of classes. On 8 cores with other builds beside them (load 11 to 13), Verilator's checks before code generation (`--lint-only`) of the standalone testbench took 39 s of processor time. With the inlined tasks the same run had used 10 minutes of processor time when it was stopped unfinished. `make top_sa_build` then took 301 s on two jobs: 8 s of elaboration, 35 s of C++ generation and 252 s of compile, with Verilator at 484 MB and no compiler process above 1.1 GB. `make top_ring_build` with four jobs took 431 s at a load of 4 to 7: 15 s of elaboration, 146 s of C++ generation and 254 s of compile, with Verilator at 2.3 GB and compiler processes of up to 2.5 GB. In the four-node build Verilator keeps `sp_node` as one class that the four nodes share (286 of the 419 C++ files), with every module below it inlined into it. With `--stats`, Verilator's memory on the standalone build grew by about 12 MB/s past 11 GB and the build did not finish, so both builds were timed without it.
- The ASAP7 SRAM macros have no sleep pins, so sleep and shutdown only block access to the RAM wrappers.
- CI misses its aim of ten minutes. The last whole run of `.ci/run`, on a clean clone on 8 cores with a second four-node build beside it at the lowest priority for its second half, took 2,200 s. Its steps ran side by side: lint 464 s, tests 1,830 s (185 passed and the one listed failure), elab 1,868 s, the mutants 2,193 s and the equivalence proofs 1,801 s. The four-node testbench now builds in 759 s (279 s of verilation and 431 s of compile, against about 40 minutes before its tests became static class tasks), and the full-size elaboration of the ring build is now the longest step. That run failed, because M006's equivalence proof ran into its limit of 1,800 s at a lower priority, while every other mutant was killed or waived with its proof passing. CI now runs the proofs at the tests' priority with an hour each. `make equiv-M006` then passed in 8 minutes on a lightly loaded machine, and `.ci/run` has not been run in full since that change. The steps that stand beside the four-node chain were measured before on the same 8-core machine, each with its own make target, at the load average given.

| Step | Make target | Wall time | Jobs | Load average |
|---|---|---|---|---|
| Verilator lint, ring build at full size | `make lint-ring-full-verilator` | 139 s | 1 | 22 |
| slang lint, ring build at full size | `make lint-ring-full-slang` | 13 s | 1 | 23 |
| Whole lint step | `make lint` | 513 s | 8 | 28 |
| Elaboration, ring build at full size (peak 4.4 GB) | `make elab-ring-full` | 500 s | 1 | 17 |
| Bank testbench at full size, empty compiler cache | `make build/test/bank_tb_full/obj/sim` | 271 s | 2 | 25 |
| The same build in a mutant's copy, shared cache | `make build/test/bank_tb_full/obj/sim` | 60 to 155 s | 2 | 29 |
| The 69 unit tests in 37 build groups, compiler cache warm | `make test TOP_RING_TESTS= TOP_SA_TESTS= JOBS=3` | 155 s | 3 | 11 |
| Two mutant rows against `bank_snoops`, both killed | `scripts/mutants.sh run snoop_handler` | 121 s | 2 | 28 |
| Equivalence proof of M006 | `make equiv-M006` | 678 s | 4 | 28 |
| Equivalence proof of M008 | `make equiv-M008` | 341 s | 2 | 33 |
| Both proofs side by side, as in CI | `make -j 2 equiv` | 642 s | 2 × 4 | 14 |

