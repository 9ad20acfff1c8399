#!/usr/bin/env bash
# Count the flops behind each clock gate of a bank, the home agent and the coherence engine
#
# Usage: gate_flops.sh [--update]
# Elaborates the ring build at full size in Yosys, flattens bank 0, the home agent and the
# coherence engine with their clock gates kept, maps memories to flops and prints the flops per
# clock source. It writes the counts as localparams to build/gate_flops/sp_top_gate_flops.svh
# and fails when they differ from the copy in dv/top that the perf_gating test compiles, so a
# stale count cannot reach the figure. With --update it replaces that copy instead.
set -euo pipefail

update=0
[ "${1:-}" = "--update" ] && update=1

for tool in yosys python3; do
  command -v "$tool" > /dev/null || { echo "FAIL gate_flops: $tool not found" >&2; exit 1; }
done

out=build/gate_flops
carried=dv/top/sp_top_gate_flops.svh
mkdir -p "$out"
defines="-D SYNTHESIS -D SP_ASAP7_MACROS -D SP_ASAP7_CELLS"

# Read the macros and cells as black boxes from the platform, as make elab does
views=()
platform=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
if [ -n "${FLOW_HOME:-}" ] && [ -d "$platform" ]; then
  for lib in "$platform"/fakeram*.lib "$platform"/fakeregfile*.lib \
    "$platform"/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; do
    views+=("read_liberty -lib $lib")
  done
else
  echo "FAIL gate_flops: FLOW_HOME has no ASAP7 platform" >&2
  exit 1
fi

# Elaborate once, then flatten each unit on its own
units=('sp_bank$sp_node.g_bank[0].u_bank' 'sp_home_agent$sp_node.u_home'
  'sp_coherence_engine$sp_node.u_coherence_engine')
echo "gate_flops: elaborating the ring build at full size"
{
  printf '%s\n' "${views[@]}"
  echo "read_slang $defines --keep-hierarchy --ignore-assertions -f rtl/sp_node_ring.f --top sp_node -G RING_EN=1 -G SIZE=sp_pkg::SIZE_FULL"
  echo "hierarchy -check -top sp_node"
  echo "proc"
  echo "opt_clean"
  echo "write_rtlil $out/node.il"
  for unit in "${units[@]}"; do
    echo "design -reset"
    echo "read_rtlil $out/node.il"
    echo "hierarchy -top $unit"
    echo "setattr -mod -set keep_hierarchy 1 sp_clock_gate*"
    echo "flatten"
    echo "memory -nomap"
    echo "memory_map"
    echo "opt_clean"
    echo "write_json $out/${unit%%\$*}.json"
  done
} > "$out/gate_flops.ys"
yosys -q -l "$out/gate_flops.log" "$out/gate_flops.ys" > /dev/null

# Group flop bits by the clock gate or free clock that drives them
echo "gate_flops: counting flops per clock source"
python3 - "$out/sp_top_gate_flops.svh" "$out/sp_bank.json" "$out/sp_home_agent.json" \
  "$out/sp_coherence_engine.json" << 'EOF'
import collections, json, re, sys

flops = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre")

# Clock source of each unit, the testbench constant that carries it, and whether it is per gate
domains = {
    "sp_bank": {
        "free clock": ("BANK_FREE_FLOPS", False),
        "u_gate.u_gate": ("BANK_GATED_FLOPS", False),
        "u_tracker.gen_entry[*].u_entry.u_gate.u_gate": ("MISS_ENTRY_FLOPS", True),
    },
    "sp_home_agent": {
        "free clock": ("HOME_FREE_FLOPS", False),
        "free clock, home tracker file": ("HOME_FILE_FREE_FLOPS", False),
        "u_gate.u_gate": ("HOME_PIPE_FLOPS", False),
        "u_trackers.gen_entry[*].u_entry.u_gate.u_gate": ("HOME_ENTRY_FLOPS", True),
    },
    "sp_coherence_engine": {
        "free clock": ("ENGINE_FREE_FLOPS", False),
        "u_data_gate": ("ENGINE_ANSWER_FLOPS", False),
        "gen_entry[*].u_entry.u_gate.u_gate": ("ENGINE_ENTRY_FLOPS", True),
        "gen_entry[*].u_entry.u_data_gate": ("ENGINE_LINE_FLOPS", True),
    },
}

params = {}
failed = False
for path in sys.argv[2:]:
    for name, module in json.load(open(path))["modules"].items():
        unit = name.split("$")[0]
        if unit not in domains:
            continue
        sources = {module["ports"]["clk"]["bits"][0]: "free clock"}
        gates = collections.Counter()
        for cell_name, cell in module["cells"].items():
            if cell["type"].startswith("sp_clock_gate"):
                group = re.sub(r"\[\d+\]", "[*]", cell_name)
                sources[cell["connections"]["gated_clk"][0]] = group
                gates[group] += 1
        counts = collections.Counter()
        for cell_name, cell in module["cells"].items():
            if cell["type"] in flops:
                source = sources.get(cell["connections"]["CLK"][0], "another clock")
                if source == "free clock" and "u_trackers." in cell_name:
                    source = "free clock, home tracker file"
                counts[source] += len(cell["connections"]["Q"])
        print(name.replace("$", " at "))
        for source, bits in sorted(counts.items()):
            each = " in %d gates of %d" % (gates[source], bits // gates[source]) if gates[source] else ""
            print("  %-50s %7d flops%s" % (source, bits, each))
            if source not in domains[unit]:
                print("FAIL gate_flops: %s has no testbench constant for %s" % (unit, source))
                failed = True
                continue
            param, per_gate = domains[unit][source]
            if per_gate and bits % gates[source] != 0:
                print("FAIL gate_flops: %s gates of %s differ in size" % (unit, source))
                failed = True
            params[param] = bits // gates[source] if per_gate else bits
            if per_gate:
                params[param.replace("_FLOPS", "_GATES")] = gates[source]

# Every constant must come from this run
for unit in domains.values():
    for param, per_gate in unit.values():
        if param not in params:
            print("FAIL gate_flops: no flops counted for %s" % param)
            failed = True
if failed:
    sys.exit(1)

with open(sys.argv[1], "w") as out:
    out.write("// Flops per clock gate domain at full size\n")
    out.write("// Generated by scripts/gate_flops.sh (make gate_flops) from the elaborated ring build.\n")
    out.write("// Do not edit, run make gate_flops GATE_FLOPS_UPDATE=1 instead.\n\n")
    for param in sorted(params):
        out.write("localparam int %s = %d;\n" % (param, params[param]))
EOF

# Compare with the counts that the testbench carries
if [ "$update" = 1 ]; then
  cp "$out/sp_top_gate_flops.svh" "$carried"
  echo "gate_flops: wrote $carried"
elif ! diff -u "$carried" "$out/sp_top_gate_flops.svh"; then
  echo "FAIL gate_flops: $carried is stale, run make gate_flops GATE_FLOPS_UPDATE=1" >&2
  exit 1
else
  echo "PASS gate_flops: $carried matches the elaborated design"
fi
