#!/usr/bin/env bash
# Layout results and verdict
#
# Usage: pnr_report.sh <layout-folder>...
set -euo pipefail

fail() {
  echo "pnr_report: $*" >&2
  exit 1
}

# Check the folders before reading any of them
[ $# -gt 0 ] || fail "name at least one layout folder"
command -v python3 >/dev/null || fail "python3 is not on PATH"

# Keep the table until every folder has been read
table="| Unit | Make target | Standard cells | Macros | Area (µm²) | Utilization | Worst setup slack, WC (ps) | Total negative setup slack, WC (ps) | Worst hold slack, WC (ps) | Worst setup slack, BC (ps) | Worst hold slack, BC (ps) | DRC violations after routing | Power, WC (mW) |
|---|---|---|---|---|---|---|---|---|---|---|---|---|"
failed=()

# Record a layout that has no result, and go on to the next folder
unfinished() {
  echo "pnr_report: $1: $2" >&2
  failed+=("$1")
  table+=$'\n'"| \`$(basename "$1" _layout)\` | did not finish: $2 |||||||||||"
}

for folder in "$@"; do
  echo "pnr_report: reading $folder" >&2

  # Find the flow's own folders
  target_file=$folder/make_target
  if [ ! -f "$target_file" ]; then
    unfinished "$folder" "make_target is missing, so make pnr never started there"
    continue
  fi
  if [ ! -d "$folder/logs/asap7" ]; then
    unfinished "$folder" "logs/asap7 is missing, so the flow never ran there"
    continue
  fi
  logs=$(find "$folder/logs/asap7" -mindepth 2 -maxdepth 2 -type d -name base)
  [ "$(echo "$logs" | grep -c .)" -eq 1 ] || fail "$folder has no single log folder"
  reports=${logs/\/logs\//\/reports\/}

  # Check that routing and the final report finished
  route_log=$logs/5_2_route.log
  missing=""
  for file in "$route_log" "$logs/5_2_route.json" "$logs/6_report.json" "$reports/6_corners.rpt"; do
    if [ ! -s "$file" ]; then
      missing=$file
      break
    fi
  done
  if [ -n "$missing" ]; then
    last=$(ls -t "$logs" | grep -E '^[0-9]_.*\.log$' | head -n 1)
    unfinished "$folder" "${missing#"$folder"/} is missing or empty, last log ${last:-none}"
    continue
  fi
  if grep -q -i 'unrouted nets' "$route_log"; then
    unfinished "$folder" "$route_log reports unrouted nets"
    continue
  fi

  # Read every figure and print the row
  # The reader exits with 2 when it has the whole row but the layout fails its verdict, so the
  # row is still shown.
  status=0
  row=$(python3 - "$folder" "$logs" "$reports" <<'EOF'
import json, math, os, re, sys

folder, logs, reports = sys.argv[1:4]

def fail(message):
    sys.exit(f"pnr_report: {message}")

def metric(file_name, key):
    path = os.path.join(logs, file_name)
    with open(path) as metrics_file:
        metrics = json.load(metrics_file)
    if key not in metrics:
        fail(f"{path} has no {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
        fail(f"{path} gives {key} as {value!r}, not a number")
    return value

def one_line(pattern, what):
    path = os.path.join(reports, "6_corners.rpt")
    with open(path) as report:
        found = [m for m in (re.match(pattern, line.strip()) for line in report) if m]
    if len(found) != 1:
        fail(f"{path} has {len(found)} lines for {what}, not one")
    return found[0]

def negative(value):
    # A slack between -0.05 and 0 ps is written as -0.0 and still fails
    return math.copysign(1.0, value) < 0

def signed(value):
    text = f"{abs(value):,.1f}"
    if text == "0.0" and not negative(value):
        return "0"
    return ("\u2212" if negative(value) else "+") + text

# Name the unit after the flow's design folder
design = os.path.basename(os.path.dirname(logs))
unit = re.sub(r"_(ring|standalone)_layout$", "", design)
with open(os.path.join(folder, "make_target")) as target_file:
    target = target_file.readline().strip()
if not target.startswith("make pnr"):
    fail(f"{folder}/make_target holds no make pnr command")

# Read cells, area and routing from the flow metrics
cells = metric("6_report.json", "finish__design__instance__count__stdcell")
macros = metric("6_report.json", "finish__design__instance__count__macros")
area = metric("6_report.json", "finish__design__instance__area")
utilization = metric("6_report.json", "finish__design__instance__utilization")
drc = metric("5_2_route.json", "detailedroute__route__drc_errors")
if cells <= 0 or area <= 0 or not 0 < utilization <= 1 or drc < 0:
    fail(f"{logs} gives cells {cells}, area {area}, utilization {utilization}, DRC {drc}")

# Read setup and hold at both corners and power at WC from the final corner report
number = r"(-?[0-9]+\.[0-9]+)"
worst = {}
total = {}
for corner in ("WC", "BC"):
    for check in ("setup", "hold"):
        found = one_line(rf"corner {corner} {check} worst {number} total {number}$",
                         f"{check} at {corner}")
        worst[corner, check] = float(found[1])
        total[corner, check] = float(found[2])
power = one_line(r"Total(?:\s+([-+0-9.eE]+)){3}\s+([-+0-9.eE]+)\s+100\.0%$", "total power")
try:
    power_watts = float(power[2])
except ValueError:
    fail(f"total power {power[2]!r} is not a number")
if power_watts <= 0:
    fail(f"total power {power_watts} W is not positive")

print(f"| `{unit}` | `{target}` | {cells:,.0f} | {macros:.0f} | {area:,.0f} | {utilization * 100:.0f}% "
      f"| {signed(worst['WC', 'setup'])} | {signed(total['WC', 'setup'])} "
      f"| {signed(worst['WC', 'hold'])} | {signed(worst['BC', 'setup'])} "
      f"| {signed(worst['BC', 'hold'])} | {drc:,.0f} | {power_watts * 1000:.1f} |")

# Check the verdict once the row is out
misses = []
if drc > 0:
    misses.append(f"{drc:,.0f} DRC violations after routing")
for (corner, check), value in worst.items():
    if negative(value):
        misses.append(f"worst {check} slack at {corner} is {signed(value)} ps")
for miss in misses:
    print(f"pnr_report: {unit}: {miss}", file=sys.stderr)
sys.exit(2 if misses else 0)
EOF
  ) || status=$?
  case $status in
    0) ;;
    2) failed+=("$folder") ;;
    *) fail "$folder was not read" ;;
  esac
  table+=$'\n'$row
done

echo "$table"
echo "pnr_report: $# layouts read" >&2

# Fail when any layout misses its verdict
if [ ${#failed[@]} -gt 0 ]; then
  fail "FAIL ${failed[*]}, with the figures named above"
fi
echo "pnr_report: every layout routed with no DRC violation and no negative slack" >&2
