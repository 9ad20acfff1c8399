# Sapelo-SC node controller

`sp_node` is the node system controller of one compute die in a four-die
coherent server processor. It holds an inclusive 4 MiB shared cache in eight
banks for the die's eight cores, a home agent with a node-level snoop filter
for the memory behind the die, a bidirectional ring stop to the three peer
dies, an I/O coherence port and a power manager. Tags, directory, filter and
data are protected by SECDED. The RTL is hand-written SystemVerilog, and one
source gives the ring build and the standalone build for a single-die part.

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

## Features

- 4 MiB inclusive cache of 64-byte lines, 16 ways in eight banks, with a
  core-valid directory per way for the cores' MESI caches, pseudo-LRU
  replacement, eight miss trackers per bank and a shared 16-line writeback
  buffer.
- Eight core ports with request, write data, response, snoop and fill
  channels of 256 bits, credits per channel and ordering per core and line.
- A home agent with 64 trackers and 8 writeback slots, which serializes each
  line, retries a busy line and reserves a tracker for a requester after the
  retry limit (register, default 4).
- A snoop filter of 64K entries holding node presence and owner, kept exact
  by clean-victim addresses carried in request headers, so a miss to a line
  that no other die holds costs one request and one data response.
- A ring stop with two directions and three message classes of 256-bit flits,
  credits per hop, pass-through priority and idle gating that wakes ahead of
  arriving flits and credits.
- An AXI4 memory master with 512-bit data and 64 outstanding reads, and an
  AXI4 I/O slave with full-line writes without a read, partial-line merges
  and posted-write ordering per ID.
- Clock gates on every bank and tracker entry, way shutdown in groups of four
  after a flush, a cache-off state in which the home agent and ring stop keep
  serving the die's memory, and a request, accept and deny handshake with the
  SoC power controller.
- Poison carried to cores, ring, I/O and memory, error counters and logs with
  an interrupt, all over APB, with the C header `include/sp_node_regs.h`.
- One clock at 450 MHz (2222 ps) and one synchronous reset.

## Builds

| Build | File list | `RING_EN` | Contents |
|---|---|---|---|
| Ring | `rtl/sp_node_ring.f` | 1 | The whole node, for the four-die complex |
| Standalone | `rtl/sp_node_standalone.f` | 0 | No ring stop and no snoop filter, ring outputs tied low, and the home agent covers all memory |

| `SIZE` | Cache | Miss trackers | Home trackers | Used by |
|---|---|---|---|---|
| `SIZE_FULL` | 8 banks of 512 KiB | 64 | 64 | the product, `make elab-full`, `make synth` and the full-size figures |
| `SIZE_LAYOUT` | 2 banks of 256 KiB | 16 | 16 | `make elab`, `make pnr`, the top-level tests and the `_layout` figures |

`SIZE` is a parameter of `sp_node`, and the one flow config, `syn/config.mk`,
takes either size. Every parameter of the two sizes is given in the Sapelo
node controller interface, Builds and parameters.

## Documents

The ports, protocol, registers and every unit's behaviour at its ports are
specified in `doc/interface.rst`, which includes the unit sections in
`doc/interface/`. The design review of the architecture is the table in
`doc/design_review.rst`, with the test or run that covers each finding. The
top-level testbench, the coverage flow and the mutant and coverage results
are in `doc/test_plan.rst`, the proofs in `doc/formal.rst`, and the
synthesis, timing, layout and clock gating figures in
`doc/implementation.rst`.

## Units

| Unit | Sources | Unit tests |
|---|---|---|
| Ring stop and message router | `rtl/ring` | `ring_*`, `router_*`, `formal_ring_sim`, `formal_ring_sim_wire`, `formal_output_sim` |
| Core port interface and response crossbar | `rtl/cache/sp_core_*`, `sp_rsp_*` | `coreport_*` |
| Data array controller | `rtl/cache/sp_data_array.sv` | `data_array_ecc` |
| Writeback buffer and cache agent | `rtl/cache/sp_wb_*`, `sp_cache_agent.sv`, `sp_victim_queue.sv` | `wb_buffer_basic`, `cache_agent_basic` |
| Coherence engine | `rtl/cache/sp_coherence_engine.sv`, `sp_engine_*`, `sp_bank_engine_port.sv` | `engine_*` |
| Remote snoop handler and snoop responder | `rtl/cache/sp_snoop_*`, `sp_bank_snoop.sv`, `sp_tag_pipe_snoop.sv` | `bank_snoops`, `bank_snoop_resend`, `bank_snoop_release`, `bank_wb_take`, `bank_worker_slot`, `snoop_responder_unit` |
| Flush walker | `rtl/cache/sp_bank_flush.sv`, `sp_tag_pipe_flush.sv` | `bank_flush*` |
| Tag pipeline, directory, miss trackers, bank clock gate | `rtl/cache/sp_bank*`, `sp_tag_pipe*`, `sp_miss_tracker*` | the other `bank_*` tests, `formal_tracker_sim` |
| Home agent, snoop filter and memory port | `rtl/home` | `home_*`, `memport_*` |
| I/O coherence port | `rtl/io` | `io_random`, `io_reset` |
| Registers | `rtl/regs` | `regs_unit`, `regs_unit_layout` |
| Power manager | `rtl/power` | `power_unit`, `power_unit_layout` |

Every unit is built and runs in the four-node and standalone top-level tests
(`top_*` and `top_sa_*`), which the test plan lists.

## Running

You need GNU make, Verilator 5.052, Yosys with `read_slang`, slang and
Verible. `make equiv` and `make formal` also need eqy and SymbiYosys,
`make model` needs rumur (Debian package `rumur`), and `make synth`,
`make synth-join` and `make pnr` need OpenROAD-flow-scripts in `FLOW_HOME`
and OpenSTA. The machines that measured the figures below have 24 GB of
memory.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds at both sizes, with the waivers and their reasons in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys reads the synthesis view of both builds at layout size and fails on a latch outside the clock-gate wrapper, a combinational loop, or an undriven or multiply driven net |
| `make elab-full` | The same at full size |
| `make test` | Every unit and top-level test on fixed seeds, assertions on, from random initial state, closing with `N passed, N failed` |
| `make <test>` | One test by name (`make help` lists them) |
| `make perf` | The figures of the results table, closing with `N passed, N failed` |
| `make coverage` | Every test again in coverage builds under `build/coverage`, then `make coverage-report` for the figures per unit |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` against their tests, with the eqy proofs of the equivalent rows |
| `make equiv` | The eqy proofs alone (`make equiv-M006` for one) |
| `make formal` | The SymbiYosys proofs of `doc/formal.rst` |
| `make model` | The Murphi models with rumur |
| `make model-full`, `make model-full-no-io` | The protocol model at four cache nodes and two lines, with and without the I/O agent |
| `make model-scale` | The protocol model at one line and two or three cache nodes |
| `make synth` | Synthesis and timing on ASAP7 of the node at full size, or of one unit with `SP_TOP=<module> SP_TOP_PARAMS="..."`, and at layout size with `SYNTH_SIZE=layout` |
| `make synth-join JOIN=<name>` | Timing across the ports of units synthesized alone, joined as listed in `syn/joins/<name>.txt` |
| `make pnr SP_TOP=<unit>` | Place and route of one unit at layout size |

| Variable | Default | Effect |
|---|---|---|
| `JOBS` | half the cores, one below four | Parallel unit builds and tests |
| `TOP_JOBS` | up to 4 | Compile jobs of each top-level testbench |
| `TEST_TIMEOUT` | 900 | Seconds a test may run. Under `make test` the limit is on processor time, with a wall-clock limit of ten times that |
| `PERF_COMPLEX` | 1 | 0 leaves the four-node full-size build `perf_complex` out of `make perf` |
| `BUILD_QUEUE` | empty | A command that every top-level build runs under, for example one that waits for free memory |
| `MUTANT_JOBS` | 2 | Mutants run at once |
| `MODEL_TIMEOUT` | 600 | Seconds per model run, where the run has no limit of its own |
| `ORFS_CORES` | all cores | Cores given to the flow |

CI (`.ci/run`) installs its Debian packages, checks the tools and runs the
test command, `make -k -j 3 lint elab test`, so that the three steps run side
by side. It prints the time of each step and closes with one
`N passed, N failed` line. A test listed in `dv/known_issues.txt` still runs
and is reported, but it does not fail `make test`. The last run of
`bash .ci/run` on this tree took 2,001 s on 8 cores, and 203 tests passed.
Every failure in it is a known issue below.

These targets are outside CI, because on a two-core machine they would take
CI far past its time limit. Run `make mutants` after every RTL change, and
`make elab-full` after every change to the full-size parameters.

| Target | Last whole result on this tree |
|---|---|
| `make mutants` | not run whole on this tree. 45 of the 51 rows were run by selection, and 40 were killed and 5 proved equivalent. The six home agent rows were not run (test plan, Mutants) |
| `make equiv` | not run whole, and each of its five proofs passed alone and beside its row's test |
| `make elab-full` | no whole result on this tree |
| `make formal` | all eleven tasks passed |
| `make coverage` | no whole result on this tree |
| `make model` | 12 of 15 runs passed, and the other three reached their time limit (see the known issues) |
| `make perf` | with `PERF_COMPLEX=0`, 11 targets passed and every other failed as a known issue |
| `make synth` | no whole result on this tree for the node (units: Implementation, Synthesis) |
| `make pnr` | no layout has finished on this tree |

## Results

Figures are counted in clock cycles by the testbench, at full size unless
the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded local hit, request acceptance to first fill beat, ring build | at most 14 cycles | 10 cycles, met | `make perf_hit_latency` |
| Unloaded local hit, standalone build | at most 14 cycles | 10 cycles, met | `make perf_sa_hit_latency` |
| Eight cores streaming random read hits over the banks, 20,000 cycles | at least 80% of 256 bytes per cycle | 99% (255 bytes per cycle), met | `make perf_stream` |
| Eight cores streaming stores | reported | 382 bytes per cycle of fill and write data | `make perf_stream` |
| Tag pipeline slots per line, read and store streams | reported | 1.43 per line read, 2.02 per line stored | `make perf_stream` |
| I/O whole-line streams, ring build | reported | 31.9 bytes per cycle written, 31.9 read | `make perf_io_bandwidth` |
| I/O whole-line streams, standalone build | reported | 31.9 bytes per cycle written, 25.5 read | `make perf_sa_io_bandwidth` |
| I/O read stream at layout size, ring build | reported | 31.9 bytes per cycle | `make perf_io_bandwidth_layout` |
| I/O read stream at layout size, standalone build | reported | 25.5 bytes per cycle | `make perf_sa_io_bandwidth_layout` |
| Bank, tracker, home agent and coherence engine flops behind a closed gate within 32 idle cycles | at least 90% | 99.3%, met | `make perf_gating` |
| Cycles that waking a closed bank gate adds to the next hit | at most 2 | 0, met | `make perf_gating` |
| Cycles that waking an idle node adds to a hit | at most 2 | 0, met | `make perf_gating` |
| Cycles that waking an idle home adds to a miss | at most 2 | 0, met | `make perf_gating` |
| Ring messages per remote miss, four nodes, 10% shared lines | at most 2.5 | not measured (see the known issues) | `make perf_ring_messages` |
| The same at layout size, 0% stores | at most 2.5 | 2.25, met, links 28% busy on average and 34% in the busiest direction | `make perf_ring_messages_stores0_layout` |
| The same at 10% stores (12.1% counted) | at most 2.5 | 2.45, met, links 32% and 40% busy | `make perf_ring_messages_stores10_layout` |
| The same at 25% stores (24.4% counted) | at most 2.5 | 2.61, missed, links 36% and 44% busy | `make perf_ring_messages_stores25_layout` |
| The same at 49% stores (49.6% counted) | at most 2.5 | 2.87, missed, links 42% and 50% busy | `make perf_ring_messages_stores49_layout` |
| Fill bytes per cycle per node at a 150-cycle average miss, four nodes | 27, the trackers' sizing | not measured (see the known issues) | `make perf_miss_bandwidth`, `make perf_miss_bandwidth_dirty` |
| The same at layout size, 16 miss trackers a node, clean victims | reported | 6.4 bytes per cycle | `make perf_miss_bandwidth_layout` |
| The same, dirty victims | reported | 6.3 bytes per cycle | `make perf_miss_bandwidth_dirty_layout` |
| Fill bytes per cycle at a 150-cycle average miss, one standalone node, clean victims | 27, the trackers' sizing | 25.3 at a 152.3-cycle miss, missed | `make perf_sa_miss_bandwidth` |
| The same, dirty victims | 27, the trackers' sizing | 24.9 at a 151.3-cycle miss, missed | `make perf_sa_miss_bandwidth_dirty` |
| The same at layout size, 16 miss trackers, clean victims | reported | 6.4 bytes per cycle | `make perf_sa_miss_bandwidth_layout` |
| The same, dirty victims | reported | 6.3 bytes per cycle | `make perf_sa_miss_bandwidth_dirty_layout` |
| Link utilization, response-heavy traffic, 12-cycle links | reported | 80% to 82% of cycles per link direction | `make ring_util` |

The ring-message figure at layout size stands for the full size, because the
test scales its footprint with the cache (1.5 times the lines that its sets
hold, at both sizes) and the messages per miss are set by the protocol and
the workload's shared and store fractions. Each dirty victim adds its
writeback, so the total passes 2.5 from about 15% stores on. Every standalone
RdOnce snoops the local cache agent before memory is read, which is why the
standalone I/O read stream is slower. How long a miss tracker is held, step
by step, is given in Implementation, Miss tracker hold.

## Known issues

Not built, run or met:
- `perf_complex`, four full-size nodes, has not been built, because its compile at `-O0` needs over 20 processor-hours, so `perf_ring_messages`, `perf_miss_bandwidth` and `perf_miss_bandwidth_dirty` have not run and the layout-size forms stand in.
- The standalone node fills 25.3 and 24.9 bytes per cycle against the 27 of the trackers' sizing, because a tracker is held at least 6 cycles past its miss, so 64 trackers carry at most 26.3 bytes per cycle at a 150-cycle miss. Design review row R12 stays open for this reason.
- The four-node random workload costs 2.61 and 2.87 ring messages per remote miss at 25% and 49% stores, because the writebacks of dirty victims add 0.34 and 0.60.
- The `_layout` miss-bandwidth figures (6.3 to 6.4 bytes per cycle) cannot reach 27, because a node at layout size has 16 miss trackers and all of them are busy.
- The home agent with its snoop filter fails setup timing at full size, because a writeback on `rsp_in` is matched against all 64 trackers and merged into the matching tracker in the same cycle (Implementation, Synthesis).
- `make synth` of the whole node has no timing result on this tree, so the units are timed alone and across their joined ports.
- `make pnr` lays out units at layout size, not the node, because the node is far past 40,000 cells and does not fit in the machine's memory, and none of the three unit layouts has finished on this tree.
- `make mutants` and `make coverage` have no whole result on this tree, so the 90% line and branch aim is not shown and 4 of the 51 mutant rows (M021 to M024) have no result.
- `make model-full` has not finished at four cache nodes and two lines, because it ran out of its 6 GiB after 20,160,000 states with no error found and no liveness check.
- In the last whole `make model`, `ring_errors`, `pipeline_one_line` and `pipeline_two_lines` reached the time limit in their liveness pass, and each passes alone with a limit of 1,800 s.
- CI misses its ten-minute aim (2,001 s on 8 cores), and coverage, formal and mutants are not in CI, because they would take it far past its time limit.
- A directory write rewrites its whole way group word from the corrected read, so a double-bit error in another way of the group gets valid check bits and is no longer seen. No test covers it.
- The home checker's filter eviction strobe, which the tests' figure of filter evictions per remote miss counts, rises twice per eviction, so that figure is doubled.
- The ASAP7 SRAM macros have no sleep pins, so sleep and shutdown only block access to the RAM wrappers.

Failing tests, each listed in `dv/known_issues.txt` with its reason:
- The ring-message, miss-bandwidth and `_layout` tests named in the issues above.
