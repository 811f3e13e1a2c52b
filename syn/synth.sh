#!/bin/bash
# Whole-engine synthesis with the RAMs on fakeram macros, and slow-corner STA
# usage: syn/synth.sh [build folder] [parallel jobs]
# Each unit is synthesized on its own and its nets are buffered by the platform
# resizer, cnk_top is synthesized around the units, then OpenSTA times the
# linked hierarchy. Reports go to <build folder>/synth/.
set -euo pipefail

build=${1:-build}
jobs=${2:-3}
root=$(cd "$(dirname "$0")/.." && pwd)
case $build in
  /*) out=$build/synth ;;
  *) out=$root/$build/synth ;;
esac
platform=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}/platforms/asap7/lib/NLDM

for tool in yosys openroad sta; do
  command -v $tool > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done

units="sgm dsi cost rev post sel rect mesh rdma wdma safe csr"
macros="2048x39 256x256 64x256 128x64 256x32 256x34 64x21 64x25 64x28"
regfiles="128x64 64x64 32x46"

mkdir -p "$out/lib"
cd "$root"

# Slow-corner RVT cells, unpacked once for ABC, and the macro views
cell_libs=""
for name in AO OA SIMPLE INVBUF; do
  packed=$(ls "$platform"/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib.gz)
  plain=$out/lib/$(basename "$packed" .gz)
  [ -s "$plain" ] || zcat "$packed" > "$plain"
  cell_libs="$cell_libs $plain"
done
seq_lib=$(ls "$platform"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
cell_libs="$cell_libs $seq_lib"
macro_libs=""
for macro in $macros; do
  lib=$platform/fakeram7_$macro.lib
  [ -s "$lib" ] || { echo "synth: $lib not found" >&2; exit 1; }
  macro_libs="$macro_libs $lib"
done
for regfile in $regfiles; do
  lib=$platform/fakeregfile_$regfile.lib
  [ -s "$lib" ] || { echo "synth: $lib not found" >&2; exit 1; }
  macro_libs="$macro_libs $lib"
done

# Shared leaves come through common.f, the macro tiling and black boxes on top
extra="rtl/common/cnk_ram_tiles.sv rtl/common/cnk_ram_2p_tiles.sv syn/fakeram7_bb.sv"

export SYNTH_CELL_LIBS=$cell_libs
export SYNTH_MACRO_LIBS=$macro_libs
export SYNTH_SEQ_LIB=$seq_lib
export SYNTH_SDC=$root/syn/cnk_top.sdc
export SYNTH_PLATFORM=$FLOW_HOME/platforms/asap7
export TMPDIR=${TMPDIR:-/tmp}

run_unit() {
  local unit=$1
  local dir=$out/$unit
  mkdir -p "$dir"
  SYNTH_TOP=cnk_$unit SYNTH_OUT=$dir SYNTH_BLACKBOXES="" \
    SYNTH_SOURCES="-f rtl/common/common.f -f rtl/$unit/$unit.f $extra" \
    yosys -q -l "$dir/synth.log" -c syn/synth.tcl > /dev/null 2>&1 \
    || { echo "synth: cnk_$unit failed, see $dir/synth.log" >&2; return 1; }
  SYNTH_TOP=cnk_$unit SYNTH_OUT=$dir \
    openroad -no_init -no_splash -exit syn/synth_repair.tcl > "$dir/repair.log" 2>&1 \
    || { echo "synth: repair of cnk_$unit failed, see $dir/repair.log" >&2; return 1; }
  [ -s "$dir/cnk_${unit}_repaired.v" ] || { echo "synth: cnk_$unit has no repaired netlist" >&2; return 1; }
  echo "synth: cnk_$unit done"
}

# Units, the largest first, a few at a time
running=0
failed=0
for unit in $units; do
  if [ $running -ge "$jobs" ]; then
    wait -n || failed=1
    running=$((running - 1))
  fi
  run_unit "$unit" &
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n || failed=1
  running=$((running - 1))
done
[ $failed -eq 0 ] || { echo "synth: a unit failed" >&2; exit 1; }

# Top level around the unit black boxes
blackboxes=""
for unit in $units; do
  blackboxes="$blackboxes cnk_$unit"
done
mkdir -p "$out/top"
SYNTH_TOP=cnk_top SYNTH_OUT=$out/top SYNTH_BLACKBOXES=$blackboxes \
  SYNTH_SOURCES="-f rtl/cnk_top.f $extra" \
  yosys -q -l "$out/top/synth.log" -c syn/synth.tcl > /dev/null 2>&1 \
  || { echo "synth: cnk_top failed, see $out/top/synth.log" >&2; exit 1; }

# The unit instances carry their parameter values, which OpenSTA cannot read.
# They are the unit defaults, because cnk_top overrides none.
python3 - "$out/top/cnk_top.v" <<'STRIP'
import re
import sys

path = sys.argv[1]
text = open(path).read()
text = re.sub(r"(\n  cnk_\w+) #\(\n.*?\n  \)( \S+ \()", r"\1\2", text, flags=re.S)
open(path, "w").write(text)
STRIP

# Timing of the linked netlists
netlists="$out/top/cnk_top.v"
for unit in $units; do
  netlists="$netlists $out/$unit/cnk_${unit}_repaired.v"
done
SYNTH_OUT=$out SYNTH_NETLISTS=$netlists sta -no_init -no_splash -exit syn/synth_sta.tcl > "$out/sta.log" 2>&1

# Every report section must be there
for report in top/synth_check.txt top/synth_stat.txt sta_paths.txt sta_endpoints.txt sta_summary.txt; do
  [ -s "$out/$report" ] || { echo "synth: $report missing" >&2; exit 1; }
done
for unit in $units; do
  for report in synth_check.txt synth_stat.txt; do
    [ -s "$out/$unit/$report" ] || { echo "synth: $unit/$report missing" >&2; exit 1; }
  done
done
if grep -q -i "^error\|not found" "$out/sta.log"; then
  echo "synth: sta reported errors, see $out/sta.log" >&2
  exit 1
fi
grep -q "^wns_ps" "$out/sta_summary.txt" || { echo "synth: no slack figure" >&2; exit 1; }

python3 syn/synth_report.py "$out" $units
