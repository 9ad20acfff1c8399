#!/usr/bin/env bash
# Elaborate the synthesis view in Yosys and check its structure
#
# Usage: elab.sh <ring|standalone> <full|layout>
#        elab.sh lib
# Fails on a latch outside sp_clock_gate, a combinational loop, an undriven
# or multiply driven net, or a wire with an initial value.
set -euo pipefail

top=sp_node
defines="-D SYNTHESIS -D SP_ASAP7_MACROS -D SP_ASAP7_CELLS"

if [ "$1" = lib ]; then
  name=lib
else
  build=$1
  size=$2
  name=$build-$size
  case $build in
    ring) ring_en=1 ;;
    standalone) ring_en=0 ;;
    *) echo "elab: unknown build $build" >&2; exit 2 ;;
  esac
  case $size in
    full) size_param=sp_pkg::SIZE_FULL ;;
    layout) size_param=sp_pkg::SIZE_LAYOUT ;;
    *) echo "elab: unknown size $size" >&2; exit 2 ;;
  esac
fi

for tool in yosys awk; do
  command -v "$tool" > /dev/null || { echo "FAIL elab $name: $tool not found" >&2; exit 1; }
done

out=build/elab/$name
rm -rf "$out"
mkdir -p "$out"

# Read macros and cells from the platform's Liberty files, or else as black boxes
platform=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
cell_views=()
slang_views=()
if [ -n "${FLOW_HOME:-}" ] && [ -d "$platform" ]; then
  for lib in "$platform"/fakeram*.lib "$platform"/fakeregfile*.lib \
    "$platform"/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; do
    cell_views+=("read_liberty -lib $lib")
  done
  view="ASAP7 Liberty files"
else
  for model in dv/lib/macros/*.sv; do
    slang_views+=("$model" --blackboxed-module "$(basename "$model" .sv)")
  done
  view="black boxes from dv/lib/macros, because FLOW_HOME has no ASAP7 platform"
fi

# Elaborate one top and run the checks on it
check_top() {
  local label=$1 flist=$2 module=$3
  shift 3
  local script=$out/$label.ys log=$out/$label.log

  {
    printf '%s\n' "${cell_views[@]}"
    echo "read_slang $defines --keep-hierarchy --ignore-assertions -f $flist ${slang_views[*]} --top $module $*"
    echo "hierarchy -check -top $module"
    echo "write_rtlil $out/$label.read.il"
    echo "proc"
    echo "tee -q -o $out/$label.latches select -list t:\$*latch* sp_clock_gate* %d"
    echo "flatten"
    echo "tee -q -o $out/$label.check check -noinit"
    echo "tee -o $out/$label.count select -count t:*"
  } > "$script"

  local status=0
  yosys -q -l "$log" "$script" > /dev/null 2>&1 || status=$?

  # The front end drives undriven bits from an all-x buffer
  awk '/^module /{ module = $2 }
       /^ *cell \$buf /{ in_buf = 1; source = ""; next }
       in_buf && /connect \\A /{ source = $3 }
       in_buf && /connect \\Y /{ $1 = ""; $2 = ""; sink = $0 }
       in_buf && /^ *end$/{ if (source ~ /^[0-9]+'"'"'x+$/) print module ":" sink; in_buf = 0 }' \
    "$out/$label.read.il" > "$out/$label.undriven" 2> /dev/null || true

  local latches undriven cells problems
  latches=$(grep -c / "$out/$label.latches" 2> /dev/null || true)
  undriven=$(grep -c . "$out/$label.undriven" 2> /dev/null || true)
  cells=$(awk '/objects\.$/{ total = $1 } END{ print total + 0 }' "$out/$label.count" 2> /dev/null || echo 0)
  problems=$(grep -o 'Found and reported [0-9]* problems' "$out/$label.check" 2> /dev/null |
    grep -o '[0-9]*' || echo "?")

  echo "elab $label: $cells cells, ${latches:-0} latches outside sp_clock_gate, ${undriven:-0} undriven nets, check found ${problems} problems"
  if [ "$status" -ne 0 ] || [ "${latches:-0}" -ne 0 ] || [ "${undriven:-0}" -ne 0 ] ||
    [ "$problems" != 0 ]; then
    grep -E "^ERROR|error:" "$log" | head -n 20 || true
    grep -E "^Warning|^ +(cell|wire) " "$out/$label.check" | head -n 30 || true
    sed 's/^/  undriven /' "$out/$label.undriven" | head -n 20
    grep / "$out/$label.latches" | sed 's/^/  latch /' | head -n 20
    return 1
  fi
}

echo "elab $name: macros and cells read as $view"
failed=0

if [ "$name" = lib ]; then
  # Wrappers alone, with shapes that reach every tiling path
  check_top sp_ram_sp_tiles rtl/lib.f sp_ram_sp -G DEPTH=4096 -G WIDTH=144 || failed=1
  check_top sp_ram_sp_flops rtl/lib.f sp_ram_sp -G DEPTH=64 -G WIDTH=32 || failed=1
  check_top sp_ram_1r1w_tiles rtl/lib.f sp_ram_1r1w -G DEPTH=256 -G WIDTH=100 || failed=1
  for module in sp_secded_enc sp_secded_dec sp_clock_gate sp_reset_sync sp_fifo sp_rr_arb \
    sp_age_matrix; do
    check_top "$module" rtl/lib.f "$module" || failed=1
  done
elif [ -f rtl/top/$top.sv ]; then
  check_top "$name" "rtl/${top}_$build.f" "$top" -G "RING_EN=$ring_en" -G "SIZE=$size_param" ||
    failed=1
else
  echo "elab $name: rtl/top/$top.sv does not exist yet, so only the library is elaborated (elab-lib)"
fi

if [ "$failed" -ne 0 ]; then
  echo "FAIL elab $name"
  exit 1
fi
echo "PASS elab $name"
