#!/usr/bin/env bash
# Print the source files of a .f list, nested lists expanded, as absolute paths
#
# Usage: flist.sh <file.f>   (run from the repository root)
set -euo pipefail

expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%"${line##*[![:space:]]}"}
    case $line in
      "") ;;
      "-f "*) expand "${line#-f }" ;;
      -* | +*) ;;
      *) echo "$PWD/$line" ;;
    esac
  done < "$1"
}

expand "$1"
