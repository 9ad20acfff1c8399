#!/usr/bin/env bash
# Prove a mutant equivalent to the original RTL with eqy
#
# Usage: equiv.sh <mutant id>
# formal/equiv/<id>.f lists the sources, and formal/equiv/<id>.eqy reads them as gold.f from the
# unchanged tree and as gate.f from the tree with the fault planted.
# EQUIV_JOBS (default 2) and EQUIV_TIMEOUT (seconds, default 5400) control a run. M006 took
# 50 minutes on a loaded machine.
set -euo pipefail

id=$1
table=dv/mutants/mutants.tsv
config=formal/equiv/$id.eqy
sources=formal/equiv/$id.f
dir=build/equiv/$id

fail() {
  mkdir -p "$dir"
  echo "FAIL equiv $id: $1" | tee "$dir/result"
  exit 1
}

command -v eqy > /dev/null || fail "eqy not found"
[ -f "$config" ] && [ -f "$sources" ] || fail "$config or $sources is missing"

# Find the row
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || fail "no row $id in $table"
IFS=$'\t' read -r _ _ file line old new _ <<< "$row"

# Copy the tree twice
echo "equiv $id: $file:$line"
echo "    - $old"
echo "    + $new"
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
echo "FAIL equiv $id: did not finish" > "$dir/result"
for side in gold gate; do
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir/$side"
done

# Plant the fault in the gate copy, as the mutant run does
current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
[ "$current" = "$old" ] || fail "line $line of $file no longer reads as the table row"
OLD_LINE=$line NEW_TEXT=$new awk '
  FNR == ENVIRON["OLD_LINE"] { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next }
  { print }' "$file" > "$dir/gate/$file"

# List the sources of each copy
for side in gold gate; do
  (cd "$dir/$side" && scripts/flist.sh "$sources") > "$dir/$side.f"
done

# Run the proof
status=0
(cd "$dir" && timeout --kill-after=10 "${EQUIV_TIMEOUT:-5400}" \
  eqy -f -d work -j "${EQUIV_JOBS:-2}" "$OLDPWD/$config") > "$dir/eqy.log" 2>&1 || status=$?
result="no status"
for outcome in PASS FAIL UNKNOWN ERROR TIMEOUT; do
  [ -f "$dir/work/$outcome" ] && result=$outcome
done

if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  fail "time-out after ${EQUIV_TIMEOUT:-5400}s, see $dir/eqy.log"
elif [ "$status" -ne 0 ] || [ "$result" != PASS ]; then
  grep -E "Could not prove|ERROR" "$dir/eqy.log" | head -n 10 || true
  fail "eqy status $result, see $dir/eqy.log"
fi
echo "PASS equiv $id: every partition proved equivalent" | tee "$dir/result"
