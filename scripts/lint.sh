#!/usr/bin/env bash
# Lint one shipped build with Verilator and slang
#
# Usage: lint.sh <ring|standalone> <full|layout> [verilator|slang]
#        lint.sh lib
set -euo pipefail

top=sp_node
waivers=rtl/lint_waivers.vlt
verilator_flags=(--lint-only -Wall --timing "$waivers")
slang_flags=(-Wextra -Werror --error-limit 50)

tools="verilator slang"
if [ "$1" = lib ]; then
  name=lib
else
  build=$1
  size=$2
  name=$build-$size
  tools=${3:-$tools}
  case $build in
    ring) ring_en=1 ;;
    standalone) ring_en=0 ;;
    *) echo "lint: unknown build $build" >&2; exit 2 ;;
  esac
  # Verilator takes the size as a number and slang as the enumeration name
  case $size in
    full) size_number=0 size_name=sp_pkg::SIZE_FULL ;;
    layout) size_number=1 size_name=sp_pkg::SIZE_LAYOUT ;;
    *) echo "lint: unknown size $size" >&2; exit 2 ;;
  esac
fi

for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "FAIL lint $name: $tool not found" >&2; exit 1; }
done
case $tools in
  verilator | slang) name=$name-$tools ;;
  "verilator slang") ;;
  *) echo "lint: unknown tool $tools" >&2; exit 2 ;;
esac

out=build/lint/$name
mkdir -p "$out"
failed=0

run() {
  local label=$1
  shift
  if "$@" > "$out/$label.log" 2>&1; then
    echo "lint $label: clean"
  else
    echo "lint $label: failed"
    grep -E "^%(Warning|Error)|error:|warning:" "$out/$label.log" | head -n 30 || true
    failed=1
  fi
}

if [ "$name" = lib ]; then
  # Wrappers alone, in the simulation view and in the synthesis view with macro models
  macros=(dv/lib/macros/*.sv)
  for module in sp_secded_enc sp_secded_dec sp_ram_sp sp_ram_1r1w sp_clock_gate sp_reset_sync \
    sp_fifo sp_rr_arb sp_age_matrix; do
    run "verilator-$module" verilator "${verilator_flags[@]}" rtl/pkg/sp_pkg.sv -f rtl/lib.f \
      --top-module "$module"
    run "verilator-$module-synthesis" verilator "${verilator_flags[@]}" -DSYNTHESIS \
      -DSP_ASAP7_MACROS -DSP_ASAP7_CELLS rtl/pkg/sp_pkg.sv -f rtl/lib.f "${macros[@]}" \
      --top-module "$module"
  done
  run slang slang "${slang_flags[@]}" rtl/pkg/sp_pkg.sv -f rtl/lib.f
  run slang-synthesis slang "${slang_flags[@]}" -D SYNTHESIS -D SP_ASAP7_MACROS -D SP_ASAP7_CELLS \
    rtl/pkg/sp_pkg.sv -f rtl/lib.f "${macros[@]}"
elif [ -f rtl/top/$top.sv ]; then
  flist=rtl/${top}_$build.f
  if [[ $tools == *verilator* ]]; then
    run "verilator-$build-$size" verilator "${verilator_flags[@]}" -f "$flist" --top-module "$top" \
      -GRING_EN="$ring_en" -GSIZE="$size_number"
  fi
  if [[ $tools == *slang* ]]; then
    run "slang-$build-$size" slang "${slang_flags[@]}" -f "$flist" --top "$top" \
      -G "RING_EN=$ring_en" -G "SIZE=$size_name"
  fi
else
  echo "lint $name: rtl/top/$top.sv does not exist yet, so only the package, interfaces and library are linted"
  run "verilator-$name-package" verilator "${verilator_flags[@]}" -f "rtl/${top}_$build.f" \
    -Wno-MULTITOP
  run "slang-$name-package" slang "${slang_flags[@]}" -f "rtl/${top}_$build.f"
fi

if [ "$failed" -ne 0 ]; then
  echo "FAIL lint $name"
  exit 1
fi
echo "PASS lint $name"
