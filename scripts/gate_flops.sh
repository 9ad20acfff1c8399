#!/usr/bin/env bash
# Count the flops behind each clock gate of a bank and of the home tracker file
#
# Usage: gate_flops.sh
# Elaborates the ring build at full size in Yosys, flattens bank 0 and the home agent with their
# clock gates kept, maps memories to flops and prints the flops per clock source. The perf_gating
# test and the Power sections of the specification carry these numbers.
set -euo pipefail

for tool in yosys python3; do
  command -v "$tool" > /dev/null || { echo "FAIL gate_flops: $tool not found" >&2; exit 1; }
done

out=build/gate_flops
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
echo "gate_flops: elaborating the ring build at full size"
{
  printf '%s\n' "${views[@]}"
  echo "read_slang $defines --keep-hierarchy --ignore-assertions -f rtl/sp_node_ring.f --top sp_node -G RING_EN=1 -G SIZE=sp_pkg::SIZE_FULL"
  echo "hierarchy -check -top sp_node"
  echo "proc"
  echo "opt_clean"
  echo "write_rtlil $out/node.il"
  for unit in 'sp_bank$sp_node.g_bank[0].u_bank' 'sp_home_agent$sp_node.u_home'; do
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
python3 - "$out/sp_bank.json" "$out/sp_home_agent.json" << 'EOF'
import collections, json, re, sys

flops = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre")
for path in sys.argv[1:]:
    for name, module in json.load(open(path))["modules"].items():
        if not name.startswith(("sp_bank$", "sp_home_agent$")):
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
            print("  %-45s %7d flops%s" % (source, bits, each))
EOF
