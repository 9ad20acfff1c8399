#!/usr/bin/env bash
# Turn the register header into a SystemVerilog package for the testbenches
#
# Usage: regs_pkg.sh <header.h> <package.sv>
# Every object-like #define with a decimal or hexadecimal value becomes an int unsigned
# localparam of the same name in package sp_node_regs_pkg.
set -euo pipefail

header=$1
out=$2
mkdir -p "$(dirname "$out")"

awk -v header="$header" '
  BEGIN {
    print "// Register offsets and fields, generated from " header " by scripts/regs_pkg.sh"
    print ""
    print "package sp_node_regs_pkg;"
    print ""
  }
  $1 == "#define" && NF == 3 {
    value = $3
    sub(/[uU]$/, "", value)
    if (value ~ /^0[xX][0-9A-Fa-f]+$/) {
      printf "  localparam int unsigned %s = 32'"'"'h%s;\n", $2, substr(value, 3)
      count++
    } else if (value ~ /^[0-9]+$/) {
      printf "  localparam int unsigned %s = %s;\n", $2, value
      count++
    }
  }
  END {
    print ""
    print "endpackage"
    if (count == 0) { print "regs_pkg: no values in " header > "/dev/stderr"; exit 1 }
  }
' "$header" > "$out.tmp"
mv "$out.tmp" "$out"
echo "regs_pkg: $(grep -c localparam "$out") values from $header"
