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
| Remote snoop handler and always-on snoop responder | built, bank test `bank_snoops`, top-level snoop tests |
| Home agent, snoop filter and memory port | built, home testbench, memory port tests, top |
| I/O coherence port | built, unit tests `io_random` and `io_reset`, top-level I/O tests in both builds |
| Registers (APB, settings, error counters and logs, interrupt) and C header | built, unit tests `regs_unit` and `regs_unit_layout`, top test `top_regs` |
| Power manager (way shutdown with flush, cache off, SoC hold and arbiter) | not built. The SoC handshake accepts every request to turn the cache on and denies every request to turn it off |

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
beside it, prints the time of each step and closes with one
`N passed, N failed` line for the tests and mutants together.

The mutant table holds 30 one-line faults drawn across the units, each a
deliberate test bug applied to a copy of the tree. 28 are killed by their
tests, and two (M006 and M008) are waived as equivalent, each proved so by
eqy (`make equiv`). M028 left the table when the line it mutated was removed,
and M031 was drawn in its place.

## Results

Figures are in clock cycles from the testbench, at full size. Each was
measured by the make target named beside it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded local hit, request acceptance to first fill beat, ring build | at most 14 cycles | 9 cycles (see the note below) | `make perf_hit_latency` |
| Unloaded local hit, standalone build | at most 14 cycles | 9 cycles, not rerun since the snoop handler and I/O port were added | `make perf_sa_hit_latency` |
| Eight cores streaming random read hits over the banks, 20,000 cycles | at least 80% of 256 bytes per cycle | 99% (255 bytes per cycle), see the note below | `make perf_stream` |
| Eight cores streaming stores, beside the read figure | reported | 382 bytes per cycle of fill and write data together, see the note below | `make perf_stream` |
| Tag pipeline slots per line, read and store streams (design review R10) | one per hit planned | 1.43 per line read, 2.01 per line stored, see the note below | `make perf_stream` |
| I/O streams of whole lines, four-node build | reported | not measured yet | `make perf_io_bandwidth` |
| I/O streams of whole lines, standalone build | reported | not measured yet | `make perf_sa_io_bandwidth` |
| Ring messages per remote miss, four nodes, 10% shared lines | at most 2.5 | not measured, the workload is not written yet | none yet |
| Bank and tracker flops behind a closed gate within 32 idle cycles | at least 90% | not measured at the top, the bank gate closes 10 cycles after the last transfer at the default idle count of 8 | `make bank_gate` (bank only) |
| Link utilization, response-heavy traffic, 12-cycle links | reported | 80% to 82% of cycles per link direction | `make ring_util` |
| Murphi models | no error, no deadlock | see the tables in `doc/interface/protocol.rst` and `doc/interface/home_agent.rst` | `make model` |

The figures marked with the note were measured by `make perf_hit_latency` and
`make perf_stream` on a tree without the remote snoop handler, which adds a
snoop slot to the tag pipeline arbitration. `make perf` was not run to its end on the current
tree.

## Known issues

Features not built yet:
- The power manager: way shutdown with its flush walker, cache off and back on, the software hold of the cache and the arbiter between SoC requests and power register writes. Clearing a way-group enable bit stops allocation into that group only, and its macros do not sleep. The SoC handshake accepts every request to turn the cache on and denies every request to turn it off. The always-on snoop responder's cache-off input is tied inactive.
- No top-level test yet shows a clock-gate idle count written through APB reaching the bank gates, and the gating figure is not measured at the top.
- The ring-message and miss-bandwidth figures need four-node workloads that are not written yet.

Failing tests, each also in `dv/known_issues.txt` with its reason:
- `top_snp_backoff`, `top_snp_before_fill`, `top_snp_core_wb_race`, `top_snp_wb_buffer`, `top_snp_wb_credits` and `top_snp_wb_overtake`: the stimulus of each does not yet reach the row or race it was written for (T10, a snoop ahead of its requester's Data in the directed sweep, a core WbDirty meeting a snoop, S3, and design review R5 and R4 at the top). No wrong outcome was seen in them. `top_snp_random` reaches T10 and the snoop ahead of the Data. S4 cannot be reached from the ports.

Weaknesses found and not yet fixed:
- Ring build, found by reading the RTL and not run: a Data answer held for its install can wait for a dirty victim's retire pass, which needs a free writeback buffer entry, which needs a remote home to take the oldest WB. That WB can wait on the ring behind answers for a node whose cache agent is held the same way, so two nodes can wait on each other under sustained dirty evictions to remote homes. `doc/interface/cache_bank.rst` describes the case. Reserving a writeback buffer entry when a miss with a dirty victim is allocated would break the cycle.
- The snoop that takes an unsent writeback (S3) is not shown reached by any test, and no test sends a snoop while the tags are being initialized, so the responder's answers there are checked only by its bound checker.
- Each bank handles snoops that must snoop cores one at a time. A second snoop held by one tracker is flagged by an assertion but not logged as a protocol error.
- The register block counts every unit's report in every cycle, but the bank, home agent and I/O port each report one error a cycle, so a second error in one unit in the same cycle is not logged.
- A tag double-bit error disables the way in every set of the bank, not only in the set that failed.
- Writes of different I/O IDs racing on one line are not covered at the top level, and I/O agent row I5 is reached only in the port's own testbench.
- The streaming read uses more tag slots per line than the one per hit that the plan counts on. The cause has not been counted.
- The protocol model does not finish at four cache nodes with two lines and I/O within five minutes. The runs that are checked, and what each leaves out, are listed in `doc/interface/protocol.rst`.
- The class-ordering proof is bounded at 38 cycles, pass-through and progress within a bound are not proved, the tracker proof harness sends no snoops, and `make formal` is not part of CI. Its one complete run took 546 s on a loaded machine (see `doc/formal.rst`).
- `make synth` has not completed on the integrated design, so there is no cell count, area or slack yet. `make elab` counts 224,711 elaborated cells for the ring build at full size, 79,839 at layout size and 62,567 for the standalone build at layout size, above the roughly 60,000 cells that ASAP7 layout fits in 18 GB, so `make pnr` will have to run unit by unit.
- CI misses its aim of ten minutes. On a clean clone on 8 cores, `.ci/run` took 2,669 s (lint 229 s, elab 799 s, test 2,662 s, with the mutants and equivalence proofs beside the tests) while other builds shared the machine for the first half of the run. An earlier run of the same steps, with less beside it, took 2,183 s. The four-node build and the top-level simulations, which run one after another, take most of it, and the top-level builds do not yet start first.
- The top-level four-node build compiles at `-O0` to keep its compile short, so it simulates slowly.
- The ASAP7 SRAM macros have no sleep pins, so sleep and shutdown only block access to the RAM wrappers.
