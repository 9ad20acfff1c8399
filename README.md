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
| Remote snoop handler and always-on snoop responder | built, bank tests `bank_snoops`, `bank_snoop_resend`, `bank_snoop_release`, `bank_wb_take` and `bank_worker_slot`, responder test `snoop_responder_unit`, top-level snoop tests, `top_sa_snp_init` for the responder during the tag walk |
| Home agent, snoop filter and memory port, home pipeline clock gate | built, home testbench, memory port tests, top |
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
| `make equiv` | The eqy proofs of the mutants that are equivalent to the RTL (`make equiv-M006` for one) |
| `make formal` | The SymbiYosys proofs of `doc/formal.rst`, outside CI |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make model-full`, `make model-full-no-io` | The protocol model at four cache nodes and two lines, with and without the I/O agent, for up to three hours in 6 GiB each, outside `make model` and CI |
| `make model-scale` | The base protocol with the I/O agent at one line and two or three cache nodes, which shows how the state count grows, outside `make model` and CI |
| `make synth` | OpenROAD-flow-scripts on ASAP7, outside CI: synthesis and timing of the node at full size. `make synth SP_TOP=<unit> SP_TOP_PARAMS="..."` synthesizes one unit alone against `syn/unit.sdc`, `SYNTH_SIZE=layout` takes the layout size, and `make synth-join JOIN=<name>` times units synthesized alone across their joined ports |
| `make pnr SP_TOP=<unit>` | Place and route of one unit at layout size (two banks of 256 KiB) from the same config (`syn/config.mk`) and `syn/unit.sdc`, outside CI, closing with the unit's row of the layout table |

`make coverage` is not part of CI. Its builds carry Verilator's coverage
counters and the checkers' cover groups, and on two cores the rebuild and the
slower runs would take CI far past its time limit.

A test that fails for a known reason is listed in `dv/known_issues.txt`. It
still runs and is reported, but it does not fail `make test`. CI (`.ci/run`)
installs its Debian packages, checks the tools and runs the test command as
`make -k -j 3 lint elab test`, so that the three steps run side by side. It
prints the time of each step, build and test, and closes with one
`N passed, N failed` line. `make elab` reads both builds at layout size, and
`make elab-full` reads them at full size. The full-size source is still
linted in CI and read by `make synth`.

These targets are not part of CI, because on a two-core machine they would
take CI past its time limit: `make mutants`, `make equiv`, `make elab-full`,
`make formal`, `make coverage`, `make model` and `make perf`. Run `make
mutants` and `make equiv` after any RTL change, and `make elab-full` after
any change to the full-size parameters. Their last whole results are given
below and in the known issues.

`make perf` compiles its top-level builds one after another, because side by
side they do not fit in 24 GB, and the tests of each build start as soon as it
is built. It closes with its total time, the time of each build and one
`N passed, N failed` line. `make gate_flops`, which elaborates the node at
full size, runs after the last build. Set `BUILD_QUEUE` to a command that each
top-level build and `make gate_flops` should run under, for example one that
waits for free memory on a shared machine.

`make test` runs the four-node tests in a make of their own with one job per
core, slowest first, at the normal priority, because their build and tests
are the longest chain. A second make runs the standalone top tests and, as one
job per build, every unit build followed by its tests, bank and home first.
That make, `make lint` and `make elab` run at `nice` 10 (`SIDE_NICE`), so
they take the cores that the four-node chain leaves idle, for example while
Verilator converts the four-node design on one thread. Make starts a waiting
job in the order it became ready, so when every test was a job of one make,
each test waited behind all the builds queued before it. `make lint` runs
Verilator and slang on each build and size as separate jobs, one per core.
The four-node build compiles with one job per core, at most four, and with
one job on two cores (`TOP_JOBS`), because one of its compiler processes has
taken 4.7 GB while Verilator stays resident at 2.4 GB.

Under `make test` a test's limit (`TEST_TIMEOUT`, 900 s, or its own
`<test>_TIMEOUT`) is on its processor time, and the wall clock stops it only
at ten times that. A test at the lower priority may get a small part of one
core, and with a wall-clock limit alone `top_sa_way_shutdown_victim` and
`top_sa_cache_off_traffic` failed after 900 s in a two-core run beside other
work. A test run by its own target (`make top_sa_random`), as `make mutants`
runs them, keeps the wall-clock limit.

The last CI runs are below. Each was started as `bash .ci/run` from a
fresh clone with an empty HOME (`env -i HOME=$(mktemp -d) PATH=$PATH`) on
the 8-core machine, with other work on the remaining cores.

| Cores | Command | Tree and ordering | Time | Result |
|---|---|---|---|---|
| 6 | `taskset -c 2-7 bash .ci/run` | the tree before the release 1.0 RTL changes, tests at one priority with lint and elab beside them at `nice` 5 | 1,794 s (lint 231 s, elab 449 s, tests 1,787 s), 9,052 s of processor time | 198 passed, 0 failed |
| 6 | `taskset -c 2-7 bash .ci/run` | the tree before this release's bank, cache agent and memory port changes (main at eb169ea), with a layout and a synthesis running on the same cores | 2,579 s (lint 1,202 s, elab 1,766 s, tests 2,573 s), 7,269 s of processor time | 202 passed, 0 failed |
| 2 | `taskset -c 0,1 bash .ci/run` | the tree before this release's bank, cache agent and memory port changes (main at 0bfa4dd), with two syntheses, a layout, and test, coverage and proof runs on the other six cores at a load average of 19 to 35 | 5,758 s (lint 1,411 s, elab 2,799 s, tests 5,753 s), over the 90 minutes aimed at | 202 passed, 0 failed |
| 8 | `bash .ci/run` | the final tree of this release before `top_random_footprint` was listed, with a layout and a performance run beside it at a load average of 4 to 22 | 2,001 s (lint 742 s, elab 1,273 s, tests 1,995 s) | 203 passed, 1 failed (`top_random_footprint`, since listed in `dv/known_issues.txt`) |

Each mutant waits until its test has a result on the unchanged tree, so the
shared compiler cache already holds every file that its fault leaves alone.
`MUTANT_JOBS` mutants run at once (two unless you set it). A bank mutant then
compiles only the few generated files that its fault changes, and the rest come
from the cache. The eqy proofs run beside the mutants, M006 alone and the
others one after another, because M006 takes about as long as all the mutants.
Unit testbenches compile at `-O1` for the evaluation code and `-O0` for the rest,
except the bank testbench, whose test program gcc compiles in minutes at
`-O1` and in about one at `-O0`, so it compiles at `-O0` throughout. The bank
and home testbenches compile file by file. The top-level testbenches compile
at `-O0` with their functions split and four Verilator jobs each (`TOP_JOBS`).
Their tests are static tasks of classes, one class per file, because Verilator
keeps a class method as a function of its own and inlines a module task into
every caller.

The mutant table holds 48 one-line faults. Every row is a deliberate test bug,
which `scripts/mutants.sh` plants in a copy of the tree under `build/mutants`
and never in the product. Rows M001 to M037 are the 30 first drawn across the
units, less M005, M027, M028, M029 and M034, whose lines are gone, and the rows
drawn later for the data array, the I/O port, the registers, the flush walker
and the power manager. M040 to M051 give two more rows each to the coherence
engine, the snoop handler, the I/O port, the registers, the flush walker and
the power manager, so that every unit of the status table has at least three.
M038 was drawn among the lines that carry core write data poison, M039 among
the lines of the home pipeline gate, and M053 among the lines of the register
stage that the response crossbar and the core ports gained for timing. M052
was drawn for the registers in place of M034. Two rows (M006 and M008) are
waived as equivalent, and M047, M049 and M051 are equivalent without a waiver.
Each of the five has an eqy proof (`make equiv`). `make mutants` passes only
when every other row is killed by its test and every proof passes.

Every row applies to the final RTL of this release. `scripts/mutants.sh
relocate 0bfa4dd` moved no row and left none, because the rows on changed
lines (M007, M008, M011, M012, M017, M018, M032, M048 and M049) had already
been moved with their changes. No unit fell below three rows, so no row was
drawn.

M048 and M049 survived `bank_flush` and have tests written for them.
`bank_flush_sweep` places a line of group 3 in each of the 512 sets, in four
states from clean to modified in a core, and flushes the group under traffic
in the other groups. It checks that every sweep issues its passes in set
order, that no line is left in the group, and that every line reads back with
its last data. In `bank_flush_noted` a way reports a tag double-bit error and
the bank is reset. A lookup then fails that way and a lower one at another
set, and the walk must report a second failed word of the higher way at the
set that way reported before the reset. That test killed M049 until the flush
walker came to note every way that a lookup fails. `noted_valid` is now
cleared with `failed_ways` and set from the same `fail_ways`, so the two are
always equal, and the tag pipeline reads `noted_valid` only together with
`failed_ways`. The reset value of `noted_valid` is therefore never observed.
The M049 proof shows this through the wrapper
`formal/equiv/sp_bank_flush_flat.sv`, whose `noted_ways` output is the pair as
the tag pipeline reads it, and proves `noted_ways` and `failed_ways` in one
partition by induction from the state after one reset cycle.

The M051 proof leaves every signal of the power manager unmatched and proves
all of its outputs in one partition, from the state after one reset cycle.
`flush_req` is then derived from the sequence state rather than taken as a
free input. The wrapper `formal/equiv/sp_power_flat.sv` gives `flush_groups`
only with `flush_req`, as the banks read it. M053 survived `coreport_basic`
until the test came to compare `quiesced` in every cycle with the requests,
lines and illegal opcodes that it sees in the ports (see the Verification
section of `doc/interface/core_port.rst`).

`make mutants` is not part of CI. It runs from its own target and must be run
again after any change to the RTL, because a row whose line has moved no
longer applies. `scripts/mutants.sh relocate <revision>` follows each row's
line through the changes since that revision and lists every row whose text
is gone or ambiguous. You can run a selection with
`scripts/mutants.sh run core_port,M042`, which takes units and row ids.

`make mutants` was started whole on the final RTL of this release with
`MUTANT_JOBS=2`, at a load of 18 to 37 on the 8-core machine, followed by
`make equiv`. Its baseline step passed all 20 catching tests on the unchanged
tree in about 3,300 s, most of it the rebuilds of the bank and home
testbenches. The five proofs that it runs beside the tests passed. It was
stopped after about 4,400 s, with 7 of its 48 rows finished, to leave the
machine to the closing CI run, so `make mutants` has no whole result on this
release and `make equiv` did not start. That tree did not yet hold the memory
port's separate write data FIFO, which moves no mutant row. The rows
below that give an earlier tree were run before the final RTL was merged, on
a tree whose RTL and testbench files for that row are the same as in this
release.

| Target or rows | Command | Tree | Time | Result |
|---|---|---|---|---|
| `make mutants`, whole | `MUTANT_JOBS=2 make mutants` | this release | stopped after about 4,400 s | baseline 20 of 20 tests passed, 5 proofs passed, 7 of 48 rows finished (M001, M003, M014, M015, M016 and M033 killed, M049 survived `bank_flush_noted` in 892 s and is proved equivalent), the other 41 not run |
| M006, M008, M047, M049, M051 | proofs run by `make mutants` (`scripts/equiv.sh`, as `make equiv-<id>`) | this release | M006 2,843 s, M008 919 s, M047 751 s, M049 34 s, M051 45 s | all 5 proved equivalent |
| M004, M010, M015, M016, M019, M020, M030, M031, M033, M035, M036, M037, M038, M039, M040, M041, M045, M052 | `scripts/mutants.sh run` with these and other rows | before the final RTL, with the same files | 29 s to 480 s a row on 2 jobs | 18 killed (M015, M016 and M033 killed again on this release) |
| M053 against `coreport_basic` with its `quiesced` check | `scripts/mutants.sh run M053` | this release | 34 s (218 s on the tree before the final RTL) | killed, `quiesced` high in the first cycle of quiesce |
| M007, M017, M018 | `scripts/mutants.sh run M007,M017,M018` | before the final RTL, with the same cache agent and memory port, before their testbenches gained the coverage cases | M007 170 s, M017 and M018 about 24 s | 3 killed |
| `make equiv`, whole | `make equiv` | this release | not started | not run |

M053 survived `coreport_basic` until the test came to compare `quiesced` in
every cycle with the requests, lines and illegal opcodes that it sees in the
ports (see the Verification section of `doc/interface/core_port.rst`).

## Results

Figures are in clock cycles from the testbench, at full size unless the row
says otherwise. Each was measured by the make target named beside it. A row
that says "final RTL" was measured in the run of `make perf PERF_COMPLEX=0` on
the final RTL of this release (7b2bd87, run with the tests of efbe427). A row
that says "before the final RTL" was measured on the release tree before the
bank, cache agent and memory port changes of the final RTL, and a row that
names an earlier tree was measured before that.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded local hit, request acceptance to first fill beat, ring build | at most 14 cycles | final RTL: 10 cycles, met | `make perf_hit_latency` |
| Unloaded local hit, standalone build | at most 14 cycles | final RTL: 10 cycles, met | `make perf_sa_hit_latency` |
| Eight cores streaming random read hits over the banks, 20,000 cycles | at least 80% of 256 bytes per cycle | final RTL: 99% (255 bytes per cycle), met | `make perf_stream` |
| Eight cores streaming stores, beside the read figure | reported | final RTL: 382 bytes per cycle of fill and write data together | `make perf_stream` |
| Tag pipeline slots per line, read and store streams (design review R10) | one per hit planned | final RTL: 1.43 per line read, 2.02 per line stored, see the note below | `make perf_stream` |
| I/O streams of whole lines, ring build | reported | final RTL: 31.9 bytes per cycle written, 31.9 read, read address held off in 50.0% of cycles, 15.5 bursts open, 15.0 cycles from an I/O read address to the memory read of its line (4,993 of 5,001 read addresses matched to their memory read) | `make perf_io_bandwidth` |
| I/O streams of whole lines, standalone build | reported | final RTL: 31.9 bytes per cycle written, 25.5 read, read address held off in 60.0% of cycles, 18.2 bursts open, 29.5 cycles from an I/O read address to the memory read of its line (3,991 of 4,003 read addresses matched) | `make perf_sa_io_bandwidth` |
| I/O read stream at layout size, ring build beside standalone | reported | final RTL: ring build 31.9 bytes per cycle, read address held off in 50.0% of cycles, 15.5 bursts open, 15.0 cycles from an I/O read address to the memory read of its line (4,993 of 5,001 matched); standalone 25.5 bytes per cycle, 60.0%, 18.2 bursts open, 29.5 cycles (3,991 of 4,003 matched) | `make perf_io_bandwidth_layout`, `make perf_sa_io_bandwidth_layout` |
| Bank, tracker, home agent and coherence engine flops behind a closed gate within 32 idle cycles | at least 90% | final RTL: 99.3%, with 90% reached 0 cycles after the last transfer, met | `make perf_gating` |
| Cycles that waking a closed bank gate adds to the next hit | at most 2 | final RTL: 0, met | `make perf_gating` |
| Cycles that waking an idle node adds to a hit, against the same hit with every gate held open | at most 2 | final RTL: 0, met | `make perf_gating` |
| Cycles that waking an idle home adds to a miss, against the same kind of miss with every gate held open | at most 2 | final RTL: 0, met | `make perf_gating` |
| Ring messages per remote miss, four nodes, 10% shared lines | at most 2.5 | not measured at full size, because `perf_complex` was not built (see the known issues) | `make perf_ring_messages` |
| The same at layout size, no stores among the cores' loads and stores | at most 2.5 | final RTL: 2.25, met (request 1.00, Data 0.99, writebacks 0.00, snoops 0.10 with 0.10 answers, retries 0.02 with 0.02 resends, grants 0.01), links 28% busy on average and 34% in the busiest direction | `make perf_ring_messages_stores0_layout` |
| The same at 10% stores (12.1% counted) | at most 2.5 | final RTL: 2.45, met (request 1.00, Data 0.99, writebacks 0.18, snoops 0.11 with 0.11 answers, retries 0.02 with 0.02 resends, grants 0.01), links 32% and 40% busy | `make perf_ring_messages_stores10_layout` |
| The same at 25% stores (24.4% counted) | at most 2.5 | final RTL: 2.61, missed (request 1.00, Data 0.99, writebacks 0.34, snoops 0.11 with 0.11 answers, retries 0.03 with 0.03 resends, grants 0.01), links 36% and 44% busy | `make perf_ring_messages_stores25_layout` |
| The same at 49% stores (49.6% counted) | at most 2.5 | final RTL: 2.87, missed (request 1.00, Data 0.99, writebacks 0.60, snoops 0.11 with 0.11 answers, retries 0.03 with 0.03 resends, grants 0.01), links 42% and 50% busy | `make perf_ring_messages_stores49_layout` |
| Fill bytes per cycle per node at a 150-cycle average miss, clean and dirty victims (design review R12) | 27 bytes per cycle, the trackers' sizing | not measured at full size, because `perf_complex` was not built (see the known issues) | `make perf_miss_bandwidth`, `make perf_miss_bandwidth_dirty` |
| The same at layout size, 16 miss trackers a node | reported | final RTL: clean victims 6.4 bytes per cycle at a 151.7-cycle miss, 15.7 of 16 miss trackers busy, each held 157.8 cycles, 5.2 of them after the Data was offered; dirty victims 6.3 bytes per cycle at a 150.3-cycle miss, 15.7 busy, held 158.4 cycles, 3.1 of them before the request left | `make perf_miss_bandwidth_layout`, `make perf_miss_bandwidth_dirty_layout` |
| Fill bytes per cycle at a 150-cycle average miss, one standalone node at full size, clean and dirty victims | 27 bytes per cycle, the trackers' sizing | final RTL: clean victims 25.3 bytes per cycle at a 152.3-cycle miss (memory latency 135), 62.6 of 64 miss trackers and 55.6 of 64 home trackers busy, each tracker held 158.9 cycles; dirty victims 24.9 bytes per cycle at a 151.3-cycle miss (memory latency 131), 62.6 of 64 busy, each held 161.0 cycles, of which 4.6 before the request left. Missed, see below | `make perf_sa_miss_bandwidth`, `make perf_sa_miss_bandwidth_dirty` |
| The same at layout size, 16 miss trackers | reported | final RTL: clean victims 6.4 bytes per cycle at a 151.4-cycle miss, 15.8 of 16 busy, each held 157.9 cycles, 5.2 of them after the Data was offered; dirty victims 6.3 at a 151.4-cycle miss, 15.7 busy, held 159.6 cycles, of which 3.0 before the request left | `make perf_sa_miss_bandwidth_layout`, `make perf_sa_miss_bandwidth_dirty_layout` |
| Link utilization, response-heavy traffic, 12-cycle links | reported | final RTL: 80% to 82% of cycles per link direction (80.2% to 82.1%) | `make ring_util` |
| Murphi models | no error, no deadlock | no error and no deadlock in every run of `make model` on this release, see the tables in `doc/interface/protocol.rst` and `doc/interface/home_agent.rst` | `make model` |

The response crossbar now registers its grants, so every hit and every miss
fill reaches its core one cycle later than before, and a hit takes 10 cycles
by the plan's count. The core port testbench measures 3 cycles from the bank's
offer of a line to the first fill transfer, 2 before (`make coreport_basic`).
`make perf_sa_hit_latency` and `make perf_hit_latency` measure 10 cycles
with the register in place.

`make perf PERF_COMPLEX=0` ran to its end once on the final RTL and took
4,630 s on 6 cores, at a load of 5 to 29 on the 8-core machine, with its four
top-level builds compiled one after another. It passed 11 targets and every
other target failed only as a known issue. Its flop count (`make
gate_flops`) matched the elaborated design. The tree was the final RTL of
this release before the memory port's write data moved into a FIFO of its
own, a change that the memory port tests show leaves its behaviour as it was.

The ring-message total holds at 0% and 10% stores and misses its target at
25% and 49%. The `+stores` share is set by moving the store weight during
the warm-up, and the test fails when the counted share is more than 3 points
away from it. Without stores the workload costs 2.25 messages per remote
miss (4,072 remote misses counted): the request, its Data, and a few snoops
and Retries on shared lines.
Each dirty victim adds its writeback, as the architecture's budget
estimates, so the total passes 2.5 from about 15% stores on.

The ring-message figure is taken at layout size, because `perf_complex` has
not been built (see the known issues), and it stands for the full size. The
messages per remote miss are set by the protocol and by the workload's shared
and store fractions: a request and its Data for every miss, a writeback for
every dirty victim, and snoops with their answers, Retries and resends only
for shared lines and line conflicts. The cache size could change them only if
the workload's lines fitted in the cache, and the test scales its footprint
with the cache so that they never do. It uses one set of each home in each
bank, and gives every core about a tenth of its lines shared and half as many lines
again as those sets hold, divided among the node's cores.

| Size | Sets in use per node | Lines they hold | Lines touched per node (private and shared) |
|---|---|---|---|
| Layout, 2 banks | 8 | 128 | 192 (176 and 16) |
| Full, 8 banks | 32 | 512 | 768 (696 and 72) |

Both sizes therefore touch 1.5 times the lines that their sets hold, and miss
and evict in the same proportion. The full size has 64 home trackers a node
instead of 16 and spreads the same cores over four times the lines, so its
Retries, which come from busy lines and full home trackers, are not expected
to be higher.

At layout size the miss-bandwidth figure is bounded by its 16 trackers (16
lines of 64 bytes over a 156-cycle hold is 6.6 bytes per cycle), so it does
not show whether 64 trackers reach 27 bytes per cycle. The miss is timed from
the request leaving its bank to its Data reaching the bank. The cores keep
about 128 misses in flight a node, against 16 trackers at layout size and 64
at full size, so the latency that they see also holds the wait for a tracker
(about 500 to 670 cycles at layout size) and is reported only. A miss alone at the same memory latency takes 132
cycles from the core and 116 from the bank with clean victims
(`perf_miss_bandwidth_lone_miss`). The fill bytes count data beats only.
Earlier figures counted every transfer on the fill channel, and with dirty
victims that took in the WbDirty completion of each line, so the dirty-victim
bandwidth was overstated by half and its hold time understated by a third.

At full size the standalone node reaches 25.3 bytes per cycle with clean
victims and 24.9 with dirty ones, and the trackers are now the limit. With
62.6 of 64 trackers busy and each held 159 cycles, 64 trackers carry at most
25.8 bytes per cycle at that hold. The hold is the miss plus about 6.6 cycles
(see Miss tracker hold below), so even a miss of exactly 150 cycles leaves
the node at 26.3 bytes per cycle, short of the 27.3 that the sizing assumes
for a tracker held for the miss alone. A miss alone takes 151 cycles from the
bank at the clean run's memory latency, so the loaded miss waits for almost
nothing on its way.

Two limits were removed to get there. The cache agent steered every answer
to the banks through one register, and a bank holds its Data at its input
until the install pass has used it (see Held Data answers in
`doc/interface/cache_bank.rst`), 7 cycles per line. A node therefore took at
most one line every 7 cycles, which is 9.1 bytes per cycle. The agent now
keeps a queue of two answers for each bank, so Data for one bank no longer
waits behind Data for another. The queues are two deep because the answers
leave `rsp_in` in order. With one answer a bank, a second Data for a bank
that is still installing would stop every answer behind it, and at 0.4 lines
per cycle over 8 banks that happens often.

With dirty victims the writebacks left the node at about one line every 12
cycles, and each tracker waited 386 cycles for a writeback buffer
reservation. The memory port held each of its 8 writes, with its line, until
the write response, which the memory model gives after the memory latency,
so the home could pass only 8 writes to memory per memory latency (91
cycles in that run). Its writeback slots then filled, WBs stopped at the
cache agent and the writeback buffer refused reservations. The protocol needs only the line
address of a write until its response, to order later accesses of the line,
so the port now keeps the lines of 8 writes until they are sent on W and
tracks 64 writes by address until their response. A tracker now waits 2.0
cycles for its reservation on average, and its request leaves 4.6 cycles
after allocation, because the bank asks for the reservation from a register.
The dirty-victim hold is therefore 2 cycles longer than the clean one.

### Miss tracker hold

A tracker is held from its allocation to its completion. The tests time each
step of every tracker that sent a request in the measured span. The averages
below are cycles from allocation, one standalone node at full size
(`make perf_sa_miss_bandwidth`, `make perf_sa_miss_bandwidth_dirty`).

| Step | Clean victims | Dirty victims |
|---|---|---|
| Writeback buffer entry reserved | 0.1 | 2.0 |
| Request leaves the bank | 1.4 | 4.6 |
| Victim handled (tag retired, dirty data in the writeback buffer) | 5.1 | 6.4 |
| Data offered at the bank | 153.7 | 155.9 |
| Data taken by the tracker | 154.7 | 156.9 |
| Fill written, first reply sent and tracker free (install pass) | 158.9 | 161.0 |

A tracker is therefore held 5.2 cycles after its Data is offered with clean
victims and 5.1 with dirty ones.

Two waits that the protocol does not need were removed from the tracker. A
miss whose clean victim rides in `victim0` sent its request only after the
victim's retire pass, about 5 cycles after allocation. The core requests for
the victim already wait on the tracker until it completes, and a home that
has applied the address sends no snoop for it, so the request now leaves at
allocation, with the retire pass beside it. Every tracker also waited for the
core's fill acknowledgment, 7 cycles after the fill was written in the
standalone build. A tracker now completes after its last reply, and its open
acknowledgments join the per-core count that the bank already keeps for hit
fills, which holds back any core snoop to that core until they arrive. A
tracker that holds a snoop still waits for every acknowledgment and answers
the snoop after them. Before the change a tracker was held 13.5 cycles after
its Data was offered (standalone build at layout size), and after it 6.2
cycles (four nodes at layout size).
The clean and dirty holds now differ by under a cycle. Before, the clean one
carried the retire pass and the dirty one looked shorter only because of the
fill count above.

A tracker now also completes in the decide stage of the pass that sends its
last reply, which for a miss with one reader is the install pass, instead of
one cycle later from its registered state. The tags, directory and data are
written in that stage, and the tag pipeline starts no operation on the same
set while the install pass is in its read or compare stage, so a lookup of
the line reads the installed line. A conflict queue entry woken by the
completion replays through arbitration like any other. The Data stays at the
bank input until the last data stage of the install pass, so a new miss in
the freed tracker cannot take an answer before then. The acknowledgment of
the fill sent in that pass joins the per-core count in the same cycle.

The other 6 cycles beyond the miss are needed:

| Cycles | Step | Why it stays |
|---|---|---|
| 1 | Request register | The request leaves from a register, so the bank's `home_req` output carries no logic from the decide stage, which holds the bank's longest paths. |
| 1 | Taking the Data | The tracker registers the answer before it asks for its install pass. Starting the pass from the arriving answer would put the cache agent's steering register, the answer decode and the whole tag pipeline arbitration into one cycle behind a bank input with a 550 ps budget. A version that did so passed the 15 bank tests, but the bank has not been synthesized on this tree, so it was not kept. |
| 4 | Install pass (arbitration, read, compare, decide) | The pass writes the tag in its read stage and the directory and data in its decide stage, and it rewrites the directory word from the word that it read. Freeing the tracker when the pass issues would be safe for lookups of the line, because of the set rule above, but the pass can find the response queue full and then leaves the first reply to a reply pass, which needs the tracker, and readers can merge into the tracker until the decide stage. |

The completion does not wait for a reply of its own, because the first reply
leaves in the install pass. It waits only when the response queue was full
or readers merged, and those replies need the tracker's transaction numbers.
With a 150-cycle miss, 64 trackers therefore carry at most 64 lines of 64
bytes per 156 cycles, which is 26.3 bytes per cycle.

The gating figure counts the flops of the eight banks with their miss
trackers, the home agent with its tracker file and pipeline gate, and the
coherence engine, 212,056 flops at full size, of which 1,470 run on the free
clock. The testbench takes the flops per gate domain from
`dv/top/sp_top_gate_flops.svh`, which `make gate_flops` generates from the
elaborated design. `make perf_gating` runs `make gate_flops` first, and that
fails when the carried counts differ from the elaborated ones.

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
The aim is 90% of lines and branches.

`make coverage` on the release RTL (main at efbe427, with the coverage flow of
this release) had not finished when the last column pair below was taken.
Its last column pair is a `make coverage-report` of the 24 tests that had
finished by then (9 of 81 unit tests and 17 of 46 standalone top tests, no
four-node test), so it shows how far the run got and not the coverage of the
release. The steps of the run are listed in `doc/test_plan.rst`.
The two earlier runs of `make coverage-report` were taken before the release
RTL. The first merged 109 tests (the unit tests except
`io_random`, `io_reset` and the three formal harnesses, and every standalone
top test) on the tree before the coverage tests were added. The second merged
the 111 tests that had finished in coverage builds of main at d388e06 with
the coverage tests, before the RTL of main at 20ce209 was merged: 72 unit tests, among them
`ring_input_no_slot`, and 39 of the 46 standalone top tests, among them
`top_sa_snp_errors`. The register tests had not all finished, so the
registers' figures of the second run are low. No four-node test is included
in any run, see the known issues.

| Unit | Lines, 109 tests | Branches, 109 tests | Lines, 111 tests | Branches, 111 tests | Lines, release RTL, 24 tests | Branches, release RTL, 24 tests | Make target |
|---|---|---|---|---|---|---|---|
| Ring stop and message router | 90.1% | 86.7% | 98.9% | 100% | 90.0% | 77.8% | `make coverage` |
| Core port interface and response crossbar | 100% | 100% | 100% | 100% | 96.6% | 96.4% | `make coverage` |
| Tag pipeline, directory, miss trackers, bank clock gate | 96.8% | 94.7% | 99.2% | 98.3% | 96.2% | 93.5% | `make coverage` |
| Data array controller | 100% | 100% | 100% | 100% | 100% | 100% | `make coverage` |
| Writeback buffer and cache agent | 100% | 100% | 100% | 100% | 91.6% | 80.8% | `make coverage` |
| Coherence engine | 100% | 100% | 100% | 100% | 100% | 100% | `make coverage` |
| Remote snoop handler and snoop responder | 89.9% | 94.1% | 98.5% | 96.6% | 80.5% | 82.2% | `make coverage` |
| Home agent, snoop filter and memory port | 99.4% | 99.5% | 99.4% | 99.5% | 79.7% | 78.5% | `make coverage` |
| I/O coherence port | 96.7% | 96.5% | 100% | 99.3% | 87.5% | 85.8% | `make coverage` |
| Registers | 100% | 100% | 96.0% | 86.2% | 80.3% | 52.4% | `make coverage` |
| Flush walker | 94.1% | 93.8% | 94.1% | 95.8% | 80.5% | 75.0% | `make coverage` |
| Power manager | 100% | 100% | 100% | 100% | 33.1% | 28.6% | `make coverage` |

The second run leaves out 18 points of the message router, the conflict queue
and the I/O burst splitter, each a `case` item or `if` arm that ends in
`return`, which Verilator 5.052 never counts. Most of the router's branch gain
comes from that, and the rest from `ring_input_no_slot`. The snoop handler's
gain comes from `top_sa_snp_errors`. Of the 116 cover bins, 109 were hit in
the first run and 111 in the second.

### Formal proofs

`make formal` runs the eleven SymbiYosys tasks of `doc/formal.rst`, two at a
time, and fails unless every task passes. A proof marked unbounded holds in
every reachable state of its harness. A bounded task searches every input
sequence up to its depth. Its last whole run, on the final RTL of this
release (main at efbe427), passed all eleven tasks in 1,116 s (707 s of
processor time) on cores 2 to 7 of the shared machine at a load average of 20
to 26. The seconds are wall-clock time of each task in that run. A whole run
on the tree before the final RTL (main at 0bfa4dd) also passed all eleven,
in 1,149 s.

| Make target | Property | Depth | Result | Seconds |
|---|---|---|---|---|
| `make formal_ring_credit` | Ring stop credits, two stops | unbounded (abc pdr) | proved | 122 |
| `make formal_ring_credit_three` | Ring stop credits, three stops | unbounded (abc pdr) | proved | 480 |
| `make formal_ring_gate` | Nothing behind a closed ring stop gate changes, two stops | unbounded (abc pdr) | proved | 49 |
| `make formal_ring_order` | Order of one class, nothing lost or duplicated, two stops | unbounded (k-induction at depth 3) | proved | 194 |
| `make formal_ring_order_three` | The same through a middle stop, three stops | unbounded (k-induction at depth 3) | proved | 513 |
| `make formal_ring_reach` | A marked pair is delivered, two stops | 40 cycles (abc bmc3) | reached at cycle 39 | 174 |
| `make formal_ring_reach_three` | A marked pair is delivered end to end, three stops | 48 cycles (abc bmc3) | reached at cycle 44 | 142 |
| `make formal_output_priority` | Pass-through priority at a ring output | unbounded (abc pdr) | proved | 16 |
| `make formal_output_bound` | An injection waits at most 33 cycles, under the credit assumption given in the known issues | unbounded (abc pdr) | proved | 47 |
| `make formal_tracker` | Miss tracker address match, merge and entry gate, with snoops | unbounded (k-induction at depth 6) | proved | 251 |
| `make formal_tracker_cover` | Six tracker and snoop cases reached | 16 cycles (smtbmc) | all reached by cycle 10 | 134 |

The three-stop tasks and `formal_tracker` have a limit of 1,800 s, and the
others 600 s. On the earlier tree `formal_ring_credit_three` took 601 s at a
load average of 30 to 33, and a run before that stopped it and
`formal_ring_order_three` at the 600 s that they had then.

### Synthesis

You can synthesize one unit of the ring build alone at full size with
`make synth SP_TOP=<module> SP_TOP_PARAMS="<parameters>"`. The unit is timed
against `syn/unit.sdc`, with one clock at 2222 ps and 550 ps outside the unit
on every input and output. Each unit has its own folder, `build/syn/<module>`,
so two units can run side by side, and its report is
`logs/asap7/<module>_ring_full/base/1_3_units.log` in that folder. Timing is
before placement, with ideal clocks, at the slow corner. The unit report ties
`ring_enable` to 1, because `sp_node` drives that port from `RING_EN`.

| Unit | Make target | Cells | Flops | Macros | Worst setup slack | Worst path |
|---|---|---|---|---|---|---|
| Ring stop | `make synth SP_TOP=sp_ring_stop` | 245,606 | 46,446 | none | +635.4 ps | `node_id[1]` to `eject_req.data[316]` |
| Message router | `make synth SP_TOP=sp_msg_router SP_TOP_PARAMS="RING_EN 1"` | 53,081 | 9,914 | none | +560.5 ps | `node_id[0]` to `cache_rsp_out.ready` (input to output; between flops +1,040.0 ps) |
| Core ports and response crossbar | `make synth SP_TOP=sp_core_ports` | 420,859 | 68,794 | none | +719.1 ps | `quiesce` to `quiesced` (input to output, timed across in the joined table below) |
| Coherence engine | `make synth SP_TOP=sp_coherence_engine` | 35,990 | 10,527 | none | +332.7 ps | `bank_engine[0].request_addr[39]` to `gate_enable` |
| Writeback buffer | `make synth SP_TOP=sp_wb_buffer` | 26,650 | 977 | 12 `fakeregfile_32x46` | −69.6 ps | `bank_wb[4].take_addr[2]` to `bank_wb[3].done_addr[30]` |
| Cache agent | `make synth SP_TOP=sp_cache_agent` | 94,655 | 15,850 | none | +504.0 ps | `request_stamped[171]` to `gen_home[1].u_queue/slot_addr[27]` |
| Snoop responder | `make synth SP_TOP=sp_snoop_responder` | 1,963 | 53 | none | +835.8 ps | `cache_ready` to `err[121]` |
| Snoop handler | `make synth SP_TOP=sp_snoop_handler` | 15,741 | 752 | none | +620.1 ps | `bank_rsp[6].valid` to `bank_rsp[7].ready` |
| Cache bank 0 | `make synth SP_TOP=sp_bank SP_TOP_PARAMS="BANK 0 RING_EN 1"` | 164,310 | 16,869 | 112 (60 `fakeram7_2048x39`, 32 `fakeram_256x64`, 20 `fakeregfile_128x64`) | +226.0 ps | `u_tracker/gen_entry[7].u_entry/tracker[165]` to `u_tracker/hit_fills[24]` |
| Home agent and snoop filter | `make synth SP_TOP=sp_home_agent SP_TOP_PARAMS="RING_EN 1"` | 620,914 | 65,109 | 44 `fakeram7_256x256` | −1,001.3 ps, failing | `rsp_in.hdr[199]` to the `gate_enable` output, which `sp_node` leaves unused. The worst path between flops has −472.0 ps, from `rsp_in.hdr[176]` to a tracker's `data[488]` |
| Memory port | `make synth SP_TOP=sp_mem_port SP_TOP_PARAMS="RING_EN 1"` | 108,107 | 19,726 | none | +705.2 ps | a flop of the write head to `m_axi_awaddr[13]` |
| I/O port | `make synth SP_TOP=sp_io_port SP_TOP_PARAMS="RING_EN 1"` | 131,484 | 13,433 | none | +456.7 ps | `u_trackers/g_tracker[11].u_tracker/op[96]` to `u_trackers/g_tracker[8].u_tracker/data[10]` |
| Registers | `make synth SP_TOP=sp_regs SP_TOP_PARAMS="RING_EN 1"` | 18,360 | 2,044 | none | +370.1 ps | `u_errors/held[499]` to `u_errors/ue_count[90]` |
| Power manager | `make synth SP_TOP=sp_power SP_TOP_PARAMS="BANKS 8"` | 354 | 47 | none | +936.5 ps | `flush_busy[1]` to `flush_req` |
| Tag pipeline of bank 0 | `make synth SP_TOP=sp_tag_pipe SP_TOP_PARAMS="BANK 0 RING_EN 1"` | 41,355 | 1,434 | 20 `fakeregfile_128x64`, 32 `fakeram_256x64` | +93.1 ps | `trackers[1799]` to the write data of a directory macro |
| Conflict queue of a bank | `make synth SP_TOP=sp_bank_conflict_queue` | 3,136 | 600 | none | +937.0 ps | `select_eligible[1]` to `select_oldest[1]` |

Cells are counted by the flow's cell usage report, macros included. The ring
stop's worst paths start at `node_id`, a strap that is set before reset ends
and has a 1,100 ps budget in `syn/constraint.sdc`. The coherence engine's
`gate_enable` is not used in `sp_node`. The worst paths of the writeback
buffer, the message router and the snoop handler run from an input to an
output, so they are listed with the paths across unit boundaries below. The
tag pipeline was synthesized alone to check the decide stage without the
whole bank. Its inputs carry the 550 ps
budget, although the miss trackers drive `trackers` from their own flops.

The core ports, the I/O port and the registers were changed for timing and
synthesized again on the final tree. The core ports failed with −591.5 ps on a
path from `quiesce` through a port's return buffer room and both arbiters of
the response crossbar into a port's snoop hold. The crossbar now registers each
core's grant and each bank's picked slot, the line moves into the return
buffer in the next cycle, and the snoop hold of a moving fill comes from that
register. The ports also register `quiesce` before their request path. This
adds one cycle to every hit and fill. The I/O port (+177.7 ps before) takes
each W beat into a register before its trackers, and the registers (+196.3 ps
before, −31.4 ps after a first change) decide the logs' overflow and the
interrupt from the nonzero counts and select a cleared count after its add.
The coherence engine and the power manager were synthesized again for the
joined run. The unit report now ends with `units: done`, and `make synth`
fails without it.

On the tree before this release, the bank's worst path (+19.9 ps) ran from a
miss tracker entry through the pass arbitration and the engine port to the
writeback buffer reservation request (`wb.reserve_valid`), an output with the
550 ps budget of the buffer's side. The bank now drives `wb.reserve_valid` and
`wb.release_valid` from flops and gives back a reservation that no one waits
for (see Writeback buffer reservation in `doc/interface/cache_bank.rst`), and
the path into the release flop has +482.7 ps. On the final tree the bank's worst path (+226.0 ps) runs inside the
miss trackers, from an entry into `hit_fills`. The tag pipeline's worst path
(`wb.entry_valid` into the write data of a directory macro) has +419.1 ps, and
the worst path into an output port (a data array read into `rsp.poison`) has
+403.6 ps. Worst hold slack before clock tree synthesis is −1.8 ps at the slow
corner and −42.3 ps at the fast one, and the worst setup slack at the fast
corner is +769.6 ps. The run took 25 minutes 37 seconds at a peak of 1.1 GB on
a shared machine. The figures below were measured with the same command on the
tree before the writeback buffer match moved to the compare stage.

| Figure | Measured |
|---|---|
| Standard cells | 161,514, of which 16,810 flops |
| Macros | 112: 60 `fakeram7_2048x39`, 32 `fakeram_256x64`, 20 `fakeregfile_128x64` |
| Area | 251,696 µm², of which the macros take 231,308 |
| Arrays over 4,096 bits left in flops | none |
| Worst setup slack, slow corner | +83.2 ps, no failing endpoint |
| Worst setup slack, fast corner | +764.6 ps |
| Worst hold slack | −2.7 ps at the slow corner, −42.3 ps at the fast corner |

The worst setup slack of each unit in the bank, in ps, was: tag pipeline
+83.2, miss trackers +333.8, conflict queue +337.4, snoop +399.3, error
logging +453.8, data array +464.5, input +573.2, engine port +683.4, victim
+744.2, flush walker +872.8, response queue +919.0, clock gate +1,160.6,
reset walker +1,856.0. The worst path into an output port had +126.2 ps. The
worst paths of most units started at the writeback buffer's addresses
(`wb.entry_addr`), whose compare in the decide stage fed most of the bank's
decisions. The tag pipeline now compares the writeback buffer entries with
the line in its compare stage and registers the match. The decide stage
only drops entries freed in between. A line that enters the buffer in that
cycle can only be this bank's own push, which the decide stage still sees in
the victim register (`victim_hold_addr[1]`). Hold is repaired after clock tree
synthesis, which was not run.

The data array registers its request in flops of each way group, so that no
request net reaches all 60 data macros, and it returns the decoded row
without a register, so a read still takes two cycles. The bank registers
every error report before it merges them, so an error reaches the registers
two cycles after it is found. In the bank run above, a read's data reached
the response queue 1,233 ps into the cycle and, with the queue bypassed, the
bank's response output after 1,220 ps (+401.8 ps against the output budget).
The crossbar writes each line into its bank's output buffer, so that path
ends in the crossbar and does not reach the core outputs.

#### Paths across unit boundaries

The 550 ps budgets hold only for a path that is registered on one side of
each unit boundary that it crosses. A path from an input to an output of a
unit has a neighbour's logic on both sides. These paths were found in the
unit reports, which list the input-to-output paths of each unit, and in the
RTL. You can time units across their ports with
`make synth-join JOIN=<name>`, which joins the netlists of the units listed
in `syn/joins/<name>.txt` at their interface ports and times them with
OpenSTA at the slow corner, with the clock of `syn/unit.sdc`. Its log is
`build/syn/join/<name>/time_joined.log`. The ports left open are not timed
there, so each joined row gives the worst path from a flop to a flop
through the joined ports. The netlists are those of the unit runs above, with
no floorplan and no wire between the units. The bank joins use the power
manager synthesized with `SP_TOP_PARAMS="BANKS 1"`, because a join takes whole
ports and a bank drives one bit of `flush_busy`.
Every join was run again on the final tree.

| Path | Units | Slack | Timed by |
|---|---|---|---|
| A snoop take of one bank (`take_valid`, `take_addr` from the tag pipeline's flops) through the buffer's entry match and the send arbitration to another bank's `done` and its conflict queue | tag pipeline, writeback buffer, conflict queue | +489.8 ps | `make synth-join JOIN=take` |
| The buffer's entries (`entry_valid`) through the same logic to a bank's `done` and its conflict queue | writeback buffer, conflict queue | +432.5 ps | `make synth-join JOIN=take` |
| The take answer (`take_hit`, `take_allow`, `take_data`) back into the tag pipeline | writeback buffer, tag pipeline | +982.4 ps | `make synth-join JOIN=take` |
| The take request into the buffer's take arbiter | tag pipeline, writeback buffer | +1,496.4 ps | `make synth-join JOIN=take` |
| The power manager's `quiesce` into the core ports, which register it before their request path and take the crossbar's grants from flops | power manager, core ports | +1,486.0 ps | `make synth-join JOIN=core` |
| The core ports' `quiesced` into the power manager | core ports, power manager | +984.5 ps | `make synth-join JOIN=core` |
| Core snoops and their answers between the coherence engine and the core ports (`snoop`) | coherence engine, core ports | +1,202.9 ps | `make synth-join JOIN=core` |
| WBs from the writeback buffer into the cache agent (`wb_out` and its `ready`) | writeback buffer, cache agent | +541.8 ps | `make synth-join JOIN=messages` |
| The cache agent's requests and responses through the router's steering and arbitration and back to their `ready` | cache agent, message router | +1,227.4 ps | `make synth-join JOIN=messages` |
| Responses and snoops from the router to the cache agent and the snoop responder, into the agent's answer queues | message router, cache agent, snoop responder | +1,312.2 ps | `make synth-join JOIN=messages` |
| Snoops and answers between the snoop responder, the snoop handler and the cache agent, from the writeback buffer's entries through the agent's `ready` | writeback buffer, cache agent, snoop responder, snoop handler | +741.6 ps | `make synth-join JOIN=messages` |
| The data array's decoded row through the response queue bypass (`rsp`) into the crossbar's output buffers | cache bank, core ports | +880.5 ps | `make synth-join JOIN=bank_core` |
| The core ports' requests into a bank (`req`), to the miss trackers' `hit_fills` | core ports, cache bank | +714.2 ps | `make synth-join JOIN=bank_core` |
| A bank's request to the cache agent and its `ready` (`home_req`), and the agent's answers back into the bank (`home_rsp`) | cache bank, cache agent | +1,467.8 ps and +1,049.6 ps | `make synth-join JOIN=bank` |
| A bank's snoop answer and its `ready` (`snoop_rsp`), and the handler's snoops into the bank, which have no path between flops | cache bank, snoop handler | +1,384.2 ps | `make synth-join JOIN=bank` |
| A bank's engine request and its `ready` (`engine`) | cache bank, coherence engine | +1,193.4 ps | `make synth-join JOIN=bank` |
| A bank's `flush_busy` to the power manager's `flush_req`, and `flush_groups` into the bank | cache bank, power manager | +1,155.0 ps and +1,975.6 ps | `make synth-join JOIN=bank` |
| The home agent's, the I/O port's and the ring stop's messages through the router back to their `ready` | home agent, I/O port, ring stop, message router | not timed across, +560.5 ps in the router alone | `make synth SP_TOP=sp_msg_router` |

### Layout

`make pnr SP_TOP=<unit> SP_TOP_PARAMS="..."` lays out one unit at layout size
with the stock flow, from `syn/config.mk` and `syn/unit.sdc`, in a build
folder of its own (`build/syn/<unit>_layout`). Setup is timed at the slow
corner (WC) and hold at the fast corner (BC), and the flow repairs both at
both corners. Every port has a maximum delay of 550 ps and a minimum of 40 ps.
Up to placement they are timed from the ideal clock edge. From clock tree
synthesis on, `syn/pre_cts.tcl` times them from the clock pin of one of the
unit's own flops, because the neighbouring units hang on the same clock tree.
Timed from the ideal edge, every port path into a macro saw the whole
insertion delay of the macro clock (about 400 ps at BC) as hold skew, and
hold repair ran out of buffers. The flow stops on an unrouted net, and its
finish stage writes the slack by corner and the power at WC to
`6_corners.rpt`. `make pnr` closes with the unit's row of the table below, and
`scripts/pnr_report.sh build/syn/<unit>_layout ...` prints the rows of
several finished layouts. The script fails on a missing report or an
unparsed line.

A layout on this machine must stay at or below about 45,000 standard cells,
because its 24 GB are shared with other builds. The whole node is therefore
not laid out. The candidates were synthesized alone at layout size first,
each with the make target given beside it.

| Unit | Standard cells | Macros | Make target |
|---|---|---|---|
| Tag pipeline (`sp_tag_pipe`, bank 0) | 59,668 | 16 `fakeram_256x64`, 8 `fakeregfile_128x64` | `make synth SP_TOP=sp_tag_pipe SP_TOP_PARAMS="BANK 0 RING_EN 1" SYNTH_SIZE=layout` |
| Tag, directory and replacement arrays (`sp_tag_pipe_array`) | 27,922 | 16 `fakeram_256x64`, 8 `fakeregfile_128x64` | `make pnr SP_TOP=sp_tag_pipe_array`, synthesis step |
| Data array (`sp_data_array`) | 24,085 | 144 `fakeram_256x64` | `make synth SP_TOP=sp_data_array SYNTH_SIZE=layout` |
| Ring stop (`sp_ring_stop`) | 245,606 | none | `make synth SP_TOP=sp_ring_stop SYNTH_SIZE=layout` |
| Ring stop output link (`sp_ring_output`), one of two | 27,077 | none | the same run |
| Home agent with snoop filter (`sp_home_agent`) | 275,059 | 412 `fakeram7_64x28` | `make synth SP_TOP=sp_home_agent SP_TOP_PARAMS="RING_EN 1" SYNTH_SIZE=layout` |
| Snoop filter (`sp_snoop_filter`) | 46,828 | 412 `fakeram7_64x28` | the same run |

The tag pipeline is too large for one layout, so its arrays are laid out
alone, and the data array is a separate unit. The bank's worst path runs from
the writeback buffer addresses (`wb.entry_addr`) through the decide stage into
a directory macro. Only its last stretch lies inside the array layout, where
it enters through a port with a 550 ps budget. In the tag pipeline's own
synthesis above, that path has +300.4 ps into the directory macro before
placement, and the worst path of the pipeline, +69.0 ps, runs from
`wb_entry_addr` to the `decide_err` output without a flop.

Two units need their own floorplan setting in `syn/config.mk`. The ring
stop's output link has 4,750 ports, and at the default utilization of 30% the
pin placer found only 4,748 places on the die edge, so its die is sized at 15%.
The data array's 144 macros take nearly all of its area. Its die was first
sized at 45% to keep its read rows short, and is now sized at 35% with a
macro halo of 5 µm, because at 45% detailed placement found no legal site for
272 resizer buffers between the macros. Every other unit keeps the default.

The ring stop's output link (`sp_ring_output`) stands for the ring interface at
the node clock, because the whole ring stop does not fit one layout. Its own
synthesis in `make pnr SP_TOP=sp_ring_output` has 27,377 cells and 3,862 µm².
The data array (`sp_data_array`) is the data RAM part of the bank. Neither
layout has finished on this tree. The first run of the output link stopped in
pin placement for the reason above. Its second run, with the die sized for its
ports, waited long for a build slot, because other builds held the machine's
memory. It passed global routing, and its detailed routing was stopped at 60% of the first pass, with 3,053 violations and about 13.6 GB of memory, to leave the machine to the closing CI run of this release. After these two attempts the output link is listed as a miss with the figures below. Its global
placement took 22 minutes while the machine had almost no free memory. The
flow's metrics after global routing give the figures below, with timing as the
worst over both corners.

| Figure | After global routing |
|---|---|
| Standard cells | 34,556, with 403 hold buffers from clock tree synthesis |
| Die | 162.5 µm square, 17% utilization |
| Worst setup slack | +858.3 ps, total negative slack 0 |
| Worst hold slack | +0.48 ps |
| Clock skew after clock tree synthesis | 124.5 ps for setup, 139.2 ps for hold |
| Peak memory of one flow step | 1.3 GB (global routing) |

The data array (`make pnr SP_TOP=sp_data_array`) has not finished in two
attempts either, so it is listed as a miss with the figures below. Its first
run, at 45% utilization, stopped in detailed placement after 79 minutes. Its
second run, at 35% with the wider halo, passed placement and clock tree
synthesis and was ended by the kernel in global routing after 27 minutes, at
3.6 GB, when the machine ran out of memory beside the closing CI run of this
release. Global placement ended at a routing congestion of 1.24 against its
target. After clock tree synthesis the read paths from the macros were far
from closing. The flow resumes only from the start when the sources have
changed since, so the run was not continued.

| Figure | After clock tree synthesis, second attempt |
|---|---|
| Standard cells | 127,695, with 4,754 hold buffers and 59 setup buffers |
| Die | 298,294 µm², 38% utilization (macros 101,123 µm²) |
| Worst setup slack | −2,321.0 ps, total negative slack −838.9 ns, 639 failing endpoints |
| Worst hold slack | +0.0 ps |
| Clock skew | 563.7 ps for setup, 581.4 ps for hold |
| Peak memory of one flow step | 3.6 GB (global routing, when ended) |

When a layout finishes, `make pnr` prints its row with these columns:

| Column | Source |
|---|---|
| Standard cells | Instances of the finished layout, tap cells and buffers included, fill cells not |
| Area, utilization | Cell and macro area, and its share of the core area |
| Worst and total negative setup slack | WC corner, propagated clocks, parasitics extracted from the routed layout |
| Worst hold slack | BC corner, likewise |
| DRC violations | Detailed routing, after its last pass |
| Power | WC corner, from `report_power` |

The layout of the tag arrays (`make pnr SP_TOP=sp_tag_pipe_array`) was stopped
twice and is listed as a miss. Its best figures, from the flow's metrics after
global routing in the second attempt, are given below. Timing there is the
worst over both corners. Detailed routing, the DRC count and the figures by
corner were not reached.

| Figure | After global routing |
|---|---|
| Standard cells | 36,091, with 1,862 hold buffers from clock tree synthesis and 20 from global routing |
| Macros | 24 |
| Area | 17,690 µm², utilization 31% |
| Worst setup slack | +326.0 ps, total negative slack 0 |
| Worst hold slack | −0.06 ps at one endpoint |
| Peak memory of one flow step | 1.5 GB (global routing) |

The ring stop (245,606 standard cells) and the home agent with its snoop
filter (275,059) are too large for one layout here. The snoop filter alone,
with 46,828 standard cells and 412 macros, is above the limit too. The node at
layout size holds more than 520,665 standard cells, so it does not fit in this
machine's memory and is not laid out as a whole.

## Known issues

Not built or not measured:
- `make mutants` has no whole result on this release. Its run on the final RTL was stopped with 7 of its 48 rows finished (6 killed, and M049, which survived and is proved equivalent), its five proofs had passed, and `make equiv` had not started after it. M053 was killed on the final RTL by its own run. Of the other rows, 15 were killed on an earlier tree with the same files, 3 (M007, M017, M018) before the final RTL with the same cache agent and memory port, and 4 are the other proved ones. The remaining 18 (M002, M009, M011 to M013, M021 to M026, M032, M042 to M044, M046, M048 and M050) have no result on this release's RTL, among them every row of the tag pipeline, the snoop handler and the writeback buffer.
- The ring-message and miss-bandwidth figures are not measured at full size. Their workloads run on `perf_complex`, four full-size nodes, which has not been built on this 8-core, 24 GB machine. In its last attempt Verilator wrote 859 C++ files of about 3 MB each (the functions of `sp_node`, which the four nodes share) in about 6 minutes at a peak of 5.15 GB, and was then ended by the kernel when other builds had filled the machine's memory. Its compile jobs went on for about 20 minutes at `-O0`, each with about a third of a core, without finishing one of the model's files, and were stopped. At 90 s of processor time or more per file the build needs over 20 processor-hours. `make perf PERF_COMPLEX=0` leaves it out, and its three tests then fail as not built. The same workloads run on the four-node build of the tests at layout size, and the results table gives those figures, with the reason why the ring-message figure stands for the full size. At layout size a node has 16 miss trackers instead of 64, so the trackers' sizing is tested on one standalone node at full size instead (`make perf_sa_miss_bandwidth`, `make perf_sa_miss_bandwidth_dirty`).
- `make synth` of the whole node has no timing figure yet. The flattened full-size ring build needed more than this machine's 24 GB in technology mapping, so synthesis now merges identical module copies and keeps each unit a block of its own (3,256 modules become 201). With `make synth`, the whole ring build at full size then passes Yosys in 98 minutes at a 3.6 GB peak, with 2,945,957 standard cells, 952 macros (480 `fakeram7_2048x39`, 44 `fakeram7_256x256`, 256 `fakeram_256x64`, 160 `fakeregfile_128x64` and 12 `fakeregfile_32x46`) and 2,339,462 µm², of which 131,383 µm² are flops, and no array over 4,096 bits left in flops. Its timing report had not finished when this release was made. The units are timed alone instead, and the paths that cross unit boundaries are timed on joined unit netlists (see the synthesis results).
- `make pnr` lays out units, not the node, because the node does not fit in this machine's memory. The ring stop alone has 245,606 standard cells and the home agent with its snoop filter 275,059 at layout size (see the layout results), so neither is laid out, and the node at layout size holds more than their sum of 520,665. The ring stop's six message slot buffers take 183,486 of its cells, because they are flops with wide read multiplexers. The snoop filter alone has 46,828 standard cells and 412 macros, above the 45,000 that one layout may hold here. The ring stop's output link (`sp_ring_output`, 27,077 cells) fits and stands for the ring interface, but its layout has not finished in two attempts (see the layout results). Its first run stopped in pin placement because its 4,750 ports did not fit on the die edge at 30% utilization, and its second run, at 15%, passed global routing with +858.3 ps of setup slack and +0.48 ps of hold slack and was stopped in detailed routing at 60% of the first pass with 3,053 violations. After two attempts it is listed as a miss with those figures. The data array (`sp_data_array`, 24,085 cells and 144 macros) has not finished in two attempts and is listed as a miss (see the layout results): its first run stopped in detailed placement at 45% utilization, and its second, at 35%, was ended in global routing when the machine ran out of memory, with −2,321.0 ps of setup slack and a clock skew of 563.7 ps after clock tree synthesis. The whole node at layout size was not synthesized for a count of its own: that run was stopped because it took memory from a running layout.
- The layout of the tag arrays (`make pnr SP_TOP=sp_tag_pipe_array`) has not finished in two attempts, so it is listed as a miss with its best figures in the layout results. In its first attempt the ports were timed from the ideal clock edge after clock tree synthesis, and hold repair stopped at the flow's buffer limit after 6,854 buffers with −299.5 ps left at a directory macro's write enable. In the second, with the ports timed from one of the unit's flops, hold repair needed 1,862 buffers and global routing closed with +326.0 ps of setup slack and −0.06 ps of hold slack at one endpoint. Its runs were stopped five times, in macro placement, global placement, global routing and twice in detailed routing, because the machine had less than 2 GB of memory left to other builds. The flow resumes at the stage that was stopped, so the same `make pnr` command goes on from detailed routing. Its last run was stopped 30 minutes into detailed routing, at 30% of the first pass with 1,469 violations and 12 GB of memory, to leave the machine to the test run of this release. In the clock tree of the first attempt the macro clock pins came about 140 ps later than the flop clock pins at BC and 170 to 220 ps later at WC, so most hold buffers sit on the macro inputs.
- `make elab` counts 112,192 elaborated cells for the ring build at layout size and 94,902 for the standalone build at layout size. The full-size counts were last 289,301 for the ring build, before the home pipeline gate, and 273,380 for the standalone build, before the writeback buffer moved into a RAM.
- Design review row R12 (`doc/design_review.rst`) is open, because no test shows the 27 bytes per cycle of the trackers' sizing (see `perf_sa_miss_bandwidth` below). Every other row names a test of `make test`, or a run of `make model` or `make perf`, that covers it. `perf_stream`, named beside the tests of rows R9 and R10, passed in the run of `make perf` on the final RTL. Rows R3 and R11 rest on the four-node runs at layout size, because `perf_ring_messages` has not run at full size.
- `make model` failed in its first run on this release, because `protocol-ring_errors` was stopped at the 600 s limit that it had then, in the liveness check after its search, at a load average near 30. Run again with a longer limit, it passed in 546 s, and it now has 1,800 s. Every other run of `make model` passed on this release.

Failing tests, each also in `dv/known_issues.txt` with its reason:
- `top_random_footprint` reaches no filter eviction on the final tree, so it fails and is listed in `dv/known_issues.txt`. On the tree before this release's cache agent and memory port changes it reached one eviction in its third phase, with memory writes held at node 0 (one over 154 remote misses), and its phases with the usual and with slow memory kept the filter exact, because the footprint covers only two sets of each home in bank 0. Now the third phase ends with 0 evictions over 154 remote misses. Which change removed the eviction has not been checked; the memory port's 64 tracked writes are the likely one, because they take in the writes that the phase holds. Its reference model found no data error (3,674 fills, 5,154 loads, 1,550 snoop lines and 1,599 memory writes checked). Filter evictions are still reached in the home agent testbench (`home_filter` fails unless its lossy phase evicts), but no top-level test reaches one on the final tree.
- `top_sa_rsp_queue_full` has not filled a bank response queue. With one core reading 32 lines of one bank, its 16 outstanding requests cannot fill its return buffer, the bank's four places in the crossbar and the four entries of the queue. The version in the suite has three cores read 64 lines each over both banks, in sets of their own, so the ports drain one and a half lines a cycle against the banks' two. It reads about 1.4 lines a cycle, close to the ports' limit, and in each round a bank's line waited for the crossbar in 52 cycles and a core's request for its bank in 137 (summed over both banks), yet no queue reached four transfers in four rounds (a first version on shared sets read about 1.2 lines a cycle). Why the queue stays below four while the crossbar holds its lines back has not been found. `top_sa_dirty_victim_burst` now reaches both of its cases and passes.
- `bank_flush_ue_two_sets` fails with 3 tag error reports for 2 failed words. The flush walker keeps one reported set per way (`noted_set` in `rtl/cache/sp_bank_flush.sv`). A lookup at set 500 reports the failed word of way 9 there, the walk then reports the word of way 9 at set 472 and keeps 472 in place of 500, and it reports the word at set 500 again when it gets there. `bank_flush_noted` counts 4 reports for 3 words in the same way after its reset, which that test accepts. When a walk sweeps the sets again, it likewise reports again every failed word of a way but the last one reported. No fix has been made yet.
- `perf_ring_messages`, `perf_miss_bandwidth` and `perf_miss_bandwidth_dirty` have not run, because `perf_complex` did not build (see above).
- `perf_ring_messages_stores25_layout` and `perf_ring_messages_stores49_layout` miss their target with 2.61 and 2.87 messages per remote miss, of which 0.34 and 0.60 are writebacks of dirty victims. `perf_miss_bandwidth_layout`, `perf_miss_bandwidth_dirty_layout`, `perf_sa_miss_bandwidth_layout` and `perf_sa_miss_bandwidth_dirty_layout` fall short of the trackers' full-size sizing with 16 trackers a node. The reasons are given under the results table.
- `perf_sa_miss_bandwidth` fails at full size with 25.3 fill bytes per cycle at a 152.3-cycle miss, and `perf_sa_miss_bandwidth_dirty` with 24.9 at a 151.3-cycle miss. In both, 62.6 of 64 trackers are busy and each is held 159 to 161 cycles, the miss plus about 6.6 cycles of request, take and install pass, and 64 trackers held 156 cycles carry at most 26.3 bytes per cycle. Reaching 27 needs a tracker freed within about 2 cycles of its Data, which the install pass does not allow (see Miss tracker hold).

Coverage gaps:
- `make coverage` on the release RTL had not finished when its figures were taken, so the 90% aim for lines and branches is not shown on this release. Its partial merge of 24 tests leaves eight units below 90% of lines or branches: the ring stop and message router (77.8% of branches), the writeback buffer and cache agent (80.8% of branches), the snoop handler (80.5% and 82.2%), the flush walker (80.5% and 75.0%), the home agent (79.7% and 78.5%), the I/O port (87.5% and 85.8%), the registers (80.3% and 52.4%) and the power manager (33.1% and 28.6%), because most of their tests had not run. 68 of its 112 cover bins were never hit, and `make coverage-report` names each of them.
- The four-node coverage build has not completed, so no four-node test has coverage figures and the ring-only cover bins (the two-node corner cases, ring credits, the S grant of Data at the cache agent) have no result. On the release RTL it now counts lines, branches and cover bins without toggles, and runs Verilator apart from the compile. Verilator finished in 1,142 s and allocated 2,522 MB, and its 562 C++ files (330 MB) are compiled in two groups of run code and two of start-up code on two jobs. That compile ran for 28 minutes with compiler processes of up to 2.0 GB and was stopped to free memory for the closing CI run of this release, while the machine was out of memory, before any group had finished. In earlier attempts with toggle coverage Verilator was ended by the kernel at 4 GB when the machine ran out of memory, and without it the compile was stopped after 14 minutes to free memory.
- Seven of the 46 standalone top tests had not finished in their coverage build when the second earlier run was taken, and the register tests had not all finished, so the registers miss the branch aim there (86.2%) where the first run had 100%.
- The snoop handler's remaining misses are a directory error met while every miss tracker of the bank is busy, a SnpInv while the line's tracker backs off (four-node tests only), and a finish pass that finds the snoop answer queue full (`sp_tag_pipe_snoop.sv`, `sp_bank_snoop.sv`). The last cannot happen, because the tag pipeline keeps an answer slot for the snoop worker while it is active. The checker asserts it (`finish_room`).
- Five cover bins were never hit in the second earlier run: T8 (a failed request), the S and M grants of Data at the cache agent, all memory read IDs out, and a refused writeback buffer reservation. `cache_agent_basic` now grants every state and fails some requests, and `memport_order` and `memport_errors` keep all 64 read IDs out, so their coverage builds hit T8 and the S and M grants (327, 475 and 458 times) and all read IDs out (400 times). At the top level T8 needs a request that the home finds illegal, which a correct cache agent never sends, so only a corrupted message can reach it, and the S grant needs another die. `top_sa_dirty_victim_burst` reaches the M grant. The banks now ask for reservations from a register, and a request made while the buffer allows none is refused and asked again (`bank_wb_full` counts 6,113 refused requests in the bank testbench), so the refused reservation bin (`wb_buffer_events_cg.reservation_refused`) can now be hit. `top_sa_dirty_victim_burst` counts 726 cycles with a refused request on the final RTL (test build, not a coverage build), and no coverage run had been made on that RTL when these figures were taken. These runs are not merged into the coverage figures above.

Weaknesses found and not yet fixed:
- The home agent with its snoop filter fails timing at full size (`make synth SP_TOP=sp_home_agent SP_TOP_PARAMS="RING_EN 1"`, 56 minutes at a peak of 3.7 GB). Its worst path between flops has −472.0 ps: a writeback arriving on `rsp_in` is matched by address against all 64 trackers, and the merge decision writes the matching tracker's line in the same cycle. The decide stage has −449.3 ps into the overflow age matrix and −188.7 ps into `s4_row`, because it sends its eviction candidate's address to the trackers' match and uses the answer in the same cycle. The outputs `gate_enable` (−1,001.3 ps, unused in `sp_node`) and `req_in.ready` (−212.2 ps) fail too. Taking `rsp_in` into a register before the match, and matching the eviction candidates a stage earlier, are the planned fixes. No fix has been made yet, so every path of the home agent is at its first measurement.
- The bank's worst path on the final tree, from a miss tracker entry into `hit_fills`, has +226.0 ps (`make synth SP_TOP=sp_bank SP_TOP_PARAMS="BANK 0 RING_EN 1"`), only 4 ps above the 222 ps (10% of the period) that placement is expected to need. The bank's reservation request and release now leave from flops. The path from the writeback buffer's `reserve_allow` into the trackers has not been timed across the two units. The joins of bank 0 with its neighbours are given in the table of paths across unit boundaries. The power manager joins the bank when synthesized with `SP_TOP_PARAMS="BANKS 1"`, because a join takes whole ports and the bank drives one bit of `flush_busy`.
- The writeback buffer sends at most one line every other cycle, because its lines are in a RAM with one read port.
- The cache agent's answer queues hold two messages with their lines for each bank, 11,900 flops at full size where the one answer register had 750. The memory port now tracks 64 writes, with a wait mask against the 64 read IDs and one against the other writes for each, and keeps 8 lines, 19,726 flops where it had 9,316, and the cache agent has 15,850 where it had 4,650 (see the synthesis table). Each write to a line already waits for the write to that line before it, so the write-to-write masks, and the read-to-write masks of the read queue, could become the index of the youngest earlier write to the line.
- An I/O partial write to a line that memory holds poisoned, with no copy in any cache, is a masked memory write with `WUSER` clear, and the testbench's memory model then marks every beat that the write touches clean, although the bytes that it did not write are still bad. The memory port section does not say how memory combines poison with `WSTRB`. The reference model keeps such a beat poisoned, so a test of this case would fail, and none is written.
- The core ports report one illegal opcode a cycle, and a corrected error counted behind an uncorrected one of the same unit in the same cycle has no address and fills no log.
- The fix for held Data answers costs a miss with a dirty victim one cycle before its request leaves, and the bank's registered reservation request costs it one more. Each half has a directed test in the bank testbench (`bank_wb_full` for the writeback buffer reservation, `bank_worker_slot` for the answer queue slot kept for the snoop worker) and one at the top level that reaches the case through the node's ports (`top_snp_wb_full`, `top_snp_worker_slot`).
- The specification bounds the wait of a reserved request in transactions on its line (at most eight others), as the home agent's bound checker does, and gives no bound in cycles. `top_retry_starvation` therefore checks the transaction count and only prints the cycles from reservation to grant (at most 371 in its run, 209 on average over 63 reservations).
- Under saturated miss traffic a way shutdown is slow (66,000 cycles for one group over 24 busy sets in `bank_flush`), because every sweep visits all sets and the walker takes free trackers one at a time. The walk also waits for the victim register to empty.
- Clean-victim addresses queued in the cache agent are dropped at cache off, which the filter allows because it only has to hold a superset. `top_way_shutdown_victim` shows that the walker waited for the held victim in its first trial only.
- Writes of different I/O IDs racing on one line are covered in the standalone build (`top_sa_io_id_race`). Its ring form `top_io_id_race` is in `make test` too. I/O agent row I5 is reached only in the port's own testbench.
- Standalone I/O reads stream at 25.5 bytes per cycle against 31.9 in the ring build. At layout size the standalone port held off a valid read address in 60.0% of cycles with 18.2 bursts open, and 29.5 cycles passed from an I/O read address to the memory read of its line (`make perf_sa_io_bandwidth_layout`). The ring build held it off in 50.0% of cycles with 15.5 bursts open, and 15.0 cycles passed from a read address to the memory read of its line (`make perf_io_bandwidth_layout`). Every RdOnce in the standalone build snoops the local cache agent before memory is read, as specified, which accounts for the longer tracker hold.
- The protocol model has not finished at the required size of four cache nodes and two lines. `make model-full` (base protocol with one I/O agent, four threads, symmetry over nodes and lines) ran out of its 6 GiB after 4,580 s with 20,160,000 states reached, at least 3,478,293 of them still queued, and found no error in them. Liveness was not checked, because rumur checks it only after the search. rumur has no hash compaction or bit-state mode, so every state is stored whole (about 300 bytes each) and it reports no probability of a missed state. With the I/O agent at one line the state count grows from 139,404 at two cache nodes to 2,690,184 at three (`make model-scale`), so no single feature left out would bring the full size within 6 GiB. The I/O agent is the only feature of the base protocol with a switch, and `make model-full-no-io` ran out of 4 GB at 13,590,000 states reached, close to the 13,630,000 at which `make model-full` ran out of 4 GB, so it was not run again at 6 GiB. The runs of `make model`, and what each leaves out, are listed in `doc/interface/protocol.rst`. In the last `make model` (`-j3`, at a load average near 25) `model_ring_errors`, `pipeline_one_line` and `pipeline_two_lines` were stopped by the 600 s limit (`MODEL_TIMEOUT`) during their liveness pass, and the other twelve runs passed. Run again with `MODEL_TIMEOUT=1800`, the three passed with their listed state counts in 576, 536 and 588 s.
- The formal proofs hold only at their sizes: two and three ring stops in a line with one-cycle links, one ring output, and one bank's eight trackers over 16 lines (see `doc/formal.rst`). The class-ordering proofs assume the credit properties that `make formal_ring_credit` and `make formal_ring_credit_three` prove. Longer lines and the wrap of the ring rest on simulation. The injection bound of 33 cycles holds only under the fairness assumption that the downstream stop returns a credit of each class within 4 cycles, which a router that holds its eject port breaks. The tracker proofs take snoops from free inputs, a superset of what the bank's snoop unit sends, so their cover task may reach a snoop case that the unit would not produce.
- The top-level testbenches compile at `-O0`, so they simulate slowly. Inlined into their callers, the 5,800 lines of test tasks came to about 155,000 lines in one test-program function, counted over the call sites, so the tests are now static tasks of classes. On 8 cores with other builds beside them (load 11 to 13), Verilator's checks before code generation (`--lint-only`) of the standalone testbench took 39 s of processor time. With the inlined tasks the same run had used 10 minutes of processor time when it was stopped unfinished. `make top_sa_build` then took 301 s on two jobs: 8 s of elaboration, 35 s of C++ generation and 252 s of compile, with Verilator at 484 MB and no compiler process above 1.1 GB. `make top_ring_build` with four jobs took 431 s at a load of 4 to 7: 15 s of elaboration, 146 s of C++ generation and 254 s of compile, with Verilator at 2.3 GB and compiler processes of up to 2.5 GB. In the four-node build Verilator keeps `sp_node` as one class that the four nodes share (286 of the 419 C++ files), with every module below it inlined into it. With `--stats`, Verilator's memory on the standalone build grew by about 12 MB/s past 11 GB and the build did not finish, so both builds were timed without it.
- The ASAP7 SRAM macros have no sleep pins, so sleep and shutdown only block access to the RAM wrappers.
- CI misses its aim of ten minutes, and on two cores it took 5,758 s (96 minutes), above the 90 minutes aimed at, in its one finished two-core run (`taskset -c 0,1 bash .ci/run`, the tree before this release's bank, cache agent and memory port changes, 202 passed and 0 failed). The other six cores ran two syntheses, a layout, and test, coverage and proof builds at a load average of 19 to 35 meanwhile, and the machine was often short of memory, so its lint step took 1,411 s against 543 s in an earlier two-core run, and the standalone top build 2,802 s. A two-core time on a machine without other work has not been measured. The six-core runs used 7,269 s and 9,052 s of processor time, so two cores need at least about 61 minutes for the same work. A two-core run of the final tree was started and stopped after its four-node build failed, because the kernel's out-of-memory killer ended its largest compiler process (6.5 GB) while other builds filled the machine, and the closing run of this release ran on all eight cores instead. After three two-core attempts, of which one finished, this aim is listed as a miss with its figure of 96 minutes. `make test` limits each test's processor time, because two tests failed at a wall-clock limit in a loaded two-core run although each needs about 12 s of processor time alone.


