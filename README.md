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
                ^                |            |
                +-- response ----+            v
                    crossbar            writeback buffer --+
 core snoops <-- coherence engine <-- banks                |
                                                           v
                                         cache agent --> message router <--> ring stop <--> east / west links
                                                              |
 I/O AXI slave (not built)                                    v
                                                 home agent + snoop filter --> memory port --> AXI4 master
 APB, power handshake (not built)
```

The interface, protocol and every unit's behaviour at its ports are specified
in `doc/interface.rst`. The design review of the plan, with the test or run
that covers each finding, is in `doc/design_review.rst`, and the top-level
test plan is in `doc/test_plan.rst`.

## Status

| Unit | State |
|---|---|
| Ring stop and message router | built, tested at unit level and in the four-node top |
| Core port interface and response crossbar | built, unit tests |
| Tag pipeline, directory, miss trackers, bank clock gate | built, bank testbench |
| Data array controller | built, unit test |
| Writeback buffer and cache agent | built, unit tests |
| Coherence engine (core snoops, back-invalidation) | built, unit tests, wired into the top |
| Home agent, snoop filter and memory port | built, home testbench and memory port tests |
| Remote snoop handler and always-on responder | not built |
| I/O coherence port | not built, the AXI slave is held idle |
| Power manager and registers (APB, way shutdown, cache off) | not built, APB and power handshake held idle, settings at their reset defaults |

## Running

You need Verilator 5.052, Yosys with `read_slang`, slang and Verible on the
path, and GNU make. The test command, which CI runs, is:

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds at both sizes, waivers in `rtl/lint_waivers.vlt` with their reasons |
| `make elab` | Yosys reads the synthesis view of each build and fails on a latch outside the clock-gate wrapper, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every unit and top-level test on fixed seeds, assertions on, random initial state, closing with `N passed, N failed` |
| `make perf` | The figures in the results table |
| `make model` | The Murphi models with rumur (Debian package `rumur`), outside CI |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth`, `make pnr` | OpenROAD-flow-scripts on ASAP7: synthesis and timing at full size, place and route at two banks of 256 KiB from the same config (`syn/config.mk`), outside CI |

A test that fails for a known reason is listed in `dv/known_issues.txt`. It
still runs and is reported, but it does not fail `make test`.

## Results

Figures are in clock cycles from the testbench, at full size. Each was
measured by the make target named beside it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded local hit, request acceptance to first fill beat, ring build | at most 14 cycles | 9 cycles | `make perf_hit_latency` |
| Unloaded local hit, standalone build | at most 14 cycles | 9 cycles | `make perf_sa_hit_latency` |
| Eight cores streaming random read hits over the banks, 20,000 cycles | at least 80% of 256 bytes per cycle | 99% (255 bytes per cycle) | `make perf_stream` |
| Eight cores streaming stores | reported beside the read figure | not measured, the store half hangs (see known issues) | `make perf_stream` |
| Ring messages per remote miss, four nodes, 10% shared lines | at most 2.5 | not measured, needs the remote snoop handler | none yet |
| Bank and tracker flops behind a closed gate within 32 idle cycles | at least 90% | not measured at the top, the bank gate closes 10 cycles after the last transfer at the default idle count of 8 | `make bank_gate` (bank only) |
| Link utilization, response-heavy traffic, 12-cycle links | reported | 80% to 83% of cycles per link direction | `make ring_util` |
| Murphi models | no error, no deadlock | see the tables in `doc/interface/protocol.rst` and `doc/interface/home_agent.rst` | `make model` |

## Known issues

Features not built yet:
- The remote snoop handler and the always-on snoop responder. A snoop from a home to a node that holds the line stalls, so no line can yet move between nodes once a node holds it, and the ring-message figure is not measured.
- The I/O coherence port. The AXI slave holds its ready outputs low.
- The power manager and registers: APB, clock-gate idle counts and retry settings from registers (the reset defaults are used), way shutdown with its flush walker, cache off, the SoC power handshake, error logs and the interrupt. There is no register header yet. Disabled way groups stop allocation only and their macros do not sleep.
- The coverage and formal targets of CI, and `make synth` and `make pnr` have not been run on the integrated design. Proofs for the ring stop credits, class ordering and tracker address matching are not in the repository yet.

Failing tests, each also in `dv/known_issues.txt` with its reason:
- `top_remote_dirty_read`, `top_upgrade_cross`, `top_hot_lines`, `top_core_wb_snoop`, `top_clean_victim_core`: need the remote snoop handler.
- `top_io_basic`, `top_io_partial_shared`, `top_io_posted_order`, `top_sa_io_basic`: need the I/O port.
- `top_store_stream`, `top_sa_store_stream` and the store half of `perf_stream`: a RdUnique sent a few cycles after the WbDirty completion for the same line is accepted and never completed. This is a hang in the cache side that is not yet located.

Weaknesses found and not yet fixed:
- The protocol model does not finish at four cache nodes with two lines and I/O within five minutes. The runs that are checked, and what each leaves out, are listed in `doc/interface/protocol.rst`.
- The home agent and the bank keep one error report per cycle. A second error in the same cycle is not logged.
- A Data answer that waits for its install in a bank holds up later answers to that bank.
- A tag double-bit error disables the way in every set of the bank, not only in the set that failed.
- Reads leave the memory port in order, so one waiting read holds up the reads behind it.
- The top-level four-node build compiles at `-O0` to keep CI short, so it simulates slowly.
- CI (`.ci/run`) misses its aim of ten minutes. On this machine, with other builds running beside it, lint, elab and test took about 32 minutes, and the mutant table, which rebuilds one test per row, comes on top of that. The four-node Verilator build, the full-size Yosys elaboration and one rebuild per mutant take most of it.
- The ASAP7 SRAM macros have no sleep pins, so sleep and shutdown only block access to the RAM wrappers.
- The mutant table holds 24 of the 30 planned faults, drawn for the units whose own tests pass. 22 are killed by their tests and two are waived as equivalent (`dv/mutants/mutants.tsv` gives the reasons). The shares of the snoop handler, the I/O port and the power manager are drawn when those units are built.

