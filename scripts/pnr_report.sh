#!/usr/bin/env bash
# Layout results as a README table
#
# Usage: pnr_report.sh <layout-folder>...
set -euo pipefail

fail() {
  echo "pnr_report: $*" >&2
  exit 1
}

# Read one key of a flow metrics file
metric() {
  python3 - "$1" "$2" <<'EOF'
import json, sys
path, key = sys.argv[1], sys.argv[2]
with open(path) as metrics_file:
    metrics = json.load(metrics_file)
if key not in metrics:
    sys.exit(f"pnr_report: {path} has no {key}")
print(metrics[key])
EOF
}

# Read the one line of a report that matches a pattern
one_line() {
  local lines
  lines=$(grep -E "$1" "$2" || true)
  [ "$(echo "$lines" | grep -c .)" -eq 1 ] || fail "$2 has no single line for $3"
  echo "$lines"
}

# Keep the table until every folder has been read
[ $# -gt 0 ] || fail "name at least one layout folder"
table="| Unit | Make target | Standard cells | Macros | Area (µm²) | Utilization | Worst setup slack, WC (ps) | Total negative setup slack, WC (ps) | Worst hold slack, BC (ps) | DRC violations after routing | Power, WC (mW) |
|---|---|---|---|---|---|---|---|---|---|---|"

for folder in "$@"; do
  echo "pnr_report: reading $folder" >&2

  # Find the flow's own folders
  target_file=$folder/make_target
  [ -f "$target_file" ] || fail "$target_file is missing"
  target=$(head -n 1 "$target_file")
  logs=$(find "$folder/logs/asap7" -mindepth 2 -maxdepth 2 -type d -name base)
  [ "$(echo "$logs" | grep -c .)" -eq 1 ] || fail "$folder has no single log folder"
  reports=${logs/\/logs\//\/reports\/}
  design=$(basename "$(dirname "$logs")")
  unit=${design%_ring_layout}
  unit=${unit%_standalone_layout}

  # Check that routing finished
  route_log=$logs/5_2_route.log
  final_metrics=$logs/6_report.json
  route_metrics=$logs/5_2_route.json
  corner_report=$reports/6_corners.rpt
  for file in "$route_log" "$route_metrics" "$final_metrics" "$corner_report"; do
    [ -f "$file" ] || fail "$file is missing, so the layout did not finish"
  done
  if grep -q -i 'unrouted nets' "$route_log"; then
    fail "$route_log reports unrouted nets"
  fi

  # Read area, cells and DRC count
  cells=$(metric "$final_metrics" finish__design__instance__count__stdcell)
  macros=$(metric "$final_metrics" finish__design__instance__count__macros)
  area=$(metric "$final_metrics" finish__design__instance__area)
  utilization=$(metric "$final_metrics" finish__design__instance__utilization)
  drc=$(metric "$route_metrics" detailedroute__route__drc_errors)

  # Read slack and power by corner
  number='-?[0-9.]+'
  setup_line=$(one_line "^corner WC setup worst $number total $number\$" "$corner_report" "setup at WC")
  hold_line=$(one_line "^corner BC hold worst $number total $number\$" "$corner_report" "hold at BC")
  power_line=$(one_line '^Total( +[-0-9.e+]+){4} ' "$corner_report" "total power")
  setup_worst=$(echo "$setup_line" | awk '{print $5}')
  setup_total=$(echo "$setup_line" | awk '{print $7}')
  hold_worst=$(echo "$hold_line" | awk '{print $5}')
  power=$(echo "$power_line" | awk '{printf "%.1f", $5 * 1000}')

  table+=$'\n'$(printf '| %s | `%s` | %s | %s | %.0f | %.0f%% | %s | %s | %s | %s | %s |\n' \
    "$unit" "$target" "$cells" "$macros" "$area" "$(python3 -c "print($utilization * 100)")" \
    "$setup_worst" "$setup_total" "$hold_worst" "$drc" "$power")
done
echo "$table"
echo "pnr_report: $# layouts read" >&2
