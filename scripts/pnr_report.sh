#!/usr/bin/env bash
# Layout results as a table row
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
table="| Unit | Make target | Standard cells | Macros | Area (µm²) | Utilization | Worst setup slack, WC (ps) | Total negative setup slack, WC (ps) | Worst hold slack, BC (ps) | DRC violations after routing | Power, WC (mW) |
|---|---|---|---|---|---|---|---|---|---|---|"

for folder in "$@"; do
  echo "pnr_report: reading $folder" >&2

  # Find the flow's own folders
  target_file=$folder/make_target
  [ -f "$target_file" ] || fail "$target_file is missing"
  [ -d "$folder/logs/asap7" ] || fail "$folder/logs/asap7 is missing, so the flow never ran there"
  logs=$(find "$folder/logs/asap7" -mindepth 2 -maxdepth 2 -type d -name base)
  [ "$(echo "$logs" | grep -c .)" -eq 1 ] || fail "$folder has no single log folder"
  reports=${logs/\/logs\//\/reports\/}

  # Check that routing and the final report finished
  route_log=$logs/5_2_route.log
  for file in "$route_log" "$logs/5_2_route.json" "$logs/6_report.json" "$reports/6_corners.rpt"; do
    [ -s "$file" ] || fail "$file is missing or empty, so the layout did not finish"
  done
  if grep -q -i 'unrouted nets' "$route_log"; then
    fail "$route_log reports unrouted nets"
  fi

  # Read every figure and print the row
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

def signed(value):
    text = f"{abs(value):,.1f}"
    if text == "0.0":
        return "0"
    return ("+" if value > 0 else "\u2212") + text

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

# Read slack by corner and power at WC from the final corner report
number = r"(-?[0-9]+\.[0-9]+)"
setup = one_line(rf"corner WC setup worst {number} total {number}$", "setup at WC")
hold = one_line(rf"corner BC hold worst {number} total {number}$", "hold at BC")
power = one_line(r"Total(?:\s+([-+0-9.eE]+)){3}\s+([-+0-9.eE]+)\s+100\.0%$", "total power")
setup_worst, setup_total = float(setup[1]), float(setup[2])
hold_worst = float(hold[1])
try:
    power_watts = float(power[2])
except ValueError:
    fail(f"total power {power[2]!r} is not a number")
if power_watts <= 0:
    fail(f"total power {power_watts} W is not positive")

print(f"| `{unit}` | `{target}` | {cells:,.0f} | {macros:.0f} | {area:,.0f} | {utilization * 100:.0f}% "
      f"| {signed(setup_worst)} | {signed(setup_total)} | {signed(hold_worst)} | {drc:,.0f} "
      f"| {power_watts * 1000:.1f} |")
EOF
  ) || fail "$folder was not read"
  table+=$'\n'$row
done

echo "$table"
echo "pnr_report: $# layouts read" >&2
