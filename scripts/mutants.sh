#!/usr/bin/env bash
# Draw one-line RTL faults into the mutant table, or run the table
#
# Usage: mutants.sh draw <unit> <count> <file>...
#        mutants.sh run [selection]
#        mutants.sh apply [selection], then mutants.sh report [selection] once make test has run
#        mutants.sh relocate [revision]
# A selection lists units or row ids, separated by commas (core_port,M038), and is all rows if empty.
# TEST=<name> on a draw fills the catching-test column of the new rows. MATCH=<regex> on a draw
# keeps only the lines whose text matches it, to draw among the lines of one change.
# MUTANT_JOBS (default 2) and MUTANT_TIMEOUT (seconds, default 1800) control a run. MUTANT_WAIT
# (seconds, default 0) is how long a row waits for its test's result on the unchanged tree.
set -euo pipefail

table=dv/mutants/mutants.tsv
pkg=rtl/pkg/sp_pkg.sv
work=build/mutants

# Fixed-seed byte stream, so a draw repeats exactly
seeded_stream() {
  openssl enc -aes-256-ctr -pass pass:"sp_node mutants $1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# List every line that an operator applies to, as file, line, class, operators and text.
# The class is control for a line in a process or assign that holds a condition or a state
# transition, and logic for any other assignment there.
candidates() {
  awk -v pkg="$pkg" '
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }

    # Enumeration members of the package and of the file itself
    function read_enums(path,    line, in_enum, n, name) {
      in_enum = 0
      while ((getline line < path) > 0) {
        if (line ~ /typedef enum/) { in_enum = 1; enum_count++; member_count[enum_count] = 0 }
        if (in_enum && match(line, /^[ \t]*[A-Z][A-Z0-9_]*[ \t]*(=|,|$)/)) {
          name = trim(substr(line, RSTART, RLENGTH)); sub(/[ \t]*[=,]$/, "", name)
          n = ++member_count[enum_count]
          member[enum_count, n] = name
          enum_of[name] = enum_count
          index_of[name] = n
        }
        if (in_enum && line ~ /}/) in_enum = 0
      }
      close(path)
    }

    function state_name(s,    rest, name) {
      rest = s
      while (match(rest, /[A-Z][A-Z0-9_]*_[A-Z0-9_]*/)) {
        name = substr(rest, RSTART, RLENGTH)
        if ((name in enum_of) && member_count[enum_of[name]] > 1) return name
        rest = substr(rest, RSTART + RLENGTH)
      }
      return ""
    }

    function operators(s,    ops) {
      ops = ""
      if (index(s, " == ")) ops = ops " eq"
      if (index(s, " != ")) ops = ops " ne"
      if (index(s, " && ")) ops = ops " and"
      if (index(s, " || ")) ops = ops " or"
      if (s ~ /[^<] < [^<]/) ops = ops " lt"
      if (s ~ /[^>] > [^>]/) ops = ops " gt"
      if (s ~ /\+ 1/) ops = ops " inc"
      if (s ~ /- 1/) ops = ops " dec"
      if (index(s, "'"'"'1")) ops = ops " ones"
      if (index(s, "'"'"'0")) ops = ops " zeros"
      if (s ~ /^(end else )?if \(.*\)( begin)?$/) ops = ops " invert"
      if (state_name(s) != "") ops = ops " state"
      if (s ~ /~[A-Za-z(]/ || s ~ /![A-Za-z(]/) ops = ops " tilde"
      if (s ~ /[0-9]+'"'"'d[0-9]+/) ops = ops " const"
      return trim(ops)
    }

    BEGIN { read_enums(pkg) }
    FNR == 1 { read_enums(FILENAME); depth = 0; in_process = 0; pending = 0 }

    {
      text = $0
      sub(/\/\/.*/, "", text)
      text = trim(text)
      if (text == "") next

      if (text ~ /^always(_ff|_comb|_latch)?[ \t@(]/ || text ~ /^always(_ff|_comb|_latch)? begin/) {
        in_process = 1; depth = 0; pending = 1
      }
      line_in_process = in_process
      if (in_process) {
        opened = gsub(/(^| )begin( |$)/, "&", text)
        closed = gsub(/(^| )end( |$)/, "&", text)
        depth += opened - closed
        if (opened > 0) pending = 0
        if (!pending && depth <= 0 && (closed > 0 || text ~ /;$/)) in_process = 0
        if (pending && opened == 0 && text ~ /;$/) in_process = 0
      }

      is_assign = (text ~ /^assign /)
      if (!line_in_process && !is_assign) next
      if (text ~ /^always/ || text ~ /^(end|begin|else|end else|endcase|default:)$/) next
      if (text ~ /^(for|case|unique case|priority case) *\(/) next
      if (text !~ /(<=|=)/ && text !~ /^(end else )?if \(/) next

      ops = operators(text)
      if (ops == "") next

      control = (text ~ /^(end else )?if \(/ || text ~ /\?/ || text ~ / (==|!=|<|>|&&|\|\|) / ||
                 text ~ /state/ || state_name(text) != "")
      printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, (control ? "control" : "logic"), ops, text
    }
  ' "$@"
}

# Apply one operator to a line of text
mutate() {
  OPERATOR=$1 TEXT=$2 awk -v pkg="$pkg" -v file="$3" '
    function read_enums(path,    line, in_enum, n, name) {
      in_enum = 0
      while ((getline line < path) > 0) {
        if (line ~ /typedef enum/) { in_enum = 1; enum_count++; member_count[enum_count] = 0 }
        if (in_enum && match(line, /^[ \t]*[A-Z][A-Z0-9_]*[ \t]*(=|,|$)/)) {
          name = substr(line, RSTART, RLENGTH); gsub(/[ \t=,]/, "", name)
          n = ++member_count[enum_count]
          member[enum_count, n] = name
          enum_of[name] = enum_count
          index_of[name] = n
        }
        if (in_enum && line ~ /}/) in_enum = 0
      }
      close(path)
    }

    function replace_first(s, old, new,    at) {
      at = index(s, old)
      if (at == 0) return s
      return substr(s, 1, at - 1) new substr(s, at + length(old))
    }

    BEGIN {
      read_enums(pkg); read_enums(file)
      op = ENVIRON["OPERATOR"]; s = ENVIRON["TEXT"]
      if (op == "eq") s = replace_first(s, " == ", " != ")
      else if (op == "ne") s = replace_first(s, " != ", " == ")
      else if (op == "and") s = replace_first(s, " && ", " || ")
      else if (op == "or") s = replace_first(s, " || ", " && ")
      else if (op == "lt") { match(s, /[^<] < [^<]/); s = substr(s, 1, RSTART + 1) "<=" substr(s, RSTART + 3) }
      else if (op == "gt") { match(s, /[^>] > [^>]/); s = substr(s, 1, RSTART + 1) ">=" substr(s, RSTART + 3) }
      else if (op == "inc") s = replace_first(s, "+ 1", "- 1")
      else if (op == "dec") s = replace_first(s, "- 1", "+ 1")
      else if (op == "ones") s = replace_first(s, "'"'"'1", "'"'"'0")
      else if (op == "zeros") s = replace_first(s, "'"'"'0", "'"'"'1")
      else if (op == "invert") {
        head = (s ~ /^end else if/) ? "end else if (" : "if ("
        tail = (s ~ / begin$/) ? ") begin" : ")"
        body = substr(s, length(head) + 1, length(s) - length(head) - length(tail))
        s = head "!(" body ")" tail
      }
      else if (op == "state") {
        rest = s; done = 0; offset = 0
        while (!done && match(rest, /[A-Z][A-Z0-9_]*_[A-Z0-9_]*/)) {
          name = substr(rest, RSTART, RLENGTH)
          if ((name in enum_of) && member_count[enum_of[name]] > 1) {
            e = enum_of[name]; n = index_of[name] % member_count[e] + 1
            s = substr(s, 1, offset + RSTART - 1) member[e, n] substr(s, offset + RSTART + RLENGTH)
            done = 1
          } else {
            offset += RSTART + RLENGTH - 1
            rest = substr(rest, RSTART + RLENGTH)
          }
        }
      }
      else if (op == "tilde") {
        if (match(s, /~[A-Za-z(]/) || match(s, /![A-Za-z(]/)) s = substr(s, 1, RSTART - 1) substr(s, RSTART + 1)
      }
      else if (op == "const") {
        match(s, /[0-9]+'"'"'d[0-9]+/)
        literal = substr(s, RSTART, RLENGTH)
        quote = index(literal, "'"'"'")
        value = substr(literal, quote + 2) + 1
        s = substr(s, 1, RSTART - 1) substr(literal, 1, quote + 1) value substr(s, RSTART + RLENGTH)
      }
      print s
    }
  '
}

draw() {
  local unit=$1 count=$2
  shift 2
  [ "$#" -gt 0 ] || { echo "mutants: no files to draw from" >&2; exit 2; }

  local drawn=$work/draw
  mkdir -p "$drawn"
  candidates "$@" | awk -F '\t' -v pattern="${MATCH:-}" 'pattern == "" || $5 ~ pattern' > "$drawn/all.tsv"

  # Leave out lines that the table already holds
  awk -F '\t' 'NR == FNR { if ($0 !~ /^#/ && $1 != "id") taken[$3 "\t" $4] = 1; next }
               !(($1 "\t" $2) in taken)' "$table" "$drawn/all.tsv" > "$drawn/free.tsv"

  local control_count=$(((count + 1) / 2))
  local logic_count=$((count - control_count))
  awk -F '\t' '$3 == "control"' "$drawn/free.tsv" |
    shuf --random-source=<(seeded_stream "$unit control") > "$drawn/control.tsv"
  awk -F '\t' '$3 == "logic"' "$drawn/free.tsv" |
    shuf --random-source=<(seeded_stream "$unit logic") > "$drawn/logic.tsv"

  # Half from control lines, the rest from other logic, either filling in for the other
  local have_control have_logic
  have_control=$(wc -l < "$drawn/control.tsv")
  have_logic=$(wc -l < "$drawn/logic.tsv")
  if [ "$have_control" -lt "$control_count" ]; then
    logic_count=$((logic_count + control_count - have_control))
    control_count=$have_control
  fi
  if [ "$have_logic" -lt "$logic_count" ]; then
    control_count=$((control_count + logic_count - have_logic))
    logic_count=$have_logic
  fi
  {
    head -n "$control_count" "$drawn/control.tsv"
    head -n "$logic_count" "$drawn/logic.tsv"
  } > "$drawn/picked.tsv"

  local next_id
  next_id=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n }
                         END { print max + 1 }' "$table")

  local file line class ops text
  local picked=0
  while IFS=$'\t' read -r file line class ops text; do
    local op_list=($ops)
    local op=${op_list[$(((next_id - 1) % ${#op_list[@]}))]}
    local new_text
    new_text=$(mutate "$op" "$text" "$file")
    local id
    id=$(printf 'M%03d' "$next_id")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line" "$text" "$new_text" \
      "${TEST:--}" >> "$table"
    echo "$id $class $file:$line ($op)"
    echo "    - $text"
    echo "    + $new_text"
    next_id=$((next_id + 1))
    picked=$((picked + 1))
  done < "$drawn/picked.tsv"
  echo "drew $picked of $count mutants for $unit"
  if [ -z "${TEST:-}" ]; then
    echo "fill in the catching test of each new row before a run"
  fi
}

# Wait until the unchanged tree has a result for the test, so the shared compiler cache holds
# every generated file that the fault leaves alone. A test that never reports is built cold.
wait_for_baseline() {
  local id=$1 test_name=$2 waited=0
  while [ ! -f "build/test/$test_name/result" ] && [ "$waited" -lt "${MUTANT_WAIT:-0}" ]; do
    sleep 5
    waited=$((waited + 5))
  done
  if [ -f "build/test/$test_name/result" ]; then
    echo "ready $id after $waited s, $test_name has its result on the unchanged tree"
  else
    echo "ready $id after $waited s, $test_name has no result on the unchanged tree yet"
  fi
}

# Run one row in the first free slot of MUTANT_JOBS
run_in_slot() {
  local slot status
  while :; do
    for slot in $(seq "${MUTANT_JOBS:-2}"); do
      status=0
      flock -n -E 200 "$work/slot$slot" bash -c 'run_one "$@"' _ "$@" || status=$?
      [ "$status" -ne 200 ] && return "$status"
    done
    sleep 2
  done
}

# Apply one row to a fresh copy of the tree and run its test there
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test_name=$6
  local dir=$work/$id tree=$work/$id/tree
  local started
  started=$(date +%s)
  echo "start $id $file:$line against $test_name"
  rm -rf "$dir"
  mkdir -p "$tree"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$tree"

  local current
  current=$(sed -n "${line}p" "$tree/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "line gone" > "$dir/status"
    rm -rf "$tree"
    return
  fi
  OLD_LINE=$line NEW_TEXT=$new awk '
    FNR == ENVIRON["OLD_LINE"] { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next }
    { print }' "$file" > "$tree/$file"

  local status=0
  (cd "$tree" && timeout --kill-after=10 "${MUTANT_TIMEOUT:-1800}" \
    make --no-print-directory "$test_name") > "$dir/run.log" 2>&1 || status=$?

  local result=""
  [ -f "$tree/build/test/$test_name/result" ] && result=$(head -n 1 "$tree/build/test/$test_name/result")
  case $result in
    PASS*) echo survived ;;
    *"build error"*) echo "build error" ;;
    *"wall-clock timeout"*) echo timeout ;;
    FAIL*) echo killed ;;
    *) if [ "$status" -eq 124 ]; then echo timeout; else echo "no result"; fi ;;
  esac > "$dir/status"
  echo "$(($(date +%s) - started))" > "$dir/time"
  rm -rf "$tree"
}

# Move each row whose line has moved. With a revision, the line is followed through the changes
# to its file since that revision. Otherwise, or where that lands on other text, the row takes
# the one line of its file that still reads as its old text. A row whose text is gone or now
# appears more than once is listed and left as it is.
follow_line() {
  local rev=$1 file=$2 line=$3
  git diff -U0 "$rev" -- "$file" | awk -v line="$line" '
    /^@@/ {
      split($2, old, ","); split($3, new, ",")
      old_start = substr(old[1], 2) + 0; old_count = (2 in old) ? old[2] + 0 : 1
      new_count = (2 in new) ? new[2] + 0 : 1
      if (old_count == 0) old_start++
      if (old_start + old_count <= line) shift += new_count - old_count
      else if (old_start <= line) changed = 1
    }
    END { if (!changed) print line + shift }'
}

relocate() {
  local rev=${1:-} id file line old moved=0 left=0 current found
  while IFS=$'\t' read -r id _ file line old _; do
    current=$(sed -n "${line}p" "$file" 2> /dev/null | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
    [ "$current" = "$old" ] && continue
    found=""
    if [ -n "$rev" ]; then
      found=$(follow_line "$rev" "$file" "$line")
      if [ -n "$found" ]; then
        current=$(sed -n "${found}p" "$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
        [ "$current" = "$old" ] || found=""
      fi
    fi
    if [ -z "$found" ]; then
      found=$(OLD_TEXT=$old awk '
        { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
        text == ENVIRON["OLD_TEXT"] { print FNR }' "$file" 2> /dev/null)
    fi
    if [ -n "$found" ] && [ "$(echo "$found" | wc -l)" -eq 1 ]; then
      ID=$id LINE=$found awk -F '\t' 'BEGIN { OFS = "\t" } $1 == ENVIRON["ID"] { $4 = ENVIRON["LINE"] } { print }' \
        "$table" > "$table.new" && mv "$table.new" "$table"
      echo "$id $file: line $line moved to $found"
      moved=$((moved + 1))
    else
      echo "$id $file:$line: old text found on $(echo "$found" | grep -c . || true) lines, left as it is"
      left=$((left + 1))
    fi
  done < <(awk -F '\t' '$0 !~ /^#/ && $1 != "id" && NF >= 7' "$table")
  echo "relocate: $moved rows moved, $left rows left for a new draw or a hand edit"
}

# Pick the rows of the units or row ids in a comma-separated list, or all rows
select_rows() {
  local selection=${1:-}
  mkdir -p "$work"
  awk -F '\t' -v selection="$selection" '
    BEGIN { count = split(selection, names, ","); for (i = 1; i <= count; i++) wanted[names[i]] = 1 }
    $0 !~ /^#/ && $1 != "id" && NF >= 7 && (count == 0 || ($2 in wanted) || ($1 in wanted))' \
    "$table" > "$work/rows.tsv"
}

# Run every catching test on the unchanged tree, results going to build/test as for make test
baseline() {
  local tests
  tests=$(cut -f 7 "$work/rows.tsv" | sort -u | grep -v '^-$' || true)
  [ -n "$tests" ] || return 0
  echo "baseline: $(echo $tests)"
  make --no-print-directory -k -j "${MUTANT_JOBS:-2}" -O $tests > "$work/baseline.log" 2>&1 || true
}

# Apply each row to its own copy of the tree and run its test there
apply() {
  local rows
  rows=$(wc -l < "$work/rows.tsv")
  [ "$rows" -gt 0 ] || return 0

  # Every copy shares one compiler cache, so only the mutated module is compiled again
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

  # Every row waits for its test on the unchanged tree, and then for one of the run slots
  echo "running $rows mutants, ${MUTANT_JOBS:-2} at a time"
  rm -f "$work"/slot*
  export -f run_one wait_for_baseline run_in_slot
  export work MUTANT_TIMEOUT MUTANT_WAIT MUTANT_JOBS
  tr '\t' '\037' < "$work/rows.tsv" |
    xargs -d '\n' -P "$rows" -I {} bash -c '
      IFS=$'"'"'\037'"'"' read -r id unit file line old new test_name waiver <<< "$1"
      wait_for_baseline "$id" "$test_name"
      run_in_slot "$id" "$file" "$line" "$old" "$new" "$test_name"
      echo "$id $(cat "$work/$id/status") after $(cat "$work/$id/time" 2> /dev/null || echo "?") s"' _ {}
}

# Start the equivalence proofs of the selected rows beside the tests. M006 takes about as long as
# all the mutants together, so it runs alone and the other proofs follow one another beside it.
prove_beside() {
  local ids=() id
  for id in $(cut -f 1 "$work/rows.tsv"); do
    [ -f "formal/equiv/$id.eqy" ] && [ "$id" != M006 ] && ids+=("$id")
  done
  mkdir -p build/equiv
  if grep -q "^M006"$'\t' "$work/rows.tsv"; then
    echo "proving M006 beside the tests"
    (scripts/equiv.sh M006 > build/equiv/M006.log 2>&1 < /dev/null || true; head -n 1 build/equiv/M006/result) &
  fi
  [ "${#ids[@]}" -gt 0 ] || return 0
  echo "proving ${ids[*]} beside the tests"
  (
    for id in "${ids[@]}"; do
      scripts/equiv.sh "$id" > "build/equiv/$id.log" 2>&1 < /dev/null || true
      head -n 1 "build/equiv/$id/result"
    done
  ) &
}

# Report every row from the statuses that apply left and the baseline results in build/test
report() {
  local rows
  rows=$(wc -l < "$work/rows.tsv")
  if [ "$rows" -eq 0 ]; then
    echo "mutants: no rows in $table for this selection"
    echo "0 passed, 0 failed"
    return 0
  fi

  local waivers
  waivers=$(awk -F '\t' '$0 !~ /^#/ && $1 != "id" && $8 != ""' "$table" | wc -l)
  if [ "$waivers" -gt 2 ]; then
    echo "mutants: $waivers waivers in $table, at most two are allowed"
    exit 1
  fi

  # Every catching test must pass on the unchanged tree
  local failed_baseline=0 test_name result
  for test_name in $(cut -f 7 "$work/rows.tsv" | sort -u); do
    result=$(head -n 1 "build/test/$test_name/result" 2> /dev/null || echo "no result")
    case $result in
      PASS*) ;;
      *)
        echo "mutants: $test_name does not pass on the unchanged tree ($result)"
        failed_baseline=1
        ;;
    esac
  done

  # A surviving row counts only while its equivalence proof passes, whether or not it carries a
  # waiver. A proof that has already run (make equiv) is read from its result, and any other is
  # run here.
  local killed=0 open=0 id row_unit file line old new waiver status proof
  while IFS=$'\t' read -r id row_unit file line old new test_name waiver; do
    status=$(cat "$work/$id/status" 2> /dev/null || echo "no result")
    proof=""
    if [ "$status" != killed ] && { [ -n "$waiver" ] || [ -f "formal/equiv/$id.eqy" ]; }; then
      [ -f "build/equiv/$id/result" ] || scripts/equiv.sh "$id" > /dev/null 2>&1 < /dev/null || true
      proof=$(head -n 1 "build/equiv/$id/result" 2> /dev/null || echo "FAIL equiv $id: no result")
      echo "$proof"
    fi
    if [ "$status" = killed ]; then
      killed=$((killed + 1))
    elif [ -n "$waiver" ] && [ "${proof%% *}" = PASS ]; then
      echo "$id $row_unit $file:$line $status, waived: $waiver"
      killed=$((killed + 1))
    elif [ "${proof%% *}" = PASS ]; then
      echo "$id $row_unit $file:$line $status, proved equivalent by make equiv-$id"
      killed=$((killed + 1))
    else
      echo "$id $row_unit $file:$line $status against $test_name${waiver:+, waiver not proved}"
      open=$((open + 1))
    fi
  done < "$work/rows.tsv"
  if [ "$failed_baseline" -ne 0 ]; then
    open=$((open + 1))
  fi
  echo "$killed passed, $open failed"
  [ "$open" -eq 0 ]
}

case ${1:-} in
  draw)
    [ "$#" -ge 4 ] || { echo "usage: mutants.sh draw <unit> <count> <file>..." >&2; exit 2; }
    shift
    draw "$@"
    ;;
  run)
    select_rows "${2:-}"
    rm -f build/equiv/*/result
    prove_beside
    baseline
    apply
    wait
    report
    ;;
  apply)
    select_rows "${2:-}"
    apply
    ;;
  report)
    select_rows "${2:-}"
    report
    ;;
  relocate)
    relocate "${2:-}"
    ;;
  *)
    echo "usage: mutants.sh draw <unit> <count> <file>... | run|apply|report [selection] | relocate [revision]" >&2
    exit 2
    ;;
esac
